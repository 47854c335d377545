// Scheduler cover points: the pick's class and offer are taken inside hb_sched
bind hb_sched hb_sched_cov u_sched_cov (
    .clk          (clk),
    .rst_n        (rst_n),
    .disp_valid   (disp_valid),
    .disp_ready   (disp_ready),
    .disp_resume  (disp_resume),
    .trunc_valid  (trunc_valid),
    .trunc_ready  (trunc_ready),
    .trunc_saved  (trunc_saved),
    .eng_state    (eng_state),
    .eng_stop_req (eng_stop_req),
    .eng_trunc_req(eng_trunc_req),
    .eng_abort_req(eng_abort_req),
    .pick_class   (sel_class_s2),
    .offer_made   (offer_fire)
);

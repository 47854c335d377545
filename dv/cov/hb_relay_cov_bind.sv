// Relay cover points: scan rules and pass ends are taken inside hb_relay_seq
bind hb_relay_seq hb_relay_cov u_relay_cov (
    .clk           (clk),
    .rst_n         (rst_n),
    .rly_start     (rly_start),
    .rly_resume    (rly_resume),
    .rly_stop_req  (rly_stop_req),
    .rly_trunc_req (rly_trunc_req),
    .rly_abort_req (rly_abort_req),
    .rly_state     (rly_state),
    .rly_result    (rly_result),
    .rly_cap       (rly_cap),
    .rly_solutions (rly_solutions),
    .scan_done     (rly_scan_done),
    .rule_zero     (rly_rule_zero),
    .rule_clean    (rly_rule_clean),
    .rule_enough   (rly_rule_enough),
    .rule_fewer    (rly_rule_fewer),
    .cap_hit       (rly_cap_hit),
    .leg_length_hit(rly_len_hit),
    .pass_end      (rly_pe_scan)
);

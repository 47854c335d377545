// Commit unit cover points: the lanes' free slots are taken inside hb_cmt
bind hb_cmt hb_cmt_cov u_cmt_cov (
    .clk           (clk),
    .rst_n         (rst_n),
    .eng_state     (eng_state),
    .cmt_rd_valid  (cmt_rd_valid),
    .ctxc_valid    (ctxc_valid),
    .m_axis_tvalid (m_axis_tvalid),
    .m_axis_tready (m_axis_tready),
    .lane_slot_free(lane_slot_free)
);

// Soft lookup cover points: the registered code row is taken inside hb_vnu_soft
bind hb_vnu_soft hb_vnu_soft_cov u_vnu_soft_cov (
    .clk          (clk),
    .soft_window  (soft_window),
    .soft_issue_s2(soft_issue_s2),
    .soft_code_s2 (soft_code_s2)
);

bind bnq_mimo bnq_mimo_chk u_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .csr_cfg0     (csr_cfg0),
    .csr_cfg1     (csr_cfg1),
    .in_valid     (in_valid),
    .mimo_take    (mimo_take),
    .mimo_take_tag(mimo_take_tag),
    .mimo_valid   (mimo_valid),
    .mimo_tag     (mimo_tag),
    .mimo_data    (mimo_data),
    .mimo_sat     (mimo_sat),
    .mimo_pend_q  (mimo_pend_q)
);

bind bnq_mon bnq_mon_chk u_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .csr_cnt_clear(csr_cnt_clear),
    .mon_rdata    (mon_rdata),
    .csr_mon_addr (csr_mon_addr),
    .cpr_valid    (cpr_valid),
    .cpr_tag      (cpr_tag),
    .cpr_slip     (cpr_slip),
    .mon_sat_evt  (mon_sat_evt),
    .mon_slip_evt (mon_slip_evt)
);

bind bnq_mon bnq_mon_chk u_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .csr_cnt_clear(csr_cnt_clear),
    .mon_inc      (mon_inc),
    .mon_count    (mon_count),
    .mon_cnt_rdata(mon_cnt_rdata),
    .csr_mon_addr (csr_mon_addr),
    .cpr_valid    (cpr_valid),
    .cpr_tag      (cpr_tag),
    .cpr_slip     (cpr_slip),
    .mon_sat_evt  (mon_sat_evt),
    .mon_slip_evt (mon_slip_evt)
);

bind bnq_mon_est bnq_mon_est_chk u_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .m_axis_tvalid(m_axis_tvalid),
    .est_last_s0  (est_last_s0),
    .est_end_s6   (est_end_s6),
    .est_seq_q    (est_seq_q),
    .est_x_q      (est_x_q),
    .est_y_q      (est_y_q),
    .est_rdata    (est_rdata)
);

bind bnq_mon_snap bnq_mon_snap_chk u_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .mon_snap_arm(mon_snap_arm),
    .in_snap     (in_snap),
    .snap_wait   (snap_wait),
    .snap_busy_q (snap_busy_q),
    .snap_done_q (snap_done_q),
    .snap_store  (snap_store),
    .snap_got_q  (snap_got_q),
    .snap_u_q    (snap_u_q)
);

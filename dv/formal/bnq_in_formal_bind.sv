bind bnq_in bnq_in_formal u_formal (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axis_tuser  (s_axis_tuser[0]),
    .drain_ready   (drain_ready),
    .csr_cfg0      (csr_cfg0),
    .csr_cfg1      (csr_cfg1),
    .csr_epoch     (csr_epoch),
    .out_time      (out_time),
    .in_land       (in_land),
    .in_beat       (in_beat),
    .in_overrun    (in_overrun),
    .in_stamp_valid(in_stamp_valid),
    .in_stamp      (in_stamp),
    .in_cut_valid_q(in_cut_valid_q),
    .drain_hold    (drain_hold),
    .in_valid      (in_valid),
    .in_tag        (in_tag)
);

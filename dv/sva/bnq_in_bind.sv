bind bnq_in bnq_in_chk u_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_axis_tvalid  (s_axis_tvalid),
    .s_axis_tready  (s_axis_tready),
    .s_axis_tuser   (s_axis_tuser[0]),
    .csr_land_ok    (csr_land_ok),
    .in_land        (in_land),
    .in_valid       (in_valid),
    .in_tag         (in_tag),
    .in_stamp_valid (in_stamp_valid),
    .in_beat        (in_beat),
    .in_overrun     (in_overrun),
    .in_short       (in_short),
    .in_cut_valid_q (in_cut_valid_q),
    .in_wait_valid_q(in_wait_valid_q),
    .in_pad         (in_pad),
    .in_pads_q      (in_pads_q)
);

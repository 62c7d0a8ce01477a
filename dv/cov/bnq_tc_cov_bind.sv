bind bnq_tc_axi bnq_tc_axi_cov u_cov (
    .clk          (clk),
    .rst_n        (rst_keep_n),
    .s_axi_awburst(s_axi_awburst),
    .s_axi_awvalid(s_axi_awvalid),
    .s_axi_awready(s_axi_awready),
    .s_axi_bresp  (s_axi_bresp),
    .s_axi_bvalid (s_axi_bvalid),
    .s_axi_bready (s_axi_bready),
    .s_axi_arburst(s_axi_arburst),
    .s_axi_arvalid(s_axi_arvalid),
    .s_axi_arready(s_axi_arready),
    .s_axi_rresp  (s_axi_rresp),
    .s_axi_rvalid (s_axi_rvalid),
    .s_axi_rready (s_axi_rready),
    .tc_play_busy (tc_play_busy)
);

bind bnq_tc_ctrl bnq_tc_ctrl_cov u_cov (
    .clk         (clk),
    .rst_n       (rst_n),
    .tc_refuse   (tc_refuse),
    .tc_run_abort(tc_run_abort),
    .tc_cap_full (tc_cap_full)
);

bind bnq_tc_cmp bnq_tc_cmp_cov u_cov (
    .clk          (clk),
    .rst_n        (rst_n),
    .cmp_clear    (cmp_clear),
    .cmp_beat_s1  (cmp_beat_s1),
    .cmp_opens_s1 (cmp_opens_s1),
    .cmp_first_s1 (cmp_first_s1),
    .cmp_closes_s6(cmp_closes_s6),
    .tc_rot_x     (tc_rot_x),
    .tc_rot_y     (tc_rot_y),
    .tc_swap      (tc_swap)
);

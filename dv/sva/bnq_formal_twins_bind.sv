bind bnq_in bnq_in_twin_chk u_twin (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axis_tuser  (s_axis_tuser[0]),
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

bind bnq_csr bnq_csr_twin_chk u_twin (
    .clk                (clk),
    .rst_n              (rst_n),
    .psel               (psel),
    .penable            (penable),
    .pwrite             (pwrite),
    .paddr              (paddr),
    .pwdata             (pwdata),
    .pready             (pready),
    .csr_cfg0           (csr_cfg0),
    .csr_cfg1           (csr_cfg1),
    .csr_dp_rst_n       (csr_dp_rst_n),
    .csr_epoch          (csr_epoch),
    .csr_land_ok        (csr_land_ok),
    .csr_wm_req         (csr_wm_req),
    .csr_wm_write       (csr_wm_write),
    .csr_wm_addr        (csr_wm_addr),
    .wm_ack             (wm_ack),
    .in_land            (in_land),
    .in_fresh           (in_fresh),
    .out_epoch_done     (out_epoch_done),
    .csr_accept         (csr_accept),
    .csr_busy           (csr_busy),
    .csr_ctrl_dp_reset_q(csr_ctrl_dp_reset_q),
    .drain_hold         (drain_hold),
    .csr_dp_status      (csr_dp_status)
);

bind bnq_wmem bnq_wmem_twin_chk u_twin (
    .clk(clk),
    .rst_n(rst_n),
    .dp_rst_n(dp_rst_n),
    .mlp_load_req(mlp_load_req),
    .mlp_load_bank(mlp_load_bank),
    .wmem_load_valid(wmem_load_valid),
    .wmem_load_addr(wmem_load_addr),
    .wmem_load_busy(wmem_load_busy),
    .ram_ce({
      g_bank[1].wmem_ld_here || g_bank[1].wmem_op_here,
      g_bank[0].wmem_ld_here || g_bank[0].wmem_op_here
    }),
    .ram_we({g_bank[1].wmem_op_we, g_bank[0].wmem_op_we}),
    .ram_addr({
      g_bank[1].wmem_ld_here ? wmem_ld_addr_q : wmem_op_word_q,
      g_bank[0].wmem_ld_here ? wmem_ld_addr_q : wmem_op_word_q
    })
);

bind bnq_out bnq_out_twin_chk u_twin (
    .clk                  (clk),
    .rst_n                (rst_n),
    .csr_cfg0             (csr_cfg0),
    .csr_cfg1             (csr_cfg1),
    .mlp_valid            (mlp_valid),
    .mlp_tag              (mlp_tag),
    .in_stamp_valid       (in_stamp_valid),
    .in_stamp             (in_stamp),
    .drain_hold           (drain_hold),
    .out_time             (out_time),
    .m_axis_tvalid        (m_axis_tvalid),
    .m_axis_word          ({m_axis_tlast, m_axis_tuser, m_axis_tdata}),
    .out_late             (out_late),
    .out_complete_s1      (out_complete_s1),
    .out_word_s1          ({out_last_s1, out_user_s1, out_merged_s1}),
    .out_release          (out_release),
    .out_stamp_write_ptr_q(out_stamp_write_ptr_q),
    .out_stamp_read_ptr_q (out_stamp_read_ptr_q)
);

bind bnq_rst_drain bnq_rst_drain_twin_chk u_twin (
    .clk           (clk),
    .rst_n         (rst_n),
    .csr_dp_rst_n  (csr_dp_rst_n),
    .drain_hold    (drain_hold),
    .drain_dp_rst_n(drain_dp_rst_n)
);

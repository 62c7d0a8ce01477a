bind bnq_wmem bnq_wmem_chk u_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .dp_rst_n       (dp_rst_n),
    .csr_wm_req     (csr_wm_req),
    .wm_ack         (wm_ack),
    .mlp_load_req   (mlp_load_req),
    .wmem_load_valid(wmem_load_valid),
    .wmem_load_addr (wmem_load_addr),
    .wmem_load_busy (wmem_load_busy),
    .wmem_op_state_q(wmem_op_state_q),
    .wmem_op_bank_q (wmem_op_bank_q),
    .wmem_op_issue  (wmem_op_issue),
    .wmem_ld_read   (wmem_ld_read),
    .wmem_ld_bank_q (wmem_ld_bank_q),
    .wmem_ld_start  (wmem_ld_start)
);

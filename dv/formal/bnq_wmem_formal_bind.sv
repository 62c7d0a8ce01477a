bind bnq_wmem bnq_wmem_formal u_formal (
    .clk(clk),
    .rst_n(rst_n),
    .rst_keep_n(rst_keep_n),
    .dp_rst_n(dp_rst_n),
    .csr_wm_req(csr_wm_req),
    .wm_ack(wm_ack),
    .mlp_load_req(mlp_load_req),
    .mlp_load_bank(mlp_load_bank),
    .wmem_load_valid(wmem_load_valid),
    .wmem_load_addr(wmem_load_addr),
    .wmem_load_busy(wmem_load_busy),
    .ram_ce({g_bank[1].wmem_ram_ce, g_bank[0].wmem_ram_ce}),
    .ram_we({g_bank[1].wmem_ram_we, g_bank[0].wmem_ram_we}),
    .ram_addr({
      g_bank[1].wmem_ld_here ? wmem_ld_addr_q : wmem_op_word_q,
      g_bank[0].wmem_ld_here ? wmem_ld_addr_q : wmem_op_word_q
    })
);

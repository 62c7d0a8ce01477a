// BANK MEMORIES
bind bnq_wmem bnq_keep_pins_chk #(
    .WIDTH(2 * (1 + 1 + 6 + 256))
) u_keep_chk (
    .clk (clk),
    .pins({
      g_bank[1].u_ram.ce,
      g_bank[1].u_ram.we,
      g_bank[1].u_ram.addr,
      g_bank[1].u_ram.wdata,
      g_bank[0].u_ram.ce,
      g_bank[0].u_ram.we,
      g_bank[0].u_ram.addr,
      g_bank[0].u_ram.wdata
    })
);

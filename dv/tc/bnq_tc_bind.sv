bind bnq_top bnq_tc_probe u_tc_probe (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tready(s_axis_tready),
    .s_axis_tdata (s_axis_tdata),
    .s_axis_tuser (s_axis_tuser),
    .s_axis_tlast (s_axis_tlast)
);

// PLAYBACK MEMORY
bind bnq_tc_play bnq_keep_pins_chk #(
    .WIDTH(8 * (1 + 1 + 8 + 256))
) u_keep_chk (
    .clk (clk),
    .pins({
      g_bank[7].u_ram.ce,
      g_bank[7].u_ram.we,
      g_bank[7].u_ram.addr,
      g_bank[7].u_ram.wdata,
      g_bank[6].u_ram.ce,
      g_bank[6].u_ram.we,
      g_bank[6].u_ram.addr,
      g_bank[6].u_ram.wdata,
      g_bank[5].u_ram.ce,
      g_bank[5].u_ram.we,
      g_bank[5].u_ram.addr,
      g_bank[5].u_ram.wdata,
      g_bank[4].u_ram.ce,
      g_bank[4].u_ram.we,
      g_bank[4].u_ram.addr,
      g_bank[4].u_ram.wdata,
      g_bank[3].u_ram.ce,
      g_bank[3].u_ram.we,
      g_bank[3].u_ram.addr,
      g_bank[3].u_ram.wdata,
      g_bank[2].u_ram.ce,
      g_bank[2].u_ram.we,
      g_bank[2].u_ram.addr,
      g_bank[2].u_ram.wdata,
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

// CAPTURE MEMORY
bind bnq_tc_cap bnq_keep_pins_chk #(
    .WIDTH(8 * (1 + 1 + 8 + 256))
) u_keep_chk (
    .clk (clk),
    .pins({
      g_bank[7].u_ram.ce,
      g_bank[7].u_ram.we,
      g_bank[7].u_ram.addr,
      g_bank[7].u_ram.wdata,
      g_bank[6].u_ram.ce,
      g_bank[6].u_ram.we,
      g_bank[6].u_ram.addr,
      g_bank[6].u_ram.wdata,
      g_bank[5].u_ram.ce,
      g_bank[5].u_ram.we,
      g_bank[5].u_ram.addr,
      g_bank[5].u_ram.wdata,
      g_bank[4].u_ram.ce,
      g_bank[4].u_ram.we,
      g_bank[4].u_ram.addr,
      g_bank[4].u_ram.wdata,
      g_bank[3].u_ram.ce,
      g_bank[3].u_ram.we,
      g_bank[3].u_ram.addr,
      g_bank[3].u_ram.wdata,
      g_bank[2].u_ram.ce,
      g_bank[2].u_ram.we,
      g_bank[2].u_ram.addr,
      g_bank[2].u_ram.wdata,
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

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
// Every bank takes its pins from these signals (ce decoded by the upper address bits), so a change of
// any bank pin between edges shows here.
bind bnq_tc_play bnq_keep_pins_chk #(
    .WIDTH(1 + 1 + BNQ_TC_WORD_ADDR_W + BNQ_TC_WORD_W)
) u_keep_chk (
    .clk (clk),
    .pins({tc_ram_ce, tc_ram_we, tc_ram_addr, tc_play_wdata})
);

// CAPTURE MEMORY
bind bnq_tc_cap bnq_keep_pins_chk #(
    .WIDTH(1 + 1 + BNQ_TC_WORD_ADDR_W + BNQ_TC_WORD_W)
) u_keep_chk (
    .clk (clk),
    .pins({tc_ram_ce, tc_ram_we, tc_ram_addr, tc_ram_wdata})
);

// WRAPPERS
bind bnq_ram_sp bnq_ram_sp_sva #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_sva (
    .clk  (clk),
    .ce   (ce),
    .we   (we),
    .addr (addr),
    .wdata(wdata)
);

bind bnq_ram_1r1w bnq_ram_1r1w_sva #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_sva (
    .clk  (clk),
    .we   (we),
    .waddr(waddr),
    .wdata(wdata),
    .re   (re),
    .raddr(raddr)
);

bind bnq_rst_sync bnq_rst_sync_sva u_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .rst_sync_n(rst_sync_n)
);

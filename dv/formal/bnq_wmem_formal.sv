module bnq_wmem_formal (
    input logic        clk,
    input logic        rst_n,
    input logic        rst_keep_n,
    input logic        dp_rst_n,
    input logic        csr_wm_req,
    input logic        wm_ack,
    input logic        mlp_load_req,
    input logic        mlp_load_bank,
    input logic        wmem_load_valid,
    input logic [ 5:0] wmem_load_addr,
    input logic        wmem_load_busy,
    input logic [ 1:0] ram_ce,
    input logic [ 1:0] ram_we,
    input logic [11:0] ram_addr
);

  localparam int Words = 64;
  localparam int StartLimit = 2;

  // RESET AT THE START
  logic live_q = 1'b0;

  always_ff @(posedge clk) live_q <= 1'b1;

  always_comb assume (rst_n == live_q);
  always_comb assume (rst_keep_n == live_q);

  // REQUESTERS
  // The MLP asks for a reload only while no reload is busy, and the register
  // side keeps one bank access outstanding.
  logic csr_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) csr_open_q <= 1'b0;
    else if (csr_wm_req) csr_open_q <= 1'b1;
    else if (wm_ack) csr_open_q <= 1'b0;
  end

  always_comb begin
    if (live_q) begin
      assume (!(mlp_load_req && wmem_load_busy));
      assume (!(csr_wm_req && csr_open_q));
    end
  end

  // RELOAD TRACKING
  logic        open_q;  // requested, not every word out
  logic        bank_q;
  logic [ 6:0] count_q;  // words out since the request
  logic [ 1:0] delay_q;  // cycles without a word since the request
  logic [ 1:0] prev_ce_q;
  logic [ 1:0] prev_we_q;
  logic [11:0] prev_addr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q  <= 1'b0;
      bank_q  <= 1'b0;
      count_q <= 7'd0;
      delay_q <= 2'd0;
    end else if (!dp_rst_n) begin
      open_q  <= 1'b0;
      count_q <= 7'd0;
      delay_q <= 2'd0;
    end else if (mlp_load_req) begin
      open_q  <= 1'b1;
      bank_q  <= mlp_load_bank;
      count_q <= 7'd0;
      delay_q <= 2'd0;
    end else if (open_q) begin
      if (wmem_load_valid) begin
        count_q <= count_q + 7'd1;
        if (count_q == Words - 1) open_q <= 1'b0;
      end else if (count_q == 7'd0 && delay_q != 2'd3) begin
        delay_q <= delay_q + 2'd1;
      end
    end
  end

  always_ff @(posedge clk) begin
    prev_ce_q   <= ram_ce;
    prev_we_q   <= ram_we;
    prev_addr_q <= ram_addr;
  end

  wire [5:0] prev_bank_addr = bank_q ? prev_addr_q[11:6] : prev_addr_q[5:0];

  // PROPERTIES
  always_comb begin
    if (live_q && rst_n) begin
`ifdef WMEM_ORDER
      if (wmem_load_valid) assert (open_q && wmem_load_addr == count_q[5:0]);
`endif
`ifdef WMEM_GAPLESS
      if (open_q && count_q != 7'd0) assert (wmem_load_valid);
`endif
`ifdef WMEM_START
      if (open_q && count_q == 7'd0) assert (delay_q <= StartLimit);
`endif
`ifdef WMEM_EXCLUSIVE
      if (wmem_load_valid && open_q)
        assert (prev_ce_q[bank_q] && !prev_we_q[bank_q] && prev_bank_addr == wmem_load_addr);
`endif
    end
  end

  // REACHABILITY
`ifdef WMEM_REACH
  always_comb begin
    if (live_q && rst_n) begin
      cover (wmem_load_valid && count_q == Words - 1);
      cover (open_q && count_q != 7'd0 && ram_we[!bank_q]);
      cover (open_q && delay_q == 2'd2);
    end
  end
`endif

endmodule

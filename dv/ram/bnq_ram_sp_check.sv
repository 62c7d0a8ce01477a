module bnq_ram_sp_check #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 256,
    parameter int RANDOM_OPS = 2000
) (
    input  logic clk,
    input  logic start,
    output logic done,
    output int   checks,
    output int   errors
);

  localparam int AddrWidth = $clog2(DEPTH);

  logic                 ce;
  logic                 we;
  logic [AddrWidth-1:0] addr;
  logic [    WIDTH-1:0] wdata;
  logic [    WIDTH-1:0] rdata;

  logic [    WIDTH-1:0] ref_mem  [int];
  logic [    WIDTH-1:0] expected;
  logic                 valid;
  bit                   stop_on_fail = $test$plusargs("STOP_ON_FAIL");

  bnq_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk  (clk),
      .ce   (ce),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int i = 0; i < WIDTH; i += 32) begin
      word = {word, 32'($urandom())};
    end
    return word;
  endfunction

  // ONE ACCESS
  // Inputs change on the falling edge, where rdata of the last rising edge is checked. A cycle without
  // ce leaves valid and expected alone because rdata must hold.
  task automatic access (input logic do_ce, input logic do_we, input int index);
    @(negedge clk);
    if (valid) begin
      checks++;
      if (rdata !== expected) begin
        errors++;
        if (errors <= 10) begin
          $error("bnq_ram_sp %0dx%0d: rdata %h, expected %h", DEPTH, WIDTH, rdata, expected);
        end
        if (stop_on_fail) $fatal(1, "stopped at the first failed check");
      end
    end

    ce    = do_ce;
    we    = do_we;
    addr  = AddrWidth'(index);
    wdata = random_word();
    if (do_ce) begin
      valid = ref_mem.exists(index);
      if (valid) begin
        expected = ref_mem[index];
      end
      if (do_we) begin
        ref_mem[index] = wdata;
      end
    end
  endtask

  initial begin
    ce     = 1'b0;
    we     = 1'b0;
    addr   = '0;
    wdata  = '0;
    done   = 1'b0;
    checks = 0;
    errors = 0;
    valid  = 1'b0;
    wait (start);

    // FILL
    for (int index = 0; index < DEPTH; index++) begin
      access (1'b1, 1'b1, index);
    end

    // RANDOM TRAFFIC
    for (int op = 0; op < RANDOM_OPS; op++) begin
      int kind;
      kind = $urandom_range(9);
      access (kind >= 2, kind >= 2 && kind < 5, $urandom_range(DEPTH - 1));
    end

    // LAST READ
    access (1'b0, 1'b0, 0);
    done = 1'b1;
  end

endmodule

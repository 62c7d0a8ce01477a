module bnq_ram_1r1w_check #(
    parameter int DEPTH = 128,
    parameter int WIDTH = 640,
    parameter int RANDOM_OPS = 2000
) (
    input  logic clk,
    input  logic start,
    output logic done,
    output int   checks,
    output int   errors
);

  localparam int AddrWidth = $clog2(DEPTH);

  logic                 we;
  logic [AddrWidth-1:0] waddr;
  logic [    WIDTH-1:0] wdata;
  logic                 re;
  logic [AddrWidth-1:0] raddr;
  logic [    WIDTH-1:0] rdata;

  logic [    WIDTH-1:0] ref_mem    [int];
  logic [    WIDTH-1:0] expected;
  logic                 valid;
  int                   collisions;
  bit                   stop_on_fail = $test$plusargs("STOP_ON_FAIL");

  bnq_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk  (clk),
      .we   (we),
      .waddr(waddr),
      .wdata(wdata),
      .re   (re),
      .raddr(raddr),
      .rdata(rdata)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int i = 0; i < WIDTH; i += 32) begin
      word = {word, 32'($urandom())};
    end
    return word;
  endfunction

  // ONE CYCLE
  // The read takes its expected word before this cycle's write lands, which is the old-data rule of
  // the wrapper when both ports meet on one address.
  task automatic cycle(input logic do_we, input int write_index, input logic do_re,
                       input int read_index);
    @(negedge clk);
    if (valid) begin
      checks++;
      if (rdata !== expected) begin
        errors++;
        if (errors <= 10) begin
          $error("bnq_ram_1r1w %0dx%0d: rdata %h, expected %h", DEPTH, WIDTH, rdata, expected);
        end
        if (stop_on_fail) $fatal(1, "stopped at the first failed check");
      end
    end

    we    = do_we;
    waddr = AddrWidth'(write_index);
    wdata = random_word();
    re    = do_re;
    raddr = AddrWidth'(read_index);
    if (do_re) begin
      valid = ref_mem.exists(read_index);
      if (valid) begin
        expected = ref_mem[read_index];
      end
      if (do_we && write_index == read_index && valid) begin
        collisions++;
      end
    end
    if (do_we) begin
      ref_mem[write_index] = wdata;
    end
  endtask

  initial begin
    we         = 1'b0;
    waddr      = '0;
    wdata      = '0;
    re         = 1'b0;
    raddr      = '0;
    done       = 1'b0;
    checks     = 0;
    errors     = 0;
    valid      = 1'b0;
    collisions = 0;
    wait (start);

    // FILL WHILE READING BEHIND
    for (int index = 0; index < DEPTH; index++) begin
      cycle(1'b1, index, index > 0, (index > 0) ? index - 1 : 0);
    end

    // RANDOM TRAFFIC
    for (int op = 0; op < RANDOM_OPS; op++) begin
      int write_index;
      int read_index;
      write_index = $urandom_range(DEPTH - 1);
      read_index  = ($urandom_range(7) == 0) ? write_index : $urandom_range(DEPTH - 1);
      cycle($urandom_range(3) != 0, write_index, $urandom_range(4) != 0, read_index);
    end

    // LAST READ
    cycle(1'b0, 0, 1'b0, 0);
    if (collisions == 0) begin
      errors++;
      $error("bnq_ram_1r1w %0dx%0d: no read met a write on one address", DEPTH, WIDTH);
      if (stop_on_fail) $fatal(1, "stopped at the first failed check");
    end
    done = 1'b1;
  end

endmodule

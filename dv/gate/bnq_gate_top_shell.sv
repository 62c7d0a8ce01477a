// Stream build around its netlist, for testbenches that name the RTL's top-level nets.
module bnq_top (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         s_axis_tvalid,
    output wire         s_axis_tready,
    input  wire [255:0] s_axis_tdata,
    input  wire [  0:0] s_axis_tuser,
    input  wire         s_axis_tlast,
    output wire         m_axis_tvalid,
    output wire [159:0] m_axis_tdata,
    output wire [  3:0] m_axis_tuser,
    output wire         m_axis_tlast,
    input  wire         psel,
    input  wire         penable,
    input  wire         pwrite,
    input  wire [ 15:0] paddr,
    input  wire [ 31:0] pwdata,
    output wire [ 31:0] prdata,
    output wire         pready,
    output wire         pslverr,
    output wire         irq,
    output wire [  1:0] mode_rate
);

  // The flattened netlist keeps no net of this name, so it is left undriven. A test that waits on it
  // (the bank swap of tb_corner_dp_reset) cannot pass at gate level.
  wire wmem_load_busy;

  // The same holds for the bank access state that tb_bank_rmw_reset waits on.
  generate
    if (1) begin : u_wmem
      wire [1:0] wmem_op_state_q;
    end
  endgenerate

  bnq_top_gates u_gates (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tuser (s_axis_tuser),
      .s_axis_tlast (s_axis_tlast),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tuser (m_axis_tuser),
      .m_axis_tlast (m_axis_tlast),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .irq          (irq),
      .mode_rate    (mode_rate)
  );

endmodule

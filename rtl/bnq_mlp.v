// INT8 MLP post-equalizer: window, network array, weight reload and alignment with the linear symbol.
module bnq_mlp #(
    parameter TILES = 96  // network tiles built
) (
    clk,
    rst_n,
    csr_cfg0,
    csr_cfg1,
    csr_shape0,
    csr_shape1,
    cpr_valid,
    cpr_tag,
    cpr_data,
    cpr_slip,
    mlp_load_req,
    mlp_load_bank,
    wmem_load_valid,
    wmem_load_addr,
    wmem_load_data,
    wmem_load_busy,
    mlp_valid,
    mlp_tag,
    mlp_lin,
    mlp_corr,
    mlp_slip,
    mlp_nocorr,
    mlp_done,
    mlp_loaded,
    mlp_bank,
    mlp_sat_in,
    mlp_sat_hid,
    mlp_sat_out
);

  `include "bnq_defs.vh"
  `include "bnq_mlp_map.vh"

  input wire clk;
  input wire rst_n;
  input wire [BNQ_CFG_W-1:0] csr_cfg0;
  input wire [BNQ_CFG_W-1:0] csr_cfg1;
  input wire [BNQ_SHP_W-1:0] csr_shape0;
  input wire [BNQ_SHP_W-1:0] csr_shape1;
  input wire cpr_valid;
  input wire [BNQ_TAG_W-1:0] cpr_tag;
  input wire [BNQ_SYM_DATA_W-1:0] cpr_data;
  input wire [BNQ_POLS-1:0] cpr_slip;
  output wire mlp_load_req;
  output wire mlp_load_bank;
  input wire wmem_load_valid;
  input wire [BNQ_BANK_ADDR_W-1:0] wmem_load_addr;
  input wire [BNQ_BANK_WORD_W-1:0] wmem_load_data;
  input wire wmem_load_busy;
  output wire mlp_valid;
  output wire [BNQ_TAG_W-1:0] mlp_tag;
  output wire [BNQ_SYM_DATA_W-1:0] mlp_lin;
  output wire [BNQ_SYM_DATA_W-1:0] mlp_corr;
  output wire [BNQ_POLS-1:0] mlp_slip;
  output wire mlp_nocorr;
  output wire mlp_done;
  output wire mlp_loaded;
  output wire mlp_bank;
  output wire [BNQ_SAT_CNT_W-1:0] mlp_sat_in;
  output wire [BNQ_HID_CNT_W-1:0] mlp_sat_hid;
  output wire [BNQ_MLP_OUT_CNT_W-1:0] mlp_sat_out;

  localparam REACH = BNQ_MLP_ARRAY_MAX + 1;  // emission to network result, longest legal shape
  localparam DELAY = REACH + 3;  // emission to output, same for every shape
  localparam RAM_DEPTH = 64;
  localparam PTR_W = 6;
  localparam LIN_W = BNQ_SYM_DATA_W + BNQ_TAG_W + 2 + 16;
  localparam COUNT_W = 8;
  localparam integer LAST_INDEX = BNQ_BANK_WORDS - 1;
  localparam [BNQ_BANK_ADDR_W-1:0] LAST_WORD = LAST_INDEX[BNQ_BANK_ADDR_W-1:0];

  // RELOAD STATES
  localparam RL_W = 2;
  localparam [RL_W-1:0] RL_IDLE = 2'd0;
  localparam [RL_W-1:0] RL_DRAIN = 2'd1;
  localparam [RL_W-1:0] RL_REQUEST = 2'd2;
  localparam [RL_W-1:0] RL_STREAM = 2'd3;

  // NETWORK STATE
  reg  [     RL_W-1:0] mlp_rl_state_q;
  reg  [          5:0] mlp_rl_wait_q;
  reg                  mlp_rl_bank_q;  // bank of the network loaded or being loaded
  reg  [          1:0] mlp_rl_rate_q;
  reg                  mlp_have_q;  // a network is loaded or being loaded
  reg                  mlp_loaded_q;
  reg                  mlp_req_q;
  reg  [         50:0] mlp_shape_q;
  reg  [          1:0] mlp_rate_q;

  // WINDOW
  wire [BNQ_CFG_W-1:0] mlp_in_cfg = cpr_tag[BNQ_TAG_EPOCH] ? csr_cfg1 : csr_cfg0;
  wire [         15:0] mlp_qsat;
  wire                 mlp_emit;
  wire [BNQ_TAG_W-1:0] mlp_emit_tag;
  wire [       1151:0] mlp_window;

  bnq_mlp_window u_window (
      .clk         (clk),
      .rst_n       (rst_n),
      .mlp_in_rate (mlp_in_cfg[BNQ_CFG_RATE+:BNQ_RATE_W]),
      .mlp_win_code(mlp_shape_q[BNQ_SHP_WIN+1+:2] - 2'd1),
      .mlp_insh    (mlp_shape_q[BNQ_SHP_INSH+:4]),
      .cpr_valid   (cpr_valid),
      .cpr_tag     (cpr_tag),
      .cpr_data    (cpr_data),
      .mlp_qsat    (mlp_qsat),
      .mlp_emit    (mlp_emit),
      .mlp_emit_tag(mlp_emit_tag),
      .mlp_window  (mlp_window)
  );

  // CORRECTION DECISION
  // The K window counts data slots from the boundary slot, which is the first of them.
  wire [BNQ_CFG_W-1:0] mlp_emit_cfg = mlp_emit_tag[BNQ_TAG_EPOCH] ? csr_cfg1 : csr_cfg0;
  wire mlp_emit_data = mlp_emit && !mlp_emit_tag[BNQ_TAG_PAD];
  wire mlp_emit_en = mlp_emit_cfg[BNQ_CFG_MLP_EN];
  wire mlp_emit_bank = mlp_emit_cfg[BNQ_CFG_MLP_BANK];
  wire [1:0] mlp_emit_rate = mlp_emit_cfg[BNQ_CFG_RATE+:BNQ_RATE_W];
  wire mlp_emit_start = mlp_emit_data && mlp_emit_tag[BNQ_TAG_ESTART];
  wire mlp_reload = mlp_emit_start && mlp_emit_en &&
      (!mlp_have_q || (mlp_emit_bank != mlp_rl_bank_q) || (mlp_emit_rate != mlp_rl_rate_q));

  reg mlp_kwin_q;
  reg [COUNT_W-1:0] mlp_kwin_count_q;

  wire mlp_in_kwin = mlp_reload || mlp_kwin_q;
  wire [COUNT_W-1:0] mlp_kwin_index = mlp_reload ? {COUNT_W{1'b0}} : mlp_kwin_count_q;
  wire mlp_kwin_last = mlp_emit_data && mlp_in_kwin && (mlp_kwin_index == BNQ_KWIN - 1);
  wire mlp_emit_live = mlp_emit_data && mlp_emit_en && mlp_have_q && !mlp_in_kwin;
  wire mlp_emit_done = (mlp_emit_start && !mlp_reload) || mlp_kwin_last;
  wire mlp_unload = mlp_emit_start && !mlp_emit_en;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mlp_kwin_q <= 1'b0;
      mlp_kwin_count_q <= {COUNT_W{1'b0}};
    end else if (mlp_emit_data && mlp_in_kwin) begin
      mlp_kwin_q <= !mlp_kwin_last;
      mlp_kwin_count_q <= mlp_kwin_index + 1'b1;
    end
  end

  // RELOAD SEQUENCE
  // The array is rewritten only after every slot taken before the boundary has left it.
  wire mlp_request_go = (mlp_rl_state_q == RL_REQUEST) && !wmem_load_busy;
  wire mlp_take_shape = mlp_request_go && !mlp_reload && !mlp_unload;
  wire [1:0] mlp_rate_next = mlp_take_shape ? mlp_rl_rate_q : mlp_rate_q;
  wire [BNQ_SHP_INSH-1:0] mlp_shape_next = !mlp_take_shape ? mlp_shape_q[BNQ_SHP_INSH-1:0]
      : mlp_rl_bank_q ? csr_shape1[BNQ_SHP_INSH-1:0] : csr_shape0[BNQ_SHP_INSH-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mlp_rl_state_q <= RL_IDLE;
      mlp_rl_wait_q <= 6'd0;
      mlp_rl_bank_q <= 1'b0;
      mlp_rl_rate_q <= 2'd0;
      mlp_have_q <= 1'b0;
      mlp_loaded_q <= 1'b0;
      mlp_req_q <= 1'b0;
      mlp_shape_q <= {BNQ_SHP_W{1'b0}};
      mlp_rate_q <= 2'd0;
    end else begin
      mlp_req_q <= 1'b0;
      if (mlp_reload) begin
        mlp_rl_state_q <= RL_DRAIN;
        mlp_rl_wait_q <= DELAY[5:0];
        mlp_rl_bank_q <= mlp_emit_bank;
        mlp_rl_rate_q <= mlp_emit_rate;
        mlp_have_q <= 1'b1;
        mlp_loaded_q <= 1'b0;
      end else if (mlp_unload) begin
        // A bank can be rewritten while the network is off, so an epoch without it unloads the array.
        mlp_have_q   <= 1'b0;
        mlp_loaded_q <= 1'b0;
      end else begin
        case (mlp_rl_state_q)
          RL_DRAIN: begin
            mlp_rl_wait_q <= mlp_rl_wait_q - 6'd1;
            if (mlp_rl_wait_q == 6'd0) begin
              mlp_rl_state_q <= RL_REQUEST;
            end
          end
          RL_REQUEST: begin
            if (mlp_request_go) begin
              mlp_req_q <= 1'b1;
              mlp_shape_q <= mlp_rl_bank_q ? csr_shape1 : csr_shape0;
              mlp_rate_q <= mlp_rl_rate_q;
              mlp_rl_state_q <= RL_STREAM;
            end
          end
          RL_STREAM: begin
            if (wmem_load_valid && (wmem_load_addr == LAST_WORD)) begin
              mlp_loaded_q   <= 1'b1;
              mlp_rl_state_q <= RL_IDLE;
            end
          end
          default: begin
            mlp_rl_state_q <= RL_IDLE;
          end
        endcase
      end
    end
  end

  assign mlp_load_req = mlp_req_q;
  assign mlp_load_bank = mlp_rl_bank_q;
  assign mlp_loaded = mlp_loaded_q;
  assign mlp_bank = mlp_rl_bank_q;

  // SLOT FLAGS ALONG THE FIXED DELAY
  reg [DELAY-1:1] mlp_valid_pipe;
  reg [DELAY-1:1] mlp_live_pipe;
  reg [DELAY-1:1] mlp_done_pipe;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mlp_valid_pipe <= {(DELAY - 1) {1'b0}};
      mlp_live_pipe  <= {(DELAY - 1) {1'b0}};
      mlp_done_pipe  <= {(DELAY - 1) {1'b0}};
    end else begin
      mlp_valid_pipe <= {mlp_valid_pipe[DELAY-2:1], mlp_emit};
      mlp_live_pipe  <= {mlp_live_pipe[DELAY-2:1], mlp_emit_live};
      mlp_done_pipe  <= {mlp_done_pipe[DELAY-2:1], mlp_emit_done};
    end
  end

  // NETWORK TIMING
  // Position l finishes 1 + sum over l' <= l of (run + 3) cycles after the slot is taken. The
  // taps are registered from the loaded shape, and each count enable is taken a cycle early.
  wire [15:0] mlp_runs;
  wire [1:0] mlp_layers = mlp_shape_q[BNQ_SHP_NL+:2];
  wire [23:0] mlp_finish;
  reg [23:0] mlp_early_q;  // finish of each position less one
  reg [5:0] mlp_corr_back_q;  // store entries between a result and its read
  reg [3:0] mlp_count_en_q;
  wire [63:0] mlp_live_taps = {
    {(64 - DELAY) {1'b0}}, mlp_live_pipe, 1'b0
  };  // index: cycles since taken

  assign mlp_runs[3:0]   = mlp_shape_q[BNQ_SHP_WIN+:4];
  assign mlp_runs[7:4]   = mlp_shape_q[BNQ_SHP_H1+2+:4] + {3'd0, |mlp_shape_q[BNQ_SHP_H1+:2]};
  assign mlp_runs[11:8]  = mlp_shape_q[BNQ_SHP_H2+2+:4] + {3'd0, |mlp_shape_q[BNQ_SHP_H2+:2]};
  assign mlp_runs[15:12] = mlp_shape_q[BNQ_SHP_H3+2+:4] + {3'd0, |mlp_shape_q[BNQ_SHP_H3+:2]};
  assign mlp_finish[5:0] = 6'd4 + {2'd0, mlp_runs[3:0]};

  genvar position;
  generate
    for (position = 1; position < 4; position = position + 1) begin : g_finish
      assign mlp_finish[6*position+:6] = mlp_finish[6*(position-1)+:6] + 6'd3 + {2'd0, mlp_runs[4*position+:4]};
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mlp_early_q <= 24'd0;
      mlp_corr_back_q <= 6'd0;
      mlp_count_en_q <= 4'd0;
    end else begin
      mlp_early_q[5:0] <= mlp_finish[5:0] - 6'd1;
      mlp_early_q[11:6] <= mlp_finish[11:6] - 6'd1;
      mlp_early_q[17:12] <= mlp_finish[17:12] - 6'd1;
      mlp_early_q[23:18] <= mlp_finish[23:18] - 6'd1;
      mlp_corr_back_q <= DELAY[5:0] - 6'd2 - mlp_finish[6*mlp_layers+:6];
      mlp_count_en_q[0] <= mlp_live_taps[mlp_early_q[5:0]];
      mlp_count_en_q[1] <= (mlp_layers >= 2'd1) && mlp_live_taps[mlp_early_q[11:6]];
      mlp_count_en_q[2] <= (mlp_layers >= 2'd2) && mlp_live_taps[mlp_early_q[17:12]];
      mlp_count_en_q[3] <= (mlp_layers == 2'd3) && mlp_live_taps[mlp_early_q[23:18]];
    end
  end

  // ARRAY
  wire [191:0] mlp_result;
  wire [BNQ_HID_CNT_W-1:0] mlp_clip_hid;
  wire [BNQ_MLP_OUT_CNT_W-1:0] mlp_clip_out;

  bnq_mlp_array #(
      .TILES(TILES)
  ) u_array (
      .clk           (clk),
      .rst_n         (rst_n),
      .mlp_rate      (mlp_rate_q),
      .mlp_rate_next (mlp_rate_next),
      .mlp_shape     (mlp_shape_q[BNQ_SHP_SH1-1:0]),
      .mlp_shape_next(mlp_shape_next),
      .mlp_window    (mlp_window),
      .mlp_load_clear(mlp_req_q),
      .mlp_load_valid(wmem_load_valid && (mlp_rl_state_q == RL_STREAM)),
      .mlp_load_addr (wmem_load_addr),
      .mlp_load_data (wmem_load_data),
      .mlp_count_en  (mlp_count_en_q),
      .mlp_result    (mlp_result),
      .mlp_clip_hid  (mlp_clip_hid),
      .mlp_clip_out  (mlp_clip_out)
  );

  // LINEAR SYMBOL STORE
  // Written on arrival and read in slot order, so the wait for look-ahead needs no extra delay.
  reg  [PTR_W-1:0] mlp_in_ptr_q;
  reg  [PTR_W-1:0] mlp_out_ptr_q;
  wire             mlp_lin_read = mlp_valid_pipe[DELAY-2];
  wire [LIN_W-1:0] mlp_lin_rdata;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mlp_in_ptr_q  <= {PTR_W{1'b0}};
      mlp_out_ptr_q <= {PTR_W{1'b0}};
    end else begin
      if (cpr_valid) begin
        mlp_in_ptr_q <= mlp_in_ptr_q + 1'b1;
      end
      if (mlp_lin_read) begin
        mlp_out_ptr_q <= mlp_out_ptr_q + 1'b1;
      end
    end
  end

  bnq_ram_1r1w #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(LIN_W)
  ) u_lin_ram (
      .clk  (clk),
      .we   (cpr_valid),
      .waddr(mlp_in_ptr_q),
      .wdata({mlp_qsat, cpr_slip, cpr_tag, cpr_data}),
      .re   (mlp_lin_read),
      .raddr(mlp_out_ptr_q),
      .rdata(mlp_lin_rdata)
  );

  // CORRECTION STORE
  // Results are written by cycle and read a fixed time after the slot was taken, which pads every
  // shape to the longest one.
  reg  [PTR_W-1:0] mlp_time_q;
  wire [PTR_W-1:0] mlp_corr_raddr = mlp_time_q - mlp_corr_back_q;
  wire [    191:0] mlp_corr_rdata;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mlp_time_q <= {PTR_W{1'b0}};
    end else begin
      mlp_time_q <= mlp_time_q + 1'b1;
    end
  end

  bnq_ram_1r1w #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(BNQ_SYM_DATA_W)
  ) u_corr_ram (
      .clk  (clk),
      .we   (1'b1),
      .waddr(mlp_time_q),
      .wdata(mlp_result),
      .re   (mlp_lin_read),
      .raddr(mlp_corr_raddr),
      .rdata(mlp_corr_rdata)
  );

  // OUTPUT
  reg                       mlp_valid_q;
  reg  [     BNQ_TAG_W-1:0] mlp_tag_q;
  reg  [BNQ_SYM_DATA_W-1:0] mlp_lin_q;
  reg  [BNQ_SYM_DATA_W-1:0] mlp_corr_q;
  reg  [               1:0] mlp_slip_q;
  reg                       mlp_nocorr_q;
  reg                       mlp_done_q;
  reg  [ BNQ_SAT_CNT_W-1:0] mlp_sat_in_q;
  reg  [BNQ_SYM_DATA_W-1:0] mlp_lane_mask;
  wire [ BNQ_SAT_CNT_W-1:0] mlp_in_count;

  wire                      mlp_out_live = mlp_live_pipe[DELAY-1];
  wire [              15:0] mlp_out_qsat = mlp_lin_rdata[BNQ_SYM_DATA_W+BNQ_TAG_W+2+:16];

  always @(*) begin
    case (mlp_rate_q)
      BNQ_RATE_4: mlp_lane_mask = {BNQ_SYM_DATA_W{1'b1}};
      BNQ_RATE_2: mlp_lane_mask = {{(BNQ_SYM_DATA_W / 2) {1'b0}}, {(BNQ_SYM_DATA_W / 2) {1'b1}}};
      default: mlp_lane_mask = {{(BNQ_SYM_DATA_W * 3 / 4) {1'b0}}, {(BNQ_SYM_DATA_W / 4) {1'b1}}};
    endcase
  end

  bnq_mlp_count #(
      .LEVELS (4),
      .COUNT_W(BNQ_SAT_CNT_W)
  ) u_in_count (
      .count_bits(mlp_out_qsat),
      .count_sum (mlp_in_count)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mlp_valid_q  <= 1'b0;
      mlp_tag_q    <= {BNQ_TAG_W{1'b0}};
      mlp_slip_q   <= 2'd0;
      mlp_nocorr_q <= 1'b0;
      mlp_done_q   <= 1'b0;
      mlp_sat_in_q <= {BNQ_SAT_CNT_W{1'b0}};
    end else begin
      mlp_valid_q  <= mlp_valid_pipe[DELAY-1];
      mlp_tag_q    <= mlp_lin_rdata[BNQ_SYM_DATA_W+:BNQ_TAG_W];
      mlp_slip_q   <= mlp_lin_rdata[BNQ_SYM_DATA_W+BNQ_TAG_W+:2];
      mlp_nocorr_q <= !mlp_out_live;
      mlp_done_q   <= mlp_valid_pipe[DELAY-1] && mlp_done_pipe[DELAY-1];
      mlp_sat_in_q <= mlp_out_live ? mlp_in_count : {BNQ_SAT_CNT_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    mlp_lin_q  <= mlp_lin_rdata[BNQ_SYM_DATA_W-1:0];
    mlp_corr_q <= mlp_out_live ? (mlp_corr_rdata & mlp_lane_mask) : {BNQ_SYM_DATA_W{1'b0}};
  end

  assign mlp_valid  = mlp_valid_q;
  assign mlp_tag    = mlp_tag_q;
  assign mlp_lin    = mlp_lin_q;
  assign mlp_corr   = mlp_corr_q;
  assign mlp_slip   = mlp_slip_q;
  assign mlp_nocorr = mlp_nocorr_q;
  assign mlp_done   = mlp_done_q;
  assign mlp_sat_in = mlp_sat_in_q;

  // HIDDEN AND OUTPUT SATURATION
  reg [BNQ_HID_CNT_W-1:0] mlp_sat_hid_q;
  reg [BNQ_MLP_OUT_CNT_W-1:0] mlp_sat_out_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mlp_sat_hid_q <= {BNQ_HID_CNT_W{1'b0}};
      mlp_sat_out_q <= {BNQ_MLP_OUT_CNT_W{1'b0}};
    end else begin
      mlp_sat_hid_q <= mlp_clip_hid;
      mlp_sat_out_q <= mlp_clip_out;
    end
  end

  assign mlp_sat_hid = mlp_sat_hid_q;
  assign mlp_sat_out = mlp_sat_out_q;

endmodule

module mnt_out_param #(
    parameter integer N = 32,
    parameter integer K = 4
) (
    input wire clk_i,
    input wire rst_ni,

    input wire [31:0] cmd_cfg_param_base_i,
    input wire        cmd_layer_start_i,
    input wire        cmd_abort_i,

    input  wire       cmd_out_param_valid_i,
    output wire       out_cmd_param_ready_o,
    input  wire [8:0] cmd_out_param_kgroup_i,
    output wire       out_cmd_param_done_o,

    output wire        out_dma_rd_valid_o,
    input  wire        dma_out_rd_ready_i,
    output wire [31:0] out_dma_rd_addr_o,
    output wire [ 3:0] out_dma_rd_len_o,

    input wire           dma_out_rd_valid_i,
    input wire [8*N-1:0] dma_rd_data_i,

    // parameters of one half of the channels
    input  wire               sel_buf_i,
    input  wire               sel_half_i,
    output wire [   N*16-1:0] bias_o,
    output wire [   N*16-1:0] mult_o,
    output wire [(N/2)*6-1:0] shift_o,
    output wire [(N/2)*K-1:0] bias_code_o,
    output wire [(N/2)*K-1:0] mult_code_o,
    output wire [(N/2)*K-1:0] shift_code_o,

    // buffer the lanes expect, and a selected parameter left by another load
    input  wire lane_buf_i,
    output wire stale_o,

    output wire idle_o
);

  // shared sizes, only some are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "mnt_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LEN_W = 4;
  localparam integer BEAT_IDX_W = 4;
  localparam integer SHIFT_W = 6;
  localparam integer HALF = N / 2;
  localparam integer OFFSET_W = KG_W + 4 + LOG_N;
  localparam [BEAT_IDX_W-1:0] MULT_BEAT = 4'd4;
  localparam [BEAT_IDX_W-1:0] SHIFT_BEAT = 4'd8;
  localparam [LEN_W-1:0] PARAM_LEN = PARAM_BEATS[LEN_W-1:0] - 4'd1;

  // load control
  reg busy_q;
  reg addr_pend_q;
  reg buf_q;
  reg [OFFSET_W-1:0] offset_q;
  reg req_valid_q;
  reg [ADDR_W-1:0] req_addr_q;
  reg [ADDR_W-1:0] param_base_q;
  reg [BEAT_IDX_W-1:0] beat_q;
  reg done_q;
  reg failed_q;
  wire complete;

  // two buffers, four quarter words each of bias and multiplier
  reg [WORD_W-1:0] bias_q[0:7];
  reg [WORD_W-1:0] mult_q[0:7];
  reg [N*SHIFT_W-1:0] shift_q[0:1];

  wire accept = cmd_out_param_valid_i && !busy_q && !done_q && !failed_q && !cmd_abort_i;
  wire beat = dma_out_rd_valid_i && busy_q && !req_valid_q && !cmd_abort_i;
  wire beat_final = beat && (beat_q == SHIFT_BEAT);

  // 9N * g
  wire [OFFSET_W-1:0] kgroup_ext = {{(OFFSET_W - KG_W) {1'b0}}, cmd_out_param_kgroup_i};
  wire [OFFSET_W-1:0] offset = ((kgroup_ext << 3) + kgroup_ext) << LOG_N;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      addr_pend_q <= 1'b0;
      buf_q <= 1'b0;
      offset_q <= {OFFSET_W{1'b0}};
      req_valid_q <= 1'b0;
      req_addr_q <= {ADDR_W{1'b0}};
      beat_q <= {BEAT_IDX_W{1'b0}};
      done_q <= 1'b0;
      failed_q <= 1'b0;
    end else begin
      done_q <= beat_final;
      if (cmd_abort_i || cmd_layer_start_i) begin
        failed_q <= 1'b0;
      end else if (done_q && !complete) begin
        failed_q <= 1'b1;
      end
      if (req_valid_q && dma_out_rd_ready_i) begin
        req_valid_q <= 1'b0;
      end
      if (cmd_abort_i || cmd_layer_start_i) begin
        busy_q <= 1'b0;
        addr_pend_q <= 1'b0;
      end else if (accept) begin
        busy_q <= 1'b1;
        addr_pend_q <= 1'b1;
        buf_q <= cmd_out_param_kgroup_i[0];
        offset_q <= offset;
        beat_q <= {BEAT_IDX_W{1'b0}};
      end else if (addr_pend_q) begin
        addr_pend_q <= 1'b0;
        req_valid_q <= 1'b1;
        req_addr_q  <= param_base_q + {{(ADDR_W - OFFSET_W) {1'b0}}, offset_q};
      end else if (beat_final) begin
        busy_q <= 1'b0;
      end else if (beat) begin
        beat_q <= beat_q + 1'b1;
      end
    end
  end

  always @(posedge clk_i) begin
    param_base_q <= cmd_cfg_param_base_i;
  end

  // shift bytes keep bits 5:0
  wire [N*SHIFT_W-1:0] shift_bytes;
  genvar c;
  generate
    for (c = 0; c < N; c = c + 1) begin : g_shift
      assign shift_bytes[c*SHIFT_W+:SHIFT_W] = dma_rd_data_i[c*8+:SHIFT_W];
    end
  endgenerate

  wire bias_write = beat && (beat_q < MULT_BEAT);
  wire mult_write = beat && (beat_q >= MULT_BEAT) && (beat_q < SHIFT_BEAT);
  wire shift_write = beat_final;
  wire [2:0] slot = {buf_q, beat_q[1:0]};

  always @(posedge clk_i) begin
    if (bias_write) begin
      bias_q[slot] <= dma_rd_data_i;
    end
    if (mult_write) begin
      mult_q[slot] <= dma_rd_data_i;
    end
    if (shift_write) begin
      shift_q[buf_q] <= shift_bytes;
    end
  end

  // check codes of every value, bound to its k-group and quarter
  mnt_out_param_code #(
      .N(N),
      .K(K)
  ) u_code (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .accept_i     (accept),
      .kgroup_i     (cmd_out_param_kgroup_i[1:0]),
      .beat_i       (beat),
      .data_i       (dma_rd_data_i),
      .bias_write_i (bias_write),
      .mult_write_i (mult_write),
      .shift_write_i(shift_write),
      .slot_i       (slot),
      .shift_slot_i (buf_q),
      .sel_buf_i    (sel_buf_i),
      .sel_half_i   (sel_half_i),
      .bias_code_o  (bias_code_o),
      .mult_code_o  (mult_code_o),
      .shift_code_o (shift_code_o),
      .lane_buf_i   (lane_buf_i),
      .stale_o      (stale_o),
      .complete_o   (complete)
  );

  // half h holds quarters 2h and 2h + 1
  wire [2:0] quarter_low = {sel_buf_i, sel_half_i, 1'b0};
  wire [2:0] quarter_high = {sel_buf_i, sel_half_i, 1'b1};
  wire [N*SHIFT_W-1:0] shift_buf = shift_q[sel_buf_i];

  assign bias_o = {bias_q[quarter_high], bias_q[quarter_low]};
  assign mult_o = {mult_q[quarter_high], mult_q[quarter_low]};
  assign shift_o = sel_half_i ? shift_buf[N*SHIFT_W-1:HALF*SHIFT_W] : shift_buf[HALF*SHIFT_W-1:0];

  assign out_cmd_param_ready_o = (!busy_q && !done_q && !failed_q) || cmd_abort_i;
  // A load with a beat whose code was not written never reports done, and no later load is taken
  // from the cycle of its done on until the abort, because the command processor would take the
  // next done as this load's.
  assign out_cmd_param_done_o = done_q && complete;
  assign out_dma_rd_valid_o = req_valid_q;
  assign out_dma_rd_addr_o = req_addr_q;
  assign out_dma_rd_len_o = PARAM_LEN;
  assign idle_o = !busy_q && !req_valid_q && !done_q;

endmodule

module mnt_out_param_code #(
    parameter integer N = 32,
    parameter integer K = 4
) (
    input wire clk_i,
    input wire rst_ni,

    // load start with its k-group, and every read beat of the load
    input wire           accept_i,
    input wire [    1:0] kgroup_i,
    input wire           beat_i,
    input wire [8*N-1:0] data_i,

    // writes of the parameter stores, whose places the codes share
    input wire       bias_write_i,
    input wire       mult_write_i,
    input wire       shift_write_i,
    input wire [2:0] slot_i,
    input wire       shift_slot_i,

    // codes of one half of the channels
    input  wire               sel_buf_i,
    input  wire               sel_half_i,
    output wire [(N/2)*K-1:0] bias_code_o,
    output wire [(N/2)*K-1:0] mult_code_o,
    output wire [(N/2)*K-1:0] shift_code_o,

    // buffer of the k-group the lanes expect, a selected parameter from another load of that
    // buffer, and every beat of the last load written
    input  wire lane_buf_i,
    output wire stale_o,
    output wire complete_o
);

  // shared sizes, only some are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "mnt_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer HALF = N / 2;
  localparam integer QUARTER = N / 4;
  localparam integer SHIFT_W = 6;
  localparam integer BEAT_IDX_W = 4;
  localparam [BEAT_IDX_W-1:0] SHIFT_BEAT = 4'd8;

  `include "mnt_mod_add.vh"

  // The tag counts the beats of the load apart from the loader's own count, so a beat written to
  // the wrong place carries the tag of the place it came from.
  reg [BEAT_IDX_W-1:0] tag_beat_q;
  reg [1:0] tag_kgroup_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_beat_q   <= {BEAT_IDX_W{1'b0}};
      tag_kgroup_q <= 2'd0;
    end else if (accept_i) begin
      tag_beat_q   <= {BEAT_IDX_W{1'b0}};
      tag_kgroup_q <= kgroup_i;
    end else if (beat_i) begin
      tag_beat_q <= tag_beat_q + 1'b1;
    end
  end

  // The epoch of a buffer toggles as every load into it starts and is stored beside each code the
  // load writes. The lanes expect the epoch that a load had when its last beat arrived, so a slot
  // that a load left unwritten keeps the other epoch, whatever k-group or layer it came from.
  reg [1:0] load_epoch_q;
  reg [1:0] lane_epoch_q;
  wire load_epoch = load_epoch_q[tag_kgroup_q[0]];
  wire tag_final = beat_i && (tag_beat_q == SHIFT_BEAT);

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_epoch_q <= 2'b00;
      lane_epoch_q <= 2'b00;
    end else if (accept_i) begin
      load_epoch_q[kgroup_i[0]] <= !load_epoch_q[kgroup_i[0]];
    end else if (tag_final) begin
      lane_epoch_q[tag_kgroup_q[0]] <= load_epoch;
    end
  end

  // tags {k-group[1:0], quarter} of the word beat and of every quarter of the shift beat
  wire [  K-1:0] word_tag;
  wire [4*K-1:0] quarter_tag;

  mnt_out_residue #(
      .WIDTH(4),
      .K    (K)
  ) u_word_tag (
      .value_i  ({tag_kgroup_q, tag_beat_q[1:0]}),
      .residue_o(word_tag)
  );

  genvar q;
  generate
    for (q = 0; q < 4; q = q + 1) begin : g_quarter
      localparam [1:0] INDEX = q;

      mnt_out_residue #(
          .WIDTH(4),
          .K    (K)
      ) u_tag (
          .value_i  ({tag_kgroup_q, INDEX}),
          .residue_o(quarter_tag[q*K+:K])
      );
    end
  endgenerate

  // a word beat holds N/4 values, whose residues are registered before the tag is added, so
  // the fold does not share a cycle with the wires from the DMA
  wire [QUARTER*K-1:0] word_res;
  wire [QUARTER*K-1:0] word_codes;
  wire [N*K-1:0] shift_codes;
  reg [QUARTER*K-1:0] word_res_q;
  reg [K-1:0] word_tag_q;
  reg [2:0] slot_q;
  reg word_epoch_q;
  reg [BEAT_IDX_W-1:0] word_beat_q;
  reg bias_write_q;
  reg mult_write_q;

  genvar w;
  generate
    for (w = 0; w < QUARTER; w = w + 1) begin : g_word
      mnt_out_residue #(
          .WIDTH(ACC_W),
          .K    (K)
      ) u_value (
          .value_i  (data_i[w*ACC_W+:ACC_W]),
          .residue_o(word_res[w*K+:K])
      );

      assign word_codes[w*K+:K] = mod_add(word_res_q[w*K+:K], word_tag_q);
    end
  endgenerate

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bias_write_q <= 1'b0;
      mult_write_q <= 1'b0;
    end else begin
      bias_write_q <= bias_write_i;
      mult_write_q <= mult_write_i;
    end
  end

  always @(posedge clk_i) begin
    if (bias_write_i || mult_write_i) begin
      word_res_q <= word_res;
      word_tag_q <= word_tag;
      slot_q <= slot_i;
      word_epoch_q <= load_epoch;
      word_beat_q <= tag_beat_q;
    end
  end

  // the shift beat holds N values of six bits
  genvar c;
  generate
    for (c = 0; c < N; c = c + 1) begin : g_shift
      wire [K-1:0] value_res;

      mnt_out_residue #(
          .WIDTH(SHIFT_W),
          .K    (K)
      ) u_value (
          .value_i  (data_i[c*8+:SHIFT_W]),
          .residue_o(value_res)
      );

      assign shift_codes[c*K+:K] = mod_add(value_res, quarter_tag[(c/QUARTER)*K+:K]);
    end
  endgenerate

  // stores beside the parameters
  reg [QUARTER*K-1:0] bias_code_q[0:7];
  reg [QUARTER*K-1:0] mult_code_q[0:7];
  reg [N*K-1:0] shift_code_q[0:1];

  always @(posedge clk_i) begin
    if (bias_write_q) begin
      bias_code_q[slot_q] <= word_codes;
    end
    if (mult_write_q) begin
      mult_code_q[slot_q] <= word_codes;
    end
    if (shift_write_i) begin
      shift_code_q[shift_slot_i] <= shift_codes;
    end
  end

  // epochs beside the codes, and the beats of the load whose codes were written, numbered by the
  // tag's own beat count, so a write that is lost or lands in another slot leaves its beat open
  reg [7:0] bias_epoch_q;
  reg [7:0] mult_epoch_q;
  reg [1:0] shift_epoch_q;
  reg [PARAM_BEATS-1:0] written_q;

  wire [PARAM_BEATS-1:0] word_written = (bias_write_q || mult_write_q) ?
      ({{(PARAM_BEATS - 1) {1'b0}}, 1'b1} << word_beat_q) : {PARAM_BEATS{1'b0}};
  wire [PARAM_BEATS-1:0] shift_written = shift_write_i ?
      ({{(PARAM_BEATS - 1) {1'b0}}, 1'b1} << tag_beat_q) : {PARAM_BEATS{1'b0}};

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bias_epoch_q <= 8'd0;
      mult_epoch_q <= 8'd0;
      shift_epoch_q <= 2'd0;
      written_q <= {PARAM_BEATS{1'b0}};
    end else begin
      if (bias_write_q) begin
        bias_epoch_q[slot_q] <= word_epoch_q;
      end
      if (mult_write_q) begin
        mult_epoch_q[slot_q] <= word_epoch_q;
      end
      if (shift_write_i) begin
        shift_epoch_q[shift_slot_i] <= load_epoch;
      end
      if (accept_i) begin
        written_q <= {PARAM_BEATS{1'b0}};
      end else begin
        written_q <= written_q | word_written | shift_written;
      end
    end
  end

  wire [2:0] quarter_low = {sel_buf_i, sel_half_i, 1'b0};
  wire [2:0] quarter_high = {sel_buf_i, sel_half_i, 1'b1};
  wire [N*K-1:0] shift_buf = shift_code_q[sel_buf_i];
  wire lane_epoch = lane_epoch_q[lane_buf_i];

  assign bias_code_o = {bias_code_q[quarter_high], bias_code_q[quarter_low]};
  assign mult_code_o = {mult_code_q[quarter_high], mult_code_q[quarter_low]};
  assign shift_code_o = sel_half_i ? shift_buf[N*K-1:HALF*K] : shift_buf[HALF*K-1:0];

  assign stale_o = (bias_epoch_q[quarter_low] != lane_epoch) ||
      (bias_epoch_q[quarter_high] != lane_epoch) || (mult_epoch_q[quarter_low] != lane_epoch) ||
      (mult_epoch_q[quarter_high] != lane_epoch) || (shift_epoch_q[sel_buf_i] != lane_epoch);
  assign complete_o = &written_q;

endmodule

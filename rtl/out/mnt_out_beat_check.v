module mnt_out_beat_check #(
    parameter integer N = 32,
    parameter integer K = 4
) (
    input wire clk_i,
    input wire rst_ni,
    input wire flush_i,

    // parity of the int8 sideband, carried beside the lane stages, with a failed walk check of
    // the pixel and a stale parameter of the emitted half
    input wire [8:0] stage_en_i,
    input wire       emit_par_i,
    input wire       walk_bad_i,
    input wire       param_stale_i,

    // one half of an int8 pixel at the lane output
    input wire               int_valid_i,
    input wire               int_high_i,
    input wire [      N-1:0] int_live_i,
    input wire               int_last_i,
    input wire               int_tile_last_i,
    input wire [(N/2)*8-1:0] lane_bytes_i,
    input wire [(N/2)*2-1:0] lane_id_i,
    input wire [    N/2-1:0] lane_bad_i,

    // codes loaded beside the raw word register
    input wire               raw_load_i,
    input wire [(N/4)*K-1:0] quarter_code_i,
    input wire [        1:0] sub_i,
    input wire               pixel_i,
    input wire [        3:0] live_par_i,
    input wire               flag_par_i,

    // raw beat in the raw word register
    input wire           raw_valid_i,
    input wire [8*N-1:0] raw_data_i,
    input wire [  N-1:0] raw_strb_i,
    input wire           raw_last_i,
    input wire           raw_end_i,
    input wire           raw_tile_last_i,

    // code and result of the beat, one cycle after its last half or raw word
    output wire [N:0] code_o,
    output wire       bad_o
);

  // shared sizes, only some are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "mnt_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer HALF = N / 2;
  localparam integer QUARTER = N / 4;
  localparam integer LANE_STAGES = 9;

  `include "mnt_mod_add.vh"

  // int8 sideband parity and the failures found before the lanes
  reg [LANE_STAGES:1] par_q;
  reg [LANE_STAGES:1] ahead_bad_q;
  integer s;
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      par_q <= {LANE_STAGES{1'b0}};
      ahead_bad_q <= {LANE_STAGES{1'b0}};
    end else begin
      if (stage_en_i[0]) begin
        par_q[1] <= emit_par_i;
        ahead_bad_q[1] <= walk_bad_i || param_stale_i;
      end
      for (s = 2; s <= LANE_STAGES; s = s + 1) begin
        if (stage_en_i[s-1]) begin
          par_q[s] <= par_q[s-1];
          ahead_bad_q[s] <= ahead_bad_q[s-1];
        end
      end
    end
  end

  // Position of the next beat in its tile, counted apart from the datapath: the lowest pixel
  // bit and, for raw beats, the quarter. It restarts after the tile's last pixel, so a lost or
  // repeated beat fails the rest of its own tile only.
  reg [2:0] pos_q;

  // int8 pixel: every lane holds the expected pixel and the half the sideband names, the
  // sideband keeps its parity, and the high half follows a low half
  reg [HALF-1:0] id_bad;
  integer j;
  always @(*) begin
    for (j = 0; j < HALF; j = j + 1) begin
      id_bad[j] = (lane_id_i[2*j+:2] != {pos_q[2], int_high_i});
    end
  end

  wire int_par_bad = (^{int_live_i, int_last_i, int_tile_last_i, int_high_i}) != par_q[LANE_STAGES];
  wire half_bad = (|lane_bad_i) || (|id_bad) || int_par_bad || ahead_bad_q[LANE_STAGES];

  reg [HALF-1:0] byte_par;
  integer b;
  always @(*) begin
    for (b = 0; b < HALF; b = b + 1) begin
      byte_par[b] = ^lane_bytes_i[b*8+:8];
    end
  end

  // the low half waits with its byte parities and its result
  reg low_valid_q;
  reg low_bad_q;
  reg [HALF-1:0] low_par_q;
  wire int_low = int_valid_i && !int_high_i;
  wire int_beat = int_valid_i && int_high_i;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_valid_q <= 1'b0;
      low_bad_q   <= 1'b0;
    end else if (flush_i) begin
      low_valid_q <= 1'b0;
    end else if (int_low) begin
      low_valid_q <= 1'b1;
      low_bad_q   <= half_bad;
    end else if (int_beat) begin
      low_valid_q <= 1'b0;
    end
  end

  always @(posedge clk_i) begin
    if (int_low) begin
      low_par_q <= byte_par;
    end
  end

  wire int_bad = low_bad_q || half_bad || !low_valid_q;
  wire [N:0] int_code = {
    int_last_i, byte_par ^ int_live_i[N-1:HALF], low_par_q ^ int_live_i[HALF-1:0]
  };

  // raw word: codes, quarter, pixel and live parity of the quarter loaded with it
  reg [QUARTER*K-1:0] raw_code_q;
  reg [1:0] raw_sub_q;
  reg raw_pixel_q;
  reg [3:0] raw_live_par_q;
  reg raw_flag_par_q;
  reg raw_walk_bad_q;

  always @(posedge clk_i) begin
    if (raw_load_i) begin
      raw_code_q <= quarter_code_i;
      raw_sub_q <= sub_i;
      raw_pixel_q <= pixel_i;
      raw_live_par_q <= live_par_i;
      raw_flag_par_q <= flag_par_i;
      raw_walk_bad_q <= walk_bad_i;
    end
  end

  // the code of a word is its residue plus the index of its quarter
  wire [K-1:0] sub_res;

  mnt_out_residue #(
      .WIDTH(2),
      .K    (K)
  ) u_sub (
      .value_i  (raw_sub_q),
      .residue_o(sub_res)
  );

  wire [QUARTER-1:0] word_bad;
  genvar w;
  generate
    for (w = 0; w < QUARTER; w = w + 1) begin : g_word
      wire [K-1:0] word_res;

      mnt_out_residue #(
          .WIDTH(ACC_W),
          .K    (K)
      ) u_word (
          .value_i  (raw_data_i[w*ACC_W+:ACC_W]),
          .residue_o(word_res)
      );

      assign word_bad[w] = (mod_add(word_res, sub_res) != raw_code_q[w*K+:K]);
    end
  endgenerate

  // each live bit is the strobe of four bytes
  reg [QUARTER-1:0] strb_split;
  reg [QUARTER-1:0] strb_lead;
  integer g;
  always @(*) begin
    for (g = 0; g < QUARTER; g = g + 1) begin
      strb_lead[g]  = raw_strb_i[4*g];
      strb_split[g] = (raw_strb_i[4*g+:4] != {4{raw_strb_i[4*g]}});
    end
  end

  wire raw_final = (raw_sub_q == 2'd3);
  wire raw_flag_bad = raw_final ? ((raw_last_i ^ raw_tile_last_i) != raw_flag_par_q) :
      (raw_last_i || raw_tile_last_i);
  wire raw_bad = (|word_bad) || (|strb_split) || ((^strb_lead) != raw_live_par_q[raw_sub_q]) ||
      (raw_end_i != raw_final) || raw_flag_bad || ({raw_pixel_q, raw_sub_q} != pos_q) ||
      raw_walk_bad_q;

  reg [N-1:0] raw_par;
  integer r;
  always @(*) begin
    for (r = 0; r < N; r = r + 1) begin
      raw_par[r] = ^raw_data_i[r*8+:8];
    end
  end

  wire [N:0] raw_code = {raw_last_i, raw_par ^ raw_strb_i};

  // position and the beat register
  reg [N:0] code_q;
  reg bad_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pos_q  <= 3'd0;
      code_q <= {(N + 1) {1'b0}};
      bad_q  <= 1'b0;
    end else begin
      if (flush_i) begin
        pos_q <= 3'd0;
      end else if (int_beat) begin
        pos_q <= int_tile_last_i ? 3'd0 : {!pos_q[2], 2'd0};
      end else if (raw_valid_i) begin
        pos_q <= (raw_end_i && raw_tile_last_i) ? 3'd0 : pos_q + 1'b1;
      end
      if (int_beat) begin
        code_q <= int_code;
        bad_q  <= int_bad;
      end else if (raw_valid_i) begin
        code_q <= raw_code;
        bad_q  <= raw_bad;
      end
    end
  end

  assign code_o = code_q;
  assign bad_o  = bad_q;

endmodule

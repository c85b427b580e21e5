module mnt_out_recheck #(
    parameter integer N = 32
) (
    input wire clk_i,
    input wire rst_ni,
    input wire flush_i,

    // one drained pixel, all lanes
    input wire                   valid_i,
    input wire                   tile_last_i,
    input wire [$clog2(8*N)-1:0] pixel_i,
    input wire [   (N+1)*32-1:0] data_i,

    // results in pixel order, popped by the beat gate
    output wire                   head_valid_o,
    output wire                   head_bad_o,
    output wire                   head_tile_last_o,
    output wire [$clog2(8*N)-1:0] head_pixel_o,
    input  wire                   pop_i,

    output wire idle_o
);

  // shared sizes, only some are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "mnt_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  // words left after a number of 3:2 levels
  function integer words_after;
    input integer words;
    input integer levels;
    integer level;
    begin
      words_after = words;
      for (level = 0; level < levels; level = level + 1) begin
        words_after = 2 * (words_after / 3) + words_after % 3;
      end
    end
  endfunction

  function integer levels_to_two;
    input integer words;
    integer level;
    begin
      levels_to_two = 0;
      for (level = 0; level < 64; level = level + 1) begin
        if (words_after(words, level) > 2) begin
          levels_to_two = level + 1;
        end
      end
    end
  endfunction

  localparam integer OPERANDS = N + 1;
  localparam integer LEVELS = levels_to_two(OPERANDS);
  localparam integer SPLIT = LEVELS / 2;
  localparam integer SPLIT_WORDS = words_after(OPERANDS, SPLIT);
  localparam integer META_W = 1 + PIX_W;
  localparam integer RES_W = 1 + META_W;
  localparam integer DEPTH = 6;
  localparam integer CNT_W = $clog2(DEPTH + 1);

  // first half of the tree, tile_last and pixel beside it
  reg valid_s1;
  reg [META_W-1:0] meta_s1;
  reg [SPLIT_WORDS*ACC_W-1:0] words_s1;

  // the data lanes minus the checksum lane are reduced modulo 2^32 in carry-save form, with the
  // checksum lane inverted and its +1 taken as the carry into the final test
  genvar level;
  genvar group;
  generate
    for (level = 0; level <= LEVELS; level = level + 1) begin : g_level
      localparam integer WORDS = words_after(OPERANDS, level);
      wire [WORDS*ACC_W-1:0] words;

      if (level == 0) begin : g_lanes
        assign words = {~data_i[N*ACC_W+:ACC_W], data_i[N*ACC_W-1:0]};
      end else begin : g_reduce
        localparam integer PREV = words_after(OPERANDS, level - 1);
        localparam integer GROUPS = PREV / 3;
        wire [PREV*ACC_W-1:0] operands;

        if (level == SPLIT + 1) begin : g_registered
          assign operands = words_s1;
        end else begin : g_direct
          assign operands = g_level[level-1].words;
        end

        for (group = 0; group < GROUPS; group = group + 1) begin : g_group
          wire [ACC_W-1:0] a = operands[(3*group)*ACC_W+:ACC_W];
          wire [ACC_W-1:0] b = operands[(3*group+1)*ACC_W+:ACC_W];
          wire [ACC_W-1:0] c = operands[(3*group+2)*ACC_W+:ACC_W];
          wire [ACC_W-2:0] low_a = a[ACC_W-2:0];
          wire [ACC_W-2:0] low_b = b[ACC_W-2:0];
          wire [ACC_W-2:0] low_c = c[ACC_W-2:0];
          assign words[(2*group)*ACC_W+:ACC_W] = a ^ b ^ c;
          assign words[(2*group+1)*ACC_W+:ACC_W] = {
            (low_a & low_b) | (low_a & low_c) | (low_b & low_c), 1'b0
          };
        end

        if (PREV > 3 * GROUPS) begin : g_pass
          assign words[WORDS*ACC_W-1:2*GROUPS*ACC_W] = operands[PREV*ACC_W-1:3*GROUPS*ACC_W];
        end
      end
    end
  endgenerate

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= valid_i;
    end
  end

  always @(posedge clk_i) begin
    if (valid_i) begin
      meta_s1  <= {tile_last_i, pixel_i};
      words_s1 <= g_level[SPLIT].words;
    end
  end

  // x + y + 1 is zero modulo 2^32 exactly when every sum bit is zero, which makes the carry into
  // bit i + 1 equal to x | y at bit i, so no carry chain is built
  wire [ACC_W-1:0] sum_x = g_level[LEVELS].words[ACC_W-1:0];
  wire [ACC_W-1:0] sum_y = g_level[LEVELS].words[2*ACC_W-1:ACC_W];
  wire [ACC_W-1:0] carry_in = {sum_x[ACC_W-2:0] | sum_y[ACC_W-2:0], 1'b1};
  wire bad = |(sum_x ^ sum_y ^ carry_in);

  wire res_push = valid_s1 && !flush_i;
  wire [RES_W-1:0] res_entry = {bad, meta_s1};

  // result queue, a shift register read at entry 0
  reg [RES_W-1:0] entry_q[0:DEPTH-1];
  reg [CNT_W-1:0] count_q;
  wire pop = pop_i && (count_q != {CNT_W{1'b0}});
  wire [CNT_W-1:0] fill = count_q - {{(CNT_W - 1) {1'b0}}, pop};

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= {CNT_W{1'b0}};
    end else if (flush_i) begin
      count_q <= {CNT_W{1'b0}};
    end else begin
      count_q <= fill + {{(CNT_W - 1) {1'b0}}, res_push};
    end
  end

  integer e;
  always @(posedge clk_i) begin
    for (e = 0; e < DEPTH; e = e + 1) begin
      if (res_push && (fill == e[CNT_W-1:0])) begin
        entry_q[e] <= res_entry;
      end else if (pop && (e < DEPTH - 1)) begin
        entry_q[e] <= entry_q[e+1];
      end
    end
  end

  assign head_valid_o = (count_q != {CNT_W{1'b0}});
  assign {head_bad_o, head_tile_last_o, head_pixel_o} = entry_q[0];

  assign idle_o = !valid_s1 && (count_q == {CNT_W{1'b0}});

endmodule

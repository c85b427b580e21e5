module mnt_out_residue #(
    parameter integer WIDTH = 32,
    parameter integer K = 4
) (
    input  wire [WIDTH-1:0] value_i,
    output wire [    K-1:0] residue_o
);

  // chunks left after a number of 3:2 levels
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

  localparam integer CHUNKS = (WIDTH + K - 1) / K;
  localparam integer PAD = CHUNKS * K - WIDTH;
  localparam integer LEVELS = levels_to_two(CHUNKS);
  localparam integer LAST_WORDS = words_after(CHUNKS, LEVELS);
  localparam [K-1:0] ONES = {K{1'b1}};

  wire [CHUNKS*K-1:0] chunks;

  generate
    if (PAD > 0) begin : g_pad
      assign chunks = {{PAD{1'b0}}, value_i};
    end else begin : g_exact
      assign chunks = value_i;
    end
  endgenerate

  // 2^K is 1 modulo 2^K - 1, so the carry out of the top bit of a chunk wraps to bit 0 and every
  // level stays K bits wide
  genvar level;
  genvar group;
  generate
    for (level = 0; level <= LEVELS; level = level + 1) begin : g_level
      localparam integer WORDS = words_after(CHUNKS, level);
      wire [WORDS*K-1:0] words;

      if (level == 0) begin : g_chunks
        assign words = chunks;
      end else begin : g_reduce
        localparam integer PREV = words_after(CHUNKS, level - 1);
        localparam integer GROUPS = PREV / 3;
        wire [PREV*K-1:0] operands = g_level[level-1].words;

        for (group = 0; group < GROUPS; group = group + 1) begin : g_group
          wire [K-1:0] a = operands[(3*group)*K+:K];
          wire [K-1:0] b = operands[(3*group+1)*K+:K];
          wire [K-1:0] c = operands[(3*group+2)*K+:K];
          wire [K-1:0] carry = (a & b) | (a & c) | (b & c);
          assign words[(2*group)*K+:K]   = a ^ b ^ c;
          assign words[(2*group+1)*K+:K] = {carry[K-2:0], carry[K-1]};
        end

        if (PREV > 3 * GROUPS) begin : g_pass
          assign words[WORDS*K-1:2*GROUPS*K] = operands[PREV*K-1:3*GROUPS*K];
        end
      end
    end
  endgenerate

  // last two words added with the end-around carry, which cannot carry again
  wire [K-1:0] first = g_level[LEVELS].words[K-1:0];
  wire [K-1:0] second;

  generate
    if (LAST_WORDS > 1) begin : g_two
      assign second = g_level[LEVELS].words[2*K-1:K];
    end else begin : g_one
      assign second = {K{1'b0}};
    end
  endgenerate

  wire [  K:0] sum = {1'b0, first} + {1'b0, second};
  wire [K-1:0] folded = sum[K-1:0] + {{(K - 1) {1'b0}}, sum[K]};

  // all ones is the second form of zero
  assign residue_o = (folded == ONES) ? {K{1'b0}} : folded;

endmodule

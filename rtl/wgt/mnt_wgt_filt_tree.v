module mnt_wgt_filt_tree #(
    parameter integer N = 32
) (
    input  wire                   clk_i,
    input  wire                   en_i,
    input  wire [        8*N-1:0] data_i,
    output wire [8+$clog2(N)-1:0] sum_o
);

  `include "mnt_params.vh"

  // the first three levels fit one cycle, the rest go in the next
  localparam integer SPLIT = (LOG_N < 3) ? LOG_N : 3;
  localparam integer PARTS = N >> SPLIT;
  localparam integer PART_W = 8 + SPLIT;

  reg [PARTS*PART_W-1:0] part_q;
  reg [FILT_W-1:0] sum_q;

  genvar level;
  genvar node;
  generate
    for (level = 1; level <= LOG_N; level = level + 1) begin : g_level
      localparam integer NODES = N >> level;
      localparam integer IN_W = 7 + level;
      wire [  2*NODES*IN_W-1:0] operands;
      wire [NODES*(IN_W+1)-1:0] sums;

      if (level == 1) begin : g_bytes
        assign operands = data_i;
      end else if (level == SPLIT + 1) begin : g_parts
        assign operands = part_q;
      end else begin : g_inner
        assign operands = g_level[level-1].sums;
      end

      for (node = 0; node < NODES; node = node + 1) begin : g_node
        wire [IN_W-1:0] left = operands[2*node*IN_W+:IN_W];
        wire [IN_W-1:0] right = operands[(2*node+1)*IN_W+:IN_W];
        assign sums[node*(IN_W+1)+:IN_W+1] = {left[IN_W-1], left} + {right[IN_W-1], right};
      end
    end

    if (SPLIT == LOG_N) begin : g_short
      always @(posedge clk_i) begin
        if (en_i) begin
          part_q <= g_level[SPLIT].sums;
          sum_q  <= part_q;
        end
      end
    end else begin : g_long
      always @(posedge clk_i) begin
        if (en_i) begin
          part_q <= g_level[SPLIT].sums;
          sum_q  <= g_level[LOG_N].sums;
        end
      end
    end
  endgenerate

  assign sum_o = sum_q;

endmodule

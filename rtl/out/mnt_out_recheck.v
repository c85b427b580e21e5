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

  localparam integer STAGES = LOG_N + 1;
  localparam integer META_W = 1 + PIX_W;
  localparam integer RES_W = 1 + META_W;
  localparam integer DEPTH = 4;
  localparam integer CNT_W = $clog2(DEPTH + 1);

  // tile_last and pixel beside the stages
  reg [  STAGES:1] valid_q;
  reg [META_W-1:0] meta_q  [1:STAGES];
  reg [ ACC_W-1:0] check_q [ 1:LOG_N];
  reg [ ACC_W-1:0] diff_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= {STAGES{1'b0}};
    end else begin
      valid_q <= {valid_q[STAGES-1:1], valid_i};
    end
  end

  integer s;
  always @(posedge clk_i) begin
    if (valid_i) begin
      meta_q[1]  <= {tile_last_i, pixel_i};
      check_q[1] <= data_i[N*ACC_W+:ACC_W];
    end
    for (s = 2; s <= STAGES; s = s + 1) begin
      if (valid_q[s-1]) begin
        meta_q[s] <= meta_q[s-1];
      end
    end
    for (s = 2; s <= LOG_N; s = s + 1) begin
      if (valid_q[s-1]) begin
        check_q[s] <= check_q[s-1];
      end
    end
  end

  // data lanes summed pairwise, one level per stage
  genvar level;
  genvar node;
  generate
    for (level = 1; level <= LOG_N; level = level + 1) begin : g_level
      localparam integer NODES = N >> level;
      wire [2*NODES*ACC_W-1:0] operands;
      wire load;
      reg [NODES*ACC_W-1:0] sums_q;

      if (level == 1) begin : g_lanes
        assign operands = data_i[N*ACC_W-1:0];
        assign load = valid_i;
      end else begin : g_inner
        assign operands = g_level[level-1].sums_q;
        assign load = valid_q[level-1];
      end

      for (node = 0; node < NODES; node = node + 1) begin : g_node
        always @(posedge clk_i) begin
          if (load) begin
            sums_q[node*ACC_W+:ACC_W] <= operands[2*node*ACC_W+:ACC_W] +
                operands[(2*node+1)*ACC_W+:ACC_W];
          end
        end
      end
    end
  endgenerate

  // d = data lanes minus checksum lane, zero in a consistent pixel
  always @(posedge clk_i) begin
    if (valid_q[LOG_N]) begin
      diff_q <= g_level[LOG_N].sums_q - check_q[LOG_N];
    end
  end

  wire res_push = valid_q[STAGES] && !flush_i;
  wire [RES_W-1:0] res_entry = {|diff_q, meta_q[STAGES]};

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

  assign idle_o = !(|valid_q) && (count_q == {CNT_W{1'b0}});

endmodule

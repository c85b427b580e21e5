module mnt_cmd_nest (
    clk_i,
    rst_ni,
    clear_i,
    step_i,
    cfg_w_out_i,
    tiles_last_i,
    step_rows_i,
    step_cols_i,
    group_o,
    tile_o,
    index_o,
    oy_o,
    ox_o
);

  parameter integer N = 32;

  // shared sizes and codes, only some are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "mnt_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer QUO_W = PIX_W + 1;

  input wire clk_i;
  input wire rst_ni;
  input wire clear_i;
  input wire step_i;

  input wire [DIM_W-1:0] cfg_w_out_i;
  input wire [TILE_IDX_W-1:0] tiles_last_i;
  input wire [QUO_W-1:0] step_rows_i;
  input wire [DIM_W-1:0] step_cols_i;

  output reg [KG_W-1:0] group_o;
  output reg [TILE_IDX_W-1:0] tile_o;
  output reg [LAYER_TILE_W-1:0] index_o;
  output reg [DIM_W-1:0] oy_o;
  output reg [DIM_W-1:0] ox_o;

  wire last = tile_o == tiles_last_i;

  // origin of the next tile, 8N pixels on in raster order
  wire [DIM_W:0] ox_sum = {1'b0, ox_o} + {1'b0, step_cols_i};
  wire ox_wrap = ox_sum >= {1'b0, cfg_w_out_i};
  wire [DIM_W-1:0] ox_next = ox_wrap ? (ox_sum[DIM_W-1:0] - cfg_w_out_i) : ox_sum[DIM_W-1:0];
  wire [DIM_W-1:0] oy_next = oy_o + {{(DIM_W - QUO_W) {1'b0}}, step_rows_i} +
      {{(DIM_W - 1) {1'b0}}, ox_wrap};

  // k-groups outer and tiles inner
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_o <= {KG_W{1'b0}};
      tile_o  <= {TILE_IDX_W{1'b0}};
      index_o <= {LAYER_TILE_W{1'b0}};
      oy_o    <= {DIM_W{1'b0}};
      ox_o    <= {DIM_W{1'b0}};
    end else if (clear_i) begin
      group_o <= {KG_W{1'b0}};
      tile_o  <= {TILE_IDX_W{1'b0}};
      index_o <= {LAYER_TILE_W{1'b0}};
      oy_o    <= {DIM_W{1'b0}};
      ox_o    <= {DIM_W{1'b0}};
    end else if (step_i) begin
      index_o <= index_o + 1'b1;
      if (last) begin
        group_o <= group_o + 1'b1;
        tile_o  <= {TILE_IDX_W{1'b0}};
        oy_o    <= {DIM_W{1'b0}};
        ox_o    <= {DIM_W{1'b0}};
      end else begin
        tile_o <= tile_o + 1'b1;
        oy_o   <= oy_next;
        ox_o   <= ox_next;
      end
    end
  end

endmodule

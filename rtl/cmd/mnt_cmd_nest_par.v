module mnt_cmd_nest_par (
    clk_i,
    rst_ni,
    clear_i,
    run_i,
    alloc_i,
    alloc_ctx_i,
    count_i,
    count_ctx_i,
    written_i,
    group_i,
    tile_i,
    index_i,
    oy_i,
    ox_i,
    copy_group_i,
    copy_tile_i,
    copy_index_i,
    copy_oy_i,
    copy_ox_i,
    check_fault_o
);

  parameter integer N = 32;

  // shared sizes and codes, only some are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "mnt_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer BANKS = 2;

  input wire clk_i;
  input wire rst_ni;
  input wire clear_i;
  input wire run_i;

  input wire alloc_i;
  input wire alloc_ctx_i;
  input wire count_i;
  input wire count_ctx_i;
  input wire [BANKS*TILE_IDX_W-1:0] written_i;

  input wire [KG_W-1:0] group_i;
  input wire [TILE_IDX_W-1:0] tile_i;
  input wire [LAYER_TILE_W-1:0] index_i;
  input wire [DIM_W-1:0] oy_i;
  input wire [DIM_W-1:0] ox_i;
  input wire [KG_W-1:0] copy_group_i;
  input wire [TILE_IDX_W-1:0] copy_tile_i;
  input wire [LAYER_TILE_W-1:0] copy_index_i;
  input wire [DIM_W-1:0] copy_oy_i;
  input wire [DIM_W-1:0] copy_ox_i;

  output wire check_fault_o;

  integer i;

  // second written-tile count of each k-group context
  reg [TILE_IDX_W-1:0] written_copy_q[0:BANKS-1];

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (i = 0; i < BANKS; i = i + 1) begin
        written_copy_q[i] <= {TILE_IDX_W{1'b0}};
      end
    end else if (clear_i) begin
      for (i = 0; i < BANKS; i = i + 1) begin
        written_copy_q[i] <= {TILE_IDX_W{1'b0}};
      end
    end else begin
      if (alloc_i) begin
        written_copy_q[alloc_ctx_i] <= {TILE_IDX_W{1'b0}};
      end
      if (count_i) begin
        written_copy_q[count_ctx_i] <= written_copy_q[count_ctx_i] + 1'b1;
      end
    end
  end

  // every field of both loop nests and both counts, in every cycle of the layer
  wire nest_differ = (group_i != copy_group_i) || (tile_i != copy_tile_i) ||
      (index_i != copy_index_i) || (oy_i != copy_oy_i) || (ox_i != copy_ox_i);
  wire written_differ = (written_i[0+:TILE_IDX_W] != written_copy_q[0]) ||
      (written_i[TILE_IDX_W+:TILE_IDX_W] != written_copy_q[1]);

  reg check_fault_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_fault_q <= 1'b0;
    end else begin
      check_fault_q <= run_i && !clear_i && (nest_differ || written_differ);
    end
  end

  assign check_fault_o = check_fault_q;

endmodule

module mnt_cmd_retry (
    clk_i,
    rst_ni,
    clear_i,
    drain_push_i,
    drain_entry_i,
    drain_full_o,
    drain_empty_o,
    drain_pop_i,
    drain_entry_o,
    retry_push_i,
    retry_entry_i,
    retry_pop_i,
    retry_valid_o,
    retry_entry_o,
    retry_pending_o
);

  parameter integer N = 32;

  // shared sizes and codes, only some are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "mnt_params.vh"
  `include "mnt_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer TILE_LOW_W = LAYER_PIX_W - PIX_W;
  localparam integer TILE_W = KG_W + TILE_LOW_W + LAYER_TILE_W + 2 * DIM_W + PIX_CNT_W;
  localparam integer DRAIN_W = TILE_W + 2;
  localparam integer DEPTH = 8;
  localparam integer PTR_W = 3;
  localparam integer CNT_W = 4;

  input wire clk_i;
  input wire rst_ni;
  input wire clear_i;

  input wire drain_push_i;
  input wire [DRAIN_W-1:0] drain_entry_i;
  output wire drain_full_o;
  output wire drain_empty_o;
  input wire drain_pop_i;
  output wire [DRAIN_W-1:0] drain_entry_o;

  input wire retry_push_i;
  input wire [TILE_W-1:0] retry_entry_i;
  input wire retry_pop_i;
  output wire retry_valid_o;
  output wire [TILE_W-1:0] retry_entry_o;
  output wire retry_pending_o;

  // drained tiles in drain order, the entry follows its pop by one cycle
  reg [PTR_W-1:0] drain_wr_q;
  reg [PTR_W-1:0] drain_rd_q;
  reg [CNT_W-1:0] drain_level_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_wr_q <= {PTR_W{1'b0}};
      drain_rd_q <= {PTR_W{1'b0}};
      drain_level_q <= {CNT_W{1'b0}};
    end else if (clear_i) begin
      drain_wr_q <= {PTR_W{1'b0}};
      drain_rd_q <= {PTR_W{1'b0}};
      drain_level_q <= {CNT_W{1'b0}};
    end else begin
      if (drain_push_i) begin
        drain_wr_q <= drain_wr_q + 1'b1;
      end
      if (drain_pop_i) begin
        drain_rd_q <= drain_rd_q + 1'b1;
      end
      drain_level_q <= drain_level_q + {{(CNT_W - 1) {1'b0}}, drain_push_i} -
          {{(CNT_W - 1) {1'b0}}, drain_pop_i};
    end
  end

  mnt_ram_1r1w #(
      .WIDTH(DRAIN_W),
      .DEPTH(DEPTH)
  ) u_drain_ram (
      .clk_i  (clk_i),
      .we_i   (drain_push_i),
      .waddr_i(drain_wr_q),
      .wdata_i(drain_entry_i),
      .re_i   (drain_pop_i),
      .raddr_i(drain_rd_q),
      .rdata_o(drain_entry_o)
  );

  // retries waiting for a bank, the head is read ahead into the memory's output register
  reg [PTR_W-1:0] retry_wr_q;
  reg [PTR_W-1:0] retry_rd_q;
  reg [CNT_W-1:0] retry_stored_q;
  reg retry_head_q;

  wire retry_read = (retry_stored_q != {CNT_W{1'b0}}) && (!retry_head_q || retry_pop_i);

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retry_wr_q <= {PTR_W{1'b0}};
      retry_rd_q <= {PTR_W{1'b0}};
      retry_stored_q <= {CNT_W{1'b0}};
      retry_head_q <= 1'b0;
    end else if (clear_i) begin
      retry_wr_q <= {PTR_W{1'b0}};
      retry_rd_q <= {PTR_W{1'b0}};
      retry_stored_q <= {CNT_W{1'b0}};
      retry_head_q <= 1'b0;
    end else begin
      if (retry_push_i) begin
        retry_wr_q <= retry_wr_q + 1'b1;
      end
      if (retry_read) begin
        retry_rd_q <= retry_rd_q + 1'b1;
      end
      retry_stored_q <= retry_stored_q + {{(CNT_W - 1) {1'b0}}, retry_push_i} -
          {{(CNT_W - 1) {1'b0}}, retry_read};
      retry_head_q <= retry_read || (retry_head_q && !retry_pop_i);
    end
  end

  mnt_ram_1r1w #(
      .WIDTH(TILE_W),
      .DEPTH(DEPTH)
  ) u_retry_ram (
      .clk_i  (clk_i),
      .we_i   (retry_push_i),
      .waddr_i(retry_wr_q),
      .wdata_i(retry_entry_i),
      .re_i   (retry_read),
      .raddr_i(retry_rd_q),
      .rdata_o(retry_entry_o)
  );

  assign drain_full_o = drain_level_q == DEPTH[CNT_W-1:0];
  assign drain_empty_o = drain_level_q == {CNT_W{1'b0}};
  assign retry_valid_o = retry_head_q;
  assign retry_pending_o = retry_head_q || (retry_stored_q != {CNT_W{1'b0}});

endmodule

module mnt_cmd_errlog (
    clk_i,
    rst_ni,
    push_i,
    push_layer_i,
    push_channel_i,
    push_tile_i,
    push_retry_i,
    push_kind_i,
    push_pixel_i,
    push_syndrome_i,
    pop_i,
    level_o,
    drop_o,
    head_layer_o,
    head_channel_o,
    head_tile_o,
    head_retry_o,
    head_kind_o,
    head_pixel_o,
    head_syndrome_o
);

  parameter integer N = 32;

  // shared sizes and codes, only some are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "mnt_params.vh"
  `include "mnt_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer PTR_W = 4;
  localparam [LOG_LEVEL_W-1:0] LEVEL_ONE = 1;
  localparam integer ENTRY_W = DCFG_LAYER_W + CH_W + LAYER_TILE_W + 1 + VRD_W + LAYER_PIX_W + ACC_W;

  input wire clk_i;
  input wire rst_ni;

  input wire push_i;
  input wire [DCFG_LAYER_W-1:0] push_layer_i;
  input wire [CH_W-1:0] push_channel_i;
  input wire [LAYER_TILE_W-1:0] push_tile_i;
  input wire push_retry_i;
  input wire [VRD_W-1:0] push_kind_i;
  input wire [LAYER_PIX_W-1:0] push_pixel_i;
  input wire [ACC_W-1:0] push_syndrome_i;
  input wire pop_i;

  output wire [LOG_LEVEL_W-1:0] level_o;
  output wire drop_o;
  output wire [DCFG_LAYER_W-1:0] head_layer_o;
  output wire [CH_W-1:0] head_channel_o;
  output wire [LAYER_TILE_W-1:0] head_tile_o;
  output wire head_retry_o;
  output wire [VRD_W-1:0] head_kind_o;
  output wire [LAYER_PIX_W-1:0] head_pixel_o;
  output wire [ACC_W-1:0] head_syndrome_o;

  wire [ENTRY_W-1:0] push_entry = {
    push_layer_i,
    push_channel_i,
    push_tile_i,
    push_retry_i,
    push_kind_i,
    push_pixel_i,
    push_syndrome_i
  };
  wire [ENTRY_W-1:0] head;

  reg [PTR_W-1:0] wr_ptr_q;
  reg [PTR_W-1:0] rd_ptr_q;
  reg [LOG_LEVEL_W-1:0] level_q;
  reg [ENTRY_W-1:0] head_q;
  reg head_from_ram_q;

  // a full log drops the new entry even when a pop frees a place in the same cycle
  wire empty = level_q == {LOG_LEVEL_W{1'b0}};
  wire full = level_q == LOG_DEPTH[LOG_LEVEL_W-1:0];
  wire do_push = push_i && !full;
  wire do_pop = pop_i && !empty;
  wire [PTR_W-1:0] rd_ptr_next = rd_ptr_q + 1'b1;
  wire [ENTRY_W-1:0] ram_rdata;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= {PTR_W{1'b0}};
      rd_ptr_q <= {PTR_W{1'b0}};
      level_q  <= {LOG_LEVEL_W{1'b0}};
    end else begin
      if (do_push) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (do_pop) begin
        rd_ptr_q <= rd_ptr_next;
      end
      if (do_push && !do_pop) begin
        level_q <= level_q + 1'b1;
      end else if (do_pop && !do_push) begin
        level_q <= level_q - 1'b1;
      end
    end
  end

  // head copy, loaded from the push into an empty log or from the ram after a pop
  wire head_bypass = do_push && (empty || (do_pop && level_q == LEVEL_ONE));
  wire head_read = do_pop && (level_q > LEVEL_ONE);

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_from_ram_q <= 1'b0;
    end else begin
      head_from_ram_q <= head_read;
    end
  end

  always @(posedge clk_i) begin
    if (head_bypass) begin
      head_q <= push_entry;
    end else if (head_from_ram_q) begin
      head_q <= ram_rdata;
    end
  end

  mnt_ram_1r1w #(
      .WIDTH(ENTRY_W),
      .DEPTH(LOG_DEPTH)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (do_push),
      .waddr_i(wr_ptr_q),
      .wdata_i(push_entry),
      .re_i   (head_read),
      .raddr_i(rd_ptr_next),
      .rdata_o(ram_rdata)
  );

  // the registers read zero from an empty log
  assign head = empty ? {ENTRY_W{1'b0}} : (head_from_ram_q ? ram_rdata : head_q);
  assign {head_layer_o, head_channel_o, head_tile_o, head_retry_o, head_kind_o, head_pixel_o,
          head_syndrome_o} = head;
  assign level_o = level_q;
  assign drop_o = push_i && full;

endmodule

module mnt_act_walk #(
    parameter integer N = 32
) (
    clk_i,
    rst_ni,
    cmd_layer_start_i,
    cmd_cfg_stride2_i,
    cmd_cfg_h_in_i,
    cmd_cfg_w_in_i,
    cfg_w_step_i,
    cfg_w_out_m1_i,
    cfg_w_out_one_i,
    seq_go_i,
    seq_addr_i,
    seq_dwrap_i,
    seq_ix_i,
    seq_iy_i,
    seq_ixw_i,
    seq_rem_i,
    seq_wrap_i,
    seq_pixm1_i,
    seq_one_i,
    seq_tile_first_i,
    seq_tile_last_i,
    seq_cg_last_i,
    seq_slot_i,
    seq_bank_i,
    seq_tag_i,
    walk_rd_en_o,
    walk_rd_addr_o,
    walk_cg_last_o,
    walk_valid_o,
    walk_pass_first_o,
    walk_pass_last_o,
    walk_tile_first_o,
    walk_tile_last_o,
    walk_bank_o,
    walk_pixel_o,
    walk_tag_o,
    walk_slot_o,
    walk_busy_o
);

  /* verilator lint_off UNUSEDPARAM */
  // shared size list, not every entry is used here
  `include "mnt_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer A = SP_ADDR_W;
  localparam integer XY_W = (DIM_W + 2 > SP_ADDR_W) ? DIM_W + 2 : SP_ADDR_W;
  localparam integer BANK_W = SP_ADDR_W - 3;

  input wire clk_i;
  input wire rst_ni;
  input wire cmd_layer_start_i;
  input wire cmd_cfg_stride2_i;
  input wire [DIM_W-1:0] cmd_cfg_h_in_i;
  input wire [DIM_W-1:0] cmd_cfg_w_in_i;
  input wire [A-1:0] cfg_w_step_i;
  input wire [DIM_W-1:0] cfg_w_out_m1_i;
  input wire cfg_w_out_one_i;
  input wire seq_go_i;
  input wire [A-1:0] seq_addr_i;
  input wire [A-1:0] seq_dwrap_i;
  input wire [XY_W-1:0] seq_ix_i;
  input wire [XY_W-1:0] seq_iy_i;
  input wire [XY_W-1:0] seq_ixw_i;
  input wire [DIM_W-1:0] seq_rem_i;
  input wire seq_wrap_i;
  input wire [PIX_W-1:0] seq_pixm1_i;
  input wire seq_one_i;
  input wire seq_tile_first_i;
  input wire seq_tile_last_i;
  input wire seq_cg_last_i;
  input wire [SLOT_W-1:0] seq_slot_i;
  input wire seq_bank_i;
  input wire [1:0] seq_tag_i;
  output wire [SP_BANKS-1:0] walk_rd_en_o;
  output wire [BANK_W-1:0] walk_rd_addr_o;
  output wire walk_cg_last_o;
  output wire walk_valid_o;
  output wire walk_pass_first_o;
  output wire walk_pass_last_o;
  output wire walk_tile_first_o;
  output wire walk_tile_last_o;
  output wire walk_bank_o;
  output wire [PIX_W-1:0] walk_pixel_o;
  output wire [1:0] walk_tag_o;
  output wire [SLOT_W-1:0] walk_slot_o;
  output wire walk_busy_o;

  wire [A-1:0] step_a = {{(A - 2) {1'b0}}, cmd_cfg_stride2_i, !cmd_cfg_stride2_i};
  wire [XY_W-1:0] step_xy = {{(XY_W - 2) {1'b0}}, cmd_cfg_stride2_i, !cmd_cfg_stride2_i};

  // pixel walk, raster order from the origin, wrapping at W_out
  reg wk_valid_q;
  reg wk_first_q;
  reg wk_last_q;
  reg [PIX_W-1:0] wk_pixel_q;
  reg [PIX_W-1:0] wk_left_q;
  reg [A-1:0] wk_addr_q;
  reg [A-1:0] wk_row_q;
  reg [XY_W-1:0] wk_ix_q;
  reg [XY_W-1:0] wk_iy_q;
  reg [XY_W-1:0] wk_ixw_q;
  reg [DIM_W-1:0] wk_rem_q;
  reg wk_wrap_q;
  reg wk_tile_first_q;
  reg wk_tile_last_q;
  reg wk_cg_last_q;
  reg [SLOT_W-1:0] wk_slot_q;
  reg wk_bank_q;
  reg [1:0] wk_tag_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wk_valid_q      <= 1'b0;
      wk_first_q      <= 1'b0;
      wk_last_q       <= 1'b0;
      wk_pixel_q      <= {PIX_W{1'b0}};
      wk_left_q       <= {PIX_W{1'b0}};
      wk_addr_q       <= {A{1'b0}};
      wk_row_q        <= {A{1'b0}};
      wk_ix_q         <= {XY_W{1'b0}};
      wk_iy_q         <= {XY_W{1'b0}};
      wk_ixw_q        <= {XY_W{1'b0}};
      wk_rem_q        <= {DIM_W{1'b0}};
      wk_wrap_q       <= 1'b0;
      wk_tile_first_q <= 1'b0;
      wk_tile_last_q  <= 1'b0;
      wk_cg_last_q    <= 1'b0;
      wk_slot_q       <= {SLOT_W{1'b0}};
      wk_bank_q       <= 1'b0;
      wk_tag_q        <= 2'd0;
    end else if (cmd_layer_start_i) begin
      wk_valid_q <= 1'b0;
    end else if (seq_go_i) begin
      wk_valid_q      <= 1'b1;
      wk_first_q      <= 1'b1;
      wk_last_q       <= seq_one_i;
      wk_pixel_q      <= {PIX_W{1'b0}};
      wk_left_q       <= seq_pixm1_i;
      wk_addr_q       <= seq_addr_i;
      wk_row_q        <= seq_addr_i + seq_dwrap_i;
      wk_ix_q         <= seq_ix_i;
      wk_iy_q         <= seq_iy_i;
      wk_ixw_q        <= seq_ixw_i;
      wk_rem_q        <= seq_rem_i;
      wk_wrap_q       <= seq_wrap_i;
      wk_tile_first_q <= seq_tile_first_i;
      wk_tile_last_q  <= seq_tile_last_i;
      wk_cg_last_q    <= seq_cg_last_i;
      wk_slot_q       <= seq_slot_i;
      wk_bank_q       <= seq_bank_i;
      wk_tag_q        <= seq_tag_i;
    end else if (wk_valid_q) begin
      if (wk_last_q) begin
        wk_valid_q <= 1'b0;
      end else begin
        wk_first_q <= 1'b0;
        wk_pixel_q <= wk_pixel_q + {{(PIX_W - 1) {1'b0}}, 1'b1};
        wk_left_q  <= wk_left_q - {{(PIX_W - 1) {1'b0}}, 1'b1};
        wk_last_q  <= (wk_left_q == {{(PIX_W - 1) {1'b0}}, 1'b1});
        if (wk_wrap_q) begin
          wk_addr_q <= wk_row_q;
          wk_row_q  <= wk_row_q + cfg_w_step_i;
          wk_ix_q   <= wk_ixw_q;
          wk_iy_q   <= wk_iy_q + step_xy;
          wk_rem_q  <= cfg_w_out_m1_i;
          wk_wrap_q <= cfg_w_out_one_i;
        end else begin
          wk_addr_q <= wk_addr_q + step_a;
          wk_ix_q   <= wk_ix_q + step_xy;
          wk_rem_q  <= wk_rem_q - {{(DIM_W - 1) {1'b0}}, 1'b1};
          wk_wrap_q <= (wk_rem_q == {{(DIM_W - 1) {1'b0}}, 1'b1});
        end
      end
    end
  end

  // padding test and bank decode
  wire ix_in = !wk_ix_q[XY_W-1] && (wk_ix_q[XY_W-2:0] < {{(XY_W - 1 - DIM_W) {1'b0}}, cmd_cfg_w_in_i});
  wire iy_in = !wk_iy_q[XY_W-1] && (wk_iy_q[XY_W-2:0] < {{(XY_W - 1 - DIM_W) {1'b0}}, cmd_cfg_h_in_i});
  wire rd = wk_valid_q && ix_in && iy_in;

  reg [SP_BANKS-1:0] rd_en_s1;
  reg [BANK_W-1:0] rd_addr_s1;
  reg valid_s1;
  reg pass_first_s1;
  reg pass_last_s1;
  reg tile_first_s1;
  reg tile_last_s1;
  reg cg_last_s1;
  reg bank_s1;
  reg [PIX_W-1:0] pixel_s1;
  reg [1:0] tag_s1;
  reg [SLOT_W-1:0] slot_s1;

  reg valid_s2;
  reg pass_first_s2;
  reg pass_last_s2;
  reg tile_first_s2;
  reg tile_last_s2;
  reg bank_s2;
  reg [PIX_W-1:0] pixel_s2;
  reg [1:0] tag_s2;
  reg [SLOT_W-1:0] slot_s2;

  reg valid_s3;
  reg pass_first_s3;
  reg pass_last_s3;
  reg tile_first_s3;
  reg tile_last_s3;
  reg bank_s3;
  reg [PIX_W-1:0] pixel_s3;
  reg [1:0] tag_s3;
  reg [SLOT_W-1:0] slot_s3;

  reg valid_s4;
  reg pass_first_s4;
  reg pass_last_s4;
  reg tile_first_s4;
  reg tile_last_s4;
  reg bank_s4;
  reg [PIX_W-1:0] pixel_s4;
  reg [1:0] tag_s4;
  reg [SLOT_W-1:0] slot_s4;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_en_s1      <= {SP_BANKS{1'b0}};
      rd_addr_s1    <= {BANK_W{1'b0}};
      valid_s1      <= 1'b0;
      pass_first_s1 <= 1'b0;
      pass_last_s1  <= 1'b0;
      tile_first_s1 <= 1'b0;
      tile_last_s1  <= 1'b0;
      cg_last_s1    <= 1'b0;
      bank_s1       <= 1'b0;
      pixel_s1      <= {PIX_W{1'b0}};
      tag_s1        <= 2'd0;
      slot_s1       <= {SLOT_W{1'b0}};
      valid_s2      <= 1'b0;
      pass_first_s2 <= 1'b0;
      pass_last_s2  <= 1'b0;
      tile_first_s2 <= 1'b0;
      tile_last_s2  <= 1'b0;
      bank_s2       <= 1'b0;
      pixel_s2      <= {PIX_W{1'b0}};
      tag_s2        <= 2'd0;
      slot_s2       <= {SLOT_W{1'b0}};
      valid_s3      <= 1'b0;
      pass_first_s3 <= 1'b0;
      pass_last_s3  <= 1'b0;
      tile_first_s3 <= 1'b0;
      tile_last_s3  <= 1'b0;
      bank_s3       <= 1'b0;
      pixel_s3      <= {PIX_W{1'b0}};
      tag_s3        <= 2'd0;
      slot_s3       <= {SLOT_W{1'b0}};
      valid_s4      <= 1'b0;
      pass_first_s4 <= 1'b0;
      pass_last_s4  <= 1'b0;
      tile_first_s4 <= 1'b0;
      tile_last_s4  <= 1'b0;
      bank_s4       <= 1'b0;
      pixel_s4      <= {PIX_W{1'b0}};
      tag_s4        <= 2'd0;
      slot_s4       <= {SLOT_W{1'b0}};
    end else begin
      rd_en_s1      <= rd ? ({{(SP_BANKS - 1) {1'b0}}, 1'b1} << wk_addr_q[2:0]) : {SP_BANKS{1'b0}};
      rd_addr_s1    <= wk_addr_q[A-1:3];
      valid_s1      <= wk_valid_q;
      pass_first_s1 <= wk_valid_q && wk_first_q;
      pass_last_s1  <= wk_valid_q && wk_last_q;
      tile_first_s1 <= wk_valid_q && wk_tile_first_q;
      tile_last_s1  <= wk_valid_q && wk_tile_last_q;
      cg_last_s1    <= wk_valid_q && wk_cg_last_q;
      bank_s1       <= wk_valid_q && wk_bank_q;
      pixel_s1      <= wk_valid_q ? wk_pixel_q : {PIX_W{1'b0}};
      tag_s1        <= wk_valid_q ? wk_tag_q : 2'd0;
      slot_s1       <= wk_valid_q ? wk_slot_q : {SLOT_W{1'b0}};

      valid_s2      <= valid_s1;
      pass_first_s2 <= pass_first_s1;
      pass_last_s2  <= pass_last_s1;
      tile_first_s2 <= tile_first_s1;
      tile_last_s2  <= tile_last_s1;
      bank_s2       <= bank_s1;
      pixel_s2      <= pixel_s1;
      tag_s2        <= tag_s1;
      slot_s2       <= slot_s1;

      valid_s3      <= valid_s2;
      pass_first_s3 <= pass_first_s2;
      pass_last_s3  <= pass_last_s2;
      tile_first_s3 <= tile_first_s2;
      tile_last_s3  <= tile_last_s2;
      bank_s3       <= bank_s2;
      pixel_s3      <= pixel_s2;
      tag_s3        <= tag_s2;
      slot_s3       <= slot_s2;

      valid_s4      <= valid_s3;
      pass_first_s4 <= pass_first_s3;
      pass_last_s4  <= pass_last_s3;
      tile_first_s4 <= tile_first_s3;
      tile_last_s4  <= tile_last_s3;
      bank_s4       <= bank_s3;
      pixel_s4      <= pixel_s3;
      tag_s4        <= tag_s3;
      slot_s4       <= slot_s3;
    end
  end

  assign walk_rd_en_o      = rd_en_s1;
  assign walk_rd_addr_o    = rd_addr_s1;
  assign walk_cg_last_o    = cg_last_s1;
  assign walk_valid_o      = valid_s4;
  assign walk_pass_first_o = pass_first_s4;
  assign walk_pass_last_o  = pass_last_s4;
  assign walk_tile_first_o = tile_first_s4;
  assign walk_tile_last_o  = tile_last_s4;
  assign walk_bank_o       = bank_s4;
  assign walk_pixel_o      = pixel_s4;
  assign walk_tag_o        = tag_s4;
  assign walk_slot_o       = slot_s4;
  assign walk_busy_o       = wk_valid_q || valid_s1 || valid_s2 || valid_s3 || valid_s4;

endmodule

module mnt_acc_lane #(
    parameter integer N = 32,
    parameter integer IN_W = 21
) (
    input wire clk_i,
    input wire rst_ni,

    input wire                   sb_valid_i,
    input wire                   sb_pass_first_i,
    input wire                   sb_tile_first_i,
    input wire                   sb_tile_last_i,
    input wire                   sb_bank_i,
    input wire [$clog2(8*N)-1:0] sb_pixel_i,
    input wire [       IN_W-1:0] psum_i,

    output wire                   sb_valid_o,
    output wire                   sb_pass_first_o,
    output wire                   sb_tile_first_o,
    output wire                   sb_tile_last_o,
    output wire                   sb_bank_o,
    output wire [$clog2(8*N)-1:0] sb_pixel_o,

    output wire                   fin_valid_o,
    output wire                   fin_first_o,
    output wire                   fin_last_o,
    output wire                   fin_bank_o,
    output wire [$clog2(8*N)-1:0] fin_pixel_o,
    output wire [           31:0] fin_value_o,

    input wire                   drain_en_i,
    input wire                   drain_bank_i,
    input wire [$clog2(8*N)-1:0] drain_pixel_i,

    input wire                   fix_rd_en_i,
    input wire                   fix_wr_en_i,
    input wire                   fix_bank_i,
    input wire [$clog2(8*N)-1:0] fix_pixel_i,
    input wire [           31:0] fix_data_i,

    output wire [2*32-1:0] ram_rdata_o,
    output wire            active_o
);

  // shared sizes, only some are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "mnt_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer BANKS = 2;

  // arrival stage
  reg valid_s1;
  reg pass_first_s1;
  reg tile_first_s1;
  reg tile_last_s1;
  reg bank_s1;
  reg [PIX_W-1:0] pixel_s1;
  reg [IN_W-1:0] psum_s1;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s1 <= 1'b0;
      pass_first_s1 <= 1'b0;
      tile_first_s1 <= 1'b0;
      tile_last_s1 <= 1'b0;
    end else begin
      valid_s1 <= sb_valid_i;
      pass_first_s1 <= sb_valid_i && sb_pass_first_i;
      tile_first_s1 <= sb_valid_i && sb_tile_first_i;
      tile_last_s1 <= sb_valid_i && sb_tile_last_i;
    end
  end

  always @(posedge clk_i) begin
    if (sb_valid_i) begin
      bank_s1  <= sb_bank_i;
      pixel_s1 <= sb_pixel_i;
      psum_s1  <= psum_i;
    end
  end

  // read-modify-write
  wire [ACC_W-1:0] rdata[0:BANKS-1];
  wire [ACC_W-1:0] old_word = bank_s1 ? rdata[1] : rdata[0];
  wire [ACC_W-1:0] base_word = tile_first_s1 ? {ACC_W{1'b0}} : old_word;
  wire [ACC_W-1:0] psum_ext = {{(ACC_W - IN_W) {psum_s1[IN_W-1]}}, psum_s1};
  wire [ACC_W-1:0] sum_next = base_word + psum_ext;

  reg valid_s2;
  reg pass_first_s2;
  reg tile_last_s2;
  reg bank_s2;
  reg [PIX_W-1:0] pixel_s2;
  reg [ACC_W-1:0] sum_s2;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s2 <= 1'b0;
      pass_first_s2 <= 1'b0;
      tile_last_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
      pass_first_s2 <= pass_first_s1;
      tile_last_s2 <= tile_last_s1;
    end
  end

  always @(posedge clk_i) begin
    if (valid_s1) begin
      bank_s2  <= bank_s1;
      pixel_s2 <= pixel_s1;
      sum_s2   <= sum_next;
    end
  end

  // bank ports
  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      wire rmw_rd = sb_valid_i && !sb_tile_first_i && (sb_bank_i == bank);
      wire rmw_wr = valid_s2 && (bank_s2 == bank);
      wire fix_rd = fix_rd_en_i && (fix_bank_i == bank);
      wire fix_wr = fix_wr_en_i && (fix_bank_i == bank);
      wire drain_rd = drain_en_i && (drain_bank_i == bank);

      wire rd_en = rmw_rd || fix_rd || drain_rd;
      wire [PIX_W-1:0] rd_addr = rmw_rd ? sb_pixel_i : (fix_rd ? fix_pixel_i : drain_pixel_i);
      wire wr_en = rmw_wr || fix_wr;
      wire [PIX_W-1:0] wr_addr = rmw_wr ? pixel_s2 : fix_pixel_i;
      wire [ACC_W-1:0] wr_data = rmw_wr ? sum_s2 : fix_data_i;

      mnt_ram_1r1w #(
          .WIDTH(ACC_W),
          .DEPTH(TILE_PIX)
      ) u_ram (
          .clk_i  (clk_i),
          .we_i   (wr_en),
          .waddr_i(wr_addr),
          .wdata_i(wr_data),
          .re_i   (rd_en),
          .raddr_i(rd_addr),
          .rdata_o(rdata[bank])
      );

      assign ram_rdata_o[bank*ACC_W+:ACC_W] = rdata[bank];
    end
  endgenerate

  // sideband to the next lane
  assign sb_valid_o = valid_s1;
  assign sb_pass_first_o = pass_first_s1;
  assign sb_tile_first_o = tile_first_s1;
  assign sb_tile_last_o = tile_last_s1;
  assign sb_bank_o = bank_s1;
  assign sb_pixel_o = pixel_s1;

  // final values, the next pixel is one stage behind
  assign fin_valid_o = valid_s2 && tile_last_s2;
  assign fin_first_o = pass_first_s2;
  assign fin_last_o = !(valid_s1 && !pass_first_s1);
  assign fin_bank_o = bank_s2;
  assign fin_pixel_o = pixel_s2;
  assign fin_value_o = sum_s2;

  assign active_o = valid_s1 || valid_s2;

endmodule

module mnt_acc_cmp #(
    parameter integer N = 32
) (
    input wire clk_i,
    input wire rst_ni,

    input wire                   a_col_valid_i,
    input wire                   a_col_first_i,
    input wire                   a_col_last_i,
    input wire                   a_col_bank_i,
    input wire [$clog2(8*N)-1:0] a_col_pixel_i,
    input wire [           31:0] a_col_syn_i,
    input wire                   b_col_valid_i,
    input wire                   b_col_first_i,
    input wire                   b_col_last_i,
    input wire                   b_col_bank_i,
    input wire [$clog2(8*N)-1:0] b_col_pixel_i,
    input wire [           31:0] b_col_syn_i,

    input wire            a_row_valid_i,
    input wire [N*32-1:0] a_row_syn_i,
    input wire            b_row_valid_i,
    input wire [N*32-1:0] b_row_syn_i,

    output wire col_diff_valid_o,
    output wire col_diff_bank_o,
    output wire col_diff_o,

    output wire row_diff_valid_o,
    output wire row_diff_o
);

  // shared sizes, only some are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "mnt_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  // column syndromes as they leave the checksum lane
  wire col_sideband_diff = (a_col_first_i != b_col_first_i) || (a_col_last_i != b_col_last_i) ||
      (a_col_bank_i != b_col_bank_i) || (a_col_pixel_i != b_col_pixel_i);
  wire col_zero_diff = (|a_col_syn_i) != (|b_col_syn_i);
  wire col_diff = (a_col_valid_i != b_col_valid_i) ||
      (a_col_valid_i && (col_sideband_diff || col_zero_diff));

  reg col_diff_valid_q;
  reg col_diff_bank_q;
  reg col_diff_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      col_diff_valid_q <= 1'b0;
      col_diff_bank_q <= 1'b0;
      col_diff_q <= 1'b0;
    end else begin
      col_diff_valid_q <= a_col_valid_i || b_col_valid_i;
      col_diff_bank_q <= a_col_valid_i ? a_col_bank_i : b_col_bank_i;
      col_diff_q <= col_diff;
    end
  end

  assign col_diff_valid_o = col_diff_valid_q;
  assign col_diff_bank_o = col_diff_bank_q;
  assign col_diff_o = col_diff_q;

  // row syndromes, zero tests first
  reg [N-1:0] a_row_nz_s1;
  reg [N-1:0] b_row_nz_s1;
  reg row_valid_s1;
  reg row_sync_diff_s1;

  integer lane;
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_valid_s1 <= 1'b0;
      row_sync_diff_s1 <= 1'b0;
    end else begin
      row_valid_s1 <= a_row_valid_i || b_row_valid_i;
      row_sync_diff_s1 <= a_row_valid_i != b_row_valid_i;
    end
  end

  always @(posedge clk_i) begin
    if (a_row_valid_i || b_row_valid_i) begin
      for (lane = 0; lane < N; lane = lane + 1) begin
        a_row_nz_s1[lane] <= |a_row_syn_i[lane*ACC_W+:ACC_W];
        b_row_nz_s1[lane] <= |b_row_syn_i[lane*ACC_W+:ACC_W];
      end
    end
  end

  reg row_diff_valid_q;
  reg row_diff_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_diff_valid_q <= 1'b0;
      row_diff_q <= 1'b0;
    end else begin
      row_diff_valid_q <= row_valid_s1;
      row_diff_q <= row_valid_s1 && (row_sync_diff_s1 || (|(a_row_nz_s1 ^ b_row_nz_s1)));
    end
  end

  assign row_diff_valid_o = row_diff_valid_q;
  assign row_diff_o = row_diff_q;

endmodule

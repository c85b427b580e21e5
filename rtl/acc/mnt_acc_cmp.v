module mnt_acc_cmp #(
    parameter integer N = 32,
    parameter integer GROUP = 4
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

    input wire                row_start_i,
    input wire                a_row_valid_i,
    input wire                a_row_last_i,
    input wire [GROUP*32-1:0] a_row_syn_i,
    input wire                b_row_valid_i,
    input wire                b_row_last_i,
    input wire [GROUP*32-1:0] b_row_syn_i,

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

  // row syndromes a group at a time, any difference up to copy A's last group counts
  wire [GROUP-1:0] a_row_nz;
  wire [GROUP-1:0] b_row_nz;

  genvar member;
  generate
    for (member = 0; member < GROUP; member = member + 1) begin : g_member
      assign a_row_nz[member] = |a_row_syn_i[member*ACC_W+:ACC_W];
      assign b_row_nz[member] = |b_row_syn_i[member*ACC_W+:ACC_W];
    end
  endgenerate

  wire row_sync_diff = (a_row_valid_i != b_row_valid_i) || (a_row_last_i != b_row_last_i);
  wire row_mismatch = row_sync_diff || (a_row_valid_i && (a_row_nz != b_row_nz));
  wire row_end = a_row_valid_i && a_row_last_i;

  reg row_acc_q;
  reg row_diff_valid_q;
  reg row_diff_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_acc_q <= 1'b0;
      row_diff_valid_q <= 1'b0;
      row_diff_q <= 1'b0;
    end else begin
      row_acc_q <= !(row_start_i || row_end) && (row_acc_q || row_mismatch);
      row_diff_valid_q <= row_end;
      row_diff_q <= row_end && (row_acc_q || row_mismatch);
    end
  end

  assign row_diff_valid_o = row_diff_valid_q;
  assign row_diff_o = row_diff_q;

endmodule

module mnt_acc_syn #(
    parameter integer N = 32,
    parameter integer COPY = 0
) (
    input wire clk_i,
    input wire rst_ni,

    input wire [            N:0] fin_valid_i,
    input wire [            N:0] fin_first_i,
    input wire [            N:0] fin_last_i,
    input wire [   (N+1)*32-1:0] fin_value_i,
    input wire                   col_bank_i,
    input wire [$clog2(8*N)-1:0] col_pixel_i,

    input wire            ref_load_i,
    input wire [N*32-1:0] ref_i,

    output wire                   col_valid_o,
    output wire                   col_first_o,
    output wire                   col_last_o,
    output wire                   col_bank_o,
    output wire [$clog2(8*N)-1:0] col_pixel_o,
    output wire [           31:0] col_syn_o,

    output wire            row_valid_o,
    output wire [N*32-1:0] row_syn_o
);

  // shared sizes, only some are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "mnt_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  // copy A subtracts, copy B compares bit by bit, both are zero exactly when the sums agree
  localparam integer COPY_A = 0;

  // column sums along the data lanes
  wire [N*ACC_W-1:0] col_run;

  genvar lane;
  generate
    for (lane = 0; lane < N; lane = lane + 1) begin : g_col
      wire [ACC_W-1:0] value = fin_value_i[lane*ACC_W+:ACC_W];
      reg  [ACC_W-1:0] col_sum_q;

      if (lane == 0) begin : g_head
        always @(posedge clk_i) begin
          if (fin_valid_i[lane]) begin
            col_sum_q <= value;
          end
        end
      end else begin : g_link
        wire [ACC_W-1:0] col_prev = col_run[(lane-1)*ACC_W+:ACC_W];
        always @(posedge clk_i) begin
          if (fin_valid_i[lane]) begin
            col_sum_q <= col_prev + value;
          end
        end
      end

      assign col_run[lane*ACC_W+:ACC_W] = col_sum_q;
    end
  endgenerate

  // checksum lane
  wire [ACC_W-1:0] col_data = col_run[(N-1)*ACC_W+:ACC_W];
  wire [ACC_W-1:0] col_check = fin_value_i[N*ACC_W+:ACC_W];
  wire [ACC_W-1:0] col_syn_next;

  generate
    if (COPY == COPY_A) begin : g_col_sub
      assign col_syn_next = col_data - col_check;
    end else begin : g_col_cmp
      assign col_syn_next = col_data ^ col_check;
    end
  endgenerate

  reg col_valid_q;
  reg col_first_q;
  reg col_last_q;
  reg col_bank_q;
  reg [PIX_W-1:0] col_pixel_q;
  reg [ACC_W-1:0] col_syn_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      col_valid_q <= 1'b0;
      col_first_q <= 1'b0;
      col_last_q  <= 1'b0;
    end else begin
      col_valid_q <= fin_valid_i[N];
      col_first_q <= fin_valid_i[N] && fin_first_i[N];
      col_last_q  <= fin_valid_i[N] && fin_last_i[N];
    end
  end

  always @(posedge clk_i) begin
    if (fin_valid_i[N]) begin
      col_bank_q  <= col_bank_i;
      col_pixel_q <= col_pixel_i;
      col_syn_q   <= col_syn_next;
    end
  end

  assign col_valid_o = col_valid_q;
  assign col_first_o = col_first_q;
  assign col_last_o  = col_last_q;
  assign col_bank_o  = col_bank_q;
  assign col_pixel_o = col_pixel_q;
  assign col_syn_o   = col_syn_q;

  // the reference lands in the syndrome register and is combined with the snapshot a cycle later
  reg row_load_s1;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_load_s1 <= 1'b0;
    end else begin
      row_load_s1 <= ref_load_i;
    end
  end

  // row sums, snapshot at the lane's last pixel
  generate
    for (lane = 0; lane < N; lane = lane + 1) begin : g_row
      wire [ACC_W-1:0] value = fin_value_i[lane*ACC_W+:ACC_W];
      reg  [ACC_W-1:0] row_sum_q;
      reg  [ACC_W-1:0] row_snap_q;
      reg  [ACC_W-1:0] row_syn_q;

      wire [ACC_W-1:0] row_base = fin_first_i[lane] ? {ACC_W{1'b0}} : row_sum_q;
      wire [ACC_W-1:0] row_next = row_base + value;
      wire [ACC_W-1:0] row_syn_next;

      if (COPY == COPY_A) begin : g_row_sub
        assign row_syn_next = row_snap_q - row_syn_q;
      end else begin : g_row_cmp
        assign row_syn_next = row_snap_q ^ row_syn_q;
      end

      always @(posedge clk_i) begin
        if (fin_valid_i[lane]) begin
          row_sum_q <= row_next;
        end
        if (fin_valid_i[lane] && fin_last_i[lane]) begin
          row_snap_q <= row_next;
        end
        if (ref_load_i) begin
          row_syn_q <= ref_i[lane*ACC_W+:ACC_W];
        end else if (row_load_s1) begin
          row_syn_q <= row_syn_next;
        end
      end

      assign row_syn_o[lane*ACC_W+:ACC_W] = row_syn_q;
    end
  endgenerate

  reg row_valid_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_valid_q <= 1'b0;
    end else begin
      row_valid_q <= row_load_s1;
    end
  end

  assign row_valid_o = row_valid_q;

endmodule

module mnt_acc_syn #(
    parameter integer N = 32,
    parameter integer COPY = 0,
    parameter integer GROUP = 4
) (
    input wire clk_i,
    input wire rst_ni,
    input wire clear_i,

    input wire [            N:0] fin_valid_i,
    input wire [            N:0] fin_first_i,
    input wire [            N:0] fin_last_i,
    input wire [   (N+1)*32-1:0] fin_value_i,
    input wire                   col_bank_i,
    input wire [$clog2(8*N)-1:0] col_pixel_i,

    input wire            row_start_i,
    input wire [N*32-1:0] ref_i,

    output wire                   col_valid_o,
    output wire                   col_first_o,
    output wire                   col_last_o,
    output wire                   col_bank_o,
    output wire [$clog2(8*N)-1:0] col_pixel_o,
    output wire [           31:0] col_syn_o,

    output wire                row_valid_o,
    output wire                row_last_o,
    output wire [GROUP*32-1:0] row_syn_o
);

  // shared sizes, only some are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "mnt_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  // copy A subtracts, copy B compares bit by bit, both are zero exactly when the sums agree
  localparam integer COPY_A = 0;
  localparam integer ROUNDS = N / GROUP;
  localparam integer ROUND_W = (ROUNDS > 1) ? $clog2(ROUNDS) : 1;
  localparam integer ROUND_LAST = ROUNDS - 1;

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

  // row sums, snapshot at the lane's last pixel
  wire [N*ACC_W-1:0] row_snap;

  generate
    for (lane = 0; lane < N; lane = lane + 1) begin : g_row
      wire [ACC_W-1:0] value = fin_value_i[lane*ACC_W+:ACC_W];
      reg  [ACC_W-1:0] row_sum_q;
      reg  [ACC_W-1:0] row_snap_q;

      wire [ACC_W-1:0] row_base = fin_first_i[lane] ? {ACC_W{1'b0}} : row_sum_q;
      wire [ACC_W-1:0] row_next = row_base + value;

      always @(posedge clk_i) begin
        if (fin_valid_i[lane]) begin
          row_sum_q <= row_next;
        end
        if (fin_valid_i[lane] && fin_last_i[lane]) begin
          row_snap_q <= row_next;
        end
      end

      assign row_snap[lane*ACC_W+:ACC_W] = row_snap_q;
    end
  endgenerate

  // row syndromes a group of lanes per cycle, the reference is held at the handoff until the end
  reg read_q;
  reg [ROUND_W-1:0] round_q;
  wire read_last = read_q && (round_q == ROUND_LAST[ROUND_W-1:0]);

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q  <= 1'b0;
      round_q <= {ROUND_W{1'b0}};
    end else if (clear_i) begin
      read_q  <= 1'b0;
      round_q <= {ROUND_W{1'b0}};
    end else if (row_start_i) begin
      read_q  <= 1'b1;
      round_q <= {ROUND_W{1'b0}};
    end else if (read_q) begin
      read_q  <= !read_last;
      round_q <= round_q + {{(ROUND_W - 1) {1'b0}}, 1'b1};
    end
  end

  wire [GROUP*ACC_W-1:0] snap_group = row_snap[round_q*GROUP*ACC_W+:GROUP*ACC_W];
  wire [GROUP*ACC_W-1:0] ref_group = ref_i[round_q*GROUP*ACC_W+:GROUP*ACC_W];
  wire [GROUP*ACC_W-1:0] syn_group;

  genvar member;
  generate
    for (member = 0; member < GROUP; member = member + 1) begin : g_member
      wire [ACC_W-1:0] snap = snap_group[member*ACC_W+:ACC_W];
      wire [ACC_W-1:0] ref_word = ref_group[member*ACC_W+:ACC_W];

      if (COPY == COPY_A) begin : g_sub
        assign syn_group[member*ACC_W+:ACC_W] = snap - ref_word;
      end else begin : g_cmp
        assign syn_group[member*ACC_W+:ACC_W] = snap ^ ref_word;
      end
    end
  endgenerate

  reg row_valid_q;
  reg row_last_q;
  reg [GROUP*ACC_W-1:0] row_syn_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_valid_q <= 1'b0;
      row_last_q  <= 1'b0;
    end else begin
      row_valid_q <= read_q && !clear_i;
      row_last_q  <= read_last && !clear_i;
    end
  end

  always @(posedge clk_i) begin
    if (read_q) begin
      row_syn_q <= syn_group;
    end
  end

  assign row_valid_o = row_valid_q;
  assign row_last_o  = row_last_q;
  assign row_syn_o   = row_syn_q;

endmodule

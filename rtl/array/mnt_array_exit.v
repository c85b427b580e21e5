module mnt_array_exit #(
    parameter integer N = 32
) (
    input wire clk_i,
    input wire rst_ni,

    input wire in_valid_i,
    input wire in_first_i,
    input wire in_bank_i,

    input wire [8*N-1:0] act_i,
    input wire           valid_i,
    input wire           first_i,
    input wire           next_valid_i,
    input wire           next_first_i,
    input wire           bank_i,

    input wire                               isum_valid_i,
    input wire [8+$clog2(8*N)+$clog2(N)-1:0] isum_i,

    output wire       idle_o,
    output wire [1:0] err_o
);

  // shared sizes, only some are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "mnt_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer COL_W = 8 + LOG_N;
  // entries live from the last pixel until its total leaves the column adder, 2N + 2 cycles later
  localparam integer DEPTH = 1 << $clog2((2 * N + 1) / PASS_MIN_PERIOD + 2);
  localparam integer IDX_W = $clog2(DEPTH);
  localparam integer PTR_W = IDX_W + 1;
  // from the cycle after a pass's last pixel to the last cycle its sums may come
  localparam integer DUE_DELAY = ISUM_MAX_LAT - 1;
  localparam integer IDLE_CYCLES = 2 * N + 4;
  localparam integer IDLE_W = $clog2(IDLE_CYCLES + 1);
  localparam [IDLE_W-1:0] IDLE_LAST = IDLE_CYCLES[IDLE_W-1:0];

  genvar r;

  // column adder, row r adds its byte one cycle after row r - 1 so that the skew is undone
  generate
    for (r = 0; r < N; r = r + 1) begin : g_col
      localparam integer SUM_W = 8 + $clog2(r + 1);

      reg [SUM_W-1:0] sum_q;

      wire [7:0] act = act_i[8*r+:8];

      if (r == 0) begin : g_top
        always @(posedge clk_i) begin
          sum_q <= act;
        end
      end else begin : g_chain
        localparam integer IN_W = 8 + $clog2(r);

        wire [ IN_W-1:0] sum_in = g_col[r-1].sum_q;
        wire [SUM_W-1:0] sum_ext = {{(SUM_W - IN_W + 1) {sum_in[IN_W-1]}}, sum_in[IN_W-2:0]};
        wire [SUM_W-1:0] act_ext = {{(SUM_W - 7) {act[7]}}, act[6:0]};

        always @(posedge clk_i) begin
          sum_q <= sum_ext + act_ext;
        end
      end
    end
  endgenerate

  wire [COL_W-1:0] col = g_col[N-1].sum_q;
  wire [ISUM_TOTAL_W-1:0] col_ext = {{(ISUM_TOTAL_W - COL_W + 1) {col[COL_W-1]}}, col[COL_W-2:0]};

  // exit total of a pass, segmented by the record
  reg [ISUM_TOTAL_W-1:0] total_q;
  reg done_q;

  always @(posedge clk_i) begin
    if (valid_i) begin
      total_q <= first_i ? col_ext : total_q + col_ext;
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= 1'b0;
    end else begin
      done_q <= valid_i && (!next_valid_i || next_first_i);
    end
  end

  // input totals in pass order, a pass whose total has not come by the deadline is marked lost
  reg [ISUM_TOTAL_W-1:0] isum_q[0:DEPTH-1];
  reg [DEPTH-1:0] lost_q;
  reg [PTR_W-1:0] wr_ptr_q;
  reg [PTR_W-1:0] rd_ptr_q;
  reg [PTR_W-1:0] start_seq_q;
  reg [PTR_W-1:0] due_seq_q;
  reg [DUE_DELAY-1:0] due_q;
  reg in_valid_q;
  reg in_bank_q;
  reg [IDLE_W-1:0] idle_cnt_q;
  reg stray_s1;
  reg stray_bank_s1;
  reg [1:0] err_s1;

  // a count above the limit after an upset counts as idle
  wire idle = (idle_cnt_q >= IDLE_LAST);
  wire pass_start = in_valid_i && in_first_i;
  wire pass_end = in_valid_q && (!in_valid_i || in_first_i);
  wire full = (wr_ptr_q[IDX_W] != rd_ptr_q[IDX_W]) && (wr_ptr_q[IDX_W-1:0] == rd_ptr_q[IDX_W-1:0]);
  wire present = (rd_ptr_q != wr_ptr_q);

  // a one-pixel pass may bring its sums in its own cycle, and when idle only that pass is owed
  wire owed = pass_start || (!idle && (wr_ptr_q != start_seq_q));
  wire due = due_q[DUE_DELAY-1];
  wire isum_take = isum_valid_i && owed && !full;
  wire lost = due && (wr_ptr_q == due_seq_q) && !isum_take;
  wire lost_push = lost && !full;
  wire push = isum_take || lost_push;

  wire mismatch = !present || lost_q[rd_ptr_q[IDX_W-1:0]] ||
      (isum_q[rd_ptr_q[IDX_W-1:0]] != total_q);

  always @(posedge clk_i) begin
    if (isum_take) begin
      isum_q[wr_ptr_q[IDX_W-1:0]] <= isum_i;
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_q <= {DEPTH{1'b0}};
      wr_ptr_q <= {PTR_W{1'b0}};
      rd_ptr_q <= {PTR_W{1'b0}};
      start_seq_q <= {PTR_W{1'b0}};
      due_seq_q <= {PTR_W{1'b0}};
      due_q <= {DUE_DELAY{1'b0}};
      in_valid_q <= 1'b0;
      in_bank_q <= 1'b0;
      idle_cnt_q <= IDLE_LAST;
      stray_s1 <= 1'b0;
      stray_bank_s1 <= 1'b0;
      err_s1 <= 2'b00;
    end else begin
      if (push) begin
        lost_q[wr_ptr_q[IDX_W-1:0]] <= lost_push;
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end

      // idle resync after an upset of the queue control
      if (idle) begin
        rd_ptr_q <= wr_ptr_q;
        start_seq_q <= wr_ptr_q + pass_start;
        due_seq_q <= wr_ptr_q;
      end else begin
        if (done_q && present) begin
          rd_ptr_q <= rd_ptr_q + 1'b1;
        end
        if (pass_start) begin
          start_seq_q <= start_seq_q + 1'b1;
        end
        if (due) begin
          due_seq_q <= due_seq_q + 1'b1;
        end
      end

      due_q <= {due_q[DUE_DELAY-2:0], pass_end};
      in_valid_q <= in_valid_i;
      if (pass_start) begin
        in_bank_q <= in_bank_i;
      end
      if (in_valid_i) begin
        idle_cnt_q <= {IDLE_W{1'b0}};
      end else if (!idle) begin
        idle_cnt_q <= idle_cnt_q + 1'b1;
      end
      stray_s1 <= isum_valid_i && !isum_take;
      stray_bank_s1 <= in_bank_q;
      err_s1[0] <= (done_q && mismatch && !bank_i) || (stray_s1 && !stray_bank_s1);
      err_s1[1] <= (done_q && mismatch && bank_i) || (stray_s1 && stray_bank_s1);
    end
  end

  assign idle_o = idle;
  assign err_o  = err_s1;

endmodule

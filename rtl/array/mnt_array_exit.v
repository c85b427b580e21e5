module mnt_array_exit #(
    parameter integer N = 32
) (
    input wire clk_i,
    input wire rst_ni,

    input wire in_valid_i,
    input wire in_first_i,
    input wire in_bank_i,

    input wire [8*N-1:0] act_i,
    input wire [  N-1:0] valid_i,
    input wire [  N-1:0] first_i,
    input wire [  N-1:0] bank_i,
    input wire [  N-1:0] next_valid_i,
    input wire [  N-1:0] next_first_i,

    input wire                         isum_valid_i,
    input wire [N*(8+$clog2(8*N))-1:0] isum_i,

    output wire [1:0] err_o
);

  // shared sizes, only some are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "mnt_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  // entries live from the last pixel until the last row compares, 2N cycles later
  localparam integer DEPTH = 1 << $clog2((2 * N - 1) / PASS_MIN_PERIOD + 3);
  localparam integer IDX_W = $clog2(DEPTH);
  localparam integer PTR_W = IDX_W + 1;
  // from the cycle after a pass's last pixel to the last cycle its sums may come
  localparam integer DUE_DELAY = ISUM_MAX_LAT - 1;
  // cycles from a row's last sum to the latest visible input sum
  localparam integer ISUM_WAIT = ISUM_MAX_LAT - N - 1;
  localparam integer IDLE_CYCLES = 2 * N + 4;
  localparam integer IDLE_W = $clog2(IDLE_CYCLES + 1);
  localparam [IDLE_W-1:0] IDLE_LAST = IDLE_CYCLES[IDLE_W-1:0];

  reg [DEPTH-1:0] lost_q;
  reg [PTR_W-1:0] wr_ptr_q;
  reg [PTR_W-1:0] start_seq_q;
  reg [PTR_W-1:0] due_seq_q;
  reg [DUE_DELAY-1:0] due_q;
  reg in_valid_q;
  reg in_bank_q;
  reg [IDLE_W-1:0] idle_cnt_q;
  reg stray_s1;
  reg stray_bank_s1;
  reg [1:0] err_s2;

  wire [PTR_W-1:0] last_rd_ptr;
  wire [N-1:0] row_err0;
  wire [N-1:0] row_err1;

  wire idle = (idle_cnt_q == IDLE_LAST);
  wire pass_start = in_valid_i && in_first_i;
  wire pass_end = in_valid_q && (!in_valid_i || in_first_i);
  wire full = (wr_ptr_q[IDX_W] != last_rd_ptr[IDX_W]) &&
              (wr_ptr_q[IDX_W-1:0] == last_rd_ptr[IDX_W-1:0]);

  // a one-pixel pass may bring its sums in its own cycle, and when idle only that pass is owed
  wire owed = pass_start || (!idle && (wr_ptr_q != start_seq_q));

  // a pass whose sums have not come by the deadline gets an entry marked lost
  wire due = due_q[DUE_DELAY-1];
  wire isum_take = isum_valid_i && owed && !full;
  wire lost = due && (wr_ptr_q == due_seq_q) && !isum_take;
  wire lost_push = lost && !full;
  wire push = isum_take || lost_push;

  // input sum queue, one entry per pass in pass order, each row keeps its own sums
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_q <= {DEPTH{1'b0}};
      wr_ptr_q <= {PTR_W{1'b0}};
      start_seq_q <= {PTR_W{1'b0}};
      due_seq_q <= {PTR_W{1'b0}};
      due_q <= {DUE_DELAY{1'b0}};
      in_valid_q <= 1'b0;
      in_bank_q <= 1'b0;
      idle_cnt_q <= {IDLE_W{1'b0}};
      stray_s1 <= 1'b0;
      stray_bank_s1 <= 1'b0;
    end else begin
      if (push) begin
        lost_q[wr_ptr_q[IDX_W-1:0]] <= lost_push;
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end

      // idle resync after an upset of the queue control
      if (idle) begin
        start_seq_q <= wr_ptr_q + pass_start;
        due_seq_q   <= wr_ptr_q;
      end else begin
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
    end
  end

  genvar r;
  genvar h;
  generate
    for (r = 0; r < N; r = r + 1) begin : g_row
      localparam integer HOLD = (ISUM_WAIT > r) ? ISUM_WAIT - r : 0;

      reg [ISUM_W-1:0] isum_q[0:DEPTH-1];
      reg [ISUM_W-1:0] sum_q;
      reg done_q;
      reg bank_q;
      reg [PTR_W-1:0] rd_ptr_q;
      reg [1:0] err_s1;

      wire [7:0] act = act_i[8*r+:8];
      wire [ISUM_W-1:0] act_ext = {{(ISUM_W - 7) {act[7]}}, act[6:0]};
      wire [ISUM_W-1:0] cmp_sum;
      wire cmp_valid;
      wire cmp_bank;

      always @(posedge clk_i) begin
        if (isum_take) begin
          isum_q[wr_ptr_q[IDX_W-1:0]] <= isum_i[r*ISUM_W+:ISUM_W];
        end
      end

      // exit sum of the row
      always @(posedge clk_i) begin
        if (valid_i[r]) begin
          sum_q <= first_i[r] ? act_ext : sum_q + act_ext;
        end
      end

      always @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          done_q <= 1'b0;
          bank_q <= 1'b0;
        end else begin
          done_q <= valid_i[r] && (!next_valid_i[r] || next_first_i[r]);
          bank_q <= bank_i[r];
        end
      end

      // early rows wait until the input sum is certain to be queued
      if (HOLD > 0) begin : g_hold
        wire [ISUM_W-1:0] hold_sum[0:HOLD];
        wire [HOLD:0] hold_done;
        wire [HOLD:0] hold_bank;

        assign hold_sum[0]  = sum_q;
        assign hold_done[0] = done_q;
        assign hold_bank[0] = bank_q;

        for (h = 1; h <= HOLD; h = h + 1) begin : g_stage
          reg [ISUM_W-1:0] hold_sum_q;
          reg hold_done_q;
          reg hold_bank_q;

          always @(posedge clk_i) begin
            hold_sum_q <= hold_sum[h-1];
          end

          always @(posedge clk_i or negedge rst_ni) begin
            if (!rst_ni) begin
              hold_done_q <= 1'b0;
              hold_bank_q <= 1'b0;
            end else begin
              hold_done_q <= hold_done[h-1];
              hold_bank_q <= hold_bank[h-1];
            end
          end

          assign hold_sum[h]  = hold_sum_q;
          assign hold_done[h] = hold_done_q;
          assign hold_bank[h] = hold_bank_q;
        end

        assign cmp_sum   = hold_sum[HOLD];
        assign cmp_valid = hold_done[HOLD];
        assign cmp_bank  = hold_bank[HOLD];
      end else begin : g_direct
        assign cmp_sum   = sum_q;
        assign cmp_valid = done_q;
        assign cmp_bank  = bank_q;
      end

      // compare with the queued input sum of the same pass
      wire present = (rd_ptr_q != wr_ptr_q);
      wire [ISUM_W-1:0] isum = isum_q[rd_ptr_q[IDX_W-1:0]];
      wire mismatch = !present || lost_q[rd_ptr_q[IDX_W-1:0]] || (isum != cmp_sum);

      always @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          rd_ptr_q <= {PTR_W{1'b0}};
          err_s1   <= 2'b00;
        end else begin
          if (idle) begin
            rd_ptr_q <= wr_ptr_q;
          end else if (cmp_valid && present) begin
            rd_ptr_q <= rd_ptr_q + 1'b1;
          end
          err_s1[0] <= cmp_valid && mismatch && !cmp_bank;
          err_s1[1] <= cmp_valid && mismatch && cmp_bank;
        end
      end

      assign row_err0[r] = err_s1[0];
      assign row_err1[r] = err_s1[1];
    end
  endgenerate

  assign last_rd_ptr = g_row[N-1].rd_ptr_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_s2 <= 2'b00;
    end else begin
      err_s2[0] <= (|row_err0) || (stray_s1 && !stray_bank_s1);
      err_s2[1] <= (|row_err1) || (stray_s1 && stray_bank_s1);
    end
  end

  assign err_o = err_s2;

endmodule

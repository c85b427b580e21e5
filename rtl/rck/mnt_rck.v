module mnt_rck #(
    parameter integer N = 32
) (
    input wire clk_i,
    input wire rst_ni,

    input  wire cmd_abort_i,
    output wire rck_idle_o,

    input  wire                         act_rck_valid_i,
    output wire                         rck_act_ready_o,
    input  wire [N*(8+$clog2(8*N))-1:0] act_rck_sums_i,
    input  wire [                  5:0] act_rck_slot_i,
    input  wire                         act_rck_bank_i,
    input  wire                         act_rck_first_i,
    input  wire                         act_rck_last_i,

    output wire                 rck_wgt_rd_valid_o,
    input  wire                 wgt_rck_rd_ready_i,
    output wire [          5:0] rck_wgt_rd_slot_o,
    output wire [$clog2(N)-1:0] rck_wgt_rd_row_o,
    input  wire                 wgt_rck_rd_data_valid_i,
    input  wire [      8*N-1:0] wgt_rck_rd_data_i,

    output wire            rck_acc_valid_o,
    input  wire            acc_rck_ready_i,
    output wire [32*N-1:0] rck_acc_ref_o,
    output wire            rck_acc_bank_o
);

  `include "mnt_params.vh"

  localparam integer SUMS_W = N * ISUM_W;
  localparam integer PROD_W = 8 + ISUM_W;
  localparam [LOG_N-1:0] LAST_ROW = N[LOG_N-1:0] - 1'b1;

  // pass entry
  reg ent_valid_q;
  reg ent_issued_q;
  reg ent_first_q;
  reg ent_last_q;
  reg ent_bank_q;
  reg [SLOT_W-1:0] ent_slot_q;
  reg [SUMS_W-1:0] ent_sums_q;

  // read issue and return
  reg [LOG_N-1:0] issue_row_q;
  reg [LOG_N-1:0] ret_row_q;

  // product and carry stages
  reg clear_s1;
  reg clear_s2;
  reg finish_s1;
  reg finish_s2;

  // result, held in the lanes until it is taken
  reg out_valid_q;
  reg out_bank_q;

  wire accept = act_rck_valid_i && rck_act_ready_o;
  wire issue_fire = rck_wgt_rd_valid_o && wgt_rck_rd_ready_i;
  wire take = wgt_rck_rd_data_valid_i && ent_valid_q && !cmd_abort_i;
  wire ret_last_row = (ret_row_q == LAST_ROW);
  wire clear = take && ent_first_q && (ret_row_q == {LOG_N{1'b0}});
  wire finish = take && ret_last_row && ent_last_q;

  // no read is issued while a result is held or on its way, because the lanes hold it
  assign rck_act_ready_o = cmd_abort_i || !ent_valid_q;
  assign rck_wgt_rd_valid_o = ent_valid_q && !ent_issued_q && !finish_s1 && !finish_s2 &&
      !out_valid_q && !cmd_abort_i;
  assign rck_wgt_rd_slot_o = ent_slot_q;
  assign rck_wgt_rd_row_o = issue_row_q;

  // entry, issue and return
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ent_valid_q <= 1'b0;
      ent_issued_q <= 1'b0;
      ent_first_q <= 1'b0;
      ent_last_q <= 1'b0;
      ent_bank_q <= 1'b0;
      issue_row_q <= {LOG_N{1'b0}};
      ret_row_q <= {LOG_N{1'b0}};
      clear_s1 <= 1'b0;
      clear_s2 <= 1'b0;
      finish_s1 <= 1'b0;
      finish_s2 <= 1'b0;
      out_valid_q <= 1'b0;
      out_bank_q <= 1'b0;
    end else if (cmd_abort_i) begin
      ent_valid_q <= 1'b0;
      ent_issued_q <= 1'b0;
      issue_row_q <= {LOG_N{1'b0}};
      ret_row_q <= {LOG_N{1'b0}};
      clear_s1 <= 1'b0;
      clear_s2 <= 1'b0;
      finish_s1 <= 1'b0;
      finish_s2 <= 1'b0;
      out_valid_q <= 1'b0;
    end else begin
      // both row counters restart with every pass
      if (accept) begin
        ent_valid_q <= 1'b1;
        ent_issued_q <= 1'b0;
        ent_first_q <= act_rck_first_i;
        ent_last_q <= act_rck_last_i;
        ent_bank_q <= act_rck_bank_i;
        issue_row_q <= {LOG_N{1'b0}};
        ret_row_q <= {LOG_N{1'b0}};
      end else begin
        if (issue_fire) begin
          issue_row_q <= issue_row_q + 1'b1;
          if (issue_row_q == LAST_ROW) begin
            ent_issued_q <= 1'b1;
          end
        end
        if (take) begin
          ret_row_q <= ret_row_q + 1'b1;
          if (ret_last_row) begin
            ent_valid_q <= 1'b0;
          end
        end
      end

      clear_s1  <= clear;
      clear_s2  <= clear_s1;
      finish_s1 <= finish;
      finish_s2 <= finish_s1;
      if (finish) begin
        out_bank_q <= ent_bank_q;
      end

      if (finish_s2) begin
        out_valid_q <= 1'b1;
      end else if (acc_rck_ready_i) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  // sums shift down one row per read
  always @(posedge clk_i) begin
    if (accept) begin
      ent_sums_q <= act_rck_sums_i;
      ent_slot_q <= act_rck_slot_i;
    end else if (take) begin
      ent_sums_q <= {{ISUM_W{1'b0}}, ent_sums_q[SUMS_W-1:ISUM_W]};
    end
  end

  // the weight loader drives zero data between reads, so the lanes need no hold
  wire [ISUM_W-1:0] head_sum = ent_sums_q[ISUM_W-1:0];

  // lanes: the exact product in one cycle, the low bits of the sum in the next, and the high
  // bits of the sum modulo 2^32 one cycle later from the low part's carry and the product's sign
  localparam integer HIGH_W = ACC_W - PROD_W;

  genvar lane;
  generate
    for (lane = 0; lane < N; lane = lane + 1) begin : g_lane
      reg [PROD_W-1:0] product_s1;
      reg [PROD_W-1:0] low_q;
      reg [HIGH_W-1:0] high_q;
      reg carry_s2;
      reg sign_s2;
      wire signed [7:0] weight = wgt_rck_rd_data_i[8*lane+:8];
      wire [PROD_W-1:0] low_base = clear_s1 ? {PROD_W{1'b0}} : low_q;
      wire [PROD_W:0] low_sum = {1'b0, low_base} + {1'b0, product_s1};
      wire [HIGH_W-1:0] high_base = clear_s2 ? {HIGH_W{1'b0}} : high_q;

      always @(posedge clk_i) begin
        product_s1 <= weight * $signed(head_sum);
        low_q <= low_sum[PROD_W-1:0];
        carry_s2 <= low_sum[PROD_W];
        sign_s2 <= product_s1[PROD_W-1];
        high_q <= high_base + {{(HIGH_W - 1) {1'b0}}, carry_s2} - {{(HIGH_W - 1) {1'b0}}, sign_s2};
      end

      assign rck_acc_ref_o[ACC_W*lane+:ACC_W] = {high_q, low_q};
    end
  endgenerate

  assign rck_acc_valid_o = out_valid_q;
  assign rck_acc_bank_o = out_bank_q;
  assign rck_idle_o = !ent_valid_q && !finish_s1 && !finish_s2 && !out_valid_q;

endmodule

module mnt_acc #(
    parameter integer N = 32
) (
    input wire clk_i,
    input wire rst_ni,

    input  wire cmd_layer_start_i,
    input  wire cmd_abort_i,
    output wire acc_idle_o,

    input wire [N*(16+$clog2(N))-1:0] arr_acc_psum_i,
    input wire [16+2*$clog2(N)-1:0] arr_acc_csum_i,
    input wire arr_acc_valid_i,
    input wire arr_acc_pass_first_i,
    input wire arr_acc_tile_first_i,
    input wire arr_acc_tile_last_i,
    input wire arr_acc_bank_i,
    input wire [$clog2(8*N)-1:0] arr_acc_pixel_i,
    input wire arr_acc_end_valid_i,
    input wire arr_acc_end_bank_i,

    input wire                   arr_acc_ck_valid_i,
    input wire                   arr_acc_ck_pass_first_i,
    input wire                   arr_acc_ck_tile_first_i,
    input wire                   arr_acc_ck_tile_last_i,
    input wire                   arr_acc_ck_bank_i,
    input wire [$clog2(8*N)-1:0] arr_acc_ck_pixel_i,

    input wire       arr_acc_fault_valid_i,
    input wire       arr_acc_fault_bank_i,
    input wire [3:0] arr_acc_fault_src_i,
    input wire       wgt_acc_fault_valid_i,
    input wire       wgt_acc_fault_bank_i,

    input  wire            rck_acc_valid_i,
    output wire            acc_rck_ready_o,
    input  wire [N*32-1:0] rck_acc_ref_i,
    input  wire            rck_acc_bank_i,

    output wire                   acc_cmd_vrd_valid_o,
    input  wire                   cmd_acc_vrd_ready_i,
    output wire                   acc_cmd_vrd_bank_o,
    output wire [            2:0] acc_cmd_vrd_kind_o,
    output wire [  $clog2(N)-1:0] acc_cmd_vrd_lane_o,
    output wire [$clog2(8*N)-1:0] acc_cmd_vrd_pixel_o,
    output wire [           31:0] acc_cmd_vrd_syndrome_o,
    output wire                   acc_act_syn_done_o,

    input  wire                   out_acc_rd_en_i,
    input  wire                   out_acc_rd_bank_i,
    input  wire [$clog2(8*N)-1:0] out_acc_rd_pixel_i,
    output wire [   (N+1)*32-1:0] acc_out_rd_data_o
);

  // shared sizes and codes, only some are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "mnt_params.vh"
  `include "mnt_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer BANKS = 2;
  localparam integer ROW_GROUP = (N >= 8) ? N / 8 : 1;

  wire clear = cmd_abort_i || cmd_layer_start_i;

  // lane interconnect, the checksum lane takes the array's check point instead of lane N - 1
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LANES-1:0] sb_valid;
  wire [LANES-1:0] sb_pass_first;
  wire [LANES-1:0] sb_tile_first;
  wire [LANES-1:0] sb_tile_last;
  wire [LANES-1:0] sb_bank;
  wire [LANES*PIX_W-1:0] sb_pixel;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [LANES-1:0] fin_valid;
  wire [LANES-1:0] fin_first;
  wire [LANES-1:0] fin_last;
  wire [LANES*ACC_W-1:0] fin_value;
  wire check_fin_bank;
  wire [PIX_W-1:0] check_fin_pixel;

  wire [LANES*BANKS*ACC_W-1:0] ram_rdata;
  wire [LANES-1:0] lane_active;

  // correction port
  wire fix_rd_en;
  wire fix_wr_en;
  wire fix_bank;
  wire [LOG_N-1:0] fix_lane;
  wire fix_check;
  wire [PIX_W-1:0] fix_pixel;
  wire [ACC_W-1:0] fix_wdata;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      localparam integer IN_W = (lane < N) ? PSUM_W : CSUM_W;

      wire [IN_W-1:0] lane_psum;
      wire in_valid;
      wire in_pass_first;
      wire in_tile_first;
      wire in_tile_last;
      wire in_bank;
      wire [PIX_W-1:0] in_pixel;
      wire lane_fix_rd;
      wire lane_fix_wr;
      // bank and pixel are taken only behind the checksum lane
      /* verilator lint_off UNUSEDSIGNAL */
      wire lane_fin_bank;
      wire [PIX_W-1:0] lane_fin_pixel;
      /* verilator lint_on UNUSEDSIGNAL */

      if (lane == 0) begin : g_head
        assign in_valid = arr_acc_valid_i;
        assign in_pass_first = arr_acc_pass_first_i;
        assign in_tile_first = arr_acc_tile_first_i;
        assign in_tile_last = arr_acc_tile_last_i;
        assign in_bank = arr_acc_bank_i;
        assign in_pixel = arr_acc_pixel_i;
      end else if (lane == N) begin : g_tap
        assign in_valid = arr_acc_ck_valid_i;
        assign in_pass_first = arr_acc_ck_pass_first_i;
        assign in_tile_first = arr_acc_ck_tile_first_i;
        assign in_tile_last = arr_acc_ck_tile_last_i;
        assign in_bank = arr_acc_ck_bank_i;
        assign in_pixel = arr_acc_ck_pixel_i;
      end else begin : g_link
        assign in_valid = sb_valid[lane-1];
        assign in_pass_first = sb_pass_first[lane-1];
        assign in_tile_first = sb_tile_first[lane-1];
        assign in_tile_last = sb_tile_last[lane-1];
        assign in_bank = sb_bank[lane-1];
        assign in_pixel = sb_pixel[(lane-1)*PIX_W+:PIX_W];
      end

      if (lane < N) begin : g_data
        assign lane_psum   = arr_acc_psum_i[lane*PSUM_W+:PSUM_W];
        assign lane_fix_rd = fix_rd_en && !fix_check && (fix_lane == lane);
        assign lane_fix_wr = fix_wr_en && !fix_check && (fix_lane == lane);
      end else begin : g_check
        assign lane_psum = arr_acc_csum_i;
        assign lane_fix_rd = fix_rd_en && fix_check;
        assign lane_fix_wr = fix_wr_en && fix_check;
        assign check_fin_bank = lane_fin_bank;
        assign check_fin_pixel = lane_fin_pixel;
      end

      mnt_acc_lane #(
          .N   (N),
          .IN_W(IN_W)
      ) u_lane (
          .clk_i          (clk_i),
          .rst_ni         (rst_ni),
          .sb_valid_i     (in_valid),
          .sb_pass_first_i(in_pass_first),
          .sb_tile_first_i(in_tile_first),
          .sb_tile_last_i (in_tile_last),
          .sb_bank_i      (in_bank),
          .sb_pixel_i     (in_pixel),
          .psum_i         (lane_psum),
          .sb_valid_o     (sb_valid[lane]),
          .sb_pass_first_o(sb_pass_first[lane]),
          .sb_tile_first_o(sb_tile_first[lane]),
          .sb_tile_last_o (sb_tile_last[lane]),
          .sb_bank_o      (sb_bank[lane]),
          .sb_pixel_o     (sb_pixel[lane*PIX_W+:PIX_W]),
          .fin_valid_o    (fin_valid[lane]),
          .fin_first_o    (fin_first[lane]),
          .fin_last_o     (fin_last[lane]),
          .fin_bank_o     (lane_fin_bank),
          .fin_pixel_o    (lane_fin_pixel),
          .fin_value_o    (fin_value[lane*ACC_W+:ACC_W]),
          .drain_en_i     (out_acc_rd_en_i),
          .drain_bank_i   (out_acc_rd_bank_i),
          .drain_pixel_i  (out_acc_rd_pixel_i),
          .fix_rd_en_i    (lane_fix_rd),
          .fix_wr_en_i    (lane_fix_wr),
          .fix_bank_i     (fix_bank),
          .fix_pixel_i    (fix_pixel),
          .fix_data_i     (fix_wdata),
          .ram_rdata_o    (ram_rdata[lane*BANKS*ACC_W+:BANKS*ACC_W]),
          .active_o       (lane_active[lane])
      );
    end
  endgenerate

  // syndrome copies
  wire row_start;

  wire a_col_valid;
  wire a_col_first;
  wire a_col_last;
  wire a_col_bank;
  wire [PIX_W-1:0] a_col_pixel;
  wire [ACC_W-1:0] a_col_syn;
  wire a_row_valid;
  wire a_row_last;
  wire [ROW_GROUP*ACC_W-1:0] a_row_syn;

  wire b_col_valid;
  wire b_col_first;
  wire b_col_last;
  wire b_col_bank;
  wire [PIX_W-1:0] b_col_pixel;
  wire [ACC_W-1:0] b_col_syn;
  wire b_row_valid;
  wire b_row_last;
  wire [ROW_GROUP*ACC_W-1:0] b_row_syn;

  mnt_acc_syn #(
      .N    (N),
      .COPY (0),
      .GROUP(ROW_GROUP)
  ) u_syn_a (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear),
      .fin_valid_i(fin_valid),
      .fin_first_i(fin_first),
      .fin_last_i (fin_last),
      .fin_value_i(fin_value),
      .col_bank_i (check_fin_bank),
      .col_pixel_i(check_fin_pixel),
      .row_start_i(row_start),
      .ref_i      (rck_acc_ref_i),
      .col_valid_o(a_col_valid),
      .col_first_o(a_col_first),
      .col_last_o (a_col_last),
      .col_bank_o (a_col_bank),
      .col_pixel_o(a_col_pixel),
      .col_syn_o  (a_col_syn),
      .row_valid_o(a_row_valid),
      .row_last_o (a_row_last),
      .row_syn_o  (a_row_syn)
  );

  mnt_acc_syn #(
      .N    (N),
      .COPY (1),
      .GROUP(ROW_GROUP)
  ) u_syn_b (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear),
      .fin_valid_i(fin_valid),
      .fin_first_i(fin_first),
      .fin_last_i (fin_last),
      .fin_value_i(fin_value),
      .col_bank_i (check_fin_bank),
      .col_pixel_i(check_fin_pixel),
      .row_start_i(row_start),
      .ref_i      (rck_acc_ref_i),
      .col_valid_o(b_col_valid),
      .col_first_o(b_col_first),
      .col_last_o (b_col_last),
      .col_bank_o (b_col_bank),
      .col_pixel_o(b_col_pixel),
      .col_syn_o  (b_col_syn),
      .row_valid_o(b_row_valid),
      .row_last_o (b_row_last),
      .row_syn_o  (b_row_syn)
  );

  // copy compare
  wire col_diff_valid;
  wire col_diff_bank;
  wire col_diff;
  wire row_diff_valid;
  wire row_diff;

  mnt_acc_cmp #(
      .N    (N),
      .GROUP(ROW_GROUP)
  ) u_cmp (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .a_col_valid_i   (a_col_valid),
      .a_col_first_i   (a_col_first),
      .a_col_last_i    (a_col_last),
      .a_col_bank_i    (a_col_bank),
      .a_col_pixel_i   (a_col_pixel),
      .a_col_syn_i     (a_col_syn),
      .b_col_valid_i   (b_col_valid),
      .b_col_first_i   (b_col_first),
      .b_col_last_i    (b_col_last),
      .b_col_bank_i    (b_col_bank),
      .b_col_pixel_i   (b_col_pixel),
      .b_col_syn_i     (b_col_syn),
      .row_start_i     (row_start),
      .a_row_valid_i   (a_row_valid),
      .a_row_last_i    (a_row_last),
      .a_row_syn_i     (a_row_syn),
      .b_row_valid_i   (b_row_valid),
      .b_row_last_i    (b_row_last),
      .b_row_syn_i     (b_row_syn),
      .col_diff_valid_o(col_diff_valid),
      .col_diff_bank_o (col_diff_bank),
      .col_diff_o      (col_diff),
      .row_diff_valid_o(row_diff_valid),
      .row_diff_o      (row_diff)
  );

  // the array's record closes every tile, aligned with the column syndromes of copy A
  reg rec_end_s1;
  reg rec_end_s2;
  reg rec_bank_s1;
  reg rec_bank_s2;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_end_s1  <= 1'b0;
      rec_end_s2  <= 1'b0;
      rec_bank_s1 <= 1'b0;
      rec_bank_s2 <= 1'b0;
    end else begin
      rec_end_s1  <= arr_acc_end_valid_i;
      rec_end_s2  <= rec_end_s1;
      rec_bank_s1 <= arr_acc_end_bank_i;
      rec_bank_s2 <= rec_bank_s1;
    end
  end

  wire [BANKS-1:0] rec_end = rec_end_s2 ? {rec_bank_s2, !rec_bank_s2} : 2'b00;
  wire [BANKS-1:0] own_col = a_col_valid ? {a_col_bank, !a_col_bank} : 2'b00;
  wire [BANKS-1:0] own_end = a_col_last ? own_col : 2'b00;

  // an entry of the other bank in the cycle of a record end is dropped and flagged
  wire [BANKS-1:0] col_lost = rec_end_s2 ? (own_col & ~rec_end) : 2'b00;
  wire [BANKS-1:0] end_err = (rec_end ^ own_end) | col_lost;
  wire col_keep = a_col_valid && !(|col_lost);
  wire vrd_col_valid = col_keep || rec_end_s2;
  wire vrd_col_first = col_keep && a_col_first;
  wire vrd_col_bank = rec_end_s2 ? rec_bank_s2 : a_col_bank;
  wire [ACC_W-1:0] vrd_col_syn = col_keep ? a_col_syn : {ACC_W{1'b0}};

  // end mismatches join the array's fault report, a flag of the other bank waits for a free cycle
  reg [BANKS-1:0] end_flag_q;
  wire flag_valid = arr_acc_fault_valid_i || (|end_flag_q);
  wire flag_bank = arr_acc_fault_valid_i ? arr_acc_fault_bank_i : !end_flag_q[0];
  wire flag_join = end_flag_q[flag_bank];
  wire [BANKS-1:0] flag_sent = (flag_valid && flag_join) ? {flag_bank, !flag_bank} : 2'b00;
  wire [CHK_SRC_W-1:0] flag_src = (arr_acc_fault_valid_i ? arr_acc_fault_src_i : {CHK_SRC_W{1'b0}}) |
      (flag_join ? (1 << CHK_SRC_SIDEBAND) : {CHK_SRC_W{1'b0}});

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      end_flag_q <= 2'b00;
    end else if (clear) begin
      end_flag_q <= 2'b00;
    end else begin
      end_flag_q <= (end_flag_q & ~flag_sent) | end_err;
    end
  end

  // verdict
  wire vrd_ref_ready;
  wire fix_valid;
  wire fix_req_bank;
  wire [LOG_N-1:0] fix_req_lane;
  wire [PIX_W-1:0] fix_req_pixel;
  wire [ACC_W-1:0] fix_req_value;
  wire fix_done;
  wire vrd_busy;
  wire vrd_valid;
  wire vrd_ready;
  wire vrd_held;
  wire vrd_repair;

  mnt_acc_vrd #(
      .N    (N),
      .PIX_W(PIX_W),
      .GROUP(ROW_GROUP)
  ) u_vrd (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .clear_i          (clear),
      .col_valid_i      (vrd_col_valid),
      .col_first_i      (vrd_col_first),
      .col_last_i       (rec_end_s2),
      .col_bank_i       (vrd_col_bank),
      .col_pixel_i      (a_col_pixel),
      .col_syn_i        (vrd_col_syn),
      .col_diff_valid_i (col_diff_valid),
      .col_diff_bank_i  (col_diff_bank),
      .col_diff_i       (col_diff),
      .ref_valid_i      (rck_acc_valid_i),
      .ref_bank_i       (rck_acc_bank_i),
      .ref_ready_o      (vrd_ref_ready),
      .row_start_o      (row_start),
      .row_valid_i      (a_row_valid),
      .row_last_i       (a_row_last),
      .row_syn_i        (a_row_syn),
      .row_diff_valid_i (row_diff_valid),
      .row_diff_i       (row_diff),
      .arr_fault_valid_i(flag_valid),
      .arr_fault_bank_i (flag_bank),
      .arr_fault_src_i  (flag_src),
      .wgt_fault_valid_i(wgt_acc_fault_valid_i),
      .wgt_fault_bank_i (wgt_acc_fault_bank_i),
      .fix_valid_o      (fix_valid),
      .fix_bank_o       (fix_req_bank),
      .fix_lane_o       (fix_req_lane),
      .fix_pixel_o      (fix_req_pixel),
      .fix_value_o      (fix_req_value),
      .fix_done_i       (fix_done),
      .vrd_valid_o      (vrd_valid),
      .vrd_ready_i      (vrd_ready),
      .vrd_bank_o       (acc_cmd_vrd_bank_o),
      .vrd_kind_o       (acc_cmd_vrd_kind_o),
      .vrd_lane_o       (acc_cmd_vrd_lane_o),
      .vrd_pixel_o      (acc_cmd_vrd_pixel_o),
      .vrd_syndrome_o   (acc_cmd_vrd_syndrome_o),
      .vrd_held_o       (vrd_held),
      .vrd_repair_o     (vrd_repair),
      .busy_o           (vrd_busy)
  );

  // under abort a reference is taken and dropped
  assign acc_rck_ready_o = cmd_abort_i || vrd_ref_ready;

  // a COL_CHECK verdict waits until its checksum word matches the data lanes again
  reg  repaired_q;
  wire repair_wait = vrd_repair && !repaired_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      repaired_q <= 1'b0;
    end else if (clear || vrd_valid) begin
      repaired_q <= 1'b0;
    end else if (repair_wait && fix_done) begin
      repaired_q <= 1'b1;
    end
  end

  assign vrd_ready = cmd_acc_vrd_ready_i && !repair_wait;
  assign acc_cmd_vrd_valid_o = vrd_valid;

  // correction and repair in place
  mnt_acc_fix #(
      .N(N)
  ) u_fix (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear),
      .req_valid_i(fix_valid || repair_wait),
      .req_bank_i (fix_req_bank),
      .req_lane_i (fix_req_lane),
      .req_check_i(repair_wait),
      .req_pixel_i(fix_req_pixel),
      .req_value_i(fix_req_value),
      .done_o     (fix_done),
      .rd_en_o    (fix_rd_en),
      .wr_en_o    (fix_wr_en),
      .bank_o     (fix_bank),
      .lane_o     (fix_lane),
      .check_o    (fix_check),
      .pixel_o    (fix_pixel),
      .wdata_o    (fix_wdata),
      .rdata_i    (ram_rdata)
  );

  // drain read
  reg rd_en_q;
  reg rd_bank_q;
  reg rd_check_bank_q;
  reg [LANES*ACC_W-1:0] rd_data_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_en_q <= 1'b0;
    end else begin
      rd_en_q <= out_acc_rd_en_i;
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_bank_q <= 1'b0;
    end else if (out_acc_rd_en_i) begin
      rd_bank_q <= out_acc_rd_bank_i;
    end
  end

  // The checksum word has a bank select of its own, so a wrong select returns words of two banks
  // and fails the drain re-check.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_check_bank_q <= 1'b0;
    end else if (out_acc_rd_en_i) begin
      rd_check_bank_q <= out_acc_rd_bank_i;
    end
  end

  integer word;
  always @(posedge clk_i) begin
    if (rd_en_q) begin
      for (word = 0; word < N; word = word + 1) begin
        rd_data_q[word*ACC_W+:ACC_W] <= ram_rdata[(word*BANKS+rd_bank_q)*ACC_W+:ACC_W];
      end
      rd_data_q[N*ACC_W+:ACC_W] <= ram_rdata[(N*BANKS+rd_check_bank_q)*ACC_W+:ACC_W];
    end
  end

  assign acc_out_rd_data_o = rd_data_q;

  // tiles per bank, from the first psum or the last pass to the verdict
  wire vrd_take = acc_cmd_vrd_valid_o;
  reg [BANKS-1:0] busy_q;
  reg [BANKS-1:0] last_q;
  reg [BANKS-1:0] ended_q;
  wire [BANKS-1:0] resolve;

  // under abort the records are dropped once no value of the array is left in the lanes
  wire abort_quiet = cmd_abort_i && !arr_acc_valid_i && !arr_acc_end_valid_i && !rec_end_s1 &&
      !rec_end_s2 && !(|lane_active);

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_tile
      wire head = sb_valid[0] && sb_pass_first[0] && (sb_bank[0] == bank);
      wire first_seen = head && sb_tile_first[0];
      wire last_seen = head && sb_tile_last[0];
      wire end_seen = rec_end[bank];
      wire taken = vrd_take && (acc_cmd_vrd_bank_o == bank);
      wire dropped = cmd_abort_i && ended_q[bank] && !taken;

      assign resolve[bank] = taken || dropped;

      always @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          busy_q[bank]  <= 1'b0;
          last_q[bank]  <= 1'b0;
          ended_q[bank] <= 1'b0;
        end else if (cmd_layer_start_i || resolve[bank] || abort_quiet) begin
          busy_q[bank]  <= 1'b0;
          last_q[bank]  <= 1'b0;
          ended_q[bank] <= 1'b0;
        end else begin
          if (cmd_abort_i) begin
            busy_q[bank] <= last_q[bank] || last_seen;
          end else if (first_seen || last_seen) begin
            busy_q[bank] <= 1'b1;
          end
          if (last_seen) begin
            last_q[bank] <= 1'b1;
          end
          if (end_seen) begin
            ended_q[bank] <= 1'b1;
          end
        end
      end
    end
  endgenerate

  // one done pulse per resolved tile, two can resolve together under abort
  reg [1:0] done_count_q;
  wire [1:0] done_add = {1'b0, resolve[0]} + {1'b0, resolve[1]};
  wire done_pulse = (done_count_q != 2'd0);

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_count_q <= 2'd0;
    end else begin
      done_count_q <= done_count_q + done_add - {1'b0, done_pulse};
    end
  end

  assign acc_act_syn_done_o = done_pulse;

  // idle, the arriving psum counts from its first cycle
  reg idle_q;
  wire work_left = (|busy_q) || (|last_q) || (|ended_q) || vrd_busy || vrd_held || fix_valid ||
      (|lane_active) || arr_acc_valid_i || rec_end_s1 || rec_end_s2 || (done_count_q != 2'd0);

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_q <= 1'b0;
    end else begin
      idle_q <= !work_left;
    end
  end

  assign acc_idle_o = idle_q && !arr_acc_valid_i;

endmodule

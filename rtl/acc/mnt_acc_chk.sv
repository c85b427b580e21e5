module mnt_acc_chk #(
    parameter int N = 32
) (
    input logic clk_i,
    input logic rst_ni,

    input logic cmd_layer_start_i,
    input logic cmd_abort_i,
    input logic acc_idle_o,

    input logic                   arr_acc_valid_i,
    input logic                   arr_acc_pass_first_i,
    input logic                   arr_acc_tile_first_i,
    input logic                   arr_acc_tile_last_i,
    input logic                   arr_acc_bank_i,
    input logic [$clog2(8*N)-1:0] arr_acc_pixel_i,
    input logic                   arr_acc_end_valid_i,
    input logic                   arr_acc_end_bank_i,

    input logic                   arr_acc_ck_valid_i,
    input logic                   arr_acc_ck_pass_first_i,
    input logic                   arr_acc_ck_tile_first_i,
    input logic                   arr_acc_ck_tile_last_i,
    input logic                   arr_acc_ck_bank_i,
    input logic [$clog2(8*N)-1:0] arr_acc_ck_pixel_i,

    input logic       arr_acc_fault_valid_i,
    input logic       arr_acc_fault_bank_i,
    input logic [3:0] arr_acc_fault_src_i,
    input logic       wgt_acc_fault_valid_i,
    input logic wgt_acc_fault_bank_i,

    input logic            rck_acc_valid_i,
    input logic            acc_rck_ready_o,
    input logic [N*32-1:0] rck_acc_ref_i,
    input logic            rck_acc_bank_i,

    input logic                   acc_cmd_vrd_valid_o,
    input logic                   cmd_acc_vrd_ready_i,
    input logic                   acc_cmd_vrd_bank_o,
    input logic [            2:0] acc_cmd_vrd_kind_o,
    input logic [  $clog2(N)-1:0] acc_cmd_vrd_lane_o,
    input logic [$clog2(8*N)-1:0] acc_cmd_vrd_pixel_o,
    input logic [           31:0] acc_cmd_vrd_syndrome_o,
    input logic                   acc_act_syn_done_o,

    input logic out_acc_rd_en_i,
    input logic out_acc_rd_bank_i,

    input logic [            N:0] fin_valid,
    input logic [            N:0] fin_last,
    input logic                   check_fin_bank,
    input logic                   snap_read,
    input logic                   fix_wr_en,
    input logic                   fix_bank,
    input logic                   fix_check,
    input logic [$clog2(8*N)-1:0] fix_pixel,
    input logic                   vrd_held,
    input logic                   vrd_repair,
    input logic [$clog2(8*N)-1:0] vrd_pixel_q,
    input logic                   eval_busy_q,
    input logic                   eval_bank_q
);

  // shared sizes and codes, only some are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "mnt_params.vh"
  `include "mnt_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int REF_LAT_MAX = 20;

  // nothing is checked before the first reset
  logic reset_seen;
  always @(posedge clk_i or negedge rst_ni) begin
    if (rst_ni === 1'b0) begin
      reset_seen <= 1'b1;
    end
  end
  wire checking = (reset_seen === 1'b1) && (rst_ni === 1'b1);

  wire vrd_take = acc_cmd_vrd_valid_o && cmd_acc_vrd_ready_i;
  wire ref_take = rck_acc_valid_i && acc_rck_ready_o && !cmd_abort_i;
  wire head = arr_acc_valid_i && arr_acc_pass_first_i;

  // the verdict is presented only in a cycle in which it is taken
  property p_vrd_take;
    @(posedge clk_i) disable iff (!checking) acc_cmd_vrd_valid_o |-> cmd_acc_vrd_ready_i;
  endproperty
  a_vrd_take :
  assert property (p_vrd_take);

  // row reference handshake from the row checker, which may withdraw a waiting reference once
  // the abort is high, because every reference is then taken and dropped
  property p_ref_hold;
    @(posedge clk_i) disable iff (!checking)
    rck_acc_valid_i && !acc_rck_ready_o && !cmd_abort_i |=>
        cmd_abort_i || rck_acc_valid_i && $stable(
        rck_acc_bank_i
    ) && $stable(
        rck_acc_ref_i
    );
  endproperty
  a_ref_hold :
  assert property (p_ref_hold);

  // verdict kinds and the fields each kind gives
  property p_kind_legal;
    @(posedge clk_i) disable iff (!checking)
    acc_cmd_vrd_valid_o |-> acc_cmd_vrd_kind_o <= VRD_CHECKER;
  endproperty
  a_kind_legal :
  assert property (p_kind_legal);

  property p_clean_fields;
    @(posedge clk_i) disable iff (!checking)
    acc_cmd_vrd_valid_o && acc_cmd_vrd_kind_o == VRD_CLEAN |->
        acc_cmd_vrd_lane_o == 0 && acc_cmd_vrd_pixel_o == 0 && acc_cmd_vrd_syndrome_o == 0;
  endproperty
  a_clean_fields :
  assert property (p_clean_fields);

  property p_checker_fields;
    @(posedge clk_i) disable iff (!checking)
    acc_cmd_vrd_valid_o && acc_cmd_vrd_kind_o == VRD_CHECKER |->
        acc_cmd_vrd_lane_o == 0 && acc_cmd_vrd_pixel_o == 0 && acc_cmd_vrd_syndrome_o != 0 &&
        (acc_cmd_vrd_syndrome_o >> CHK_SRC_W) == 0;
  endproperty
  a_checker_fields :
  assert property (p_checker_fields);

  property p_check_fields;
    @(posedge clk_i) disable iff (!checking)
    acc_cmd_vrd_valid_o && (acc_cmd_vrd_kind_o == VRD_CORRECTED || acc_cmd_vrd_kind_o == VRD_ROW_CHECK ||
        acc_cmd_vrd_kind_o == VRD_COL_CHECK || acc_cmd_vrd_kind_o == VRD_UNCORR) |->
        acc_cmd_vrd_syndrome_o != 0 &&
        (acc_cmd_vrd_kind_o != VRD_ROW_CHECK || acc_cmd_vrd_pixel_o == 0) &&
        (acc_cmd_vrd_kind_o != VRD_COL_CHECK || acc_cmd_vrd_lane_o == 0);
  endproperty
  a_check_fields :
  assert property (p_check_fields);

  // the array's tile end, in the cycle the checksum lane gives its final value
  logic end_valid_q;
  logic end_bank_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      end_valid_q <= 1'b0;
      end_bank_q  <= 1'b0;
    end else begin
      end_valid_q <= arr_acc_end_valid_i;
      end_bank_q  <= arr_acc_end_bank_i;
    end
  end

  property p_end_agree;
    @(posedge clk_i) disable iff (!checking)
    end_valid_q == (fin_valid[N] && fin_last[N]) && (end_valid_q -> end_bank_q == check_fin_bank);
  endproperty
  a_end_agree :
  assert property (p_end_agree);

  // tiles per bank as seen at the ports, a tile ends with the array's record
  logic [1:0] active_q;
  logic [1:0] last_stage_q;
  logic [1:0] ended_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= '0;
      last_stage_q <= '0;
      ended_q <= '0;
    end else if (cmd_layer_start_i || (cmd_abort_i && acc_idle_o)) begin
      // under abort the records of a tile whose end is lost are dropped at idle
      active_q <= '0;
      last_stage_q <= '0;
      ended_q <= '0;
    end else begin
      for (int bank = 0; bank < 2; bank++) begin
        if ((vrd_take && acc_cmd_vrd_bank_o == 1'(bank)) || (cmd_abort_i && ended_q[bank])) begin
          active_q[bank] <= 1'b0;
          last_stage_q[bank] <= 1'b0;
          ended_q[bank] <= 1'b0;
        end else begin
          // under abort a tile that never reached its last pass is dropped
          if (cmd_abort_i) begin
            active_q[bank] <= last_stage_q[bank] || (head && arr_acc_bank_i == 1'(bank) && arr_acc_tile_last_i);
          end else if (head && arr_acc_bank_i == 1'(bank) && (arr_acc_tile_first_i || arr_acc_tile_last_i)) begin
            active_q[bank] <= 1'b1;
          end
          if (head && arr_acc_bank_i == 1'(bank) && arr_acc_tile_last_i) begin
            last_stage_q[bank] <= 1'b1;
          end
          if (end_valid_q && end_bank_q == 1'(bank)) begin
            ended_q[bank] <= 1'b1;
          end
        end
      end
    end
  end

  // array values go only into a bank whose tile has started and not yet had its verdict, an
  // abort drops the tiles that had not reached their last pass while their pixels still arrive
  property p_value_owned;
    @(posedge clk_i) disable iff (!checking)
    arr_acc_valid_i && !cmd_abort_i |-> active_q[arr_acc_bank_i] || (head && arr_acc_tile_first_i);
  endproperty
  a_value_owned :
  assert property (p_value_owned);

  // one verdict per tile, only once its last accumulation is done
  property p_one_verdict;
    @(posedge clk_i) disable iff (!checking) vrd_take |-> ended_q[acc_cmd_vrd_bank_o];
  endproperty
  a_one_verdict :
  assert property (p_one_verdict);

  // row reference only for a bank whose last pass has reached the accumulator
  property p_ref_last_stage;
    @(posedge clk_i) disable iff (!checking) ref_take |-> last_stage_q[rck_acc_bank_i];
  endproperty
  a_ref_last_stage :
  assert property (p_ref_last_stage);

  // the output stage reads only banks without a tile, and corrections land before the verdict
  property p_drain_owned;
    @(posedge clk_i) disable iff (!checking) out_acc_rd_en_i |-> !active_q[out_acc_rd_bank_i];
  endproperty
  a_drain_owned :
  assert property (p_drain_owned);

  property p_fix_owned;
    @(posedge clk_i) disable iff (!checking)
    fix_wr_en |-> ended_q[fix_bank] && !acc_cmd_vrd_valid_o && !(out_acc_rd_en_i && out_acc_rd_bank_i == fix_bank);
  endproperty
  a_fix_owned :
  assert property (p_fix_owned);

  // the checksum word of a COL_CHECK pixel is repaired before the verdict is presented
  logic [1:0] repaired_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      repaired_q <= '0;
    end else if (cmd_abort_i || cmd_layer_start_i) begin
      repaired_q <= '0;
    end else begin
      for (int bank = 0; bank < 2; bank++) begin
        if (vrd_take && acc_cmd_vrd_bank_o == 1'(bank)) begin
          repaired_q[bank] <= 1'b0;
        end else if (fix_wr_en && fix_check && fix_bank == 1'(bank)) begin
          repaired_q[bank] <= 1'b1;
        end
      end
    end
  end

  property p_repair_target;
    @(posedge clk_i) disable iff (!checking)
    fix_wr_en && fix_check |-> vrd_repair && !acc_cmd_vrd_valid_o && acc_cmd_vrd_bank_o == fix_bank &&
        vrd_pixel_q == fix_pixel && !repaired_q[fix_bank];
  endproperty
  a_repair_target :
  assert property (p_repair_target);

  property p_col_check_repaired;
    @(posedge clk_i) disable iff (!checking)
    acc_cmd_vrd_valid_o && acc_cmd_vrd_kind_o == VRD_COL_CHECK |-> repaired_q[acc_cmd_vrd_bank_o];
  endproperty
  a_col_check_repaired :
  assert property (p_col_check_repaired);

  property p_fix_before_verdict;
    @(posedge clk_i) disable iff (!checking) fix_wr_en && !fix_check |-> !vrd_held;
  endproperty
  a_fix_before_verdict :
  assert property (p_fix_before_verdict);

  // every checker-fault report reaches the next verdict of its bank, a report in the cycle of
  // the take included
  logic [CHK_SRC_W-1:0] owed_q[2];
  logic [CHK_SRC_W-1:0] report[2];

  always_comb begin
    for (int bank = 0; bank < 2; bank++) begin
      report[bank] = '0;
      if (arr_acc_fault_valid_i && arr_acc_fault_bank_i == 1'(bank)) report[bank] |= arr_acc_fault_src_i;
      if (wgt_acc_fault_valid_i && wgt_acc_fault_bank_i == 1'(bank)) report[bank][CHK_SRC_WEIGHT] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '{default: '0};
    end else if (cmd_abort_i || cmd_layer_start_i) begin
      owed_q <= '{default: '0};
    end else begin
      for (int bank = 0; bank < 2; bank++) begin
        if (vrd_take && acc_cmd_vrd_bank_o == 1'(bank)) owed_q[bank] <= '0;
        else owed_q[bank] <= owed_q[bank] | report[bank];
      end
    end
  end

  wire [CHK_SRC_W-1:0] owed_now = owed_q[acc_cmd_vrd_bank_o] | report[acc_cmd_vrd_bank_o];

  property p_flag_reported;
    @(posedge clk_i) disable iff (!checking)
    vrd_take && !cmd_abort_i && owed_now != 0 |->
        acc_cmd_vrd_kind_o == VRD_CHECKER && (acc_cmd_vrd_syndrome_o[CHK_SRC_W-1:0] & owed_now) == owed_now;
  endproperty
  a_flag_reported :
  assert property (p_flag_reported);

  // under abort the unit is idle a fixed time after the last value of the array
  localparam int QUIET_IDLE_MAX = LANES + 8;
  if (QUIET_IDLE_MAX >= ABORT_IDLE_MAX) begin : g_quiet_budget
    $error("idle under abort takes longer than the progress bound allows");
  end

  int quiet_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quiet_q <= 0;
    end else if (cmd_abort_i && !arr_acc_valid_i && !arr_acc_end_valid_i) begin
      quiet_q <= (quiet_q < QUIET_IDLE_MAX) ? quiet_q + 1 : quiet_q;
    end else begin
      quiet_q <= 0;
    end
  end

  property p_abort_idle;
    @(posedge clk_i) disable iff (!checking) cmd_abort_i && quiet_q >= QUIET_IDLE_MAX |-> acc_idle_o;
  endproperty
  a_abort_idle :
  assert property (p_abort_idle);

  // one done pulse per tile whose last pass reached the accumulator
  int done_owed_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_owed_q <= 0;
    end else begin
      done_owed_q <= done_owed_q + int'(vrd_take) + int'(cmd_abort_i && ended_q[0] && !(vrd_take && !acc_cmd_vrd_bank_o))
          + int'(cmd_abort_i && ended_q[1] && !(vrd_take && acc_cmd_vrd_bank_o)) - int'(acc_act_syn_done_o);
    end
  end

  property p_done_owed;
    @(posedge clk_i) disable iff (!checking) acc_act_syn_done_o |-> done_owed_q > 0;
  endproperty
  a_done_owed :
  assert property (p_done_owed);

  property p_idle;
    @(posedge clk_i) disable iff (!checking)
    acc_idle_o |-> !acc_cmd_vrd_valid_o && !arr_acc_valid_i && (cmd_abort_i || (ended_q == 0 && active_q == 0));
  endproperty
  a_idle :
  assert property (p_idle);

  // sideband of a pass, pixels in order without gaps
  property p_pass_order;
    @(posedge clk_i) disable iff (!checking) arr_acc_valid_i && !arr_acc_pass_first_i |-> $past(
        arr_acc_valid_i
    ) && arr_acc_pixel_i == $past(
        arr_acc_pixel_i
    ) + 1'b1 && arr_acc_bank_i == $past(
        arr_acc_bank_i
    ) && arr_acc_tile_first_i == $past(
        arr_acc_tile_first_i
    ) && arr_acc_tile_last_i == $past(
        arr_acc_tile_last_i
    );
  endproperty
  a_pass_order :
  assert property (p_pass_order);

  property p_pass_start;
    @(posedge clk_i) disable iff (!checking) head |-> arr_acc_pixel_i == 0;
  endproperty
  a_pass_start :
  assert property (p_pass_start);

  // the checksum lane's own sideband is the head sideband N cycles later
  localparam int SIDE_W = PIX_W + 5;

  logic [SIDE_W-1:0] head_line_q[N];
  wire [SIDE_W-1:0] head_side = {
    arr_acc_valid_i,
    arr_acc_pass_first_i,
    arr_acc_tile_first_i,
    arr_acc_tile_last_i,
    arr_acc_bank_i,
    arr_acc_pixel_i
  };
  wire [SIDE_W-1:0] check_side = {
    arr_acc_ck_valid_i,
    arr_acc_ck_pass_first_i,
    arr_acc_ck_tile_first_i,
    arr_acc_ck_tile_last_i,
    arr_acc_ck_bank_i,
    arr_acc_ck_pixel_i
  };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int stage = 0; stage < N; stage++) head_line_q[stage] <= '0;
    end else begin
      head_line_q[0] <= head_side;
      for (int stage = 1; stage < N; stage++) head_line_q[stage] <= head_line_q[stage-1];
    end
  end

  wire [SIDE_W-1:0] head_late = head_line_q[N-1];

  property p_check_side;
    @(posedge clk_i) disable iff (!checking)
    check_side[SIDE_W-1] == head_late[SIDE_W-1] && (!check_side[SIDE_W-1] || check_side == head_late);
  endproperty
  a_check_side :
  assert property (p_check_side);

  // one pixel of two passes reaches a lane at least PASS_MIN_PERIOD apart
  longint cycle_q;
  longint seen_q  [2][TILE_PIX];
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q <= 0;
      for (int bank = 0; bank < 2; bank++) begin
        for (int pixel = 0; pixel < TILE_PIX; pixel++) begin
          seen_q[bank][pixel] <= -longint'(PASS_MIN_PERIOD);
        end
      end
    end else begin
      cycle_q <= cycle_q + 1;
      if (arr_acc_valid_i) begin
        seen_q[arr_acc_bank_i][arr_acc_pixel_i] <= cycle_q;
      end
    end
  end

  property p_rmw_spacing;
    @(posedge clk_i) disable iff (!checking)
    arr_acc_valid_i && !arr_acc_tile_first_i |->
        cycle_q - seen_q[arr_acc_bank_i][arr_acc_pixel_i] >= longint'(PASS_MIN_PERIOD);
  endproperty
  a_rmw_spacing :
  assert property (p_rmw_spacing);

  // a lane's snapshot is read before the next tile overwrites it
  logic [N-1:0] snap_pending_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snap_pending_q <= '0;
    end else if (cmd_abort_i || cmd_layer_start_i) begin
      snap_pending_q <= '0;
    end else begin
      snap_pending_q <= (snap_read ? '0 : snap_pending_q) | (fin_valid[N-1:0] & fin_last[N-1:0]);
    end
  end

  property p_snapshot_free;
    @(posedge clk_i) disable iff (!checking)
    !cmd_abort_i |-> (fin_valid[N-1:0] & fin_last[N-1:0] & snap_pending_q) == '0;
  endproperty
  a_snapshot_free :
  assert property (p_snapshot_free);

  // verdict latency from the last accumulation, checked when the reference came in time
  int lat_q[2];
  int ref_lat_q[2];
  logic [1:0] timing_q;
  logic [1:0] blocked_q;
  int lat_max_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timing_q  <= '0;
      blocked_q <= '0;
      lat_max_q <= 0;
      for (int bank = 0; bank < 2; bank++) begin
        lat_q[bank] <= 0;
        ref_lat_q[bank] <= -1;
      end
    end else begin
      for (int bank = 0; bank < 2; bank++) begin
        if (cmd_abort_i || cmd_layer_start_i) begin
          timing_q[bank] <= 1'b0;
        end else if (fin_valid[N] && fin_last[N] && check_fin_bank == 1'(bank)) begin
          // the value left the checksum lane two cycles after it arrived
          timing_q[bank] <= 1'b1;
          blocked_q[bank] <= 1'b0;
          lat_q[bank] <= 3;
          ref_lat_q[bank] <= (rck_acc_valid_i && rck_acc_bank_i == 1'(bank)) ? 2 : -1;
        end else if (timing_q[bank]) begin
          if (acc_cmd_vrd_valid_o && acc_cmd_vrd_bank_o == 1'(bank)) begin
            timing_q[bank] <= 1'b0;
            if (lat_q[bank] > lat_max_q && !blocked_q[bank] && ref_lat_q[bank] >= 0 &&
                ref_lat_q[bank] <= REF_LAT_MAX) begin
              lat_max_q <= lat_q[bank];
            end
          end else begin
            lat_q[bank] <= lat_q[bank] + 1;
            if (ref_lat_q[bank] < 0 && rck_acc_valid_i && rck_acc_bank_i == 1'(bank)) begin
              ref_lat_q[bank] <= lat_q[bank];
            end
            if ((eval_busy_q && eval_bank_q != 1'(bank)) || (acc_cmd_vrd_valid_o && acc_cmd_vrd_bank_o != 1'(bank))) begin
              blocked_q[bank] <= 1'b1;
            end
          end
        end
      end
    end
  end

  final begin
    $display("accumulator: worst verdict latency %0d cycles after the last accumulation", lat_max_q);
  end

  for (genvar bank = 0; bank < 2; bank++) begin : g_latency
    property p_verdict_latency;
      @(posedge clk_i) disable iff (!checking)
      timing_q[bank] && acc_cmd_vrd_valid_o && acc_cmd_vrd_bank_o == 1'(bank) && !blocked_q[bank] &&
          ref_lat_q[bank] >= 0 && ref_lat_q[bank] <= REF_LAT_MAX |-> lat_q[bank] <= VERDICT_MAX_LAT;
    endproperty
    a_verdict_latency :
    assert property (p_verdict_latency);
  end

endmodule

bind mnt_acc mnt_acc_chk #(
    .N(N)
) u_chk (
    .clk_i                  (clk_i),
    .rst_ni                 (rst_ni),
    .cmd_layer_start_i      (cmd_layer_start_i),
    .cmd_abort_i            (cmd_abort_i),
    .acc_idle_o             (acc_idle_o),
    .arr_acc_valid_i        (arr_acc_valid_i),
    .arr_acc_pass_first_i   (arr_acc_pass_first_i),
    .arr_acc_tile_first_i   (arr_acc_tile_first_i),
    .arr_acc_tile_last_i    (arr_acc_tile_last_i),
    .arr_acc_bank_i         (arr_acc_bank_i),
    .arr_acc_pixel_i        (arr_acc_pixel_i),
    .arr_acc_end_valid_i    (arr_acc_end_valid_i),
    .arr_acc_end_bank_i     (arr_acc_end_bank_i),
    .arr_acc_ck_valid_i     (arr_acc_ck_valid_i),
    .arr_acc_ck_pass_first_i(arr_acc_ck_pass_first_i),
    .arr_acc_ck_tile_first_i(arr_acc_ck_tile_first_i),
    .arr_acc_ck_tile_last_i (arr_acc_ck_tile_last_i),
    .arr_acc_ck_bank_i      (arr_acc_ck_bank_i),
    .arr_acc_ck_pixel_i     (arr_acc_ck_pixel_i),
    .arr_acc_fault_valid_i  (arr_acc_fault_valid_i),
    .arr_acc_fault_bank_i   (arr_acc_fault_bank_i),
    .arr_acc_fault_src_i    (arr_acc_fault_src_i),
    .wgt_acc_fault_valid_i  (wgt_acc_fault_valid_i),
    .wgt_acc_fault_bank_i   (wgt_acc_fault_bank_i),
    .rck_acc_valid_i        (rck_acc_valid_i),
    .acc_rck_ready_o        (acc_rck_ready_o),
    .rck_acc_ref_i          (rck_acc_ref_i),
    .rck_acc_bank_i         (rck_acc_bank_i),
    .acc_cmd_vrd_valid_o    (acc_cmd_vrd_valid_o),
    .cmd_acc_vrd_ready_i    (cmd_acc_vrd_ready_i),
    .acc_cmd_vrd_bank_o     (acc_cmd_vrd_bank_o),
    .acc_cmd_vrd_kind_o     (acc_cmd_vrd_kind_o),
    .acc_cmd_vrd_lane_o     (acc_cmd_vrd_lane_o),
    .acc_cmd_vrd_pixel_o    (acc_cmd_vrd_pixel_o),
    .acc_cmd_vrd_syndrome_o (acc_cmd_vrd_syndrome_o),
    .acc_act_syn_done_o     (acc_act_syn_done_o),
    .out_acc_rd_en_i        (out_acc_rd_en_i),
    .out_acc_rd_bank_i      (out_acc_rd_bank_i),
    .fin_valid              (fin_valid),
    .fin_last               (fin_last),
    .check_fin_bank         (check_fin_bank),
    .snap_read              (u_syn_a.read_last),
    .fix_wr_en              (fix_wr_en),
    .fix_bank               (fix_bank),
    .fix_check              (fix_check),
    .fix_pixel              (fix_pixel),
    .vrd_held               (vrd_held),
    .vrd_repair             (vrd_repair),
    .vrd_pixel_q            (u_vrd.vrd_pixel_q),
    .eval_busy_q            (u_vrd.eval_busy_q),
    .eval_bank_q            (u_vrd.eval_bank_q)
);

module mnt_acc_vrd #(
    parameter integer N = 32,
    parameter integer PIX_W = 8,
    parameter integer GROUP = (N >= 8) ? N / 8 : 1
) (
    input wire clk_i,
    input wire rst_ni,
    input wire clear_i,

    input wire             col_valid_i,
    input wire             col_first_i,
    input wire             col_last_i,
    input wire             col_bank_i,
    input wire [PIX_W-1:0] col_pixel_i,
    input wire [     31:0] col_syn_i,

    input wire col_diff_valid_i,
    input wire col_diff_bank_i,
    input wire col_diff_i,

    input  wire ref_valid_i,
    input  wire ref_bank_i,
    output wire ref_ready_o,

    output wire                row_start_o,
    input  wire                row_valid_i,
    input  wire                row_last_i,
    input  wire [GROUP*32-1:0] row_syn_i,

    input wire row_diff_valid_i,
    input wire row_diff_i,

    input wire       arr_fault_valid_i,
    input wire       arr_fault_bank_i,
    input wire [3:0] arr_fault_src_i,
    input wire       wgt_fault_valid_i,
    input wire       wgt_fault_bank_i,

    output wire                           fix_valid_o,
    output wire                           fix_bank_o,
    output wire [(N>1?$clog2(N) : 1)-1:0] fix_lane_o,
    output wire [              PIX_W-1:0] fix_pixel_o,
    output wire [                   31:0] fix_value_o,
    input  wire                           fix_done_i,

    output wire                           vrd_valid_o,
    input  wire                           vrd_ready_i,
    output wire                           vrd_bank_o,
    output wire [                    2:0] vrd_kind_o,
    output wire [(N>1?$clog2(N) : 1)-1:0] vrd_lane_o,
    output wire [              PIX_W-1:0] vrd_pixel_o,
    output wire [                   31:0] vrd_syndrome_o,
    output wire                           vrd_held_o,
    output wire                           vrd_repair_o,

    output wire busy_o
);

  // shared codes, only some are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "mnt_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer ACC_W = 32;
  localparam integer LANE_W = (N > 1) ? $clog2(N) : 1;
  localparam integer BANKS = 2;
  localparam integer ROUNDS = N / GROUP;
  localparam integer ROUND_W = (ROUNDS > 1) ? $clog2(ROUNDS) : 1;
  localparam integer GROUP_W = (GROUP > 1) ? $clog2(GROUP) : 1;

  // syndrome counts saturate at two
  localparam [1:0] COUNT_NONE = 2'd0;
  localparam [1:0] COUNT_ONE = 2'd1;
  localparam [1:0] COUNT_MANY = 2'd2;

  wire vrd_take = vrd_valid_o;

  // checker-fault flags per bank
  reg [CHK_SRC_W-1:0] flag_q[0:BANKS-1];
  wire [CHK_SRC_W-1:0] flag_set[0:BANKS-1];

  // column syndromes per bank
  wire col_nonzero = |col_syn_i;
  reg [1:0] col_count_q[0:BANKS-1];
  reg [PIX_W-1:0] col_pixel_q[0:BANKS-1];
  reg [ACC_W-1:0] col_value_q[0:BANKS-1];
  reg [BANKS-1:0] col_done_q;
  reg [BANKS-1:0] col_diff_q;

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      wire taken = vrd_take && (vrd_bank_o == bank);
      wire col_hit = col_valid_i && (col_bank_i == bank);
      wire [1:0] count_base = col_first_i ? COUNT_NONE : col_count_q[bank];
      wire count_empty = (count_base == COUNT_NONE);
      assign flag_set[bank] =
          ((arr_fault_valid_i && (arr_fault_bank_i == bank)) ? arr_fault_src_i : {CHK_SRC_W{1'b0}}) |
          ((wgt_fault_valid_i && (wgt_fault_bank_i == bank)) ? (1 << CHK_SRC_WEIGHT) : {CHK_SRC_W{1'b0}});

      // a flag in the cycle of the take goes out with that verdict
      always @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          flag_q[bank] <= {CHK_SRC_W{1'b0}};
        end else if (clear_i || taken) begin
          flag_q[bank] <= {CHK_SRC_W{1'b0}};
        end else begin
          flag_q[bank] <= flag_q[bank] | flag_set[bank];
        end
      end

      always @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          col_count_q[bank] <= COUNT_NONE;
          col_done_q[bank]  <= 1'b0;
          col_diff_q[bank]  <= 1'b0;
        end else if (clear_i || taken) begin
          col_count_q[bank] <= COUNT_NONE;
          col_done_q[bank]  <= 1'b0;
          col_diff_q[bank]  <= 1'b0;
        end else begin
          if (col_hit) begin
            if (col_nonzero) begin
              col_count_q[bank] <= count_empty ? COUNT_ONE : COUNT_MANY;
            end else begin
              col_count_q[bank] <= count_base;
            end
            if (col_last_i) begin
              col_done_q[bank] <= 1'b1;
            end
          end
          if (col_diff_valid_i && (col_diff_bank_i == bank) && col_diff_i) begin
            col_diff_q[bank] <= 1'b1;
          end
        end
      end

      // lowest nonzero pixel, pixels leave in order
      always @(posedge clk_i) begin
        if (col_hit && (col_first_i || (col_nonzero && count_empty))) begin
          col_pixel_q[bank] <= col_nonzero ? col_pixel_i : {PIX_W{1'b0}};
          col_value_q[bank] <= col_nonzero ? col_syn_i : {ACC_W{1'b0}};
        end
      end
    end
  endgenerate

  // row reference, one tile at a time, held at the handoff while the copies read it
  reg eval_busy_q;
  reg eval_bank_q;
  reg read_q;

  wire row_end = read_q && row_valid_i && row_last_i;

  assign row_start_o = ref_valid_i && !clear_i && !eval_busy_q && col_done_q[ref_bank_i];
  assign ref_ready_o = !clear_i && row_end;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eval_busy_q <= 1'b0;
      read_q <= 1'b0;
    end else if (clear_i) begin
      eval_busy_q <= 1'b0;
      read_q <= 1'b0;
    end else begin
      if (row_start_o) begin
        eval_busy_q <= 1'b1;
      end else if (vrd_take) begin
        eval_busy_q <= 1'b0;
      end
      if (row_start_o) begin
        read_q <= 1'b1;
      end else if (row_end) begin
        read_q <= 1'b0;
      end
    end
  end

  always @(posedge clk_i) begin
    if (row_start_o) begin
      eval_bank_q <= ref_bank_i;
    end
  end

  // lowest nonzero lane of a group
  reg [GROUP-1:0] group_nz;
  reg group_any;
  reg group_many;
  reg [GROUP_W-1:0] group_low;
  integer member;

  always @(*) begin
    group_any  = 1'b0;
    group_many = 1'b0;
    group_low  = {GROUP_W{1'b0}};
    for (member = 0; member < GROUP; member = member + 1) begin
      group_nz[member] = |row_syn_i[member*ACC_W+:ACC_W];
    end
    for (member = GROUP - 1; member >= 0; member = member - 1) begin
      if (group_nz[member]) begin
        group_low = member[GROUP_W-1:0];
      end
    end
    for (member = 0; member < GROUP; member = member + 1) begin
      group_many = group_many || (group_any && group_nz[member]);
      group_any  = group_any || group_nz[member];
    end
  end

  wire [ACC_W-1:0] group_value = row_syn_i[group_low*ACC_W+:ACC_W];

  // across groups, which arrive in lane order
  reg [ROUND_W-1:0] scan_round_q;
  reg row_done_q;
  reg [1:0] row_count_q;
  reg [LANE_W-1:0] row_lane_q;
  reg [ACC_W-1:0] row_value_q;
  reg row_diff_seen_q;
  reg row_diff_q;

  wire scan = read_q && row_valid_i;
  wire row_empty = (row_count_q == COUNT_NONE);
  wire decide = row_done_q && row_diff_seen_q;
  wire [LANE_W-1:0] scan_lane;

  generate
    if (GROUP > 1) begin : g_lane_wide
      assign scan_lane = {scan_round_q, group_low};
    end else begin : g_lane_one
      assign scan_lane = scan_round_q;
    end
  endgenerate

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_round_q <= {ROUND_W{1'b0}};
      row_done_q <= 1'b0;
      row_count_q <= COUNT_NONE;
    end else if (clear_i || row_start_o) begin
      scan_round_q <= {ROUND_W{1'b0}};
      row_done_q <= 1'b0;
      row_count_q <= COUNT_NONE;
    end else if (decide) begin
      row_done_q <= 1'b0;
    end else if (scan) begin
      scan_round_q <= scan_round_q + {{(ROUND_W - 1) {1'b0}}, 1'b1};
      row_done_q <= row_last_i;
      if (group_any) begin
        row_count_q <= (row_empty && !group_many) ? COUNT_ONE : COUNT_MANY;
      end
    end
  end

  always @(posedge clk_i) begin
    if (row_start_o) begin
      row_lane_q  <= {LANE_W{1'b0}};
      row_value_q <= {ACC_W{1'b0}};
    end else if (scan && group_any && row_empty) begin
      row_lane_q  <= scan_lane;
      row_value_q <= group_value;
    end
  end

  // copy compare of the rows may come at any time after the start
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_diff_seen_q <= 1'b0;
      row_diff_q <= 1'b0;
    end else if (clear_i || decide || row_start_o) begin
      row_diff_seen_q <= 1'b0;
      row_diff_q <= 1'b0;
    end else if (row_diff_valid_i) begin
      row_diff_seen_q <= 1'b1;
      row_diff_q <= row_diff_i;
    end
  end

  // decision
  wire [1:0] col_count = col_count_q[eval_bank_q];
  wire [PIX_W-1:0] col_pixel = col_pixel_q[eval_bank_q];
  wire [ACC_W-1:0] col_value = col_value_q[eval_bank_q];
  wire copies_differ = col_diff_q[eval_bank_q] || row_diff_q;
  wire [CHK_SRC_W-1:0] source_mask = flag_q[eval_bank_q] | (copies_differ ? (1 << CHK_SRC_COPIES) : 0);
  wire row_none = (row_count_q == COUNT_NONE);
  wire row_one = (row_count_q == COUNT_ONE);
  wire col_none = (col_count == COUNT_NONE);
  wire col_one = (col_count == COUNT_ONE);

  reg [VRD_W-1:0] kind;
  reg [LANE_W-1:0] lane_sel;
  reg [PIX_W-1:0] pixel_sel;
  reg [ACC_W-1:0] syndrome_sel;

  always @(*) begin
    if (|source_mask) begin
      kind = VRD_CHECKER;
      lane_sel = {LANE_W{1'b0}};
      pixel_sel = {PIX_W{1'b0}};
      syndrome_sel = {{(ACC_W - CHK_SRC_W) {1'b0}}, source_mask};
    end else if (row_none && col_none) begin
      kind = VRD_CLEAN;
      lane_sel = {LANE_W{1'b0}};
      pixel_sel = {PIX_W{1'b0}};
      syndrome_sel = {ACC_W{1'b0}};
    end else if (row_one && col_one && (row_value_q == col_value)) begin
      kind = VRD_CORRECTED;
      lane_sel = row_lane_q;
      pixel_sel = col_pixel;
      syndrome_sel = col_value;
    end else if (row_one && col_none) begin
      kind = VRD_ROW_CHECK;
      lane_sel = row_lane_q;
      pixel_sel = {PIX_W{1'b0}};
      syndrome_sel = row_value_q;
    end else if (row_none && col_one) begin
      kind = VRD_COL_CHECK;
      lane_sel = {LANE_W{1'b0}};
      pixel_sel = col_pixel;
      syndrome_sel = col_value;
    end else begin
      kind = VRD_UNCORR;
      lane_sel = row_lane_q;
      pixel_sel = col_pixel;
      syndrome_sel = col_none ? row_value_q : col_value;
    end
  end

  // correction before the verdict
  reg fix_valid_q;
  reg held_q;
  reg vrd_bank_q;
  reg [VRD_W-1:0] vrd_kind_q;
  reg [LANE_W-1:0] vrd_lane_q;
  reg [PIX_W-1:0] vrd_pixel_q;
  reg [ACC_W-1:0] vrd_syndrome_q;
  reg copies_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fix_valid_q <= 1'b0;
      held_q <= 1'b0;
    end else if (clear_i) begin
      fix_valid_q <= 1'b0;
      held_q <= 1'b0;
    end else begin
      if (decide) begin
        fix_valid_q <= (kind == VRD_CORRECTED);
        held_q <= (kind != VRD_CORRECTED);
      end else if (fix_valid_q && fix_done_i) begin
        fix_valid_q <= 1'b0;
        held_q <= 1'b1;
      end else if (vrd_take) begin
        held_q <= 1'b0;
      end
    end
  end

  always @(posedge clk_i) begin
    if (decide) begin
      vrd_bank_q <= eval_bank_q;
      vrd_kind_q <= kind;
      vrd_lane_q <= lane_sel;
      vrd_pixel_q <= pixel_sel;
      vrd_syndrome_q <= syndrome_sel;
      copies_q <= copies_differ;
    end
  end

  // the verdict goes out only with ready, so a flag up to the take still turns it into CHECKER
  wire [CHK_SRC_W-1:0] fail_mask = flag_q[vrd_bank_q] | flag_set[vrd_bank_q] |
      (copies_q ? (1 << CHK_SRC_COPIES) : {CHK_SRC_W{1'b0}});
  wire fail = |fail_mask;

  assign fix_valid_o = fix_valid_q;
  assign fix_bank_o = vrd_bank_q;
  assign fix_lane_o = vrd_lane_q;
  assign fix_pixel_o = vrd_pixel_q;
  assign fix_value_o = vrd_syndrome_q;

  assign vrd_valid_o = held_q && vrd_ready_i;
  assign vrd_bank_o = vrd_bank_q;
  assign vrd_kind_o = fail ? VRD_CHECKER : vrd_kind_q;
  assign vrd_lane_o = fail ? {LANE_W{1'b0}} : vrd_lane_q;
  assign vrd_pixel_o = fail ? {PIX_W{1'b0}} : vrd_pixel_q;
  assign vrd_syndrome_o = fail ? {{(ACC_W - CHK_SRC_W) {1'b0}}, fail_mask} : vrd_syndrome_q;
  assign vrd_held_o = held_q;
  assign vrd_repair_o = held_q && (vrd_kind_q == VRD_COL_CHECK);

  assign busy_o = eval_busy_q;

endmodule

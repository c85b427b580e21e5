module mnt_acc_vrd #(
    parameter integer N = 32,
    parameter integer PIX_W = 8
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

    input wire            row_valid_i,
    input wire [N*32-1:0] row_syn_i,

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

    output wire busy_o
);

  // shared codes, only some are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "mnt_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer ACC_W = 32;
  localparam integer LANE_W = (N > 1) ? $clog2(N) : 1;
  localparam integer BANKS = 2;
  localparam integer GROUP = (N < 8) ? N : 8;
  localparam integer GROUPS = N / GROUP;
  localparam integer GROUP_W = (GROUP > 1) ? $clog2(GROUP) : 1;

  // syndrome counts saturate at two
  localparam [1:0] COUNT_NONE = 2'd0;
  localparam [1:0] COUNT_ONE = 2'd1;
  localparam [1:0] COUNT_MANY = 2'd2;

  wire vrd_take = vrd_valid_o && vrd_ready_i;

  // checker-fault flags per bank
  reg [CHK_SRC_W-1:0] flag_q[0:BANKS-1];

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
      wire [CHK_SRC_W-1:0] flag_set =
          ((arr_fault_valid_i && (arr_fault_bank_i == bank)) ? arr_fault_src_i : {CHK_SRC_W{1'b0}}) |
          ((wgt_fault_valid_i && (wgt_fault_bank_i == bank)) ? (1 << CHK_SRC_WEIGHT) : {CHK_SRC_W{1'b0}});

      // a flag in the cycle of the take is kept for the bank's next tile
      always @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          flag_q[bank] <= {CHK_SRC_W{1'b0}};
        end else if (clear_i) begin
          flag_q[bank] <= {CHK_SRC_W{1'b0}};
        end else begin
          flag_q[bank] <= (taken ? {CHK_SRC_W{1'b0}} : flag_q[bank]) | flag_set;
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

  // row reference, one tile at a time
  reg eval_busy_q;
  reg eval_bank_q;

  assign ref_ready_o = !clear_i && !eval_busy_q && col_done_q[ref_bank_i];
  wire ref_take = ref_valid_i && ref_ready_o;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eval_busy_q <= 1'b0;
    end else if (clear_i || vrd_take) begin
      eval_busy_q <= 1'b0;
    end else if (ref_take) begin
      eval_busy_q <= 1'b1;
    end
  end

  always @(posedge clk_i) begin
    if (ref_take) begin
      eval_bank_q <= ref_bank_i;
    end
  end

  // row zero tests
  reg row_valid_s1;
  reg [N-1:0] row_nz_s1;
  integer lane;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_valid_s1 <= 1'b0;
    end else begin
      row_valid_s1 <= row_valid_i && !clear_i;
    end
  end

  always @(posedge clk_i) begin
    if (row_valid_i) begin
      for (lane = 0; lane < N; lane = lane + 1) begin
        row_nz_s1[lane] <= |row_syn_i[lane*ACC_W+:ACC_W];
      end
    end
  end

  // lowest nonzero lane and count within each group
  reg row_valid_s2;
  reg [GROUPS-1:0] group_any_s2;
  reg [GROUPS-1:0] group_many_s2;
  reg [GROUPS*GROUP_W-1:0] group_low_s2;

  function automatic [GROUP_W+1:0] group_scan;
    input [GROUP-1:0] bits;
    integer member;
    reg any;
    reg many;
    reg [GROUP_W-1:0] low;
    begin
      any  = 1'b0;
      many = 1'b0;
      low  = {GROUP_W{1'b0}};
      for (member = GROUP - 1; member >= 0; member = member - 1) begin
        if (bits[member]) begin
          low = member[GROUP_W-1:0];
        end
      end
      for (member = 0; member < GROUP; member = member + 1) begin
        many = many || (any && bits[member]);
        any  = any || bits[member];
      end
      group_scan = {many, any, low};
    end
  endfunction

  wire [GROUPS-1:0] group_any;
  wire [GROUPS-1:0] group_many;
  wire [GROUPS*GROUP_W-1:0] group_low;

  genvar group;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      assign {group_many[group], group_any[group], group_low[group*GROUP_W+:GROUP_W]} = group_scan(
          row_nz_s1[group*GROUP+:GROUP]
      );
    end
  endgenerate

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_valid_s2 <= 1'b0;
    end else begin
      row_valid_s2 <= row_valid_s1 && !clear_i;
    end
  end

  always @(posedge clk_i) begin
    if (row_valid_s1) begin
      group_any_s2  <= group_any;
      group_many_s2 <= group_many;
      group_low_s2  <= group_low;
    end
  end

  // across groups
  reg row_valid_s3;
  reg [1:0] row_count_s3;
  reg [LANE_W-1:0] row_lane_s3;

  function automatic [LANE_W+1:0] lane_scan;
    input [GROUPS-1:0] any_bits;
    input [GROUPS-1:0] many_bits;
    input [GROUPS*GROUP_W-1:0] low_bits;
    integer index;
    reg any;
    reg many;
    // lane number in integer arithmetic, only its low bits are kept
    /* verilator lint_off UNUSEDSIGNAL */
    reg [31:0] position;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      any = 1'b0;
      many = 1'b0;
      position = 32'd0;
      for (index = GROUPS - 1; index >= 0; index = index - 1) begin
        if (any_bits[index]) begin
          position = index * GROUP + {{(32 - GROUP_W) {1'b0}}, low_bits[index*GROUP_W+:GROUP_W]};
        end
      end
      for (index = 0; index < GROUPS; index = index + 1) begin
        many = many || many_bits[index] || (any && any_bits[index]);
        any  = any || any_bits[index];
      end
      lane_scan = {many, any, position[LANE_W-1:0]};
    end
  endfunction

  wire row_any;
  wire row_many;
  wire [LANE_W-1:0] row_lane;

  assign {row_many, row_any, row_lane} = lane_scan(group_any_s2, group_many_s2, group_low_s2);

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_valid_s3 <= 1'b0;
    end else begin
      row_valid_s3 <= row_valid_s2 && !clear_i;
    end
  end

  always @(posedge clk_i) begin
    if (row_valid_s2) begin
      row_count_s3 <= row_many ? COUNT_MANY : (row_any ? COUNT_ONE : COUNT_NONE);
      row_lane_s3  <= row_lane;
    end
  end

  // row syndrome of the lowest lane, held until the decision
  reg row_valid_s4;
  reg [1:0] row_count_s4;
  reg [LANE_W-1:0] row_lane_s4;
  reg [ACC_W-1:0] row_value_s4;
  reg row_diff_seen_q;
  reg row_diff_q;

  wire decide = row_valid_s4 && row_diff_seen_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_valid_s4 <= 1'b0;
    end else if (clear_i || decide) begin
      row_valid_s4 <= 1'b0;
    end else if (row_valid_s3) begin
      row_valid_s4 <= 1'b1;
    end
  end

  always @(posedge clk_i) begin
    if (row_valid_s3) begin
      row_count_s4 <= row_count_s3;
      row_lane_s4  <= row_lane_s3;
      row_value_s4 <= row_syn_i[row_lane_s3*ACC_W+:ACC_W];
    end
  end

  // copy compare of the rows may come at any time after the reference
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_diff_seen_q <= 1'b0;
      row_diff_q <= 1'b0;
    end else if (clear_i || decide || ref_take) begin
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
  wire row_none = (row_count_s4 == COUNT_NONE);
  wire row_one = (row_count_s4 == COUNT_ONE);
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
    end else if (row_one && col_one && (row_value_s4 == col_value)) begin
      kind = VRD_CORRECTED;
      lane_sel = row_lane_s4;
      pixel_sel = col_pixel;
      syndrome_sel = col_value;
    end else if (row_one && col_none) begin
      kind = VRD_ROW_CHECK;
      lane_sel = row_lane_s4;
      pixel_sel = {PIX_W{1'b0}};
      syndrome_sel = row_value_s4;
    end else if (row_none && col_one) begin
      kind = VRD_COL_CHECK;
      lane_sel = {LANE_W{1'b0}};
      pixel_sel = col_pixel;
      syndrome_sel = col_value;
    end else begin
      kind = VRD_UNCORR;
      lane_sel = row_lane_s4;
      pixel_sel = col_pixel;
      syndrome_sel = col_none ? row_value_s4 : col_value;
    end
  end

  // correction before the verdict
  reg fix_valid_q;
  reg vrd_valid_q;
  reg vrd_bank_q;
  reg [VRD_W-1:0] vrd_kind_q;
  reg [LANE_W-1:0] vrd_lane_q;
  reg [PIX_W-1:0] vrd_pixel_q;
  reg [ACC_W-1:0] vrd_syndrome_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fix_valid_q <= 1'b0;
      vrd_valid_q <= 1'b0;
    end else if (clear_i) begin
      fix_valid_q <= 1'b0;
      vrd_valid_q <= 1'b0;
    end else begin
      if (decide) begin
        fix_valid_q <= (kind == VRD_CORRECTED);
        vrd_valid_q <= (kind != VRD_CORRECTED);
      end else if (fix_valid_q && fix_done_i) begin
        fix_valid_q <= 1'b0;
        vrd_valid_q <= 1'b1;
      end else if (vrd_take) begin
        vrd_valid_q <= 1'b0;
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
    end
  end

  assign fix_valid_o = fix_valid_q;
  assign fix_bank_o = vrd_bank_q;
  assign fix_lane_o = vrd_lane_q;
  assign fix_pixel_o = vrd_pixel_q;
  assign fix_value_o = vrd_syndrome_q;

  assign vrd_valid_o = vrd_valid_q;
  assign vrd_bank_o = vrd_bank_q;
  assign vrd_kind_o = vrd_kind_q;
  assign vrd_lane_o = vrd_lane_q;
  assign vrd_pixel_o = vrd_pixel_q;
  assign vrd_syndrome_o = vrd_syndrome_q;

  assign busy_o = eval_busy_q;

endmodule

module mnt_cmd_bound (
    clk_i,
    rst_ni,
    busy_start_i,
    layer_start_i,
    end_i,
    abort_i,
    act_cmd_tile_fed_i,
    act_cmd_tile_fed_bank_i,
    arr_acc_end_valid_i,
    arr_acc_end_bank_i,
    bank_feed_i,
    last_issue_i,
    vrd_take_i,
    vrd_bank_i,
    pass_start_i,
    bus_busy_i,
    tile_armed_o,
    tile_pass_o,
    stall_pass_o
);

  parameter integer N = 32;
  // zero keeps the bounds of the specification, the proof harness shortens them
  parameter integer TILE_LIMIT = 0;
  parameter integer STALL_LIMIT = 0;

  // shared sizes and codes, only some are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "mnt_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer BANKS = 2;
  localparam integer TILE_MAX = (TILE_LIMIT > 0) ? TILE_LIMIT : TILE_VERDICT_MAX;
  localparam integer STALL_MAX = (STALL_LIMIT > 0) ? STALL_LIMIT : LAYER_STALL_MAX;
  localparam integer TILE_CNT_W = $clog2(TILE_MAX + 1);
  localparam integer STALL_CNT_W = $clog2(STALL_MAX);
  localparam integer STALL_LAST_I = STALL_MAX - 1;
  localparam [TILE_CNT_W-1:0] TILE_LAST = TILE_MAX[TILE_CNT_W-1:0];
  localparam [TILE_CNT_W-1:0] TILE_ONE = 1;
  localparam [STALL_CNT_W-1:0] STALL_LAST = STALL_LAST_I[STALL_CNT_W-1:0];
  localparam [STALL_CNT_W-1:0] STALL_ONE = 1;

  input wire clk_i;
  input wire rst_ni;

  input wire busy_start_i;
  input wire layer_start_i;
  input wire end_i;
  input wire abort_i;

  input wire act_cmd_tile_fed_i;
  input wire act_cmd_tile_fed_bank_i;
  input wire arr_acc_end_valid_i;
  input wire arr_acc_end_bank_i;
  input wire [BANKS-1:0] bank_feed_i;
  input wire last_issue_i;
  input wire vrd_take_i;
  input wire vrd_bank_i;
  input wire pass_start_i;
  input wire bus_busy_i;

  output wire [BANKS-1:0] tile_armed_o;
  output wire [BANKS-1:0] tile_pass_o;
  output wire stall_pass_o;

  integer i;

  wire clear = layer_start_i || end_i || abort_i;

  // tile bound of each bank, from the last pixel fed to the verdict
  reg [BANKS-1:0] tile_armed_q;
  reg [TILE_CNT_W-1:0] tile_count_q[0:BANKS-1];
  reg [BANKS-1:0] tile_pass_q;
  reg [BANKS-1:0] tile_taken_q;

  reg [BANKS-1:0] tile_vrd;
  reg [BANKS-1:0] tile_open;
  reg [BANKS-1:0] tile_wait;
  reg [BANKS-1:0] tile_first;
  reg [BANKS-1:0] tile_fed;
  reg [BANKS-1:0] tile_end;
  reg [BANKS-1:0] tile_due;
  reg [BANKS-1:0] tile_stays;

  // A bound is armed only while its bank holds a tile being fed that has had no verdict, because
  // an upset bank flag of the feeder would otherwise arm the bound of a tile that may already be
  // written. The array's tile end, taken from its own record, arms a bound that the feeder's
  // report left unarmed, so one lost or misdirected report still lets the verdict be taken.
  // Tiles end in issue order, so neither arms the newer tile while the older one is still open.
  always @(*) begin
    for (i = 0; i < BANKS; i = i + 1) begin
      tile_vrd[i]  = vrd_take_i && (vrd_bank_i == i[0]);
      tile_open[i] = bank_feed_i[i] && !tile_vrd[i] && !tile_taken_q[i];
      tile_wait[i] = tile_open[i] && !tile_armed_q[i];
    end
    for (i = 0; i < BANKS; i = i + 1) begin
      tile_first[i] = !(tile_wait[1-i] && (last_issue_i == i[0]));
      tile_fed[i] = act_cmd_tile_fed_i && (act_cmd_tile_fed_bank_i == i[0]) && tile_open[i] &&
          tile_first[i];
      tile_end[i] = arr_acc_end_valid_i && (arr_acc_end_bank_i == i[0]) && tile_wait[i] &&
          tile_first[i];
      tile_due[i] = tile_armed_q[i] && bank_feed_i[i] && (tile_count_q[i] == TILE_LAST) &&
          !tile_vrd[i];
      tile_stays[i] = tile_armed_q[i] && bank_feed_i[i] && !tile_vrd[i] && !tile_due[i];
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tile_armed_q <= {BANKS{1'b0}};
      tile_pass_q  <= {BANKS{1'b0}};
      tile_taken_q <= {BANKS{1'b0}};
      for (i = 0; i < BANKS; i = i + 1) begin
        tile_count_q[i] <= {TILE_CNT_W{1'b0}};
      end
    end else if (clear) begin
      tile_armed_q <= {BANKS{1'b0}};
      tile_pass_q  <= {BANKS{1'b0}};
      tile_taken_q <= {BANKS{1'b0}};
    end else begin
      tile_pass_q  <= tile_due;
      tile_taken_q <= tile_vrd;
      for (i = 0; i < BANKS; i = i + 1) begin
        if (tile_fed[i] || tile_end[i]) begin
          tile_armed_q[i] <= 1'b1;
          tile_count_q[i] <= TILE_ONE;
        end else if (tile_stays[i]) begin
          tile_count_q[i] <= tile_count_q[i] + TILE_ONE;
        end else begin
          tile_armed_q[i] <= 1'b0;
        end
      end
    end
  end

  // stall bound, from the descriptor leaving the queue to the layer end
  reg live_q;
  reg [STALL_CNT_W-1:0] stall_count_q;
  reg stall_pass_q;

  wire stall_on = live_q && !abort_i;
  wire stall_event = pass_start_i || vrd_take_i || bus_busy_i;
  wire stall_due = stall_on && !end_i && !stall_event && (stall_count_q == STALL_LAST);

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else if (end_i) begin
      live_q <= 1'b0;
    end else if (busy_start_i) begin
      live_q <= 1'b1;
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stall_count_q <= {STALL_CNT_W{1'b0}};
      stall_pass_q  <= 1'b0;
    end else begin
      stall_pass_q <= stall_due;
      if (!stall_on || stall_event || stall_due) begin
        stall_count_q <= {STALL_CNT_W{1'b0}};
      end else begin
        stall_count_q <= stall_count_q + STALL_ONE;
      end
    end
  end

  assign tile_armed_o = tile_armed_q;
  assign tile_pass_o  = tile_pass_q;
  assign stall_pass_o = stall_pass_q;

endmodule

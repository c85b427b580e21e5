module mnt_cmd_cfg_par (
    clk_i,
    rst_ni,
    start_i,
    go_i,
    end_i,
    hold_i,
    layer_next_i,
    mode_next_i,
    chan_next_i,
    size_next_i,
    loop_next_i,
    addr_next_i,
    layer_i,
    mode_i,
    chan_i,
    size_i,
    loop_i,
    addr_i,
    layer_good_o,
    fault_o
);

  parameter integer N = 32;

  // shared sizes and codes, only some are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "mnt_params.vh"
  `include "mnt_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer QUO_W = PIX_W + 1;
  localparam integer MODE_W = DCFG_LAYER_W + 3 + 1 + 2 * DCFG_PAD_W + 2;
  localparam integer CHAN_W = 2 * CH_W + CG_W + KG_W + PASS_W;
  localparam integer SIZE_W = 4 * DIM_W;
  localparam integer LOOP_W = 1 + TILE_IDX_W + PIX_CNT_W + QUO_W + DIM_W;
  localparam integer ADDRS = 8;
  localparam integer GROUPS = ADDRS + 5;

  input wire clk_i;
  input wire rst_ni;
  input wire start_i;
  input wire go_i;
  input wire end_i;
  input wire hold_i;

  input wire [DCFG_LAYER_W-1:0] layer_next_i;
  input wire [MODE_W-1:0] mode_next_i;
  input wire [CHAN_W-1:0] chan_next_i;
  input wire [SIZE_W-1:0] size_next_i;
  input wire [LOOP_W-1:0] loop_next_i;
  input wire [ADDRS*ADDR_W-1:0] addr_next_i;
  input wire [DCFG_LAYER_W-1:0] layer_i;
  input wire [MODE_W-1:0] mode_i;
  input wire [CHAN_W-1:0] chan_i;
  input wire [SIZE_W-1:0] size_i;
  input wire [LOOP_W-1:0] loop_i;
  input wire [ADDRS*ADDR_W-1:0] addr_i;

  output wire layer_good_o;
  output wire fault_o;

  // one parity bit per group, the layer number on top
  reg [GROUPS-1:0] parity_next;
  reg [GROUPS-1:0] parity_now;
  integer i;

  always @(*) begin
    parity_next[GROUPS-1] = ^layer_next_i;
    parity_next[GROUPS-2] = ^mode_next_i;
    parity_next[GROUPS-3] = ^chan_next_i;
    parity_next[GROUPS-4] = ^size_next_i;
    parity_next[GROUPS-5] = ^loop_next_i;
    parity_now[GROUPS-1]  = ^layer_i;
    parity_now[GROUPS-2]  = ^mode_i;
    parity_now[GROUPS-3]  = ^chan_i;
    parity_now[GROUPS-4]  = ^size_i;
    parity_now[GROUPS-5]  = ^loop_i;
    for (i = 0; i < ADDRS; i = i + 1) begin
      parity_next[i] = ^addr_next_i[i*ADDR_W+:ADDR_W];
      parity_now[i]  = ^addr_i[i*ADDR_W+:ADDR_W];
    end
  end

  reg [GROUPS-1:0] parity_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parity_q <= {GROUPS{1'b0}};
    end else if (go_i) begin
      parity_q <= parity_next;
    end
  end

  // The check is live from the start pulse to the end of the layer. Its enable is kept twice and
  // either copy keeps the check on, so one upset cannot switch it off. Copies that differ while
  // the layer runs are reported like a failed field. Both are cleared when the next descriptor
  // is fetched, so a copy set by an upset between layers checks nothing that is being rewritten.
  reg [1:0] live_q;
  reg fault_q;

  wire live = |live_q;
  wire split = live_q[0] != live_q[1];

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q  <= 2'b00;
      fault_q <= 1'b0;
    end else begin
      if (end_i) begin
        live_q <= 2'b00;
      end else if (go_i) begin
        live_q <= 2'b11;
      end else if (start_i) begin
        live_q <= 2'b00;
      end
      fault_q <= live && !end_i && ((parity_now != parity_q) || (split && hold_i));
    end
  end

  assign layer_good_o = !live || (parity_now[GROUPS-1] == parity_q[GROUPS-1]);
  assign fault_o = fault_q;

endmodule

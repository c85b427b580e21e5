module mnt_cmd_retry (
    clk_i,
    rst_ni,
    clear_i,
    drain_push_i,
    drain_entry_i,
    drain_full_o,
    drain_empty_o,
    drain_pop_i,
    drain_entry_o,
    drain_bad_o,
    retry_push_i,
    retry_entry_i,
    retry_pop_i,
    retry_valid_o,
    retry_entry_o,
    retry_pending_o,
    check_fault_o
);

  parameter integer N = 32;

  // shared sizes and codes, only some are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "mnt_params.vh"
  `include "mnt_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer TILE_LOW_W = LAYER_PIX_W - PIX_W;
  localparam integer TILE_W = KG_W + TILE_LOW_W + LAYER_TILE_W + 2 * DIM_W + PIX_CNT_W;
  localparam integer DRAIN_W = TILE_W + 2;
  localparam integer QUEUE_DEPTH = 8;
  localparam integer LEVEL_W = 4;
  localparam [LEVEL_W-1:0] LEVEL_FULL = QUEUE_DEPTH[LEVEL_W-1:0];

  input wire clk_i;
  input wire rst_ni;
  input wire clear_i;

  input wire drain_push_i;
  input wire [DRAIN_W-1:0] drain_entry_i;
  output wire drain_full_o;
  output wire drain_empty_o;
  input wire drain_pop_i;
  output wire [DRAIN_W-1:0] drain_entry_o;
  output wire drain_bad_o;

  input wire retry_push_i;
  input wire [TILE_W-1:0] retry_entry_i;
  input wire retry_pop_i;
  output wire retry_valid_o;
  output wire [TILE_W-1:0] retry_entry_o;
  output wire retry_pending_o;

  output wire check_fault_o;

  // drained tiles in drain order, the entry follows its pop by one cycle
  wire [LEVEL_W-1:0] drain_level;
  /* verilator lint_off UNUSEDSIGNAL */
  wire drain_held;
  wire drain_head_good;
  wire drain_pending;
  /* verilator lint_on UNUSEDSIGNAL */
  wire drain_check;

  mnt_cmd_pq #(
      .WIDTH(DRAIN_W),
      .AHEAD(0)
  ) u_drain_queue (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear_i),
      .push_i       (drain_push_i),
      .entry_i      (drain_entry_i),
      .pop_i        (drain_pop_i),
      .level_o      (drain_level),
      .entry_o      (drain_entry_o),
      .held_o       (drain_held),
      .head_good_o  (drain_head_good),
      .pending_o    (drain_pending),
      .word_bad_o   (drain_bad_o),
      .check_fault_o(drain_check)
  );

  // retries waiting for a bank, the head is read ahead into the memory's output register
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LEVEL_W-1:0] retry_stored;
  wire retry_held;
  wire retry_word_bad;
  /* verilator lint_on UNUSEDSIGNAL */
  wire retry_check;

  mnt_cmd_pq #(
      .WIDTH(TILE_W),
      .AHEAD(1)
  ) u_retry_queue (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear_i),
      .push_i       (retry_push_i),
      .entry_i      (retry_entry_i),
      .pop_i        (retry_pop_i),
      .level_o      (retry_stored),
      .entry_o      (retry_entry_o),
      .held_o       (retry_held),
      .head_good_o  (retry_valid_o),
      .pending_o    (retry_pending_o),
      .word_bad_o   (retry_word_bad),
      .check_fault_o(retry_check)
  );

  assign drain_full_o  = drain_level == LEVEL_FULL;
  assign drain_empty_o = drain_level == {LEVEL_W{1'b0}};
  assign check_fault_o = drain_check || retry_check;

endmodule

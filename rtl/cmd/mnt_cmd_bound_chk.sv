module mnt_cmd_bound_chk #(
    parameter int N = 32
) (
    input logic clk_i,
    input logic rst_ni,

    input logic       queue_pop,
    input logic       cmd_layer_start_o,
    input logic       layer_end,
    input logic       cmd_abort_o,
    input logic       fault_o,
    input logic [5:0] units_idle,
    input logic [3:0] abort_code,

    input logic act_cmd_tile_fed_i,
    input logic act_cmd_tile_fed_bank_i,
    input logic arr_acc_end_valid_i,
    input logic arr_acc_end_bank_i,
    input logic [1:0] bank_feed,
    input logic act_wgt_pass_start_i,
    input logic vrd_hs,
    input logic acc_cmd_vrd_bank_i,
    input logic [4:0] axi_valid,
    input logic dma_idle_i,

    input logic [1:0] tile_armed,
    input logic [1:0] tile_pass,
    input logic       stall_pass,

    input logic        log_push,
    input logic [ 2:0] log_push_kind,
    input logic [12:0] log_push_channel,
    input logic [17:0] log_push_pixel,
    input logic [31:0] log_push_syndrome
);

  // shared sizes and codes, only some are used here
  `include "mnt_params.vh"
  `include "mnt_regs.vh"

  localparam int IDLE_END_MAX = 4;
  localparam int LOG_WAIT_MAX = 3;

  // the bank given its tile last, from the rise of its feed, which is the order of the issue
  logic [1:0] feed_q;
  logic newest_q;
  wire [1:0] feed_rose = bank_feed & ~feed_q;
  wire newest = feed_rose[1] ? 1'b1 : (feed_rose[0] ? 1'b0 : newest_q);
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      feed_q   <= '0;
      newest_q <= 1'b0;
    end else begin
      feed_q   <= bank_feed;
      newest_q <= newest;
    end
  end

  // reference ages of the tile bounds, in cycles since the last pixel of a tile being fed, or
  // since the array's end of that tile when the feeder's report was not taken
  logic tile_armed_q[2];
  logic tile_expired_q[2];
  logic tile_taken_q[2];
  int tile_age_q[2];
  logic [1:0] vrd;
  logic [1:0] open;
  logic [1:0] waits;
  logic [1:0] first;
  logic [1:0] fed;
  logic [1:0] ended;
  always_comb begin
    for (int b = 0; b < 2; b++) begin
      vrd[b]   = vrd_hs && acc_cmd_vrd_bank_i == 1'(b);
      open[b]  = bank_feed[b] && !vrd[b] && !tile_taken_q[b];
      waits[b] = open[b] && !tile_armed_q[b];
    end
    for (int b = 0; b < 2; b++) begin
      first[b] = !(waits[1-b] && newest == 1'(b));
      fed[b]   = act_cmd_tile_fed_i && act_cmd_tile_fed_bank_i == 1'(b) && open[b] && first[b];
      ended[b] = arr_acc_end_valid_i && arr_acc_end_bank_i == 1'(b) && waits[b] && first[b];
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_tile
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        tile_armed_q[b] <= 1'b0;
        tile_expired_q[b] <= 1'b0;
        tile_taken_q[b] <= 1'b0;
        tile_age_q[b] <= 0;
      end else if (cmd_layer_start_o || layer_end || cmd_abort_o) begin
        tile_armed_q[b]   <= 1'b0;
        tile_expired_q[b] <= 1'b0;
        tile_taken_q[b]   <= 1'b0;
      end else begin
        tile_expired_q[b] <= tile_armed_q[b] && bank_feed[b] && tile_age_q[b] == TILE_VERDICT_MAX &&
            !vrd[b];
        tile_taken_q[b] <= vrd[b];
        if (fed[b] || ended[b]) begin
          tile_armed_q[b] <= 1'b1;
          tile_age_q[b]   <= 1;
        end else if (vrd[b] || !bank_feed[b] || tile_age_q[b] == TILE_VERDICT_MAX) begin
          tile_armed_q[b] <= 1'b0;
        end else if (tile_armed_q[b]) begin
          tile_age_q[b] <= tile_age_q[b] + 1;
        end
      end
    end
  end

  // reference length of the current stretch without progress, this cycle included
  logic live_q;
  int   stall_run_q;
  wire  stall_event = act_wgt_pass_start_i || vrd_hs || (|axi_valid) || !dma_idle_i;
  wire  stall_counted = live_q && !cmd_abort_o && !stall_event;
  int   stall_run;
  always_comb stall_run = stall_counted ? stall_run_q + 1 : 0;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
      stall_run_q <= 0;
    end else begin
      if (layer_end) live_q <= 1'b0;
      else if (queue_pop) live_q <= 1'b1;
      stall_run_q <= (stall_run >= LAYER_STALL_MAX) ? 0 : stall_run;
    end
  end

  // a passed bound, until its layer ends
  wire  passed = ((|tile_pass) || stall_pass) && !cmd_abort_o;
  logic bound_q;
  logic log_owed_q;
  logic stall_src_q;
  int   idle_run_q;
  int   log_wait_q;
  wire  timeout_push = log_push && log_push_kind == VRD_TIMEOUT;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bound_q <= 1'b0;
      log_owed_q <= 1'b0;
      stall_src_q <= 1'b0;
      idle_run_q <= 0;
      log_wait_q <= 0;
    end else begin
      if (layer_end) bound_q <= 1'b0;
      else if (passed) bound_q <= 1'b1;
      if (passed) begin
        log_owed_q  <= 1'b1;
        stall_src_q <= !(|tile_pass);
      end else if (timeout_push) begin
        log_owed_q <= 1'b0;
      end
      log_wait_q <= (log_owed_q && !timeout_push) ? log_wait_q + 1 : 0;
      idle_run_q <= (bound_q && (&units_idle) && !layer_end) ? idle_run_q + 1 : 0;
    end
  end

  logic live_chk_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) live_chk_q <= 1'b0;
    else live_chk_q <= 1'b1;
  end

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!live_chk_q || !rst_ni);

  // the bounds are armed as the reference arms them, and a tile of a bank being fed whose end
  // the array reports is armed from the next cycle, even when the feeder's report was lost
  a_tile_armed_0 :
  assert property (tile_armed[0] == tile_armed_q[0]);
  a_tile_armed_1 :
  assert property (tile_armed[1] == tile_armed_q[1]);
  a_tile_end_armed_0 :
  assert property (arr_acc_end_valid_i && !arr_acc_end_bank_i && waits[0] && first[0] &&
      !cmd_layer_start_o && !layer_end && !cmd_abort_o |=> tile_armed[0]);
  a_tile_end_armed_1 :
  assert property (arr_acc_end_valid_i && arr_acc_end_bank_i && waits[1] && first[1] &&
      !cmd_layer_start_o && !layer_end && !cmd_abort_o |=> tile_armed[1]);

  // a bound is passed exactly when its count is reached without a verdict or progress
  a_tile_pass_exact_0 :
  assert property (tile_pass[0] == tile_expired_q[0]);
  a_tile_pass_exact_1 :
  assert property (tile_pass[1] == tile_expired_q[1]);
  a_stall_pass_due :
  assert property (stall_pass |-> $past(stall_run == LAYER_STALL_MAX && !layer_end));
  a_stall_pass_kept :
  assert property (stall_run == LAYER_STALL_MAX && !layer_end |=> stall_pass);

  // a passed bound raises the fault and ends the layer as uncorrectable
  a_bound_fault :
  assert property (passed |=> fault_o);
  a_bound_abort :
  assert property (passed |=> cmd_abort_o && abort_code == CODE_UNCORRECTABLE);
  a_bound_holds :
  assert property (bound_q && !layer_end |-> cmd_abort_o || passed);
  a_bound_end :
  assert property (idle_run_q <= IDLE_END_MAX);

  // one timeout entry per passed bound, lane 0, pixel 0 of its tile and the source bit
  a_bound_log :
  assert property (log_wait_q <= LOG_WAIT_MAX);
  a_log_owed :
  assert property (timeout_push |-> log_owed_q);
  a_log_fields :
  assert property (timeout_push |-> log_push_channel[LOG_N-1:0] == '0 &&
      log_push_pixel[PIX_W-1:0] == '0 &&
      log_push_syndrome == (stall_src_q ? 32'(1) << TMO_SRC_STALL : 32'(1) << TMO_SRC_TILE));

  c_tile_pass :
  cover property (passed && (|tile_pass));
  c_stall_pass :
  cover property (passed && stall_pass);

endmodule

bind mnt_cmd mnt_cmd_bound_chk #(
    .N(N)
) u_mnt_cmd_bound_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .queue_pop(queue_pop),
    .cmd_layer_start_o(cmd_layer_start_o),
    .layer_end(layer_end),
    .cmd_abort_o(cmd_abort_o),
    .fault_o(fault_o),
    .units_idle({dma_idle_i, act_idle_i, wgt_idle_i, rck_idle_i, acc_idle_i, out_idle_i}),
    .abort_code(u_csr.abort_code_q),
    .act_cmd_tile_fed_i(act_cmd_tile_fed_i),
    .act_cmd_tile_fed_bank_i(act_cmd_tile_fed_bank_i),
    .arr_acc_end_valid_i(arr_acc_end_valid_i),
    .arr_acc_end_bank_i(arr_acc_end_bank_i),
    .bank_feed(cmd_arr_bank_feed_o),
    .act_wgt_pass_start_i(act_wgt_pass_start_i),
    .vrd_hs(acc_cmd_vrd_valid_i && cmd_acc_vrd_ready_o),
    .acc_cmd_vrd_bank_i(acc_cmd_vrd_bank_i),
    .axi_valid({axi_arvalid_i, axi_rvalid_i, axi_awvalid_i, axi_wvalid_i, axi_bvalid_i}),
    .dma_idle_i(dma_idle_i),
    .tile_armed(u_bound.tile_armed_o),
    .tile_pass(u_bound.tile_pass_o),
    .stall_pass(u_bound.stall_pass_o),
    .log_push(log_push),
    .log_push_kind(log_push_kind),
    .log_push_channel(log_push_channel),
    .log_push_pixel(log_push_pixel),
    .log_push_syndrome(log_push_syndrome)
);

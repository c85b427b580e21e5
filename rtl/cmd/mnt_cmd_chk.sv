module mnt_cmd_chk #(
    parameter int N = 32
) (
    input logic clk_i,
    input logic rst_ni,

    input logic        apb_psel_i,
    input logic        apb_penable_i,
    input logic        apb_pwrite_i,
    input logic [11:0] apb_paddr_i,
    input logic [31:0] apb_pwdata_i,
    input logic        apb_pready_o,
    input logic        apb_pslverr_o,
    input logic        fault_o,

    input logic [511:0] cfg_all,
    input logic         cmd_cfg_raw_o,
    input logic [  8:0] cmd_cfg_kg_o,
    input logic [  6:0] cmd_cfg_passes_o,
    input logic [ 12:0] cmd_cfg_tiles_o,
    input logic         cmd_layer_start_o,
    input logic         cmd_abort_o,
    input logic [  5:0] units_idle,

    input logic        cmd_dma_rd_valid_o,
    input logic        dma_cmd_rd_ready_i,
    input logic [31:0] cmd_dma_rd_addr_o,
    input logic [ 3:0] cmd_dma_rd_len_o,

    input logic       cmd_wgt_load_valid_o,
    input logic       wgt_cmd_load_ready_i,
    input logic [8:0] cmd_wgt_load_kgroup_o,
    input logic [5:0] cmd_wgt_load_slot_o,
    input logic       wgt_cmd_load_done_i,
    input logic       cmd_out_param_valid_o,
    input logic       out_cmd_param_ready_i,
    input logic [8:0] cmd_out_param_kgroup_o,
    input logic       out_cmd_param_done_i,

    input logic                 cmd_act_job_valid_o,
    input logic                 act_cmd_job_ready_i,
    input logic [          8:0] cmd_act_job_kgroup_o,
    input logic [          5:0] cmd_act_job_slot_o,
    input logic [          9:0] cmd_act_job_oy_o,
    input logic [          9:0] cmd_act_job_ox_o,
    input logic [$clog2(8*N):0] cmd_act_job_pixels_o,
    input logic                 cmd_act_job_bank_o,
    input logic                 cmd_act_job_retry_o,

    input logic       acc_cmd_vrd_valid_i,
    input logic       cmd_acc_vrd_ready_o,
    input logic       acc_cmd_vrd_bank_i,
    input logic [2:0] acc_cmd_vrd_kind_i,

    input logic                   cmd_out_drain_valid_o,
    input logic                   out_cmd_drain_ready_i,
    input logic                   cmd_out_drain_bank_o,
    input logic [            8:0] cmd_out_drain_kgroup_o,
    input logic [            9:0] cmd_out_drain_oy_o,
    input logic [            9:0] cmd_out_drain_ox_o,
    input logic [  $clog2(8*N):0] cmd_out_drain_pixels_o,
    input logic                   out_cmd_bank_free_i,
    input logic                   out_cmd_bank_free_bank_i,
    input logic                   out_cmd_written_i,
    input logic [            8:0] out_cmd_written_kgroup_i,
    input logic                   out_cmd_drain_fault_i,
    input logic [$clog2(8*N)-1:0] out_cmd_drain_fault_pixel_i,
    input logic [            1:0] out_cmd_drain_fault_src_i,

    input logic [ 4:0] queue_level,
    input logic        queue_pop,
    input logic [ 4:0] log_level,
    input logic        log_push,
    input logic        log_push_retry,
    input logic [ 2:0] log_push_kind,
    input logic [17:0] log_push_pixel,
    input logic [31:0] log_push_syndrome,
    input logic        retry_push,
    input logic [ 3:0] retry_stored,
    input logic        retry_check,
    input logic [ 1:0] bank_record_good,
    input logic [ 1:0] bank_retry,
    input logic        cfg_fault,
    input logic [ 1:0] cfg_live,
    input logic        log_pop,
    input logic        layer_end,
    input logic        reject
);

  // shared sizes and codes, only some are used here
  `include "mnt_params.vh"
  `include "mnt_regs.vh"

  localparam int QUEUE_DEPTH = 16;
  localparam int GROUPS = 1 << KG_W;

  typedef enum logic [1:0] {
    FREE,
    FEED,
    DRAIN,
    OUT
  } owner_t;

  typedef logic [KG_W+2*DIM_W-1:0] tile_key_t;

  // apb decode
  wire  access = apb_psel_i && apb_penable_i;
  wire  write_ctrl = access && apb_pwrite_i && apb_paddr_i[11:2] == REG_CTRL[11:2];
  wire  write_push = access && apb_pwrite_i && apb_paddr_i[11:2] == REG_QUEUE_PUSH[11:2];
  wire  fault_clr = write_ctrl && apb_pwdata_i[CTRL_FAULT_CLR];

  // handshakes
  wire  desc_hs = cmd_dma_rd_valid_o && dma_cmd_rd_ready_i;
  wire  wgt_hs = cmd_wgt_load_valid_o && wgt_cmd_load_ready_i;
  wire  param_hs = cmd_out_param_valid_o && out_cmd_param_ready_i;
  wire  job_hs = cmd_act_job_valid_o && act_cmd_job_ready_i;
  wire  vrd_hs = acc_cmd_vrd_valid_i && cmd_acc_vrd_ready_o;
  wire  drain_hs = cmd_out_drain_valid_o && out_cmd_drain_ready_i;
  wire  split = int'(cmd_cfg_passes_o) <= SLOTS / 2;

  // requests not held over from the previous cycle
  logic desc_held_q;
  logic wgt_held_q;
  logic param_held_q;
  logic job_held_q;
  logic drain_held_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_held_q  <= 1'b0;
      wgt_held_q   <= 1'b0;
      param_held_q <= 1'b0;
      job_held_q   <= 1'b0;
      drain_held_q <= 1'b0;
    end else begin
      desc_held_q  <= cmd_dma_rd_valid_o && !dma_cmd_rd_ready_i;
      wgt_held_q   <= cmd_wgt_load_valid_o && !wgt_cmd_load_ready_i;
      param_held_q <= cmd_out_param_valid_o && !out_cmd_param_ready_i;
      job_held_q   <= cmd_act_job_valid_o && !act_cmd_job_ready_i;
      drain_held_q <= cmd_out_drain_valid_o && !out_cmd_drain_ready_i;
    end
  end

  // a layer is busy from its pop to its end
  logic busy_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) busy_q <= 1'b0;
    else if (queue_pop) busy_q <= 1'b1;
    else if (layer_end) busy_q <= 1'b0;
  end

  // model of the layer, its k-groups and its banks
  logic running_q;
  owner_t bank_owner[2];
  tile_key_t bank_key[2];
  logic [PIX_CNT_W-1:0] bank_pixels[2];
  logic bank_second[2];
  logic allocated[GROUPS];
  logic wgt_done[GROUPS];
  logic param_done[GROUPS];
  logic released[GROUPS];
  int written[GROUPS];
  int wgt_wait[$];
  int param_wait[$];
  int drain_order[$];
  bit issued[tile_key_t];
  bit owed[tile_key_t];
  bit retried[tile_key_t];
  logic vrd_s1;
  logic vrd_bank_s1;
  logic [2:0] vrd_kind_s1;

  // drains in the order the output stage completes them, and drain faults owed a retry
  typedef struct packed {
    tile_key_t key;
    logic second;
  } drained_t;
  drained_t out_order[$];
  bit fault_owed[tile_key_t];
  logic out_head_second;
  always_comb out_head_second = out_order.size() > 0 && out_order[0].second;

  wire tile_key_t job_key = {cmd_act_job_kgroup_o, cmd_act_job_oy_o, cmd_act_job_ox_o};
  wire tile_key_t drain_key = {cmd_out_drain_kgroup_o, cmd_out_drain_oy_o, cmd_out_drain_ox_o};

  int resident_count;
  always_comb begin
    resident_count = 0;
    for (int g = 0; g < GROUPS; g++) begin
      if (allocated[g] && !released[g]) resident_count++;
    end
  end

  wire job_group_resident = wgt_done[cmd_act_job_kgroup_o] && !released[cmd_act_job_kgroup_o] &&
      (cmd_cfg_raw_o || param_done[cmd_act_job_kgroup_o]);
  wire [SLOT_W-1:0] job_slot_expected = split ? {cmd_act_job_kgroup_o[0], 5'd0} : 6'd0;
  wire [SLOT_W-1:0] wgt_slot_expected = split ? {cmd_wgt_load_kgroup_o[0], 5'd0} : 6'd0;
  logic job_retry_allowed;
  logic job_new_allowed;
  logic drain_in_order;
  always_comb begin
    job_retry_allowed = owed.exists(job_key) && !retried.exists(job_key);
    job_new_allowed = !issued.exists(job_key);
    drain_in_order = drain_order.size() > 0 && drain_order[0] == int'(cmd_out_drain_bank_o);
  end
  wire drain_matches = drain_key == bank_key[cmd_out_drain_bank_o] &&
      cmd_out_drain_pixels_o == bank_pixels[cmd_out_drain_bank_o];
  wire written_known = allocated[out_cmd_written_kgroup_i] && !released[out_cmd_written_kgroup_i];

  // the model takes blocking writes because it holds dynamic arrays
  /* verilator lint_off BLKSEQ */
  task automatic clear_model();
    vrd_s1 = 1'b0;
    for (int b = 0; b < 2; b++) begin
      bank_owner[b]  = FREE;
      bank_second[b] = 1'b0;
    end
    for (int g = 0; g < GROUPS; g++) begin
      allocated[g] = 1'b0;
      wgt_done[g] = 1'b0;
      param_done[g] = 1'b0;
      released[g] = 1'b0;
      written[g] = 0;
    end
    wgt_wait.delete();
    param_wait.delete();
    drain_order.delete();
    issued.delete();
    owed.delete();
    retried.delete();
    out_order.delete();
    fault_owed.delete();
  endtask

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q = 1'b0;
      clear_model();
    end else if (cmd_layer_start_o || layer_end) begin
      running_q = cmd_layer_start_o;
      clear_model();
    end else begin
      // the verdict is acted on in the cycle after it is taken
      if (vrd_s1) begin
        if (!cmd_abort_o && vrd_kind_s1 < VRD_UNCORR) begin
          bank_owner[vrd_bank_s1] = DRAIN;
          drain_order.push_back(int'(vrd_bank_s1));
        end else begin
          bank_owner[vrd_bank_s1] = FREE;
          if (!cmd_abort_o && !bank_second[vrd_bank_s1]) owed[bank_key[vrd_bank_s1]] = 1'b1;
        end
      end
      vrd_s1 = vrd_hs;
      vrd_bank_s1 = acc_cmd_vrd_bank_i;
      vrd_kind_s1 = acc_cmd_vrd_kind_i;

      // loads complete in request order
      if (wgt_hs) begin
        allocated[cmd_wgt_load_kgroup_o] = 1'b1;
        wgt_wait.push_back(int'(cmd_wgt_load_kgroup_o));
      end
      if (param_hs) begin
        allocated[cmd_out_param_kgroup_o] = 1'b1;
        param_wait.push_back(int'(cmd_out_param_kgroup_o));
      end
      if (wgt_cmd_load_done_i && wgt_wait.size() > 0) wgt_done[wgt_wait.pop_front()] = 1'b1;
      if (out_cmd_param_done_i && param_wait.size() > 0) begin
        param_done[param_wait.pop_front()] = 1'b1;
      end

      if (job_hs) begin
        bank_owner[cmd_act_job_bank_o] = FEED;
        bank_key[cmd_act_job_bank_o] = job_key;
        bank_pixels[cmd_act_job_bank_o] = cmd_act_job_pixels_o;
        bank_second[cmd_act_job_bank_o] = cmd_act_job_retry_o;
        if (cmd_act_job_retry_o) begin
          retried[job_key] = 1'b1;
          fault_owed.delete(job_key);
        end else issued[job_key] = 1'b1;
      end

      if (drain_hs) begin
        bank_owner[cmd_out_drain_bank_o] = OUT;
        if (drain_order.size() > 0) void'(drain_order.pop_front());
        out_order.push_back('{bank_key[cmd_out_drain_bank_o], bank_second[cmd_out_drain_bank_o]});
      end

      // a drain fault of a first attempt owes a retry, like a failing verdict
      if ((out_cmd_written_i || out_cmd_drain_fault_i) && out_order.size() > 0) begin
        if (out_cmd_drain_fault_i && !cmd_abort_o && !out_order[0].second) begin
          owed[out_order[0].key] = 1'b1;
          fault_owed[out_order[0].key] = 1'b1;
        end
        void'(out_order.pop_front());
      end
      if (out_cmd_bank_free_i) bank_owner[out_cmd_bank_free_bank_i] = FREE;

      if (out_cmd_written_i) begin
        written[out_cmd_written_kgroup_i] = written[out_cmd_written_kgroup_i] + 1;
        if (written[out_cmd_written_kgroup_i] == int'(cmd_cfg_tiles_o)) begin
          released[out_cmd_written_kgroup_i] = 1'b1;
        end
      end
    end
  end
  /* verilator lint_on BLKSEQ */

  // checks start in the first cycle after the reset release
  logic live_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) live_q <= 1'b0;
    else live_q <= 1'b1;
  end

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!live_q || !rst_ni);

  // apb
  a_pready_access :
  assert property (apb_pready_o == access);
  a_pslverr_access :
  assert property (apb_pslverr_o |-> access && apb_pready_o && write_push);
  a_push_full_refused :
  assert property (write_push && int'(queue_level) == QUEUE_DEPTH |-> apb_pslverr_o);

  // descriptor queue
  a_queue_level :
  assert property (int'(queue_level) <= QUEUE_DEPTH);
  a_queue_pop_nonempty :
  assert property (queue_pop |-> queue_level != 0);

  // layer configuration
  a_cfg_stable :
  assert property (!cmd_layer_start_o |-> $stable(cfg_all));
  a_start_once :
  assert property (cmd_layer_start_o |-> !running_q);
  a_start_not_end :
  assert property (cmd_layer_start_o |-> !layer_end);
  a_start_not_abort :
  assert property (cmd_layer_start_o |-> !cmd_abort_o);
  a_abort_in_layer :
  assert property ($rose(cmd_abort_o) |-> $past(busy_q));
  a_end_in_layer :
  assert property (layer_end |-> busy_q);
  a_abort_falls_at_end :
  assert property ($fell(cmd_abort_o) |-> $past(layer_end));
  a_end_idle :
  assert property (layer_end && !reject |-> &units_idle);

  // requests hold until taken, new ones wait for the abort to end
  a_desc_hold :
  assert property (cmd_dma_rd_valid_o && !dma_cmd_rd_ready_i && !layer_end |=>
      cmd_dma_rd_valid_o && $stable(
      cmd_dma_rd_addr_o
  ));
  a_desc_shape :
  assert property (cmd_dma_rd_valid_o |-> cmd_dma_rd_addr_o[5:0] == 6'd0 &&
      cmd_dma_rd_len_o == 4'(DESC_BEATS - 1));
  a_desc_new :
  assert property (cmd_dma_rd_valid_o && !desc_held_q |-> !$past(cmd_abort_o));
  a_wgt_hold :
  assert property (cmd_wgt_load_valid_o && !wgt_cmd_load_ready_i && !layer_end |=>
      cmd_wgt_load_valid_o && $stable(
      {cmd_wgt_load_kgroup_o, cmd_wgt_load_slot_o}
  ));
  a_wgt_new :
  assert property (cmd_wgt_load_valid_o && !wgt_held_q |-> !$past(cmd_abort_o));
  a_param_hold :
  assert property (cmd_out_param_valid_o && !out_cmd_param_ready_i && !layer_end |=>
      cmd_out_param_valid_o && $stable(
      cmd_out_param_kgroup_o
  ));
  a_param_new :
  assert property (cmd_out_param_valid_o && !param_held_q |-> !$past(cmd_abort_o));
  a_job_hold :
  assert property (cmd_act_job_valid_o && !act_cmd_job_ready_i && !layer_end |=>
      cmd_act_job_valid_o && $stable(
      {cmd_act_job_kgroup_o, cmd_act_job_slot_o,
      cmd_act_job_oy_o, cmd_act_job_ox_o, cmd_act_job_pixels_o, cmd_act_job_bank_o,
      cmd_act_job_retry_o}
  ));
  a_job_new :
  assert property (cmd_act_job_valid_o && !job_held_q |-> !$past(cmd_abort_o));
  a_drain_hold :
  assert property (cmd_out_drain_valid_o && !out_cmd_drain_ready_i && !layer_end |=>
      cmd_out_drain_valid_o && $stable(
      {cmd_out_drain_bank_o, cmd_out_drain_kgroup_o,
      cmd_out_drain_oy_o, cmd_out_drain_ox_o, cmd_out_drain_pixels_o}
  ));
  a_drain_new :
  assert property (cmd_out_drain_valid_o && !drain_held_q |-> !$past(cmd_abort_o));

  // weight and parameter loads
  a_wgt_slot :
  assert property (wgt_hs |-> cmd_wgt_load_slot_o == wgt_slot_expected);
  a_wgt_resident_limit :
  assert property (wgt_hs && !allocated[cmd_wgt_load_kgroup_o] |->
      resident_count < (split ? 2 : 1));
  a_wgt_in_range :
  assert property (wgt_hs |-> cmd_wgt_load_kgroup_o < cmd_cfg_kg_o);
  a_param_resident_limit :
  assert property (param_hs && !allocated[cmd_out_param_kgroup_o] |->
      resident_count < (split ? 2 : 1));
  a_param_int8 :
  assert property (param_hs |-> !cmd_cfg_raw_o && cmd_out_param_kgroup_o < cmd_cfg_kg_o);

  // tile jobs
  a_job_free_bank :
  assert property (job_hs |-> bank_owner[cmd_act_job_bank_o] == FREE);
  a_job_resident :
  assert property (job_hs |-> job_group_resident);
  a_job_slot :
  assert property (job_hs |-> cmd_act_job_slot_o == job_slot_expected);
  a_job_pixels :
  assert property (job_hs |-> cmd_act_job_pixels_o != 0 && int'(cmd_act_job_pixels_o) <= TILE_PIX);
  a_job_once :
  assert property (job_hs && !cmd_act_job_retry_o |-> job_new_allowed);
  a_job_one_retry :
  assert property (job_hs && cmd_act_job_retry_o |-> job_retry_allowed);

  // verdicts and drains
  a_vrd_owner :
  assert property (vrd_hs |-> bank_owner[acc_cmd_vrd_bank_i] == FEED);
  a_drain_after_verdict :
  assert property (drain_hs |-> bank_owner[cmd_out_drain_bank_o] == DRAIN);
  a_drain_order :
  assert property (drain_hs |-> drain_in_order);
  a_drain_tile :
  assert property (drain_hs |-> drain_matches);
  a_bank_free_owner :
  assert property (out_cmd_bank_free_i |-> bank_owner[out_cmd_bank_free_bank_i] == OUT);
  a_written_group :
  assert property (out_cmd_written_i |-> written_known);

  // a drain fault is logged as a CHECKER entry of the drain re-check, then retried, or ends
  // the layer as uncorrectable on the second attempt
  localparam logic [31:0] DRAIN_SYNDROME = 32'(1) << CHK_SRC_DRAIN;
  localparam logic [31:0] OUTPUT_SYNDROME = 32'(1) << CHK_SRC_OUTPUT;
  logic [3:1] fault_q;
  logic [3:1] second_q;
  logic [2:1] abort_q;
  logic [PIX_W-1:0] fault_pixel_q[1:2];
  logic [1:0] fault_src_q[1:2];
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_q  <= '0;
      second_q <= '0;
      abort_q  <= '0;
    end else begin
      fault_q <= {fault_q[2:1], out_cmd_drain_fault_i && !cmd_abort_o};
      second_q <= {second_q[2:1], out_head_second};
      abort_q <= {abort_q[1], cmd_abort_o};
      fault_pixel_q[1] <= out_cmd_drain_fault_pixel_i;
      fault_pixel_q[2] <= fault_pixel_q[1];
      fault_src_q[1] <= out_cmd_drain_fault_src_i;
      fault_src_q[2] <= fault_src_q[1];
    end
  end

  a_drain_fault_exclusive :
  assert property (!(out_cmd_written_i && out_cmd_drain_fault_i));
  a_drain_fault_known :
  assert property (out_cmd_drain_fault_i && !cmd_abort_o |-> out_order.size() > 0);
  a_drain_fault_log :
  assert property (fault_q[2] |-> abort_q[1] || cmd_abort_o ||
      (log_push && log_push_kind == VRD_CHECKER && log_push_syndrome ==
       ((fault_src_q[2][0] ? DRAIN_SYNDROME : 0) | (fault_src_q[2][1] ? OUTPUT_SYNDROME : 0)) &&
       log_push_retry == second_q[2] && log_push_pixel[PIX_W-1:0] == fault_pixel_q[2]));
  a_drain_fault_uncorr :
  assert property (fault_q[3] && second_q[3] |-> fault_o || abort_q[1] || abort_q[2]);
  a_drain_fault_retried :
  assert property (layer_end && !cmd_abort_o |-> fault_owed.size() == 0);
  a_retry_room :
  assert property (retry_push |-> retry_stored < 8);
  a_retry_records_good :
  assert property (running_q |-> !retry_check);
  a_bank_record_0 :
  assert property (running_q && bank_owner[0] != FREE |->
      bank_record_good[0] && bank_retry[0] == bank_second[0]);
  a_bank_record_1 :
  assert property (running_q && bank_owner[1] != FREE |->
      bank_record_good[1] && bank_retry[1] == bank_second[1]);
  a_cfg_parity_good :
  assert property (running_q |-> !cfg_fault);
  a_cfg_live_pair :
  assert property (cfg_live[0] == cfg_live[1]);
  a_cfg_live_on :
  assert property (running_q |-> cfg_live == 2'b11);

  // fault output
  a_fault_sticky :
  assert property ($fell(fault_o) |-> $past(fault_clr));

  // error log
  a_log_before_end :
  assert property (log_push |-> busy_q && !layer_end);
  a_log_level :
  assert property (int'(log_level) <= LOG_DEPTH);
  a_log_count :
  assert property (1'b1 |=> int'(log_level) == int'($past(
      log_level
  )) + int'($past(
      log_push && int'(log_level) != LOG_DEPTH
  )) - int'($past(
      log_pop && log_level != 0
  )));

  c_retry :
  cover property (job_hs && cmd_act_job_retry_o);
  c_drain_noclean :
  cover property (vrd_hs && acc_cmd_vrd_kind_i != VRD_CLEAN && acc_cmd_vrd_kind_i < VRD_UNCORR);
  c_abort_end :
  cover property (layer_end && cmd_abort_o);
  c_log_drop :
  cover property (log_push && int'(log_level) == LOG_DEPTH);

endmodule

bind mnt_cmd mnt_cmd_chk #(
    .N(N)
) u_mnt_cmd_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .apb_psel_i(apb_psel_i),
    .apb_penable_i(apb_penable_i),
    .apb_pwrite_i(apb_pwrite_i),
    .apb_paddr_i(apb_paddr_i),
    .apb_pwdata_i(apb_pwdata_i),
    .apb_pready_o(apb_pready_o),
    .apb_pslverr_o(apb_pslverr_o),
    .fault_o(fault_o),
    .cfg_all(512'({
      cfg_layer,
      cmd_cfg_r_o,
      cmd_cfg_stride2_o,
      cmd_cfg_pad_top_o,
      cmd_cfg_pad_left_o,
      cmd_cfg_relu_o,
      cmd_cfg_raw_o,
      cmd_cfg_c_o,
      cmd_cfg_k_o,
      cmd_cfg_cg_o,
      cfg_kg,
      cmd_cfg_passes_o,
      cmd_cfg_h_in_o,
      cmd_cfg_w_in_o,
      cmd_cfg_h_out_o,
      cmd_cfg_w_out_o,
      cmd_cfg_in_base_o,
      cmd_cfg_in_plane_o,
      cmd_cfg_in_row_o,
      cmd_cfg_wgt_base_o,
      cmd_cfg_param_base_o,
      cmd_cfg_out_base_o,
      cmd_cfg_out_plane_o,
      cmd_cfg_out_row_o,
      slot_split,
      tiles_last,
      last_pixels,
      step_rows,
      step_cols
    })),
    .cmd_cfg_raw_o(cmd_cfg_raw_o),
    .cmd_cfg_kg_o(cfg_kg),
    .cmd_cfg_passes_o(cmd_cfg_passes_o),
    .cmd_cfg_tiles_o(tiles_last + 1'b1),
    .cmd_layer_start_o(cmd_layer_start_o),
    .cmd_abort_o(cmd_abort_o),
    .units_idle({dma_idle_i, act_idle_i, wgt_idle_i, rck_idle_i, acc_idle_i, out_idle_i}),
    .cmd_dma_rd_valid_o(cmd_dma_rd_valid_o),
    .dma_cmd_rd_ready_i(dma_cmd_rd_ready_i),
    .cmd_dma_rd_addr_o(cmd_dma_rd_addr_o),
    .cmd_dma_rd_len_o(cmd_dma_rd_len_o),
    .cmd_wgt_load_valid_o(cmd_wgt_load_valid_o),
    .wgt_cmd_load_ready_i(wgt_cmd_load_ready_i),
    .cmd_wgt_load_kgroup_o(cmd_wgt_load_kgroup_o),
    .cmd_wgt_load_slot_o(cmd_wgt_load_slot_o),
    .wgt_cmd_load_done_i(wgt_cmd_load_done_i),
    .cmd_out_param_valid_o(cmd_out_param_valid_o),
    .out_cmd_param_ready_i(out_cmd_param_ready_i),
    .cmd_out_param_kgroup_o(cmd_out_param_kgroup_o),
    .out_cmd_param_done_i(out_cmd_param_done_i),
    .cmd_act_job_valid_o(cmd_act_job_valid_o),
    .act_cmd_job_ready_i(act_cmd_job_ready_i),
    .cmd_act_job_kgroup_o(cmd_act_job_kgroup_o),
    .cmd_act_job_slot_o(cmd_act_job_slot_o),
    .cmd_act_job_oy_o(cmd_act_job_oy_o),
    .cmd_act_job_ox_o(cmd_act_job_ox_o),
    .cmd_act_job_pixels_o(cmd_act_job_pixels_o),
    .cmd_act_job_bank_o(cmd_act_job_bank_o),
    .cmd_act_job_retry_o(cmd_act_job_retry_o),
    .acc_cmd_vrd_valid_i(acc_cmd_vrd_valid_i),
    .cmd_acc_vrd_ready_o(cmd_acc_vrd_ready_o),
    .acc_cmd_vrd_bank_i(acc_cmd_vrd_bank_i),
    .acc_cmd_vrd_kind_i(acc_cmd_vrd_kind_i),
    .cmd_out_drain_valid_o(cmd_out_drain_valid_o),
    .out_cmd_drain_ready_i(out_cmd_drain_ready_i),
    .cmd_out_drain_bank_o(cmd_out_drain_bank_o),
    .cmd_out_drain_kgroup_o(cmd_out_drain_kgroup_o),
    .cmd_out_drain_oy_o(cmd_out_drain_oy_o),
    .cmd_out_drain_ox_o(cmd_out_drain_ox_o),
    .cmd_out_drain_pixels_o(cmd_out_drain_pixels_o),
    .out_cmd_bank_free_i(out_cmd_bank_free_i),
    .out_cmd_bank_free_bank_i(out_cmd_bank_free_bank_i),
    .out_cmd_written_i(out_cmd_written_i),
    .out_cmd_written_kgroup_i(out_cmd_written_kgroup_i),
    .out_cmd_drain_fault_i(out_cmd_drain_fault_i),
    .out_cmd_drain_fault_pixel_i(out_cmd_drain_fault_pixel_i),
    .out_cmd_drain_fault_src_i(out_cmd_drain_fault_src_i),
    .queue_level(queue_level),
    .queue_pop(queue_pop),
    .log_level(log_level),
    .log_push(log_push),
    .log_push_retry(log_push_retry),
    .log_push_kind(log_push_kind),
    .log_push_pixel(log_push_pixel),
    .log_push_syndrome(log_push_syndrome),
    .retry_push(u_bank.retry_push),
    .retry_stored(u_bank.u_retry.retry_stored),
    .retry_check(u_bank.retry_check),
    .bank_record_good(u_bank.record_good),
    .bank_retry(u_bank.bank_retry_q),
    .cfg_fault(cfg_fault),
    .cfg_live(u_desc.u_par.live_q),
    .log_pop(log_pop),
    .layer_end(layer_end),
    .reject(reject)
);

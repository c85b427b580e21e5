module mnt_cmd_sched (
    clk_i,
    rst_ni,
    layer_start_i,
    abort_i,
    end_i,
    cfg_layer_i,
    cfg_raw_i,
    cfg_kg_i,
    cfg_w_out_i,
    slot_split_i,
    tiles_last_i,
    last_pixels_i,
    step_rows_i,
    step_cols_i,
    cmd_wgt_load_valid_o,
    wgt_cmd_load_ready_i,
    cmd_wgt_load_kgroup_o,
    cmd_wgt_load_slot_o,
    wgt_cmd_load_done_i,
    cmd_out_param_valid_o,
    out_cmd_param_ready_i,
    cmd_out_param_kgroup_o,
    out_cmd_param_done_i,
    cmd_act_job_valid_o,
    act_cmd_job_ready_i,
    cmd_act_job_kgroup_o,
    cmd_act_job_slot_o,
    cmd_act_job_oy_o,
    cmd_act_job_ox_o,
    cmd_act_job_pixels_o,
    cmd_act_job_bank_o,
    cmd_act_job_retry_o,
    acc_cmd_vrd_valid_i,
    cmd_acc_vrd_ready_o,
    acc_cmd_vrd_bank_i,
    acc_cmd_vrd_kind_i,
    acc_cmd_vrd_lane_i,
    acc_cmd_vrd_pixel_i,
    acc_cmd_vrd_syndrome_i,
    cmd_out_drain_valid_o,
    out_cmd_drain_ready_i,
    cmd_out_drain_bank_o,
    cmd_out_drain_kgroup_o,
    cmd_out_drain_oy_o,
    cmd_out_drain_ox_o,
    cmd_out_drain_pixels_o,
    out_cmd_bank_free_i,
    out_cmd_bank_free_bank_i,
    out_cmd_written_i,
    out_cmd_written_kgroup_i,
    out_cmd_drain_fault_i,
    out_cmd_drain_fault_pixel_i,
    done_o,
    quiet_o,
    fail_o,
    corrected_o,
    retried_o,
    log_push_o,
    log_layer_o,
    log_channel_o,
    log_tile_o,
    log_retry_o,
    log_kind_o,
    log_pixel_o,
    log_syndrome_o
);

  parameter integer N = 32;

  // shared sizes and codes, only some are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "mnt_params.vh"
  `include "mnt_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer BANKS = 2;
  localparam integer QUO_W = PIX_W + 1;
  localparam integer TILE_LOW_W = LAYER_PIX_W - PIX_W;
  localparam integer TILE_W = KG_W + TILE_LOW_W + LAYER_TILE_W + 2 * DIM_W + PIX_CNT_W;
  localparam integer DRAIN_W = TILE_W + 2;
  localparam [PIX_CNT_W-1:0] FULL_PIXELS = TILE_PIX[PIX_CNT_W-1:0];
  localparam [ACC_W-1:0] DRAIN_SYNDROME = 1 << CHK_SRC_DRAIN;

  // bank owners
  localparam [1:0] BANK_FREE = 2'd0;
  localparam [1:0] BANK_FEED = 2'd1;
  localparam [1:0] BANK_DRAIN = 2'd2;
  localparam [1:0] BANK_OUT = 2'd3;

  input wire clk_i;
  input wire rst_ni;

  input wire layer_start_i;
  input wire abort_i;
  input wire end_i;

  input wire [DCFG_LAYER_W-1:0] cfg_layer_i;
  input wire cfg_raw_i;
  input wire [KG_W-1:0] cfg_kg_i;
  input wire [DIM_W-1:0] cfg_w_out_i;
  input wire slot_split_i;
  input wire [TILE_IDX_W-1:0] tiles_last_i;
  input wire [PIX_CNT_W-1:0] last_pixels_i;
  input wire [QUO_W-1:0] step_rows_i;
  input wire [DIM_W-1:0] step_cols_i;

  output reg cmd_wgt_load_valid_o;
  input wire wgt_cmd_load_ready_i;
  output reg [KG_W-1:0] cmd_wgt_load_kgroup_o;
  output reg [SLOT_W-1:0] cmd_wgt_load_slot_o;
  input wire wgt_cmd_load_done_i;

  output reg cmd_out_param_valid_o;
  input wire out_cmd_param_ready_i;
  output reg [KG_W-1:0] cmd_out_param_kgroup_o;
  input wire out_cmd_param_done_i;

  output reg cmd_act_job_valid_o;
  input wire act_cmd_job_ready_i;
  output reg [KG_W-1:0] cmd_act_job_kgroup_o;
  output reg [SLOT_W-1:0] cmd_act_job_slot_o;
  output reg [DIM_W-1:0] cmd_act_job_oy_o;
  output reg [DIM_W-1:0] cmd_act_job_ox_o;
  output reg [PIX_CNT_W-1:0] cmd_act_job_pixels_o;
  output reg cmd_act_job_bank_o;
  output reg cmd_act_job_retry_o;

  input wire acc_cmd_vrd_valid_i;
  output wire cmd_acc_vrd_ready_o;
  input wire acc_cmd_vrd_bank_i;
  input wire [VRD_W-1:0] acc_cmd_vrd_kind_i;
  input wire [LOG_N-1:0] acc_cmd_vrd_lane_i;
  input wire [PIX_W-1:0] acc_cmd_vrd_pixel_i;
  input wire [ACC_W-1:0] acc_cmd_vrd_syndrome_i;

  output reg cmd_out_drain_valid_o;
  input wire out_cmd_drain_ready_i;
  output reg cmd_out_drain_bank_o;
  output reg [KG_W-1:0] cmd_out_drain_kgroup_o;
  output reg [DIM_W-1:0] cmd_out_drain_oy_o;
  output reg [DIM_W-1:0] cmd_out_drain_ox_o;
  output reg [PIX_CNT_W-1:0] cmd_out_drain_pixels_o;
  input wire out_cmd_bank_free_i;
  input wire out_cmd_bank_free_bank_i;
  input wire out_cmd_written_i;
  // the low bit names the context, the bound checker compares the whole k-group
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [KG_W-1:0] out_cmd_written_kgroup_i;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire out_cmd_drain_fault_i;
  input wire [PIX_W-1:0] out_cmd_drain_fault_pixel_i;

  output wire done_o;
  output wire quiet_o;
  output wire fail_o;
  output wire corrected_o;
  output wire retried_o;

  output wire log_push_o;
  output wire [DCFG_LAYER_W-1:0] log_layer_o;
  output wire [CH_W-1:0] log_channel_o;
  output wire [LAYER_TILE_W-1:0] log_tile_o;
  output wire log_retry_o;
  output wire [VRD_W-1:0] log_kind_o;
  output wire [LAYER_PIX_W-1:0] log_pixel_o;
  output wire [ACC_W-1:0] log_syndrome_o;

  integer i;

  wire clear = layer_start_i || end_i;

  // work is issued only between the start pulse and the layer end
  reg run_q;
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else if (clear) begin
      run_q <= layer_start_i;
    end
  end
  wire issue_ok = run_q && !abort_i;

  // k-group contexts, indexed by the k-group's low bit
  reg [BANKS-1:0] ctx_used_q;
  reg [BANKS-1:0] ctx_wgt_q;
  reg [BANKS-1:0] ctx_param_q;
  reg [KG_W-1:0] ctx_group_q[0:BANKS-1];
  reg [TILE_IDX_W-1:0] ctx_written_q[0:BANKS-1];

  // load sequence
  reg [KG_W-1:0] alloc_group_q;
  reg [KG_W-1:0] wgt_group_q;
  reg [KG_W-1:0] param_group_q;
  reg wgt_done_ctx_q;
  reg param_done_ctx_q;
  reg [KG_W-1:0] released_q;
  reg done_q;

  // next tile
  reg [KG_W-1:0] iss_group_q;
  reg [TILE_IDX_W-1:0] iss_tile_q;
  reg [LAYER_TILE_W-1:0] iss_index_q;
  reg [DIM_W-1:0] iss_oy_q;
  reg [DIM_W-1:0] iss_ox_q;

  // bank table
  reg [1:0] bank_state_q[0:BANKS-1];
  reg [KG_W-1:0] bank_group_q[0:BANKS-1];
  reg [TILE_LOW_W-1:0] bank_tile_q[0:BANKS-1];
  reg [LAYER_TILE_W-1:0] bank_index_q[0:BANKS-1];
  reg [DIM_W-1:0] bank_oy_q[0:BANKS-1];
  reg [DIM_W-1:0] bank_ox_q[0:BANKS-1];
  reg [PIX_CNT_W-1:0] bank_pixels_q[0:BANKS-1];
  reg [BANKS-1:0] bank_retry_q;
  reg [BANKS-1:0] bank_noclean_q;

  // pending retries, records of failed tiles in the order of their failure
  wire retry_pending;
  wire retry_head_valid;
  wire [TILE_W-1:0] retry_head;
  wire [KG_W-1:0] retry_group;
  wire [TILE_LOW_W-1:0] retry_tile;
  wire [LAYER_TILE_W-1:0] retry_index;
  wire [DIM_W-1:0] retry_oy;
  wire [DIM_W-1:0] retry_ox;
  wire [PIX_CNT_W-1:0] retry_pixels;
  assign {retry_group, retry_tile, retry_index, retry_oy, retry_ox, retry_pixels} = retry_head;

  // drained tiles until the output stage reports them written or failed
  wire drain_full;
  wire [DRAIN_W-1:0] done_entry;
  wire done_second;
  wire done_noclean;
  wire [KG_W-1:0] done_group;
  wire [TILE_LOW_W-1:0] done_tile;
  wire [LAYER_TILE_W-1:0] done_index;
  // origin and pixel count are needed only in the retry record
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2*DIM_W+PIX_CNT_W-1:0] done_place;
  /* verilator lint_on UNUSEDSIGNAL */
  assign {done_second, done_noclean, done_group, done_tile, done_index, done_place} = done_entry;

  // tile completions, the record is read in the first stage and acted on in the second
  reg complete_s1;
  reg complete_written_s1;
  reg complete_fault_s1;
  reg [PIX_W-1:0] complete_pixel_s1;
  reg complete_s2;
  reg complete_written_s2;
  reg complete_fault_s2;
  reg [PIX_W-1:0] complete_pixel_s2;

  // verdict stage
  reg vrd_valid_s1;
  reg vrd_bank_s1;
  reg [VRD_W-1:0] vrd_kind_s1;
  reg [LOG_N-1:0] vrd_lane_s1;
  reg [PIX_W-1:0] vrd_pixel_s1;
  reg [ACC_W-1:0] vrd_syndrome_s1;

  // bank waiting for the drain register, the register holds the other bank
  reg drain_wait_q;
  reg drain_wait_bank_q;

  // first slot of a k-group
  function automatic [SLOT_W-1:0] first_slot;
    input split;
    input group_odd;
    begin
      first_slot = {split && group_odd, {(SLOT_W - 1) {1'b0}}};
    end
  endfunction

  // context allocation, at most two resident and one with more than 32 passes
  wire alloc_ctx = alloc_group_q[0];
  wire alloc_go = issue_ok && (alloc_group_q != cfg_kg_i) && !ctx_used_q[alloc_ctx] &&
      (slot_split_i || !ctx_used_q[!alloc_ctx]);

  // weight and parameter requests
  wire wgt_open = !cmd_wgt_load_valid_o || wgt_cmd_load_ready_i;
  wire wgt_go = wgt_open && issue_ok && (wgt_group_q != alloc_group_q);
  wire param_open = !cmd_out_param_valid_o || out_cmd_param_ready_i;
  wire param_go = param_open && issue_ok && !cfg_raw_i && (param_group_q != alloc_group_q);

  // release after the last tile of a k-group is written
  wire written_ctx = out_cmd_written_kgroup_i[0];
  wire release_go = out_cmd_written_i && (ctx_written_q[written_ctx] == tiles_last_i);
  wire [KG_W-1:0] released_next = released_q + 1'b1;

  // verdict handling, a verdict taken under abort is logged and dropped
  wire vrd_take = acc_cmd_vrd_valid_i && cmd_acc_vrd_ready_o;
  wire vrd_fail = vrd_kind_s1 >= VRD_UNCORR;
  wire vrd_second = bank_retry_q[vrd_bank_s1];
  wire vrd_keep = vrd_valid_s1 && !abort_i && !vrd_fail;
  wire vrd_retry = vrd_valid_s1 && !abort_i && vrd_fail && !vrd_second;
  wire vrd_uncorr = vrd_valid_s1 && !abort_i && vrd_fail && vrd_second;

  // a drain fault is a failing verdict of a tile that has left its bank
  wire drain_fault = complete_fault_s2 && !abort_i;
  wire drain_retry = drain_fault && !done_second;
  wire drain_uncorr = drain_fault && done_second;
  wire retry_push = vrd_retry || drain_retry;

  // tile issue
  wire iss_ctx = iss_group_q[0];
  wire iss_ready = (iss_group_q != cfg_kg_i) && ctx_used_q[iss_ctx] && ctx_wgt_q[iss_ctx] &&
      ctx_param_q[iss_ctx] && (ctx_group_q[iss_ctx] == iss_group_q);
  wire iss_last = iss_tile_q == tiles_last_i;
  wire [BANKS-1:0] bank_free;
  assign bank_free[0] = bank_state_q[0] == BANK_FREE;
  assign bank_free[1] = bank_state_q[1] == BANK_FREE;
  wire pick = !bank_free[0];
  wire job_open = !cmd_act_job_valid_o || act_cmd_job_ready_i;
  wire job_ok = job_open && (|bank_free) && issue_ok;
  wire retry_go = job_ok && retry_head_valid;
  wire new_go = job_ok && !retry_pending && !retry_push && iss_ready;

  // origin of the next tile, 8N pixels on in raster order
  wire [DIM_W:0] ox_sum = {1'b0, iss_ox_q} + {1'b0, step_cols_i};
  wire ox_wrap = ox_sum >= {1'b0, cfg_w_out_i};
  wire [DIM_W-1:0] ox_next = ox_wrap ? (ox_sum[DIM_W-1:0] - cfg_w_out_i) : ox_sum[DIM_W-1:0];
  wire [DIM_W-1:0] oy_next = iss_oy_q + {{(DIM_W - QUO_W) {1'b0}}, step_rows_i} +
      {{(DIM_W - 1) {1'b0}}, ox_wrap};

  // a verdict waits while a drain fault is about to be acted on, never under abort
  assign cmd_acc_vrd_ready_o = abort_i || !complete_fault_s1;

  // drain issue in verdict order
  wire drain_open = !cmd_out_drain_valid_o || out_cmd_drain_ready_i;
  wire drain_go = drain_open && issue_ok && drain_wait_q && !drain_full;
  wire drain_take = cmd_out_drain_valid_o && out_cmd_drain_ready_i;
  wire drain_head = drain_wait_bank_q;

  // contexts and load sequence
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_used_q  <= {BANKS{1'b0}};
      ctx_wgt_q   <= {BANKS{1'b0}};
      ctx_param_q <= {BANKS{1'b0}};
      for (i = 0; i < BANKS; i = i + 1) begin
        ctx_group_q[i]   <= {KG_W{1'b0}};
        ctx_written_q[i] <= {TILE_IDX_W{1'b0}};
      end
      alloc_group_q <= {KG_W{1'b0}};
      wgt_group_q <= {KG_W{1'b0}};
      param_group_q <= {KG_W{1'b0}};
      wgt_done_ctx_q <= 1'b0;
      param_done_ctx_q <= 1'b0;
      released_q <= {KG_W{1'b0}};
      done_q <= 1'b0;
    end else if (clear) begin
      ctx_used_q <= {BANKS{1'b0}};
      alloc_group_q <= {KG_W{1'b0}};
      wgt_group_q <= {KG_W{1'b0}};
      param_group_q <= {KG_W{1'b0}};
      wgt_done_ctx_q <= 1'b0;
      param_done_ctx_q <= 1'b0;
      released_q <= {KG_W{1'b0}};
      done_q <= 1'b0;
    end else begin
      if (alloc_go) begin
        ctx_used_q[alloc_ctx] <= 1'b1;
        ctx_wgt_q[alloc_ctx] <= 1'b0;
        ctx_param_q[alloc_ctx] <= cfg_raw_i;
        ctx_group_q[alloc_ctx] <= alloc_group_q;
        ctx_written_q[alloc_ctx] <= {TILE_IDX_W{1'b0}};
        alloc_group_q <= alloc_group_q + 1'b1;
      end
      if (wgt_go) begin
        wgt_group_q <= wgt_group_q + 1'b1;
      end
      if (param_go) begin
        param_group_q <= param_group_q + 1'b1;
      end

      // loads complete in request order
      if (wgt_cmd_load_done_i) begin
        ctx_wgt_q[wgt_done_ctx_q] <= 1'b1;
        wgt_done_ctx_q <= !wgt_done_ctx_q;
      end
      if (out_cmd_param_done_i) begin
        ctx_param_q[param_done_ctx_q] <= 1'b1;
        param_done_ctx_q <= !param_done_ctx_q;
      end

      // written tiles are counted per k-group because a retried tile lands late
      if (out_cmd_written_i) begin
        if (release_go) begin
          ctx_used_q[written_ctx] <= 1'b0;
          released_q <= released_next;
          done_q <= released_next == cfg_kg_i;
        end else begin
          ctx_written_q[written_ctx] <= ctx_written_q[written_ctx] + 1'b1;
        end
      end
    end
  end

  // load requests
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_wgt_load_valid_o <= 1'b0;
      cmd_wgt_load_kgroup_o <= {KG_W{1'b0}};
      cmd_wgt_load_slot_o <= {SLOT_W{1'b0}};
      cmd_out_param_valid_o <= 1'b0;
      cmd_out_param_kgroup_o <= {KG_W{1'b0}};
    end else if (clear) begin
      cmd_wgt_load_valid_o  <= 1'b0;
      cmd_out_param_valid_o <= 1'b0;
    end else begin
      if (wgt_go) begin
        cmd_wgt_load_valid_o  <= 1'b1;
        cmd_wgt_load_kgroup_o <= wgt_group_q;
        cmd_wgt_load_slot_o   <= first_slot(slot_split_i, wgt_group_q[0]);
      end else if (wgt_cmd_load_ready_i) begin
        cmd_wgt_load_valid_o <= 1'b0;
      end
      if (param_go) begin
        cmd_out_param_valid_o  <= 1'b1;
        cmd_out_param_kgroup_o <= param_group_q;
      end else if (out_cmd_param_ready_i) begin
        cmd_out_param_valid_o <= 1'b0;
      end
    end
  end

  // tile sequence, k-groups outer and tiles inner
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      iss_group_q <= {KG_W{1'b0}};
      iss_tile_q  <= {TILE_IDX_W{1'b0}};
      iss_index_q <= {LAYER_TILE_W{1'b0}};
      iss_oy_q    <= {DIM_W{1'b0}};
      iss_ox_q    <= {DIM_W{1'b0}};
    end else if (clear) begin
      iss_group_q <= {KG_W{1'b0}};
      iss_tile_q  <= {TILE_IDX_W{1'b0}};
      iss_index_q <= {LAYER_TILE_W{1'b0}};
      iss_oy_q    <= {DIM_W{1'b0}};
      iss_ox_q    <= {DIM_W{1'b0}};
    end else if (new_go) begin
      iss_index_q <= iss_index_q + 1'b1;
      if (iss_last) begin
        iss_group_q <= iss_group_q + 1'b1;
        iss_tile_q  <= {TILE_IDX_W{1'b0}};
        iss_oy_q    <= {DIM_W{1'b0}};
        iss_ox_q    <= {DIM_W{1'b0}};
      end else begin
        iss_tile_q <= iss_tile_q + 1'b1;
        iss_oy_q   <= oy_next;
        iss_ox_q   <= ox_next;
      end
    end
  end

  // tile job to the feeder
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_act_job_valid_o <= 1'b0;
      cmd_act_job_kgroup_o <= {KG_W{1'b0}};
      cmd_act_job_slot_o <= {SLOT_W{1'b0}};
      cmd_act_job_oy_o <= {DIM_W{1'b0}};
      cmd_act_job_ox_o <= {DIM_W{1'b0}};
      cmd_act_job_pixels_o <= {PIX_CNT_W{1'b0}};
      cmd_act_job_bank_o <= 1'b0;
      cmd_act_job_retry_o <= 1'b0;
    end else if (clear) begin
      cmd_act_job_valid_o <= 1'b0;
    end else if (retry_go) begin
      cmd_act_job_valid_o <= 1'b1;
      cmd_act_job_kgroup_o <= retry_group;
      cmd_act_job_slot_o <= first_slot(slot_split_i, retry_group[0]);
      cmd_act_job_oy_o <= retry_oy;
      cmd_act_job_ox_o <= retry_ox;
      cmd_act_job_pixels_o <= retry_pixels;
      cmd_act_job_bank_o <= pick;
      cmd_act_job_retry_o <= 1'b1;
    end else if (new_go) begin
      cmd_act_job_valid_o <= 1'b1;
      cmd_act_job_kgroup_o <= iss_group_q;
      cmd_act_job_slot_o <= first_slot(slot_split_i, iss_group_q[0]);
      cmd_act_job_oy_o <= iss_oy_q;
      cmd_act_job_ox_o <= iss_ox_q;
      cmd_act_job_pixels_o <= iss_last ? last_pixels_i : FULL_PIXELS;
      cmd_act_job_bank_o <= pick;
      cmd_act_job_retry_o <= 1'b0;
    end else if (act_cmd_job_ready_i) begin
      cmd_act_job_valid_o <= 1'b0;
    end
  end

  // records of drained tiles and of tiles waiting for their retry
  wire [TILE_W-1:0] vrd_record = {
    bank_group_q[vrd_bank_s1],
    bank_tile_q[vrd_bank_s1],
    bank_index_q[vrd_bank_s1],
    bank_oy_q[vrd_bank_s1],
    bank_ox_q[vrd_bank_s1],
    bank_pixels_q[vrd_bank_s1]
  };
  wire [DRAIN_W-1:0] drain_record = {
    bank_retry_q[drain_head],
    bank_noclean_q[drain_head],
    bank_group_q[drain_head],
    bank_tile_q[drain_head],
    bank_index_q[drain_head],
    bank_oy_q[drain_head],
    bank_ox_q[drain_head],
    bank_pixels_q[drain_head]
  };

  mnt_cmd_retry #(
      .N(N)
  ) u_retry (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear),
      .drain_push_i   (drain_go),
      .drain_entry_i  (drain_record),
      .drain_full_o   (drain_full),
      .drain_pop_i    (complete_s1),
      .drain_entry_o  (done_entry),
      .retry_push_i   (retry_push),
      .retry_entry_i  (vrd_retry ? vrd_record : done_entry[TILE_W-1:0]),
      .retry_pop_i    (retry_go),
      .retry_valid_o  (retry_head_valid),
      .retry_entry_o  (retry_head),
      .retry_pending_o(retry_pending)
  );

  // written and failed drains, in drain order
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      complete_s1 <= 1'b0;
      complete_written_s1 <= 1'b0;
      complete_fault_s1 <= 1'b0;
      complete_s2 <= 1'b0;
      complete_written_s2 <= 1'b0;
      complete_fault_s2 <= 1'b0;
    end else if (clear) begin
      complete_s1 <= 1'b0;
      complete_written_s1 <= 1'b0;
      complete_fault_s1 <= 1'b0;
      complete_s2 <= 1'b0;
      complete_written_s2 <= 1'b0;
      complete_fault_s2 <= 1'b0;
    end else begin
      complete_s1 <= out_cmd_written_i || out_cmd_drain_fault_i;
      complete_written_s1 <= out_cmd_written_i;
      complete_fault_s1 <= out_cmd_drain_fault_i && !abort_i;
      complete_s2 <= complete_s1;
      complete_written_s2 <= complete_written_s1;
      complete_fault_s2 <= complete_fault_s1 && !abort_i;
    end
  end

  always @(posedge clk_i) begin
    if (out_cmd_drain_fault_i) begin
      complete_pixel_s1 <= out_cmd_drain_fault_pixel_i;
    end
    if (complete_fault_s1) begin
      complete_pixel_s2 <= complete_pixel_s1;
    end
  end

  // bank owners, every event below needs a different current owner
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (i = 0; i < BANKS; i = i + 1) begin
        bank_state_q[i] <= BANK_FREE;
      end
    end else if (clear) begin
      for (i = 0; i < BANKS; i = i + 1) begin
        bank_state_q[i] <= BANK_FREE;
      end
    end else begin
      for (i = 0; i < BANKS; i = i + 1) begin
        if ((retry_go || new_go) && (pick == i[0])) begin
          bank_state_q[i] <= BANK_FEED;
        end
        if (vrd_valid_s1 && (vrd_bank_s1 == i[0])) begin
          bank_state_q[i] <= vrd_keep ? BANK_DRAIN : BANK_FREE;
        end
        if (drain_take && (cmd_out_drain_bank_o == i[0])) begin
          bank_state_q[i] <= BANK_OUT;
        end
        if (out_cmd_bank_free_i && (out_cmd_bank_free_bank_i == i[0])) begin
          bank_state_q[i] <= BANK_FREE;
        end
      end
    end
  end

  // tile record of each bank, a retry copies it into the bank it gets
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_retry_q   <= {BANKS{1'b0}};
      bank_noclean_q <= {BANKS{1'b0}};
      for (i = 0; i < BANKS; i = i + 1) begin
        bank_group_q[i]  <= {KG_W{1'b0}};
        bank_tile_q[i]   <= {TILE_LOW_W{1'b0}};
        bank_index_q[i]  <= {LAYER_TILE_W{1'b0}};
        bank_oy_q[i]     <= {DIM_W{1'b0}};
        bank_ox_q[i]     <= {DIM_W{1'b0}};
        bank_pixels_q[i] <= {PIX_CNT_W{1'b0}};
      end
    end else begin
      if (!clear && retry_go) begin
        bank_group_q[pick]  <= retry_group;
        bank_tile_q[pick]   <= retry_tile;
        bank_index_q[pick]  <= retry_index;
        bank_oy_q[pick]     <= retry_oy;
        bank_ox_q[pick]     <= retry_ox;
        bank_pixels_q[pick] <= retry_pixels;
        bank_retry_q[pick]  <= 1'b1;
      end else if (!clear && new_go) begin
        bank_group_q[pick]  <= iss_group_q;
        bank_tile_q[pick]   <= iss_tile_q[TILE_LOW_W-1:0];
        bank_index_q[pick]  <= iss_index_q;
        bank_oy_q[pick]     <= iss_oy_q;
        bank_ox_q[pick]     <= iss_ox_q;
        bank_pixels_q[pick] <= iss_last ? last_pixels_i : FULL_PIXELS;
        bank_retry_q[pick]  <= 1'b0;
      end
      if (vrd_keep) begin
        bank_noclean_q[vrd_bank_s1] <= vrd_kind_s1 != VRD_CLEAN;
      end
    end
  end

  // verdict stage
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vrd_valid_s1 <= 1'b0;
      vrd_bank_s1 <= 1'b0;
      vrd_kind_s1 <= VRD_CLEAN;
      vrd_lane_s1 <= {LOG_N{1'b0}};
      vrd_pixel_s1 <= {PIX_W{1'b0}};
      vrd_syndrome_s1 <= {ACC_W{1'b0}};
    end else begin
      vrd_valid_s1 <= vrd_take;
      if (vrd_take) begin
        vrd_bank_s1 <= acc_cmd_vrd_bank_i;
        vrd_kind_s1 <= acc_cmd_vrd_kind_i;
        vrd_lane_s1 <= acc_cmd_vrd_lane_i;
        vrd_pixel_s1 <= acc_cmd_vrd_pixel_i;
        vrd_syndrome_s1 <= acc_cmd_vrd_syndrome_i;
      end
    end
  end

  // kept verdicts wait here for the drain register
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_wait_q <= 1'b0;
      drain_wait_bank_q <= 1'b0;
    end else if (clear) begin
      drain_wait_q <= 1'b0;
    end else if (vrd_keep) begin
      drain_wait_q <= 1'b1;
      drain_wait_bank_q <= vrd_bank_s1;
    end else if (drain_go) begin
      drain_wait_q <= 1'b0;
    end
  end

  // drain job to the output stage
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_out_drain_valid_o <= 1'b0;
      cmd_out_drain_bank_o <= 1'b0;
      cmd_out_drain_kgroup_o <= {KG_W{1'b0}};
      cmd_out_drain_oy_o <= {DIM_W{1'b0}};
      cmd_out_drain_ox_o <= {DIM_W{1'b0}};
      cmd_out_drain_pixels_o <= {PIX_CNT_W{1'b0}};
    end else if (clear) begin
      cmd_out_drain_valid_o <= 1'b0;
    end else if (drain_go) begin
      cmd_out_drain_valid_o <= 1'b1;
      cmd_out_drain_bank_o <= drain_head;
      cmd_out_drain_kgroup_o <= bank_group_q[drain_head];
      cmd_out_drain_oy_o <= bank_oy_q[drain_head];
      cmd_out_drain_ox_o <= bank_ox_q[drain_head];
      cmd_out_drain_pixels_o <= bank_pixels_q[drain_head];
    end else if (out_cmd_drain_ready_i) begin
      cmd_out_drain_valid_o <= 1'b0;
    end
  end

  // error-log entry for every non-clean verdict, every second-attempt verdict and every drain
  // fault, which never meet in one cycle
  wire [ KG_W-1:0] vrd_group = bank_group_q[vrd_bank_s1];
  wire [ KG_W-1:0] log_group = drain_fault ? done_group : vrd_group;
  wire [ CH_W-1:0] group_channel = {{(CH_W - KG_W) {1'b0}}, log_group} << LOG_N;
  wire [LOG_N-1:0] log_lane = drain_fault ? {LOG_N{1'b0}} : vrd_lane_s1;

  assign log_push_o = (vrd_valid_s1 && ((vrd_kind_s1 != VRD_CLEAN) || vrd_second)) || drain_fault;
  assign log_layer_o = cfg_layer_i;
  assign log_channel_o = group_channel | {{(CH_W - LOG_N) {1'b0}}, log_lane};
  assign log_tile_o = drain_fault ? done_index : bank_index_q[vrd_bank_s1];
  assign log_retry_o = drain_fault ? done_second : vrd_second;
  assign log_kind_o = drain_fault ? VRD_CHECKER : vrd_kind_s1;
  assign log_pixel_o = drain_fault ? {done_tile, complete_pixel_s2} :
      {bank_tile_q[vrd_bank_s1], vrd_pixel_s1};
  assign log_syndrome_o = drain_fault ? DRAIN_SYNDROME : vrd_syndrome_s1;

  // a non-clean tile counts as corrected once it is written, and a retry counts when the feeder
  // takes its job, so no retry counts once the abort has begun
  assign corrected_o = complete_written_s2 && done_noclean;
  assign retried_o = cmd_act_job_valid_o && act_cmd_job_ready_i && cmd_act_job_retry_o && !abort_i;
  assign fail_o = vrd_uncorr || drain_uncorr;
  assign done_o = done_q;
  assign quiet_o = !vrd_valid_s1 && !complete_s1 && !complete_s2;

endmodule

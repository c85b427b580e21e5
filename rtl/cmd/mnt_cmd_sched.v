module mnt_cmd_sched (
    clk_i,
    rst_ni,
    layer_start_i,
    abort_i,
    end_i,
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
    out_cmd_written_i,
    out_cmd_written_kgroup_i,
    bank_free_i,
    retry_valid_i,
    retry_pending_i,
    retry_push_i,
    retry_entry_i,
    run_o,
    issue_o,
    issue_bank_o,
    issue_retry_o,
    issue_entry_o,
    done_o,
    retried_o,
    check_fault_o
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
  localparam [PIX_CNT_W-1:0] FULL_PIXELS = TILE_PIX[PIX_CNT_W-1:0];

  input wire clk_i;
  input wire rst_ni;

  input wire layer_start_i;
  input wire abort_i;
  input wire end_i;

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

  input wire out_cmd_written_i;
  // the low bit names the context, the bound checker compares the whole k-group
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [KG_W-1:0] out_cmd_written_kgroup_i;
  /* verilator lint_on UNUSEDSIGNAL */

  input wire [BANKS-1:0] bank_free_i;
  input wire retry_valid_i;
  input wire retry_pending_i;
  input wire retry_push_i;
  input wire [TILE_W-1:0] retry_entry_i;

  output wire run_o;
  output wire issue_o;
  output wire issue_bank_o;
  output wire issue_retry_o;
  output wire [TILE_W-1:0] issue_entry_o;

  output wire done_o;
  output wire retried_o;
  output wire check_fault_o;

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

  // next tile, kept twice
  wire [KG_W-1:0] iss_group;
  wire [TILE_IDX_W-1:0] iss_tile;
  wire [LAYER_TILE_W-1:0] iss_index;
  wire [DIM_W-1:0] iss_oy;
  wire [DIM_W-1:0] iss_ox;
  wire [KG_W-1:0] copy_group;
  wire [TILE_IDX_W-1:0] copy_tile;
  wire [LAYER_TILE_W-1:0] copy_index;
  wire [DIM_W-1:0] copy_oy;
  wire [DIM_W-1:0] copy_ox;

  // head of the pending retries, tile and index only go on to the bank record
  wire [KG_W-1:0] retry_group;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TILE_LOW_W-1:0] retry_tile;
  wire [LAYER_TILE_W-1:0] retry_index;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [DIM_W-1:0] retry_oy;
  wire [DIM_W-1:0] retry_ox;
  wire [PIX_CNT_W-1:0] retry_pixels;
  assign {retry_group, retry_tile, retry_index, retry_oy, retry_ox, retry_pixels} = retry_entry_i;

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

  // release after the last tile of a k-group is written, never before all of its tiles are
  // issued, so that an upset count can delay the release but never start the next load early
  wire written_ctx = out_cmd_written_kgroup_i[0];
  wire written_issued = iss_group != ctx_group_q[written_ctx];
  wire release_go = out_cmd_written_i && (ctx_written_q[written_ctx] == tiles_last_i) &&
      written_issued;
  wire [KG_W-1:0] released_next = released_q + 1'b1;

  // a retry goes out only for a resident k-group, which a fault-free retry always has, so
  // that a corrupted retry record can stall the layer but never compute with foreign weights
  wire retry_ctx = retry_group[0];
  wire retry_resident = ctx_used_q[retry_ctx] && ctx_wgt_q[retry_ctx] && ctx_param_q[retry_ctx] &&
      (ctx_group_q[retry_ctx] == retry_group);

  // tile issue
  wire iss_ctx = iss_group[0];
  wire iss_ready = (iss_group != cfg_kg_i) && ctx_used_q[iss_ctx] && ctx_wgt_q[iss_ctx] &&
      ctx_param_q[iss_ctx] && (ctx_group_q[iss_ctx] == iss_group);
  wire iss_last = iss_tile == tiles_last_i;
  wire [PIX_CNT_W-1:0] iss_pixels = iss_last ? last_pixels_i : FULL_PIXELS;
  wire pick = !bank_free_i[0];
  wire job_open = !cmd_act_job_valid_o || act_cmd_job_ready_i;
  wire job_ok = job_open && (|bank_free_i) && issue_ok;
  wire retry_go = job_ok && retry_valid_i && retry_resident;
  wire new_go = job_ok && !retry_pending_i && !retry_push_i && iss_ready;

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
      for (i = 0; i < BANKS; i = i + 1) begin
        ctx_written_q[i] <= {TILE_IDX_W{1'b0}};
      end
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

  // tile sequence and its copy, every field is compared in every cycle so that an upset
  // index or origin ends the layer before the tile it names can be drained
  mnt_cmd_nest #(
      .N(N)
  ) u_nest (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear),
      .step_i      (new_go),
      .cfg_w_out_i (cfg_w_out_i),
      .tiles_last_i(tiles_last_i),
      .step_rows_i (step_rows_i),
      .step_cols_i (step_cols_i),
      .group_o     (iss_group),
      .tile_o      (iss_tile),
      .index_o     (iss_index),
      .oy_o        (iss_oy),
      .ox_o        (iss_ox)
  );

  mnt_cmd_nest #(
      .N(N)
  ) u_nest_copy (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear),
      .step_i      (new_go),
      .cfg_w_out_i (cfg_w_out_i),
      .tiles_last_i(tiles_last_i),
      .step_rows_i (step_rows_i),
      .step_cols_i (step_cols_i),
      .group_o     (copy_group),
      .tile_o      (copy_tile),
      .index_o     (copy_index),
      .oy_o        (copy_oy),
      .ox_o        (copy_ox)
  );

  mnt_cmd_nest_par #(
      .N(N)
  ) u_nest_par (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear),
      .run_i        (run_q),
      .alloc_i      (alloc_go),
      .alloc_ctx_i  (alloc_ctx),
      .count_i      (out_cmd_written_i && !release_go),
      .count_ctx_i  (written_ctx),
      .written_i    ({ctx_written_q[1], ctx_written_q[0]}),
      .group_i      (iss_group),
      .tile_i       (iss_tile),
      .index_i      (iss_index),
      .oy_i         (iss_oy),
      .ox_i         (iss_ox),
      .copy_group_i (copy_group),
      .copy_tile_i  (copy_tile),
      .copy_index_i (copy_index),
      .copy_oy_i    (copy_oy),
      .copy_ox_i    (copy_ox),
      .check_fault_o(check_fault_o)
  );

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
      cmd_act_job_kgroup_o <= iss_group;
      cmd_act_job_slot_o <= first_slot(slot_split_i, iss_group[0]);
      cmd_act_job_oy_o <= iss_oy;
      cmd_act_job_ox_o <= iss_ox;
      cmd_act_job_pixels_o <= iss_pixels;
      cmd_act_job_bank_o <= pick;
      cmd_act_job_retry_o <= 1'b0;
    end else if (act_cmd_job_ready_i) begin
      cmd_act_job_valid_o <= 1'b0;
    end
  end

  // record of the issued tile for its bank
  wire [TILE_W-1:0] new_entry = {
    iss_group, iss_tile[TILE_LOW_W-1:0], iss_index, iss_oy, iss_ox, iss_pixels
  };

  // the layer is done once every k-group is released and every tile has left the scheduler
  wire all_issued = (iss_group == cfg_kg_i) && !cmd_act_job_valid_o && (ctx_used_q == {BANKS{1'b0}});

  // a retry counts when the feeder takes its job, so no retry counts once the abort has begun
  assign retried_o = cmd_act_job_valid_o && act_cmd_job_ready_i && cmd_act_job_retry_o && !abort_i;
  assign run_o = run_q;
  assign issue_o = (retry_go || new_go) && !clear;
  assign issue_bank_o = pick;
  assign issue_retry_o = retry_go;
  assign issue_entry_o = retry_go ? retry_entry_i : new_entry;
  assign done_o = done_q && all_issued;

endmodule

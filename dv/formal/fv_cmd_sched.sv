module fv_cmd_sched (
    input logic clk_i,
    input logic rst_ni,
    input logic abort_i,
    input logic [15:0] cfg_layer_i,
    input logic cfg_raw_i,
    input logic [8:0] cfg_kg_i,
    input logic [9:0] cfg_w_out_i,
    input logic slot_split_i,
    input logic [12:0] tiles_last_i,
    input logic [6:0] last_pixels_i,
    input logic [6:0] step_rows_i,
    input logic [9:0] step_cols_i,
    input logic wgt_ready_i,
    input logic wgt_done_i,
    input logic param_ready_i,
    input logic param_done_i,
    input logic job_ready_i,
    input logic vrd_valid_i,
    input logic [2:0] vrd_kind_i,
    input logic [2:0] vrd_lane_i,
    input logic [5:0] vrd_pixel_i,
    input logic [31:0] vrd_syndrome_i,
    input logic drain_ready_i,
    input logic bank_free_i,
    input logic complete_i,
    input logic complete_fault_i,
    input logic [5:0] fault_pixel_i,
    input logic fed_i,
    input logic fed_bank_i,
    input logic end_i,
    input logic end_bank_i,
    input logic pass_start_i,
    input logic bus_busy_i
);

  localparam int RETRY_WAIT_MAX = 2;
  localparam int RETRY_DEPTH = 8;
  localparam int OUT_DEPTH = 4;
  localparam int OUT_SLOTS = 8;
  localparam int TILE_LIMIT = 3;
  localparam int STALL_LIMIT = 5;

  localparam logic [1:0] FREE = 2'd0;
  localparam logic [1:0] FEED = 2'd1;
  localparam logic [1:0] KEPT = 2'd2;
  localparam logic [1:0] OUT = 2'd3;

  logic wgt_valid;
  logic [8:0] wgt_kgroup;
  logic [5:0] wgt_slot;
  logic param_valid;
  logic [8:0] param_kgroup;
  logic job_valid;
  logic [8:0] job_kgroup;
  logic [5:0] job_slot;
  logic [9:0] job_oy;
  logic [9:0] job_ox;
  logic [6:0] job_pixels;
  logic job_bank;
  logic job_retry;
  logic vrd_ready;
  logic drain_valid;
  logic drain_bank;
  logic [8:0] drain_kgroup;
  logic [9:0] drain_oy;
  logic [9:0] drain_ox;
  logic [6:0] drain_pixels;
  logic done;
  logic quiet;
  logic fail;
  logic corrected;
  logic retried;
  logic log_push;
  logic [15:0] log_layer;
  logic [12:0] log_channel;
  logic [19:0] log_tile;
  logic log_retry;
  logic [2:0] log_kind;
  logic [17:0] log_pixel;
  logic [31:0] log_syndrome;

  // environment outputs shaped by the harness
  logic layer_start;
  logic vrd_bank;
  logic bank_free_bank;
  logic [8:0] written_kgroup;
  logic written;
  logic drain_fault;

  fv_cmd_sched_units #(
      .N(8),
      .TILE_LIMIT(TILE_LIMIT),
      .STALL_LIMIT(STALL_LIMIT)
  ) dut (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .layer_start_i           (layer_start),
      .abort_i                 (abort_i),
      .end_i                   (1'b0),
      .cfg_layer_i             (cfg_layer_i),
      .cfg_raw_i               (cfg_raw_i),
      .cfg_kg_i                (cfg_kg_i),
      .cfg_w_out_i             (cfg_w_out_i),
      .slot_split_i            (slot_split_i),
      .tiles_last_i            (tiles_last_i),
      .last_pixels_i           (last_pixels_i),
      .step_rows_i             (step_rows_i),
      .step_cols_i             (step_cols_i),
      .cmd_wgt_load_valid_o    (wgt_valid),
      .wgt_cmd_load_ready_i    (wgt_ready_i),
      .cmd_wgt_load_kgroup_o   (wgt_kgroup),
      .cmd_wgt_load_slot_o     (wgt_slot),
      .wgt_cmd_load_done_i     (wgt_done_i),
      .cmd_out_param_valid_o   (param_valid),
      .out_cmd_param_ready_i   (param_ready_i),
      .cmd_out_param_kgroup_o  (param_kgroup),
      .out_cmd_param_done_i    (param_done_i),
      .cmd_act_job_valid_o     (job_valid),
      .act_cmd_job_ready_i     (job_ready_i),
      .cmd_act_job_kgroup_o    (job_kgroup),
      .cmd_act_job_slot_o      (job_slot),
      .cmd_act_job_oy_o        (job_oy),
      .cmd_act_job_ox_o        (job_ox),
      .cmd_act_job_pixels_o    (job_pixels),
      .cmd_act_job_bank_o      (job_bank),
      .cmd_act_job_retry_o     (job_retry),
      .act_cmd_tile_fed_i      (fed_i),
      .act_cmd_tile_fed_bank_i (fed_bank_i),
      .arr_acc_end_valid_i     (end_i),
      .arr_acc_end_bank_i      (end_bank_i),
      .pass_start_i            (pass_start_i),
      .bus_busy_i              (bus_busy_i),
      .acc_cmd_vrd_valid_i     (vrd_valid_i),
      .cmd_acc_vrd_ready_o     (vrd_ready),
      .acc_cmd_vrd_bank_i      (vrd_bank),
      .acc_cmd_vrd_kind_i      (vrd_kind_i),
      .acc_cmd_vrd_lane_i      (vrd_lane_i),
      .acc_cmd_vrd_pixel_i     (vrd_pixel_i),
      .acc_cmd_vrd_syndrome_i  (vrd_syndrome_i),
      .cmd_out_drain_valid_o   (drain_valid),
      .out_cmd_drain_ready_i   (drain_ready_i),
      .cmd_out_drain_bank_o    (drain_bank),
      .cmd_out_drain_kgroup_o  (drain_kgroup),
      .cmd_out_drain_oy_o      (drain_oy),
      .cmd_out_drain_ox_o      (drain_ox),
      .cmd_out_drain_pixels_o  (drain_pixels),
      .out_cmd_bank_free_i     (bank_free_i),
      .out_cmd_bank_free_bank_i(bank_free_bank),
      .out_cmd_written_i       (written),
      .out_cmd_written_kgroup_i(written_kgroup),
      .out_cmd_drain_fault_i   (drain_fault),
      .out_cmd_drain_fault_pixel_i(fault_pixel_i),
      .done_o                  (done),
      .quiet_o                 (quiet),
      .fail_o                  (fail),
      .corrected_o             (corrected),
      .retried_o               (retried),
      .log_push_o              (log_push),
      .log_layer_o             (log_layer),
      .log_channel_o           (log_channel),
      .log_tile_o              (log_tile),
      .log_retry_o             (log_retry),
      .log_kind_o              (log_kind),
      .log_pixel_o             (log_pixel),
      .log_syndrome_o          (log_syndrome)
  );

  // reset, then one layer that starts in the first cycle after it
  logic init_q = 1'b1;
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
    started_q <= !init_q;
  end
  always_comb assume (rst_ni == !init_q);
  assign layer_start = !init_q && !started_q;

  // a small layer whose configuration holds, and an abort level that stays once risen
  logic [15:0] cfg_layer_q;
  logic cfg_raw_q;
  logic [8:0] cfg_kg_q;
  logic [9:0] cfg_w_out_q;
  logic slot_split_q;
  logic [12:0] tiles_last_q;
  logic [6:0] last_pixels_q;
  logic [6:0] step_rows_q;
  logic [9:0] step_cols_q;
  logic abort_q;
  logic fail_q;
  always_ff @(posedge clk_i) begin
    fail_q <= !init_q && fail;
    cfg_layer_q <= cfg_layer_i;
    cfg_raw_q <= cfg_raw_i;
    cfg_kg_q <= cfg_kg_i;
    cfg_w_out_q <= cfg_w_out_i;
    slot_split_q <= slot_split_i;
    tiles_last_q <= tiles_last_i;
    last_pixels_q <= last_pixels_i;
    step_rows_q <= step_rows_i;
    step_cols_q <= step_cols_i;
    abort_q <= abort_i;
  end
  always_comb begin
    assume (cfg_kg_i >= 1 && cfg_kg_i <= 3 && tiles_last_i <= 2);
    assume (cfg_w_out_i != 0 && last_pixels_i != 0 && last_pixels_i <= 64);
    if (!init_q) begin
      assume (cfg_layer_i == cfg_layer_q && cfg_raw_i == cfg_raw_q && cfg_kg_i == cfg_kg_q);
      assume (cfg_w_out_i == cfg_w_out_q && slot_split_i == slot_split_q);
      assume (tiles_last_i == tiles_last_q && last_pixels_i == last_pixels_q);
      assume (step_rows_i == step_rows_q && step_cols_i == step_cols_q);
      if (abort_q) assume (abort_i);

      // the command processor aborts in the cycle after a failure
      if (fail_q) assume (abort_i);
    end
    if (init_q || layer_start) assume (!abort_i);
  end

  wire job_take = job_valid && job_ready_i;
  wire vrd_take = vrd_valid_i && vrd_ready;
  wire drain_take = drain_valid && drain_ready_i;
  wire wgt_take = wgt_valid && wgt_ready_i;
  wire param_take = param_valid && param_ready_i;
  wire bound_passed = ((|dut.tile_pass) || dut.stall_pass) && !abort_i;

  // loads complete in request order
  logic [2:0] wgt_open_q;
  logic [2:0] param_open_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wgt_open_q <= '0;
      param_open_q <= '0;
    end else begin
      wgt_open_q <= wgt_open_q + 3'(wgt_take) - 3'(wgt_done_i);
      param_open_q <= param_open_q + 3'(param_take) - 3'(param_done_i);
    end
  end
  always_comb begin
    if (wgt_done_i) assume (wgt_open_q != 0);
    if (param_done_i) assume (param_open_q != 0);
  end

  // feeder and accumulator: verdicts in job order, held until taken
  logic [1:0] feed_bank_q;
  logic [1:0] feed_cnt_q;
  logic vrd_valid_q;
  logic vrd_hs_q;
  logic [2:0] vrd_kind_q;
  logic [2:0] vrd_lane_q;
  logic [5:0] vrd_pixel_q;
  logic [31:0] vrd_syndrome_q;
  assign vrd_bank = feed_bank_q[0];
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      feed_cnt_q <= '0;
      feed_bank_q <= '0;
    end else begin
      if (job_take && vrd_take) begin
        feed_bank_q <= (feed_cnt_q == 2) ? {job_bank, feed_bank_q[1]} : {1'b0, job_bank};
      end else if (job_take) begin
        if (feed_cnt_q == 0) feed_bank_q[0] <= job_bank;
        else feed_bank_q[1] <= job_bank;
        feed_cnt_q <= feed_cnt_q + 1'b1;
      end else if (vrd_take) begin
        feed_bank_q <= {1'b0, feed_bank_q[1]};
        feed_cnt_q <= feed_cnt_q - 1'b1;
      end
    end
  end
  always_ff @(posedge clk_i) begin
    vrd_valid_q <= vrd_valid_i;
    vrd_hs_q <= vrd_take;
    vrd_kind_q <= vrd_kind_i;
    vrd_lane_q <= vrd_lane_i;
    vrd_pixel_q <= vrd_pixel_i;
    vrd_syndrome_q <= vrd_syndrome_i;
  end
  always_comb begin
    if (vrd_valid_i) assume (feed_cnt_q != 0 && vrd_kind_i <= 3'd5);
    if (!init_q && vrd_valid_q && !vrd_hs_q) begin
      assume (vrd_valid_i && vrd_kind_i == vrd_kind_q && vrd_lane_i == vrd_lane_q);
      assume (vrd_pixel_i == vrd_pixel_q && vrd_syndrome_i == vrd_syndrome_q);
    end
  end

  // output stage: drains free their banks, then are written or fail the re-check, in order
  logic out_bank_q[OUT_SLOTS];
  logic [8:0] out_group_q[OUT_SLOTS];
  logic [9:0] out_oy_q[OUT_SLOTS];
  logic [9:0] out_ox_q[OUT_SLOTS];
  logic [6:0] out_pixels_q[OUT_SLOTS];
  logic out_retry_q[OUT_SLOTS];
  logic [2:0] out_wr_q;
  logic [2:0] out_free_q;
  logic [2:0] out_done_q;
  wire [2:0] out_head = out_done_q;
  assign bank_free_bank = out_bank_q[out_free_q];
  assign written_kgroup = out_group_q[out_head];
  assign written = complete_i && !complete_fault_i;
  assign drain_fault = complete_i && complete_fault_i;
  always_comb begin
    if (out_wr_q - out_done_q == 3'(OUT_DEPTH)) assume (!drain_ready_i);
    if (bank_free_i) assume (out_free_q != out_wr_q);
    if (complete_i) assume (out_done_q != out_free_q);
  end

  // reference owner of each bank and record of its tile
  logic [1:0] owner_q[2];
  logic [8:0] tile_group_q[2];
  logic [9:0] tile_oy_q[2];
  logic [9:0] tile_ox_q[2];
  logic [6:0] tile_pixels_q[2];
  logic [1:0] tile_retry_q;

  // failed first attempts waiting for their retry, in the order of failure
  logic [8:0] retry_group_q[RETRY_DEPTH];
  logic [9:0] retry_oy_q[RETRY_DEPTH];
  logic [9:0] retry_ox_q[RETRY_DEPTH];
  logic [6:0] retry_pixels_q[RETRY_DEPTH];
  logic [2:0] retry_wr_q;
  logic [2:0] retry_rd_q;
  logic [3:0] retry_cnt_q;
  logic [2:0] retry_wait_q;
  wire retry_owed = retry_cnt_q != 0;

  // a verdict takes effect in the cycle after it is taken, a drain fault two cycles after it
  logic seen_q;
  logic seen_bank_q;
  logic [2:0] seen_kind_q;
  wire seen_fail = seen_kind_q >= 3'd4;
  wire seen_keep = seen_q && !abort_i && !seen_fail;
  wire seen_retry = seen_q && !abort_i && seen_fail && !tile_retry_q[seen_bank_q];
  wire seen_uncorr = seen_q && !abort_i && seen_fail && tile_retry_q[seen_bank_q];
  logic [1:0] fault_q;
  logic [1:0] done_stage_q;
  logic [2:0] fault_slot_q[2];
  wire fault_act = fault_q[1] && !abort_i;
  wire [2:0] fault_slot = fault_slot_q[1];
  wire fault_retry = fault_act && !out_retry_q[fault_slot];
  wire fault_uncorr = fault_act && out_retry_q[fault_slot];

  // a new job or drain is one not held over from the previous cycle
  logic job_valid_q;
  logic job_ready_q;
  logic drain_valid_q;
  logic drain_ready_q;
  always_ff @(posedge clk_i) begin
    job_valid_q <= job_valid;
    job_ready_q <= job_ready_i;
    drain_valid_q <= drain_valid;
    drain_ready_q <= drain_ready_i;
  end
  wire job_new = job_valid && !(!init_q && job_valid_q && !job_ready_q);
  wire drain_new = drain_valid && !(!init_q && drain_valid_q && !drain_ready_q);
  wire bank_open = owner_q[0] == FREE || owner_q[1] == FREE;
  wire job_open = !job_valid || job_ready_i;
  wire retry_issue = job_new && job_retry;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_q[0] <= FREE;
      owner_q[1] <= FREE;
      tile_retry_q <= '0;
      retry_wr_q <= '0;
      retry_rd_q <= '0;
      retry_cnt_q <= '0;
      retry_wait_q <= '0;
      seen_q <= 1'b0;
      seen_bank_q <= 1'b0;
      seen_kind_q <= '0;
      fault_q <= '0;
      done_stage_q <= '0;
      fault_slot_q[0] <= '0;
      fault_slot_q[1] <= '0;
      out_wr_q <= '0;
      out_free_q <= '0;
      out_done_q <= '0;
    end else begin
      seen_q <= vrd_take;
      if (vrd_take) begin
        seen_bank_q <= vrd_bank;
        seen_kind_q <= vrd_kind_i;
      end
      fault_q <= {fault_q[0], drain_fault};
      done_stage_q <= {done_stage_q[0], complete_i};
      fault_slot_q[0] <= out_head;
      fault_slot_q[1] <= fault_slot_q[0];

      for (int b = 0; b < 2; b++) begin
        if (job_new && job_bank == b) begin
          owner_q[b] <= FEED;
          tile_group_q[b] <= job_kgroup;
          tile_oy_q[b] <= job_oy;
          tile_ox_q[b] <= job_ox;
          tile_pixels_q[b] <= job_pixels;
          tile_retry_q[b] <= job_retry;
        end
        if (seen_q && seen_bank_q == b) owner_q[b] <= seen_keep ? KEPT : FREE;
        if (drain_take && drain_bank == b) owner_q[b] <= OUT;
        if (bank_free_i && bank_free_bank == b) owner_q[b] <= FREE;
      end

      // drained tiles keep their record until they complete
      if (drain_take) begin
        out_bank_q[out_wr_q] <= drain_bank;
        out_group_q[out_wr_q] <= tile_group_q[drain_bank];
        out_oy_q[out_wr_q] <= tile_oy_q[drain_bank];
        out_ox_q[out_wr_q] <= tile_ox_q[drain_bank];
        out_pixels_q[out_wr_q] <= tile_pixels_q[drain_bank];
        out_retry_q[out_wr_q] <= tile_retry_q[drain_bank];
        out_wr_q <= out_wr_q + 1'b1;
      end
      if (bank_free_i) out_free_q <= out_free_q + 1'b1;
      if (complete_i) out_done_q <= out_done_q + 1'b1;

      if (seen_retry) begin
        retry_group_q[retry_wr_q] <= tile_group_q[seen_bank_q];
        retry_oy_q[retry_wr_q] <= tile_oy_q[seen_bank_q];
        retry_ox_q[retry_wr_q] <= tile_ox_q[seen_bank_q];
        retry_pixels_q[retry_wr_q] <= tile_pixels_q[seen_bank_q];
      end else if (fault_retry) begin
        retry_group_q[retry_wr_q] <= out_group_q[fault_slot];
        retry_oy_q[retry_wr_q] <= out_oy_q[fault_slot];
        retry_ox_q[retry_wr_q] <= out_ox_q[fault_slot];
        retry_pixels_q[retry_wr_q] <= out_pixels_q[fault_slot];
      end
      retry_wr_q <= retry_wr_q + 3'(seen_retry || fault_retry);
      retry_rd_q <= retry_rd_q + 3'(retry_issue);
      retry_cnt_q <= retry_cnt_q + 4'(seen_retry || fault_retry) - 4'(retry_issue && retry_owed);
      if (!retry_owed || retry_issue) retry_wait_q <= '0;
      else if (bank_open && job_open && !abort_i) retry_wait_q <= retry_wait_q + 1'b1;
    end
  end

  always_comb begin
    if (!init_q) begin
      // a bank is given to one tile at a time
      job_bank_free: assert (!job_new || owner_q[job_bank] == FREE);
      job_not_aborted: assert (!job_new || !abort_q);

      // a drain only after a kept verdict for that bank
      drain_kept: assert (!drain_new || owner_q[drain_bank] == KEPT);

      // a failed first attempt is retried once, ahead of new tiles, in the order of failure
      if (retry_issue) begin
        retry_owed_first: assert (retry_owed);
        retry_record: assert (job_kgroup == retry_group_q[retry_rd_q] && job_oy == retry_oy_q[retry_rd_q] &&
                              job_ox == retry_ox_q[retry_rd_q] && job_pixels == retry_pixels_q[retry_rd_q]);
      end
      retry_first: assert (!(job_new && !job_retry && retry_owed));
      uncorrectable: assert (fail == (seen_uncorr || fault_uncorr || bound_passed));
      one_failure: assert (!((seen_q && !abort_i && seen_fail) && fault_act));

      // a pending retry is issued as soon as a bank and the job port are free
      retry_progress: assert (retry_wait_q <= RETRY_WAIT_MAX);
    end
  end

  // reference of the progress bounds: the age of each fed tile without a verdict, and the
  // length of the current stretch without a pass start, a verdict or bus activity
  logic [1:0] tile_armed_q;
  logic [1:0] tile_end_armed_q;
  logic newest_q;
  logic [3:0] tile_age_q[2];
  logic [1:0] tile_expired_q;
  logic [3:0] stall_run_q;
  logic stall_due_q;
  wire stall_counted = started_q && !abort_i && !pass_start_i && !vrd_take && !bus_busy_i;
  wire [3:0] stall_run = stall_counted ? stall_run_q + 1'b1 : 4'd0;
  wire timeout_push = log_push && log_kind == 3'd6;
  wire verdict_push = seen_q && (seen_kind_q != 3'd0 || tile_retry_q[seen_bank_q]);
  logic log_owed_q;
  logic [1:0] bound_age_q;
  logic [1:0] settle_q;

  // A report or a tile end counts, and a bound is kept, only for a bank that holds a tile being
  // fed without a verdict. Jobs are issued in order, so the newest job's bank holds the newer
  // tile, and neither pulse arms it while the older tile is open and unarmed. The tile end arms
  // only a bound that the report has not armed.
  wire newest = job_new ? job_bank : newest_q;
  wire [1:0] bank_held;
  wire [1:0] tile_open;
  wire [1:0] tile_waits;
  wire [1:0] fed_held;
  wire [1:0] end_held;
  for (genvar b = 0; b < 2; b++) begin : g_held
    assign bank_held[b] = owner_q[b] == FEED || (job_new && job_bank == b);
    assign tile_open[b] = bank_held[b] && !(vrd_take && vrd_bank == b) &&
        !(seen_q && seen_bank_q == b && !abort_q);
    assign tile_waits[b] = tile_open[b] && !tile_armed_q[b];
  end
  for (genvar b = 0; b < 2; b++) begin : g_arm
    wire first = !(tile_waits[1-b] && newest == b);
    assign fed_held[b] = fed_i && fed_bank_i == b && tile_open[b] && first;
    assign end_held[b] = end_i && end_bank_i == b && tile_waits[b] && first;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tile_armed_q <= '0;
      tile_end_armed_q <= '0;
      newest_q <= 1'b0;
      tile_expired_q <= '0;
      tile_age_q[0] <= '0;
      tile_age_q[1] <= '0;
      stall_run_q <= '0;
      stall_due_q <= 1'b0;
      log_owed_q <= 1'b0;
      bound_age_q <= '0;
      settle_q <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        tile_expired_q[b] <= !layer_start && !abort_i && tile_armed_q[b] && bank_held[b] &&
            tile_age_q[b] == 4'(TILE_LIMIT) && !(vrd_take && vrd_bank == b);
        if (layer_start || abort_i) begin
          tile_armed_q[b] <= 1'b0;
        end else if (fed_held[b] || end_held[b]) begin
          tile_armed_q[b] <= 1'b1;
          tile_end_armed_q[b] <= !fed_held[b];
          tile_age_q[b] <= 4'd1;
        end else if ((vrd_take && vrd_bank == b) || !bank_held[b] || tile_age_q[b] == 4'(TILE_LIMIT)) begin
          tile_armed_q[b] <= 1'b0;
        end else if (tile_armed_q[b]) begin
          tile_age_q[b] <= tile_age_q[b] + 1'b1;
        end
      end
      newest_q <= newest;
      stall_run_q <= (stall_run >= 4'(STALL_LIMIT)) ? 4'd0 : stall_run;
      stall_due_q <= stall_run == 4'(STALL_LIMIT);
      if (bound_passed) log_owed_q <= 1'b1;
      else if (timeout_push) log_owed_q <= 1'b0;
      if (bound_passed) bound_age_q <= 2'd1;
      else if (bound_age_q != 0 && bound_age_q != 2'd2) bound_age_q <= bound_age_q + 1'b1;
      if (vrd_take || complete_i) settle_q <= '0;
      else if (settle_q != 2'd3) settle_q <= settle_q + 1'b1;
    end
  end

  // a verdict comes only for a tile whose end has been reported, and it is always the verdict of
  // the oldest job, so no order of the bounds is taken from the unit
  always_comb begin
    if (vrd_valid_i && !abort_i) begin
      assume (tile_armed_q[vrd_bank]);
    end
  end

  always_comb begin
    if (!init_q) begin
      // own record checks never fire in a fault-free run
      no_check_fault: assert (!dut.u_sched.u_nest_par.check_fault_q && !dut.u_bank.check_seen_q);

      // a bound is armed as the reference arms it, by a tile pulse or a tile end
      bound_armed: assert (dut.u_bound.tile_armed_q == tile_armed_q);

      // a bound is passed exactly when its count is reached, never while verdicts come in time
      bound_tile: assert (dut.tile_pass == tile_expired_q);
      bound_stall: assert (dut.stall_pass == stall_due_q);

      // a passed bound fails the layer, is logged in the first cycle without a verdict entry,
      // and leaves the scheduler quiet once no verdict or drain is left to take
      bound_fail: assert (!bound_passed || fail);
      bound_log: assert (!(log_owed_q && !verdict_push) || timeout_push);
      bound_log_owed: assert (!timeout_push || log_owed_q);
      bound_end: assert (!(bound_age_q == 2'd2 && settle_q == 2'd3) || quiet);
    end
  end

`ifndef NO_HELPERS
  // induction helpers relating the reference owners to the unit's bank table
  wire [2:0] feed_live = 3'(feed_cnt_q);
  wire [2:0] out_live = out_wr_q - out_free_q;
  for (genvar b = 0; b < 2; b++) begin : g_helper
    wire job_lag = job_new && job_bank == b;
    wire job_held_bank = job_valid && !job_new && job_bank == b;
    wire fed = (feed_cnt_q >= 1 && feed_bank_q[0] == b) || (feed_cnt_q == 2 && feed_bank_q[1] == b);
    wire freeing = (out_free_q != out_wr_q && out_bank_q[out_free_q] == b) ||
        (out_live >= 3'd2 && out_bank_q[3'(out_free_q + 3'd1)] == b);
    always_comb begin
      if (!init_q) begin
        helper_owner: assert (job_lag ? (owner_q[b] == FREE && dut.u_bank.bank_state_q[b] == FEED) :
                              owner_q[b] == dut.u_bank.bank_state_q[b]);
        helper_fed: assert (!fed || owner_q[b] == FEED || (seen_q && seen_bank_q == b));
        helper_freeing: assert (!freeing || owner_q[b] == OUT);
        helper_out_place: assert (owner_q[b] != OUT || freeing);
        helper_one_place: assert (!(fed && job_held_bank) && !(fed && seen_q && seen_bank_q == b) &&
                                  !(seen_q && seen_bank_q == b && job_held_bank));
        helper_feed_place: assert (owner_q[b] != FEED || fed || (job_valid && job_bank == b) ||
                                   (seen_q && seen_bank_q == b));
      end
    end
  end
  always_comb begin
    if (!init_q) begin
      helper_seen: assert (seen_q == dut.u_bank.vrd_valid_s1 && (!seen_q || (seen_bank_q == dut.u_bank.vrd_bank_s1 &&
                           seen_kind_q == dut.u_bank.vrd_kind_s1)));
      helper_seen_kind: assert (seen_kind_q <= 3'd5);
      helper_feed_distinct: assert (feed_cnt_q != 2 || feed_bank_q[0] != feed_bank_q[1]);
      helper_out_distinct: assert (out_live != 3'd2 || out_bank_q[out_free_q] != out_bank_q[3'(out_free_q + 3'd1)]);
      helper_seen_fed: assert (!seen_q || owner_q[seen_bank_q] == FEED);
      helper_wait: assert (!dut.u_bank.drain_wait_q || owner_q[dut.u_bank.drain_wait_bank_q] == KEPT);
      helper_drain: assert (!drain_valid || owner_q[drain_bank] == KEPT);
      helper_drain_other: assert (!(dut.u_bank.drain_wait_q && drain_valid) || dut.u_bank.drain_wait_bank_q != drain_bank);
      helper_job: assert (!job_valid || job_new || owner_q[job_bank] == FEED);
      helper_counts: assert (feed_cnt_q <= 2 && out_live <= 3'd2 && 3'(out_wr_q - out_done_q) <= 3'd4 &&
                             4'(3'(out_free_q - out_done_q)) + 4'(out_live) == 4'(3'(out_wr_q - out_done_q)));
      helper_run: assert (dut.u_sched.run_q == started_q && (!abort_q || abort_i));

      // the layer starts from the reset state
      helper_start: assert (started_q || (owner_q[0] == FREE && owner_q[1] == FREE && !job_valid && !drain_valid &&
                            !job_valid_q && !drain_valid_q && !vrd_valid_q && !seen_q && feed_cnt_q == 0 &&
                            !dut.u_bank.drain_wait_q && !dut.u_bank.tmo_wait_q && !dut.u_bank.check_seen_q &&
                            !dut.u_bank.complete_s1 && !dut.u_bank.complete_s2 && !dut.u_sched.u_nest_par.check_fault_q &&
                            out_wr_q == 0 && out_free_q == 0 && out_done_q == 0 && fault_q == 0 &&
                            done_stage_q == 0 && retry_cnt_q == 0 && retry_wr_q == 0 && retry_rd_q == 0 &&
                            retry_wait_q == 0 && tile_armed_q == 0 && tile_expired_q == 0 && !stall_due_q &&
                            stall_run_q == 0 && !log_owed_q && bound_age_q == 0 && !fail_q && !abort_q &&
                            wgt_open_q == 0 && param_open_q == 0 && g_group[0].written_ref_q == 0 &&
                            g_group[1].written_ref_q == 0 && g_group[2].written_ref_q == 0));
    end
  end

  // records of tiles in the banks, the drained tiles and the retries
  wire [2:0] retry_dut_wr = dut.u_bank.u_retry.u_retry_queue.wr_q;
  wire [2:0] retry_dut_rd = dut.u_bank.u_retry.u_retry_queue.rd_q;
  wire retry_dut_head = dut.u_bank.u_retry.u_retry_queue.held_q;
  wire [4:0] retry_dut_cnt = 5'(dut.u_bank.u_retry.u_retry_queue.level_q) + 5'(retry_dut_head);
  wire [68:0] retry_head_entry = dut.u_bank.u_retry.u_retry_queue.u_ram.rdata_q;
  wire [70:0] done_entry = dut.u_bank.u_retry.u_drain_queue.u_ram.rdata_q;
  wire [2:0] out_used = out_wr_q - out_done_q;
  wire [70:0] read_word = dut.u_bank.u_retry.u_drain_queue.u_ram.mem[fault_slot_q[0]];

  function automatic logic same_tile(input logic [67:0] entry, input logic [8:0] group, input logic [9:0] oy,
                                     input logic [9:0] ox, input logic [6:0] pixels);
    return entry[67:59] == group && entry[26:17] == oy && entry[16:7] == ox && entry[6:0] == pixels;
  endfunction

  for (genvar b = 0; b < 2; b++) begin : g_record
    always_comb begin
      if (!init_q) begin
        helper_record_parity: assert (dut.u_bank.bank_state_q[b] == FREE || dut.u_bank.u_par.record_parity_q[b] ==
                                      ^{dut.u_bank.bank_retry_q[b], dut.u_bank.bank_noclean_q[b], dut.u_bank.bank_group_q[b],
                                      dut.u_bank.bank_tile_q[b], dut.u_bank.bank_index_q[b], dut.u_bank.bank_oy_q[b],
                                      dut.u_bank.bank_ox_q[b], dut.u_bank.bank_pixels_q[b]});
      end
      if (!init_q && owner_q[b] != FREE) begin
        helper_record: assert (tile_group_q[b] == dut.u_bank.bank_group_q[b] && tile_oy_q[b] == dut.u_bank.bank_oy_q[b] &&
                               tile_ox_q[b] == dut.u_bank.bank_ox_q[b] && tile_pixels_q[b] == dut.u_bank.bank_pixels_q[b] &&
                               tile_retry_q[b] == dut.u_bank.bank_retry_q[b]);
      end
    end
  end

  for (genvar slot = 0; slot < 8; slot++) begin : g_slot
    wire retry_live = 3'(slot - retry_rd_q) < 3'(retry_cnt_q) || retry_cnt_q >= 4'd8;
    wire out_live_slot = 3'(slot - out_done_q) < out_used;
    wire [70:0] drain_word = dut.u_bank.u_retry.u_drain_queue.u_ram.mem[slot];
    always_comb begin
      if (!init_q && retry_live) begin
        helper_retry_entry: assert (same_tile(dut.u_bank.u_retry.u_retry_queue.u_ram.mem[slot][67:0], retry_group_q[slot],
                                              retry_oy_q[slot], retry_ox_q[slot], retry_pixels_q[slot]) &&
                                    !(^dut.u_bank.u_retry.u_retry_queue.u_ram.mem[slot]));
      end
      if (!init_q && out_live_slot) begin
        helper_drain_entry: assert (same_tile(drain_word[67:0], out_group_q[slot], out_oy_q[slot], out_ox_q[slot],
                                              out_pixels_q[slot]) && drain_word[69] == out_retry_q[slot] &&
                                    !(^dut.u_bank.u_retry.u_drain_queue.u_ram.mem[slot]));
      end
    end
  end

  always_comb begin
    if (!init_q) begin
      helper_job_record: assert (!job_valid || (job_kgroup == dut.u_bank.bank_group_q[job_bank] &&
                                 job_oy == dut.u_bank.bank_oy_q[job_bank] && job_ox == dut.u_bank.bank_ox_q[job_bank] &&
                                 job_pixels == dut.u_bank.bank_pixels_q[job_bank] &&
                                 job_retry == dut.u_bank.bank_retry_q[job_bank]));
      helper_drain_ptrs: assert (dut.u_bank.u_retry.u_drain_queue.wr_q == 3'(out_wr_q + 3'(drain_valid)) &&
                                 dut.u_bank.u_retry.u_drain_queue.rd_q == 3'(out_done_q - 3'(dut.u_bank.complete_s1)) &&
                                 5'(dut.u_bank.u_retry.u_drain_queue.level_q) == 5'(out_used) + 5'(drain_valid) +
                                 5'(dut.u_bank.complete_s1));
      helper_drain_next: assert (!drain_valid || (same_tile(dut.u_bank.u_retry.u_drain_queue.u_ram.mem[out_wr_q][67:0],
                                 tile_group_q[drain_bank], tile_oy_q[drain_bank], tile_ox_q[drain_bank],
                                 tile_pixels_q[drain_bank]) &&
                                 dut.u_bank.u_retry.u_drain_queue.u_ram.mem[out_wr_q][69] == tile_retry_q[drain_bank]));
      helper_complete: assert (dut.u_bank.complete_s1 == done_stage_q[0] && dut.u_bank.complete_s2 == done_stage_q[1] &&
                               dut.u_bank.complete_fault_s1 == (fault_q[0] && !abort_q) &&
                               dut.u_bank.complete_fault_s2 == (fault_q[1] && !abort_q) &&
                               (!fault_q[0] || done_stage_q[0]) && (!fault_q[1] || done_stage_q[1]));
      helper_done_entry: assert (!done_stage_q[1] || (same_tile(done_entry[67:0], out_group_q[fault_slot],
                                 out_oy_q[fault_slot], out_ox_q[fault_slot], out_pixels_q[fault_slot]) &&
                                 done_entry[69] == out_retry_q[fault_slot]));
      helper_read_entry: assert (!done_stage_q[0] || (same_tile(read_word[67:0], out_group_q[fault_slot_q[0]],
                                 out_oy_q[fault_slot_q[0]], out_ox_q[fault_slot_q[0]], out_pixels_q[fault_slot_q[0]]) &&
                                 read_word[69] == out_retry_q[fault_slot_q[0]] && !(^read_word)));
      helper_done_slots: assert (fault_slot_q[0] == 3'(out_done_q - 3'(done_stage_q[0])) &&
                                 fault_slot_q[1] == 3'(fault_slot_q[0] - 3'(done_stage_q[1])));
      helper_alive: assert (5'(retry_cnt_q) + 5'(owner_q[0] == FEED || owner_q[0] == KEPT) +
                            5'(owner_q[1] == FEED || owner_q[1] == KEPT) + 5'(out_used) + 5'(fault_q[0]) +
                            5'(fault_q[1]) <= 5'd7);
      helper_retry_ptrs: assert (retry_dut_wr == retry_wr_q &&
                                 3'(retry_wr_q - retry_rd_q) == retry_cnt_q[2:0] &&
                                 5'(retry_cnt_q) == retry_dut_cnt + 5'(retry_issue) &&
                                 3'(retry_rd_q + 3'(retry_issue)) == 3'(retry_dut_rd - 3'(retry_dut_head)));
      helper_retry_head: assert (!retry_dut_head || retry_head_entry ==
                                 dut.u_bank.u_retry.u_retry_queue.u_ram.mem[3'(retry_dut_rd - 3'd1)]);
      helper_retry_wait: assert (retry_wait_q == 0 || retry_dut_head || retry_issue);

      // the parity of the retry and drain records holds wherever they are read
      helper_record_checks: assert (
          dut.u_bank.u_retry.u_retry_queue.u_par.parity_q ==
              {^dut.u_bank.u_retry.u_retry_queue.level_q, ^retry_dut_rd, ^retry_dut_wr} &&
          dut.u_bank.u_retry.u_drain_queue.u_par.parity_q ==
              {^dut.u_bank.u_retry.u_drain_queue.level_q, ^dut.u_bank.u_retry.u_drain_queue.rd_q,
               ^dut.u_bank.u_retry.u_drain_queue.wr_q} &&
          dut.u_bank.u_retry.u_retry_queue.u_par.g_copy.copy_q == retry_dut_head &&
          dut.u_bank.u_retry.u_drain_queue.held_q == dut.u_bank.complete_s2 &&
          (!retry_dut_head || !(^dut.u_bank.u_retry.u_retry_queue.u_ram.rdata_q)) &&
          (!dut.u_bank.complete_s2 || !(^dut.u_bank.u_retry.u_drain_queue.u_ram.rdata_q)) &&
          (!drain_valid || !(^dut.u_bank.u_retry.u_drain_queue.u_ram.mem[out_wr_q])));
      helper_retry_due: assert (retry_wait_q < 2 || retry_issue);
    end
  end
  // the bound counters follow the reference ages
  for (genvar b = 0; b < 2; b++) begin : g_bound
    always_comb begin
      if (!init_q) begin
        helper_tile_armed: assert (tile_armed_q[b] == dut.u_bound.tile_armed_q[b] &&
                                   (!tile_armed_q[b] || (4'(dut.u_bound.tile_count_q[b]) == tile_age_q[b] &&
                                   tile_age_q[b] != 0 && tile_age_q[b] <= 4'(TILE_LIMIT))));
      end
    end
  end
  always_comb begin
    if (!init_q) begin
      helper_stall: assert (4'(dut.u_bound.stall_count_q) == stall_run_q && stall_run_q < 4'(STALL_LIMIT) &&
                            dut.u_bound.live_q == started_q);
      helper_log_owed: assert (dut.u_bank.tmo_wait_q == log_owed_q);
      helper_bound_age: assert (bound_age_q != 2'd3 && (bound_age_q == 0 || (bound_age_q == 2'd1 ? fail_q : abort_q)));
      helper_log_age: assert (!log_owed_q || bound_age_q != 0);
      helper_settle: assert ((settle_q == 0 || (!seen_q && !done_stage_q[0])) &&
                             (settle_q < 2'd2 || (!done_stage_q[1] && (!log_owed_q || bound_age_q == 2'd1))));
      helper_last_issue: assert (dut.u_bank.last_issue_q == newest &&
                                 (!(job_valid && !job_new) || newest_q == job_bank) &&
                                 (!(feed_cnt_q == 2'd1 && (!job_valid || job_new)) || newest_q == feed_bank_q[0]) &&
                                 (!(feed_cnt_q == 2'd2 && (!job_valid || job_new)) || newest_q == feed_bank_q[1]));
      helper_seen_disarmed: assert (!seen_q || !tile_armed_q[seen_bank_q]);
      helper_taken: assert (dut.u_bound.tile_taken_q[0] == (seen_q && !seen_bank_q && !abort_q) &&
                            dut.u_bound.tile_taken_q[1] == (seen_q && seen_bank_q && !abort_q));
      helper_accept: assert (!(seen_q && !abort_q) || dut.u_bank.vrd_accept_s1);
      helper_parity: assert (dut.u_bank.u_par.state_parity_q[0] == ^dut.u_bank.bank_state_q[0] &&
                             dut.u_bank.u_par.state_parity_q[1] == ^dut.u_bank.bank_state_q[1]);
      helper_check: assert (!dut.u_bank.tmo_wait_q || !dut.u_bank.tmo_check_q);

      helper_nest: assert (dut.u_sched.iss_group == dut.u_sched.copy_group && dut.u_sched.iss_tile == dut.u_sched.copy_tile &&
                           dut.u_sched.iss_index == dut.u_sched.copy_index && dut.u_sched.iss_oy == dut.u_sched.copy_oy &&
                           dut.u_sched.iss_ox == dut.u_sched.copy_ox);
      helper_written: assert (dut.u_sched.ctx_written_q[0] == dut.u_sched.u_nest_par.written_copy_q[0] &&
                              dut.u_sched.ctx_written_q[1] == dut.u_sched.u_nest_par.written_copy_q[1]);
    end
  end
  // every tile of a k-group is unissued, held in a record or written, and a k-group with a
  // tile in a record is resident, so a retry always finds its weights
  function automatic logic in_group(input logic [8:0] group, input logic [8:0] other, input logic stray);
    return stray ? other >= cfg_kg_q : other == group;
  endfunction

  function automatic logic [4:0] live_tiles(input logic [8:0] group, input logic stray);
    logic [4:0] count;
    count = 5'(job_new && !job_retry && in_group(group, job_kgroup, stray));
    for (int b = 0; b < 2; b++) begin
      count += 5'((owner_q[b] == FEED || owner_q[b] == KEPT) && in_group(group, tile_group_q[b], stray));
    end
    for (int slot = 0; slot < 8; slot++) begin
      count += 5'(3'(slot - out_done_q) < out_used && in_group(group, out_group_q[slot], stray));
      count += 5'((3'(slot - retry_rd_q) < 3'(retry_cnt_q) || retry_cnt_q >= 4'd8) &&
                  in_group(group, retry_group_q[slot], stray));
    end
    for (int stage = 0; stage < 2; stage++) begin
      count += 5'(fault_q[stage] && in_group(group, out_group_q[fault_slot_q[stage]], stray));
    end
    return count;
  endfunction

  always_comb begin
    if (!init_q) begin
      helper_group_range: assert (live_tiles(9'd0, 1'b1) == 0);
      helper_issue_range: assert (dut.u_sched.iss_tile <= tiles_last_q && dut.u_sched.iss_group <= cfg_kg_q &&
                                  (dut.u_sched.iss_group != cfg_kg_q || dut.u_sched.iss_tile == 0));
    end
  end

  for (genvar g = 0; g < 3; g++) begin : g_group
    wire ctx = 1'(g);
    wire resident = dut.u_sched.ctx_used_q[ctx] && dut.u_sched.ctx_group_q[ctx] == 9'(g);
    wire loaded = resident && dut.u_sched.ctx_wgt_q[ctx] && dut.u_sched.ctx_param_q[ctx];
    wire [4:0] live = live_tiles(9'(g), 1'b0);
    wire [3:0] unissued = (dut.u_sched.iss_group > 9'(g)) ? 4'd0 :
        (dut.u_sched.iss_group == 9'(g)) ? 4'(tiles_last_q) + 4'd1 - 4'(dut.u_sched.iss_tile) :
        4'(tiles_last_q) + 4'd1;

    // tiles of the k-group reported written, and whether it has been released
    logic [3:0] written_ref_q;
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) written_ref_q <= '0;
      else if (written && written_kgroup == 9'(g) && written_ref_q != 4'hf) written_ref_q <= written_ref_q + 1'b1;
    end
    wire allocated = 9'(g) < dut.u_sched.alloc_group_q;
    wire released = allocated && !resident;

    always_comb begin
      if (!init_q && started_q && 9'(g) < cfg_kg_q) begin
        // the layer is done only once every tile of every k-group has been reported written
        layer_ok: assert (!done || written_ref_q == 4'(tiles_last_q) + 4'd1);

        helper_written_ref: assert ((!resident || 4'(dut.u_sched.ctx_written_q[ctx]) == written_ref_q) &&
                                    (!released || (written_ref_q == 4'(tiles_last_q) + 4'd1 && live == 0 &&
                                    unissued == 0)) && (allocated || (written_ref_q == 0 && !resident)));
        helper_group_count: assert (!resident || (dut.u_sched.ctx_written_q[ctx] <= tiles_last_q &&
                                    14'(dut.u_sched.ctx_written_q[ctx]) + 14'(live) + 14'(unissued) <=
                                    14'(tiles_last_q) + 14'd1));
        helper_group_resident: assert (live == 0 || loaded);
        helper_group_issue: assert (!(dut.u_sched.iss_group == 9'(g) && dut.u_sched.iss_tile != 0) || loaded);
      end
    end
  end

  always_comb begin
    if (!init_q && started_q) begin
      helper_alloc_range: assert (dut.u_sched.alloc_group_q <= cfg_kg_q &&
                                  (!dut.u_sched.ctx_used_q[0] || dut.u_sched.ctx_group_q[0] < dut.u_sched.alloc_group_q) &&
                                  (!dut.u_sched.ctx_used_q[1] || dut.u_sched.ctx_group_q[1] < dut.u_sched.alloc_group_q) &&
                                  (!dut.u_sched.ctx_used_q[0] || dut.u_sched.ctx_group_q[0][0] == 1'b0) &&
                                  (!dut.u_sched.ctx_used_q[1] || dut.u_sched.ctx_group_q[1][0] == 1'b1));
      helper_released: assert (dut.u_sched.released_q == 9'(g_group[0].released) + 9'(g_group[1].released) +
                               9'(g_group[2].released) && dut.u_sched.done_q == (dut.u_sched.released_q == cfg_kg_q));
    end
  end
`endif

  // reachability of the checked events
  always_comb begin
    if (!init_q) begin
      reach_drain: cover (drain_new);
      reach_retry: cover (retry_issue);
      reach_fault_retry: cover (retry_issue && retry_cnt_q == 2);
      reach_uncorrectable: cover (seen_uncorr);
      reach_fault_uncorrectable: cover (fault_uncorr);
      reach_tile_bound: cover (bound_passed && (|dut.tile_pass));
      reach_stall_bound: cover (bound_passed && dut.stall_pass);
      reach_end_armed: cover (vrd_take && !abort_i && tile_end_armed_q[vrd_bank]);
    end
  end

endmodule

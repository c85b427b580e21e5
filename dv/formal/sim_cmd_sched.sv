module sim_cmd_sched;

  localparam int LAYERS = 300;
  localparam int RETRY_WAIT_MAX = 2;
  localparam int OUT_DEPTH = 4;
  localparam int PROPS = 8;

  localparam logic [1:0] FREE = 2'd0;
  localparam logic [1:0] FEED = 2'd1;
  localparam logic [1:0] KEPT = 2'd2;
  localparam logic [1:0] OUT = 2'd3;

  typedef struct {
    logic [8:0] group;
    logic [9:0] oy;
    logic [9:0] ox;
    logic [6:0] pixels;
    logic retry;
  } tile_t;

  typedef struct {
    logic bank;
    tile_t tile;
    int free_wait;
    int done_wait;
    bit freed;
    bit fault;
  } drain_t;

  int fails[PROPS];
  int hits[PROPS];
  string names[PROPS] = '{"job_bank_free", "job_not_aborted", "drain_kept", "retry_record",
                          "retry_first", "uncorrectable", "retry_progress", "layer_done"};

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  logic layer_start = 1'b0;
  logic abort = 1'b0;
  logic layer_end = 1'b0;
  logic [15:0] cfg_layer = '0;
  logic cfg_raw = 1'b0;
  logic [8:0] cfg_kg = 9'd1;
  logic [9:0] cfg_w_out = 10'd20;
  logic slot_split = 1'b0;
  logic [12:0] tiles_last = '0;
  logic [6:0] last_pixels = 7'd64;
  logic [6:0] step_rows = 7'd3;
  logic [9:0] step_cols = 10'd4;

  logic wgt_valid;
  logic wgt_ready = 1'b0;
  logic [8:0] wgt_kgroup;
  logic [5:0] wgt_slot;
  logic wgt_done = 1'b0;
  logic param_valid;
  logic param_ready = 1'b0;
  logic [8:0] param_kgroup;
  logic param_done = 1'b0;
  logic job_valid;
  logic job_ready = 1'b0;
  logic [8:0] job_kgroup;
  logic [5:0] job_slot;
  logic [9:0] job_oy;
  logic [9:0] job_ox;
  logic [6:0] job_pixels;
  logic job_bank;
  logic job_retry;
  logic vrd_valid = 1'b0;
  logic fed = 1'b0;
  logic fed_bank = 1'b0;
  logic tile_end = 1'b0;
  logic tile_end_bank = 1'b0;
  logic vrd_ready;
  logic vrd_bank = 1'b0;
  logic [2:0] vrd_kind = '0;
  logic drain_valid;
  logic drain_ready = 1'b0;
  logic drain_bank;
  logic [8:0] drain_kgroup;
  logic [9:0] drain_oy;
  logic [9:0] drain_ox;
  logic [6:0] drain_pixels;
  logic bank_free = 1'b0;
  logic bank_free_bank = 1'b0;
  logic written = 1'b0;
  logic [8:0] written_kgroup = '0;
  logic drain_fault = 1'b0;
  logic [5:0] fault_pixel = '0;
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

  // the progress bounds are proved in the harness, here they are kept quiet
  fv_cmd_sched_units #(
      .N(8)
  ) dut (
      .clk_i                      (clk),
      .rst_ni                     (rst_n),
      .layer_start_i              (layer_start),
      .abort_i                    (abort),
      .end_i                      (layer_end),
      .cfg_layer_i                (cfg_layer),
      .cfg_raw_i                  (cfg_raw),
      .cfg_kg_i                   (cfg_kg),
      .cfg_w_out_i                (cfg_w_out),
      .slot_split_i               (slot_split),
      .tiles_last_i               (tiles_last),
      .last_pixels_i              (last_pixels),
      .step_rows_i                (step_rows),
      .step_cols_i                (step_cols),
      .cmd_wgt_load_valid_o       (wgt_valid),
      .wgt_cmd_load_ready_i       (wgt_ready),
      .cmd_wgt_load_kgroup_o      (wgt_kgroup),
      .cmd_wgt_load_slot_o        (wgt_slot),
      .wgt_cmd_load_done_i        (wgt_done),
      .cmd_out_param_valid_o      (param_valid),
      .out_cmd_param_ready_i      (param_ready),
      .cmd_out_param_kgroup_o     (param_kgroup),
      .out_cmd_param_done_i       (param_done),
      .cmd_act_job_valid_o        (job_valid),
      .act_cmd_job_ready_i        (job_ready),
      .cmd_act_job_kgroup_o       (job_kgroup),
      .cmd_act_job_slot_o         (job_slot),
      .cmd_act_job_oy_o           (job_oy),
      .cmd_act_job_ox_o           (job_ox),
      .cmd_act_job_pixels_o       (job_pixels),
      .cmd_act_job_bank_o         (job_bank),
      .cmd_act_job_retry_o        (job_retry),
      .act_cmd_tile_fed_i         (fed),
      .act_cmd_tile_fed_bank_i    (fed_bank),
      .arr_acc_end_valid_i        (tile_end),
      .arr_acc_end_bank_i         (tile_end_bank),
      .pass_start_i               (1'b0),
      .bus_busy_i                 (1'b1),
      .acc_cmd_vrd_valid_i        (vrd_valid),
      .cmd_acc_vrd_ready_o        (vrd_ready),
      .acc_cmd_vrd_bank_i         (vrd_bank),
      .acc_cmd_vrd_kind_i         (vrd_kind),
      .acc_cmd_vrd_lane_i         (3'd0),
      .acc_cmd_vrd_pixel_i        (6'd0),
      .acc_cmd_vrd_syndrome_i     (32'd0),
      .cmd_out_drain_valid_o      (drain_valid),
      .out_cmd_drain_ready_i      (drain_ready),
      .cmd_out_drain_bank_o       (drain_bank),
      .cmd_out_drain_kgroup_o     (drain_kgroup),
      .cmd_out_drain_oy_o         (drain_oy),
      .cmd_out_drain_ox_o         (drain_ox),
      .cmd_out_drain_pixels_o     (drain_pixels),
      .out_cmd_bank_free_i        (bank_free),
      .out_cmd_bank_free_bank_i   (bank_free_bank),
      .out_cmd_written_i          (written),
      .out_cmd_written_kgroup_i   (written_kgroup),
      .out_cmd_drain_fault_i      (drain_fault),
      .out_cmd_drain_fault_pixel_i(fault_pixel),
      .done_o                     (done),
      .quiet_o                    (quiet),
      .fail_o                     (fail),
      .corrected_o                (corrected),
      .retried_o                  (retried),
      .log_push_o                 (log_push),
      .log_layer_o                (log_layer),
      .log_channel_o              (log_channel),
      .log_tile_o                 (log_tile),
      .log_retry_o                (log_retry),
      .log_kind_o                 (log_kind),
      .log_pixel_o                (log_pixel),
      .log_syndrome_o             (log_syndrome)
  );

  wire job_take = job_valid && job_ready;
  wire vrd_take = vrd_valid && vrd_ready;
  wire drain_take = drain_valid && drain_ready;
  logic job_held;
  logic drain_held;
  always_ff @(posedge clk) begin
    job_held <= rst_n && job_valid && !job_ready;
    drain_held <= rst_n && drain_valid && !drain_ready;
  end
  wire job_new = job_valid && !job_held;
  wire drain_new = drain_valid && !drain_held;

  // weight and parameter loads complete in order after a random delay
  int wgt_open = 0;
  int param_open = 0;
  int fail_weight;
  int fault_weight;
  int lost_weight;
  int flip_weight;
  always_ff @(posedge clk) begin
    wgt_ready <= $urandom_range(2) != 0;
    param_ready <= $urandom_range(2) != 0;
    wgt_done <= wgt_open - int'(wgt_done) > 0 && $urandom_range(5) == 0 && !layer_end;
    param_done <= param_open - int'(param_done) > 0 && $urandom_range(5) == 0 && !layer_end;
    wgt_open <= layer_end ? 0 : wgt_open + int'(wgt_valid && wgt_ready) - int'(wgt_done);
    param_open <= layer_end ? 0 : param_open + int'(param_valid && param_ready) - int'(param_done);
  end

  // feeder, array and accumulator: one verdict per taken job, in job order, after the job's last
  // pixel and its tile end, none under abort. The feeder's report of the last pixel is now and
  // then lost or names the other bank, and the tile end then arms the bound alone.
  logic feed_q[$];
  bit head_fed;
  bit head_ended;
  int vrd_delay = 0;
  always_ff @(posedge clk) begin
    job_ready <= $urandom_range(3) != 0;
    fed <= 1'b0;
    tile_end <= 1'b0;
    if (!rst_n || abort || layer_end) begin
      feed_q = {};
      head_fed = 1'b0;
      head_ended = 1'b0;
      vrd_valid <= 1'b0;
    end else begin
      if (vrd_take) begin
        void'(feed_q.pop_front());
        head_fed = 1'b0;
        head_ended = 1'b0;
      end
      if (job_take) feed_q.push_back(job_bank);
      if (vrd_ready) vrd_valid <= 1'b0;
      if (feed_q.size() != 0 && !head_fed) begin
        fed <= $urandom_range(99) >= lost_weight;
        fed_bank <= feed_q[0] ^ ($urandom_range(99) < flip_weight);
        head_fed = 1'b1;
      end else if (feed_q.size() != 0 && !head_ended) begin
        tile_end <= 1'b1;
        tile_end_bank <= feed_q[0];
        head_ended = 1'b1;
      end else if (!vrd_valid || vrd_ready) begin
        vrd_valid <= 1'b0;
        if (feed_q.size() != 0 && vrd_delay == 0) begin
          vrd_valid <= 1'b1;
          vrd_bank <= feed_q[0];
          vrd_kind <= ($urandom_range(99) < fail_weight) ? 3'(4 + $urandom_range(1)) : 3'($urandom_range(3));
          vrd_delay <= $urandom_range(6);
        end else if (vrd_delay != 0) begin
          vrd_delay <= vrd_delay - 1;
        end
      end
    end
  end

  // output stage: each drain frees its bank, then is written or fails the re-check, in order
  drain_t drains[$];
  always_ff @(posedge clk) begin
    bank_free <= 1'b0;
    written <= 1'b0;
    drain_fault <= 1'b0;
    drain_ready <= drains.size() < OUT_DEPTH && $urandom_range(2) != 0;
    if (!rst_n || layer_end) begin
      drains = {};
    end else begin
      if (drain_take) begin
        drains.push_back('{drain_bank, '{drain_kgroup, drain_oy, drain_ox, drain_pixels, 1'b0},
                          $urandom_range(8), $urandom_range(10), 1'b0,
                          $urandom_range(99) < fault_weight});
      end
      foreach (drains[index]) begin
        if (!drains[index].freed) begin
          if (drains[index].free_wait != 0) begin
            drains[index].free_wait--;
          end else begin
            drains[index].freed = 1'b1;
            bank_free <= 1'b1;
            bank_free_bank <= drains[index].bank;
          end
          break;
        end
      end
      if (drains.size() != 0 && drains[0].freed && !bank_free) begin
        if (drains[0].done_wait != 0) begin
          drains[0].done_wait--;
        end else begin
          written <= !drains[0].fault;
          drain_fault <= drains[0].fault;
          written_kgroup <= drains[0].tile.group;
          fault_pixel <= $urandom;
          void'(drains.pop_front());
        end
      end
    end
  end

  // reference owner of each bank, records of tiles, retries owed in order of failure
  logic [1:0] owner[2];
  tile_t tile_of[2];
  tile_t drained[$];
  tile_t retry_q[$];
  logic seen;
  logic seen_bank;
  logic [2:0] seen_kind;
  logic [1:0] fault_stage;
  tile_t fault_tile[2];
  logic fail_want;
  int retry_wait;
  int written_tiles;
  logic [1:0] owner_now[2];
  logic retry_owed;
  tile_t retry_head;
  logic layer_done_want;
  wire seen_fail = seen_kind >= 3'd4;
  wire bank_open = owner[0] == FREE || owner[1] == FREE;
  wire job_open = !job_valid || job_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || layer_start || layer_end) begin
      owner[0] <= FREE;
      owner[1] <= FREE;
      drained = {};
      retry_q = {};
      seen <= 1'b0;
      fault_stage <= '0;
      retry_wait <= 0;
      written_tiles <= 0;
    end else begin
      automatic bit act_verdict = seen && !abort;
      automatic bit act_fault = fault_stage[1] && !abort;
      seen <= vrd_take;
      seen_bank <= vrd_bank;
      seen_kind <= vrd_kind;
      fault_stage <= {fault_stage[0], drain_fault};
      fault_tile[1] <= fault_tile[0];
      if (drain_fault || written) fault_tile[0] <= drained.pop_front();
      if (written) written_tiles <= written_tiles + 1;
      for (int b = 0; b < 2; b++) begin
        if (job_new && job_bank == b) begin
          owner[b] <= FEED;
          tile_of[b] <= '{job_kgroup, job_oy, job_ox, job_pixels, job_retry};
        end
        if (seen && seen_bank == b) owner[b] <= (act_verdict && !seen_fail) ? KEPT : FREE;
        if (drain_take && drain_bank == b) begin
          owner[b] <= OUT;
          drained.push_back(tile_of[b]);
        end
        if (bank_free && bank_free_bank == b) owner[b] <= FREE;
      end
      if (act_verdict && seen_fail && !tile_of[seen_bank].retry) retry_q.push_back(tile_of[seen_bank]);
      if (act_fault && !fault_tile[1].retry) retry_q.push_back(fault_tile[1]);
      if (job_new && job_retry && retry_q.size() != 0) void'(retry_q.pop_front());
      if (!retry_owed || (job_new && job_retry)) retry_wait <= 0;
      else if (bank_open && job_open && !abort) retry_wait <= retry_wait + 1;
    end
  end

  // expectations as plain signals
  always_comb begin
    fail_want = (seen && !abort && seen_fail && tile_of[seen_bank].retry) ||
        (fault_stage[1] && !abort && fault_tile[1].retry);
  end
  always @(posedge clk) begin
    #1;
    retry_owed <= retry_q.size() != 0;
    if (retry_q.size() != 0) retry_head <= retry_q[0];
    layer_done_want <= written_tiles == int'(cfg_kg) * (int'(tiles_last) + 1);
  end

  // layers with random sizes, some aborted, each ended once the scheduler and stages are quiet
  int layers_done = 0;
  int layers_failed = 0;
  initial begin
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    for (int layer = 0; layer < LAYERS; layer++) begin
      automatic int budget = 4000;
      cfg_layer <= 16'(layer);
      cfg_raw <= $urandom_range(1);
      cfg_kg <= 9'($urandom_range(1, 4));
      slot_split <= $urandom_range(1);
      tiles_last <= 13'($urandom_range(0, 4));
      last_pixels <= 7'($urandom_range(1, 64));
      fail_weight = $urandom_range(0, 40);
      fault_weight = $urandom_range(0, 20);
      lost_weight = $urandom_range(0, 30);
      flip_weight = $urandom_range(0, 30);
      layer_start <= 1'b1;
      @(posedge clk);
      layer_start <= 1'b0;
      while (!done && !fail && budget != 0) begin
        if (!abort && $urandom_range(3999) == 0) abort <= 1'b1;
        budget--;
        @(posedge clk);
      end
      if (fail) layers_failed++;
      abort <= !done;
      budget = 4000;
      while (!(quiet && drains.size() == 0 && !drain_valid && !vrd_valid) && budget != 0) begin
        budget--;
        @(posedge clk);
      end
      if (budget == 0) begin
        $display("layer %0d does not end", layer);
        fails[7]++;
      end
      layer_end <= 1'b1;
      abort <= 1'b0;
      @(posedge clk);
      layer_end <= 1'b0;
      if (done || budget != 0) layers_done++;
      repeat (3) @(posedge clk);
    end
    report();
  end


  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || layer_start || layer_end);

  job_bank_free: assert property (job_new |-> owner[job_bank] == FREE) else fails[0]++;
  job_not_aborted: assert property (abort |=> !job_new) else fails[1]++;
  drain_kept: assert property (drain_new |-> owner[drain_bank] == KEPT) else fails[2]++;
  retry_record: assert property (job_new && job_retry |-> retry_owed && job_kgroup == retry_head.group &&
                                 job_oy == retry_head.oy && job_ox == retry_head.ox &&
                                 job_pixels == retry_head.pixels) else fails[3]++;
  retry_first: assert property (job_new && !job_retry |-> !retry_owed) else fails[4]++;
  uncorrectable: assert property (fail == fail_want) else fails[5]++;
  retry_progress: assert property (retry_wait <= RETRY_WAIT_MAX) else fails[6]++;
  layer_done: assert property ($rose(done) |-> layer_done_want) else fails[7]++;

  cover property (job_new && owner[!job_bank] != FREE) hits[0]++;
  cover property (abort) hits[1]++;
  cover property (drain_new) hits[2]++;
  cover property (job_new && job_retry && $past(retry_owed, 3)) hits[3]++;
  cover property (job_new && !job_retry) hits[4]++;
  cover property (fail) hits[5]++;
  cover property (retry_owed && !bank_open) hits[6]++;
  cover property ($rose(done)) hits[7]++;

  task automatic report();
    int passed = 0;
    int failed = 0;
    for (int prop = 0; prop < PROPS; prop++) begin
      if (fails[prop] == 0 && hits[prop] != 0) begin
        passed++;
      end else begin
        failed++;
        $display("%s: %0d failures, %0d cycles exercised", names[prop], fails[prop], hits[prop]);
      end
    end
    $display("formal-sim cmd_sched: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "formal-sim cmd_sched failed");
    $finish;
  endtask

endmodule

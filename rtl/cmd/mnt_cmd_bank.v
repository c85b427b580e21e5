module mnt_cmd_bank (
    clk_i,
    rst_ni,
    layer_start_i,
    abort_i,
    end_i,
    run_i,
    cfg_layer_i,
    issue_i,
    issue_bank_i,
    issue_retry_i,
    issue_entry_i,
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
    out_cmd_drain_fault_i,
    out_cmd_drain_fault_pixel_i,
    out_cmd_drain_fault_src_i,
    tile_armed_i,
    tile_pass_i,
    stall_pass_i,
    check_fault_i,
    bank_free_o,
    bank_feed_o,
    last_issue_o,
    retry_valid_o,
    retry_pending_o,
    retry_push_o,
    retry_entry_o,
    idle_o,
    quiet_o,
    fail_o,
    corrected_o,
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
  localparam integer TILE_LOW_W = LAYER_PIX_W - PIX_W;
  localparam integer TILE_W = KG_W + TILE_LOW_W + LAYER_TILE_W + 2 * DIM_W + PIX_CNT_W;
  localparam integer DRAIN_W = TILE_W + 2;
  localparam [ACC_W-1:0] DRAIN_SYNDROME = 1 << CHK_SRC_DRAIN;
  localparam [ACC_W-1:0] OUTPUT_SYNDROME = 1 << CHK_SRC_OUTPUT;
  localparam [ACC_W-1:0] TILE_SYNDROME = 1 << TMO_SRC_TILE;
  localparam [ACC_W-1:0] STALL_SYNDROME = 1 << TMO_SRC_STALL;
  localparam [ACC_W-1:0] CHECK_SYNDROME = 1 << CHK_SRC_SCHED;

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
  input wire run_i;
  input wire [DCFG_LAYER_W-1:0] cfg_layer_i;

  input wire issue_i;
  input wire issue_bank_i;
  input wire issue_retry_i;
  input wire [TILE_W-1:0] issue_entry_i;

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
  input wire out_cmd_drain_fault_i;
  input wire [PIX_W-1:0] out_cmd_drain_fault_pixel_i;
  input wire [1:0] out_cmd_drain_fault_src_i;

  input wire [BANKS-1:0] tile_armed_i;
  input wire [BANKS-1:0] tile_pass_i;
  input wire stall_pass_i;
  input wire check_fault_i;

  output wire [BANKS-1:0] bank_free_o;
  output wire [BANKS-1:0] bank_feed_o;
  output wire last_issue_o;
  output wire retry_valid_o;
  output wire retry_pending_o;
  output wire retry_push_o;
  output wire [TILE_W-1:0] retry_entry_o;

  output wire idle_o;
  output wire quiet_o;
  output wire fail_o;
  output wire corrected_o;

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
  wire issue_ok = run_i && !abort_i;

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
  reg last_issue_q;

  wire [KG_W-1:0] issue_group;
  wire [TILE_LOW_W-1:0] issue_tile;
  wire [LAYER_TILE_W-1:0] issue_index;
  wire [DIM_W-1:0] issue_oy;
  wire [DIM_W-1:0] issue_ox;
  wire [PIX_CNT_W-1:0] issue_pixels;
  assign {issue_group, issue_tile, issue_index, issue_oy, issue_ox, issue_pixels} = issue_entry_i;

  // drained tiles until the output stage reports them written or failed
  wire drain_full;
  wire drain_empty;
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
  reg [1:0] complete_src_s1;
  reg complete_s2;
  reg complete_written_s2;
  reg complete_fault_s2;
  reg [PIX_W-1:0] complete_pixel_s2;
  reg [1:0] complete_src_s2;

  // verdict stage
  reg vrd_valid_s1;
  reg vrd_accept_s1;
  reg vrd_bank_s1;
  reg [VRD_W-1:0] vrd_kind_s1;
  reg [LOG_N-1:0] vrd_lane_s1;
  reg [PIX_W-1:0] vrd_pixel_s1;
  reg [ACC_W-1:0] vrd_syndrome_s1;

  // bank waiting for the drain register, the register holds the other bank
  reg drain_wait_q;
  reg drain_wait_bank_q;

  // passed progress bound whose log entry waits for a free cycle
  reg tmo_wait_q;
  reg tmo_bank_q;
  reg tmo_tile_q;
  reg tmo_stall_q;
  reg tmo_check_q;

  // own record check, reported once per layer
  reg check_seen_q;

  // the whole tile record of each bank, flags included, against the parity kept with it
  wire [DRAIN_W-1:0] bank_record[0:BANKS-1];
  wire [BANKS*DRAIN_W-1:0] bank_records;
  wire [BANKS-1:0] record_good;
  genvar b;
  generate
    for (b = 0; b < BANKS; b = b + 1) begin : g_record
      assign bank_record[b] = {
        bank_retry_q[b],
        bank_noclean_q[b],
        bank_group_q[b],
        bank_tile_q[b],
        bank_index_q[b],
        bank_oy_q[b],
        bank_ox_q[b],
        bank_pixels_q[b]
      };
      assign bank_records[b*DRAIN_W+:DRAIN_W] = bank_record[b];
    end
  endgenerate

  // verdict handling, a verdict taken under abort is logged and dropped
  wire vrd_take = acc_cmd_vrd_valid_i && cmd_acc_vrd_ready_o;
  wire vrd_fail = vrd_kind_s1 >= VRD_UNCORR;
  wire vrd_second = bank_retry_q[vrd_bank_s1];

  // a verdict whose tile record fails its parity is refused like one for the wrong bank, because
  // its second-attempt flag decides between a retry and the end of the layer
  wire vrd_record_good = record_good[vrd_bank_s1];
  wire vrd_good = vrd_accept_s1 && vrd_record_good;
  wire vrd_act = vrd_valid_s1 && (vrd_good || abort_i);
  wire vrd_keep = vrd_act && !abort_i && !vrd_fail;
  wire vrd_retry = vrd_act && !abort_i && vrd_fail && !vrd_second;
  wire vrd_uncorr = vrd_act && !abort_i && vrd_fail && vrd_second;
  wire vrd_reject = vrd_valid_s1 && !vrd_good && !abort_i;
  wire vrd_noclean = vrd_kind_s1 != VRD_CLEAN;

  // a drain fault is a failing verdict of a tile that has left its bank, and a drain record that
  // fails its parity is left to the record check
  wire done_bad;
  wire retry_check;
  wire drain_fault = complete_fault_s2 && !abort_i && !done_bad;
  wire drain_retry = drain_fault && !done_second;
  wire drain_uncorr = drain_fault && done_second;
  wire retry_push = vrd_retry || drain_retry;

  // a passed bound names its own bank, the stall bound the oldest tile still being fed
  wire [BANKS-1:0] state_good;
  wire [BANKS-1:0] feeding;
  assign feeding[0] = state_good[0] && (bank_state_q[0] == BANK_FEED);
  assign feeding[1] = state_good[1] && (bank_state_q[1] == BANK_FEED);
  wire [BANKS-1:0] kept;
  assign kept[0] = state_good[0] && (bank_state_q[0] == BANK_DRAIN);
  assign kept[1] = state_good[1] && (bank_state_q[1] == BANK_DRAIN);
  wire oldest = (&feeding) ? !last_issue_q : feeding[1];
  wire tile_pass = |tile_pass_i;
  wire tmo = (tile_pass || stall_pass_i) && !abort_i;
  wire tmo_bank = (tile_pass && !(&tile_pass_i)) ? tile_pass_i[1] : oldest;
  wire tmo_tile = tile_pass || (|feeding);

  assign bank_free_o[0] = state_good[0] && (bank_state_q[0] == BANK_FREE);
  assign bank_free_o[1] = state_good[1] && (bank_state_q[1] == BANK_FREE);
  assign bank_feed_o = feeding;
  assign last_issue_o = last_issue_q;

  wire vrd_accept;

  mnt_cmd_accept u_accept (
      .bank_i      (acc_cmd_vrd_bank_i),
      .armed_i     (tile_armed_i),
      .feeding_i   (feeding),
      .last_issue_i(last_issue_q),
      .accept_o    (vrd_accept)
  );

  // a verdict waits while a drain fault is about to be acted on, never under abort
  assign cmd_acc_vrd_ready_o = abort_i || !complete_fault_s1;

  // drain issue in verdict order
  wire drain_open = !cmd_out_drain_valid_o || out_cmd_drain_ready_i;
  wire drain_can = drain_open && issue_ok && drain_wait_q && kept[drain_wait_bank_q] && !drain_full;
  wire drain_take = cmd_out_drain_valid_o && out_cmd_drain_ready_i;
  wire drain_head = drain_wait_bank_q;

  // records of drained tiles and of tiles waiting for their retry
  wire [TILE_W-1:0] vrd_record = bank_record[vrd_bank_s1][TILE_W-1:0];
  wire [DRAIN_W-1:0] drain_record = bank_record[drain_head];

  // the record is checked at its verdict and in every cycle it waits for the drain register
  wire drain_record_good = record_good[drain_head];
  wire drain_go = drain_can && drain_record_good;

  // the bank table and the drain register must agree, a flipped state never starts a drain
  wire table_bad = !(&state_good) || (drain_wait_q && !kept[drain_wait_bank_q]) ||
      (cmd_out_drain_valid_o && !kept[cmd_out_drain_bank_o]) ||
      (drain_wait_q && !drain_record_good) || (run_i && retry_check);
  // between layers the table is not checked, because the next layer start rewrites it
  wire check = (((vrd_reject || table_bad) && run_i) || check_fault_i) && !abort_i && !check_seen_q;

  mnt_cmd_retry #(
      .N(N)
  ) u_retry (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear),
      .drain_push_i   (drain_go),
      .drain_entry_i  (drain_record),
      .drain_full_o   (drain_full),
      .drain_empty_o  (drain_empty),
      .drain_pop_i    (complete_s1),
      .drain_entry_o  (done_entry),
      .drain_bad_o    (done_bad),
      .retry_push_i   (retry_push),
      .retry_entry_i  (vrd_retry ? vrd_record : done_entry[TILE_W-1:0]),
      .retry_pop_i    (issue_i && issue_retry_i),
      .retry_valid_o  (retry_valid_o),
      .retry_entry_o  (retry_entry_o),
      .retry_pending_o(retry_pending_o),
      .check_fault_o  (retry_check)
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
      complete_src_s1   <= out_cmd_drain_fault_src_i;
    end
    if (complete_fault_s1) begin
      complete_pixel_s2 <= complete_pixel_s1;
      complete_src_s2   <= complete_src_s1;
    end
  end

  // bank owners, every event below needs a different current owner
  reg [  BANKS-1:0] state_write;
  reg [2*BANKS-1:0] state_next;
  reg [2*BANKS-1:0] state_now;

  always @(*) begin
    for (i = 0; i < BANKS; i = i + 1) begin
      state_write[i] = 1'b0;
      state_next[2*i+:2] = bank_state_q[i];
      state_now[2*i+:2] = bank_state_q[i];
      if (issue_i && (issue_bank_i == i[0])) begin
        state_write[i] = 1'b1;
        state_next[2*i+:2] = BANK_FEED;
      end
      if (vrd_act && (vrd_bank_s1 == i[0])) begin
        state_write[i] = 1'b1;
        state_next[2*i+:2] = vrd_keep ? BANK_DRAIN : BANK_FREE;
      end
      if (drain_take && (cmd_out_drain_bank_o == i[0])) begin
        state_write[i] = 1'b1;
        state_next[2*i+:2] = BANK_OUT;
      end
      if (out_cmd_bank_free_i && (out_cmd_bank_free_bank_i == i[0])) begin
        state_write[i] = 1'b1;
        state_next[2*i+:2] = BANK_FREE;
      end
    end
  end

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
        bank_state_q[i] <= state_next[2*i+:2];
      end
    end
  end

  // parity of the bank states and of the tile records
  mnt_cmd_bank_par #(
      .N(N)
  ) u_par (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (clear),
      .state_write_i (state_write),
      .state_next_i  (state_next),
      .state_i       (state_now),
      .issue_i       (issue_i),
      .issue_bank_i  (issue_bank_i),
      .issue_retry_i (issue_retry_i),
      .issue_entry_i (issue_entry_i),
      .keep_i        (vrd_keep),
      .keep_bank_i   (vrd_bank_s1),
      .keep_noclean_i(vrd_noclean),
      .noclean_i     (bank_noclean_q),
      .record_i      (bank_records),
      .state_good_o  (state_good),
      .record_good_o (record_good)
  );

  // tile record of each bank, a retry copies it into the bank it gets
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_retry_q   <= {BANKS{1'b0}};
      bank_noclean_q <= {BANKS{1'b0}};
      last_issue_q   <= 1'b0;
      for (i = 0; i < BANKS; i = i + 1) begin
        bank_group_q[i]  <= {KG_W{1'b0}};
        bank_tile_q[i]   <= {TILE_LOW_W{1'b0}};
        bank_index_q[i]  <= {LAYER_TILE_W{1'b0}};
        bank_oy_q[i]     <= {DIM_W{1'b0}};
        bank_ox_q[i]     <= {DIM_W{1'b0}};
        bank_pixels_q[i] <= {PIX_CNT_W{1'b0}};
      end
    end else begin
      if (issue_i) begin
        bank_group_q[issue_bank_i]   <= issue_group;
        bank_tile_q[issue_bank_i]    <= issue_tile;
        bank_index_q[issue_bank_i]   <= issue_index;
        bank_oy_q[issue_bank_i]      <= issue_oy;
        bank_ox_q[issue_bank_i]      <= issue_ox;
        bank_pixels_q[issue_bank_i]  <= issue_pixels;
        bank_retry_q[issue_bank_i]   <= issue_retry_i;
        bank_noclean_q[issue_bank_i] <= 1'b0;
        last_issue_q                 <= issue_bank_i;
      end
      if (vrd_keep) begin
        bank_noclean_q[vrd_bank_s1] <= vrd_noclean;
      end
    end
  end

  // verdict stage
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vrd_valid_s1 <= 1'b0;
      vrd_accept_s1 <= 1'b0;
      vrd_bank_s1 <= 1'b0;
      vrd_kind_s1 <= VRD_CLEAN;
      vrd_lane_s1 <= {LOG_N{1'b0}};
      vrd_pixel_s1 <= {PIX_W{1'b0}};
      vrd_syndrome_s1 <= {ACC_W{1'b0}};
    end else begin
      vrd_valid_s1 <= vrd_take;
      if (vrd_take) begin
        vrd_accept_s1 <= vrd_accept;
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
  // fault, which never meet in one cycle, and for a passed bound in the next cycle without them
  wire vrd_push = vrd_act && ((vrd_kind_s1 != VRD_CLEAN) || vrd_second);
  wire tmo_push = tmo_wait_q && !vrd_push && !drain_fault;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tmo_wait_q   <= 1'b0;
      tmo_bank_q   <= 1'b0;
      tmo_tile_q   <= 1'b0;
      tmo_stall_q  <= 1'b0;
      tmo_check_q  <= 1'b0;
      check_seen_q <= 1'b0;
    end else if (layer_start_i) begin
      tmo_wait_q   <= 1'b0;
      check_seen_q <= 1'b0;
    end else if (tmo || check) begin
      tmo_wait_q   <= 1'b1;
      tmo_bank_q   <= tmo_bank;
      tmo_tile_q   <= tmo_tile && tmo;
      tmo_stall_q  <= !tile_pass;
      tmo_check_q  <= !tmo;
      check_seen_q <= check_seen_q || check;
    end else if (tmo_push) begin
      tmo_wait_q <= 1'b0;
    end
  end

  // the entry reads the tile record at the push, no tile is issued after the bound
  wire log_bank = tmo_push ? tmo_bank_q : vrd_bank_s1;
  wire log_has_tile = !tmo_push || tmo_tile_q;
  wire [KG_W-1:0] bank_group = log_has_tile ? bank_group_q[log_bank] : {KG_W{1'b0}};
  wire [TILE_LOW_W-1:0] bank_tile = log_has_tile ? bank_tile_q[log_bank] : {TILE_LOW_W{1'b0}};
  wire [LAYER_TILE_W-1:0] bank_index = log_has_tile ? bank_index_q[log_bank] : {LAYER_TILE_W{1'b0}};
  wire bank_second = (log_has_tile && bank_retry_q[log_bank]) || (tmo_push && tmo_check_q);
  wire [LOG_N-1:0] bank_lane = tmo_push ? {LOG_N{1'b0}} : vrd_lane_s1;
  wire [PIX_W-1:0] bank_pixel = tmo_push ? {PIX_W{1'b0}} : vrd_pixel_s1;
  wire [VRD_W-1:0] tmo_kind = tmo_check_q ? VRD_CHECKER : VRD_TIMEOUT;
  wire [VRD_W-1:0] bank_kind = tmo_push ? tmo_kind : vrd_kind_s1;
  wire [ACC_W-1:0] bound_syndrome = tmo_stall_q ? STALL_SYNDROME : TILE_SYNDROME;
  wire [ACC_W-1:0] tmo_syndrome = tmo_check_q ? CHECK_SYNDROME : bound_syndrome;
  wire [ACC_W-1:0] bank_syndrome = tmo_push ? tmo_syndrome : vrd_syndrome_s1;

  // a failed drain names the drain re-check, an output check or both
  wire [ACC_W-1:0] drain_syndrome = (complete_src_s2[0] ? DRAIN_SYNDROME : {ACC_W{1'b0}}) |
      (complete_src_s2[1] ? OUTPUT_SYNDROME : {ACC_W{1'b0}});

  wire [KG_W-1:0] log_group = drain_fault ? done_group : bank_group;
  wire [CH_W-1:0] group_channel = {{(CH_W - KG_W) {1'b0}}, log_group} << LOG_N;
  wire [LOG_N-1:0] log_lane = drain_fault ? {LOG_N{1'b0}} : bank_lane;

  assign log_push_o = vrd_push || drain_fault || tmo_push;
  assign log_layer_o = cfg_layer_i;
  assign log_channel_o = group_channel | {{(CH_W - LOG_N) {1'b0}}, log_lane};
  assign log_tile_o = drain_fault ? done_index : bank_index;
  assign log_retry_o = drain_fault ? done_second : bank_second;
  assign log_kind_o = drain_fault ? VRD_CHECKER : bank_kind;
  assign log_pixel_o = drain_fault ? {done_tile, complete_pixel_s2} : {bank_tile, bank_pixel};
  assign log_syndrome_o = drain_fault ? drain_syndrome : bank_syndrome;

  // a non-clean tile counts as corrected once it is written
  assign corrected_o = complete_written_s2 && done_noclean && !done_bad;
  assign fail_o = vrd_uncorr || drain_uncorr || tmo || check;
  assign quiet_o = !vrd_valid_s1 && !complete_s1 && !complete_s2 && !tmo_wait_q;
  assign idle_o = (&bank_free_o) && !drain_wait_q && !cmd_out_drain_valid_o && drain_empty &&
      !retry_pending_o;
  assign retry_push_o = retry_push;

endmodule

module mnt_wgt_chk #(
    parameter int N = 32
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [31:0] cmd_cfg_wgt_base_i,
    input logic [ 6:0] cmd_cfg_passes_i,
    input logic        cmd_layer_start_i,
    input logic        cmd_abort_i,
    input logic        wgt_idle_o,

    input logic       cmd_wgt_load_valid_i,
    input logic       wgt_cmd_load_ready_o,
    input logic [8:0] cmd_wgt_load_kgroup_i,
    input logic [5:0] cmd_wgt_load_slot_i,
    input logic       wgt_cmd_load_done_o,

    input logic        wgt_dma_rd_valid_o,
    input logic        dma_wgt_rd_ready_i,
    input logic [31:0] wgt_dma_rd_addr_o,
    input logic [ 3:0] wgt_dma_rd_len_o,
    input logic        dma_wgt_rd_valid_i,
    input logic        dma_rd_err_i,

    input logic       act_wgt_req_valid_i,
    input logic       wgt_act_req_ready_o,
    input logic [5:0] act_wgt_req_slot_i,
    input logic       act_wgt_req_bank_i,
    input logic [1:0] act_wgt_req_tag_i,
    input logic       wgt_act_shadow_ready_o,
    input logic       act_wgt_pass_start_i,

    input logic                 wgt_arr_sh_valid_o,
    input logic [$clog2(N)-1:0] wgt_arr_sh_row_o,
    input logic [          1:0] wgt_arr_sh_tag_o,

    input logic                 rck_wgt_rd_valid_i,
    input logic                 wgt_rck_rd_ready_o,
    input logic [          5:0] rck_wgt_rd_slot_i,
    input logic [$clog2(N)-1:0] rck_wgt_rd_row_i,
    input logic                 wgt_rck_rd_data_valid_o,
    input logic [      8*N-1:0] wgt_rck_rd_data_o,

    input logic [5:0] land_wr_q,
    input logic [5:0] commit_ptr_q,
    input logic       req_pend_q,
    input logic       armed_q,
    input logic       sh_rd_active_q,
    input logic       even_sh,
    input logic       odd_sh,
    input logic       even_rck,
    input logic       odd_rck,
    input logic       even_commit,
    input logic       odd_commit,
    input logic       commit,
    input logic       retry_q,
    input logic       filt_match,
    input logic       pos_fault
);

  `include "mnt_params.vh"

  localparam int LAND_DEPTH = 2 * AXI_LEN_MAX;
  localparam int LAND_PTR_W = $clog2(LAND_DEPTH) + 1;
  localparam int SAT = 1023;
  localparam int LAST_ROW = N - 1;

  wire load_hs = cmd_wgt_load_valid_i && wgt_cmd_load_ready_o;
  wire dma_hs = wgt_dma_rd_valid_o && dma_wgt_rd_ready_i;
  wire req_hs = act_wgt_req_valid_i && wgt_act_req_ready_o;
  wire rck_hs = rck_wgt_rd_valid_i && wgt_rck_rd_ready_o;
  wire row0 = wgt_arr_sh_valid_o && (wgt_arr_sh_row_o == 0);
  wire [14:0] load_payload = {cmd_wgt_load_kgroup_i, cmd_wgt_load_slot_i};
  wire [35:0] dma_payload = {wgt_dma_rd_addr_o, wgt_dma_rd_len_o};
  wire [8:0] req_payload = {act_wgt_req_slot_i, act_wgt_req_bank_i, act_wgt_req_tag_i};
  wire [5+$clog2(N):0] rck_payload = {rck_wgt_rd_slot_i, rck_wgt_rd_row_i};

  // payloads of the previous cycle
  logic [14:0] load_payload_q;
  logic [35:0] dma_payload_q;
  logic [8:0] req_payload_q;
  logic [5+$clog2(N):0] rck_payload_q;
  always_ff @(posedge clk_i) begin
    load_payload_q <= load_payload;
    dma_payload_q  <= dma_payload;
    req_payload_q  <= req_payload;
    rck_payload_q  <= rck_payload;
  end

  // previous shadow row and tag
  logic [$clog2(N)-1:0] sh_row_prev_q;
  logic [1:0] sh_tag_prev_q;
  always_ff @(posedge clk_i) begin
    sh_row_prev_q <= wgt_arr_sh_row_o;
    sh_tag_prev_q <= wgt_arr_sh_tag_o;
  end

  // beats owed by the dma, counted from the ports
  int owed;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed <= 0;
    end else begin
      // the dma drops requests it has not issued under abort, so the count starts over
      owed <= cmd_abort_i ? 0 :
          owed + (dma_hs ? int'(wgt_dma_rd_len_o) + 1 : 0) - int'(dma_wgt_rd_valid_i);
    end
  end
  wire [LAND_PTR_W-1:0] occupancy = land_wr_q - commit_ptr_q;

  // open load commands, a load with a bus error never reports done
  logic load_open_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_open_q <= 1'b0;
    end else if (cmd_abort_i) begin
      load_open_q <= 1'b0;
    end else if (load_hs) begin
      load_open_q <= 1'b1;
    end else if (wgt_cmd_load_done_o || (dma_wgt_rd_valid_i && dma_rd_err_i)) begin
      load_open_q <= 1'b0;
    end
  end

  // distances from the last row 0 and the last pass start
  int   since_row0;
  int   since_start;
  logic row0_seen_q;
  logic started_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_row0  <= SAT;
      since_start <= SAT;
      row0_seen_q <= 1'b0;
      started_q   <= 1'b0;
    end else begin
      since_row0  <= row0 ? 1 : (since_row0 < SAT ? since_row0 + 1 : SAT);
      since_start <= act_wgt_pass_start_i ? 1 : (since_start < SAT ? since_start + 1 : SAT);
      if (cmd_abort_i || cmd_layer_start_i) begin
        row0_seen_q <= 1'b0;
        started_q   <= 1'b0;
      end else begin
        if (row0) begin
          row0_seen_q <= 1'b1;
        end else if (act_wgt_pass_start_i) begin
          row0_seen_q <= 1'b0;
        end
        if (act_wgt_pass_start_i) begin
          started_q <= 1'b1;
        end
      end
    end
  end

  // bytes of the load in progress, from its command and the layer's registers
  logic   [8:0] load_kgroup_q;
  longint       load_bytes;
  longint       load_start;
  longint       load_end;
  longint       dma_end;
  always_ff @(posedge clk_i) begin
    if (load_hs) begin
      load_kgroup_q <= cmd_wgt_load_kgroup_i;
    end
  end
  always_comb begin
    load_bytes = longint'(cmd_cfg_passes_i) * N * N;
    load_start = longint'(cmd_cfg_wgt_base_i) + longint'(load_kgroup_q) * load_bytes;
    load_end   = load_start + load_bytes;
    dma_end    = longint'(wgt_dma_rd_addr_o) + (longint'(wgt_dma_rd_len_o) + 1) * N;
  end

  // checks run from the cycle after reset and stay off while the reset is low
  logic live_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!live_q || !rst_ni || cmd_abort_i);

  // handshake stability
  a_load_stable :
  assert property (cmd_wgt_load_valid_i && !wgt_cmd_load_ready_o |=>
      cmd_wgt_load_valid_i && load_payload == load_payload_q);
  a_dma_stable :
  assert property (wgt_dma_rd_valid_o && !dma_wgt_rd_ready_i |=>
      wgt_dma_rd_valid_o && dma_payload == dma_payload_q);
  a_req_stable :
  assert property (act_wgt_req_valid_i && !wgt_act_req_ready_o |=>
      act_wgt_req_valid_i && req_payload == req_payload_q);
  a_rck_stable :
  assert property (rck_wgt_rd_valid_i && !wgt_rck_rd_ready_o |=>
      rck_wgt_rd_valid_i && rck_payload == rck_payload_q);

  // dma beats fit the landing buffer
  a_dma_room :
  assert property (owed + int'(occupancy) <= LAND_DEPTH);
  a_dma_owed :
  assert property (dma_wgt_rd_valid_i |-> owed > 0);
  a_dma_beat_aligned :
  assert property (wgt_dma_rd_valid_o |-> wgt_dma_rd_addr_o[$clog2(N)-1:0] == 0);
  a_dma_in_load :
  assert property (dma_hs |-> longint'(wgt_dma_rd_addr_o) >= load_start && dma_end <= load_end);

  // load commands
  a_load_done :
  assert property (wgt_cmd_load_done_o |-> load_open_q);
  a_load_one :
  assert property (load_open_q |-> !wgt_cmd_load_ready_o || wgt_cmd_load_done_o);

  // shadow rows
  a_sh_first_row :
  assert property ($rose(wgt_arr_sh_valid_o) |-> wgt_arr_sh_row_o == 0);
  a_sh_next_row :
  assert property (wgt_arr_sh_valid_o && int'(wgt_arr_sh_row_o) != LAST_ROW |=>
      wgt_arr_sh_valid_o && int'(wgt_arr_sh_row_o) == int'(sh_row_prev_q) + 1 &&
      wgt_arr_sh_tag_o == sh_tag_prev_q);
  a_sh_end :
  assert property (wgt_arr_sh_valid_o && int'(wgt_arr_sh_row_o) == LAST_ROW |=>
      !wgt_arr_sh_valid_o);

  // pass handshake timing
  a_ready_after_row0 :
  assert property (wgt_act_shadow_ready_o |-> row0_seen_q && since_row0 >= ARR_SH_LAT + 1);
  a_ready_falls :
  assert property (act_wgt_pass_start_i |=> !wgt_act_shadow_ready_o);
  a_start_when_ready :
  assert property (act_wgt_pass_start_i |-> wgt_act_shadow_ready_o);
  a_swap_guard :
  assert property (row0 && started_q |-> since_start >= ARR_SWAP_GUARD);
  a_one_request :
  assert property (!(req_pend_q && armed_q));
  a_no_request_while_armed :
  assert property (req_hs |-> !armed_q);

  // row checker reads return two cycles after the grant, in order
  a_rck_return :
  assert property (rck_hs |-> ##2 wgt_rck_rd_data_valid_o);
  a_rck_expected :
  assert property (wgt_rck_rd_data_valid_o |-> $past(rck_hs, 2));
  a_rck_zero :
  assert property (!wgt_rck_rd_data_valid_o |-> wgt_rck_rd_data_o == '0);

  // store ports have one user a cycle, so the row checker never shares the shadow load's bank
  a_even_port :
  assert property (int'(even_sh) + int'(even_rck) + int'(even_commit) <= 1);
  a_odd_port :
  assert property (int'(odd_sh) + int'(odd_rck) + int'(odd_commit) <= 1);
  a_filt_port :
  assert property (!(sh_rd_active_q && commit));
  a_commit_checked :
  assert property (commit |-> filt_match || retry_q);

  // idle means nothing owed
  a_idle :
  assert property (wgt_idle_o |-> owed == 0 && !load_open_q);

  // request addresses and commit positions agree with the beats still to go
  a_position :
  assert property (!pos_fault);

  // under abort the loader is idle within the bound whatever its state, and stays idle
  int abort_cycles;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_cycles <= 0;
    end else if (!cmd_abort_i) begin
      abort_cycles <= 0;
    end else if (abort_cycles < ABORT_IDLE_MAX) begin
      abort_cycles <= abort_cycles + 1;
    end
  end

  a_abort_idle :
  assert property (disable iff (!live_q || !rst_ni) abort_cycles >= ABORT_IDLE_MAX |-> wgt_idle_o);
  a_abort_stays_idle :
  assert property (disable iff (!live_q || !rst_ni) cmd_abort_i && wgt_idle_o |=>
      wgt_idle_o || !cmd_abort_i);

endmodule

bind mnt_wgt mnt_wgt_chk #(
    .N(N)
) u_mnt_wgt_chk (
    .clk_i                  (clk_i),
    .rst_ni                 (rst_ni),
    .cmd_cfg_wgt_base_i     (cmd_cfg_wgt_base_i),
    .cmd_cfg_passes_i       (cmd_cfg_passes_i),
    .cmd_layer_start_i      (cmd_layer_start_i),
    .cmd_abort_i            (cmd_abort_i),
    .wgt_idle_o             (wgt_idle_o),
    .cmd_wgt_load_valid_i   (cmd_wgt_load_valid_i),
    .wgt_cmd_load_ready_o   (wgt_cmd_load_ready_o),
    .cmd_wgt_load_kgroup_i  (cmd_wgt_load_kgroup_i),
    .cmd_wgt_load_slot_i    (cmd_wgt_load_slot_i),
    .wgt_cmd_load_done_o    (wgt_cmd_load_done_o),
    .wgt_dma_rd_valid_o     (wgt_dma_rd_valid_o),
    .dma_wgt_rd_ready_i     (dma_wgt_rd_ready_i),
    .wgt_dma_rd_addr_o      (wgt_dma_rd_addr_o),
    .wgt_dma_rd_len_o       (wgt_dma_rd_len_o),
    .dma_wgt_rd_valid_i     (dma_wgt_rd_valid_i),
    .dma_rd_err_i           (dma_rd_err_i),
    .act_wgt_req_valid_i    (act_wgt_req_valid_i),
    .wgt_act_req_ready_o    (wgt_act_req_ready_o),
    .act_wgt_req_slot_i     (act_wgt_req_slot_i),
    .act_wgt_req_bank_i     (act_wgt_req_bank_i),
    .act_wgt_req_tag_i      (act_wgt_req_tag_i),
    .wgt_act_shadow_ready_o (wgt_act_shadow_ready_o),
    .act_wgt_pass_start_i   (act_wgt_pass_start_i),
    .wgt_arr_sh_valid_o     (wgt_arr_sh_valid_o),
    .wgt_arr_sh_row_o       (wgt_arr_sh_row_o),
    .wgt_arr_sh_tag_o       (wgt_arr_sh_tag_o),
    .rck_wgt_rd_valid_i     (rck_wgt_rd_valid_i),
    .wgt_rck_rd_ready_o     (wgt_rck_rd_ready_o),
    .rck_wgt_rd_slot_i      (rck_wgt_rd_slot_i),
    .rck_wgt_rd_row_i       (rck_wgt_rd_row_i),
    .wgt_rck_rd_data_valid_o(wgt_rck_rd_data_valid_o),
    .wgt_rck_rd_data_o      (wgt_rck_rd_data_o),
    .land_wr_q              (land_wr_q),
    .commit_ptr_q           (commit_ptr_q),
    .req_pend_q             (req_pend_q),
    .armed_q                (armed_q),
    .sh_rd_active_q         (sh_rd_active_q),
    .even_sh                (even_sh),
    .odd_sh                 (odd_sh),
    .even_rck               (even_rck),
    .odd_rck                (odd_rck),
    .even_commit            (even_commit),
    .odd_commit             (odd_commit),
    .commit                 (commit),
    .retry_q                (retry_q),
    .filt_match             (filt_match),
    .pos_fault              (pos_fault)
);

module mnt_act_chk #(
    parameter int N = 32,
    parameter int LAND_DEPTH = 64
) (
    clk_i,
    rst_ni,
    cmd_cfg_cg_i,
    cmd_cfg_passes_i,
    cmd_cfg_h_in_i,
    cmd_cfg_w_in_i,
    cmd_layer_start_i,
    cmd_abort_i,
    act_idle_o,
    act_dma_rd_valid_o,
    dma_act_rd_ready_i,
    act_dma_rd_addr_o,
    act_dma_rd_len_o,
    cmd_act_job_valid_i,
    act_cmd_job_ready_o,
    cmd_act_job_kgroup_i,
    cmd_act_job_slot_i,
    cmd_act_job_oy_i,
    cmd_act_job_ox_i,
    cmd_act_job_pixels_i,
    cmd_act_job_bank_i,
    cmd_act_job_retry_i,
    act_wgt_req_valid_o,
    wgt_act_req_ready_i,
    act_wgt_req_slot_o,
    act_wgt_req_bank_o,
    act_wgt_req_tag_o,
    wgt_act_shadow_ready_i,
    act_wgt_pass_start_o,
    act_arr_data_o,
    act_arr_valid_o,
    act_arr_pass_first_o,
    act_arr_tile_first_o,
    act_arr_tile_last_o,
    act_arr_bank_o,
    act_arr_pixel_o,
    act_arr_tag_o,
    act_arr_isum_valid_o,
    act_arr_isum_o,
    isum_rows,
    act_rck_valid_o,
    rck_act_ready_i,
    act_rck_sums_o,
    act_rck_slot_o,
    act_rck_bank_o,
    act_rck_first_o,
    act_rck_last_o,
    acc_act_syn_done_i,
    walk_rd_en,
    walk_rd_addr,
    sp_wr_go,
    load_wr_addr,
    load_rows
);

  /* verilator lint_off UNUSEDPARAM */
  // shared size list, not every entry is used here
  `include "mnt_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int BANK_W = SP_ADDR_W - 3;

  input logic clk_i;
  input logic rst_ni;
  input logic [CG_W-1:0] cmd_cfg_cg_i;
  input logic [PASS_W-1:0] cmd_cfg_passes_i;
  input logic [DIM_W-1:0] cmd_cfg_h_in_i;
  input logic [DIM_W-1:0] cmd_cfg_w_in_i;
  input logic cmd_layer_start_i;
  input logic cmd_abort_i;
  input logic act_idle_o;
  input logic act_dma_rd_valid_o;
  input logic dma_act_rd_ready_i;
  input logic [ADDR_W-1:0] act_dma_rd_addr_o;
  input logic [3:0] act_dma_rd_len_o;
  input logic cmd_act_job_valid_i;
  input logic act_cmd_job_ready_o;
  input logic [KG_W-1:0] cmd_act_job_kgroup_i;
  input logic [SLOT_W-1:0] cmd_act_job_slot_i;
  input logic [DIM_W-1:0] cmd_act_job_oy_i;
  input logic [DIM_W-1:0] cmd_act_job_ox_i;
  input logic [PIX_CNT_W-1:0] cmd_act_job_pixels_i;
  input logic cmd_act_job_bank_i;
  input logic cmd_act_job_retry_i;
  input logic act_wgt_req_valid_o;
  input logic wgt_act_req_ready_i;
  input logic [SLOT_W-1:0] act_wgt_req_slot_o;
  input logic act_wgt_req_bank_o;
  input logic [1:0] act_wgt_req_tag_o;
  input logic wgt_act_shadow_ready_i;
  input logic act_wgt_pass_start_o;
  input logic [WORD_W-1:0] act_arr_data_o;
  input logic act_arr_valid_o;
  input logic act_arr_pass_first_o;
  input logic act_arr_tile_first_o;
  input logic act_arr_tile_last_o;
  input logic act_arr_bank_o;
  input logic [PIX_W-1:0] act_arr_pixel_o;
  input logic [1:0] act_arr_tag_o;
  input logic act_arr_isum_valid_o;
  input logic [ISUM_TOTAL_W-1:0] act_arr_isum_o;
  input logic [N*ISUM_W-1:0] isum_rows;
  input logic act_rck_valid_o;
  input logic rck_act_ready_i;
  input logic [N*ISUM_W-1:0] act_rck_sums_o;
  input logic [SLOT_W-1:0] act_rck_slot_o;
  input logic act_rck_bank_o;
  input logic act_rck_first_o;
  input logic act_rck_last_o;
  input logic acc_act_syn_done_i;
  input logic [SP_BANKS-1:0] walk_rd_en;
  input logic [BANK_W-1:0] walk_rd_addr;
  input logic sp_wr_go;
  input logic [SP_ADDR_W-1:0] load_wr_addr;
  input logic [DIM_W-1:0] load_rows;

  // out of reset; the reset net is also read because a flop that powers up while the reset is
  // already low sees no edge and keeps its power-up value until the first clock
  logic live_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // layer state, count checks stop at an abort until the next layer
  logic aborted_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aborted_q <= 1'b0;
    end else if (cmd_layer_start_i) begin
      aborted_q <= 1'b0;
    end else if (cmd_abort_i) begin
      aborted_q <= 1'b1;
    end
  end

  // previous-cycle copies
  logic abort_q;
  logic arr_valid_q;
  logic [PIX_W-1:0] arr_pixel_q;
  logic [4:0] arr_pass_q;
  logic rck_held_q;
  logic job_held_q;
  logic wgt_req_held_q;
  logic dma_req_held_q;
  logic [4:0] aborted_age_q;
  wire [4:0] arr_pass = {act_arr_tag_o, act_arr_bank_o, act_arr_tile_first_o, act_arr_tile_last_o};
  wire job_held = cmd_act_job_valid_i && !act_cmd_job_ready_o;
  wire wgt_req_held = act_wgt_req_valid_o && !wgt_act_req_ready_i;
  wire dma_req_held = act_dma_rd_valid_o && !dma_act_rd_ready_i;
  wire rck_held = act_rck_valid_o && !rck_act_ready_i;
  wire [KG_W+SLOT_W+2*DIM_W+PIX_CNT_W+1:0] job_payload = {
    cmd_act_job_kgroup_i,
    cmd_act_job_slot_i,
    cmd_act_job_oy_i,
    cmd_act_job_ox_i,
    cmd_act_job_pixels_i,
    cmd_act_job_bank_i,
    cmd_act_job_retry_i
  };
  wire [SLOT_W+2:0] wgt_req_payload = {act_wgt_req_slot_o, act_wgt_req_bank_o, act_wgt_req_tag_o};
  wire [ADDR_W+3:0] dma_req_payload = {act_dma_rd_addr_o, act_dma_rd_len_o};
  wire [N*ISUM_W+SLOT_W+2:0] rck_payload = {
    act_rck_sums_o, act_rck_slot_o, act_rck_bank_o, act_rck_first_o, act_rck_last_o
  };
  wire pass_ended = arr_valid_q && (!act_arr_valid_o || act_arr_pass_first_o);
  logic [$bits(job_payload)-1:0] job_payload_q;
  logic [$bits(wgt_req_payload)-1:0] wgt_req_payload_q;
  logic [$bits(dma_req_payload)-1:0] dma_req_payload_q;
  logic [$bits(rck_payload)-1:0] rck_payload_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_q        <= 1'b0;
      arr_valid_q    <= 1'b0;
      arr_pixel_q    <= '0;
      arr_pass_q     <= '0;
      rck_held_q     <= 1'b0;
      job_held_q     <= 1'b0;
      wgt_req_held_q <= 1'b0;
      dma_req_held_q <= 1'b0;
      aborted_age_q  <= '0;
    end else begin
      abort_q <= cmd_abort_i;
      arr_valid_q <= act_arr_valid_o;
      arr_pixel_q <= act_arr_pixel_o;
      arr_pass_q <= arr_pass;
      rck_held_q <= rck_held;
      job_held_q <= job_held;
      wgt_req_held_q <= wgt_req_held;
      dma_req_held_q <= dma_req_held;
      job_payload_q <= job_payload;
      wgt_req_payload_q <= wgt_req_payload;
      dma_req_payload_q <= dma_req_payload;
      rck_payload_q <= rck_payload;
      aborted_age_q <= !aborted_q ? 5'd0 : (aborted_age_q == 5'd31) ? 5'd31 : aborted_age_q + 5'd1;
    end
  end

  // handshakes hold until taken
  a_job_hold :
  assert property (@(posedge clk_i) disable iff (!live_q || !rst_ni || cmd_abort_i)
      job_held_q |-> cmd_act_job_valid_i && job_payload == job_payload_q);

  a_wgt_req_hold :
  assert property (@(posedge clk_i) disable iff (!live_q || !rst_ni || cmd_abort_i)
      wgt_req_held_q |-> act_wgt_req_valid_o && wgt_req_payload == wgt_req_payload_q);

  a_dma_req_hold :
  assert property (@(posedge clk_i) disable iff (!live_q || !rst_ni || cmd_abort_i)
      dma_req_held_q |-> act_dma_rd_valid_o && dma_req_payload == dma_req_payload_q);

  a_rck_hold :
  assert property (@(posedge clk_i) disable iff (!live_q || !rst_ni || cmd_abort_i)
      rck_held_q |-> act_rck_valid_o && rck_payload == rck_payload_q);

  // nothing new once an abort is seen, a pass decided just before it still reaches the array
  a_abort_quiet :
  assert property (@(posedge clk_i) disable iff (!live_q || !rst_ni)
      cmd_abort_i && abort_q |-> !act_dma_rd_valid_o && !act_wgt_req_valid_o && !act_rck_valid_o);

  a_abort_no_start :
  assert property (@(posedge clk_i) disable iff (!live_q || !rst_ni)
      aborted_age_q > 5'd5 |-> !act_wgt_pass_start_o);

  // pass start spacing and shadow
  int since_start;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_start <= PASS_MIN_PERIOD;
    end else if (act_wgt_pass_start_o) begin
      since_start <= 1;
    end else if (since_start < PASS_MIN_PERIOD) begin
      since_start <= since_start + 1;
    end
  end

  a_start_period :
  assert property (@(posedge clk_i) disable iff (!live_q || !rst_ni)
      act_wgt_pass_start_o |-> since_start >= PASS_MIN_PERIOD);

  a_start_shadow :
  assert property (@(posedge clk_i) disable iff (!live_q || !rst_ni || cmd_abort_i)
      act_wgt_pass_start_o |-> wgt_act_shadow_ready_i);

  a_start_first :
  assert property (@(posedge clk_i) disable iff (!live_q || !rst_ni)
      act_wgt_pass_start_o == (act_arr_valid_o && act_arr_pass_first_o));

  // passes of a tile in order, requests with consecutive slots, a request carries the tag of
  // the next pass to start because it is raised only after the previous start
  logic tile_open_q;
  logic tile_bank_q;
  int tile_pass_q;
  int req_pass_q;
  logic [SLOT_W-1:0] req_slot_q;
  logic req_bank_q;
  logic [1:0] start_tag_q;
  wire req_hs = act_wgt_req_valid_o && wgt_act_req_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tile_open_q <= 1'b0;
      tile_bank_q <= 1'b0;
      tile_pass_q <= 0;
      req_pass_q  <= 0;
      req_slot_q  <= '0;
      req_bank_q  <= 1'b0;
      start_tag_q <= '0;
    end else if (cmd_layer_start_i) begin
      // pass tags count from reset
      tile_open_q <= 1'b0;
      tile_pass_q <= 0;
      req_pass_q  <= 0;
    end else begin
      if (act_wgt_pass_start_o) begin
        start_tag_q <= start_tag_q + 2'd1;
        tile_bank_q <= act_arr_bank_o;
        if (act_arr_tile_last_o) begin
          tile_open_q <= 1'b0;
          tile_pass_q <= 0;
        end else begin
          tile_open_q <= 1'b1;
          tile_pass_q <= tile_pass_q + 1;
        end
      end
      if (req_hs) begin
        req_slot_q <= act_wgt_req_slot_o;
        req_bank_q <= act_wgt_req_bank_o;
        req_pass_q <= (req_pass_q + 1 == int'(cmd_cfg_passes_i)) ? 0 : req_pass_q + 1;
      end
    end
  end

  a_tile_first :
  assert property (@(posedge clk_i) disable iff (!live_q || !rst_ni || cmd_layer_start_i)
      act_wgt_pass_start_o |-> act_arr_tile_first_o == !tile_open_q);

  a_tile_last :
  assert property (@(posedge clk_i) disable iff (!live_q || !rst_ni || cmd_layer_start_i)
      act_wgt_pass_start_o |->
      act_arr_tile_last_o == (tile_pass_q == int'(cmd_cfg_passes_i) - 1));

  a_tile_bank :
  assert property (@(posedge clk_i) disable iff (!live_q || !rst_ni || cmd_layer_start_i)
      act_wgt_pass_start_o && tile_open_q |-> act_arr_bank_o == tile_bank_q);

  a_start_tag :
  assert property (@(posedge clk_i) disable iff (!live_q || !rst_ni || cmd_layer_start_i)
      act_wgt_pass_start_o |-> act_arr_tag_o == start_tag_q);

  a_req_tag :
  assert property (@(posedge clk_i) disable iff (!live_q || !rst_ni || cmd_layer_start_i)
      req_hs |-> act_wgt_req_tag_o == start_tag_q);

  a_req_slot :
  assert property (@(posedge clk_i) disable iff (!live_q || !rst_ni || cmd_layer_start_i)
      req_hs && req_pass_q != 0 |->
      act_wgt_req_slot_o == req_slot_q + 1'b1 && act_wgt_req_bank_o == req_bank_q);

  // pixels of a pass are consecutive, sideband constant within the pass
  a_pixel_zero :
  assert property (@(posedge clk_i) disable iff (!live_q || !rst_ni)
      act_arr_valid_o && act_arr_pass_first_o |-> act_arr_pixel_o == '0);

  a_pixel_next :
  assert property (@(posedge clk_i) disable iff (!live_q || !rst_ni)
      act_arr_valid_o && !act_arr_pass_first_o |->
      arr_valid_q && act_arr_pixel_o == arr_pixel_q + 1'b1 && arr_pass == arr_pass_q);

  // bytes are zero in rows without a pixel
  logic [N-1:0] row_valid_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_valid_q <= '0;
    end else begin
      row_valid_q <= {row_valid_q[N-2:0], act_arr_valid_o};
    end
  end

  wire [N-1:0] row_valid = {row_valid_q[N-2:0], act_arr_valid_o};

  for (genvar row = 0; row < N; row++) begin : g_row_zero
    a_row_zero :
    assert property (@(posedge clk_i) disable iff (!live_q || !rst_ni)
        !row_valid[row] |-> act_arr_data_o[8*row+:8] == 8'd0);
  end

  // landing buffer never overcommitted
  int land_beats;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      land_beats <= 0;
    end else if (cmd_layer_start_i) begin
      land_beats <= 0;
    end else begin
      land_beats <= land_beats + ((act_dma_rd_valid_o && dma_act_rd_ready_i) ?
          int'(act_dma_rd_len_o) + 1 : 0) - (sp_wr_go ? 1 : 0);
    end
  end

  a_land_room :
  assert property (@(posedge clk_i) disable iff (!live_q || !rst_ni || aborted_q || cmd_abort_i)
      land_beats <= LAND_DEPTH && land_beats >= 0);

  a_dma_aligned :
  assert property (@(posedge clk_i) disable iff (!live_q || !rst_ni)
      act_dma_rd_valid_o |-> act_dma_rd_addr_o[LOG_N-1:0] == '0);

  // scratchpad reads only resident rows, reads win over writes
  int rd_word;
  int rd_row;
  int rd_plane;
  always_comb begin
    rd_word = int'(walk_rd_addr) * 8;
    for (int bank = 0; bank < SP_BANKS; bank++) begin
      if (walk_rd_en[bank]) begin
        rd_word = int'(walk_rd_addr) * 8 + bank;
      end
    end
    rd_row   = (rd_word / int'(cmd_cfg_w_in_i)) % int'(cmd_cfg_h_in_i);
    rd_plane = rd_word / (int'(cmd_cfg_w_in_i) * int'(cmd_cfg_h_in_i));
  end

  a_rd_onehot :
  assert property (@(posedge clk_i) disable iff (!live_q || !rst_ni) $onehot0(walk_rd_en));

  a_rd_resident :
  assert property (@(posedge clk_i) disable iff (!live_q || !rst_ni)
      walk_rd_en != '0 |-> rd_row < int'(load_rows) && rd_plane < int'(cmd_cfg_cg_i));

  a_wr_no_clash :
  assert property (@(posedge clk_i) disable iff (!live_q || !rst_ni)
      sp_wr_go |-> !walk_rd_en[load_wr_addr[2:0]]);

  // input sums of every pass, in order, in time
  int cycle;
  int isum_owed_at [$];
  int rck_owed_at  [$];
  int rck_taken_at;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle <= 0;
      rck_taken_at <= 0;
      isum_owed_at.delete();
      rck_owed_at.delete();
    end else begin
      cycle <= cycle + 1;
      if (pass_ended) begin
        isum_owed_at.push_back(cycle - 1);
        if (!cmd_abort_i) begin
          rck_owed_at.push_back(cycle - 1);
        end
      end
      if (act_arr_isum_valid_o) begin
        a_isum_owed : assert (isum_owed_at.size() > 0);
        if (isum_owed_at.size() > 0) begin
          a_isum_late : assert (cycle - isum_owed_at[0] <= ISUM_MAX_LAT);
          void'(isum_owed_at.pop_front());
        end
      end
      // a pass waiting behind an earlier one counts from that one's handshake
      if (act_rck_valid_o && rck_act_ready_i) begin
        rck_taken_at <= cycle;
      end
      if (act_rck_valid_o && !rck_held_q) begin
        if (rck_owed_at.size() > 0) begin
          a_rck_late :
          assert (cmd_abort_i || cycle - ((rck_owed_at[0] > rck_taken_at) ?
                                          rck_owed_at[0] : rck_taken_at) <= ISUM_MAX_LAT);
          void'(rck_owed_at.pop_front());
        end
      end
      if (cmd_abort_i) begin
        rck_owed_at.delete();
      end
      if (isum_owed_at.size() > 0) begin
        a_isum_missing : assert (cycle - isum_owed_at[0] <= ISUM_MAX_LAT);
      end
    end
  end

  // the pass total for the exit check equals the sum of the row sums
  logic signed [ISUM_TOTAL_W-1:0] rows_total;
  always_comb begin
    rows_total = '0;
    for (int r = 0; r < N; r++) begin
      rows_total += ISUM_TOTAL_W'($signed(isum_rows[r*ISUM_W+:ISUM_W]));
    end
  end

  a_isum_total :
  assert property (@(posedge clk_i) disable iff (!live_q || !rst_ni)
      act_arr_isum_valid_o |-> act_arr_isum_o == rows_total);

  // a tile's last pass overlaps at most one verdict, and only when long
  int   awaiting;
  int   await_at_start;
  logic last_pass_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      awaiting <= 0;
      await_at_start <= 0;
      last_pass_q <= 1'b0;
    end else if (cmd_layer_start_i) begin
      awaiting <= 0;
      last_pass_q <= 1'b0;
    end else begin
      awaiting <= awaiting + ((act_wgt_pass_start_o && act_arr_tile_last_o) ? 1 : 0) -
          ((acc_act_syn_done_i && awaiting > 0) ? 1 : 0);
      if (act_wgt_pass_start_o) begin
        last_pass_q <= act_arr_tile_last_o;
        await_at_start <= awaiting - ((acc_act_syn_done_i && awaiting > 0) ? 1 : 0);
      end
      if (last_pass_q && pass_ended) begin
        a_last_overlap :
        assert (await_at_start == 0 ||
                (await_at_start == 1 && int'(arr_pixel_q) + 1 >= LAST_OVERLAP_MIN));
        if (!act_wgt_pass_start_o) begin
          last_pass_q <= 1'b0;
        end
      end
    end
  end

  a_await_range :
  assert property (@(posedge clk_i) disable iff (!live_q || !rst_ni || aborted_q)
      awaiting >= 0 && awaiting <= 2);

  // idle means nothing moves
  a_idle_quiet :
  assert property (@(posedge clk_i) disable iff (!live_q || !rst_ni)
      act_idle_o |-> !act_arr_valid_o && !act_wgt_req_valid_o && !act_rck_valid_o &&
      !act_dma_rd_valid_o && row_valid == '0);

endmodule

bind mnt_act mnt_act_chk #(
    .N         (N),
    .LAND_DEPTH(LAND_DEPTH)
) u_mnt_act_chk (
    .clk_i                 (clk_i),
    .rst_ni                (rst_ni),
    .cmd_cfg_cg_i          (cmd_cfg_cg_i),
    .cmd_cfg_passes_i      (cmd_cfg_passes_i),
    .cmd_cfg_h_in_i        (cmd_cfg_h_in_i),
    .cmd_cfg_w_in_i        (cmd_cfg_w_in_i),
    .cmd_layer_start_i     (cmd_layer_start_i),
    .cmd_abort_i           (cmd_abort_i),
    .act_idle_o            (act_idle_o),
    .act_dma_rd_valid_o    (act_dma_rd_valid_o),
    .dma_act_rd_ready_i    (dma_act_rd_ready_i),
    .act_dma_rd_addr_o     (act_dma_rd_addr_o),
    .act_dma_rd_len_o      (act_dma_rd_len_o),
    .cmd_act_job_valid_i   (cmd_act_job_valid_i),
    .act_cmd_job_ready_o   (act_cmd_job_ready_o),
    .cmd_act_job_kgroup_i  (cmd_act_job_kgroup_i),
    .cmd_act_job_slot_i    (cmd_act_job_slot_i),
    .cmd_act_job_oy_i      (cmd_act_job_oy_i),
    .cmd_act_job_ox_i      (cmd_act_job_ox_i),
    .cmd_act_job_pixels_i  (cmd_act_job_pixels_i),
    .cmd_act_job_bank_i    (cmd_act_job_bank_i),
    .cmd_act_job_retry_i   (cmd_act_job_retry_i),
    .act_wgt_req_valid_o   (act_wgt_req_valid_o),
    .wgt_act_req_ready_i   (wgt_act_req_ready_i),
    .act_wgt_req_slot_o    (act_wgt_req_slot_o),
    .act_wgt_req_bank_o    (act_wgt_req_bank_o),
    .act_wgt_req_tag_o     (act_wgt_req_tag_o),
    .wgt_act_shadow_ready_i(wgt_act_shadow_ready_i),
    .act_wgt_pass_start_o  (act_wgt_pass_start_o),
    .act_arr_data_o        (act_arr_data_o),
    .act_arr_valid_o       (act_arr_valid_o),
    .act_arr_pass_first_o  (act_arr_pass_first_o),
    .act_arr_tile_first_o  (act_arr_tile_first_o),
    .act_arr_tile_last_o   (act_arr_tile_last_o),
    .act_arr_bank_o        (act_arr_bank_o),
    .act_arr_pixel_o       (act_arr_pixel_o),
    .act_arr_tag_o         (act_arr_tag_o),
    .act_arr_isum_valid_o  (act_arr_isum_valid_o),
    .act_arr_isum_o        (act_arr_isum_o),
    .isum_rows             (u_isum.done_buf_q ? u_isum.sums1 : u_isum.sums0),
    .act_rck_valid_o       (act_rck_valid_o),
    .rck_act_ready_i       (rck_act_ready_i),
    .act_rck_sums_o        (act_rck_sums_o),
    .act_rck_slot_o        (act_rck_slot_o),
    .act_rck_bank_o        (act_rck_bank_o),
    .act_rck_first_o       (act_rck_first_o),
    .act_rck_last_o        (act_rck_last_o),
    .acc_act_syn_done_i    (acc_act_syn_done_i),
    .walk_rd_en            (walk_rd_en),
    .walk_rd_addr          (walk_rd_addr),
    .sp_wr_go              (sp_wr_go),
    .load_wr_addr          (load_wr_addr),
    .load_rows             (load_rows)
);

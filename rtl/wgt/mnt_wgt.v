module mnt_wgt #(
    parameter integer N = 32
) (
    input wire clk_i,
    input wire rst_ni,

    input  wire [31:0] cmd_cfg_wgt_base_i,
    input  wire [ 6:0] cmd_cfg_passes_i,
    input  wire        cmd_layer_start_i,
    input  wire        cmd_abort_i,
    output wire        wgt_idle_o,

    input  wire       cmd_wgt_load_valid_i,
    output wire       wgt_cmd_load_ready_o,
    input  wire [8:0] cmd_wgt_load_kgroup_i,
    input  wire [5:0] cmd_wgt_load_slot_i,
    output wire       wgt_cmd_load_done_o,

    output wire           wgt_dma_rd_valid_o,
    input  wire           dma_wgt_rd_ready_i,
    output wire [   31:0] wgt_dma_rd_addr_o,
    output wire [    3:0] wgt_dma_rd_len_o,
    input  wire           dma_wgt_rd_valid_i,
    input  wire [8*N-1:0] dma_rd_data_i,
    // beats are counted, the last flag adds nothing
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire           dma_rd_last_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire           dma_rd_err_i,

    input  wire       act_wgt_req_valid_i,
    output wire       wgt_act_req_ready_o,
    input  wire [5:0] act_wgt_req_slot_i,
    input  wire       act_wgt_req_bank_i,
    input  wire [1:0] act_wgt_req_tag_i,
    output wire       wgt_act_shadow_ready_o,
    input  wire       act_wgt_pass_start_i,

    output wire                   wgt_arr_sh_valid_o,
    output wire [  $clog2(N)-1:0] wgt_arr_sh_row_o,
    output wire [        8*N-1:0] wgt_arr_sh_data_o,
    output wire [8+$clog2(N)-1:0] wgt_arr_sh_filt_o,
    output wire [            1:0] wgt_arr_sh_tag_o,

    input  wire                 rck_wgt_rd_valid_i,
    output wire                 wgt_rck_rd_ready_o,
    input  wire [          5:0] rck_wgt_rd_slot_i,
    input  wire [$clog2(N)-1:0] rck_wgt_rd_row_i,
    output wire                 wgt_rck_rd_data_valid_o,
    output wire [      8*N-1:0] wgt_rck_rd_data_o,

    output wire wgt_acc_fault_valid_o,
    output wire wgt_acc_fault_bank_o
);

  `include "mnt_params.vh"

  // landing buffer holds two full bursts, split over two arrays that stay within the flop limit
  localparam integer LAND_DEPTH = 2 * AXI_LEN_MAX;
  localparam integer LAND_HALF = LAND_DEPTH / 2;
  localparam integer LAND_AW = $clog2(LAND_DEPTH);
  localparam integer LAND_PTR_W = LAND_AW + 1;
  localparam integer BURST_W = $clog2(AXI_LEN_MAX) + 1;
  localparam integer BEATS_W = PASS_W + LOG_N;
  localparam integer OFFSET_W = KG_W + PASS_W;

  // stores
  localparam integer BANK_DEPTH = SLOTS * N / 2;
  localparam integer BANK_AW = SLOT_W + LOG_N - 1;
  localparam integer FSTORE_DEPTH = SLOTS * N;
  localparam integer FSTORE_W = 2 * FILT_W;

  // shadow timing, one cycle from start to the first read and two from a read to the port
  localparam integer SH_READ_LAT = 2;
  localparam integer SH_LEAD = SH_READ_LAT + 1;
  localparam integer GUARD_LOAD = ARR_SWAP_GUARD - SH_LEAD - 1;
  localparam integer GUARD_W = $clog2(GUARD_LOAD + 1);
  localparam integer READY_ROW = SH_READ_LAT + ARR_SH_LAT;

  localparam [1:0] LOAD_IDLE = 2'd0;
  localparam [1:0] LOAD_MUL = 2'd1;
  localparam [1:0] LOAD_ADDR = 2'd2;
  localparam [1:0] LOAD_RUN = 2'd3;

  localparam [LAND_PTR_W-1:0] LAND_FULL = LAND_DEPTH[LAND_PTR_W-1:0];
  localparam [BURST_W-1:0] BURST_MAX = AXI_LEN_MAX[BURST_W-1:0];
  localparam [LOG_N-1:0] LAST_ROW = N[LOG_N-1:0] - 1'b1;
  localparam [LOG_N-1:0] SH_READY_ROW = READY_ROW[LOG_N-1:0];
  localparam [GUARD_W-1:0] GUARD_START = GUARD_LOAD[GUARD_W-1:0];

  // load command
  reg [1:0] load_state_q;
  reg [KG_W-1:0] load_kgroup_q;
  reg [PASS_W-1:0] load_passes_q;
  reg [OFFSET_W-1:0] load_offset_q;
  reg load_err_q;
  reg load_done_q;
  reg load_open_q;
  wire pos_fault;
  wire commit_ok;
  wire req_ok;

  // dma requests
  reg [ADDR_W-1:0] req_addr_q;
  reg [BEATS_W-1:0] req_left_q;
  reg [LAND_PTR_W-1:0] resv_q;
  reg [LAND_PTR_W-1:0] pend_beats_q;

  // landing buffer
  reg [LAND_PTR_W-1:0] land_wr_q;
  reg [LAND_PTR_W-1:0] feed_ptr_q;
  reg [LAND_PTR_W-1:0] commit_ptr_q;
  reg land_odd_s1;
  wire [WORD_W-1:0] land_even_rdata;
  wire [WORD_W-1:0] land_odd_rdata;
  wire [WORD_W-1:0] land_rdata = land_odd_s1 ? land_odd_rdata : land_even_rdata;

  // builder pipeline
  reg beat_v_s1;
  reg beat_v_s2;
  reg beat_v_s3;
  reg [WORD_W-1:0] beat_s2;
  reg [WORD_W-1:0] beat_s3;
  reg retry_q;
  wire [FILT_W-1:0] tree_sum;
  wire [FILT_W-1:0] chain_sum;

  // commit position
  reg [SLOT_W-1:0] commit_slot_q;
  reg [LOG_N-1:0] commit_row_q;
  reg [BEATS_W-1:0] commit_left_q;

  // pass handshake
  reg req_pend_q;
  reg [SLOT_W-1:0] req_slot_q;
  reg req_bank_q;
  reg [1:0] req_tag_q;
  reg armed_q;
  reg shadow_ready_q;
  reg [GUARD_W-1:0] guard_q;

  // shadow reads
  reg sh_rd_active_q;
  reg [LOG_N-1:0] sh_rd_row_q;
  reg [SLOT_W-1:0] sh_rd_slot_q;
  reg sh_rd_bank_q;
  reg [1:0] sh_rd_tag_q;
  reg sh_v_s1;
  reg [LOG_N-1:0] sh_row_s1;
  reg sh_bank_s1;
  reg [1:0] sh_tag_s1;

  // shadow port
  reg sh_valid_q;
  reg [LOG_N-1:0] sh_row_q;
  reg [WORD_W-1:0] sh_data_q;
  reg [FILT_W-1:0] sh_filt_a_q;
  reg [FILT_W-1:0] sh_filt_b_q;
  reg [1:0] sh_tag_q;
  reg sh_bank_q;

  // row checker reads
  reg rck_v_s1;
  reg rck_odd_s1;
  reg rck_valid_q;
  reg [WORD_W-1:0] rck_data_q;

  // store ports
  wire [WORD_W-1:0] even_rdata;
  wire [WORD_W-1:0] odd_rdata;
  wire [FSTORE_W-1:0] filt_rdata;
  wire rowchk_busy;
  wire rowchk_fault;
  wire rowchk_fault_bank;

  // load command and dma requests
  wire load_accept = cmd_wgt_load_valid_i && wgt_cmd_load_ready_o;
  wire [BURST_W-1:0] req_beats = (req_left_q >= {{(BEATS_W - BURST_W) {1'b0}}, BURST_MAX}) ?
      BURST_MAX : req_left_q[BURST_W-1:0];
  wire [LAND_PTR_W-1:0] land_free = LAND_FULL - resv_q;
  wire req_room = {{(LAND_PTR_W - BURST_W) {1'b0}}, req_beats} <= land_free;
  wire req_fire = wgt_dma_rd_valid_o && dma_wgt_rd_ready_i;
  wire beat_arrive = dma_wgt_rd_valid_i;
  wire land_we = beat_arrive && !cmd_abort_i;
  wire [ADDR_W-1:0] offset_bytes = {
    {(ADDR_W - OFFSET_W - 2 * LOG_N) {1'b0}}, load_offset_q, {(2 * LOG_N) {1'b0}}
  };
  wire [BEATS_W-1:0] load_beats = {load_passes_q, {LOG_N{1'b0}}};

  // a load that ended without its done keeps the next command out, because the command processor
  // would take the next load's done as its own
  assign wgt_cmd_load_ready_o = (load_state_q == LOAD_IDLE) &&
      (!load_open_q || wgt_cmd_load_done_o);

  wire req_want = (load_state_q == LOAD_RUN) && (req_left_q != {BEATS_W{1'b0}}) && req_room &&
      !cmd_abort_i;

  assign wgt_dma_rd_valid_o = req_want && req_ok;
  assign wgt_dma_rd_addr_o  = req_addr_q;
  assign wgt_dma_rd_len_o   = req_beats[3:0] - 4'd1;

  // builder pipeline and commit
  wire commit;
  wire filt_match = (tree_sum == chain_sum);
  // a beat whose builders disagree is summed once more, a second disagreement is stored as is
  // so that the read-time check reports it instead of the load hanging
  wire recompute = beat_v_s3 && !filt_match && !retry_q;
  wire advance = !beat_v_s3 || commit;
  wire feed = advance && (land_wr_q != feed_ptr_q) && !cmd_abort_i;

  // shadow load
  wire req_accept = act_wgt_req_valid_i && wgt_act_req_ready_o;
  wire pass_start = act_wgt_pass_start_i && shadow_ready_q;
  wire sh_start = req_pend_q && (guard_q == {GUARD_W{1'b0}}) && !sh_rd_active_q && !cmd_abort_i;

  assign wgt_act_req_ready_o = cmd_abort_i || (!req_pend_q && !armed_q);
  assign wgt_act_shadow_ready_o = shadow_ready_q;

  // port arbitration: shadow load, then row checker, then commit
  wire sh_odd = sh_rd_row_q[0];
  wire rck_odd = rck_wgt_rd_row_i[0];
  wire rck_clash = sh_rd_active_q && (sh_odd == rck_odd);
  wire rck_grant = rck_wgt_rd_valid_i && !rck_clash;
  wire commit_odd = commit_row_q[0];
  wire commit_free = !sh_rd_active_q && !(rck_grant && (rck_odd == commit_odd));

  assign wgt_rck_rd_ready_o = !rck_clash;
  assign commit = beat_v_s3 && (filt_match || retry_q) && commit_free && !cmd_abort_i &&
      (load_state_q == LOAD_RUN);

  wire even_sh = sh_rd_active_q && !sh_odd;
  wire odd_sh = sh_rd_active_q && sh_odd;
  wire even_rck = rck_grant && !rck_odd;
  wire odd_rck = rck_grant && rck_odd;
  wire commit_write = commit && commit_ok;
  wire even_commit = commit_write && !commit_odd;
  wire odd_commit = commit_write && commit_odd;

  wire [BANK_AW-1:0] sh_bank_addr = {sh_rd_slot_q, sh_rd_row_q[LOG_N-1:1]};
  wire [BANK_AW-1:0] rck_bank_addr = {rck_wgt_rd_slot_i, rck_wgt_rd_row_i[LOG_N-1:1]};
  wire [BANK_AW-1:0] commit_bank_addr = {commit_slot_q, commit_row_q[LOG_N-1:1]};

  wire [BANK_AW-1:0] even_addr = even_sh ? sh_bank_addr :
      even_rck ? rck_bank_addr : commit_bank_addr;
  wire [BANK_AW-1:0] odd_addr = odd_sh ? sh_bank_addr : odd_rck ? rck_bank_addr : commit_bank_addr;
  wire [WROW_W-1:0] filt_addr = sh_rd_active_q ? {sh_rd_slot_q, sh_rd_row_q} :
      {commit_slot_q, commit_row_q};

  // load state, which leaves idle only while a command is open
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_state_q <= LOAD_IDLE;
      load_err_q <= 1'b0;
      load_done_q <= 1'b0;
      load_open_q <= 1'b0;
      req_left_q <= {BEATS_W{1'b0}};
      commit_left_q <= {BEATS_W{1'b0}};
      commit_slot_q <= {SLOT_W{1'b0}};
      commit_row_q <= {LOG_N{1'b0}};
    end else begin
      load_done_q <= 1'b0;
      if (cmd_abort_i) begin
        load_state_q <= LOAD_IDLE;
        load_open_q <= 1'b0;
        req_left_q <= {BEATS_W{1'b0}};
        commit_left_q <= {BEATS_W{1'b0}};
      end else if (!load_open_q && (load_state_q != LOAD_IDLE)) begin
        load_state_q <= LOAD_IDLE;
      end else begin
        if (load_accept) begin
          load_open_q <= 1'b1;
        end else if (wgt_cmd_load_done_o) begin
          load_open_q <= 1'b0;
        end

        case (load_state_q)
          LOAD_IDLE: begin
            if (load_accept) begin
              load_state_q <= LOAD_MUL;
              load_err_q <= 1'b0;
              commit_slot_q <= cmd_wgt_load_slot_i;
              commit_row_q <= {LOG_N{1'b0}};
            end
          end
          LOAD_MUL: begin
            load_state_q <= LOAD_ADDR;
          end
          LOAD_ADDR: begin
            load_state_q <= LOAD_RUN;
            req_left_q <= load_beats;
            commit_left_q <= load_beats;
          end
          default: begin
            if (req_fire) begin
              req_left_q <= req_left_q - {{(BEATS_W - BURST_W) {1'b0}}, req_beats};
            end
            if (commit) begin
              commit_left_q <= commit_left_q - 1'b1;
              commit_row_q  <= commit_row_q + 1'b1;
              if (commit_row_q == LAST_ROW) begin
                commit_slot_q <= commit_slot_q + 1'b1;
              end
              if (commit_left_q == {{(BEATS_W - 1) {1'b0}}, 1'b1}) begin
                load_state_q <= LOAD_IDLE;
                // a load with a bus error never reports done, the layer aborts instead
                load_done_q  <= !load_err_q;
              end
            end
          end
        endcase
        if ((beat_arrive && dma_rd_err_i) || pos_fault) begin
          load_err_q <= 1'b1;
        end
      end
    end
  end

  // kgroup times passes, then the blob address
  always @(posedge clk_i) begin
    if (load_accept) begin
      load_kgroup_q <= cmd_wgt_load_kgroup_i;
      load_passes_q <= cmd_cfg_passes_i;
    end
    if (load_state_q == LOAD_MUL) begin
      load_offset_q <= {{PASS_W{1'b0}}, load_kgroup_q} * {{KG_W{1'b0}}, load_passes_q};
    end
    if (load_state_q == LOAD_ADDR) begin
      req_addr_q <= cmd_cfg_wgt_base_i + offset_bytes;
    end else if (req_fire) begin
      req_addr_q <= req_addr_q + {{(ADDR_W - BURST_W - BEAT_SHIFT) {1'b0}}, req_beats,
                                  {BEAT_SHIFT{1'b0}}};
    end
  end

  // landing buffer accounting
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resv_q <= {LAND_PTR_W{1'b0}};
      pend_beats_q <= {LAND_PTR_W{1'b0}};
      land_wr_q <= {LAND_PTR_W{1'b0}};
      feed_ptr_q <= {LAND_PTR_W{1'b0}};
      commit_ptr_q <= {LAND_PTR_W{1'b0}};
      beat_v_s1 <= 1'b0;
      beat_v_s2 <= 1'b0;
      beat_v_s3 <= 1'b0;
      retry_q <= 1'b0;
    end else begin
      if (cmd_abort_i) begin
        // requests the dma had not issued are never answered, and the dma's own idle covers
        // the bursts still on the bus, so nothing owed is counted and late beats are dropped
        pend_beats_q <= {LAND_PTR_W{1'b0}};
        resv_q <= {LAND_PTR_W{1'b0}};
        land_wr_q <= {LAND_PTR_W{1'b0}};
        feed_ptr_q <= {LAND_PTR_W{1'b0}};
        commit_ptr_q <= {LAND_PTR_W{1'b0}};
        beat_v_s1 <= 1'b0;
        beat_v_s2 <= 1'b0;
        beat_v_s3 <= 1'b0;
        retry_q <= 1'b0;
      end else begin
        pend_beats_q <= pend_beats_q + (req_fire ? {{(LAND_PTR_W - BURST_W) {1'b0}}, req_beats} :
            {LAND_PTR_W{1'b0}}) - {{(LAND_PTR_W - 1) {1'b0}}, beat_arrive};
        resv_q <= resv_q + (req_fire ? {{(LAND_PTR_W - BURST_W) {1'b0}}, req_beats} :
            {LAND_PTR_W{1'b0}}) - {{(LAND_PTR_W - 1) {1'b0}}, commit};
        if (land_we) begin
          land_wr_q <= land_wr_q + 1'b1;
        end
        if (commit) begin
          commit_ptr_q <= commit_ptr_q + 1'b1;
        end

        // rewind to the held beat and send it through the builders again
        if (recompute) begin
          feed_ptr_q <= commit_ptr_q;
          beat_v_s1 <= 1'b0;
          beat_v_s2 <= 1'b0;
          beat_v_s3 <= 1'b0;
          retry_q <= 1'b1;
        end else begin
          if (feed) begin
            feed_ptr_q <= feed_ptr_q + 1'b1;
          end
          if (advance) begin
            beat_v_s1 <= feed;
            beat_v_s2 <= beat_v_s1;
            beat_v_s3 <= beat_v_s2;
          end
          if (commit) begin
            retry_q <= 1'b0;
          end
        end
      end
    end
  end

  always @(posedge clk_i) begin
    if (advance) begin
      beat_s2 <= land_rdata;
      beat_s3 <= beat_s2;
    end
  end

  always @(posedge clk_i) begin
    if (feed) begin
      land_odd_s1 <= feed_ptr_q[0];
    end
  end

  mnt_ram_1r1w #(
      .WIDTH(WORD_W),
      .DEPTH(LAND_HALF)
  ) u_land_even (
      .clk_i  (clk_i),
      .we_i   (land_we && !land_wr_q[0]),
      .waddr_i(land_wr_q[LAND_AW-1:1]),
      .wdata_i(dma_rd_data_i),
      .re_i   (feed && !feed_ptr_q[0]),
      .raddr_i(feed_ptr_q[LAND_AW-1:1]),
      .rdata_o(land_even_rdata)
  );

  mnt_ram_1r1w #(
      .WIDTH(WORD_W),
      .DEPTH(LAND_HALF)
  ) u_land_odd (
      .clk_i  (clk_i),
      .we_i   (land_we && land_wr_q[0]),
      .waddr_i(land_wr_q[LAND_AW-1:1]),
      .wdata_i(dma_rd_data_i),
      .re_i   (feed && feed_ptr_q[0]),
      .raddr_i(feed_ptr_q[LAND_AW-1:1]),
      .rdata_o(land_odd_rdata)
  );

  // both builders see the beat in the same cycle and present their sums two cycles later
  mnt_wgt_filt_tree #(
      .N(N)
  ) u_filt_tree (
      .clk_i (clk_i),
      .en_i  (advance),
      .data_i(land_rdata),
      .sum_o (tree_sum)
  );

  mnt_wgt_filt_chain #(
      .N(N)
  ) u_filt_chain (
      .clk_i (clk_i),
      .en_i  (advance),
      .data_i(land_rdata),
      .sum_o (chain_sum)
  );

  // pass handshake and shadow reads
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_pend_q <= 1'b0;
      armed_q <= 1'b0;
      shadow_ready_q <= 1'b0;
      guard_q <= {GUARD_W{1'b0}};
      sh_rd_active_q <= 1'b0;
      sh_rd_row_q <= {LOG_N{1'b0}};
    end else if (cmd_abort_i) begin
      req_pend_q <= 1'b0;
      armed_q <= 1'b0;
      shadow_ready_q <= 1'b0;
      guard_q <= {GUARD_W{1'b0}};
      sh_rd_active_q <= 1'b0;
      sh_rd_row_q <= {LOG_N{1'b0}};
    end else if (cmd_layer_start_i) begin
      req_pend_q <= req_accept;
      armed_q <= 1'b0;
      shadow_ready_q <= 1'b0;
      guard_q <= {GUARD_W{1'b0}};
      sh_rd_active_q <= 1'b0;
      sh_rd_row_q <= {LOG_N{1'b0}};
    end else begin
      if (req_accept) begin
        req_pend_q <= 1'b1;
      end else if (sh_start) begin
        req_pend_q <= 1'b0;
      end

      if (sh_start) begin
        armed_q <= 1'b1;
        sh_rd_active_q <= 1'b1;
        sh_rd_row_q <= {LOG_N{1'b0}};
      end else if (sh_rd_active_q) begin
        sh_rd_row_q <= sh_rd_row_q + 1'b1;
        if (sh_rd_row_q == LAST_ROW) begin
          sh_rd_active_q <= 1'b0;
        end
      end

      // the next row 0 waits until every cell of row 0 has swapped
      if (pass_start) begin
        armed_q <= 1'b0;
        shadow_ready_q <= 1'b0;
        guard_q <= GUARD_START;
      end else begin
        if (sh_rd_active_q && (sh_rd_row_q == SH_READY_ROW)) begin
          shadow_ready_q <= 1'b1;
        end
        if (guard_q != {GUARD_W{1'b0}}) begin
          guard_q <= guard_q - 1'b1;
        end
      end
    end
  end

  always @(posedge clk_i) begin
    if (req_accept) begin
      req_slot_q <= act_wgt_req_slot_i;
      req_bank_q <= act_wgt_req_bank_i;
      req_tag_q  <= act_wgt_req_tag_i;
    end
    if (sh_start) begin
      sh_rd_slot_q <= req_slot_q;
      sh_rd_bank_q <= req_bank_q;
      sh_rd_tag_q  <= req_tag_q;
    end
  end

  // read data and port registers
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sh_v_s1 <= 1'b0;
      sh_valid_q <= 1'b0;
      rck_v_s1 <= 1'b0;
      rck_valid_q <= 1'b0;
    end else begin
      sh_v_s1 <= sh_rd_active_q && !cmd_abort_i;
      sh_valid_q <= sh_v_s1 && !cmd_abort_i;
      rck_v_s1 <= rck_grant;
      rck_valid_q <= rck_v_s1;
    end
  end

  always @(posedge clk_i) begin
    if (sh_rd_active_q) begin
      sh_row_s1  <= sh_rd_row_q;
      sh_bank_s1 <= sh_rd_bank_q;
      sh_tag_s1  <= sh_rd_tag_q;
    end
    if (sh_v_s1) begin
      sh_row_q <= sh_row_s1;
      sh_data_q <= sh_row_s1[0] ? odd_rdata : even_rdata;
      sh_filt_a_q <= filt_rdata[FILT_W-1:0];
      sh_filt_b_q <= filt_rdata[FSTORE_W-1:FILT_W];
      sh_tag_q <= sh_tag_s1;
      sh_bank_q <= sh_bank_s1;
    end
    if (rck_grant) begin
      rck_odd_s1 <= rck_odd;
    end
  end

  // zero between reads, which the row checker's lanes rely on to keep their value
  always @(posedge clk_i) begin
    if (rck_v_s1) begin
      rck_data_q <= rck_odd_s1 ? odd_rdata : even_rdata;
    end else begin
      rck_data_q <= {WORD_W{1'b0}};
    end
  end

  assign wgt_arr_sh_valid_o = sh_valid_q;
  assign wgt_arr_sh_row_o = sh_row_q;
  assign wgt_arr_sh_data_o = sh_data_q;
  assign wgt_arr_sh_filt_o = sh_filt_a_q;
  assign wgt_arr_sh_tag_o = sh_tag_q;
  assign wgt_rck_rd_data_valid_o = rck_valid_q;
  assign wgt_rck_rd_data_o = rck_data_q;

  // weight store, checksum filter store and read-time check
  mnt_ram_sp #(
      .WIDTH(WORD_W),
      .DEPTH(BANK_DEPTH)
  ) u_store_even (
      .clk_i  (clk_i),
      .en_i   (even_sh || even_rck || even_commit),
      .we_i   (even_commit),
      .addr_i (even_addr),
      .wdata_i(beat_s3),
      .rdata_o(even_rdata)
  );

  mnt_ram_sp #(
      .WIDTH(WORD_W),
      .DEPTH(BANK_DEPTH)
  ) u_store_odd (
      .clk_i  (clk_i),
      .en_i   (odd_sh || odd_rck || odd_commit),
      .we_i   (odd_commit),
      .addr_i (odd_addr),
      .wdata_i(beat_s3),
      .rdata_o(odd_rdata)
  );

  mnt_ram_sp #(
      .WIDTH(FSTORE_W),
      .DEPTH(FSTORE_DEPTH)
  ) u_filt_store (
      .clk_i  (clk_i),
      .en_i   (sh_rd_active_q || commit_write),
      .we_i   (commit_write),
      .addr_i (filt_addr),
      .wdata_i({chain_sum, tree_sum}),
      .rdata_o(filt_rdata)
  );

  // request address, commit position and landing counts
  mnt_wgt_poschk #(
      .N(N)
  ) u_poschk (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (load_accept),
      .kgroup_i     (cmd_wgt_load_kgroup_i),
      .first_slot_i (cmd_wgt_load_slot_i),
      .passes_i     (cmd_cfg_passes_i),
      .addr_load_i  (load_state_q == LOAD_ADDR),
      .base_i       (cmd_cfg_wgt_base_i),
      .req_run_i    (load_state_q == LOAD_RUN),
      .req_want_i   (req_want),
      .req_addr_i   (req_addr_q),
      .req_left_i   (req_left_q),
      .req_beats_i  (req_beats),
      .commit_i     (commit),
      .commit_slot_i(commit_slot_q),
      .commit_row_i (commit_row_q),
      .commit_left_i(commit_left_q[LOG_N+SLOT_W-1:0]),
      .land_resv_i  (resv_q),
      .land_pend_i  (pend_beats_q),
      .land_wr_i    (land_wr_q),
      .land_feed_i  (feed_ptr_q),
      .land_commit_i(commit_ptr_q),
      .pipe_valid_i ({beat_v_s3, beat_v_s2, beat_v_s1}),
      .feed_odd_i   (land_odd_s1),
      .req_ok_o     (req_ok),
      .commit_ok_o  (commit_ok),
      .fault_o      (pos_fault)
  );

  mnt_wgt_rowchk #(
      .N(N)
  ) u_rowchk (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (sh_valid_q),
      .data_i       (sh_data_q),
      .filt_a_i     (sh_filt_a_q),
      .filt_b_i     (sh_filt_b_q),
      .bank_i       (sh_bank_q),
      .fault_valid_o(rowchk_fault),
      .fault_bank_o (rowchk_fault_bank),
      .busy_o       (rowchk_busy)
  );

  // checker faults, one bank a cycle. A position fault belongs to both banks, because the
  // tiles of either may read a slot that a misplaced commit reached, so the second bank waits a
  // cycle. A row check fault alone goes out in its own cycle.
  reg [1:0] fault_pend_q;
  reg fault_last_q;

  wire [1:0] rowchk_hot = {rowchk_fault && rowchk_fault_bank, rowchk_fault && !rowchk_fault_bank};
  wire [1:0] fault_flag = fault_pend_q | rowchk_hot | {2{pos_fault}};
  wire fault_pick = fault_flag[1] && (!fault_flag[0] || !fault_last_q);
  wire [1:0] fault_pick_hot = (|fault_flag) ? {fault_pick, !fault_pick} : 2'b00;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_pend_q <= 2'b00;
      fault_last_q <= 1'b0;
    end else if (cmd_abort_i) begin
      fault_pend_q <= 2'b00;
    end else begin
      fault_pend_q <= fault_flag & ~fault_pick_hot;
      if (|fault_flag) begin
        fault_last_q <= fault_pick;
      end
    end
  end

  assign wgt_acc_fault_valid_o = |fault_flag;
  assign wgt_acc_fault_bank_o = fault_pick;

  // a position fault of the last beat arrives together with the done
  assign wgt_cmd_load_done_o = load_done_q && load_open_q && (load_state_q == LOAD_IDLE) &&
      !pos_fault;
  assign wgt_idle_o = (load_state_q == LOAD_IDLE) && (pend_beats_q == {LAND_PTR_W{1'b0}}) &&
      !load_open_q && !load_done_q && !req_pend_q && !armed_q && !sh_rd_active_q && !sh_v_s1 && !sh_valid_q &&
      !rck_v_s1 && !rck_valid_q && !rowchk_busy && (fault_pend_q == 2'b00);

endmodule

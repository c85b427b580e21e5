module mnt_act #(
    parameter integer N = 32
) (
    clk_i,
    rst_ni,
    cmd_cfg_r_i,
    cmd_cfg_stride2_i,
    cmd_cfg_pad_top_i,
    cmd_cfg_pad_left_i,
    cmd_cfg_c_i,
    cmd_cfg_cg_i,
    cmd_cfg_passes_i,
    cmd_cfg_h_in_i,
    cmd_cfg_w_in_i,
    cmd_cfg_h_out_i,
    cmd_cfg_w_out_i,
    cmd_cfg_in_base_i,
    cmd_cfg_in_plane_i,
    cmd_cfg_in_row_i,
    cmd_layer_start_i,
    cmd_abort_i,
    act_idle_o,
    act_dma_rd_valid_o,
    dma_act_rd_ready_i,
    act_dma_rd_addr_o,
    act_dma_rd_len_o,
    dma_act_rd_valid_i,
    dma_rd_data_i,
    dma_rd_last_i,
    dma_rd_err_i,
    cmd_act_job_valid_i,
    act_cmd_job_ready_o,
    cmd_act_job_kgroup_i,
    cmd_act_job_slot_i,
    cmd_act_job_oy_i,
    cmd_act_job_ox_i,
    cmd_act_job_pixels_i,
    cmd_act_job_bank_i,
    cmd_act_job_retry_i,
    act_cmd_tile_fed_o,
    act_cmd_tile_fed_bank_o,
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
    act_rck_valid_o,
    rck_act_ready_i,
    act_rck_sums_o,
    act_rck_slot_o,
    act_rck_bank_o,
    act_rck_first_o,
    act_rck_last_o,
    acc_act_syn_done_i
);

  /* verilator lint_off UNUSEDPARAM */
  // shared size list, not every entry is used here
  `include "mnt_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer A = SP_ADDR_W;
  localparam integer XY_W = (DIM_W + 2 > SP_ADDR_W) ? DIM_W + 2 : SP_ADDR_W;
  localparam integer BANK_W = SP_ADDR_W - 3;
  // landing buffer of two banks, each the size of one single-port macro
  localparam integer LAND_DEPTH = (N >= 32) ? 512 : 256;
  localparam integer DRAIN = (N - 1) + ARR_OUT_LAT + N + 8;
  localparam integer DRAIN_W = $clog2(DRAIN + 1);
  localparam [DRAIN_W-1:0] DRAIN_CYCLES = DRAIN[DRAIN_W-1:0];

  input wire clk_i;
  input wire rst_ni;
  input wire [2:0] cmd_cfg_r_i;
  input wire cmd_cfg_stride2_i;
  input wire [2:0] cmd_cfg_pad_top_i;
  input wire [2:0] cmd_cfg_pad_left_i;
  /* verilator lint_off UNUSEDSIGNAL */
  // only C mod N is needed, the group count arrives separately
  input wire [CH_W-1:0] cmd_cfg_c_i;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [CG_W-1:0] cmd_cfg_cg_i;
  input wire [PASS_W-1:0] cmd_cfg_passes_i;
  input wire [DIM_W-1:0] cmd_cfg_h_in_i;
  input wire [DIM_W-1:0] cmd_cfg_w_in_i;
  /* verilator lint_off UNUSEDSIGNAL */
  // the job carries the pixel count, so the output height is not needed
  input wire [DIM_W-1:0] cmd_cfg_h_out_i;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [DIM_W-1:0] cmd_cfg_w_out_i;
  input wire [ADDR_W-1:0] cmd_cfg_in_base_i;
  input wire [ADDR_W-1:0] cmd_cfg_in_plane_i;
  input wire [ADDR_W-1:0] cmd_cfg_in_row_i;
  input wire cmd_layer_start_i;
  input wire cmd_abort_i;
  output wire act_idle_o;
  output wire act_dma_rd_valid_o;
  input wire dma_act_rd_ready_i;
  output wire [ADDR_W-1:0] act_dma_rd_addr_o;
  output wire [3:0] act_dma_rd_len_o;
  input wire dma_act_rd_valid_i;
  input wire [WORD_W-1:0] dma_rd_data_i;
  /* verilator lint_off UNUSEDSIGNAL */
  // beats are counted, and a read error ends the layer through the command processor
  input wire dma_rd_last_i;
  input wire dma_rd_err_i;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire cmd_act_job_valid_i;
  output wire act_cmd_job_ready_o;
  /* verilator lint_off UNUSEDSIGNAL */
  // the slot already selects the k-group, and a retry runs like any other job
  input wire [KG_W-1:0] cmd_act_job_kgroup_i;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [SLOT_W-1:0] cmd_act_job_slot_i;
  input wire [DIM_W-1:0] cmd_act_job_oy_i;
  input wire [DIM_W-1:0] cmd_act_job_ox_i;
  input wire [PIX_CNT_W-1:0] cmd_act_job_pixels_i;
  input wire cmd_act_job_bank_i;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire cmd_act_job_retry_i;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire act_cmd_tile_fed_o;
  output wire act_cmd_tile_fed_bank_o;
  output wire act_wgt_req_valid_o;
  input wire wgt_act_req_ready_i;
  output wire [SLOT_W-1:0] act_wgt_req_slot_o;
  output wire act_wgt_req_bank_o;
  output wire [1:0] act_wgt_req_tag_o;
  input wire wgt_act_shadow_ready_i;
  output wire act_wgt_pass_start_o;
  output wire [WORD_W-1:0] act_arr_data_o;
  output wire act_arr_valid_o;
  output wire act_arr_pass_first_o;
  output wire act_arr_tile_first_o;
  output wire act_arr_tile_last_o;
  output wire act_arr_bank_o;
  output wire [PIX_W-1:0] act_arr_pixel_o;
  output wire [1:0] act_arr_tag_o;
  output wire act_arr_isum_valid_o;
  output wire [ISUM_TOTAL_W-1:0] act_arr_isum_o;
  output wire act_rck_valid_o;
  input wire rck_act_ready_i;
  output wire [N*ISUM_W-1:0] act_rck_sums_o;
  output wire [SLOT_W-1:0] act_rck_slot_o;
  output wire act_rck_bank_o;
  output wire act_rck_first_o;
  output wire act_rck_last_o;
  input wire acc_act_syn_done_i;

  // layer constants
  wire cfg_ready;
  wire [A-1:0] cfg_plane;
  wire [A-1:0] cfg_w_in;
  wire [A-1:0] cfg_w_step;
  wire [A-1:0] cfg_pad_rows;
  wire [2:0] cfg_reach;
  wire [DIM_W-1:0] cfg_w_out_m1;
  wire cfg_w_out_one;
  wire [N-1:0] cfg_keep;

  mnt_act_cfg #(
      .N(N)
  ) u_cfg (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cmd_layer_start_i(cmd_layer_start_i),
      .cmd_cfg_r_i      (cmd_cfg_r_i),
      .cmd_cfg_stride2_i(cmd_cfg_stride2_i),
      .cmd_cfg_pad_top_i(cmd_cfg_pad_top_i),
      .cmd_cfg_c_low_i  (cmd_cfg_c_i[LOG_N-1:0]),
      .cmd_cfg_h_in_i   (cmd_cfg_h_in_i),
      .cmd_cfg_w_in_i   (cmd_cfg_w_in_i),
      .cmd_cfg_w_out_i  (cmd_cfg_w_out_i),
      .cfg_ready_o      (cfg_ready),
      .cfg_plane_o      (cfg_plane),
      .cfg_w_in_o       (cfg_w_in),
      .cfg_w_step_o     (cfg_w_step),
      .cfg_pad_rows_o   (cfg_pad_rows),
      .cfg_reach_o      (cfg_reach),
      .cfg_w_out_m1_o   (cfg_w_out_m1),
      .cfg_w_out_one_o  (cfg_w_out_one),
      .cfg_keep_o       (cfg_keep)
  );

  // input load
  wire load_wr_valid;
  wire [A-1:0] load_wr_addr;
  wire [WORD_W-1:0] load_wr_data;
  wire sp_wr_go;
  wire [DIM_W-1:0] load_rows;
  wire load_busy;

  mnt_act_load #(
      .N         (N),
      .LAND_DEPTH(LAND_DEPTH)
  ) u_load (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cmd_layer_start_i (cmd_layer_start_i),
      .cmd_abort_i       (cmd_abort_i),
      .cmd_cfg_cg_i      (cmd_cfg_cg_i),
      .cmd_cfg_h_in_i    (cmd_cfg_h_in_i),
      .cmd_cfg_w_in_i    (cmd_cfg_w_in_i),
      .cmd_cfg_in_base_i (cmd_cfg_in_base_i),
      .cmd_cfg_in_plane_i(cmd_cfg_in_plane_i),
      .cmd_cfg_in_row_i  (cmd_cfg_in_row_i),
      .cfg_ready_i       (cfg_ready),
      .cfg_plane_i       (cfg_plane),
      .cfg_w_in_i        (cfg_w_in),
      .act_dma_rd_valid_o(act_dma_rd_valid_o),
      .dma_act_rd_ready_i(dma_act_rd_ready_i),
      .act_dma_rd_addr_o (act_dma_rd_addr_o),
      .act_dma_rd_len_o  (act_dma_rd_len_o),
      .dma_act_rd_valid_i(dma_act_rd_valid_i),
      .dma_rd_data_i     (dma_rd_data_i),
      .load_wr_valid_o   (load_wr_valid),
      .load_wr_addr_o    (load_wr_addr),
      .load_wr_data_o    (load_wr_data),
      .sp_wr_go_i        (sp_wr_go),
      .load_rows_o       (load_rows),
      .load_busy_o       (load_busy)
  );

  // tile job preparation
  wire job_valid;
  wire seq_job_take;
  wire [A-1:0] job_addr;
  wire [A-1:0] job_dwrap;
  wire [XY_W-1:0] job_ix;
  wire [XY_W-1:0] job_iy;
  wire [DIM_W-1:0] job_rem;
  wire job_wrap;
  wire [PIX_W-1:0] job_pixm1;
  wire job_one;
  wire [PIX_CNT_W-1:0] job_gap;
  wire job_long;
  wire [DIM_W-1:0] job_need;
  wire [SLOT_W-1:0] job_slot;
  wire job_bank;
  wire job_busy;

  mnt_act_job #(
      .N(N)
  ) u_job (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .cmd_layer_start_i   (cmd_layer_start_i),
      .cmd_abort_i         (cmd_abort_i),
      .cmd_cfg_stride2_i   (cmd_cfg_stride2_i),
      .cmd_cfg_pad_top_i   (cmd_cfg_pad_top_i),
      .cmd_cfg_pad_left_i  (cmd_cfg_pad_left_i),
      .cmd_cfg_h_in_i      (cmd_cfg_h_in_i),
      .cmd_cfg_w_out_i     (cmd_cfg_w_out_i),
      .cfg_ready_i         (cfg_ready),
      .cfg_w_in_i          (cfg_w_in),
      .cfg_w_step_i        (cfg_w_step),
      .cfg_pad_rows_i      (cfg_pad_rows),
      .cfg_reach_i         (cfg_reach),
      .cfg_w_out_m1_i      (cfg_w_out_m1),
      .cmd_act_job_valid_i (cmd_act_job_valid_i),
      .act_cmd_job_ready_o (act_cmd_job_ready_o),
      .cmd_act_job_slot_i  (cmd_act_job_slot_i),
      .cmd_act_job_oy_i    (cmd_act_job_oy_i),
      .cmd_act_job_ox_i    (cmd_act_job_ox_i),
      .cmd_act_job_pixels_i(cmd_act_job_pixels_i),
      .cmd_act_job_bank_i  (cmd_act_job_bank_i),
      .job_valid_o         (job_valid),
      .seq_job_take_i      (seq_job_take),
      .job_addr_o          (job_addr),
      .job_dwrap_o         (job_dwrap),
      .job_ix_o            (job_ix),
      .job_iy_o            (job_iy),
      .job_rem_o           (job_rem),
      .job_wrap_o          (job_wrap),
      .job_pixm1_o         (job_pixm1),
      .job_one_o           (job_one),
      .job_gap_o           (job_gap),
      .job_long_o          (job_long),
      .job_need_o          (job_need),
      .job_slot_o          (job_slot),
      .job_bank_o          (job_bank),
      .job_busy_o          (job_busy)
  );

  // pass sequence and start gates
  wire walk_pass_start;
  wire isum_free;
  wire seq_go;
  wire [A-1:0] seq_addr;
  wire [A-1:0] seq_dwrap;
  wire [XY_W-1:0] seq_ix;
  wire [XY_W-1:0] seq_iy;
  wire [XY_W-1:0] seq_ixw;
  wire [DIM_W-1:0] seq_rem;
  wire seq_wrap;
  wire [PIX_W-1:0] seq_pixm1;
  wire seq_one;
  wire seq_tile_first;
  wire seq_tile_last;
  wire seq_cg_last;
  wire [SLOT_W-1:0] seq_slot;
  wire seq_bank;
  wire [1:0] seq_tag;
  wire seq_busy;

  mnt_act_seq #(
      .N(N)
  ) u_seq (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .cmd_layer_start_i     (cmd_layer_start_i),
      .cmd_abort_i           (cmd_abort_i),
      .cmd_cfg_r_i           (cmd_cfg_r_i),
      .cmd_cfg_pad_left_i    (cmd_cfg_pad_left_i),
      .cmd_cfg_cg_i          (cmd_cfg_cg_i),
      .cmd_cfg_passes_i      (cmd_cfg_passes_i),
      .cfg_plane_i           (cfg_plane),
      .cfg_w_in_i            (cfg_w_in),
      .load_rows_i           (load_rows),
      .job_valid_i           (job_valid),
      .seq_job_take_o        (seq_job_take),
      .job_addr_i            (job_addr),
      .job_dwrap_i           (job_dwrap),
      .job_ix_i              (job_ix),
      .job_iy_i              (job_iy),
      .job_rem_i             (job_rem),
      .job_wrap_i            (job_wrap),
      .job_pixm1_i           (job_pixm1),
      .job_one_i             (job_one),
      .job_gap_i             (job_gap),
      .job_long_i            (job_long),
      .job_need_i            (job_need),
      .job_slot_i            (job_slot),
      .job_bank_i            (job_bank),
      .act_wgt_req_valid_o   (act_wgt_req_valid_o),
      .wgt_act_req_ready_i   (wgt_act_req_ready_i),
      .act_wgt_req_slot_o    (act_wgt_req_slot_o),
      .act_wgt_req_bank_o    (act_wgt_req_bank_o),
      .act_wgt_req_tag_o     (act_wgt_req_tag_o),
      .wgt_act_shadow_ready_i(wgt_act_shadow_ready_i),
      .walk_pass_start_i     (walk_pass_start),
      .acc_act_syn_done_i    (acc_act_syn_done_i),
      .isum_free_i           (isum_free),
      .seq_go_o              (seq_go),
      .seq_addr_o            (seq_addr),
      .seq_dwrap_o           (seq_dwrap),
      .seq_ix_o              (seq_ix),
      .seq_iy_o              (seq_iy),
      .seq_ixw_o             (seq_ixw),
      .seq_rem_o             (seq_rem),
      .seq_wrap_o            (seq_wrap),
      .seq_pixm1_o           (seq_pixm1),
      .seq_one_o             (seq_one),
      .seq_tile_first_o      (seq_tile_first),
      .seq_tile_last_o       (seq_tile_last),
      .seq_cg_last_o         (seq_cg_last),
      .seq_slot_o            (seq_slot),
      .seq_bank_o            (seq_bank),
      .seq_tag_o             (seq_tag),
      .seq_busy_o            (seq_busy)
  );

  // pixel walk and sideband
  wire [SP_BANKS-1:0] walk_rd_en;
  wire [BANK_W-1:0] walk_rd_addr;
  wire walk_cg_last;
  wire walk_valid;
  wire walk_pass_first;
  wire walk_pass_last;
  wire walk_tile_first;
  wire walk_tile_last;
  wire walk_bank;
  wire [PIX_W-1:0] walk_pixel;
  wire [1:0] walk_tag;
  wire [SLOT_W-1:0] walk_slot;
  wire walk_busy;

  mnt_act_walk #(
      .N(N)
  ) u_walk (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cmd_layer_start_i(cmd_layer_start_i),
      .cmd_cfg_stride2_i(cmd_cfg_stride2_i),
      .cmd_cfg_h_in_i   (cmd_cfg_h_in_i),
      .cmd_cfg_w_in_i   (cmd_cfg_w_in_i),
      .cfg_w_step_i     (cfg_w_step),
      .cfg_w_out_m1_i   (cfg_w_out_m1),
      .cfg_w_out_one_i  (cfg_w_out_one),
      .seq_go_i         (seq_go),
      .seq_addr_i       (seq_addr),
      .seq_dwrap_i      (seq_dwrap),
      .seq_ix_i         (seq_ix),
      .seq_iy_i         (seq_iy),
      .seq_ixw_i        (seq_ixw),
      .seq_rem_i        (seq_rem),
      .seq_wrap_i       (seq_wrap),
      .seq_pixm1_i      (seq_pixm1),
      .seq_one_i        (seq_one),
      .seq_tile_first_i (seq_tile_first),
      .seq_tile_last_i  (seq_tile_last),
      .seq_cg_last_i    (seq_cg_last),
      .seq_slot_i       (seq_slot),
      .seq_bank_i       (seq_bank),
      .seq_tag_i        (seq_tag),
      .walk_rd_en_o     (walk_rd_en),
      .walk_rd_addr_o   (walk_rd_addr),
      .walk_cg_last_o   (walk_cg_last),
      .walk_valid_o     (walk_valid),
      .walk_pass_first_o(walk_pass_first),
      .walk_pass_last_o (walk_pass_last),
      .walk_tile_first_o(walk_tile_first),
      .walk_tile_last_o (walk_tile_last),
      .walk_bank_o      (walk_bank),
      .walk_pixel_o     (walk_pixel),
      .walk_tag_o       (walk_tag),
      .walk_slot_o      (walk_slot),
      .walk_busy_o      (walk_busy)
  );

  assign walk_pass_start = walk_valid && walk_pass_first;

  // scratchpad
  wire [WORD_W-1:0] sp_word;

  mnt_act_sp #(
      .N(N)
  ) u_sp (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .walk_rd_en_i   (walk_rd_en),
      .walk_rd_addr_i (walk_rd_addr),
      .walk_cg_last_i (walk_cg_last),
      .cfg_keep_i     (cfg_keep),
      .load_wr_valid_i(load_wr_valid),
      .load_wr_addr_i (load_wr_addr),
      .load_wr_data_i (load_wr_data),
      .sp_wr_go_o     (sp_wr_go),
      .sp_word_o      (sp_word)
  );

  // skew into the array rows
  mnt_act_skew #(
      .N(N)
  ) u_skew (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .sp_word_i     (sp_word),
      .act_arr_data_o(act_arr_data_o)
  );

  assign act_wgt_pass_start_o    = walk_pass_start;
  assign act_arr_valid_o         = walk_valid;
  assign act_arr_pass_first_o    = walk_pass_first;
  assign act_arr_tile_first_o    = walk_tile_first;
  assign act_arr_tile_last_o     = walk_tile_last;
  assign act_arr_bank_o          = walk_bank;
  assign act_arr_pixel_o         = walk_pixel;
  assign act_arr_tag_o           = walk_tag;

  // last pixel of a tile's last pass, arms the command processor's tile bound
  assign act_cmd_tile_fed_o      = walk_valid && walk_pass_last && walk_tile_last;
  assign act_cmd_tile_fed_bank_o = walk_bank;

  // row sums from the skewed bytes, pass totals from the word before the skew
  mnt_act_isum #(
      .N(N)
  ) u_isum (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .cmd_abort_i         (cmd_abort_i),
      .sp_word_i           (sp_word),
      .act_arr_data_i      (act_arr_data_o),
      .walk_valid_i        (walk_valid),
      .walk_pass_first_i   (walk_pass_first),
      .walk_pass_last_i    (walk_pass_last),
      .walk_buf_i          (walk_tag[0]),
      .walk_slot_i         (walk_slot),
      .walk_bank_i         (walk_bank),
      .walk_tile_first_i   (walk_tile_first),
      .walk_tile_last_i    (walk_tile_last),
      .act_arr_isum_valid_o(act_arr_isum_valid_o),
      .act_arr_isum_o      (act_arr_isum_o),
      .act_rck_valid_o     (act_rck_valid_o),
      .rck_act_ready_i     (rck_act_ready_i),
      .act_rck_sums_o      (act_rck_sums_o),
      .act_rck_slot_o      (act_rck_slot_o),
      .act_rck_bank_o      (act_rck_bank_o),
      .act_rck_first_o     (act_rck_first_o),
      .act_rck_last_o      (act_rck_last_o),
      .isum_free_o         (isum_free)
  );

  // idle once the last byte has had time to leave the array
  reg [DRAIN_W-1:0] drain_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_q <= {DRAIN_W{1'b0}};
    end else if (walk_valid) begin
      drain_q <= DRAIN_CYCLES;
    end else if (drain_q != {DRAIN_W{1'b0}}) begin
      drain_q <= drain_q - {{(DRAIN_W - 1) {1'b0}}, 1'b1};
    end
  end

  assign act_idle_o = !load_busy && !job_busy && !seq_busy && !walk_busy &&
      (drain_q == {DRAIN_W{1'b0}});

endmodule

module mnt_cmd (
    clk_i,
    rst_ni,
    apb_psel_i,
    apb_penable_i,
    apb_pwrite_i,
    apb_paddr_i,
    apb_pwdata_i,
    apb_prdata_o,
    apb_pready_o,
    apb_pslverr_o,
    irq_o,
    fault_o,
    cmd_cfg_r_o,
    cmd_cfg_stride2_o,
    cmd_cfg_pad_top_o,
    cmd_cfg_pad_left_o,
    cmd_cfg_relu_o,
    cmd_cfg_raw_o,
    cmd_cfg_c_o,
    cmd_cfg_k_o,
    cmd_cfg_cg_o,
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
    cmd_layer_start_o,
    cmd_abort_o,
    dma_idle_i,
    act_idle_i,
    wgt_idle_i,
    rck_idle_i,
    acc_idle_i,
    out_idle_i,
    cmd_dma_rd_valid_o,
    dma_cmd_rd_ready_i,
    cmd_dma_rd_addr_o,
    cmd_dma_rd_len_o,
    dma_cmd_rd_valid_i,
    dma_rd_data_i,
    dma_rd_last_i,
    dma_rd_err_i,
    dma_cmd_err_valid_i,
    dma_cmd_err_code_i,
    dma_cmd_err_client_i,
    dma_cmd_err_addr_i,
    dma_cmd_wd_reg_bad_i,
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
    act_cmd_tile_fed_i,
    act_cmd_tile_fed_bank_i,
    arr_acc_end_valid_i,
    arr_acc_end_bank_i,
    act_wgt_pass_start_i,
    axi_arvalid_i,
    axi_rvalid_i,
    axi_awvalid_i,
    axi_wvalid_i,
    axi_bvalid_i,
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
    out_cmd_drain_fault_src_i,
    cmd_arr_bank_feed_o
);

  parameter integer N = 32;

  // shared sizes and codes, only some are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "mnt_params.vh"
  `include "mnt_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer DESC_ADDR_W = ADDR_W - 6;
  localparam integer QUO_W = PIX_W + 1;
  localparam integer TILE_W = KG_W + LAYER_PIX_W - PIX_W + LAYER_TILE_W + 2 * DIM_W + PIX_CNT_W;

  input wire clk_i;
  input wire rst_ni;

  input wire apb_psel_i;
  input wire apb_penable_i;
  input wire apb_pwrite_i;
  input wire [11:0] apb_paddr_i;
  input wire [31:0] apb_pwdata_i;
  output wire [31:0] apb_prdata_o;
  output wire apb_pready_o;
  output wire apb_pslverr_o;

  output wire irq_o;
  output wire fault_o;

  // the log takes the layer from the same register as LAYER_STATUS, and this copy is read only
  // by the parity check and the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [DCFG_LAYER_W-1:0] cfg_layer;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire [2:0] cmd_cfg_r_o;
  output wire cmd_cfg_stride2_o;
  output wire [DCFG_PAD_W-1:0] cmd_cfg_pad_top_o;
  output wire [DCFG_PAD_W-1:0] cmd_cfg_pad_left_o;
  output wire cmd_cfg_relu_o;
  output wire cmd_cfg_raw_o;
  output wire [CH_W-1:0] cmd_cfg_c_o;
  output wire [CH_W-1:0] cmd_cfg_k_o;
  output wire [CG_W-1:0] cmd_cfg_cg_o;
  wire [KG_W-1:0] cfg_kg;
  output wire [PASS_W-1:0] cmd_cfg_passes_o;
  output wire [DIM_W-1:0] cmd_cfg_h_in_o;
  output wire [DIM_W-1:0] cmd_cfg_w_in_o;
  output wire [DIM_W-1:0] cmd_cfg_h_out_o;
  output wire [DIM_W-1:0] cmd_cfg_w_out_o;
  output wire [ADDR_W-1:0] cmd_cfg_in_base_o;
  output wire [ADDR_W-1:0] cmd_cfg_in_plane_o;
  output wire [ADDR_W-1:0] cmd_cfg_in_row_o;
  output wire [ADDR_W-1:0] cmd_cfg_wgt_base_o;
  output wire [ADDR_W-1:0] cmd_cfg_param_base_o;
  output wire [ADDR_W-1:0] cmd_cfg_out_base_o;
  output wire [ADDR_W-1:0] cmd_cfg_out_plane_o;
  output wire [ADDR_W-1:0] cmd_cfg_out_row_o;
  output wire cmd_layer_start_o;
  output wire cmd_abort_o;

  input wire dma_idle_i;
  input wire act_idle_i;
  input wire wgt_idle_i;
  input wire rck_idle_i;
  input wire acc_idle_i;
  input wire out_idle_i;

  output wire cmd_dma_rd_valid_o;
  input wire dma_cmd_rd_ready_i;
  output wire [ADDR_W-1:0] cmd_dma_rd_addr_o;
  output wire [3:0] cmd_dma_rd_len_o;
  input wire dma_cmd_rd_valid_i;
  input wire [WORD_W-1:0] dma_rd_data_i;
  input wire dma_rd_last_i;
  input wire dma_rd_err_i;

  input wire dma_cmd_err_valid_i;
  input wire [LSTAT_CODE_W-1:0] dma_cmd_err_code_i;
  input wire [CLIENT_W-1:0] dma_cmd_err_client_i;
  input wire [ADDR_W-1:0] dma_cmd_err_addr_i;
  input wire dma_cmd_wd_reg_bad_i;

  output wire cmd_wgt_load_valid_o;
  input wire wgt_cmd_load_ready_i;
  output wire [KG_W-1:0] cmd_wgt_load_kgroup_o;
  output wire [SLOT_W-1:0] cmd_wgt_load_slot_o;
  input wire wgt_cmd_load_done_i;

  output wire cmd_out_param_valid_o;
  input wire out_cmd_param_ready_i;
  output wire [KG_W-1:0] cmd_out_param_kgroup_o;
  input wire out_cmd_param_done_i;

  output wire cmd_act_job_valid_o;
  input wire act_cmd_job_ready_i;
  output wire [KG_W-1:0] cmd_act_job_kgroup_o;
  output wire [SLOT_W-1:0] cmd_act_job_slot_o;
  output wire [DIM_W-1:0] cmd_act_job_oy_o;
  output wire [DIM_W-1:0] cmd_act_job_ox_o;
  output wire [PIX_CNT_W-1:0] cmd_act_job_pixels_o;
  output wire cmd_act_job_bank_o;
  output wire cmd_act_job_retry_o;
  input wire act_cmd_tile_fed_i;
  input wire act_cmd_tile_fed_bank_i;
  input wire arr_acc_end_valid_i;
  input wire arr_acc_end_bank_i;
  input wire act_wgt_pass_start_i;

  input wire axi_arvalid_i;
  input wire axi_rvalid_i;
  input wire axi_awvalid_i;
  input wire axi_wvalid_i;
  input wire axi_bvalid_i;

  input wire acc_cmd_vrd_valid_i;
  output wire cmd_acc_vrd_ready_o;
  input wire acc_cmd_vrd_bank_i;
  input wire [VRD_W-1:0] acc_cmd_vrd_kind_i;
  input wire [LOG_N-1:0] acc_cmd_vrd_lane_i;
  input wire [PIX_W-1:0] acc_cmd_vrd_pixel_i;
  input wire [ACC_W-1:0] acc_cmd_vrd_syndrome_i;

  output wire cmd_out_drain_valid_o;
  input wire out_cmd_drain_ready_i;
  output wire cmd_out_drain_bank_o;
  output wire [KG_W-1:0] cmd_out_drain_kgroup_o;
  output wire [DIM_W-1:0] cmd_out_drain_oy_o;
  output wire [DIM_W-1:0] cmd_out_drain_ox_o;
  output wire [PIX_CNT_W-1:0] cmd_out_drain_pixels_o;
  input wire out_cmd_bank_free_i;
  input wire out_cmd_bank_free_bank_i;
  input wire out_cmd_written_i;
  input wire [KG_W-1:0] out_cmd_written_kgroup_i;
  input wire out_cmd_drain_fault_i;
  input wire [PIX_W-1:0] out_cmd_drain_fault_pixel_i;
  input wire [1:0] out_cmd_drain_fault_src_i;
  output wire [1:0] cmd_arr_bank_feed_o;

  // queue
  wire queue_push;
  wire [DESC_ADDR_W-1:0] queue_push_addr;
  wire queue_pop;
  wire queue_flush;
  wire [DESC_ADDR_W-1:0] queue_head_addr;
  wire [STATUS_QLEVEL_W-1:0] queue_level;
  wire queue_full;
  wire queue_empty;

  // layer control
  wire fetch_start;
  wire fetch;
  wire reject;
  wire [DCFG_LAYER_W-1:0] layer_id;
  wire abort_req;
  wire layer_end;

  // derived sizes for the tile loop
  wire slot_split;
  wire [TILE_IDX_W-1:0] tiles_last;
  wire [PIX_CNT_W-1:0] last_pixels;
  wire [QUO_W-1:0] step_rows;
  wire [DIM_W-1:0] step_cols;

  // scheduler reports
  wire sched_done;
  wire sched_quiet;
  wire sched_fail;
  wire sched_corrected;
  wire sched_retried;

  // tile issue and the bank table
  wire sched_run;
  wire issue;
  wire issue_bank;
  wire issue_retry;
  wire [TILE_W-1:0] issue_entry;
  wire [1:0] bank_free;
  wire bank_idle;
  wire retry_valid;
  wire retry_pending;
  wire retry_push;
  wire [TILE_W-1:0] retry_entry;
  wire issue_done;

  // progress bounds
  wire vrd_take = acc_cmd_vrd_valid_i && cmd_acc_vrd_ready_o;
  wire bus_busy = axi_arvalid_i || axi_rvalid_i || axi_awvalid_i || axi_wvalid_i || axi_bvalid_i ||
      !dma_idle_i;
  wire [1:0] tile_armed;
  wire last_issue;
  wire [1:0] tile_pass;
  wire stall_pass;
  wire check_fault;
  wire cfg_fault;
  // a dma request that failed its parity ends the layer as a record check
  wire dma_check = dma_cmd_err_valid_i && (dma_cmd_err_code_i == CODE_REQ_CHECK);

  // error log
  wire log_push;
  wire [DCFG_LAYER_W-1:0] log_push_layer;
  wire [CH_W-1:0] log_push_channel;
  wire [LAYER_TILE_W-1:0] log_push_tile;
  wire log_push_retry;
  wire [VRD_W-1:0] log_push_kind;
  wire [LAYER_PIX_W-1:0] log_push_pixel;
  wire [ACC_W-1:0] log_push_syndrome;
  wire log_pop;
  wire [LOG_LEVEL_W-1:0] log_level;
  wire log_drop;
  wire [DCFG_LAYER_W-1:0] log_head_layer;
  wire [CH_W-1:0] log_head_channel;
  wire [LAYER_TILE_W-1:0] log_head_tile;
  wire log_head_retry;
  wire [VRD_W-1:0] log_head_kind;
  wire [LAYER_PIX_W-1:0] log_head_pixel;
  wire [ACC_W-1:0] log_head_syndrome;

  mnt_cmd_csr #(
      .N(N)
  ) u_csr (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .apb_psel_i          (apb_psel_i),
      .apb_penable_i       (apb_penable_i),
      .apb_pwrite_i        (apb_pwrite_i),
      .apb_paddr_i         (apb_paddr_i),
      .apb_pwdata_i        (apb_pwdata_i),
      .apb_prdata_o        (apb_prdata_o),
      .apb_pready_o        (apb_pready_o),
      .apb_pslverr_o       (apb_pslverr_o),
      .irq_o               (irq_o),
      .fault_o             (fault_o),
      .queue_push_o        (queue_push),
      .queue_push_addr_o   (queue_push_addr),
      .queue_pop_o         (queue_pop),
      .queue_flush_o       (queue_flush),
      .queue_level_i       (queue_level),
      .queue_full_i        (queue_full),
      .queue_empty_i       (queue_empty),
      .fetch_start_o       (fetch_start),
      .fetch_i             (fetch),
      .reject_i            (reject),
      .layer_id_i          (layer_id),
      .sched_done_i        (sched_done),
      .sched_quiet_i       (sched_quiet),
      .sched_fail_i        (sched_fail),
      .sched_corrected_i   (sched_corrected),
      .sched_retried_i     (sched_retried),
      .log_pop_o           (log_pop),
      .log_level_i         (log_level),
      .log_drop_i          (log_drop),
      .log_layer_i         (log_head_layer),
      .log_channel_i       (log_head_channel),
      .log_tile_i          (log_head_tile),
      .log_retry_i         (log_head_retry),
      .log_kind_i          (log_head_kind),
      .log_pixel_i         (log_head_pixel),
      .log_syndrome_i      (log_head_syndrome),
      .dma_idle_i          (dma_idle_i),
      .act_idle_i          (act_idle_i),
      .wgt_idle_i          (wgt_idle_i),
      .rck_idle_i          (rck_idle_i),
      .acc_idle_i          (acc_idle_i),
      .out_idle_i          (out_idle_i),
      .dma_cmd_err_valid_i (dma_cmd_err_valid_i),
      .dma_cmd_err_code_i  (dma_cmd_err_code_i),
      .dma_cmd_err_client_i(dma_cmd_err_client_i),
      .dma_cmd_err_addr_i  (dma_cmd_err_addr_i),
      .dma_cmd_wd_reg_bad_i(dma_cmd_wd_reg_bad_i),
      .abort_req_o         (abort_req),
      .abort_o             (cmd_abort_o),
      .end_o               (layer_end)
  );

  mnt_cmd_queue #(
      .N(N)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (queue_push),
      .push_addr_i(queue_push_addr),
      .pop_i      (queue_pop),
      .flush_i    (queue_flush),
      .head_addr_o(queue_head_addr),
      .level_o    (queue_level),
      .full_o     (queue_full),
      .empty_o    (queue_empty)
  );

  mnt_cmd_desc #(
      .N(N)
  ) u_desc (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .start_i             (fetch_start),
      .start_addr_i        (queue_head_addr),
      .abort_req_i         (abort_req),
      .abort_i             (cmd_abort_o),
      .end_i               (layer_end),
      .cmd_dma_rd_valid_o  (cmd_dma_rd_valid_o),
      .dma_cmd_rd_ready_i  (dma_cmd_rd_ready_i),
      .cmd_dma_rd_addr_o   (cmd_dma_rd_addr_o),
      .cmd_dma_rd_len_o    (cmd_dma_rd_len_o),
      .dma_cmd_rd_valid_i  (dma_cmd_rd_valid_i),
      .dma_rd_data_i       (dma_rd_data_i),
      .dma_rd_last_i       (dma_rd_last_i),
      .dma_rd_err_i        (dma_rd_err_i),
      .fetch_o             (fetch),
      .reject_o            (reject),
      .layer_id_o          (layer_id),
      .cmd_cfg_layer_o     (cfg_layer),
      .cmd_cfg_r_o         (cmd_cfg_r_o),
      .cmd_cfg_stride2_o   (cmd_cfg_stride2_o),
      .cmd_cfg_pad_top_o   (cmd_cfg_pad_top_o),
      .cmd_cfg_pad_left_o  (cmd_cfg_pad_left_o),
      .cmd_cfg_relu_o      (cmd_cfg_relu_o),
      .cmd_cfg_raw_o       (cmd_cfg_raw_o),
      .cmd_cfg_c_o         (cmd_cfg_c_o),
      .cmd_cfg_k_o         (cmd_cfg_k_o),
      .cmd_cfg_cg_o        (cmd_cfg_cg_o),
      .cmd_cfg_kg_o        (cfg_kg),
      .cmd_cfg_passes_o    (cmd_cfg_passes_o),
      .cmd_cfg_h_in_o      (cmd_cfg_h_in_o),
      .cmd_cfg_w_in_o      (cmd_cfg_w_in_o),
      .cmd_cfg_h_out_o     (cmd_cfg_h_out_o),
      .cmd_cfg_w_out_o     (cmd_cfg_w_out_o),
      .cmd_cfg_in_base_o   (cmd_cfg_in_base_o),
      .cmd_cfg_in_plane_o  (cmd_cfg_in_plane_o),
      .cmd_cfg_in_row_o    (cmd_cfg_in_row_o),
      .cmd_cfg_wgt_base_o  (cmd_cfg_wgt_base_o),
      .cmd_cfg_param_base_o(cmd_cfg_param_base_o),
      .cmd_cfg_out_base_o  (cmd_cfg_out_base_o),
      .cmd_cfg_out_plane_o (cmd_cfg_out_plane_o),
      .cmd_cfg_out_row_o   (cmd_cfg_out_row_o),
      .cmd_layer_start_o   (cmd_layer_start_o),
      .slot_split_o        (slot_split),
      .tiles_last_o        (tiles_last),
      .last_pixels_o       (last_pixels),
      .step_rows_o         (step_rows),
      .step_cols_o         (step_cols),
      .cfg_fault_o         (cfg_fault)
  );

  mnt_cmd_sched #(
      .N(N)
  ) u_sched (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .layer_start_i           (cmd_layer_start_o),
      .abort_i                 (cmd_abort_o),
      .end_i                   (layer_end),
      .cfg_raw_i               (cmd_cfg_raw_o),
      .cfg_kg_i                (cfg_kg),
      .cfg_w_out_i             (cmd_cfg_w_out_o),
      .slot_split_i            (slot_split),
      .tiles_last_i            (tiles_last),
      .last_pixels_i           (last_pixels),
      .step_rows_i             (step_rows),
      .step_cols_i             (step_cols),
      .cmd_wgt_load_valid_o    (cmd_wgt_load_valid_o),
      .wgt_cmd_load_ready_i    (wgt_cmd_load_ready_i),
      .cmd_wgt_load_kgroup_o   (cmd_wgt_load_kgroup_o),
      .cmd_wgt_load_slot_o     (cmd_wgt_load_slot_o),
      .wgt_cmd_load_done_i     (wgt_cmd_load_done_i),
      .cmd_out_param_valid_o   (cmd_out_param_valid_o),
      .out_cmd_param_ready_i   (out_cmd_param_ready_i),
      .cmd_out_param_kgroup_o  (cmd_out_param_kgroup_o),
      .out_cmd_param_done_i    (out_cmd_param_done_i),
      .cmd_act_job_valid_o     (cmd_act_job_valid_o),
      .act_cmd_job_ready_i     (act_cmd_job_ready_i),
      .cmd_act_job_kgroup_o    (cmd_act_job_kgroup_o),
      .cmd_act_job_slot_o      (cmd_act_job_slot_o),
      .cmd_act_job_oy_o        (cmd_act_job_oy_o),
      .cmd_act_job_ox_o        (cmd_act_job_ox_o),
      .cmd_act_job_pixels_o    (cmd_act_job_pixels_o),
      .cmd_act_job_bank_o      (cmd_act_job_bank_o),
      .cmd_act_job_retry_o     (cmd_act_job_retry_o),
      .out_cmd_written_i       (out_cmd_written_i),
      .out_cmd_written_kgroup_i(out_cmd_written_kgroup_i),
      .bank_free_i             (bank_free),
      .retry_valid_i           (retry_valid),
      .retry_pending_i         (retry_pending),
      .retry_push_i            (retry_push),
      .retry_entry_i           (retry_entry),
      .run_o                   (sched_run),
      .issue_o                 (issue),
      .issue_bank_o            (issue_bank),
      .issue_retry_o           (issue_retry),
      .issue_entry_o           (issue_entry),
      .done_o                  (issue_done),
      .retried_o               (sched_retried),
      .check_fault_o           (check_fault)
  );

  mnt_cmd_bank #(
      .N(N)
  ) u_bank (
      .clk_i                      (clk_i),
      .rst_ni                     (rst_ni),
      .layer_start_i              (cmd_layer_start_o),
      .abort_i                    (cmd_abort_o),
      .end_i                      (layer_end),
      .run_i                      (sched_run),
      .cfg_layer_i                (layer_id),
      .issue_i                    (issue),
      .issue_bank_i               (issue_bank),
      .issue_retry_i              (issue_retry),
      .issue_entry_i              (issue_entry),
      .acc_cmd_vrd_valid_i        (acc_cmd_vrd_valid_i),
      .cmd_acc_vrd_ready_o        (cmd_acc_vrd_ready_o),
      .acc_cmd_vrd_bank_i         (acc_cmd_vrd_bank_i),
      .acc_cmd_vrd_kind_i         (acc_cmd_vrd_kind_i),
      .acc_cmd_vrd_lane_i         (acc_cmd_vrd_lane_i),
      .acc_cmd_vrd_pixel_i        (acc_cmd_vrd_pixel_i),
      .acc_cmd_vrd_syndrome_i     (acc_cmd_vrd_syndrome_i),
      .cmd_out_drain_valid_o      (cmd_out_drain_valid_o),
      .out_cmd_drain_ready_i      (out_cmd_drain_ready_i),
      .cmd_out_drain_bank_o       (cmd_out_drain_bank_o),
      .cmd_out_drain_kgroup_o     (cmd_out_drain_kgroup_o),
      .cmd_out_drain_oy_o         (cmd_out_drain_oy_o),
      .cmd_out_drain_ox_o         (cmd_out_drain_ox_o),
      .cmd_out_drain_pixels_o     (cmd_out_drain_pixels_o),
      .out_cmd_bank_free_i        (out_cmd_bank_free_i),
      .out_cmd_bank_free_bank_i   (out_cmd_bank_free_bank_i),
      .out_cmd_written_i          (out_cmd_written_i),
      .out_cmd_drain_fault_i      (out_cmd_drain_fault_i),
      .out_cmd_drain_fault_pixel_i(out_cmd_drain_fault_pixel_i),
      .out_cmd_drain_fault_src_i  (out_cmd_drain_fault_src_i),
      .tile_armed_i               (tile_armed),
      .tile_pass_i                (tile_pass),
      .stall_pass_i               (stall_pass),
      .check_fault_i              (check_fault || cfg_fault || dma_check),
      .bank_free_o                (bank_free),
      .bank_feed_o                (cmd_arr_bank_feed_o),
      .last_issue_o               (last_issue),
      .retry_valid_o              (retry_valid),
      .retry_pending_o            (retry_pending),
      .retry_push_o               (retry_push),
      .retry_entry_o              (retry_entry),
      .idle_o                     (bank_idle),
      .quiet_o                    (sched_quiet),
      .fail_o                     (sched_fail),
      .corrected_o                (sched_corrected),
      .log_push_o                 (log_push),
      .log_layer_o                (log_push_layer),
      .log_channel_o              (log_push_channel),
      .log_tile_o                 (log_push_tile),
      .log_retry_o                (log_push_retry),
      .log_kind_o                 (log_push_kind),
      .log_pixel_o                (log_push_pixel),
      .log_syndrome_o             (log_push_syndrome)
  );

  // the layer is done only once no tile is left in the bank table
  assign sched_done = issue_done && bank_idle;

  mnt_cmd_bound #(
      .N(N)
  ) u_bound (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .busy_start_i           (queue_pop),
      .layer_start_i          (cmd_layer_start_o),
      .end_i                  (layer_end),
      .abort_i                (cmd_abort_o),
      .act_cmd_tile_fed_i     (act_cmd_tile_fed_i),
      .act_cmd_tile_fed_bank_i(act_cmd_tile_fed_bank_i),
      .arr_acc_end_valid_i    (arr_acc_end_valid_i),
      .arr_acc_end_bank_i     (arr_acc_end_bank_i),
      .bank_feed_i            (cmd_arr_bank_feed_o),
      .last_issue_i           (last_issue),
      .vrd_take_i             (vrd_take),
      .vrd_bank_i             (acc_cmd_vrd_bank_i),
      .pass_start_i           (act_wgt_pass_start_i),
      .bus_busy_i             (bus_busy),
      .tile_armed_o           (tile_armed),
      .tile_pass_o            (tile_pass),
      .stall_pass_o           (stall_pass)
  );

  mnt_cmd_errlog #(
      .N(N)
  ) u_errlog (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .push_i         (log_push),
      .push_layer_i   (log_push_layer),
      .push_channel_i (log_push_channel),
      .push_tile_i    (log_push_tile),
      .push_retry_i   (log_push_retry),
      .push_kind_i    (log_push_kind),
      .push_pixel_i   (log_push_pixel),
      .push_syndrome_i(log_push_syndrome),
      .pop_i          (log_pop),
      .level_o        (log_level),
      .drop_o         (log_drop),
      .head_layer_o   (log_head_layer),
      .head_channel_o (log_head_channel),
      .head_tile_o    (log_head_tile),
      .head_retry_o   (log_head_retry),
      .head_kind_o    (log_head_kind),
      .head_pixel_o   (log_head_pixel),
      .head_syndrome_o(log_head_syndrome)
  );

endmodule

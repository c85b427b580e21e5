module mnt_top #(
    parameter integer N = 32
) (
    input wire clk_i,
    input wire rst_ni,

    input  wire        apb_psel_i,
    input  wire        apb_penable_i,
    input  wire        apb_pwrite_i,
    input  wire [11:0] apb_paddr_i,
    input  wire [31:0] apb_pwdata_i,
    output wire [31:0] apb_prdata_o,
    output wire        apb_pready_o,
    output wire        apb_pslverr_o,

    output wire [    3:0] axi_awid_o,
    output wire [   31:0] axi_awaddr_o,
    output wire [    7:0] axi_awlen_o,
    output wire [    2:0] axi_awsize_o,
    output wire [    1:0] axi_awburst_o,
    output wire           axi_awvalid_o,
    input  wire           axi_awready_i,
    output wire [8*N-1:0] axi_wdata_o,
    output wire [  N-1:0] axi_wstrb_o,
    output wire           axi_wlast_o,
    output wire           axi_wvalid_o,
    input  wire           axi_wready_i,
    input  wire [    3:0] axi_bid_i,
    input  wire [    1:0] axi_bresp_i,
    input  wire           axi_bvalid_i,
    output wire           axi_bready_o,
    output wire [    3:0] axi_arid_o,
    output wire [   31:0] axi_araddr_o,
    output wire [    7:0] axi_arlen_o,
    output wire [    2:0] axi_arsize_o,
    output wire [    1:0] axi_arburst_o,
    output wire           axi_arvalid_o,
    input  wire           axi_arready_i,
    input  wire [    3:0] axi_rid_i,
    input  wire [8*N-1:0] axi_rdata_i,
    input  wire [    1:0] axi_rresp_i,
    input  wire           axi_rlast_i,
    input  wire           axi_rvalid_i,
    output wire           axi_rready_o,

    output wire irq_o,
    output wire fault_o
);

  `include "mnt_params.vh"
  `include "mnt_regs.vh"

  wire rst_n;

  // layer configuration
  wire [2:0] cmd_cfg_r;
  wire cmd_cfg_stride2;
  wire [2:0] cmd_cfg_pad_top;
  wire [2:0] cmd_cfg_pad_left;
  wire cmd_cfg_relu;
  wire cmd_cfg_raw;
  wire [CH_W-1:0] cmd_cfg_c;
  wire [CH_W-1:0] cmd_cfg_k;
  wire [CG_W-1:0] cmd_cfg_cg;
  wire [PASS_W-1:0] cmd_cfg_passes;
  wire [DIM_W-1:0] cmd_cfg_h_in;
  wire [DIM_W-1:0] cmd_cfg_w_in;
  wire [DIM_W-1:0] cmd_cfg_h_out;
  wire [DIM_W-1:0] cmd_cfg_w_out;
  wire [ADDR_W-1:0] cmd_cfg_in_base;
  wire [ADDR_W-1:0] cmd_cfg_in_plane;
  wire [ADDR_W-1:0] cmd_cfg_in_row;
  wire [ADDR_W-1:0] cmd_cfg_wgt_base;
  wire [ADDR_W-1:0] cmd_cfg_param_base;
  wire [ADDR_W-1:0] cmd_cfg_out_base;
  wire [ADDR_W-1:0] cmd_cfg_out_plane;
  wire [ADDR_W-1:0] cmd_cfg_out_row;
  wire cmd_layer_start;
  wire cmd_abort;

  // idle reports
  wire dma_idle;
  wire act_idle;
  wire arr_idle;
  wire feed_idle;
  wire wgt_idle;
  wire rck_idle;
  wire acc_idle;
  wire out_idle;

  // dma read clients
  wire cmd_dma_rd_valid;
  wire dma_cmd_rd_ready;
  wire [ADDR_W-1:0] cmd_dma_rd_addr;
  wire [3:0] cmd_dma_rd_len;
  wire out_dma_rd_valid;
  wire dma_out_rd_ready;
  wire [ADDR_W-1:0] out_dma_rd_addr;
  wire [3:0] out_dma_rd_len;
  wire wgt_dma_rd_valid;
  wire dma_wgt_rd_ready;
  wire [ADDR_W-1:0] wgt_dma_rd_addr;
  wire [3:0] wgt_dma_rd_len;
  wire act_dma_rd_valid;
  wire dma_act_rd_ready;
  wire [ADDR_W-1:0] act_dma_rd_addr;
  wire [3:0] act_dma_rd_len;

  // dma read return
  wire dma_cmd_rd_valid;
  wire dma_out_rd_valid;
  wire dma_wgt_rd_valid;
  wire dma_act_rd_valid;
  wire [WORD_W-1:0] dma_rd_data;
  wire dma_rd_last;
  wire dma_rd_err;

  // dma write client
  wire out_dma_wr_valid;
  wire dma_out_wr_ready;
  wire [ADDR_W-1:0] out_dma_wr_addr;
  wire [3:0] out_dma_wr_len;
  wire out_dma_wr_par;
  wire out_dma_wd_valid;
  wire dma_out_wd_ready;
  wire [WORD_W-1:0] out_dma_wd_data;
  wire [STRB_W-1:0] out_dma_wd_strb;
  wire out_dma_wd_last;
  wire [N:0] out_dma_wd_code;
  wire dma_out_wd_in_bad;
  wire dma_out_wd_reg_bad;
  wire dma_out_wr_done;

  // dma errors
  wire dma_cmd_err_valid;
  wire [3:0] dma_cmd_err_code;
  wire [CLIENT_W-1:0] dma_cmd_err_client;
  wire [ADDR_W-1:0] dma_cmd_err_addr;
  wire dma_cmd_wd_reg_bad;

  // weight and parameter loads
  wire cmd_wgt_load_valid;
  wire wgt_cmd_load_ready;
  wire [KG_W-1:0] cmd_wgt_load_kgroup;
  wire [SLOT_W-1:0] cmd_wgt_load_slot;
  wire wgt_cmd_load_done;
  wire cmd_out_param_valid;
  wire out_cmd_param_ready;
  wire [KG_W-1:0] cmd_out_param_kgroup;
  wire out_cmd_param_done;

  // tile jobs
  wire cmd_act_job_valid;
  wire act_cmd_job_ready;
  wire [KG_W-1:0] cmd_act_job_kgroup;
  wire [SLOT_W-1:0] cmd_act_job_slot;
  wire [DIM_W-1:0] cmd_act_job_oy;
  wire [DIM_W-1:0] cmd_act_job_ox;
  wire [PIX_CNT_W-1:0] cmd_act_job_pixels;
  wire cmd_act_job_bank;
  wire cmd_act_job_retry;
  wire act_cmd_tile_fed;
  wire act_cmd_tile_fed_bank;

  // pass handshake between feeder and weight loader
  wire act_wgt_req_valid;
  wire wgt_act_req_ready;
  wire [SLOT_W-1:0] act_wgt_req_slot;
  wire act_wgt_req_bank;
  wire [1:0] act_wgt_req_tag;
  wire wgt_act_shadow_ready;
  wire act_wgt_pass_start;

  // activations into the array
  wire [WORD_W-1:0] act_arr_data;
  wire act_arr_valid;
  wire act_arr_pass_first;
  wire act_arr_tile_first;
  wire act_arr_tile_last;
  wire act_arr_bank;
  wire [PIX_W-1:0] act_arr_pixel;
  wire [1:0] act_arr_tag;
  wire act_arr_isum_valid;
  wire [ISUM_TOTAL_W-1:0] act_arr_isum;

  // input sums to the row checker
  wire act_rck_valid;
  wire rck_act_ready;
  wire [N*ISUM_W-1:0] act_rck_sums;
  wire [SLOT_W-1:0] act_rck_slot;
  wire act_rck_bank;
  wire act_rck_first;
  wire act_rck_last;

  // shadow weight rows
  wire wgt_arr_sh_valid;
  wire [LOG_N-1:0] wgt_arr_sh_row;
  wire [WORD_W-1:0] wgt_arr_sh_data;
  wire [FILT_W-1:0] wgt_arr_sh_filt;
  wire [1:0] wgt_arr_sh_tag;

  // row checker weight reads
  wire rck_wgt_rd_valid;
  wire wgt_rck_rd_ready;
  wire [SLOT_W-1:0] rck_wgt_rd_slot;
  wire [LOG_N-1:0] rck_wgt_rd_row;
  wire wgt_rck_rd_data_valid;
  wire [WORD_W-1:0] wgt_rck_rd_data;

  // array outputs
  wire [N*PSUM_W-1:0] arr_acc_psum;
  wire [CSUM_W-1:0] arr_acc_csum;
  wire arr_acc_valid;
  wire arr_acc_pass_first;
  wire arr_acc_tile_first;
  wire arr_acc_tile_last;
  wire arr_acc_bank;
  wire [PIX_W-1:0] arr_acc_pixel;
  wire arr_acc_end_valid;
  wire arr_acc_end_bank;
  wire arr_acc_ck_valid;
  wire arr_acc_ck_pass_first;
  wire arr_acc_ck_tile_first;
  wire arr_acc_ck_tile_last;
  wire arr_acc_ck_bank;
  wire [PIX_W-1:0] arr_acc_ck_pixel;

  // checker-fault flags
  wire arr_acc_fault_valid;
  wire arr_acc_fault_bank;
  wire [CHK_SRC_W-1:0] arr_acc_fault_src;
  wire wgt_acc_fault_valid;
  wire wgt_acc_fault_bank;

  // row reference
  wire rck_acc_valid;
  wire acc_rck_ready;
  wire [N*ACC_W-1:0] rck_acc_ref;
  wire rck_acc_bank;

  // verdicts
  wire acc_cmd_vrd_valid;
  wire cmd_acc_vrd_ready;
  wire acc_cmd_vrd_bank;
  wire [VRD_W-1:0] acc_cmd_vrd_kind;
  wire [LOG_N-1:0] acc_cmd_vrd_lane;
  wire [PIX_W-1:0] acc_cmd_vrd_pixel;
  wire [ACC_W-1:0] acc_cmd_vrd_syndrome;
  wire acc_act_syn_done;

  // drain
  wire cmd_out_drain_valid;
  wire out_cmd_drain_ready;
  wire cmd_out_drain_bank;
  wire [KG_W-1:0] cmd_out_drain_kgroup;
  wire [DIM_W-1:0] cmd_out_drain_oy;
  wire [DIM_W-1:0] cmd_out_drain_ox;
  wire [PIX_CNT_W-1:0] cmd_out_drain_pixels;
  wire out_acc_rd_en;
  wire out_acc_rd_bank;
  wire [PIX_W-1:0] out_acc_rd_pixel;
  wire [LANES*ACC_W-1:0] acc_out_rd_data;
  wire out_cmd_bank_free;
  wire out_cmd_bank_free_bank;
  wire out_cmd_written;
  wire [KG_W-1:0] out_cmd_written_kgroup;
  wire out_cmd_drain_fault;
  wire [PIX_W-1:0] out_cmd_drain_fault_pixel;
  wire [1:0] out_cmd_drain_fault_src;
  wire [1:0] cmd_arr_bank_feed;

  mnt_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  mnt_cmd #(
      .N(N)
  ) u_cmd (
      .clk_i                      (clk_i),
      .rst_ni                     (rst_n),
      .apb_psel_i                 (apb_psel_i),
      .apb_penable_i              (apb_penable_i),
      .apb_pwrite_i               (apb_pwrite_i),
      .apb_paddr_i                (apb_paddr_i),
      .apb_pwdata_i               (apb_pwdata_i),
      .apb_prdata_o               (apb_prdata_o),
      .apb_pready_o               (apb_pready_o),
      .apb_pslverr_o              (apb_pslverr_o),
      .irq_o                      (irq_o),
      .fault_o                    (fault_o),
      .cmd_cfg_r_o                (cmd_cfg_r),
      .cmd_cfg_stride2_o          (cmd_cfg_stride2),
      .cmd_cfg_pad_top_o          (cmd_cfg_pad_top),
      .cmd_cfg_pad_left_o         (cmd_cfg_pad_left),
      .cmd_cfg_relu_o             (cmd_cfg_relu),
      .cmd_cfg_raw_o              (cmd_cfg_raw),
      .cmd_cfg_c_o                (cmd_cfg_c),
      .cmd_cfg_k_o                (cmd_cfg_k),
      .cmd_cfg_cg_o               (cmd_cfg_cg),
      .cmd_cfg_passes_o           (cmd_cfg_passes),
      .cmd_cfg_h_in_o             (cmd_cfg_h_in),
      .cmd_cfg_w_in_o             (cmd_cfg_w_in),
      .cmd_cfg_h_out_o            (cmd_cfg_h_out),
      .cmd_cfg_w_out_o            (cmd_cfg_w_out),
      .cmd_cfg_in_base_o          (cmd_cfg_in_base),
      .cmd_cfg_in_plane_o         (cmd_cfg_in_plane),
      .cmd_cfg_in_row_o           (cmd_cfg_in_row),
      .cmd_cfg_wgt_base_o         (cmd_cfg_wgt_base),
      .cmd_cfg_param_base_o       (cmd_cfg_param_base),
      .cmd_cfg_out_base_o         (cmd_cfg_out_base),
      .cmd_cfg_out_plane_o        (cmd_cfg_out_plane),
      .cmd_cfg_out_row_o          (cmd_cfg_out_row),
      .cmd_layer_start_o          (cmd_layer_start),
      .cmd_abort_o                (cmd_abort),
      .dma_idle_i                 (dma_idle),
      .act_idle_i                 (feed_idle),
      .wgt_idle_i                 (wgt_idle),
      .rck_idle_i                 (rck_idle),
      .acc_idle_i                 (acc_idle),
      .out_idle_i                 (out_idle),
      .cmd_dma_rd_valid_o         (cmd_dma_rd_valid),
      .dma_cmd_rd_ready_i         (dma_cmd_rd_ready),
      .cmd_dma_rd_addr_o          (cmd_dma_rd_addr),
      .cmd_dma_rd_len_o           (cmd_dma_rd_len),
      .dma_cmd_rd_valid_i         (dma_cmd_rd_valid),
      .dma_rd_data_i              (dma_rd_data),
      .dma_rd_last_i              (dma_rd_last),
      .dma_rd_err_i               (dma_rd_err),
      .dma_cmd_err_valid_i        (dma_cmd_err_valid),
      .dma_cmd_err_code_i         (dma_cmd_err_code),
      .dma_cmd_err_client_i       (dma_cmd_err_client),
      .dma_cmd_err_addr_i         (dma_cmd_err_addr),
      .dma_cmd_wd_reg_bad_i       (dma_cmd_wd_reg_bad),
      .cmd_wgt_load_valid_o       (cmd_wgt_load_valid),
      .wgt_cmd_load_ready_i       (wgt_cmd_load_ready),
      .cmd_wgt_load_kgroup_o      (cmd_wgt_load_kgroup),
      .cmd_wgt_load_slot_o        (cmd_wgt_load_slot),
      .wgt_cmd_load_done_i        (wgt_cmd_load_done),
      .cmd_out_param_valid_o      (cmd_out_param_valid),
      .out_cmd_param_ready_i      (out_cmd_param_ready),
      .cmd_out_param_kgroup_o     (cmd_out_param_kgroup),
      .out_cmd_param_done_i       (out_cmd_param_done),
      .cmd_act_job_valid_o        (cmd_act_job_valid),
      .act_cmd_job_ready_i        (act_cmd_job_ready),
      .cmd_act_job_kgroup_o       (cmd_act_job_kgroup),
      .cmd_act_job_slot_o         (cmd_act_job_slot),
      .cmd_act_job_oy_o           (cmd_act_job_oy),
      .cmd_act_job_ox_o           (cmd_act_job_ox),
      .cmd_act_job_pixels_o       (cmd_act_job_pixels),
      .cmd_act_job_bank_o         (cmd_act_job_bank),
      .cmd_act_job_retry_o        (cmd_act_job_retry),
      .act_cmd_tile_fed_i         (act_cmd_tile_fed),
      .act_cmd_tile_fed_bank_i    (act_cmd_tile_fed_bank),
      .arr_acc_end_valid_i        (arr_acc_end_valid),
      .arr_acc_end_bank_i         (arr_acc_end_bank),
      .act_wgt_pass_start_i       (act_wgt_pass_start),
      .axi_arvalid_i              (axi_arvalid_o),
      .axi_rvalid_i               (axi_rvalid_i),
      .axi_awvalid_i              (axi_awvalid_o),
      .axi_wvalid_i               (axi_wvalid_o),
      .axi_bvalid_i               (axi_bvalid_i),
      .acc_cmd_vrd_valid_i        (acc_cmd_vrd_valid),
      .cmd_acc_vrd_ready_o        (cmd_acc_vrd_ready),
      .acc_cmd_vrd_bank_i         (acc_cmd_vrd_bank),
      .acc_cmd_vrd_kind_i         (acc_cmd_vrd_kind),
      .acc_cmd_vrd_lane_i         (acc_cmd_vrd_lane),
      .acc_cmd_vrd_pixel_i        (acc_cmd_vrd_pixel),
      .acc_cmd_vrd_syndrome_i     (acc_cmd_vrd_syndrome),
      .cmd_out_drain_valid_o      (cmd_out_drain_valid),
      .out_cmd_drain_ready_i      (out_cmd_drain_ready),
      .cmd_out_drain_bank_o       (cmd_out_drain_bank),
      .cmd_out_drain_kgroup_o     (cmd_out_drain_kgroup),
      .cmd_out_drain_oy_o         (cmd_out_drain_oy),
      .cmd_out_drain_ox_o         (cmd_out_drain_ox),
      .cmd_out_drain_pixels_o     (cmd_out_drain_pixels),
      .out_cmd_bank_free_i        (out_cmd_bank_free),
      .out_cmd_bank_free_bank_i   (out_cmd_bank_free_bank),
      .out_cmd_written_i          (out_cmd_written),
      .out_cmd_written_kgroup_i   (out_cmd_written_kgroup),
      .out_cmd_drain_fault_i      (out_cmd_drain_fault),
      .out_cmd_drain_fault_pixel_i(out_cmd_drain_fault_pixel),
      .out_cmd_drain_fault_src_i  (out_cmd_drain_fault_src),
      .cmd_arr_bank_feed_o        (cmd_arr_bank_feed)
  );

  mnt_dma #(
      .N(N)
  ) u_dma (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .axi_awid_o          (axi_awid_o),
      .axi_awaddr_o        (axi_awaddr_o),
      .axi_awlen_o         (axi_awlen_o),
      .axi_awsize_o        (axi_awsize_o),
      .axi_awburst_o       (axi_awburst_o),
      .axi_awvalid_o       (axi_awvalid_o),
      .axi_awready_i       (axi_awready_i),
      .axi_wdata_o         (axi_wdata_o),
      .axi_wstrb_o         (axi_wstrb_o),
      .axi_wlast_o         (axi_wlast_o),
      .axi_wvalid_o        (axi_wvalid_o),
      .axi_wready_i        (axi_wready_i),
      .axi_bid_i           (axi_bid_i),
      .axi_bresp_i         (axi_bresp_i),
      .axi_bvalid_i        (axi_bvalid_i),
      .axi_bready_o        (axi_bready_o),
      .axi_arid_o          (axi_arid_o),
      .axi_araddr_o        (axi_araddr_o),
      .axi_arlen_o         (axi_arlen_o),
      .axi_arsize_o        (axi_arsize_o),
      .axi_arburst_o       (axi_arburst_o),
      .axi_arvalid_o       (axi_arvalid_o),
      .axi_arready_i       (axi_arready_i),
      .axi_rid_i           (axi_rid_i),
      .axi_rdata_i         (axi_rdata_i),
      .axi_rresp_i         (axi_rresp_i),
      .axi_rlast_i         (axi_rlast_i),
      .axi_rvalid_i        (axi_rvalid_i),
      .axi_rready_o        (axi_rready_o),
      .cmd_abort_i         (cmd_abort),
      .dma_idle_o          (dma_idle),
      .cmd_dma_rd_valid_i  (cmd_dma_rd_valid),
      .dma_cmd_rd_ready_o  (dma_cmd_rd_ready),
      .cmd_dma_rd_addr_i   (cmd_dma_rd_addr),
      .cmd_dma_rd_len_i    (cmd_dma_rd_len),
      .out_dma_rd_valid_i  (out_dma_rd_valid),
      .dma_out_rd_ready_o  (dma_out_rd_ready),
      .out_dma_rd_addr_i   (out_dma_rd_addr),
      .out_dma_rd_len_i    (out_dma_rd_len),
      .wgt_dma_rd_valid_i  (wgt_dma_rd_valid),
      .dma_wgt_rd_ready_o  (dma_wgt_rd_ready),
      .wgt_dma_rd_addr_i   (wgt_dma_rd_addr),
      .wgt_dma_rd_len_i    (wgt_dma_rd_len),
      .act_dma_rd_valid_i  (act_dma_rd_valid),
      .dma_act_rd_ready_o  (dma_act_rd_ready),
      .act_dma_rd_addr_i   (act_dma_rd_addr),
      .act_dma_rd_len_i    (act_dma_rd_len),
      .dma_cmd_rd_valid_o  (dma_cmd_rd_valid),
      .dma_out_rd_valid_o  (dma_out_rd_valid),
      .dma_wgt_rd_valid_o  (dma_wgt_rd_valid),
      .dma_act_rd_valid_o  (dma_act_rd_valid),
      .dma_rd_data_o       (dma_rd_data),
      .dma_rd_last_o       (dma_rd_last),
      .dma_rd_err_o        (dma_rd_err),
      .out_dma_wr_valid_i  (out_dma_wr_valid),
      .dma_out_wr_ready_o  (dma_out_wr_ready),
      .out_dma_wr_addr_i   (out_dma_wr_addr),
      .out_dma_wr_len_i    (out_dma_wr_len),
      .out_dma_wr_par_i    (out_dma_wr_par),
      .out_dma_wd_valid_i  (out_dma_wd_valid),
      .dma_out_wd_ready_o  (dma_out_wd_ready),
      .out_dma_wd_data_i   (out_dma_wd_data),
      .out_dma_wd_strb_i   (out_dma_wd_strb),
      .out_dma_wd_last_i   (out_dma_wd_last),
      .out_dma_wd_code_i   (out_dma_wd_code),
      .dma_out_wd_in_bad_o (dma_out_wd_in_bad),
      .dma_out_wd_reg_bad_o(dma_out_wd_reg_bad),
      .dma_out_wr_done_o   (dma_out_wr_done),
      .dma_cmd_err_valid_o (dma_cmd_err_valid),
      .dma_cmd_err_code_o  (dma_cmd_err_code),
      .dma_cmd_err_client_o(dma_cmd_err_client),
      .dma_cmd_err_addr_o  (dma_cmd_err_addr),
      .dma_cmd_wd_reg_bad_o(dma_cmd_wd_reg_bad)
  );

  mnt_act #(
      .N(N)
  ) u_act (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_n),
      .cmd_cfg_r_i            (cmd_cfg_r),
      .cmd_cfg_stride2_i      (cmd_cfg_stride2),
      .cmd_cfg_pad_top_i      (cmd_cfg_pad_top),
      .cmd_cfg_pad_left_i     (cmd_cfg_pad_left),
      .cmd_cfg_c_i            (cmd_cfg_c),
      .cmd_cfg_cg_i           (cmd_cfg_cg),
      .cmd_cfg_passes_i       (cmd_cfg_passes),
      .cmd_cfg_h_in_i         (cmd_cfg_h_in),
      .cmd_cfg_w_in_i         (cmd_cfg_w_in),
      .cmd_cfg_h_out_i        (cmd_cfg_h_out),
      .cmd_cfg_w_out_i        (cmd_cfg_w_out),
      .cmd_cfg_in_base_i      (cmd_cfg_in_base),
      .cmd_cfg_in_plane_i     (cmd_cfg_in_plane),
      .cmd_cfg_in_row_i       (cmd_cfg_in_row),
      .cmd_layer_start_i      (cmd_layer_start),
      .cmd_abort_i            (cmd_abort),
      .act_idle_o             (act_idle),
      .act_dma_rd_valid_o     (act_dma_rd_valid),
      .dma_act_rd_ready_i     (dma_act_rd_ready),
      .act_dma_rd_addr_o      (act_dma_rd_addr),
      .act_dma_rd_len_o       (act_dma_rd_len),
      .dma_act_rd_valid_i     (dma_act_rd_valid),
      .dma_rd_data_i          (dma_rd_data),
      .dma_rd_last_i          (dma_rd_last),
      .dma_rd_err_i           (dma_rd_err),
      .cmd_act_job_valid_i    (cmd_act_job_valid),
      .act_cmd_job_ready_o    (act_cmd_job_ready),
      .cmd_act_job_kgroup_i   (cmd_act_job_kgroup),
      .cmd_act_job_slot_i     (cmd_act_job_slot),
      .cmd_act_job_oy_i       (cmd_act_job_oy),
      .cmd_act_job_ox_i       (cmd_act_job_ox),
      .cmd_act_job_pixels_i   (cmd_act_job_pixels),
      .cmd_act_job_bank_i     (cmd_act_job_bank),
      .cmd_act_job_retry_i    (cmd_act_job_retry),
      .act_cmd_tile_fed_o     (act_cmd_tile_fed),
      .act_cmd_tile_fed_bank_o(act_cmd_tile_fed_bank),
      .act_wgt_req_valid_o    (act_wgt_req_valid),
      .wgt_act_req_ready_i    (wgt_act_req_ready),
      .act_wgt_req_slot_o     (act_wgt_req_slot),
      .act_wgt_req_bank_o     (act_wgt_req_bank),
      .act_wgt_req_tag_o      (act_wgt_req_tag),
      .wgt_act_shadow_ready_i (wgt_act_shadow_ready),
      .act_wgt_pass_start_o   (act_wgt_pass_start),
      .act_arr_data_o         (act_arr_data),
      .act_arr_valid_o        (act_arr_valid),
      .act_arr_pass_first_o   (act_arr_pass_first),
      .act_arr_tile_first_o   (act_arr_tile_first),
      .act_arr_tile_last_o    (act_arr_tile_last),
      .act_arr_bank_o         (act_arr_bank),
      .act_arr_pixel_o        (act_arr_pixel),
      .act_arr_tag_o          (act_arr_tag),
      .act_arr_isum_valid_o   (act_arr_isum_valid),
      .act_arr_isum_o         (act_arr_isum),
      .act_rck_valid_o        (act_rck_valid),
      .rck_act_ready_i        (rck_act_ready),
      .act_rck_sums_o         (act_rck_sums),
      .act_rck_slot_o         (act_rck_slot),
      .act_rck_bank_o         (act_rck_bank),
      .act_rck_first_o        (act_rck_first),
      .act_rck_last_o         (act_rck_last),
      .acc_act_syn_done_i     (acc_act_syn_done)
  );

  mnt_wgt #(
      .N(N)
  ) u_wgt (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_n),
      .cmd_cfg_wgt_base_i     (cmd_cfg_wgt_base),
      .cmd_cfg_passes_i       (cmd_cfg_passes),
      .cmd_layer_start_i      (cmd_layer_start),
      .cmd_abort_i            (cmd_abort),
      .wgt_idle_o             (wgt_idle),
      .cmd_wgt_load_valid_i   (cmd_wgt_load_valid),
      .wgt_cmd_load_ready_o   (wgt_cmd_load_ready),
      .cmd_wgt_load_kgroup_i  (cmd_wgt_load_kgroup),
      .cmd_wgt_load_slot_i    (cmd_wgt_load_slot),
      .wgt_cmd_load_done_o    (wgt_cmd_load_done),
      .wgt_dma_rd_valid_o     (wgt_dma_rd_valid),
      .dma_wgt_rd_ready_i     (dma_wgt_rd_ready),
      .wgt_dma_rd_addr_o      (wgt_dma_rd_addr),
      .wgt_dma_rd_len_o       (wgt_dma_rd_len),
      .dma_wgt_rd_valid_i     (dma_wgt_rd_valid),
      .dma_rd_data_i          (dma_rd_data),
      .dma_rd_last_i          (dma_rd_last),
      .dma_rd_err_i           (dma_rd_err),
      .act_wgt_req_valid_i    (act_wgt_req_valid),
      .wgt_act_req_ready_o    (wgt_act_req_ready),
      .act_wgt_req_slot_i     (act_wgt_req_slot),
      .act_wgt_req_bank_i     (act_wgt_req_bank),
      .act_wgt_req_tag_i      (act_wgt_req_tag),
      .wgt_act_shadow_ready_o (wgt_act_shadow_ready),
      .act_wgt_pass_start_i   (act_wgt_pass_start),
      .wgt_arr_sh_valid_o     (wgt_arr_sh_valid),
      .wgt_arr_sh_row_o       (wgt_arr_sh_row),
      .wgt_arr_sh_data_o      (wgt_arr_sh_data),
      .wgt_arr_sh_filt_o      (wgt_arr_sh_filt),
      .wgt_arr_sh_tag_o       (wgt_arr_sh_tag),
      .rck_wgt_rd_valid_i     (rck_wgt_rd_valid),
      .wgt_rck_rd_ready_o     (wgt_rck_rd_ready),
      .rck_wgt_rd_slot_i      (rck_wgt_rd_slot),
      .rck_wgt_rd_row_i       (rck_wgt_rd_row),
      .wgt_rck_rd_data_valid_o(wgt_rck_rd_data_valid),
      .wgt_rck_rd_data_o      (wgt_rck_rd_data),
      .wgt_acc_fault_valid_o  (wgt_acc_fault_valid),
      .wgt_acc_fault_bank_o   (wgt_acc_fault_bank)
  );

  mnt_array #(
      .N(N)
  ) u_array (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_n),
      .cmd_layer_start_i      (cmd_layer_start),
      .cmd_cfg_passes_i       (cmd_cfg_passes),
      .cmd_arr_bank_feed_i    (cmd_arr_bank_feed),
      .act_arr_data_i         (act_arr_data),
      .act_arr_valid_i        (act_arr_valid),
      .act_arr_pass_first_i   (act_arr_pass_first),
      .act_arr_tile_first_i   (act_arr_tile_first),
      .act_arr_tile_last_i    (act_arr_tile_last),
      .act_arr_bank_i         (act_arr_bank),
      .act_arr_pixel_i        (act_arr_pixel),
      .act_arr_tag_i          (act_arr_tag),
      .act_arr_isum_valid_i   (act_arr_isum_valid),
      .act_arr_isum_i         (act_arr_isum),
      .wgt_arr_sh_valid_i     (wgt_arr_sh_valid),
      .wgt_arr_sh_row_i       (wgt_arr_sh_row),
      .wgt_arr_sh_data_i      (wgt_arr_sh_data),
      .wgt_arr_sh_filt_i      (wgt_arr_sh_filt),
      .wgt_arr_sh_tag_i       (wgt_arr_sh_tag),
      .arr_acc_psum_o         (arr_acc_psum),
      .arr_acc_csum_o         (arr_acc_csum),
      .arr_acc_valid_o        (arr_acc_valid),
      .arr_acc_pass_first_o   (arr_acc_pass_first),
      .arr_acc_tile_first_o   (arr_acc_tile_first),
      .arr_acc_tile_last_o    (arr_acc_tile_last),
      .arr_acc_bank_o         (arr_acc_bank),
      .arr_acc_pixel_o        (arr_acc_pixel),
      .arr_acc_end_valid_o    (arr_acc_end_valid),
      .arr_acc_end_bank_o     (arr_acc_end_bank),
      .arr_acc_ck_valid_o     (arr_acc_ck_valid),
      .arr_acc_ck_pass_first_o(arr_acc_ck_pass_first),
      .arr_acc_ck_tile_first_o(arr_acc_ck_tile_first),
      .arr_acc_ck_tile_last_o (arr_acc_ck_tile_last),
      .arr_acc_ck_bank_o      (arr_acc_ck_bank),
      .arr_acc_ck_pixel_o     (arr_acc_ck_pixel),
      .arr_acc_fault_valid_o  (arr_acc_fault_valid),
      .arr_acc_fault_bank_o   (arr_acc_fault_bank),
      .arr_acc_fault_src_o    (arr_acc_fault_src),
      .arr_idle_o             (arr_idle)
  );

  // the array reports idle with the feeder
  assign feed_idle = act_idle && arr_idle;

  mnt_rck #(
      .N(N)
  ) u_rck (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_n),
      .cmd_abort_i            (cmd_abort),
      .rck_idle_o             (rck_idle),
      .act_rck_valid_i        (act_rck_valid),
      .rck_act_ready_o        (rck_act_ready),
      .act_rck_sums_i         (act_rck_sums),
      .act_rck_slot_i         (act_rck_slot),
      .act_rck_bank_i         (act_rck_bank),
      .act_rck_first_i        (act_rck_first),
      .act_rck_last_i         (act_rck_last),
      .rck_wgt_rd_valid_o     (rck_wgt_rd_valid),
      .wgt_rck_rd_ready_i     (wgt_rck_rd_ready),
      .rck_wgt_rd_slot_o      (rck_wgt_rd_slot),
      .rck_wgt_rd_row_o       (rck_wgt_rd_row),
      .wgt_rck_rd_data_valid_i(wgt_rck_rd_data_valid),
      .wgt_rck_rd_data_i      (wgt_rck_rd_data),
      .rck_acc_valid_o        (rck_acc_valid),
      .acc_rck_ready_i        (acc_rck_ready),
      .rck_acc_ref_o          (rck_acc_ref),
      .rck_acc_bank_o         (rck_acc_bank)
  );

  mnt_acc #(
      .N(N)
  ) u_acc (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_n),
      .cmd_layer_start_i      (cmd_layer_start),
      .cmd_abort_i            (cmd_abort),
      .acc_idle_o             (acc_idle),
      .arr_acc_psum_i         (arr_acc_psum),
      .arr_acc_csum_i         (arr_acc_csum),
      .arr_acc_valid_i        (arr_acc_valid),
      .arr_acc_pass_first_i   (arr_acc_pass_first),
      .arr_acc_tile_first_i   (arr_acc_tile_first),
      .arr_acc_tile_last_i    (arr_acc_tile_last),
      .arr_acc_bank_i         (arr_acc_bank),
      .arr_acc_pixel_i        (arr_acc_pixel),
      .arr_acc_end_valid_i    (arr_acc_end_valid),
      .arr_acc_end_bank_i     (arr_acc_end_bank),
      .arr_acc_ck_valid_i     (arr_acc_ck_valid),
      .arr_acc_ck_pass_first_i(arr_acc_ck_pass_first),
      .arr_acc_ck_tile_first_i(arr_acc_ck_tile_first),
      .arr_acc_ck_tile_last_i (arr_acc_ck_tile_last),
      .arr_acc_ck_bank_i      (arr_acc_ck_bank),
      .arr_acc_ck_pixel_i     (arr_acc_ck_pixel),
      .arr_acc_fault_valid_i  (arr_acc_fault_valid),
      .arr_acc_fault_bank_i   (arr_acc_fault_bank),
      .arr_acc_fault_src_i    (arr_acc_fault_src),
      .wgt_acc_fault_valid_i  (wgt_acc_fault_valid),
      .wgt_acc_fault_bank_i   (wgt_acc_fault_bank),
      .rck_acc_valid_i        (rck_acc_valid),
      .acc_rck_ready_o        (acc_rck_ready),
      .rck_acc_ref_i          (rck_acc_ref),
      .rck_acc_bank_i         (rck_acc_bank),
      .acc_cmd_vrd_valid_o    (acc_cmd_vrd_valid),
      .cmd_acc_vrd_ready_i    (cmd_acc_vrd_ready),
      .acc_cmd_vrd_bank_o     (acc_cmd_vrd_bank),
      .acc_cmd_vrd_kind_o     (acc_cmd_vrd_kind),
      .acc_cmd_vrd_lane_o     (acc_cmd_vrd_lane),
      .acc_cmd_vrd_pixel_o    (acc_cmd_vrd_pixel),
      .acc_cmd_vrd_syndrome_o (acc_cmd_vrd_syndrome),
      .acc_act_syn_done_o     (acc_act_syn_done),
      .out_acc_rd_en_i        (out_acc_rd_en),
      .out_acc_rd_bank_i      (out_acc_rd_bank),
      .out_acc_rd_pixel_i     (out_acc_rd_pixel),
      .acc_out_rd_data_o      (acc_out_rd_data)
  );

  mnt_out #(
      .N(N)
  ) u_out (
      .clk_i                      (clk_i),
      .rst_ni                     (rst_n),
      .cmd_cfg_relu_i             (cmd_cfg_relu),
      .cmd_cfg_raw_i              (cmd_cfg_raw),
      .cmd_cfg_k_i                (cmd_cfg_k),
      .cmd_cfg_w_out_i            (cmd_cfg_w_out),
      .cmd_cfg_param_base_i       (cmd_cfg_param_base),
      .cmd_cfg_out_base_i         (cmd_cfg_out_base),
      .cmd_cfg_out_plane_i        (cmd_cfg_out_plane),
      .cmd_cfg_out_row_i          (cmd_cfg_out_row),
      .cmd_layer_start_i          (cmd_layer_start),
      .cmd_abort_i                (cmd_abort),
      .out_idle_o                 (out_idle),
      .cmd_out_param_valid_i      (cmd_out_param_valid),
      .out_cmd_param_ready_o      (out_cmd_param_ready),
      .cmd_out_param_kgroup_i     (cmd_out_param_kgroup),
      .out_cmd_param_done_o       (out_cmd_param_done),
      .cmd_out_drain_valid_i      (cmd_out_drain_valid),
      .out_cmd_drain_ready_o      (out_cmd_drain_ready),
      .cmd_out_drain_bank_i       (cmd_out_drain_bank),
      .cmd_out_drain_kgroup_i     (cmd_out_drain_kgroup),
      .cmd_out_drain_oy_i         (cmd_out_drain_oy),
      .cmd_out_drain_ox_i         (cmd_out_drain_ox),
      .cmd_out_drain_pixels_i     (cmd_out_drain_pixels),
      .out_acc_rd_en_o            (out_acc_rd_en),
      .out_acc_rd_bank_o          (out_acc_rd_bank),
      .out_acc_rd_pixel_o         (out_acc_rd_pixel),
      .acc_out_rd_data_i          (acc_out_rd_data),
      .out_dma_rd_valid_o         (out_dma_rd_valid),
      .dma_out_rd_ready_i         (dma_out_rd_ready),
      .out_dma_rd_addr_o          (out_dma_rd_addr),
      .out_dma_rd_len_o           (out_dma_rd_len),
      .dma_out_rd_valid_i         (dma_out_rd_valid),
      .dma_rd_data_i              (dma_rd_data),
      .dma_rd_last_i              (dma_rd_last),
      .dma_rd_err_i               (dma_rd_err),
      .out_dma_wr_valid_o         (out_dma_wr_valid),
      .dma_out_wr_ready_i         (dma_out_wr_ready),
      .out_dma_wr_addr_o          (out_dma_wr_addr),
      .out_dma_wr_len_o           (out_dma_wr_len),
      .out_dma_wr_par_o           (out_dma_wr_par),
      .out_dma_wd_valid_o         (out_dma_wd_valid),
      .dma_out_wd_ready_i         (dma_out_wd_ready),
      .out_dma_wd_data_o          (out_dma_wd_data),
      .out_dma_wd_strb_o          (out_dma_wd_strb),
      .out_dma_wd_last_o          (out_dma_wd_last),
      .dma_out_wr_done_i          (dma_out_wr_done),
      .out_cmd_bank_free_o        (out_cmd_bank_free),
      .out_cmd_bank_free_bank_o   (out_cmd_bank_free_bank),
      .out_cmd_written_o          (out_cmd_written),
      .out_cmd_written_kgroup_o   (out_cmd_written_kgroup),
      .out_cmd_drain_fault_o      (out_cmd_drain_fault),
      .out_cmd_drain_fault_pixel_o(out_cmd_drain_fault_pixel),
      .out_dma_wd_code_o          (out_dma_wd_code),
      .dma_out_wd_in_bad_i        (dma_out_wd_in_bad),
      .dma_out_wd_reg_bad_i       (dma_out_wd_reg_bad),
      .out_cmd_drain_fault_src_o  (out_cmd_drain_fault_src)
  );

endmodule

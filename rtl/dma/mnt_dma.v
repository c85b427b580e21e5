module mnt_dma #(
    parameter integer N = 32
) (
    input wire clk_i,
    input wire rst_ni,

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

    input  wire cmd_abort_i,
    output wire dma_idle_o,

    input  wire        cmd_dma_rd_valid_i,
    output wire        dma_cmd_rd_ready_o,
    input  wire [31:0] cmd_dma_rd_addr_i,
    input  wire [ 3:0] cmd_dma_rd_len_i,
    input  wire        out_dma_rd_valid_i,
    output wire        dma_out_rd_ready_o,
    input  wire [31:0] out_dma_rd_addr_i,
    input  wire [ 3:0] out_dma_rd_len_i,
    input  wire        wgt_dma_rd_valid_i,
    output wire        dma_wgt_rd_ready_o,
    input  wire [31:0] wgt_dma_rd_addr_i,
    input  wire [ 3:0] wgt_dma_rd_len_i,
    input  wire        act_dma_rd_valid_i,
    output wire        dma_act_rd_ready_o,
    input  wire [31:0] act_dma_rd_addr_i,
    input  wire [ 3:0] act_dma_rd_len_i,

    output wire           dma_cmd_rd_valid_o,
    output wire           dma_out_rd_valid_o,
    output wire           dma_wgt_rd_valid_o,
    output wire           dma_act_rd_valid_o,
    output wire [8*N-1:0] dma_rd_data_o,
    output wire           dma_rd_last_o,
    output wire           dma_rd_err_o,

    input  wire           out_dma_wr_valid_i,
    output wire           dma_out_wr_ready_o,
    input  wire [   31:0] out_dma_wr_addr_i,
    input  wire [    3:0] out_dma_wr_len_i,
    input  wire           out_dma_wr_par_i,
    input  wire           out_dma_wd_valid_i,
    output wire           dma_out_wd_ready_o,
    input  wire [8*N-1:0] out_dma_wd_data_i,
    input  wire [  N-1:0] out_dma_wd_strb_i,
    input  wire           out_dma_wd_last_i,
    input  wire [    N:0] out_dma_wd_code_i,
    output wire           dma_out_wd_in_bad_o,
    output wire           dma_out_wd_reg_bad_o,
    output wire           dma_out_wr_done_o,

    output wire        dma_cmd_err_valid_o,
    output wire [ 3:0] dma_cmd_err_code_o,
    output wire [ 2:0] dma_cmd_err_client_o,
    output wire [31:0] dma_cmd_err_addr_o,
    output wire        dma_cmd_wd_reg_bad_o
);

  `include "mnt_params.vh"
  `include "mnt_regs.vh"

  localparam integer CLIENTS = 4;
  localparam integer LEN_W = 4;
  localparam integer CODE_W = 4;

  wire [CLIENTS-1:0] rd_req_valid;
  wire [CLIENTS-1:0] rd_req_ready;
  wire [CLIENTS*ADDR_W-1:0] rd_req_addr;
  wire [CLIENTS*LEN_W-1:0] rd_req_len;
  wire [CLIENTS-1:0] rd_valid;
  wire rd_err_valid;
  wire rd_err_decerr;
  wire [1:0] rd_err_client;
  wire [ADDR_W-1:0] rd_err_addr;
  wire rd_check_fail;
  wire [1:0] rd_check_client;
  wire rd_idle;
  wire wr_err_valid;
  wire wr_err_first;
  wire wr_err_decerr;
  wire [ADDR_W-1:0] wr_err_addr;
  wire wr_check_fail;
  wire wr_reg_bad;
  wire wr_idle;

  // read clients by CLIENT_* index
  assign rd_req_valid[CLIENT_DESC] = cmd_dma_rd_valid_i;
  assign rd_req_valid[CLIENT_PARAM] = out_dma_rd_valid_i;
  assign rd_req_valid[CLIENT_WGT] = wgt_dma_rd_valid_i;
  assign rd_req_valid[CLIENT_ACT] = act_dma_rd_valid_i;
  assign rd_req_addr[CLIENT_DESC*ADDR_W+:ADDR_W] = cmd_dma_rd_addr_i;
  assign rd_req_addr[CLIENT_PARAM*ADDR_W+:ADDR_W] = out_dma_rd_addr_i;
  assign rd_req_addr[CLIENT_WGT*ADDR_W+:ADDR_W] = wgt_dma_rd_addr_i;
  assign rd_req_addr[CLIENT_ACT*ADDR_W+:ADDR_W] = act_dma_rd_addr_i;
  assign rd_req_len[CLIENT_DESC*LEN_W+:LEN_W] = cmd_dma_rd_len_i;
  assign rd_req_len[CLIENT_PARAM*LEN_W+:LEN_W] = out_dma_rd_len_i;
  assign rd_req_len[CLIENT_WGT*LEN_W+:LEN_W] = wgt_dma_rd_len_i;
  assign rd_req_len[CLIENT_ACT*LEN_W+:LEN_W] = act_dma_rd_len_i;
  assign dma_cmd_rd_ready_o = rd_req_ready[CLIENT_DESC];
  assign dma_out_rd_ready_o = rd_req_ready[CLIENT_PARAM];
  assign dma_wgt_rd_ready_o = rd_req_ready[CLIENT_WGT];
  assign dma_act_rd_ready_o = rd_req_ready[CLIENT_ACT];
  assign dma_cmd_rd_valid_o = rd_valid[CLIENT_DESC];
  assign dma_out_rd_valid_o = rd_valid[CLIENT_PARAM];
  assign dma_wgt_rd_valid_o = rd_valid[CLIENT_WGT];
  assign dma_act_rd_valid_o = rd_valid[CLIENT_ACT];

  mnt_dma_rd #(
      .N(N)
  ) u_rd (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .abort_i       (cmd_abort_i),
      .req_valid_i   (rd_req_valid),
      .req_ready_o   (rd_req_ready),
      .req_addr_i    (rd_req_addr),
      .req_len_i     (rd_req_len),
      .axi_arid_o    (axi_arid_o),
      .axi_araddr_o  (axi_araddr_o),
      .axi_arlen_o   (axi_arlen_o),
      .axi_arsize_o  (axi_arsize_o),
      .axi_arburst_o (axi_arburst_o),
      .axi_arvalid_o (axi_arvalid_o),
      .axi_arready_i (axi_arready_i),
      .axi_rid_i     (axi_rid_i),
      .axi_rdata_i   (axi_rdata_i),
      .axi_rresp_i   (axi_rresp_i),
      .axi_rlast_i   (axi_rlast_i),
      .axi_rvalid_i  (axi_rvalid_i),
      .axi_rready_o  (axi_rready_o),
      .rd_valid_o    (rd_valid),
      .rd_data_o     (dma_rd_data_o),
      .rd_last_o     (dma_rd_last_o),
      .rd_err_o      (dma_rd_err_o),
      .err_valid_o   (rd_err_valid),
      .err_decerr_o  (rd_err_decerr),
      .err_client_o  (rd_err_client),
      .err_addr_o    (rd_err_addr),
      .check_fail_o  (rd_check_fail),
      .check_client_o(rd_check_client),
      .idle_o        (rd_idle)
  );

  // write response ids are ignored, every write uses awid 0
  /* verilator lint_off UNUSEDSIGNAL */
  wire [3:0] unused_bid = axi_bid_i;
  /* verilator lint_on UNUSEDSIGNAL */

  mnt_dma_wr #(
      .N(N)
  ) u_wr (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .abort_i      (cmd_abort_i),
      .req_valid_i  (out_dma_wr_valid_i),
      .req_ready_o  (dma_out_wr_ready_o),
      .req_addr_i   (out_dma_wr_addr_i),
      .req_len_i    (out_dma_wr_len_i),
      .req_par_i    (out_dma_wr_par_i),
      .wd_valid_i   (out_dma_wd_valid_i),
      .wd_ready_o   (dma_out_wd_ready_o),
      .wd_data_i    (out_dma_wd_data_i),
      .wd_strb_i    (out_dma_wd_strb_i),
      .wd_last_i    (out_dma_wd_last_i),
      .wd_code_i    (out_dma_wd_code_i),
      .wd_in_bad_o  (dma_out_wd_in_bad_o),
      .wd_reg_bad_o (wr_reg_bad),
      .done_o       (dma_out_wr_done_o),
      .axi_awaddr_o (axi_awaddr_o),
      .axi_awlen_o  (axi_awlen_o),
      .axi_awvalid_o(axi_awvalid_o),
      .axi_awready_i(axi_awready_i),
      .axi_wdata_o  (axi_wdata_o),
      .axi_wstrb_o  (axi_wstrb_o),
      .axi_wlast_o  (axi_wlast_o),
      .axi_wvalid_o (axi_wvalid_o),
      .axi_wready_i (axi_wready_i),
      .axi_bresp_i  (axi_bresp_i),
      .axi_bvalid_i (axi_bvalid_i),
      .axi_bready_o (axi_bready_o),
      .err_block_i  (rd_err_valid),
      .err_valid_o  (wr_err_valid),
      .err_first_o  (wr_err_first),
      .err_decerr_o (wr_err_decerr),
      .err_addr_o   (wr_err_addr),
      .check_fail_o (wr_check_fail),
      .idle_o       (wr_idle)
  );

  assign axi_awid_o = {AXI_ID_W{1'b0}};
  assign axi_awsize_o = BEAT_SHIFT[2:0];
  assign axi_awburst_o = 2'b01;

  // error report, a read error goes first and a write error waits in the response queue, unless
  // it has waited long and the read error's report is dropped. A failed request check ends the
  // layer as uncorrectable, so it takes the port from either.
  reg err_valid_q;
  reg [CODE_W-1:0] err_code_q;
  reg [CLIENT_W-1:0] err_client_q;
  reg [ADDR_W-1:0] err_addr_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q  <= 1'b0;
      err_code_q   <= CODE_OK;
      err_client_q <= {CLIENT_W{1'b0}};
      err_addr_q   <= {ADDR_W{1'b0}};
    end else begin
      err_valid_q <= rd_err_valid || wr_err_valid || rd_check_fail || wr_check_fail;
      if (rd_check_fail) begin
        err_code_q   <= CODE_REQ_CHECK;
        err_client_q <= {1'b0, rd_check_client};
      end else if (wr_check_fail) begin
        err_code_q   <= CODE_REQ_CHECK;
        err_client_q <= CLIENT_WRITE[CLIENT_W-1:0];
      end else if (rd_err_valid && !wr_err_first) begin
        err_code_q   <= rd_err_decerr ? CODE_RD_DECERR : CODE_RD_SLVERR;
        err_client_q <= {1'b0, rd_err_client};
        err_addr_q   <= rd_err_addr;
      end else if (wr_err_valid) begin
        err_code_q   <= wr_err_decerr ? CODE_WR_DECERR : CODE_WR_SLVERR;
        err_client_q <= CLIENT_WRITE[CLIENT_W-1:0];
        err_addr_q   <= wr_err_addr;
      end
    end
  end

  assign dma_cmd_err_valid_o = err_valid_q;
  assign dma_cmd_err_code_o = err_code_q;
  assign dma_cmd_err_client_o = err_client_q;
  assign dma_cmd_err_addr_o = err_addr_q;

  // the command processor keeps a W register failure of the layer for its end code
  assign dma_out_wd_reg_bad_o = wr_reg_bad;
  assign dma_cmd_wd_reg_bad_o = wr_reg_bad;

  assign dma_idle_o = rd_idle && wr_idle && !err_valid_q;

endmodule

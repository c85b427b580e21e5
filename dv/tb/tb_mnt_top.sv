module tb;
  import mnt_tb_pkg::*;

  parameter integer N = 8;

  `include "mnt_params.vh"

  logic clk = 1'b0;
  always #5 clk = ~clk;

  mnt_sys_if sys (clk);
  mnt_apb_if apb (
      clk,
      sys.rst_n
  );
  mnt_axi_if axi (
      clk,
      sys.rst_n
  );
  mnt_probe_if probe (
      clk,
      sys.rst_n
  );

  wire [WORD_W-1:0] wdata;
  wire [STRB_W-1:0] wstrb;

  mnt_top #(
      .N(N)
  ) dut (
      .clk_i        (clk),
      .rst_ni       (sys.rst_n),
      .apb_psel_i   (apb.psel),
      .apb_penable_i(apb.penable),
      .apb_pwrite_i (apb.pwrite),
      .apb_paddr_i  (apb.paddr),
      .apb_pwdata_i (apb.pwdata),
      .apb_prdata_o (apb.prdata),
      .apb_pready_o (apb.pready),
      .apb_pslverr_o(apb.pslverr),
      .axi_awid_o   (axi.awid),
      .axi_awaddr_o (axi.awaddr),
      .axi_awlen_o  (axi.awlen),
      .axi_awsize_o (axi.awsize),
      .axi_awburst_o(axi.awburst),
      .axi_awvalid_o(axi.awvalid),
      .axi_awready_i(axi.awready),
      .axi_wdata_o  (wdata),
      .axi_wstrb_o  (wstrb),
      .axi_wlast_o  (axi.wlast),
      .axi_wvalid_o (axi.wvalid),
      .axi_wready_i (axi.wready),
      .axi_bid_i    (axi.bid),
      .axi_bresp_i  (axi.bresp),
      .axi_bvalid_i (axi.bvalid),
      .axi_bready_o (axi.bready),
      .axi_arid_o   (axi.arid),
      .axi_araddr_o (axi.araddr),
      .axi_arlen_o  (axi.arlen),
      .axi_arsize_o (axi.arsize),
      .axi_arburst_o(axi.arburst),
      .axi_arvalid_o(axi.arvalid),
      .axi_arready_i(axi.arready),
      .axi_rid_i    (axi.rid),
      .axi_rdata_i  (axi.rdata[WORD_W-1:0]),
      .axi_rresp_i  (axi.rresp),
      .axi_rlast_i  (axi.rlast),
      .axi_rvalid_i (axi.rvalid),
      .axi_rready_o (axi.rready),
      .irq_o        (probe.irq),
      .fault_o      (probe.fault)
  );

  mnt_tb_inject #(.N(N)) inject ();

  assign axi.wdata = 256'(wdata);
  assign axi.wstrb = 32'(wstrb);

  // top-level wires for the tile monitor
  assign probe.layer_start = dut.cmd_layer_start;
  assign probe.cmd_abort = dut.cmd_abort;
  assign probe.cfg_r = dut.cmd_cfg_r;
  assign probe.cfg_stride2 = dut.cmd_cfg_stride2;
  assign probe.cfg_pad_top = dut.cmd_cfg_pad_top;
  assign probe.cfg_pad_left = dut.cmd_cfg_pad_left;
  assign probe.cfg_relu = dut.cmd_cfg_relu;
  assign probe.cfg_raw = dut.cmd_cfg_raw;
  assign probe.cfg_c = dut.cmd_cfg_c;
  assign probe.cfg_k = dut.cmd_cfg_k;
  assign probe.cfg_cg = dut.cmd_cfg_cg;
  assign probe.cfg_passes = dut.cmd_cfg_passes;
  assign probe.cfg_h_in = dut.cmd_cfg_h_in;
  assign probe.cfg_w_in = dut.cmd_cfg_w_in;
  assign probe.cfg_h_out = dut.cmd_cfg_h_out;
  assign probe.cfg_w_out = dut.cmd_cfg_w_out;
  assign probe.idle = {
    dut.dma_idle, dut.act_idle, dut.wgt_idle, dut.rck_idle, dut.acc_idle, dut.out_idle
  };
  assign probe.wload_valid = dut.cmd_wgt_load_valid;
  assign probe.wload_ready = dut.wgt_cmd_load_ready;
  assign probe.wload_kgroup = dut.cmd_wgt_load_kgroup;
  assign probe.pload_valid = dut.cmd_out_param_valid;
  assign probe.pload_ready = dut.out_cmd_param_ready;
  assign probe.pload_kgroup = dut.cmd_out_param_kgroup;
  assign probe.job_valid = dut.cmd_act_job_valid;
  assign probe.job_ready = dut.act_cmd_job_ready;
  assign probe.job_kgroup = dut.cmd_act_job_kgroup;
  assign probe.job_oy = dut.cmd_act_job_oy;
  assign probe.job_ox = dut.cmd_act_job_ox;
  assign probe.job_pixels = 9'(dut.cmd_act_job_pixels);
  assign probe.job_bank = dut.cmd_act_job_bank;
  assign probe.job_retry = dut.cmd_act_job_retry;
  assign probe.vrd_valid = dut.acc_cmd_vrd_valid;
  assign probe.vrd_ready = dut.cmd_acc_vrd_ready;
  assign probe.vrd_bank = dut.acc_cmd_vrd_bank;
  assign probe.vrd_kind = dut.acc_cmd_vrd_kind;
  assign probe.vrd_lane = 5'(dut.acc_cmd_vrd_lane);
  assign probe.vrd_pixel = 8'(dut.acc_cmd_vrd_pixel);
  assign probe.vrd_syndrome = dut.acc_cmd_vrd_syndrome;

  // edges since rst_ni rose, the block leaves reset at the second
  logic reset_seen = 1'b0;
  logic [1:0] since_release;
  always @(posedge clk) if (!sys.rst_n) reset_seen <= 1'b1;
  always @(posedge clk or negedge sys.rst_n)
    if (!sys.rst_n) since_release <= 2'd0;
    else if (since_release != 2'd2) since_release <= since_release + 2'd1;

  wire in_reset = reset_seen && since_release != 2'd2;
  wire running = reset_seen && since_release == 2'd2;
  wire quiet = !apb.pready && !axi.arvalid && !axi.awvalid && !axi.wvalid && !axi.rready &&
      !axi.bready && !probe.irq && !probe.fault;

  // ports low during reset
  a_reset_quiet :
  assert property (@(posedge clk) in_reset |-> quiet)
  else $error("port active during reset");
  a_reset_quiet_async :
  assert property (@(negedge clk) reset_seen && !sys.rst_n |-> quiet)
  else $error("port active while rst_ni is low");

  // handshake stability of the master, quiet across a reset in mid-handshake
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!sys.rst_n)
      running && axi.arvalid && !axi.arready |=> !running || axi.arvalid &&
      $stable(
      {axi.arid, axi.araddr, axi.arlen, axi.arsize, axi.arburst}
  ))
  else $error("AR dropped or changed before ARREADY");
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!sys.rst_n)
      running && axi.awvalid && !axi.awready |=> !running || axi.awvalid &&
      $stable(
      {axi.awid, axi.awaddr, axi.awlen, axi.awsize, axi.awburst}
  ))
  else $error("AW dropped or changed before AWREADY");
  // except where a test flips the write data register while the beat waits
  a_w_stable :
  assert property (@(posedge clk) disable iff (!sys.rst_n)
      running && axi.wvalid && !axi.wready && !probe.w_upset |=> !running || axi.wvalid &&
      $stable(
      {wdata, wstrb, axi.wlast}
  ))
  else $error("W dropped or changed before WREADY");

  // known levels once out of reset
  a_known :
  assert property (@(posedge clk) running |-> !$isunknown(
      {
        apb.pready,
        axi.arvalid,
        axi.awvalid,
        axi.wvalid,
        axi.rready,
        axi.bready,
        probe.irq,
        probe.fault
      }
  ))
  else $error("X on a control output");

  // fault_o stays low unless a test injects faults
  a_no_fault :
  assert property (@(posedge clk) running && !probe.fault_allowed |-> !probe.fault)
  else $error("fault_o high in a fault-free test");

  mnt_tb_cov #(.N(N)) cov (.clk(clk), .sys(sys), .apb(apb), .axi(axi), .probe(probe));

  mnt_tests env;
  string test;
  int seed;
  longint max_cycles;

  initial begin
    sys.rst_n = 1'b1;
    probe.fault_allowed = 1'b0;
    probe.w_upset = 1'b0;
    if (!$value$plusargs("TEST=%s", test)) test = "smoke";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = 20_000_000;
    mnt_report::test_name = test;
    env = new(N, SP_WORDS, seed, sys, apb, axi, probe);
    env.run(test);
    mnt_report::finish();
  end

  initial begin
    #1;
    repeat (max_cycles) @(posedge clk);
    mnt_report::error($sformatf("test still running after %0d cycles", max_cycles));
    mnt_report::finish();
  end
endmodule

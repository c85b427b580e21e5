// bus widths are sized for N = 32 and the testbench uses the low 8N bits

interface mnt_sys_if (
    input logic clk
);
  // the block powers up with its reset asserted, with an edge so that its flops see it
  logic rst_n = 1'b1;
  initial #1 rst_n = 1'b0;
endinterface

interface mnt_apb_if (
    input logic clk,
    input logic rst_n
);
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
endinterface

interface mnt_axi_if (
    input logic clk,
    input logic rst_n
);
  // write address
  logic [  3:0] awid;
  logic [ 31:0] awaddr;
  logic [  7:0] awlen;
  logic [  2:0] awsize;
  logic [  1:0] awburst;
  logic         awvalid;
  logic         awready;

  // write data and response
  logic [255:0] wdata;
  logic [ 31:0] wstrb;
  logic         wlast;
  logic         wvalid;
  logic         wready;
  logic [  3:0] bid;
  logic [  1:0] bresp;
  logic         bvalid;
  logic         bready;

  // read address
  logic [  3:0] arid;
  logic [ 31:0] araddr;
  logic [  7:0] arlen;
  logic [  2:0] arsize;
  logic [  1:0] arburst;
  logic         arvalid;
  logic         arready;

  // read data
  logic [  3:0] rid;
  logic [255:0] rdata;
  logic [  1:0] rresp;
  logic         rlast;
  logic         rvalid;
  logic         rready;
endinterface

// top-level wires of the design, sampled by the tile monitor
interface mnt_probe_if (
    input logic clk,
    input logic rst_n
);
  logic        irq;
  logic        fault;
  logic        fault_allowed;
  logic        w_upset;

  // layer configuration
  logic        layer_start;
  logic        cmd_abort;
  logic [ 2:0] cfg_r;
  logic        cfg_stride2;
  logic [ 2:0] cfg_pad_top;
  logic [ 2:0] cfg_pad_left;
  logic        cfg_relu;
  logic        cfg_raw;
  logic [12:0] cfg_c;
  logic [12:0] cfg_k;
  logic [ 7:0] cfg_cg;
  logic [ 6:0] cfg_passes;
  logic [ 9:0] cfg_h_in;
  logic [ 9:0] cfg_w_in;
  logic [ 9:0] cfg_h_out;
  logic [ 9:0] cfg_w_out;

  // idle reports of dma, act, wgt, rck, acc, out
  logic [ 5:0] idle;

  // weight and parameter loads
  logic        wload_valid;
  logic        wload_ready;
  logic [ 8:0] wload_kgroup;
  logic        pload_valid;
  logic        pload_ready;
  logic [ 8:0] pload_kgroup;

  // tile jobs
  logic        job_valid;
  logic        job_ready;
  logic [ 8:0] job_kgroup;
  logic [ 9:0] job_oy;
  logic [ 9:0] job_ox;
  logic [ 8:0] job_pixels;
  logic        job_bank;
  logic        job_retry;

  // verdicts
  logic        vrd_valid;
  logic        vrd_ready;
  logic        vrd_bank;
  logic [ 2:0] vrd_kind;
  logic [ 4:0] vrd_lane;
  logic [ 7:0] vrd_pixel;
  logic [31:0] vrd_syndrome;
endinterface

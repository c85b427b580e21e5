module mnt_tb_cov #(
    parameter int N = 8
) (
    input logic clk,
    mnt_sys_if sys,
    mnt_apb_if apb,
    mnt_axi_if axi,
    mnt_probe_if probe
);
  import mnt_tb_pkg::*;

  localparam int TILE_PIX = 8 * N;
  localparam int PAGE_BYTES = 4096;

  // layer configuration at layer start
  covergroup cg_layer with function sample (
      int r,
      bit stride2,
      int pad_top,
      int pad_left,
      bit c_aligned,
      bit k_aligned,
      bit last_short,
      bit raw,
      bit relu,
      bit double_buffer
  );
    cp_kernel: coverpoint r {bins r1 = {1}; bins r3 = {3}; bins r5 = {5}; bins r7 = {7};}
    cp_stride: coverpoint stride2 {bins s1 = {0}; bins s2 = {1};}
    x_kernel_stride: cross cp_kernel, cp_stride;
    cp_pad_top: coverpoint pad_top {bins pad[] = {[0 : 6]};}
    cp_pad_left: coverpoint pad_left {bins pad[] = {[0 : 6]};}
    cp_c_mod_n: coverpoint c_aligned {bins nonzero = {0}; bins zero = {1};}
    cp_k_mod_n: coverpoint k_aligned {bins nonzero = {0}; bins zero = {1};}
    x_c_k: cross cp_c_mod_n, cp_k_mod_n;
    cp_last_tile: coverpoint last_short {bins full = {0}; bins short = {1};}
    cp_mode: coverpoint raw {bins int8 = {0}; bins raw = {1};}
    cp_relu: coverpoint relu {bins off = {0}; bins on = {1};}
    x_mode_relu: cross cp_mode, cp_relu;
    cp_slots: coverpoint double_buffer {bins double = {1}; bins single = {0};}
  endgroup

  // verdicts, and the outcome of every second attempt
  covergroup cg_verdict with function sample (bit [2:0] kind, bit second);
    cp_kind: coverpoint kind {
      bins clean = {VRD_CLEAN};
      bins corrected = {VRD_CORRECTED};
      bins row_check = {VRD_ROW_CHECK};
      bins col_check = {VRD_COL_CHECK};
      bins uncorr = {VRD_UNCORR};
      bins checker_fault = {VRD_CHECKER};
    }
    cp_attempt: coverpoint second {bins first = {0}; bins retry = {1};}
  endgroup

  covergroup cg_retry with function sample (bit [2:0] kind);
    cp_outcome: coverpoint kind {
      bins written = {VRD_CLEAN, VRD_CORRECTED, VRD_ROW_CHECK, VRD_COL_CHECK};
      bins second_failure = {VRD_UNCORR, VRD_CHECKER};
    }
  endgroup

  // what software reads back
  covergroup cg_status with function sample (bit [3:0] code);
    cp_code: coverpoint code {
      bins ok = {CODE_OK};
      bins rejected = {CODE_REJECTED};
      bins rd_slverr = {CODE_RD_SLVERR};
      bins rd_decerr = {CODE_RD_DECERR};
      bins wr_slverr = {CODE_WR_SLVERR};
      bins wr_decerr = {CODE_WR_DECERR};
      bins aborted = {CODE_ABORTED};
      bins uncorrectable = {CODE_UNCORRECTABLE};
    }
  endgroup

  covergroup cg_irq with function sample (bit [3:0] status);
    cp_layer_done: coverpoint status[IRQ_LAYER_DONE] {bins set = {1};}
    cp_layer_error: coverpoint status[IRQ_LAYER_ERROR] {bins set = {1};}
    cp_corrected: coverpoint status[IRQ_CORRECTED] {bins set = {1};}
    cp_log_overflow: coverpoint status[IRQ_LOG_OVERFLOW] {bins set = {1};}
  endgroup

  // error responses by client, read ID and response bit 0 or the write channel
  covergroup cg_bus_error with function sample (bit [3:0] code);
    cp_client: coverpoint code {
      bins desc_slverr = {0};
      bins desc_decerr = {1};
      bins param_slverr = {2};
      bins param_decerr = {3};
      bins wgt_slverr = {4};
      bins wgt_decerr = {5};
      bins act_slverr = {6};
      bins act_decerr = {7};
      bins write_slverr = {8};
      bins write_decerr = {9};
    }
  endgroup

  // control requests and reset
  covergroup cg_abort with function sample (int outcome);
    cp_abort: coverpoint outcome {bins running = {0}; bins aborting = {1}; bins ignored = {2};}
  endgroup

  covergroup cg_reset with function sample (bit outstanding);
    cp_reset: coverpoint outstanding {bins quiet = {0}; bins outstanding = {1};}
  endgroup

  covergroup cg_push with function sample (bit misaligned);
    cp_refused: coverpoint misaligned {bins full = {0}; bins misaligned = {1};}
  endgroup

  // bus behaviour. RREADY is high whenever the block is out of reset, so the R channel is
  // throttled only by gaps in RVALID inside a burst.
  covergroup cg_backpressure with function sample (int channel);
    cp_channel: coverpoint channel {
      bins ar = {0}; bins aw = {1}; bins w = {2}; bins r_gap = {3}; bins b = {4};
    }
  endgroup

  // a descriptor read never overlaps another read, so it has no bin
  covergroup cg_interleave with function sample (bit [3:0] id);
    cp_id: coverpoint id {bins param = {1}; bins wgt = {2}; bins act = {3};}
  endgroup

  covergroup cg_split with function sample (bit write);
    cp_channel: coverpoint write {bins read = {0}; bins write = {1};}
  endgroup

  // error-log entries of a failed output check, as software reads them
  covergroup cg_out_check with function sample (bit second, bit first_pixel);
    cp_attempt: coverpoint second {bins first = {0}; bins retry = {1};}
    cp_pixel: coverpoint first_pixel {bins first = {1}; bins later = {0};}
  endgroup

  cg_layer layer_cov = new;
  cg_verdict verdict_cov = new;
  cg_retry retry_cov = new;
  cg_status status_cov = new;
  cg_irq irq_cov = new;
  cg_bus_error bus_error_cov = new;
  cg_abort abort_cov = new;
  cg_reset reset_cov = new;
  cg_push push_cov = new;
  cg_backpressure backpressure_cov = new;
  cg_interleave interleave_cov = new;
  cg_split split_cov = new;
  cg_out_check out_check_cov = new;

  bit in_reset;
  bit reset_pending;
  bit reset_busy;
  bit reset_seen;
  int since_release;
  bit bank_second[2];
  bit [31:0] last_lstat;
  int abort_window;
  int reads_open;
  int writes_open;
  bit [15:0] burst_open;
  bit [31:0] page_end[2][16];
  int page_beats[2][16];
  bit [31:0] log_entry1;
  bit [31:0] log_entry2;

  function automatic bit reg_at(bit [11:0] addr, bit [11:0] offset);
    return addr[11:2] == offset[11:2];
  endfunction

  // a split shows as a short burst up to a page boundary and the same ID going on from there
  function automatic void burst(bit write, bit [3:0] id, bit [31:0] addr, bit [7:0] len);
    bit [31:0] last_end;
    last_end = page_end[write][id];
    if (addr % PAGE_BYTES == 0 && addr == last_end && page_beats[write][id] + len + 1 <= 16)
      split_cov.sample(write);
    page_end[write][id]   = addr + (len + 1) * N;
    page_beats[write][id] = len + 1;
  endfunction

  always @(posedge clk or negedge sys.rst_n) begin
    if (!sys.rst_n) begin
      // sampled at the clock edge after the fall, once the counters have been cleared
      if (!in_reset) reset_busy = reads_open + writes_open != 0;
      else if (reset_pending) reset_cov.sample(reset_busy);
      reset_pending = !in_reset;
      in_reset = 1;
      reset_seen = 1;
      since_release = 0;
      bank_second = '{default: 0};
      last_lstat = 0;
      abort_window = 0;
      reads_open = 0;
      writes_open = 0;
      burst_open = '0;
      page_end = '{default: '{default: 0}};
      page_beats = '{default: '{default: 0}};
    end else if (!reset_seen || since_release < 2) begin
      // before the first reset and until the block leaves reset two edges after the release
      if (reset_pending) reset_cov.sample(reset_busy);
      reset_pending = 0;
      if (reset_seen) since_release++;
      in_reset = 0;
    end else begin
      // layers and tiles
      if (probe.layer_start)
        layer_cov.sample(
            probe.cfg_r,
            probe.cfg_stride2,
            probe.cfg_pad_top,
            probe.cfg_pad_left,
            probe.cfg_c % N == 0,
            probe.cfg_k % N == 0,
            (probe.cfg_h_out * probe.cfg_w_out) % TILE_PIX != 0,
            probe.cfg_raw,
            probe.cfg_relu,
            probe.cfg_passes <= 32
        );
      if (probe.job_valid && probe.job_ready) bank_second[probe.job_bank] = probe.job_retry;
      if (probe.vrd_valid && probe.vrd_ready) begin
        verdict_cov.sample(probe.vrd_kind, bank_second[probe.vrd_bank]);
        if (bank_second[probe.vrd_bank]) retry_cov.sample(probe.vrd_kind);
      end

      // register accesses
      if (abort_window > 0) begin
        abort_window--;
        if (probe.cmd_abort) begin
          abort_cov.sample(0);
          abort_window = 0;
        end else if (abort_window == 0) abort_cov.sample(2);
      end
      if (apb.psel && apb.penable && apb.pready) begin
        if (apb.pwrite && reg_at(apb.paddr, REG_CTRL) && apb.pwdata[CTRL_ABORT]) begin
          if (probe.cmd_abort) abort_cov.sample(1);
          else abort_window = 4;
        end
        if (apb.pwrite && reg_at(apb.paddr, REG_QUEUE_PUSH) && apb.pslverr)
          push_cov.sample(apb.pwdata[5:0] != 0);
        if (!apb.pwrite && reg_at(apb.paddr, REG_LAYER_STATUS) && apb.prdata != last_lstat) begin
          status_cov.sample(apb.prdata[LSTAT_CODE_LSB+:LSTAT_CODE_W]);
          last_lstat = apb.prdata;
        end
        if (!apb.pwrite && reg_at(apb.paddr, REG_IRQ_STATUS)) irq_cov.sample(apb.prdata[3:0]);
        if (!apb.pwrite && reg_at(apb.paddr, REG_LOG_ENTRY1)) log_entry1 = apb.prdata;
        if (!apb.pwrite && reg_at(apb.paddr, REG_LOG_ENTRY2)) log_entry2 = apb.prdata;
        if (!apb.pwrite && reg_at(apb.paddr, REG_LOG_ENTRY3) && apb.prdata[OUT_SYNDROME_BIT] &&
            log_entry1[LOG_KIND_LSB+:VRD_W] == VRD_CHECKER)
          out_check_cov.sample(log_entry1[LOG_RETRY_BIT], log_entry2 % TILE_PIX == 0);
      end

      // bus
      if (axi.arvalid && !axi.arready) backpressure_cov.sample(0);
      if (axi.awvalid && !axi.awready) backpressure_cov.sample(1);
      if (axi.wvalid && !axi.wready) backpressure_cov.sample(2);
      if (!axi.rvalid && burst_open != 0) backpressure_cov.sample(3);
      if (axi.bvalid && !axi.bready) backpressure_cov.sample(4);
      if (axi.arvalid && axi.arready) begin
        reads_open++;
        burst(0, axi.arid, axi.araddr, axi.arlen);
      end
      if (axi.awvalid && axi.awready) begin
        writes_open++;
        burst(1, axi.awid, axi.awaddr, axi.awlen);
      end
      if (axi.rvalid && axi.rready) begin
        for (int id = 0; id < 16; id++)
        if (id != axi.rid && burst_open[id]) begin
          interleave_cov.sample(axi.rid);
          break;
        end
        burst_open[axi.rid] = !axi.rlast;
        if (axi.rresp[1]) bus_error_cov.sample({1'b0, axi.rid[1:0], axi.rresp[0]});
        if (axi.rlast) reads_open--;
      end
      if (axi.bvalid && axi.bready) begin
        if (axi.bresp[1]) bus_error_cov.sample({3'b100, axi.bresp[0]});
        writes_open--;
      end
    end
  end
endmodule

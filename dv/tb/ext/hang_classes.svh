  // a model that takes every verdict as the block reports it, for upsets whose verdict depends on
  // their exact timing
  class mnt_free_model extends mnt_fault_model;
    bit free;

    function new(mnt_layer_cfg cfg);
      super.new(cfg);
    endfunction

    virtual function mnt_verdict predict(int g, int t, mnt_acc_fault faults[$],
                                         bit [3:0] check_bits, bit full = 0);
      mnt_fault_record rec;
      int tile;
      if (!free) return super.predict(g, t, faults, check_bits, full);
      tile = tile_index(g, t);
      rec = new();
      rec.tile = tile;
      rec.attempt = attempts.exists(tile) ? attempts[tile] : 0;
      attempts[tile] = rec.attempt + 1;
      rec.v = new();
      rec.v.kind = tb.dut.acc_cmd_vrd_kind;
      rec.v.lane = int'(tb.dut.acc_cmd_vrd_lane);
      rec.v.pixel = int'(tb.dut.acc_cmd_vrd_pixel);
      rec.v.syndrome = tb.dut.acc_cmd_vrd_syndrome;
      record(rec);
      return rec.v;
    endfunction
  endclass

  // tile jobs without a verdict, last passes, the quiet cycles of the stall bound and the rise of
  // the clean abort, sampled in the middle of every cycle
  class mnt_progress_watch;
    virtual mnt_probe_if vif;
    virtual mnt_axi_if axi_vif;
    mnt_axi_mem axi;
    mnt_scoreboard sb;
    int n;
    longint cycle;
    mnt_layer cur;

    // jobs issued and not yet answered by a verdict, oldest first
    int open_tile[$];
    bit open_retry[$];
    int bank_tile[2];
    bit bank_retry[2];
    bit bank_busy[2];
    int bank_pass[2];
    int bank_pixels[2];
    int jobs[2];

    // last pass of each bank: start and the cycle of its last pixel
    event pass_started;
    int pass_bank;
    int pass_tile;
    bit pass_retry;
    int pass_index;
    int pass_pixels;

    // stall bound as the interface specification counts it
    int quiet;
    bit abort_q;
    longint abort_at;
    int quiet_at_abort;
    bit oldest_valid;
    int oldest_tile;
    bit oldest_retry;
    int abort_tile[$];
    bit abort_retry[$];

    // the verdict rule of the command processor: a tile whose last pixel the feeder reported, or
    // whose end the array reported, while its bank held it and no older tile was still open,
    // decided in the order of the issue
    bit armed[2];
    bit taken_q[2];
    bit newest;
    bit refusal_pending;
    bit refusal_seen;
    int refusal_index;
    bit refusal_has_tile;
    int refusal_tile;
    bit refusal_retry;
    int pending_index;
    bit pending_has_tile;
    int pending_tile;
    bit pending_retry;

    function new(virtual mnt_probe_if vif, virtual mnt_axi_if axi_vif, mnt_axi_mem axi,
                 mnt_scoreboard sb, int n);
      this.vif = vif;
      this.axi_vif = axi_vif;
      this.axi = axi;
      this.sb = sb;
      this.n = n;
    endfunction

    function void clear();
      open_tile.delete();
      open_retry.delete();
      bank_busy = '{0, 0};
      quiet = 0;
      abort_q = 0;
      abort_at = -1;
      oldest_valid = 0;
      abort_tile.delete();
      abort_retry.delete();
      armed = '{0, 0};
      taken_q = '{0, 0};
      newest = 0;
      refusal_pending = 0;
      refusal_seen = 0;
    endfunction

    function int history_size();
      mnt_fault_model m;
      if (cur == null || !$cast(m, cur.model)) return 0;
      return m.history.size();
    endfunction

    function void sample();
      int pix, tile, b;
      bit active, report, report_bank, ended, ended_bank, accept;
      bit feeding[2];
      bit open[2];
      bit waits[2];
      bit first[2];
      bit taken[2];
      if (vif.layer_start === 1'b1) begin
        cur = sb.cur;
        clear();
      end
      active = 0;
      report = tb.dut.act_cmd_tile_fed === 1'b1;
      report_bank = tb.dut.act_cmd_tile_fed_bank === 1'b1;
      ended = tb.dut.arr_acc_end_valid === 1'b1;
      ended_bank = tb.dut.arr_acc_end_bank === 1'b1;
      taken = '{0, 0};

      // a bank is held from the issue of its job to the cycle after its verdict
      if (vif.job_valid === 1'b1) newest = vif.job_bank;
      for (int i = 0; i < 2; i++)
        feeding[i] = bank_busy[i] || taken_q[i] || (vif.job_valid === 1'b1 && vif.job_bank == i);

      // a refusal counts when no abort has begun by the next cycle
      if (refusal_pending && vif.cmd_abort !== 1'b1) begin
        refusal_seen = 1;
        refusal_index = pending_index;
        refusal_has_tile = pending_has_tile;
        refusal_tile = pending_tile;
        refusal_retry = pending_retry;
      end
      refusal_pending = 0;
      if (vif.job_valid === 1'b1 && vif.job_ready === 1'b1 && cur != null) begin
        pix = vif.job_oy * cur.cfg.w_out + vif.job_ox;
        tile = vif.job_kgroup * cur.model.tiles + pix / cur.model.tile_pix;
        b = vif.job_bank;
        bank_tile[b] = tile;
        bank_retry[b] = vif.job_retry;
        bank_busy[b] = 1;
        bank_pixels[b] = vif.job_pixels;
        jobs[b]++;
        open_tile.push_back(tile);
        open_retry.push_back(vif.job_retry);
      end
      if (vif.vrd_valid === 1'b1 && vif.vrd_ready === 1'b1) begin
        active = 1;
        b = vif.vrd_bank;
        accept = feeding[b] && armed[b] && (!(armed[1-b] && feeding[1-b]) || newest != b);
        if (!accept && vif.cmd_abort !== 1'b1 && !refusal_seen && cur != null) begin
          refusal_pending = 1;
          pending_index = history_size();
          pending_has_tile = bank_busy[b];
          pending_tile = bank_tile[b];
          pending_retry = bank_retry[b];
        end
        armed[b] = 0;
        taken[b] = 1;
        if (bank_busy[b])
          foreach (open_tile[i])
          if (open_tile[i] == bank_tile[b] && open_retry[i] == bank_retry[b]) begin
            open_tile.delete(i);
            open_retry.delete(i);
            break;
          end
        bank_busy[b] = 0;
      end
      // neither report arms the newer tile while the older one is open and has not ended
      for (int i = 0; i < 2; i++) begin
        open[i] = feeding[i] && !taken[i] && !taken_q[i];
        waits[i] = open[i] && !armed[i];
      end
      for (int i = 0; i < 2; i++) first[i] = !(waits[1-i] && newest == i);
      for (int i = 0; i < 2; i++) begin
        if ((report && report_bank == i && open[i] && first[i]) ||
            (ended && ended_bank == i && waits[i] && first[i]))
          armed[i] = 1;
        else if (!feeding[i]) armed[i] = 0;
      end
      taken_q = taken;

      if (tb.dut.act_wgt_pass_start === 1'b1 && cur != null) begin
        active = 1;
        b = int'(tb.dut.act_arr_bank);
        if (tb.dut.act_arr_tile_first === 1'b1) bank_pass[b] = 0;
        else bank_pass[b]++;
        if (bank_busy[b]) begin
          pass_bank = b;
          pass_tile = bank_tile[b];
          pass_retry = bank_retry[b];
          pass_index = bank_pass[b];
          pass_pixels = bank_pixels[b];
          ->pass_started;
        end
      end
      if (axi_vif.arvalid || axi_vif.awvalid || axi_vif.wvalid || axi_vif.rvalid ||
          axi_vif.bvalid || axi.rd_q.size() != 0 || axi.wr_q.size() != 0 || axi.b_q.size() != 0 ||
          axi.wr_out != 0)
        active = 1;
      quiet = active ? 0 : quiet + 1;
      if (vif.cmd_abort === 1'b1 && !abort_q) begin
        abort_at = cycle;
        quiet_at_abort = quiet;
        oldest_valid = open_tile.size() != 0;
        abort_tile = open_tile;
        abort_retry = open_retry;
        if (oldest_valid) begin
          oldest_tile  = open_tile[0];
          oldest_retry = open_retry[0];
        end
      end
      abort_q = vif.cmd_abort === 1'b1;
    endfunction

    task run();
      forever begin
        @(negedge vif.clk);
        cycle++;
        if (vif.rst_n !== 1'b1) clear();
        else sample();
      end
    endtask
  endclass

  // outcome classes of the record upsets
  localparam int OUT_WRITTEN = 0;
  localparam int OUT_RETRIED = 1;
  localparam int OUT_UNCORR_CHECKER = 2;
  localparam int OUT_UNCORR_TIMEOUT = 3;
  localparam int OUT_WRONG = 4;
  localparam int OUTCOMES = 5;

  function automatic string outcome_name(int outcome);
    case (outcome)
      OUT_WRITTEN: return "written, no retry";
      OUT_RETRIED: return "retried and written";
      OUT_UNCORR_CHECKER: return "UNCORRECTABLE, CHECKER twice";
      OUT_UNCORR_TIMEOUT: return "UNCORRECTABLE, TIMEOUT";
      default: return "wrong outcome";
    endcase
  endfunction

  function automatic string record_field_name(int field);
    case (field)
      0: return "exp_valid_q";
      1: return "exp_first_q";
      2: return "rec_q";
      3: return "wr_ptr_q";
      4: return "exp_idx_q";
      5: return "exp_par_q";
      6: return "pixel_q";
      default: return "?";
    endcase
  endfunction

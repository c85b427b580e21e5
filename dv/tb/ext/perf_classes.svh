  // verdict latency of every tile, from the array sideband and the verdict port
  class mnt_verdict_latency;
    virtual mnt_probe_if vif;
    int n;
    int limit = prm::VERDICT_MAX_LAT;
    longint cycle;
    bit vrd_held;
    bit aborted;

    // per bank: job issued, last accumulation seen
    int last_pixel[2];
    bit armed[2];
    bit done[2];
    longint t_done[2];

    // results
    int tiles;
    int skipped;
    int over;
    int worst;
    time worst_time;

    function new(virtual mnt_probe_if vif, int n);
      this.vif = vif;
      this.n   = n;
    endfunction

    function void clear();
      armed    = '{0, 0};
      done     = '{0, 0};
      vrd_held = 0;
      aborted  = 0;
    endfunction

    function void pending_check(string when);
      for (int b = 0; b < 2; b++)
      if (done[b] && !aborted)
        mnt_report::error($sformatf(
                          "verdict latency: bank %0d has no verdict %0d cycles after its last accumulation, %s",
                          b,
                          cycle - t_done[b],
                          when
                          ));
    endfunction

    function void job();
      int b;
      b = vif.job_bank;
      if (done[b] && !aborted)
        mnt_report::error($sformatf(
                          "verdict latency: tile job into bank %0d, whose tile has no verdict", b));
      last_pixel[b] = int'(vif.job_pixels) - 1;
      armed[b] = 1;
      done[b] = 0;
    endfunction

    // the checksum lane takes a pixel n cycles after the lane-0 sideband
    function void sideband();
      int b;
      b = int'(tb.dut.arr_acc_bank);
      if (!armed[b] || int'(tb.dut.arr_acc_pixel) != last_pixel[b]) return;
      armed[b] = 0;
      done[b] = 1;
      t_done[b] = cycle + n;
    endfunction

    // a tile whose passes were cut by an abort or whose sideband failed its check is not timed
    function void verdict();
      int b, latency;
      b = vif.vrd_bank;
      if (!done[b]) begin
        if (aborted || vif.vrd_kind == VRD_CHECKER) skipped++;
        else
          mnt_report::error($sformatf(
                            "verdict latency: verdict for bank %0d before the last accumulation of its tile",
                            b
                            ));
        armed[b] = 0;
        return;
      end
      done[b] = 0;
      latency = int'(cycle - t_done[b]);
      tiles++;
      if (latency > worst || tiles == 1) begin
        worst = latency;
        worst_time = $time;
      end
      if (latency < 0)
        mnt_report::error($sformatf(
                          "verdict latency: bank %0d verdict %0d cycles before the checksum lane's last pixel",
                          b,
                          -latency
                          ));
      else if (latency > limit) begin
        over++;
        mnt_report::error($sformatf(
                          "verdict latency: bank %0d verdict %0d cycles after the last accumulation, limit %0d",
                          b,
                          latency,
                          limit
                          ));
      end
    endfunction

    task run();
      clear();
      wait (vif.rst_n === 1'b0);
      forever begin
        @(posedge vif.clk);
        cycle++;
        if (vif.rst_n !== 1'b1) clear();
        else begin
          if (vif.layer_start === 1'b1) begin
            pending_check("at the next layer start");
            clear();
          end
          if (vif.cmd_abort === 1'b1) aborted = 1;
          if (vif.job_valid === 1'b1 && vif.job_ready === 1'b1) job();
          if (tb.dut.arr_acc_valid === 1'b1 && tb.dut.arr_acc_tile_last === 1'b1) sideband();
          if (vif.vrd_valid === 1'b1 && !vrd_held) verdict();
          vrd_held = vif.vrd_valid === 1'b1 && vif.vrd_ready !== 1'b1;
        end
      end
    endtask

    function void report();
      string text;
      pending_check("at the end of the test");
      text = $sformatf("verdict latency: worst %0d cycles over %0d tiles", worst, tiles);
      if (tiles != 0) text = {text, $sformatf(" (limit %0d, worst at %0t)", limit, worst_time)};
      if (skipped != 0) text = {text, $sformatf(", %0d tiles after an abort or CHECKER not timed", skipped)};
      mnt_report::note(text);
      mnt_report::check(over == 0, $sformatf(
                        "verdict latency: %0d tiles over %0d cycles", over, limit));
    endfunction
  endclass

  // cycle-by-cycle record of one layer from top-level wires, for the utilization breakdown
  class mnt_layer_timeline;
    typedef enum int {
      IDLE_PAD,
      IDLE_NO_JOB,
      IDLE_WGT_REQ,
      IDLE_SHADOW,
      IDLE_INPUT,
      IDLE_VERDICT,
      IDLE_FEEDER,
      IDLE_CAUSES
    } idle_cause;

    virtual mnt_probe_if vif;
    virtual mnt_axi_if axi;
    int n;
    bit [31:0] desc_addr;
    int passes;
    bit active;
    bit stop;
    bit trace;
    longint cycle;

    // marks, cycle numbers, -1 until seen
    longint t_desc;
    longint t_start;
    longint t_first_wload_done;
    longint t_first_pload_done;
    longint t_first_act_ar;
    longint t_last_act_r;
    longint t_first_job;
    longint t_first_pass;
    longint t_last_pixel;
    longint t_last_verdict;
    longint t_last_drain;
    longint t_last_bank_free;
    longint t_last_b;

    // array occupancy
    longint pixel_cycles;
    int pass_count;
    int tile_count;
    longint pass_end;

    // idle cycles inside the compute span by what the feeder waits for, held until the next
    // pass start so that the tail after the last pass is left out
    longint idle[IDLE_CAUSES];
    longint pending[IDLE_CAUSES];
    longint gap_tile;
    longint gap_pass;
    longint worst_gap_tile;
    longint worst_gap_pass;

    // feeder state seen from outside
    int jobs;
    int started;
    int tile_passes;
    int cur_len;
    int job_len[2];
    bit req_done;
    longint t_syn_done;
    bit vrd_held;

    // weight loads
    longint wload_req[$];
    longint wload_done[$];

    // reads per client: bursts, beats, beats requested and not yet returned
    int rd_bursts[4];
    longint rd_beats[4];
    int rd_open[4];
    int rd_open_max[4];
    longint rd_busy[4];
    longint rd_held[4];
    longint rd_first[4];
    longint rd_last[4];

    // drains: bank reads and the write path into the DMA
    int drains;
    longint drain_reads;
    longint drain_busy;
    longint wd_stall;
    longint wr_stall;
    int banks_freed;

    function new(virtual mnt_probe_if vif, virtual mnt_axi_if axi, int n, bit [31:0] desc_addr,
                 int passes);
      this.vif = vif;
      this.axi = axi;
      this.n = n;
      this.desc_addr = desc_addr;
      this.passes = passes;
      t_desc = -1;
      t_start = -1;
      t_first_wload_done = -1;
      t_first_pload_done = -1;
      t_first_act_ar = -1;
      t_last_act_r = -1;
      t_first_job = -1;
      t_first_pass = -1;
      t_last_pixel = -1;
      t_last_verdict = -1;
      t_last_drain = -1;
      t_last_bank_free = -1;
      t_last_b = -1;
      t_syn_done = -1;
    endfunction

    function void idle_cycle();
      if (t_first_pass < 0 || cycle < pass_end) return;
      if (cur_len < prm::PASS_MIN_PERIOD && cycle < pass_end + prm::PASS_MIN_PERIOD - cur_len)
        pending[IDLE_PAD]++;
      else if (tile_passes == passes && jobs == started) pending[IDLE_NO_JOB]++;
      else if (tb.dut.act_wgt_req_valid === 1'b1 && tb.dut.wgt_act_req_ready !== 1'b1)
        pending[IDLE_WGT_REQ]++;
      else if (req_done && tb.dut.wgt_act_shadow_ready !== 1'b1) pending[IDLE_SHADOW]++;
      else if (rd_open[prm::CLIENT_ACT] > 0) pending[IDLE_INPUT]++;
      else pending[IDLE_FEEDER]++;
    endfunction

    // a pass start closes the gap before it
    function void pass_start();
      longint gap = 0;
      bit first, last;
      int b;
      first = tb.dut.act_arr_tile_first === 1'b1;
      last = tb.dut.act_arr_tile_last === 1'b1;
      b = int'(tb.dut.act_arr_bank);
      if (t_first_pass >= 0) begin
        gap = cycle - pass_end;
        if (cur_len < prm::PASS_MIN_PERIOD) gap -= prm::PASS_MIN_PERIOD - cur_len;
        if (gap < 0) gap = 0;
        if (first) begin
          gap_tile += gap;
          if (gap > worst_gap_tile) worst_gap_tile = gap;
        end else begin
          gap_pass += gap;
          if (gap > worst_gap_pass) worst_gap_pass = gap;
        end
      end else t_first_pass = cycle;

      // a feeder wait that ends right after a verdict was taken counts as a verdict wait
      if (last && t_syn_done >= 0 && cycle - t_syn_done <= 2) begin
        pending[IDLE_VERDICT] += pending[IDLE_FEEDER];
        pending[IDLE_FEEDER] = 0;
      end
      foreach (idle[i]) idle[i] += pending[i];
      pending = '{default: 0};

      if (first) begin
        started++;
        tile_count++;
        tile_passes = 0;
        if (trace)
          mnt_report::note($sformatf(
                           "timeline: tile %0d first pass at %0d, bank %0d, %0d pixels, %0d cycles after the previous pass",
                           tile_count - 1,
                           cycle - t_desc,
                           b,
                           job_len[b],
                           gap
                           ));
      end
      tile_passes++;
      pass_count++;
      cur_len = job_len[b];
      pass_end = cycle + cur_len;
      req_done = 0;
    endfunction

    function void sample();
      if (axi.arvalid === 1'b1 && axi.arid == 0 && axi.araddr == desc_addr && t_desc < 0) begin
        t_desc = cycle;
        active = 1;
      end
      if (!active) return;
      if (vif.layer_start === 1'b1 && t_start < 0) t_start = cycle;
      if (vif.wload_valid === 1'b1 && vif.wload_ready === 1'b1) wload_req.push_back(cycle);
      if (tb.dut.wgt_cmd_load_done === 1'b1) begin
        wload_done.push_back(cycle);
        if (t_first_wload_done < 0) t_first_wload_done = cycle;
      end
      if (tb.dut.out_cmd_param_done === 1'b1 && t_first_pload_done < 0) t_first_pload_done = cycle;
      if (tb.dut.cmd_dma_rd_valid === 1'b1 && tb.dut.dma_cmd_rd_ready !== 1'b1) rd_held[0]++;
      if (tb.dut.out_dma_rd_valid === 1'b1 && tb.dut.dma_out_rd_ready !== 1'b1) rd_held[1]++;
      if (tb.dut.wgt_dma_rd_valid === 1'b1 && tb.dut.dma_wgt_rd_ready !== 1'b1) rd_held[2]++;
      if (tb.dut.act_dma_rd_valid === 1'b1 && tb.dut.dma_act_rd_ready !== 1'b1) rd_held[3]++;
      if (axi.arvalid === 1'b1 && axi.arready === 1'b1 && axi.arid < 4) read_address();
      if (axi.rvalid === 1'b1 && axi.rready === 1'b1 && axi.rid < 4) read_beat();
      foreach (rd_open[id]) if (rd_open[id] > 0) rd_busy[id]++;
      if (vif.job_valid === 1'b1 && vif.job_ready === 1'b1) begin
        if (t_first_job < 0) t_first_job = cycle;
        jobs++;
        job_len[vif.job_bank] = int'(vif.job_pixels);
      end
      if (tb.dut.act_wgt_req_valid === 1'b1 && tb.dut.wgt_act_req_ready === 1'b1) req_done = 1;
      if (tb.dut.acc_act_syn_done === 1'b1) t_syn_done = cycle;
      if (tb.dut.act_wgt_pass_start === 1'b1) pass_start();
      if (tb.dut.act_arr_valid === 1'b1) begin
        pixel_cycles++;
        t_last_pixel = cycle;
      end else idle_cycle();
      if (vif.vrd_valid === 1'b1 && !vrd_held) t_last_verdict = cycle;
      vrd_held = vif.vrd_valid === 1'b1 && vif.vrd_ready !== 1'b1;
      drain();
      if (axi.bvalid === 1'b1 && axi.bready === 1'b1) t_last_b = cycle;
    endfunction

    function void read_address();
      int id;
      id = axi.arid;
      if (rd_bursts[id] == 0) rd_first[id] = cycle;
      rd_bursts[id]++;
      rd_beats[id] += axi.arlen + 1;
      rd_open[id] += axi.arlen + 1;
      if (rd_open[id] > rd_open_max[id]) rd_open_max[id] = rd_open[id];
      if (id == prm::CLIENT_ACT && t_first_act_ar < 0) t_first_act_ar = cycle;
    endfunction

    function void read_beat();
      int id;
      id = axi.rid;
      rd_open[id]--;
      rd_last[id] = cycle;
      if (id == prm::CLIENT_ACT) t_last_act_r = cycle;
    endfunction

    // a drain is busy from its job to the free of its bank
    function void drain();
      if (tb.dut.cmd_out_drain_valid === 1'b1 && tb.dut.out_cmd_drain_ready === 1'b1) begin
        t_last_drain = cycle;
        drains++;
        if (trace) mnt_report::note($sformatf("timeline: drain job at %0d", cycle - t_desc));
      end
      if (drains > banks_freed) drain_busy++;
      if (tb.dut.out_acc_rd_en === 1'b1) drain_reads++;
      if (tb.dut.out_dma_wd_valid === 1'b1 && tb.dut.dma_out_wd_ready !== 1'b1) wd_stall++;
      if (tb.dut.out_dma_wr_valid === 1'b1 && tb.dut.dma_out_wr_ready !== 1'b1) wr_stall++;
      if (tb.dut.out_cmd_bank_free === 1'b1) begin
        t_last_bank_free = cycle;
        banks_freed++;
        if (trace)
          mnt_report::note($sformatf(
                           "timeline: bank %0d free at %0d", tb.dut.out_cmd_bank_free_bank, cycle - t_desc));
      end
    endfunction

    task run();
      while (!stop) begin
        @(posedge vif.clk);
        cycle++;
        if (vif.rst_n === 1'b1) sample();
      end
    endtask

    function longint span();
      return t_last_b - t_desc + 1;
    endfunction

    function string since(longint t, longint from);
      if (t < 0 || from < 0) return "never";
      return $sformatf("%0d", t - from);
    endfunction

    function void report(string name);
      longint idle_span, tail;
      mnt_report::note($sformatf(
                       "%s: descriptor AR at cycle 0, layer start %s, first weight load done %s, first parameter load done %s",
                       name,
                       since(t_start, t_desc),
                       since(t_first_wload_done, t_desc),
                       since(t_first_pload_done, t_desc)
                       ));
      mnt_report::note($sformatf(
                       "%s: input read from %s to %s, first tile job %s, first pass %s",
                       name,
                       since(t_first_act_ar, t_desc),
                       since(t_last_act_r, t_desc),
                       since(t_first_job, t_desc),
                       since(t_first_pass, t_desc)
                       ));
      idle_span = t_last_pixel + 1 - t_first_pass - pixel_cycles;
      mnt_report::note($sformatf(
                       "%s: %0d tiles, %0d passes, %0d pixel cycles, %0d idle cycles from the first pass to the last pixel",
                       name,
                       tile_count,
                       pass_count,
                       pixel_cycles,
                       idle_span
                       ));
      mnt_report::note($sformatf(
                       "%s: idle by cause: short-pass padding %0d, no tile job %0d, weight request %0d, shadow load %0d, input load %0d, last pass after a verdict %0d, other feeder waits %0d",
                       name,
                       idle[IDLE_PAD],
                       idle[IDLE_NO_JOB],
                       idle[IDLE_WGT_REQ],
                       idle[IDLE_SHADOW],
                       idle[IDLE_INPUT],
                       idle[IDLE_VERDICT],
                       idle[IDLE_FEEDER]
                       ));
      mnt_report::note($sformatf(
                       "%s: gaps before a tile's first pass %0d (worst %0d), between passes of a tile %0d (worst %0d)",
                       name,
                       gap_tile,
                       worst_gap_tile,
                       gap_pass,
                       worst_gap_pass
                       ));
      tail = t_last_b - t_last_pixel;
      mnt_report::note($sformatf(
                       "%s: tail of %0d cycles after the last pixel: last verdict +%s, last drain job +%s, last bank free +%s, last write response +%s",
                       name,
                       tail,
                       since(t_last_verdict, t_last_pixel),
                       since(t_last_drain, t_last_pixel),
                       since(t_last_bank_free, t_last_pixel),
                       since(t_last_b, t_last_pixel)
                       ));
      for (int id = 0; id < 4; id++)
      if (rd_bursts[id] != 0)
        mnt_report::note($sformatf(
                         "%s: reads of client %0d: %0d bursts, %0d beats from %0d to %0d, %0.2f beats per cycle with reads outstanding, at most %0d beats outstanding, requests held by the DMA %0d cycles",
                         name,
                         id,
                         rd_bursts[id],
                         rd_beats[id],
                         rd_first[id] - t_desc,
                         rd_last[id] - t_desc,
                         real'(rd_beats[id]) / rd_busy[id],
                         rd_open_max[id],
                         rd_held[id]
                         ));
      mnt_report::note($sformatf(
                       "%s: %0d drains, %0d bank reads in %0d cycles from drain job to bank free (%0.2f cycles per pixel), write requests held by the DMA %0d cycles, write data %0d cycles",
                       name,
                       drains,
                       drain_reads,
                       drain_busy,
                       drain_reads == 0 ? 0.0 : real'(drain_busy) / drain_reads,
                       wr_stall,
                       wd_stall
                       ));
      for (int i = 0; i < wload_req.size() && i < wload_done.size(); i++)
      if (i < 3 || i == wload_req.size() - 1)
        mnt_report::note($sformatf(
                         "%s: weight load %0d requested at %0d, done at %0d (%0d cycles)",
                         name,
                         i,
                         wload_req[i] - t_desc,
                         wload_done[i] - t_desc,
                         wload_done[i] - wload_req[i]
                         ));
    endfunction
  endclass

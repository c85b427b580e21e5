    // new addresses at the port, with the edge at which their valid rose
    mnt_layer wreq_layer;
    tb_time wreq_t[$];
    tb_time addr_t[$];
    string addr_what[$];
    bit [31:0] pburst_addr[$];
    int pburst_len[$];
    int wreq_held;
    int wreq_held_runs;

    function void wreq_clear(mnt_layer l);
      wreq_layer = l;
      wreq_t.delete();
      addr_t.delete();
      addr_what.delete();
      pburst_addr.delete();
      pburst_len.delete();
      wreq_held = 0;
    endfunction

    task wreq_watch();
      bit ar_held, aw_held;
      bit [31:0] a;
      mnt_layer_cfg c;
      forever begin
        @(posedge sys.clk);
        if (sys.rst_n !== 1'b1) begin
          ar_held = 0;
          aw_held = 0;
          continue;
        end

        if (axi_vif.arvalid === 1'b1 && !ar_held) begin
          a = axi_vif.araddr;
          addr_t.push_back($time);
          addr_what.push_back($sformatf("read %h ID %0d", a, axi_vif.arid));
          if (wreq_layer != null) begin
            c = wreq_layer.cfg;
            if (a >= c.wgt_base && a < c.wgt_base + c.wgt_bytes()) wreq_t.push_back($time);
            if (a >= c.param_base && a < c.param_base + c.param_bytes()) begin
              pburst_addr.push_back(a - c.param_base);
              pburst_len.push_back(axi_vif.arlen);
            end
          end
        end
        if (axi_vif.awvalid === 1'b1 && !aw_held) begin
          addr_t.push_back($time);
          addr_what.push_back($sformatf("write %h", axi_vif.awaddr));
        end
        ar_held = axi_vif.arvalid === 1'b1 && axi_vif.arready !== 1'b1;
        aw_held = axi_vif.awvalid === 1'b1 && axi_vif.awready !== 1'b1;

        // weight request waiting inside the block, which the test needs at least once
        if (tb.dut.wgt_dma_rd_valid === 1'b1 && tb.dut.dma_wgt_rd_ready === 1'b0) wreq_held++;
      end
    endtask

    // weight requests in cycles after the descriptor handshake
    function void wreq_rel(mnt_layer l, ref int rel[$]);
      rel.delete();
      foreach (wreq_t[i]) rel.push_back(meet_cycles(wreq_t[i], l.t_desc_accept));
    endfunction

    // A copy repeats the reference run up to the cause, so every weight request before it must
    // come in the same cycle.
    function void wreq_same(mnt_layer l, int ref_rel[$], int cause, string what);
      int rel[$];
      wreq_rel(l, rel);
      foreach (rel[i]) begin
        if (rel[i] >= cause) break;
        if (i >= ref_rel.size() || rel[i] != ref_rel[i]) begin
          l.fail($sformatf("%s: weight request %0d in cycle %0d, the reference run had it in %0d",
                           what, i, rel[i], i < ref_rel.size() ? ref_rel[i] : -1));
          break;
        end
      end
    endfunction

    // after an aborted layer: no address after its end as LAYER_CYCLES gives it or later than 8
    // cycles after the cause, then a clean copy
    task wreq_next(mnt_layer_cfg shape, mnt_layer aborted, tb_time t_cause, string what);
      mnt_layer l;
      bit [31:0] length;
      tb_time t_end;
      rd(REG_LAYER_CYCLES, length);
      wr(REG_CTRL, 32'h1 << CTRL_RESUME);
      cycles(4);
      t_end = aborted.t_desc_valid + length * period;
      foreach (addr_t[i]) begin
        if (addr_t[i] > t_end)
          aborted.fail($sformatf("%s: %s issued %0d cycles after the layer's end", what,
                                 addr_what[i], meet_cycles(addr_t[i], t_end)));
        else if (addr_t[i] > t_cause + 8 * period)
          aborted.fail($sformatf("%s: %s issued %0d cycles after the cause", what, addr_what[i],
                                 meet_cycles(addr_t[i], t_cause)));
      end

      l = cov_twin(shape, meet_index++);
      wreq_clear(null);
      push(l);
      finish_layer(l, CODE_OK);
      recover();
    endtask

    function int wreq_distance(int a, int b);
      return a > b ? a - b : b - a;
    endfunction

    // The round-robin pointer and the weight slot ring carry over from one layer to the next,
    // so every run starts from reset to give each copy the timing of the reference run.
    task wreq_reset();
      reset();
      wr(REG_IRQ_ENABLE, irq_enable);
    endtask

    // requests 0 sweeps every weight request of the layer
    task wreq_sweep(mnt_layer_cfg shape, int requests, bit decerr);
      mnt_layer l;
      mnt_err_range range;
      int rel[$], pbeat_rel[$], pbeat_off[$];
      int offset, nearest, burst, acted, first, last, placed, seen;
      bit [31:0] a, ea;
      bit [31:0] burst_addr[$];
      tb_time target;
      string what, near;

      // reference run without a cause
      wreq_reset();
      l = cov_twin(shape, meet_index++);
      mnt_report::note({"reference ", l.cfg.str()});
      meet_clear();
      wreq_clear(l);
      push(l);
      finish_layer(l, CODE_OK);
      if (hung) begin
        recover();
        return;
      end
      wreq_rel(l, rel);
      what = "";
      foreach (rel[i]) what = {what, $sformatf(" %0d", rel[i])};
      mnt_report::note($sformatf("%s: weight requests in cycles%s after the descriptor handshake",
                                 l.name, what));
      mnt_report::note($sformatf("%s: weight request held inside the block for %0d cycles",
                                 l.name, wreq_held));
      if (wreq_held > 0) wreq_held_runs++;
      if (requests == 0) requests = rel.size();
      mnt_report::check(requests > 0 && rel.size() >= requests, $sformatf(
                        "%s: %0d weight requests, the sweep needs %0d", l.name, rel.size(),
                        requests));
      if (requests == 0 || rel.size() < requests) return;

      // handshake of every parameter beat and the start of its burst
      for (int i = 0; i < l.cfg.param_bytes() / n; i++) begin
        a = l.cfg.param_base + i * n;
        if (!meet_errs.rd_at.exists(a)) continue;
        burst = -1;
        foreach (pburst_addr[j])
        if (i * n >= pburst_addr[j] && i * n < pburst_addr[j] + (pburst_len[j] + 1) * n) burst = j;
        if (burst < 0) begin
          l.fail($sformatf("parameter beat %h read without a burst of its own", a));
          continue;
        end
        pbeat_off.push_back(i * n);
        pbeat_rel.push_back(meet_cycles(meet_errs.rd_at[a], l.t_desc_accept));
        burst_addr.push_back(pburst_addr[burst]);
      end

      // CTRL.ABORT in every cycle from 8 before to 2 after each of the first weight requests,
      // once per cycle where their windows overlap
      for (int cause = rel[0] - 8; cause <= rel[requests-1] + 2; cause++) begin
        near = "";
        for (int r = 0; r < requests; r++)
        if (cause >= rel[r] - 8 && cause <= rel[r] + 2)
          near = {near, $sformatf(", %0d from weight request %0d (cycle %0d)", cause - rel[r], r,
                                  rel[r])};
        if (near == "") continue;
        wreq_reset();
        l = cov_twin(shape, meet_index++);
        meet_clear();
        wreq_clear(l);
        push(l);
        wait_started(l);

        // the access phase comes three edges after the call
        target = l.t_desc_accept + longint'(cause - 3) * period;
        while ($time < target) @(posedge sys.clk);
        wr(REG_CTRL, 32'h1 << CTRL_ABORT);
        cycles(1);
        seen = meet_cycles(meet_abort_t, l.t_desc_accept);
        what = {$sformatf("ABORT in cycle %0d", seen), near};
        mnt_report::note({l.name, ": ", what});
        if (seen != cause) l.fail($sformatf("%s, aimed at cycle %0d", what, cause));
        finish_layer(l, CODE_ABORTED);
        if (hung) begin
          recover();
          continue;
        end
        wreq_same(l, rel, seen, what);
        wreq_next(shape, l, meet_abort_t, what);
      end

      // DECERR on each parameter beat whose error is acted on during the weight loads
      if (!decerr) return;
      first = rel[0] - 8;
      last = rel[rel.size()-1] + 2;
      placed = 0;
      foreach (pbeat_rel[i]) begin
        acted = pbeat_rel[i] + 2;
        if (acted < first || acted > last) continue;
        placed++;
        nearest = 0;
        foreach (rel[j])
        if (wreq_distance(acted, rel[j]) < wreq_distance(acted, rel[nearest])) nearest = j;
        wreq_reset();
        l = cov_twin(shape, meet_index++);
        a = l.cfg.param_base + pbeat_off[i];
        range = new(a, a + n, 0, RESP_DECERR);
        axi.err_ranges.push_back(range);
        near = $sformatf("%0d from weight request %0d (cycle %0d)", acted - rel[nearest], nearest,
                         rel[nearest]);
        what = $sformatf("DECERR on parameter beat %h acted on in cycle %0d, %s", a, acted, near);
        mnt_report::note({l.name, ": ", what});
        meet_clear();
        wreq_clear(l);
        push(l);
        finish_layer(l, CODE_RD_DECERR);
        axi.err_ranges.delete();
        if (hung) begin
          recover();
          continue;
        end
        offset = meet_errs.rd_t == 0 ? -1 : meet_cycles(meet_errs.rd_t, l.t_desc_accept);
        if (offset != pbeat_rel[i])
          l.fail($sformatf("%s: error response in cycle %0d, the reference run had the beat in %0d",
                           what, offset, pbeat_rel[i]));
        ea = l.cfg.param_base + burst_addr[i];
        meet_status(l, CODE_RD_DECERR, prm::CLIENT_PARAM, ea, what);
        wreq_same(l, rel, acted, what);
        wreq_next(shape, l, meet_errs.rd_t, what);
      end
      mnt_report::check(placed > 0, $sformatf(
                        "no parameter beat is read between cycles %0d and %0d", first - 2,
                        last - 2));
    endtask

    // 3x3 layer of 10 x 10 pixels at N = 8 with fixed page offsets. The placement was chosen by
    // trial so that the third weight request waits inside the block after a reset, which most
    // random placements do not give.
    function mnt_layer_cfg wreq_held_shape();
      mnt_layer_cfg shape;
      bit [31:0] page;
      shape = new_cfg();
      shape.set_conv(16, 16, 3, 1, 1, 10, 10);
      shape.layer_id = new_id();
      page = alloc.take(5 * 4096, 4096, rng);
      shape.in_plane = 80;
      shape.in_row = 168;
      shape.out_plane = 800;
      shape.out_row = 80;
      shape.desc_addr = page + 32'h0080;
      shape.in_base = page + 32'h0e28;
      shape.wgt_base = page + 32'h2440;
      shape.param_base = page + 32'h3bd0;
      shape.out_base = page + 32'h48a0;
      return shape;
    endfunction

    task test_abort_wreq();
      mnt_layer_cfg shape, wide, held;
      meet_start();
      sweep_memory();
      set_irq_enable(4'h3);
      fork
        wreq_watch();
      join_none

      // every weight request of the 6 x 10 layer at N = 8 and the first four of the 10 x 10
      // one, the first four at N = 32, where K = 160 only aborts. Every shape is placed first,
      // so that its addresses do not depend on the runs.
      shape = new_cfg();
      if (n == 8) shape.set_conv(16, 16, 3, 1, 1, 6, 10);
      else shape.set_conv(32, 64, 1, 1, 0, 25, 5);
      place(shape);
      if (n == 8) held = wreq_held_shape();
      if (n == 32) begin
        wide = new_cfg();
        wide.set_conv(32, 160, 1, 1, 0, 25, 5);
        place(wide);
      end
      wreq_sweep(shape, n == 8 ? 0 : 4, 1);
      if (n == 8) wreq_sweep(held, 4, 1);
      if (n == 32) wreq_sweep(wide, 4, 0);

      // the case exists only where a request waits inside the block, which a change of timing or
      // placement can lose without any other check noticing
      mnt_report::check(wreq_held_runs > 0,
                        "no reference run held a weight request inside the block");

      wreq_clear(null);
      end_checks();
    endtask

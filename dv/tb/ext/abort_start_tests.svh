    // port events of one swept layer, each at the edge that ends its cycle
    bit sweep_watching;
    tb_time sweep_push_t;
    tb_time sweep_abort_t;
    tb_time sweep_desc_t;
    tb_time sweep_last_t;
    tb_time sweep_irq_t;
    tb_time sweep_resp_t;
    tb_time sweep_addr_t[$];
    bit sweep_addr_held[$];
    string sweep_addr_text[$];
    bit sweep_ar_held;
    bit sweep_aw_held;

    // measured on a layer without abort, in cycles after the push
    int sweep_ref_busy;
    int sweep_ref_last;
    int sweep_ref_done;
    int sweep_ref_end;
    int sweep_index;

    // offsets reached and outcomes
    int sweep_hits[int];
    int sweep_hits_h[int];
    int sweep_aborted;
    int sweep_ok;
    int sweep_failed;
    string sweep_cases[$];

    task sweep_start();
      if (sweep_watching) return;
      sweep_watching = 1;
      fork
        sweep_watch();
      join_none
    endtask

    task sweep_watch();
      forever begin
        @(posedge sys.clk);
        if (sys.rst_n !== 1'b1) begin
          sweep_ar_held = 0;
          sweep_aw_held = 0;
          continue;
        end

        // access phases of QUEUE_PUSH and CTRL.ABORT
        if (apb_vif.psel === 1'b1 && apb_vif.penable === 1'b1 && apb_vif.pwrite === 1'b1 &&
            apb_vif.pready === 1'b1) begin
          if (apb_vif.paddr == REG_QUEUE_PUSH) sweep_push_t = $time;
          if (apb_vif.paddr == REG_CTRL && apb_vif.pwdata[CTRL_ABORT]) sweep_abort_t = $time;
        end

        // every cycle with an address valid, and whether it was held from the cycle before
        if (axi_vif.arvalid === 1'b1) begin
          sweep_addr_t.push_back($time);
          sweep_addr_held.push_back(sweep_ar_held);
          sweep_addr_text.push_back($sformatf("AR ID %0d %h", axi_vif.arid, axi_vif.araddr));
        end
        if (axi_vif.awvalid === 1'b1) begin
          sweep_addr_t.push_back($time);
          sweep_addr_held.push_back(sweep_aw_held);
          sweep_addr_text.push_back($sformatf("AW %h", axi_vif.awaddr));
        end
        sweep_ar_held = axi_vif.arvalid === 1'b1 && axi_vif.arready !== 1'b1;
        sweep_aw_held = axi_vif.awvalid === 1'b1 && axi_vif.awready !== 1'b1;

        // the descriptor's address and last beat, the last write response and the first irq_o
        // after the push
        if (axi_vif.arvalid === 1'b1 && axi_vif.arready === 1'b1 &&
            axi_vif.arid == prm::CLIENT_DESC && sweep_desc_t == 0)
          sweep_desc_t = $time;
        if (axi_vif.rvalid === 1'b1 && axi_vif.rready === 1'b1 &&
            axi_vif.rid == prm::CLIENT_DESC && axi_vif.rlast === 1'b1)
          sweep_last_t = $time;
        if (axi_vif.bvalid === 1'b1 && axi_vif.bready === 1'b1) sweep_resp_t = $time;
        if (probe.irq === 1'b1 && sweep_irq_t == 0 && sweep_push_t != 0 && $time > sweep_push_t)
          sweep_irq_t = $time;
      end
    endtask

    function void sweep_clear();
      sweep_push_t  = 0;
      sweep_abort_t = 0;
      sweep_desc_t  = 0;
      sweep_last_t  = 0;
      sweep_irq_t   = 0;
      sweep_resp_t  = 0;
      sweep_addr_t.delete();
      sweep_addr_held.delete();
      sweep_addr_text.delete();
    endfunction

    // read data 6 cycles after the AR handshake, write responses 4 cycles after the last beat,
    // no backpressure and no interleaving
    function void sweep_memory();
      axi.timing = new();
      axi.timing.rlat_min = 6;
      axi.timing.rlat_max = 6;
      axi.timing.blat_min = 4;
      axi.timing.blat_max = 4;
    endfunction

    // first cycle after the push that reads STATUS.BUSY as 1, from two layers polled every
    // second cycle, one cycle apart
    task sweep_busy_rise(mnt_layer_cfg shape);
      mnt_layer l;
      bit [31:0] st;
      bit err;
      int at;
      sweep_ref_busy = -1;
      for (int phase = 0; phase < 2; phase++) begin
        l = cov_twin(shape, sweep_index++);
        sweep_clear();
        push(l);
        if (phase == 1) @(posedge sys.clk);
        for (int i = 0; i < 40; i++) begin
          apb.access(0, REG_STATUS, 0, st, err, 1);
          if (st[STATUS_BUSY]) begin
            at = meet_cycles($time, sweep_push_t);
            if (sweep_ref_busy < 0 || at < sweep_ref_busy) sweep_ref_busy = at;
            break;
          end
        end
        finish_layer(l, CODE_OK);
        if (hung) recover();
      end
    endtask

    // the descriptor's last beat, the last write response and the end, all after the push
    task sweep_reference(mnt_layer_cfg shape);
      mnt_layer l;
      l = cov_twin(shape, sweep_index++);
      sweep_clear();
      push(l);
      finish_layer(l, CODE_OK);
      if (hung) recover();
      sweep_ref_last = sweep_last_t == 0 ? -1 : meet_cycles(sweep_last_t, sweep_push_t);
      sweep_ref_done = sweep_resp_t == 0 ? -1 : meet_cycles(sweep_resp_t, sweep_push_t);
      sweep_ref_end  = sweep_irq_t == 0 ? -1 : meet_cycles(sweep_irq_t, sweep_push_t);
      sweep_busy_rise(shape);
      mnt_report::note($sformatf(
                       "reference layer: BUSY %0d, descriptor's last beat (H) %0d, last write response %0d, irq_o %0d cycles after the push, %s",
                       sweep_ref_busy,
                       sweep_ref_last,
                       sweep_ref_done,
                       sweep_ref_end,
                       axi.timing.str()
                       ));
      mnt_report::check(
          sweep_ref_busy > 0 && sweep_ref_last > 0 && sweep_ref_done > sweep_ref_last &&
              sweep_ref_end > sweep_ref_done,
          "reference layer: a measured point is missing");
    endtask

    // An ABORT before BUSY is ignored, and so is one in the cycle the layer ends or later. The
    // ports give both points only to a cycle, because STATUS may show its setup phase and irq_o
    // may follow IRQ_STATUS a cycle late, so either code is taken there.
    function void sweep_allowed(int rel, output bit aborted_ok, output bit ok_ok);
      aborted_ok = rel >= sweep_ref_busy - 1 && rel <= sweep_ref_end - 1;
      ok_ok = rel <= sweep_ref_busy - 1 || rel >= sweep_ref_end - 3;
    endfunction

    function void sweep_case(mnt_layer l, string what);
      mnt_report::error({l.name, ": ", what});
      sweep_cases.push_back({l.name, ": ", what});
    endfunction

    function string sweep_name(int layer_id, int rel, bit after_h, int from_h);
      string h;
      h = !after_h ? "no descriptor read" :
          $sformatf("H %s %0d", from_h < 0 ? "-" : "+", from_h < 0 ? -from_h : from_h);
      return $sformatf("N = %0d layer %0d (ABORT at push + %0d, %s)", n, layer_id, rel, h);
    endfunction

    // one layer with its ABORT aimed at aim cycles after the push, then the next layer
    task sweep_run(mnt_layer_cfg shape, int aim);
      mnt_layer l;
      mnt_layer next;
      bit [31:0] st, lstat, unused;
      bit err, aborted_ok, ok_ok, ended;
      bit [3:0] code, want;
      bit [15:0] id;
      tb_time t_push, t_end, target;
      int rel, from_h, quiet, late, polls, after;
      string expected, text;

      l = cov_twin(shape, sweep_index++);
      l.name = sweep_name(l.cfg.layer_id, aim, 1, aim - sweep_ref_last);
      sweep_clear();
      push(l);
      t_push = $time;
      target = t_push + tb_time'(aim) * period;
      while ($time + 2 * period < target) @(posedge sys.clk);
      apb.access(1, REG_CTRL, 32'h1 << CTRL_ABORT, unused, err, 1);

      // the end: BUSY low with the queue empty
      ended = 0;
      polls = l.cycle_bound(axi.timing.slow()) / 3;
      repeat (polls) begin
        rd(REG_STATUS, st);
        if (!st[STATUS_BUSY] && st[STATUS_QLEVEL_LSB+:STATUS_QLEVEL_W] == 0) begin
          ended = 1;
          break;
        end
      end
      t_end = sweep_irq_t != 0 && sweep_irq_t < $time ? sweep_irq_t : $time;

      if (sweep_push_t != t_push || sweep_abort_t == 0)
        mnt_report::error($sformatf(
                          "%s: push seen at %0t, returned at %0t, ABORT seen at %0t",
                          l.name,
                          sweep_push_t,
                          t_push,
                          sweep_abort_t
                          ));
      rel = meet_cycles(sweep_abort_t, sweep_push_t);
      from_h = sweep_last_t == 0 ? 0 : meet_cycles(sweep_abort_t, sweep_last_t);
      if (rel != aim || (sweep_last_t != 0 && rel - from_h != sweep_ref_last))
        mnt_report::note($sformatf(
                         "%s: aimed at push + %0d, descriptor's last beat %0d cycles after the push",
                         l.name,
                         aim,
                         rel - from_h
                         ));
      l.name = sweep_name(l.cfg.layer_id, rel, sweep_last_t != 0, from_h);
      sweep_hits[rel] = sweep_hits.exists(rel) ? sweep_hits[rel] + 1 : 1;
      if (sweep_last_t != 0) sweep_hits_h[from_h] = 1;
      if (!ended) begin
        sweep_case(l, $sformatf("did not end, STATUS %h", st));
        hung = 1;
        recover();
        return;
      end

      // code and layer ID by the interface's rules
      rd(REG_LAYER_STATUS, lstat);
      code = lstat[LSTAT_CODE_LSB+:LSTAT_CODE_W];
      id   = lstat[31:LSTAT_LAYER_LSB];
      sweep_allowed(rel, aborted_ok, ok_ok);
      expected = aborted_ok && ok_ok ? "ABORTED or OK" : aborted_ok ? "ABORTED" : "OK";
      if ((code == CODE_ABORTED && aborted_ok) || (code == CODE_OK && ok_ok)) want = code;
      else begin
        want = aborted_ok ? CODE_ABORTED : CODE_OK;
        sweep_case(l, $sformatf("ended %s, expected %s", code_name(code), expected));
      end
      // an ABORT no later than the cycle after the descriptor's last beat counts as before the read
      if (code == CODE_ABORTED && (sweep_last_t == 0 || from_h <= 1)) begin
        if (id != 0)
          sweep_case(l, $sformatf(
                     "ended before its descriptor was read, LAYER_STATUS layer ID %0d, expected 0", id
                     ));
      end else if (id != l.cfg.layer_id)
        sweep_case(l, $sformatf("LAYER_STATUS layer ID %0d, expected %0d", id, l.cfg.layer_id));
      l.no_id = id == 0;
      finish_layer(l, want);
      if (hung) begin
        recover();
        return;
      end
      if (code == CODE_ABORTED && rel > sweep_ref_done) sb.check_image(l, 1);
      if (code == CODE_ABORTED) sweep_aborted++;
      else sweep_ok++;

      // nothing on the address channels after the end, nor new later than 8 cycles after ABORT
      quiet = sweep_ref_end + 64;
      while ($time < t_end + tb_time'(quiet) * period) @(posedge sys.clk);
      late = 0;
      foreach (sweep_addr_t[i]) begin
        after = meet_cycles(sweep_addr_t[i], t_end);
        if (after >= 0) text = $sformatf("%s %0d cycles after the end", sweep_addr_text[i], after);
        else if (code == CODE_ABORTED && !sweep_addr_held[i] &&
                 sweep_addr_t[i] > sweep_abort_t + 8 * period)
          text = $sformatf(
              "new %s %0d cycles after the ABORT's access phase",
              sweep_addr_text[i],
              meet_cycles(
                  sweep_addr_t[i], sweep_abort_t
              )
          );
        else continue;
        if (late++ < 3) sweep_case(l, text);
      end
      if (late > 3)
        sweep_case(l, $sformatf("%0d addresses in all after the end or the ABORT's limit", late));
      expect_status(0, code != CODE_OK, 0, {l.name, ", after the quiet window"});
      expect_reg(REG_LAYER_STATUS, last_lstat, {l.name, ", LAYER_STATUS after the quiet window"});
      expect_reg(REG_IRQ_STATUS, 0, {l.name, ", IRQ_STATUS after the quiet window"});
      expect_reg(REG_CNT_LAYERS, ok_layers, {l.name, ", CNT_LAYERS after the quiet window"});

      // the next layer reads its descriptor and ends OK with its whole output
      if (code != CODE_OK) wr(REG_CTRL, 32'h1 << CTRL_RESUME);
      next = cov_twin(shape, sweep_index++);
      next.name =
          $sformatf("N = %0d layer %0d after the ABORT at push + %0d", n, next.cfg.layer_id, rel);
      sweep_clear();
      push(next);
      wait_started(next, 4 * sweep_ref_last + 64);
      if (!next.started) begin
        rd(REG_LAYER_STATUS, lstat);
        rd(REG_STATUS, st);
        sweep_case(next, $sformatf("descriptor not read, LAYER_STATUS %h STATUS %h", lstat, st));
        hung = 1;
        recover();
      end else begin
        finish_layer(next, CODE_OK);
        if (hung) recover();
      end
    endtask

    function void sweep_summary(string what, int first, int last, int step, int h_first,
                                int h_last);
      int missing;
      missing = 0;
      for (int rel = first; rel <= last; rel += step) if (!sweep_hits.exists(rel)) missing++;
      for (int h = h_first; h <= h_last; h++) if (!sweep_hits_h.exists(h)) missing++;
      mnt_report::check(missing == 0, $sformatf(
                        "%s: %0d offsets not reached (push + %0d to push + %0d in steps of %0d, H %0d to H + %0d)",
                        what,
                        missing,
                        first,
                        last,
                        step,
                        h_first,
                        h_last
                        ));
      mnt_report::note($sformatf(
                       "%s: %0d layers ABORTED, %0d OK, %0d offsets with a failure",
                       what,
                       sweep_aborted,
                       sweep_ok,
                       sweep_failed
                       ));
      foreach (sweep_cases[i]) mnt_report::note({"failed: ", sweep_cases[i]});
    endfunction

    // abort_start: 1x1, C = 31, K = 25, a 2 x 15 input and a 2 x 13 output, ABORT from 4 cycles
    // before the descriptor's last beat to 20 after it. abort_every: 1x1, C = N + 3, K = N - 3,
    // 2 x 9, ABORT from the earliest access after the push to past the end.
    task test_abort_start(string name);
      mnt_layer_cfg shape;
      int first, last, step, errors;
      bit every;
      every = name == "abort_every";
      set_irq_enable(4'h3);
      sweep_memory();
      sweep_start();

      shape = new_cfg();
      if (every) shape.set_conv(n + 3, n - 3, 1, 1, 0, 2, 9);
      else begin
        shape.set_conv(31, 25, 1, 1, 0, 2, 15);
        shape.w_out = 13;
      end
      place(shape);
      sweep_index = 0;
      sweep_reference(shape);
      if (sweep_ref_busy <= 0 || sweep_ref_last <= 0 || sweep_ref_done <= 0 || sweep_ref_end <= 0)
        return;

      // push + 1 can only be the setup phase of the ABORT write
      first = every ? 2 : sweep_ref_last - 4;
      last  = every ? sweep_ref_end + 2 : sweep_ref_last + 20;
      step  = every && n == 32 ? 4 : 1;
      for (int aim = first; aim <= last; aim += step) begin
        errors = mnt_report::failed;
        sweep_run(shape, aim);
        if (mnt_report::failed != errors) sweep_failed++;
      end
      if (every) sweep_summary(name, first, last, step, 0, -1);
      else sweep_summary(name, first, last, step, -4, 20);
      end_checks();
    endtask

    // a record check of the command processor against a write error response: a bank state
    // flipped k cycles after the handshake of that response
    task meet_check_layer(int k);
      mnt_layer l;
      bit [127:0] expect_log[$];
      bit [31:0] lstat, st, ea, ea_before, uncorr_before, irq, v;
      bit seen, empty, aborting_early, aborting_late, busy;
      mnt_model m;
      logic [1:0] old_state, new_state;
      longint reached;
      bit [3:0] code, want;
      process helper;
      l = hang_make(n, n, 3, 1, 1, 16, 16, 0);
      m = l.model;
      meet_range(m.out_addr(0, m.npix / 3 / l.cfg.w_out, m.npix / 3 % l.cfg.w_out), 1);
      meet_clear();
      rd(REG_ERR_ADDR, ea_before);
      rd(REG_CNT_UNCORR, uncorr_before);
      fault_log.delete();
      reached = -1;
      aborting_early = 0;
      aborting_late = 0;
      busy = 0;
      push(l);
      fork
        begin
          helper = process::self();
          wait (meet_errs.wr_t != 0);
          @(negedge sys.clk);
          $assertoff(0, tb.dut.u_cmd);
          $assertoff(0, tb.dut.u_acc);
          $assertoff(0, tb.dut.u_array);
          mon.upset_mode = 1;
          for (int c = 1; c <= k; c++) begin
            if (c == 2) aborting_early = probe.cmd_abort === 1'b1;
            if (c == 3) aborting_late = probe.cmd_abort === 1'b1;
            if (c < k) @(negedge sys.clk);
          end
          busy = tb.inject.cmd_busy() === 1'b1;
          reached = (longint'($time) - (longint'(meet_errs.wr_t) - longint'(period / 2))) /
              longint'(period);
          tb.inject.bank_state_flip(0, 0, old_state, new_state);
        end
      join_none
      wait_end(l, lstat, seen);
      if (helper != null) helper.kill();
      helper = null;
      hung = !seen;
      $asserton(0, tb.dut.u_cmd);
      $asserton(0, tb.dut.u_acc);
      $asserton(0, tb.dut.u_array);
      mon.upset_mode = 0;
      axi.err_ranges.delete();
      if (!seen) begin
        mnt_report::error($sformatf("%s: the layer did not end", l.name));
        recover();
        return;
      end
      do fault_pop(empty); while (!empty);
      l.ended = 1;
      code = lstat[LSTAT_CODE_LSB+:LSTAT_CODE_W];
      mnt_report::note($sformatf("%s: bank state flipped %0d cycles after the write error response, %s",
                                 l.name, reached, code_name(code)));
      mnt_report::check(reached == k, $sformatf("%s: flip %0d cycles after the response, aimed at %0d",
                                                l.name, reached, k));
      mnt_report::check(busy, $sformatf("%s: the layer had ended before the flip", l.name));

      // acted on no later than the error response, which is acted on two cycles after its handshake
      want = k <= 2 ? CODE_UNCORRECTABLE : CODE_WR_DECERR;
      mnt_report::check(code == want, $sformatf("%s: code %s, expected %s", l.name,
                                                code_name(code), code_name(want)));
      rd(REG_ERR_ADDR, ea);
      rd(REG_STATUS, st);
      if (want == CODE_UNCORRECTABLE) begin
        expect_log.push_back(sched_entry(l));
        mnt_report::check(lstat[LSTAT_CLIENT_LSB+:LSTAT_CLIENT_W] == 0 && ea == ea_before, $sformatf(
                          "%s: client %0d ERR_ADDR %h, ERR_ADDR was %h", l.name,
                          lstat[LSTAT_CLIENT_LSB+:LSTAT_CLIENT_W], ea, ea_before));
        expect_reg(REG_CNT_UNCORR, uncorr_before + 1, {l.name, ": CNT_UNCORR"});
        mnt_report::check(st[STATUS_FAULT] && probe.fault === 1'b1, $sformatf(
                          "%s: STATUS %h, fault_o %b", l.name, st, probe.fault));
      end else begin
        mnt_report::check(lstat[LSTAT_CLIENT_LSB+:LSTAT_CLIENT_W] == prm::CLIENT_WRITE &&
                              ea == meet_errs.wr_addr, $sformatf(
                          "%s: client %0d ERR_ADDR %h, expected client %0d ERR_ADDR %h", l.name,
                          lstat[LSTAT_CLIENT_LSB+:LSTAT_CLIENT_W], ea, prm::CLIENT_WRITE,
                          meet_errs.wr_addr));
        expect_reg(REG_CNT_UNCORR, uncorr_before, {l.name, ": CNT_UNCORR"});
        mnt_report::check(!st[STATUS_FAULT] && probe.fault === 1'b0, $sformatf(
                          "%s: STATUS %h, fault_o %b", l.name, st, probe.fault));
        mnt_report::check(!aborting_early && aborting_late, $sformatf(
                          "%s: ABORTING %b two and %b three cycles after the handshake", l.name,
                          aborting_early, aborting_late));
      end
      err_addr = ea;
      mnt_report::check(fault_log.size() == expect_log.size(), $sformatf(
                        "%s: %0d log entries, expected %0d", l.name, fault_log.size(),
                        expect_log.size()));
      foreach (fault_log[i])
        if (i < expect_log.size())
          mnt_report::check(fault_log[i] == expect_log[i], $sformatf(
                            "%s: log entry %s, expected %s", l.name, entry_text(fault_log[i]),
                            entry_text(expect_log[i])));
      rd(REG_IRQ_STATUS, irq);
      v = 0;
      v[IRQ_LAYER_ERROR] = 1;
      mnt_report::check(irq == v, $sformatf("%s: IRQ_STATUS %h, expected %h", l.name, irq, v));
      wr(REG_IRQ_STATUS, 32'hf);
      sb.check_image(l, 0);
      if (code == CODE_UNCORRECTABLE) fault_uncorr++;
      wr(REG_CTRL, (32'h1 << CTRL_FAULT_CLR) | (32'h1 << CTRL_RESUME));
      hang_next();
    endtask

    // a bank state flipped between layers is not checked, and the next layer writes it again
    task meet_idle_flip();
      mnt_layer l;
      logic [1:0] old_state, new_state;
      bit [31:0] uncorr_before;
      bit [3:0] code;
      rd(REG_CNT_UNCORR, uncorr_before);
      $assertoff(0, tb.dut.u_cmd);
      tb.inject.bank_state_flip(0, 0, old_state, new_state);
      repeat (64) @(posedge sys.clk);
      expect_reg(REG_LOG_STATUS, 0, "bank state flipped between layers: LOG_STATUS");
      expect_reg(REG_CNT_UNCORR, uncorr_before, "bank state flipped between layers: CNT_UNCORR");
      mnt_report::check(probe.fault === 1'b0, $sformatf(
                        "bank state flipped between layers: fault_o %b", probe.fault));
      fork
        begin
          @(posedge sys.clk iff probe.layer_start === 1'b1);
          @(posedge sys.clk);
          $asserton(0, tb.dut.u_cmd);
        end
      join_none
      l = fault_make(n + 1, n + 2, 3, 1, 1, 6, 6);
      fault_run(l, code);
      mnt_report::check(code == CODE_OK, $sformatf(
                        "the layer after a bank state flipped between layers ended %s",
                        code_name(code)));
    endtask

    task test_meet_bus_check();
      int offsets[4] = '{1, 2, 3, 6};
      hang_start();
      meet_start();
      set_irq_enable(4'hf);
      foreach (offsets[i]) meet_check_layer(offsets[i]);
      meet_idle_flip();
      end_checks();
    endtask

    // an error response that is the last response of a layer whose tiles are all written
    task test_meet_last_err();
      mnt_layer_cfg shape;
      mnt_layer l;
      mnt_model m;
      int after, missing;
      bit watching;
      meet_start();
      set_irq_enable(4'h3);
      shape = new_cfg();
      shape.set_conv(n + 3, 2 * n, 3, 1, 1, 12, 12);
      place(shape);
      for (int copy = 0; copy < 2; copy++) begin
        l = cov_twin(shape, meet_index++);
        m = l.model;
        meet_range(m.out_addr((m.kg - 1) * n, l.cfg.h_out - 1, l.cfg.w_out - 1), 1);
        meet_clear();
        after = 0;
        watching = 1;
        fork
          while (watching) begin
            @(posedge sys.clk);
            if (meet_errs.wr_t != 0 && $time > meet_errs.wr_t && axi_vif.bvalid === 1'b1 &&
                axi_vif.bready === 1'b1)
              after++;
          end
        join_none
        push(l);
        finish_layer(l, CODE_WR_DECERR);
        watching = 0;
        axi.err_ranges.delete();
        if (hung) begin
          recover();
          continue;
        end
        mnt_report::check(meet_errs.wr_t != 0 && after == 0, $sformatf(
                          "%s: %0d write responses after the error response", l.name, after));

        // the memory keeps no byte of the burst it answered with an error
        missing = 0;
        foreach (m.exp_byte[a])
          if (!l.written.exists(a) && !(a >= meet_errs.wr_addr && a < meet_errs.wr_addr + 16 * n))
            missing++;
        mnt_report::check(missing == 0, $sformatf(
                          "%s: %0d bytes outside the failed burst unwritten", l.name, missing));
        mnt_report::check(l.verdicts == l.cfg.kg() * l.cfg.tiles(), $sformatf(
                          "%s: %0d verdicts for %0d tiles", l.name, l.verdicts,
                          l.cfg.kg() * l.cfg.tiles()));
        wr(REG_CTRL, 32'h1 << CTRL_RESUME);
      end
      l = cov_twin(shape, meet_index++);
      push(l);
      finish_layer(l, CODE_OK);
      end_checks();
    endtask

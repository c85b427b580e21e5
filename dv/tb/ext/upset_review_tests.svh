    // skew register upsets
    int skew_outcomes[OUTCOMES];

    task skew_upset(int tile, int pass, bit retry, int delay, int row, int position, int bit_index,
                    output bit flipped, output string text);
      bit valid_seen[$];
      bit bank_seen[$];
      int bank;
      logic [7:0] old, now;
      flipped = 0;
      hang_wait_pass(tile, pass, retry);
      bank = progress.pass_bank;

      // the byte at skew position j was driven with the walk pixel seen j + 1 edges ago
      for (int c = 0; c < delay + 2 * n + 16; c++) begin
        valid_seen.push_front(tb.dut.act_arr_valid === 1'b1);
        bank_seen.push_front(tb.dut.act_arr_bank === 1'b1);
        if (c >= delay && valid_seen.size() > position + 1 && valid_seen[position+1] &&
            int'(bank_seen[position+1]) == bank) begin
          tb.inject.skew_flip(row, position, bit_index, old, now);
          flipped = 1;
          text = $sformatf(
              "row %0d position %0d bit %0d, %h -> %h, tile %0d pass %0d%s, %0d cycles in",
              row,
              position,
              bit_index,
              old,
              now,
              tile,
              pass,
              retry ? " of the retry" : "",
              c
          );
          mnt_report::note({"skew upset: ", text});
          return;
        end
        @(negedge sys.clk);
      end
    endtask

    task test_upset_skew();
      mnt_layer l;
      mnt_free_model m;
      mnt_fault_record rec;
      int layers, tile, pass, delay, row, position, bit_index, prior, outcome, flips;
      bit twice, flipped, again;
      bit seen_first, seen_retry;
      string text;
      process helper;
      hang_start();
      set_irq_enable(4'hf);
      layers = n == 8 ? 16 : 6;
      void'($value$plusargs("UPSET_LAYERS=%d", layers));
      flips = 0;
      for (int i = 0; i < layers; i++) begin
        l = record_layer(i);
        m = hang_model(l);
        m.free = 1;
        for (int d = 0; d < 8; d++) m.drain_any.push_back(-1);
        tile = fault_rng.below(m.kg * m.tiles);
        pass = fault_rng.percent(30) ? m.passes - 1 : fault_rng.below(m.passes);
        delay = fault_rng.below(m.tile_count(tile % m.tiles));
        row = 1 + fault_rng.below(n - 1);
        position = fault_rng.percent(50) ? row - 1 : fault_rng.below(row);
        bit_index = fault_rng.below(8);

        // every fourth layer flips the same byte again on the tile's retry
        twice = i % 4 == 3;
        prior = fault_inj.retry_jobs;
        flipped = 0;
        again = 0;
        text = "";
        fault_push(l);
        fork
          begin
            string again_text;
            helper = process::self();
            tb.inject.feed_checks(0);
            mon.upset_mode = 1;
            skew_upset(tile, pass, 0, delay, row, position, bit_index, flipped, text);
            if (twice && flipped) begin
              skew_upset(tile, pass, 1, delay, row, position, bit_index, again, again_text);
            end
          end
        join_none
        record_end(l, prior, outcome);
        if (helper != null) helper.kill();
        helper = null;
        if (hung) fault_settle();
        if (flipped && !hung) hang_next();
        feed_reset();
        tb.inject.feed_checks(1);
        mon.upset_mode = 0;
        if (!flipped) begin
          mnt_report::error($sformatf("%s: no valid byte of tile %0d pass %0d reached row %0d",
                                      l.name, tile, pass, row));
          continue;
        end
        flips++;
        skew_outcomes[outcome]++;
        if (hung) continue;

        // the exit check alone flags the tile, and its retry is clean unless flipped again
        seen_first = 0;
        seen_retry = 0;
        foreach (m.history[h]) begin
          rec = m.history[h];
          if (rec.drain) continue;
          if (rec.tile == tile && rec.attempt == 0) begin
            seen_first = 1;
            mnt_report::check(rec.v.kind == VRD_CHECKER && rec.v.syndrome == 32'h1 << CHK_SRC_EXIT,
                              $sformatf("%s: tile %0d verdict %s syndrome %h after skew upset %s",
                                        l.name, tile, kind_name(rec.v.kind), rec.v.syndrome, text));
          end else if (rec.tile == tile) begin
            seen_retry = 1;
            if (again)
              mnt_report::check(rec.v.kind == VRD_CHECKER && rec.v.syndrome[CHK_SRC_EXIT],
                                $sformatf("%s: retry of tile %0d verdict %s after a second flip",
                                          l.name, tile, kind_name(rec.v.kind)));
            else
              mnt_report::check(rec.v.kind == VRD_CLEAN, $sformatf(
                                "%s: retry of tile %0d verdict %s", l.name, tile, kind_name(
                                rec.v.kind)));
          end else
            mnt_report::check(rec.v.kind == VRD_CLEAN && rec.attempt == 0, $sformatf(
                              "%s: tile %0d attempt %0d verdict %s, the upset was in tile %0d",
                              l.name, rec.tile, rec.attempt, kind_name(rec.v.kind), tile));
        end
        mnt_report::check(seen_first && seen_retry, $sformatf(
                          "%s: tile %0d first verdict %0d, retry %0d", l.name, tile, seen_first,
                          seen_retry));
        mnt_report::check(outcome == (again ? OUT_UNCORR_CHECKER : OUT_RETRIED), $sformatf(
                          "%s: %s after %s", l.name, outcome_name(outcome),
                          again ? "a flip in both attempts" : "one flip"));
      end
      hang_next();
      mnt_report::note("skew upsets: written, retried, uncorrectable by CHECKER, by TIMEOUT, wrong");
      mnt_report::note($sformatf("  %4d %4d %4d %4d %4d", skew_outcomes[0], skew_outcomes[1],
                                 skew_outcomes[2], skew_outcomes[3], skew_outcomes[4]));
      mnt_report::check(flips == layers, $sformatf("%0d of %0d layers reached their upset", flips,
                                                   layers));
      end_checks();
    endtask

    // upsets of the weight loader's done register
    localparam int DONE_STARTING = 0;
    localparam int DONE_RUNNING = 1;
    localparam int DONE_PULSE = 2;
    localparam int DONE_BETWEEN = 3;
    localparam int DONE_AFTER_LAST = 4;
    localparam int DONE_CASES = 5;
    int done_outcomes[DONE_CASES][OUTCOMES];

    function string done_case_name(int which);
      case (which)
        DONE_STARTING: return "load starting";
        DONE_RUNNING: return "load running";
        DONE_PULSE: return "done pulse";
        DONE_BETWEEN: return "idle between loads";
        DONE_AFTER_LAST: return "idle after last load";
        default: return "?";
      endcase
    endfunction

    task done_upset(int which, int g, int commits, int wait_cycles, output bit flipped,
                    output string text);
      logic old, now;
      int seen;
      flipped = 0;
      forever begin
        @(negedge sys.clk);
        if (tb.dut.cmd_wgt_load_valid && tb.dut.wgt_cmd_load_ready &&
            int'(tb.dut.cmd_wgt_load_kgroup) == g)
          break;
      end
      @(negedge sys.clk);
      case (which)
        DONE_RUNNING: begin
          seen = 0;
          while (seen < commits) begin
            if (tb.inject.load_commit()) seen++;
            @(negedge sys.clk);
          end
        end
        DONE_PULSE: while (tb.dut.wgt_cmd_load_done !== 1'b1) @(negedge sys.clk);
        DONE_BETWEEN, DONE_AFTER_LAST: begin
          while (tb.dut.wgt_cmd_load_done !== 1'b1) @(negedge sys.clk);
          repeat (wait_cycles) @(negedge sys.clk);
        end
        default: ;
      endcase
      tb.inject.wgt_checks(0);
      mon.upset_mode = 1;
      text = $sformatf("%s, k-group %0d, load state %0d, open %0d",
                       done_case_name(which), g, tb.inject.load_phase(), tb.inject.load_open());
      tb.inject.load_done_flip(old, now);
      flipped = 1;
      text = $sformatf("%s, done %b -> %b", text, old, now);
      mnt_report::note({"done upset: ", text});
    endtask

    task test_upset_done();
      mnt_layer l;
      mnt_free_model m;
      int layers, which, g, commits, wait_cycles, prior, outcome, flips;
      bit flipped;
      string text;
      process helper;
      hang_start();
      set_irq_enable(4'hf);
      load_watching = 1;
      fork
        load_watch();
      join_none
      layers = n == 8 ? 15 : 5;
      void'($value$plusargs("UPSET_LAYERS=%d", layers));
      flips = 0;
      for (int i = 0; i < layers; i++) begin
        l = load_layer(i);
        m = hang_model(l);
        m.free = 1;
        for (int d = 0; d < 8; d++) m.drain_any.push_back(-1);
        load_passes = m.passes;
        which = i % DONE_CASES;
        g = which == DONE_AFTER_LAST ? m.kg - 1 : fault_rng.below(m.kg - 1);
        commits = 1 + fault_rng.below(m.passes * n - 1);
        wait_cycles = which == DONE_AFTER_LAST ? fault_rng.range(8, 200) : 1;
        prior = fault_inj.retry_jobs;
        flipped = 0;
        text = "";
        progress.abort_at = -1;
        progress.oldest_valid = 0;
        fault_push(l);
        fork
          begin
            helper = process::self();
            done_upset(which, g, commits, wait_cycles, flipped, text);
          end
        join_none
        load_end(l, prior, outcome);
        if (helper != null) helper.kill();
        helper = null;
        if (hung) fault_settle();
        tb.inject.wgt_checks(1);
        mon.upset_mode = 0;
        if (!flipped) begin
          mnt_report::note($sformatf("%s: no done upset", l.name));
          load_watching = 0;
          if (code_of(l) != CODE_OK) hang_next();
          load_watching = 1;
          continue;
        end
        flips++;
        done_outcomes[which][outcome]++;
        if (outcome == OUT_WRONG)
          mnt_report::error($sformatf("%s: done upset %s ended wrong", l.name, text));

        // done counts only for an open command in the idle state, so a flip anywhere else does nothing
        if (which != DONE_PULSE)
          mnt_report::check(outcome == OUT_WRITTEN, $sformatf(
                            "%s: %s after done upset %s", l.name, outcome_name(outcome), text));
        load_watching = 0;
        if (code_of(l) != CODE_OK) hang_next();
        load_watching = 1;
      end
      load_watching = 0;
      hang_next();
      mnt_report::check(load_stray == 0, $sformatf(
                        "%0d weight store writes outside the slots of the load", load_stray));
      mnt_report::note("done upsets: case, written, retried, uncorrectable by CHECKER, by TIMEOUT, wrong");
      for (int c = 0; c < DONE_CASES; c++)
        mnt_report::note($sformatf("  %-22s %4d %4d %4d %4d %4d", done_case_name(c),
                                   done_outcomes[c][0], done_outcomes[c][1], done_outcomes[c][2],
                                   done_outcomes[c][3], done_outcomes[c][4]));
      mnt_report::check(flips >= layers - layers / 5, $sformatf(
                        "%0d of %0d layers reached their upset", flips, layers));
      end_checks();
    endtask

    // the request count flipped while the last, short burst of a load is presented
    localparam int LOAD_FIELD_REQ_LEFT = 7;
    int burst_outcomes[OUTCOMES];
    longint burst_part_end;
    longint burst_blob_end;
    int burst_over;
    bit burst_watching;

    task burst_watch();
      longint last;
      forever begin
        @(negedge sys.clk);
        if (!burst_watching) continue;
        if (axi_vif.arvalid && axi_vif.arready && axi_vif.arid == prm::CLIENT_WGT) begin
          last = longint'(axi_vif.araddr) + (longint'(axi_vif.arlen) + 1) * n;
          if (last > burst_part_end && longint'(axi_vif.araddr) < burst_part_end + 16 * n) begin
            burst_over += int'((last - burst_part_end) / n);
            mnt_report::note($sformatf(
                             "weight burst at %h of %0d beats ends %0d beats past its load, %0d past the blob",
                             axi_vif.araddr, axi_vif.arlen + 1, (last - burst_part_end) / n,
                             last > burst_blob_end ? (last - burst_blob_end) / n : 0));
          end
        end
      end
    endtask

    task burst_upset(int g, int bit_index, output bit flipped, output string text);
      logic [63:0] old, now;
      int width, left;
      flipped = 0;
      forever begin
        @(negedge sys.clk);
        if (tb.dut.cmd_wgt_load_valid && tb.dut.wgt_cmd_load_ready &&
            int'(tb.dut.cmd_wgt_load_kgroup) == g)
          break;
      end
      forever begin
        @(negedge sys.clk);
        left = tb.inject.load_left();
        if (tb.dut.wgt_dma_rd_valid === 1'b1 && tb.dut.dma_wgt_rd_ready === 1'b1 && left > 0 &&
            left < 16)
          break;
      end
      tb.inject.wgt_checks(0);
      mon.upset_mode = 1;
      tb.inject.load_flip(LOAD_FIELD_REQ_LEFT, bit_index, old, now, width, flipped);
      text = $sformatf("request count bit %0d, %0d -> %0d beats, last burst of k-group %0d",
                       bit_index, old, now, g);
      mnt_report::note({"burst upset: ", text});
    endtask

    task test_upset_burst();
      mnt_layer l;
      mnt_free_model m;
      int layers, g, bit_index, prior, outcome, width, flips, over;
      bit flipped;
      string text;
      process helper;
      if (n * 9 % 16 == 0)
        mnt_report::error($sformatf("N = %0d: every load is a whole number of bursts", n));
      hang_start();
      set_irq_enable(4'hf);
      load_watching = 1;
      fork
        load_watch();
        burst_watch();
      join_none
      width = tb.inject.load_width(LOAD_FIELD_REQ_LEFT);
      layers = 2 * width;
      void'($value$plusargs("UPSET_LAYERS=%d", layers));
      flips = 0;
      for (int i = 0; i < layers; i++) begin
        // P = 9 or 27, so the last burst of every load is short
        l = hang_make(i % 3 == 2 ? 3 * n : n, 3 * n, 3, 1, 1, rng.range(8, 12), rng.range(8, 12),
                      rng.percent(30));
        m = hang_model(l);
        m.free = 1;
        for (int d = 0; d < 8; d++) m.drain_any.push_back(-1);
        load_passes = m.passes;
        mnt_report::check(m.passes * n % 16 != 0, $sformatf(
                          "%s: %0d passes give whole bursts", l.name, m.passes));
        g = i % 2 == 0 ? m.kg - 1 : fault_rng.below(m.kg - 1);
        bit_index = i % width;
        burst_part_end = longint'(l.cfg.wgt_base) + longint'(g + 1) * m.passes * n * n;
        burst_blob_end = longint'(l.cfg.wgt_base) + longint'(m.kg) * m.passes * n * n;
        over = burst_over;
        prior = fault_inj.retry_jobs;
        flipped = 0;
        text = "";
        progress.abort_at = -1;
        progress.oldest_valid = 0;
        fault_push(l);
        fork
          begin
            helper = process::self();
            burst_upset(g, bit_index, flipped, text);
            burst_watching = 1;
          end
        join_none
        load_end(l, prior, outcome);
        burst_watching = 0;
        if (helper != null) helper.kill();
        helper = null;
        if (hung) fault_settle();
        tb.inject.wgt_checks(1);
        mon.upset_mode = 0;
        mnt_report::check(flipped, $sformatf("%s: the last burst of k-group %0d was not reached",
                                             l.name, g));
        if (!flipped) continue;
        flips++;
        burst_outcomes[outcome]++;
        mnt_report::note($sformatf("%s: %s, %0d beats read past the load", l.name,
                                   outcome_name(outcome), burst_over - over));
        mnt_report::check(burst_over == over, $sformatf(
                          "%s: %0d beats read past the load after burst upset %s", l.name,
                          burst_over - over, text));
        if (outcome == OUT_WRONG)
          mnt_report::error($sformatf("%s: burst upset %s ended wrong", l.name, text));
        load_watching = 0;
        if (code_of(l) != CODE_OK) hang_next();
        load_watching = 1;
      end
      load_watching = 0;
      hang_next();
      mnt_report::check(load_stray == 0, $sformatf(
                        "%0d weight store writes outside the slots of the load", load_stray));
      mnt_report::note($sformatf("burst upsets: %0d beats read past their load in all", burst_over));
      mnt_report::note("burst upsets: written, retried, uncorrectable by CHECKER, by TIMEOUT, wrong");
      mnt_report::note($sformatf("  %4d %4d %4d %4d %4d", burst_outcomes[0], burst_outcomes[1],
                                 burst_outcomes[2], burst_outcomes[3], burst_outcomes[4]));
      end_checks();
    endtask

    // a passed tile bound in the same cycle as CTRL.ABORT or a write error response
    longint cause_first[3];
    bit cause_watching;

    task cause_watch();
      forever begin
        @(negedge sys.clk);
        if (!cause_watching) continue;
        if (tb.inject.cause_fail() && cause_first[0] < 0) cause_first[0] = progress.cycle;
        if (tb.inject.cause_abort() && cause_first[1] < 0) cause_first[1] = progress.cycle;
        if (tb.inject.cause_bus() && cause_first[2] < 0) cause_first[2] = progress.cycle;
      end
    endtask

    // shared with the forked stimulus of a layer
    bit meet_bus;
    bit meet_hold;
    longint meet_aim;
    int meet_passes;
    longint meet_fed;
    longint meet_at;
    bit meet_issued;
    tb_time meet_fed_t;

    // aim < 0 leaves the second cause out, and a bound of 0 holds no tile end
    task meet_layer(bit bus_cause, bit hold_end, longint aim, output longint fed, output longint at,
                    output bit [3:0] code);
      mnt_layer l;
      bit [127:0] expect_log[$];
      bit [31:0] lstat, st, irq, ea, ea_before, v, uncorr_before;
      bit seen, empty, met;
      int target;
      process helper;
      meet_bus = bus_cause;
      meet_hold = hold_end;
      meet_aim = aim;
      l = hang_make(n, n, 3, 1, 1, n == 8 ? 16 : 32, n == 8 ? 16 : 32, 0);
      target = 2;
      meet_passes = l.model.passes;
      rd(REG_ERR_ADDR, ea_before);
      rd(REG_CNT_UNCORR, uncorr_before);
      fault_log.delete();
      fault_draining = 0;
      fault_drain_busy = 0;
      cause_first = '{-1, -1, -1};
      cause_watching = 1;
      axi.b_hold = meet_bus && meet_aim >= 0;
      meet_issued = 0;
      meet_fed = -1;
      meet_at = -1;
      if (meet_errs != null) meet_clear();
      push(l);
      fork
        begin
          longint start, nominal;
          helper = process::self();
          hang_wait_pass(2, meet_passes - 1);
          start = progress.cycle;
          meet_fed = start + progress.pass_pixels - 1;
          meet_fed_t = $time + (progress.pass_pixels - 1) * period;
          nominal = meet_fed + (n + 2) + n + 1;
          tb.inject.array_checks(0);
          if (meet_hold) begin
            repeat (nominal - 4 - start) @(negedge sys.clk);
            tb.inject.hold_tile_end(1);
            repeat (9) @(negedge sys.clk);
            tb.inject.hold_tile_end(0);
          end
          if (meet_aim >= 0) begin
            // the write error leaves the memory model in the cycle after it is released, and
            // the abort's access phase comes two edges after the write is called
            while (progress.cycle < meet_fed + meet_aim - 2) @(negedge sys.clk);
            meet_at = progress.cycle;
            if (meet_bus) begin
              axi.b_error_next = 1;
              axi.b_hold = 0;
            end else begin
              wr(REG_CTRL, 32'h1 << CTRL_ABORT);
            end
          end
          meet_issued = 1;
        end
      join_none

      // the register polling of the end waits until the second cause is out, because a poll
      // would delay the abort's write on the bus
      for (int c = 0; c < 4 * prm::TILE_VERDICT_MAX + 8000 && !meet_issued; c++) @(negedge sys.clk);
      axi.b_hold = 0;
      wait_end(l, lstat, seen, 4 * prm::TILE_VERDICT_MAX + 8000);
      mnt_report::check(!axi.b_error_next, $sformatf(
                        "%s: no write response was left to answer with SLVERR", l.name));
      axi.b_error_next = 0;
      hung = !seen;
      if (helper != null) helper.kill();
      helper = null;
      tb.inject.hold_tile_end(0);
      cause_watching = 0;
      fed = meet_fed;
      at = meet_at;
      code = 4'hf;
      if (!seen) begin
        mnt_report::error($sformatf("%s: the layer did not end", l.name));
        fault_settle();
        tb.inject.array_checks(1);
        return;
      end
      do fault_pop(empty); while (!empty);
      l.ended = 1;
      code = lstat[LSTAT_CODE_LSB+:LSTAT_CODE_W];
      tb.inject.array_checks(1);
      mnt_report::note($sformatf(
                       "%s: %s, fed %0d, bound at %0d, abort at %0d, bus error at %0d, %0d log entries",
                       l.name, code_name(code), fed, cause_first[0] < 0 ? -1 : cause_first[0] - fed,
                       cause_first[1] < 0 ? -1 : cause_first[1] - fed,
                       cause_first[2] < 0 ? -1 : cause_first[2] - fed, fault_log.size()));

      // expected code from the order in which the causes reached the command processor
      met = 0;
      if (cause_first[0] >= 0 && cause_first[meet_bus ? 2 : 1] >= 0)
        met = cause_first[0] == cause_first[meet_bus ? 2 : 1];
      expect_log.delete();
      if (cause_first[0] >= 0 &&
          (cause_first[meet_bus ? 2 : 1] < 0 || cause_first[0] <= cause_first[meet_bus ? 2 : 1])) begin
        mnt_report::check(code == CODE_UNCORRECTABLE, $sformatf(
                          "%s: code %s, the bound passed %s", l.name, code_name(code),
                          met ? "in the cycle of the other cause" : "first"));
        expect_log.push_back(timeout_entry(l, target, 0, TMO_SRC_TILE));
        mnt_report::check(lstat[LSTAT_CLIENT_LSB+:LSTAT_CLIENT_W] == 0, $sformatf(
                          "%s: LAYER_STATUS client %0d", l.name, lstat[LSTAT_CLIENT_LSB+:LSTAT_CLIENT_W]));
        rd(REG_ERR_ADDR, ea);
        mnt_report::check(ea == ea_before, $sformatf("%s: ERR_ADDR %h, was %h", l.name, ea,
                                                     ea_before));
        expect_reg(REG_CNT_UNCORR, uncorr_before + 1, {l.name, ": CNT_UNCORR"});
        rd(REG_STATUS, st);
        mnt_report::check(st[STATUS_HALTED] && st[STATUS_FAULT] && probe.fault === 1'b1, $sformatf(
                          "%s: STATUS %h, fault_o %b", l.name, st, probe.fault));
      end else if (cause_first[meet_bus ? 2 : 1] >= 0) begin
        mnt_report::check(code == (meet_bus ? CODE_WR_SLVERR : CODE_ABORTED), $sformatf(
                          "%s: code %s, the %s came first", l.name, code_name(code),
                          meet_bus ? "write error" : "abort"));
        mnt_report::check(probe.fault === 1'b0, $sformatf("%s: fault_o %b", l.name, probe.fault));
        if (meet_bus) begin
          mnt_report::check(lstat[LSTAT_CLIENT_LSB+:LSTAT_CLIENT_W] == prm::CLIENT_WRITE &&
                                l.err_seen, $sformatf(
                            "%s: LAYER_STATUS client %0d", l.name,
                            lstat[LSTAT_CLIENT_LSB+:LSTAT_CLIENT_W]));
          expect_reg(REG_ERR_ADDR, l.err_addr, {l.name, ": ERR_ADDR"});
        end
        expect_reg(REG_CNT_UNCORR, uncorr_before, {l.name, ": CNT_UNCORR"});
      end else mnt_report::error($sformatf("%s: neither cause reached the command processor", l.name));
      if (met) meet_count++;

      // the bound passes 1,025 cycles after the last pixel and wins up to two cycles after the
      // handshake of the write error, taken at the port
      if (meet_bus && meet_hold && meet_aim >= 0 && meet_errs.wr_t != 0) begin
        longint offset;
        bit [3:0] want;
        offset = (longint'(meet_fed_t) + longint'(prm::TILE_VERDICT_MAX + 1) * longint'(period) -
                  (longint'(meet_errs.wr_t) - longint'(period / 2))) / longint'(period);
        want = offset <= 2 ? CODE_UNCORRECTABLE : CODE_WR_SLVERR;
        mnt_report::note($sformatf("%s: bound passed %0d cycles after the handshake", l.name, offset));
        mnt_report::check(code == want, $sformatf(
                          "%s: code %s with the bound %0d cycles after the handshake, expected %s",
                          l.name, code_name(code), offset, code_name(want)));
        if (offset >= 1 && offset <= 2) meet_handshake[offset-1]++;
      end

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
      v[code == CODE_OK ? IRQ_LAYER_DONE : IRQ_LAYER_ERROR] = 1;
      mnt_report::check(irq == v, $sformatf("%s: IRQ_STATUS %h, expected %h", l.name, irq, v));
      wr(REG_IRQ_STATUS, 32'hf);
      sb.check_image(l, 0);
      mnt_report::check(fault_tile_bytes(l, target, 0) == 0 || !meet_hold, $sformatf(
                        "%s: %0d bytes of tile %0d written", l.name, fault_tile_bytes(l, target, 0),
                        target));
      if (code != CODE_OK) begin
        wr(REG_CTRL, 32'h1 << CTRL_FAULT_CLR);
        cycles(2);
        mnt_report::check(probe.fault === 1'b0, {l.name, ": fault_o after FAULT_CLR"});
        wr(REG_CTRL, 32'h1 << CTRL_RESUME);
      end
      if (code == CODE_UNCORRECTABLE) fault_uncorr++;
      hang_next();
    endtask

    int meet_count;
    int meet_handshake[2];

    task test_meet(bit bus);
      longint fed, at, bound_delay, cause_delay;
      bit [3:0] code;
      hang_start();
      if (bus && meet_errs == null) begin
        meet_errs = new();
        axi.observers.push_back(meet_errs);
      end
      meet_handshake = '{0, 0};
      set_irq_enable(4'hf);
      fork
        cause_watch();
      join_none
      meet_count = 0;

      // the bound alone, then the other cause alone, give the delays to aim with
      meet_layer(bus, 1, -1, fed, at, code);
      bound_delay = cause_first[0] - fed;
      meet_layer(bus, 0, 300, fed, at, code);
      cause_delay = cause_first[bus ? 2 : 1] - at;
      mnt_report::note($sformatf("bound passed %0d cycles after the last pixel, %s %0d cycles after it was started",
                                 bound_delay, bus ? "write error" : "abort", cause_delay));

      // one cycle early, in the same cycle, and one cycle late
      for (int shift = -1; shift <= 1; shift++)
        meet_layer(bus, 1, bound_delay - cause_delay + 2 + shift, fed, at, code);
      mnt_report::check(meet_count > 0, "the two causes never met in one cycle");
      if (bus)
        mnt_report::check(meet_handshake[0] > 0 && meet_handshake[1] > 0, $sformatf(
                          "bound passed one cycle after the handshake in %0d layers, two in %0d",
                          meet_handshake[0], meet_handshake[1]));
      mnt_report::note($sformatf("%0d layers with both causes in one cycle", meet_count));
      end_checks();
    endtask

    task test_review(string name);
      case (name)
        "upset_skew": test_upset_skew();
        "upset_done": test_upset_done();
        "upset_burst": test_upset_burst();
        "meet_abort": test_meet(0);
        "meet_bus": test_meet(1);
        default: mnt_report::error($sformatf("unknown test %s", name));
      endcase
    endtask

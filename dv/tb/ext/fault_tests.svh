    mnt_injector fault_inj;
    mnt_rng fault_rng;
    bit [127:0] fault_log[$];
    bit fault_draining;
    bit fault_drain_busy;
    int fault_corrected;
    int fault_retries;
    int fault_uncorr;
    bit fault_scored[mnt_fault];
    bit fault_skip_known;
    int fault_stray;

    task fault_start();
      if (fault_inj != null) return;
      fault_rng = new(64'(seed) * 64'h3000_0005 + 7);
      fault_inj = new(sys, probe, sb, n, fault_rng);
      fault_inj.trace = $test$plusargs("FAULT_TRACE");
      fault_skip_known = $test$plusargs("FAULT_SKIP_KNOWN");
      void'($value$plusargs("FAULT_WATCH=%d", fault_inj.watch_cycles));
      axi.observers.push_back(fault_inj);
      probe.fault_allowed = 1;
      fork
        fault_inj.run();
      join_none
      cycles(2);
    endtask

    // a layer whose model takes the effects of injections
    function mnt_layer fault_commit(mnt_layer_cfg cfg, int data_mode = 0);
      mnt_layer l;
      mnt_fault_model m;
      l = new(cfg);
      cfg.pack(l.desc, rng);
      l.valid = desc_valid(l.desc, n, sp_words);
      for (int i = 0; i < DESC_WORDS; i++) mem.wr32(cfg.desc_addr + 4 * i, l.desc[i]);
      if (!l.valid) mnt_report::error({"fault test layer is not legal: ", cfg.str()});
      m = new(cfg);
      m.period = period;
      m.sum_w = fault_inj.sum_w;
      m.ck_sum_w = fault_inj.ck_sum_w;
      l.model = m;
      fill(m, data_mode, 0);
      m.build(mem);
      sb.register(l);
      return l;
    endfunction

    function mnt_layer fault_make(int c, int k, int r, int s, int pad, int h, int w, bit raw = 0);
      mnt_layer_cfg cfg;
      mnt_layer l;
      cfg = new_cfg();
      cfg.set_conv(c, k, r, s, pad, h, w);
      cfg.raw = raw;
      place(cfg);
      l = fault_commit(cfg);
      mnt_report::note(cfg.str());
      return l;
    endfunction

    function mnt_fault fault_new(mnt_layer l, int site, int g, int t, int pass, int pixel, int row,
                                 int lane, int kind, int attempt = 0, int copy = 0);
      mnt_fault f;
      f = new();
      f.site = site;
      f.layer = l;
      void'($cast(f.model, l.model));
      f.g = g;
      f.t = t;
      f.pass = pass;
      f.pixel = pixel;
      f.row = row;
      f.lane = lane;
      f.kind = kind;
      f.attempt = attempt;
      f.copy = copy;
      f.random_value = fault_rng.word();
      return f;
    endfunction

    function void fault_add(mnt_fault f);
      fault_inj.add(f);
    endfunction

    // error log, read and popped one entry at a time
    task fault_pop(output bit empty);
      bit [31:0] status, e0, e1, e2, e3;
      rd(REG_LOG_STATUS, status);
      empty = status[4:0] == 0;
      if (empty) return;
      rd(REG_LOG_ENTRY0, e0);
      rd(REG_LOG_ENTRY1, e1);
      rd(REG_LOG_ENTRY2, e2);
      rd(REG_LOG_ENTRY3, e3);
      wr(REG_LOG_POP, 32'h1);
      fault_log.push_back({e3, e2, e1, e0});
    endtask

    task fault_drainer();
      bit empty;
      fault_drain_busy = 1;
      while (fault_draining) begin
        fault_pop(empty);
        if (empty) cycles(8);
      end
      fault_drain_busy = 0;
    endtask

    task fault_push(mnt_layer l);
      fault_log.delete();
      fault_draining   = 1;
      fault_drain_busy = 1;
      fork
        fault_drainer();
      join_none
      push(l);
    endtask

    // end of a pushed layer: code, log, counters, interrupt, fault output, image
    task fault_end(mnt_layer l, output bit [3:0] code, input int retries_before);
      bit [31:0] lstat;
      bit seen, empty;
      wait_end(l, lstat, seen);
      fault_draining = 0;
      wait (!fault_drain_busy);
      hung = !seen;
      code = 4'hf;
      if (!seen) begin
        fault_inj.drop_pending(l, "layer did not end");
        return;
      end
      do fault_pop(empty); while (!empty);
      fault_check(l, lstat, fault_inj.retry_jobs - retries_before, code);
    endtask

    task fault_run(mnt_layer l, output bit [3:0] code);
      int prior;
      prior = fault_inj.retry_jobs;
      fault_push(l);
      fault_end(l, code, prior);
    endtask

    function int fault_tile_bytes(mnt_layer l, int tile, bit wrong_only);
      int count;
      bit [31:0] a;
      count = 0;
      foreach (l.model.beat_tile[beat]) begin
        if (l.model.beat_tile[beat] != tile) continue;
        for (int i = 0; i < n; i++) begin
          a = beat + i;
          if (!l.model.exp_byte.exists(a) || !mem.bytes.exists(a)) continue;
          if (!wrong_only || mem.bytes[a] != l.model.exp_byte[a]) count++;
        end
      end
      return count;
    endfunction

    task fault_check(mnt_layer l, bit [31:0] lstat, int retry_jobs, output bit [3:0] code);
      mnt_fault_model m;
      mnt_fault_record rec;
      bit [3:0] want;
      bit [31:0] st, irq, v;
      bit [31:0] entry[4];
      bit [127:0] expect_log[$];
      int fail_tile, first_fail, corrected, last_kind[int];
      void'($cast(m, l.model));

      // code and log entries follow from the predicted verdicts
      want = CODE_OK;
      fail_tile = -1;
      first_fail = 0;
      foreach (m.history[i]) begin
        rec = m.history[i];
        if (rec.v.kind == VRD_UNCORR || rec.v.kind == VRD_CHECKER || rec.drain) begin
          if (rec.attempt == 0) first_fail++;
          else if (fail_tile < 0) begin
            want = CODE_UNCORRECTABLE;
            fail_tile = rec.tile;
          end
        end
        last_kind[rec.tile] = rec.v.kind;
        if (rec.v.kind != VRD_CLEAN || rec.attempt > 0 || rec.drain) begin
          m.log_entry(rec.v, rec.tile / m.tiles, rec.tile % m.tiles, rec.attempt > 0, entry);
          expect_log.push_back({entry[3], entry[2], entry[1], entry[0]});
        end
      end
      code = lstat[LSTAT_CODE_LSB+:LSTAT_CODE_W];
      l.ended = 1;
      mnt_report::note($sformatf(
                       "%s ended %s, %0d verdicts, %0d retries, %0d log entries",
                       l.name,
                       code_name(
                           code
                       ),
                       l.verdicts,
                       retry_jobs,
                       fault_log.size()
                       ));
      mnt_report::check(code == want, $sformatf(
                        "%s: code %s, expected %s", l.name, code_name(code), code_name(want)));
      mnt_report::check(
          lstat[31:LSTAT_LAYER_LSB] == l.cfg.layer_id && lstat[LSTAT_CLIENT_LSB+:
                        LSTAT_CLIENT_W] == 0,
          $sformatf("%s: LAYER_STATUS %h", l.name, lstat));

      mnt_report::check(
          fault_log.size() == expect_log.size(), $sformatf(
          "%s: %0d error-log entries, expected %0d", l.name, fault_log.size(), expect_log.size()));
      foreach (fault_log[i])
        if (i < expect_log.size())
          mnt_report::check(
              fault_log[i] == expect_log[i], $sformatf(
              "%s: log entry %0d is %h, expected %h", l.name, i, fault_log[i], expect_log[i]));

      // counters since reset
      corrected = 0;
      foreach (last_kind[tile])
        if (last_kind[tile] inside {VRD_CORRECTED, VRD_ROW_CHECK, VRD_COL_CHECK}) corrected++;
      rd(REG_CNT_CORRECTED, v);
      if (want == CODE_OK)
        mnt_report::check(
            v == fault_corrected + corrected, $sformatf(
            "%s: CNT_CORRECTED %0d, expected %0d", l.name, v, fault_corrected + corrected));
      else
        mnt_report::check(v >= fault_corrected && v <= fault_corrected + corrected, $sformatf(
                          "%s: CNT_CORRECTED %0d outside %0d..%0d",
                          l.name,
                          v,
                          fault_corrected,
                          fault_corrected + corrected
                          ));
      corrected = v - fault_corrected;
      fault_corrected = v;
      rd(REG_CNT_RETRIES, v);
      mnt_report::check(
          v == fault_retries + retry_jobs, $sformatf(
          "%s: CNT_RETRIES %0d, %0d retry jobs seen", l.name, v - fault_retries, retry_jobs));
      if (want == CODE_OK)
        mnt_report::check(
            retry_jobs == first_fail, $sformatf(
            "%s: %0d retry jobs for %0d failed first attempts", l.name, retry_jobs, first_fail));
      else
        mnt_report::check(
            retry_jobs >= 1 && retry_jobs <= first_fail, $sformatf(
            "%s: %0d retry jobs for %0d failed first attempts", l.name, retry_jobs, first_fail));
      fault_retries = v;
      if (want == CODE_UNCORRECTABLE) fault_uncorr++;
      else if (want == CODE_OK) ok_layers++;
      expect_reg(REG_CNT_UNCORR, fault_uncorr, {l.name, ": CNT_UNCORR"});
      expect_reg(REG_CNT_LAYERS, ok_layers, {l.name, ": CNT_LAYERS"});

      // after a wrong code the next layers are checked from the counts the block reports
      if (code != want) begin
        rd(REG_CNT_UNCORR, v);
        fault_uncorr = v;
        rd(REG_CNT_LAYERS, v);
        ok_layers = v;
      end
      expect_reg(REG_CNT_LOG_DROPPED, 0, {l.name, ": CNT_LOG_DROPPED"});

      // interrupt status, then cleared
      rd(REG_IRQ_STATUS, irq);
      v = 0;
      v[want==CODE_OK?IRQ_LAYER_DONE : IRQ_LAYER_ERROR] = 1;
      v[IRQ_CORRECTED] = corrected != 0;
      mnt_report::check(irq == v, $sformatf("%s: IRQ_STATUS %h, expected %h", l.name, irq, v));
      wr(REG_IRQ_STATUS, 32'hf);

      // fault output and queue state
      rd(REG_STATUS, st);
      if (want == CODE_UNCORRECTABLE)
        mnt_report::check(
            st[STATUS_HALTED] && st[STATUS_FAULT] && !st[STATUS_BUSY] && probe.fault === 1'b1,
            $sformatf("%s: STATUS %h, fault_o %b after UNCORRECTABLE", l.name, st, probe.fault));
      else
        mnt_report::check(!st[STATUS_HALTED] && !st[STATUS_FAULT] && probe.fault === 1'b0,
                          $sformatf("%s: STATUS %h, fault_o %b", l.name, st, probe.fault));

      // output image, and nothing of the tile that failed twice
      sb.check_image(l, want == CODE_OK);
      if (want == CODE_OK)
        mnt_report::check(l.verdicts == m.kg * m.tiles + retry_jobs, $sformatf(
                          "%s: %0d verdicts for %0d tiles and %0d retries",
                          l.name,
                          l.verdicts,
                          m.kg * m.tiles,
                          retry_jobs
                          ));
      if (fail_tile >= 0)
        mnt_report::check(fault_tile_bytes(l, fail_tile, 0) == 0, $sformatf(
                          "%s: %0d bytes of tile %0d written after it failed twice",
                          l.name,
                          fault_tile_bytes(
                              l, fail_tile, 0
                          ),
                          fail_tile
                          ));
      mnt_report::check(l.errors == 0, $sformatf(
                        "%s: %0d errors on the bus or at the verdict port", l.name, l.errors));

      fault_score(l, code, fail_tile);
      fault_inj.drop_pending(l, "layer ended first");
      if (code != CODE_OK) begin
        wr(REG_CTRL, 32'h1 << CTRL_FAULT_CLR);
        cycles(2);
        mnt_report::check(probe.fault === 1'b0, {l.name, ": fault_o after FAULT_CLR"});
        wr(REG_CTRL, 32'h1 << CTRL_RESUME);
      end
    endtask

    // per-site counts, the correction rules on every tile, and silent escapes
    function void fault_score(mnt_layer l, bit [3:0] code, int fail_tile);
      mnt_fault_model m;
      mnt_fault f;
      mnt_site_count c;
      mnt_fault_effect e;
      bit [2:0] seen, want;
      int tile, wrong;
      bit injected[int];
      void'($cast(m, l.model));
      foreach (fault_inj.all[i]) begin
        f = fault_inj.all[i];
        if (f.layer != l || fault_scored.exists(f)) continue;
        fault_scored[f] = 1;
        c = fault_inj.counts[f.site];
        if (!f.done) begin
          if (f.triggered) c.missed++;
          else c.unreached++;
          mnt_report::note({f.triggered ? "not injected: " : "not reached: ", f.str()});
          continue;
        end
        c.injected++;
        if (f.site == SITE_FILT_TREE || f.site == SITE_FILT_CHAIN) begin
          if (code == CODE_OK) c.masked++;
          continue;
        end
        tile = (f.site == SITE_WGT_STORE || f.site == SITE_FILT_STORE) ? m.tile_index(f.g, 0) :
            f.tile();
        injected[tile] = 1;
        if (!m.observed.exists(tile) || m.observed[tile].size() <= f.attempt) begin
          mnt_report::note({"no verdict for the injected attempt: ", f.str()});
          continue;
        end
        seen = m.observed[tile][f.attempt];
        want = m.expect_kind(tile / m.tiles, tile % m.tiles, f.attempt);
        case (seen)
          VRD_CORRECTED: c.corrected++;
          VRD_ROW_CHECK, VRD_COL_CHECK: c.checks++;
          VRD_CHECKER: c.checker_faults++;
          VRD_CLEAN: c.masked++;
          default: ;
        endcase
        if (m.observed[tile].size() > f.attempt + 1) c.retried++;
        if (tile == fail_tile) c.uncorrectable++;
        if (seen != want) c.mismatches++;
        wrong = fault_tile_bytes(l, tile, 1);
        if (wrong != 0 || (want != VRD_CLEAN && seen == VRD_CLEAN)) begin
          c.escapes++;
          mnt_report::error($sformatf(
                            "silent escape, %0d wrong bytes, verdict %s for %s: %s",
                            wrong,
                            kind_name(
                                seen
                            ),
                            kind_name(
                                want
                            ),
                            f.str()
                            ));
        end
        if (fault_inj.trace)
          mnt_report::note($sformatf(
                           "verdict %s, predicted %s, %0d attempts: %s",
                           kind_name(
                               seen
                           ),
                           kind_name(
                               want
                           ),
                           m.observed[tile].size(),
                           f.str()
                           ));
      end

      // wrong output in a tile that was not injected, such as the other bank's tile
      for (int t = 0; t < m.kg * m.tiles; t++) begin
        if (injected.exists(t)) continue;
        wrong = fault_tile_bytes(l, t, 1);
        if (wrong == 0) continue;
        fault_stray++;
        mnt_report::error(
            $sformatf("%s: %0d wrong bytes in tile %0d, which was not injected", l.name, wrong, t));
      end

      // single values are corrected, two are never, untouched tiles never flag
      foreach (m.observed[t]) begin
        for (int a = 0; a < m.observed[t].size(); a++) begin
          seen = m.observed[t][a];
          if (!m.has_effect(t, a)) begin
            if (!injected.exists(t) && !m.sticky.exists(t / m.tiles))
              mnt_report::check(
                  seen == VRD_CLEAN, $sformatf(
                  "%s: tile %0d without injection has verdict %s", l.name, t, kind_name(seen)));
            continue;
          end
          e = m.effects[t][a];
          if (e.bits == 0 && e.side_terms == 0 && e.values() == 1)
            mnt_report::check(seen == VRD_CORRECTED, $sformatf(
                              "%s: tile %0d attempt %0d, one corrupted value, verdict %s",
                              l.name,
                              t,
                              a,
                              kind_name(
                                  seen
                              )
                              ));
          if (e.values() >= 2)
            mnt_report::check(!(seen inside {VRD_CORRECTED, VRD_ROW_CHECK, VRD_COL_CHECK}),
                              $sformatf(
                              "%s: tile %0d attempt %0d, %0d corrupted values, verdict %s",
                              l.name,
                              t,
                              a,
                              e.values(),
                              kind_name(
                                  seen
                              )
                              ));
        end
      end
    endfunction

    function void fault_report(string title);
      mnt_site_count c;
      mnt_site_count total;
      string offsets;
      total = new();
      mnt_report::note($sformatf(
                       "%s: site, injected, not reached, missed, corrected, row/col check, retried, uncorrectable, checker, masked, escapes, mismatches",
                       title
                       ));
      for (int s = 0; s < SITES; s++) begin
        c = fault_inj.counts[s];
        if (c.injected + c.missed + c.unreached == 0) continue;
        offsets = "";
        foreach (c.offsets[o])
        offsets = {offsets, $sformatf(" %s%0d:%0d", o < 0 ? "" : "+", o, c.offsets[o])};
        mnt_report::note($sformatf(
                         "  %-20s %4d %4d %4d %4d %4d %4d %4d %4d %4d %4d %4d  found at%s",
                         site_name(
                             s
                         ),
                         c.injected,
                         c.unreached,
                         c.missed,
                         c.corrected,
                         c.checks,
                         c.retried,
                         c.uncorrectable,
                         c.checker_faults,
                         c.masked,
                         c.escapes,
                         c.mismatches,
                         offsets
                         ));
        total.injected += c.injected;
        total.missed += c.missed;
        total.unreached += c.unreached;
        total.corrected += c.corrected;
        total.checks += c.checks;
        total.retried += c.retried;
        total.uncorrectable += c.uncorrectable;
        total.checker_faults += c.checker_faults;
        total.masked += c.masked;
        total.escapes += c.escapes;
        total.mismatches += c.mismatches;
      end
      mnt_report::note($sformatf(
                       "  %-20s %4d %4d %4d %4d %4d %4d %4d %4d %4d %4d %4d",
                       "total",
                       total.injected,
                       total.unreached,
                       total.missed,
                       total.corrected,
                       total.checks,
                       total.retried,
                       total.uncorrectable,
                       total.checker_faults,
                       total.masked,
                       total.escapes,
                       total.mismatches
                       ));
      mnt_report::note($sformatf(
                       "  tiles without an injection written with wrong data: %0d", fault_stray));
      mnt_report::check(total.escapes + fault_stray == 0, $sformatf(
                        "%s: %0d silent escapes", title, total.escapes + fault_stray));
      mnt_report::check(
          total.missed == 0, $sformatf(
          "%s: %0d injections found no cycle that held their target", title, total.missed));
      mnt_report::check(total.mismatches == 0, $sformatf(
                        "%s: %0d verdicts differ from the prediction", title, total.mismatches));
    endfunction

    // an injection a directed test depends on
    function void fault_done(mnt_fault f);
      mnt_report::check(f.done, {"injection did not happen: ", f.str()});
      if (f.done)
        mnt_report::note($sformatf(
                         "injected at cycle %0d, %0d after the nominal cycle: %s",
                         f.at,
                         f.at - f.nominal,
                         f.str()
                         ));
    endfunction

    // campaign layers stay at P <= 32 so that k-groups use separate slots
    function mnt_layer fault_campaign_layer();
      mnt_layer_cfg cfg;
      mnt_layer l;
      int pick;
      cfg  = new_cfg();
      pick = rng.below(4);
      if (n == 8)
        case (pick)
          0:
          cfg.set_conv(rng.range(2, 2 * n), rng.range(2, 2 * n + 3), 3, 1, 1, rng.range(6, 11),
                       rng.range(6, 11));
          1:
          cfg.set_conv(rng.range(n / 2, 3 * n), rng.range(2, 3 * n), 1, 1, 0, rng.range(6, 14),
                       rng.range(6, 14));
          2:
          cfg.set_conv(rng.range(2, n + 3), rng.range(2, 2 * n), 3, 2, 1, rng.range(12, 22),
                       rng.range(12, 22));
          default:
          cfg.set_conv(rng.range(2, n), rng.range(2, n + 2), 5, 1, 2, rng.range(6, 10), rng.range(
                       6, 10));
        endcase
      else if (pick < 3)
        cfg.set_conv(rng.range(8, n), rng.range(n / 2, 2 * n), 1, 1, 0, rng.range(16, 24),
                     rng.range(24, 32));
      else
        cfg.set_conv(rng.range(8, n), rng.range(8, n + 8), 3, 1, 1, rng.range(8, 15), rng.range(
                     8, 15));
      cfg.raw  = rng.percent(30);
      cfg.relu = rng.percent(50);
      place(cfg);
      l = fault_commit(cfg);
      mnt_report::note(cfg.str());
      return l;
    endfunction

    function int fault_kind(int site);
      int pick;
      pick = fault_rng.below(10);
      if (site == SITE_CELL_FIRST) return FK_CLEAR;
      if (site inside {SITE_ACC_SUM, SITE_SYN_COL_SUM, SITE_SYN_ROW_SUM, SITE_SYN_ROW_SNAP,
                       SITE_SYN_ROW_SYN, SITE_SYN_COL_SYN, SITE_RCK_LANE, SITE_RCK_REF}) begin
        if (pick < 4) return FK_FLIP;
        if (pick < 6) return FK_TOP;
        if (pick < 8) return FK_RANDOM;
        return pick == 8 ? FK_WRAP_ROW : FK_WRAP_COL;
      end
      if (pick < 6) return FK_FLIP;
      return pick < 8 ? FK_TOP : FK_RANDOM;
    endfunction

    // a third of the draws corrupt one data value, the rest take any site of a tile
    function int fault_site();
      int data[4];
      data = '{SITE_CELL_PROD, SITE_CELL_SUM, SITE_ACC_SUM, SITE_CELL_WACT};
      if (fault_rng.percent(35)) return data[fault_rng.below(4)];
      return fault_rng.below(SITE_RCK_REF + 1);
    endfunction

    // one random site of the array, accumulator, syndromes or row checker for a tile attempt
    function mnt_fault fault_random(mnt_layer l, int g, int t, int attempt = 0, int only = -1);
      mnt_fault f;
      mnt_fault_model m;
      int site, pixels;
      void'($cast(m, l.model));
      pixels = m.tile_count(t);
      for (int tries = 0; tries < 60; tries++) begin
        site = only >= 0 ? only : fault_site();

        f = fault_new(
            l,
            site,
            g,
            t,
            fault_rng.below(
                m.passes
            ),
            fault_rng.below(
                pixels
            ),
            fault_rng.below(
                n
            ),
            fault_rng.below(
                n
            ),
            fault_kind(
                site
            ),
            attempt,
            fault_rng.below(
                2)
        );
        case (site)
          SITE_SIDE_VALID, SITE_SIDE_FIRST, SITE_SIDE_TILE_FIRST, SITE_SIDE_TILE_LAST,
              SITE_SIDE_BANK, SITE_SIDE_PIXEL, SITE_SIDE_TAG:
          f.row = fault_rng.range(1, 2 * n + 2);
          SITE_ACC_SUM: f.lane = fault_rng.percent(85) ? fault_rng.below(n) : n;
          SITE_CELL_FIRST: f.pixel = 0;
          SITE_CELL_WACT: if (fault_rng.percent(50)) f.pixel = pixels - 1;
          SITE_SYN_ROW_SUM: begin
            // the running sum of the last pixel is taken into the snapshot as it is formed
            if (pixels < 2) continue;
            f.pass  = m.passes - 1;
            f.pixel = fault_rng.below(pixels - 1);
          end
          SITE_SYN_COL_SUM, SITE_SYN_ROW_SNAP, SITE_SYN_ROW_SYN, SITE_RCK_REF:
          f.pass = m.passes - 1;
          SITE_SYN_COL_SYN, SITE_SYN_COL_PIX: begin
            if (pixels < 40) continue;
            f.pass = m.passes - 1;
          end
          SITE_RCK_LANE: begin
            if (m.passes < 2) continue;
            f.pass = fault_rng.below(m.passes - 1);
          end
          default: ;
        endcase
        if (site == SITE_SIDE_FIRST && fault_rng.percent(50)) f.pixel = 0;

        // A pass-first flag lost at pixel 0 behind the head also moves the end of the tile before
        // it in the accumulator's own sideband, which fails that tile as well while its verdict is
        // open. The model charges the flipped tile alone, so the case can be left out.
        if (fault_skip_known && site == SITE_SIDE_FIRST && f.pixel == 0 && f.row > n + 2) continue;

        // a tile_last raised at the last pixel of an earlier pass looks like the tile's end to
        // the verdict latency monitor, so it is raised after the array's outputs only
        if (site == SITE_SIDE_TILE_LAST && f.pass != m.passes - 1 && f.pixel == pixels - 1 &&
            f.row <= n + 2)
          f.row = fault_rng.range(n + 3, 2 * n + 2);
        if (!fault_inj.distinct(f)) continue;
        return f;
      end
      return null;
    endfunction

    // two data values of one tile attempt, at different lanes and pixels
    function void fault_two_values(mnt_layer l, int g, int t, int attempt = 0);
      mnt_fault a, b;
      int sites[3];
      sites = '{SITE_ACC_SUM, SITE_CELL_SUM, SITE_CELL_PROD};
      for (int tries = 0; tries < 20; tries++) begin
        a = fault_random(l, g, t, attempt, sites[fault_rng.below(3)]);
        b = fault_random(l, g, t, attempt, sites[fault_rng.below(3)]);
        if (a == null || b == null || a.lane >= n || b.lane >= n) continue;
        if (a.lane == b.lane || a.pixel == b.pixel) continue;
        fault_add(a);
        fault_add(b);
        return;
      end
    endfunction

    // a fault that makes the attempt fail its checks
    function mnt_fault fault_failing(mnt_layer l, int g, int t, int attempt);
      int sites[4];
      sites = '{SITE_CELL_ACT, SITE_CK_ACT, SITE_SIDE_PIXEL, SITE_SYN_ROW_SUM};
      return fault_random(l, g, t, attempt, sites[fault_rng.below(4)]);
    endfunction

    function void fault_plan(mnt_layer l, int index);
      mnt_fault f;
      mnt_fault_model m;
      int store_g, last_t, pick;
      void'($cast(m, l.model));
      store_g = -1;
      last_t = m.tiles - 1;
      pick = index % 8;

      // the layer ends UNCORRECTABLE in two of eight layers
      if (pick == 3) begin
        store_g = m.kg - 1;
        f = fault_new(
            l,
            fault_rng.percent(
                50
            ) ? SITE_WGT_STORE : SITE_FILT_STORE,
            store_g,
            0,
            fault_rng.below(
                m.passes
            ),
            0,
            fault_rng.below(
                n
            ),
            fault_rng.below(
                n
            ),
            FK_FLIP,
            0,
            fault_rng.below(
                2)
        );
        fault_add(f);
      end else if (pick == 6) begin
        f = fault_failing(l, m.kg - 1, last_t, 0);
        if (f != null) fault_add(f);
        f = fault_failing(l, m.kg - 1, last_t, 1);
        if (f != null) fault_add(f);
      end

      // a glitch in a filter builder changes nothing
      if (fault_rng.percent(25)) begin
        f = fault_new(
            l,
            fault_rng.percent(
                50
            ) ? SITE_FILT_TREE : SITE_FILT_CHAIN,
            fault_rng.below(
                m.kg
            ),
            0,
            fault_rng.below(
                m.passes
            ),
            0,
            fault_rng.below(
                n
            ),
            0,
            FK_FLIP
        );
        fault_add(f);
      end

      for (int g = 0; g < m.kg; g++)
      for (int t = 0; t < m.tiles; t++) begin
        if (g == store_g) continue;
        if (pick == 6 && g == m.kg - 1 && t == last_t) continue;
        if (!fault_rng.percent(n == 8 ? 85 : 100)) continue;
        if (fault_rng.percent(12)) begin
          fault_two_values(l, g, t);
          continue;
        end
        f = fault_random(l, g, t);
        if (f != null) fault_add(f);
      end
    endfunction

    // a layer that hung is left behind with a reset, which clears the counters
    task fault_settle();
      if (!hung) return;
      recover();
      fault_corrected = 0;
      fault_retries = 0;
      fault_uncorr = 0;
    endtask

    task test_fault_campaign();
      mnt_layer l;
      bit [3:0] code;
      int layers;
      fault_start();
      set_irq_enable(4'hf);
      layers = n == 8 ? 100 : 16;
      void'($value$plusargs("FAULT_LAYERS=%d", layers));
      for (int i = 0; i < layers; i++) begin
        l = fault_campaign_layer();
        fault_plan(l, i);
        fault_run(l, code);
        fault_settle();
      end
      fault_report($sformatf("fault campaign, N = %0d", n));
      end_checks();
    endtask

    // a weight byte at rest under a channel that is nonzero at one pixel only
    task test_fault_dr1();
      mnt_layer l;
      mnt_fault f;
      mnt_fault_model m;
      bit [3:0] code;
      int row, lane, pix;
      fault_start();
      set_irq_enable(4'hf);
      row = 5;
      lane = 7;
      l = fault_make(n, n, 1, 1, 0, n == 8 ? 8 : 16, n == 8 ? 16 : 32);
      m = fault_model(l);
      pix = 3 * l.cfg.w_out + 5;
      for (int y = 0; y < l.cfg.h_in; y++)
        for (int x = 0; x < l.cfg.w_in; x++)
          mem.wr8(m.in_addr(row, y, x), y * l.cfg.w_in + x == pix ? 8'd77 : 8'd0);
      m.build(mem);
      f = fault_new(l, SITE_WGT_STORE, 0, 0, 0, 0, row, lane, FK_FLIP);
      fault_add(f);
      fault_run(l, code);
      fault_done(f);
      fault_expect(l, 0, '{VRD_CHECKER, VRD_CHECKER}, "DR-1");
      mnt_report::check(code == CODE_UNCORRECTABLE, "DR-1: the layer must end UNCORRECTABLE");
      fault_after_uncorrectable();
      end_checks();
    endtask

    function mnt_fault_model fault_model(mnt_layer l);
      mnt_fault_model m;
      void'($cast(m, l.model));
      return m;
    endfunction

    // the weights and inputs are reloaded by a fault-free layer after RESUME
    task fault_after_uncorrectable();
      mnt_layer l;
      bit [3:0] code;
      l = fault_make(n + 1, n + 2, 3, 1, 1, 6, 6);
      fault_run(l, code);
    endtask

    // an activation register upset under a weight row with one nonzero weight
    task test_fault_dr2();
      mnt_layer l;
      mnt_fault f;
      mnt_fault_model m;
      bit [3:0] code;
      int row, lane;
      fault_start();
      set_irq_enable(4'hf);
      row = 2;
      lane = 5;
      l = fault_make(n, n, 1, 1, 0, 8, 8);
      m = fault_model(l);
      for (int k = 0; k < n; k++) mem.wr8(m.wgt_addr(0, 0, row, k), k == lane ? 8'd3 : 8'd0);
      m.build(mem);
      for (int tries = 0; tries < 50; tries++) begin
        f = fault_new(l, SITE_CELL_ACT, 0, 0, 0, fault_rng.below(m.tile_count(0)), row, 0, FK_FLIP);
        if (fault_inj.distinct(f)) break;
      end
      fault_add(f);
      fault_run(l, code);
      fault_done(f);
      fault_expect(l, 0, '{VRD_CHECKER, VRD_CLEAN}, "DR-2");
      end_checks();
    endtask

    // the observed verdicts of one tile, attempt by attempt
    function void fault_expect(mnt_layer l, int tile, bit [2:0] kinds[], string what);
      mnt_fault_model m;
      string seen;
      m = fault_model(l);
      seen = "";
      if (m.observed.exists(tile))
        foreach (m.observed[tile][i]) seen = {seen, " ", kind_name(m.observed[tile][i])};
      mnt_report::check(m.observed.exists(tile) && m.observed[tile].size() == kinds.size(),
                        $sformatf(
                        "%s: tile %0d verdicts%s, expected %0d", what, tile, seen, kinds.size()));
      if (!m.observed.exists(tile)) return;
      foreach (kinds[i])
      if (i < m.observed[tile].size())
        mnt_report::check(m.observed[tile][i] == kinds[i], $sformatf(
                          "%s: tile %0d attempt %0d verdict %s, expected %s",
                          what,
                          tile,
                          i,
                          kind_name(
                              m.observed[tile][i]
                          ),
                          kind_name(
                              kinds[i]
                          )
                          ));
    endfunction

    // P above 32, the last tile of k-group 0 fails its first attempt
    task test_fault_dr3();
      mnt_layer l;
      mnt_fault_model m;
      bit [3:0] code;
      int last;
      fault_start();
      set_irq_enable(4'hf);
      l = fault_make(4 * n + 1, 2 * n, 3, 1, 1, n == 8 ? 10 : 8, n == 8 ? 10 : 8);
      m = fault_model(l);
      mnt_report::check(m.passes > 32, $sformatf("DR-3: P = %0d", m.passes));
      last = m.tiles - 1;
      fault_two_values(l, 0, last);
      fault_run(l, code);
      fault_expect(l, m.tile_index(0, last), '{VRD_UNCORR, VRD_CLEAN}, "DR-3");
      end_checks();
    endtask

    // the last tile of k-group 0 is retried while k-group 1 is resident
    task test_fault_dr4();
      mnt_layer l;
      mnt_fault_model m;
      mnt_fault f;
      bit [3:0] code;
      int last, tile;
      longint retry_at, resident_at, other_at;
      fault_start();
      set_irq_enable(4'hf);
      l = fault_make(n, 2 * n, 3, 1, 1, n == 8 ? 10 : 16, n == 8 ? 10 : 16);
      m = fault_model(l);
      last = m.tiles - 1;
      tile = m.tile_index(0, last);
      f = fault_random(l, 0, last, 0, SITE_CELL_ACT);
      f.pass = m.passes - 1;
      if (!fault_inj.distinct(f)) f = fault_random(l, 0, last, 0, SITE_CK_ACT);
      fault_add(f);
      fault_inj.jobs_seen.delete();
      fault_inj.jobs_at.delete();
      fault_inj.loads_done.delete();
      fault_inj.loads_at.delete();
      fault_run(l, code);
      fault_done(f);
      fault_expect(l, tile, '{VRD_CHECKER, VRD_CLEAN}, "DR-4");

      // k-group 1 loaded before the retry, and one of its tiles ran before it
      retry_at = -1;
      resident_at = -1;
      other_at = -1;
      foreach (fault_inj.jobs_seen[i]) begin
        if (fault_inj.jobs_seen[i] == (tile | (1 << 30))) retry_at = fault_inj.jobs_at[i];
        if ((fault_inj.jobs_seen[i] & 32'hffff) / m.tiles == 1 && other_at < 0)
          other_at = fault_inj.jobs_at[i];
      end
      foreach (fault_inj.loads_done[i])
        if (fault_inj.loads_done[i] == 1) resident_at = fault_inj.loads_at[i];
      mnt_report::note($sformatf(
                       "DR-4: k-group 1 loaded at cycle %0d, its first job at %0d, retry job at %0d",
                       resident_at,
                       other_at,
                       retry_at
                       ));
      mnt_report::check(retry_at > 0 && resident_at > 0 && resident_at < retry_at,
                        "DR-4: k-group 1 was not resident when the retry was issued");
      mnt_report::check(other_at > 0 && other_at < retry_at,
                        "DR-4: no tile of k-group 1 was issued before the retry");
      end_checks();
    endtask

    // builder glitches recover, a filter copy upset at rest ends the layer
    task test_fault_dr5();
      mnt_layer l;
      mnt_fault_model m;
      mnt_fault a, b;
      bit [3:0] code;
      fault_start();
      set_irq_enable(4'hf);
      l = fault_make(n + 3, 2 * n, 3, 1, 1, 8, 8);
      m = fault_model(l);
      a = fault_new(l, SITE_FILT_TREE, 0, 0, 4, 0, 3, 0, FK_FLIP);
      b = fault_new(l, SITE_FILT_CHAIN, 1, 0, 11, 0, n - 1, 0, FK_TOP);
      fault_add(a);
      fault_add(b);
      fault_run(l, code);
      fault_done(a);
      fault_done(b);
      mnt_report::check(code == CODE_OK, "DR-5: builder glitches must be filtered");

      l = fault_make(n + 3, 2 * n, 3, 1, 1, 8, 8);
      m = fault_model(l);
      a = fault_new(l, SITE_FILT_STORE, 1, 0, 7, 0, 2, 0, FK_FLIP, 0, 1);
      fault_add(a);
      fault_run(l, code);
      fault_done(a);
      fault_expect(l, m.tile_index(1, 0), '{VRD_CHECKER, VRD_CHECKER}, "DR-5 filter copy");
      mnt_report::check(code == CODE_UNCORRECTABLE, "DR-5: a filter copy upset must end the layer");
      fault_after_uncorrectable();
      end_checks();
    endtask

    // a fault in the checksum column leaves the data alone
    task test_fault_colcheck();
      mnt_layer l;
      mnt_fault_model m;
      mnt_fault f;
      bit [3:0] code;
      fault_start();
      set_irq_enable(4'hf);
      l = fault_make(n + 2, n + 3, 3, 1, 1, 9, 9, 1);
      m = fault_model(l);
      f = fault_random(l, 0, 0, 0, SITE_CK_PROD);
      fault_add(f);
      fault_run(l, code);
      fault_done(f);
      fault_expect(l, 0, '{VRD_COL_CHECK}, "checksum column");

      // the checksum lane of the accumulator
      l = fault_make(n + 2, n + 3, 3, 1, 1, 9, 9);
      m = fault_model(l);
      for (int tries = 0; tries < 50; tries++) begin
        f = fault_random(l, 1, m.tiles - 1, 0, SITE_ACC_SUM);
        f.lane = n;
        if (fault_inj.distinct(f)) break;
      end
      fault_add(f);
      fault_run(l, code);
      fault_done(f);
      fault_expect(l, m.kg * m.tiles - 1, '{VRD_COL_CHECK}, "checksum lane");
      end_checks();
    endtask

    // the pixel index that one syndrome copy carries with its column syndrome
    task test_fault_copy_pixel();
      mnt_layer l;
      mnt_fault f;
      bit [3:0] code;
      fault_start();
      set_irq_enable(4'hf);
      l = fault_make(n + 2, n + 3, 3, 1, 1, 9, 9);
      f = fault_random(l, 0, 0, 0, SITE_SYN_COL_PIX);
      f.kind = FK_FLIP;
      f.bit_index = 0;
      fault_add(f);
      fault_run(l, code);
      fault_done(f);
      fault_expect(l, 0, '{VRD_CHECKER, VRD_CLEAN}, "pixel index of one syndrome copy");
      end_checks();
    endtask

    // the last tile of the layer is retried
    task test_fault_retry_last();
      mnt_layer l;
      mnt_fault_model m;
      mnt_fault f;
      bit [3:0] code;
      fault_start();
      set_irq_enable(4'hf);
      l = fault_make(n + 1, 2 * n - 1, 3, 1, 1, 10, 10);
      m = fault_model(l);
      f = fault_failing(l, m.kg - 1, m.tiles - 1, 0);
      fault_add(f);
      fault_run(l, code);
      fault_done(f);
      fault_expect(l, m.kg * m.tiles - 1,
                   '{f.model.expect_kind(m.kg - 1, m.tiles - 1, 0), VRD_CLEAN},
                   "retry of the last tile");
      mnt_report::check(code == CODE_OK, "retry of the last tile: layer must end OK");
      end_checks();
    endtask

    // two neighbouring tiles fail their first attempt
    task test_fault_back_to_back();
      mnt_layer l;
      mnt_fault_model m;
      mnt_fault a, b;
      bit [3:0] code;
      fault_start();
      set_irq_enable(4'hf);
      l = fault_make(n, n + 2, 3, 1, 1, n == 8 ? 14 : 24, n == 8 ? 14 : 32);
      m = fault_model(l);
      a = fault_failing(l, 0, 1, 0);
      b = fault_failing(l, 0, 2, 0);
      fault_add(a);
      fault_add(b);
      fault_run(l, code);
      fault_done(a);
      fault_done(b);
      fault_expect(l, 1, '{a.model.expect_kind(0, 1, 0), VRD_CLEAN}, "back to back, first");
      fault_expect(l, 2, '{b.model.expect_kind(0, 2, 0), VRD_CLEAN}, "back to back, second");
      end_checks();
    endtask

    // outstanding write responses of a tile when the next one fails twice
    task test_fault_writes_outstanding();
      mnt_layer l;
      mnt_fault_model m;
      mnt_fault a, b;
      bit [3:0] code;
      int tile, prior, outstanding;
      fault_start();
      set_irq_enable(4'hf);
      axi.timing.blat_min = 150;
      axi.timing.blat_max = 250;
      l = fault_make(n, n + 2, 1, 1, 0, n == 8 ? 12 : 20, n == 8 ? 16 : 32);
      m = fault_model(l);
      tile = 2;
      a = fault_failing(l, 0, tile, 0);
      b = fault_failing(l, 0, tile, 1);
      fault_add(a);
      fault_add(b);
      prior = fault_inj.retry_jobs;
      fault_push(l);
      outstanding = -1;
      fork
        begin
          repeat (400000) begin
            @(posedge sys.clk);
            if (m.observed.exists(tile) && m.observed[tile].size() >= 2) begin
              outstanding = axi.wr_out + axi.b_q.size();
              break;
            end
          end
        end
      join_none
      fault_end(l, code, prior);
      fault_done(a);
      fault_done(b);
      mnt_report::note(
          $sformatf("second failure of tile %0d with %0d writes outstanding", tile, outstanding));
      mnt_report::check(outstanding > 0, "no write was outstanding at the second failure");
      mnt_report::check(code == CODE_UNCORRECTABLE, "second failure: layer must end UNCORRECTABLE");
      axi.timing = new();
      fault_after_uncorrectable();
      end_checks();
    endtask

    // reset while a retry runs and writes are outstanding, then APB and a layer at once
    task test_fault_reset();
      mnt_layer l;
      mnt_layer next;
      mnt_fault_model m;
      mnt_fault f;
      bit [31:0] unused;
      bit [3:0] code;
      bit err;
      int tile;
      longint retry_seen;
      fault_start();
      set_irq_enable(4'h3);
      axi.timing.blat_min = 150;
      axi.timing.blat_max = 250;
      l = fault_make(n, n + 2, 1, 1, 0, n == 8 ? 12 : 20, n == 8 ? 16 : 32);
      m = fault_model(l);
      tile = 2;
      f = fault_failing(l, 0, tile, 0);
      fault_add(f);
      fault_push(l);
      retry_seen = 0;
      repeat (400000) begin
        @(posedge sys.clk);
        if (fault_inj.retry_jobs > 0 && axi.wr_out > 0) break;
      end
      mnt_report::check(
          fault_inj.retry_jobs > 0 && axi.wr_out > 0, $sformatf(
          "DR-12: retry %0d with %0d writes outstanding", fault_inj.retry_jobs, axi.wr_out));
      mnt_report::note(
          $sformatf(
          "DR-12: reset during the retry of tile %0d, %0d writes outstanding", tile, axi.wr_out));
      fault_draining = 0;
      wait (!fault_drain_busy);

      @(negedge sys.clk);
      sys.rst_n <= 1'b0;
      repeat (3) @(negedge sys.clk);
      sys.rst_n <= 1'b1;
      apb.allow_wait = 1;
      apb.access(1, REG_IRQ_ENABLE, 32'h3, unused, err, 1);
      apb.allow_wait = 0;
      mnt_report::check(apb.waits == 1 && !err, $sformatf(
                        "DR-12: APB write at the release, %0d wait states (expected 1), PSLVERR %0d",
                        apb.waits,
                        err
                        ));
      fault_inj.drop_pending(l, "reset");
      l.ended = 1;
      after_reset();
      fault_corrected = 0;
      fault_retries = 0;
      fault_uncorr = 0;
      axi.timing = new();

      next = fault_make(n + 1, n + 3, 3, 1, 1, 8, 8);
      fault_run(next, code);
      mnt_report::check(code == CODE_OK, "DR-12: layer after the reset");
      reset_values_after_layer();
      end_checks();
    endtask

    // the counters a reset cleared hold only the layer run after it
    task reset_values_after_layer();
      expect_reg(REG_CNT_RETRIES, 0, "after reset, CNT_RETRIES");
      expect_reg(REG_CNT_UNCORR, 0, "after reset, CNT_UNCORR");
      expect_reg(REG_CNT_LAYERS, 1, "after reset, CNT_LAYERS");
    endtask

    // pixel index upset in the sideband before lane 0
    task test_fault_dr13();
      mnt_layer l;
      mnt_fault_model m;
      mnt_fault f;
      bit [3:0] code;
      fault_start();
      set_irq_enable(4'hf);
      l = fault_make(n, n, 3, 1, 1, n == 8 ? 8 : 16, n == 8 ? 8 : 16);
      m = fault_model(l);
      f = fault_new(l, SITE_SIDE_PIXEL, 0, 0, 5, 20, n + 2, 0, FK_TOP);
      fault_add(f);
      fault_run(l, code);
      fault_done(f);
      fault_expect(l, 0, '{VRD_CHECKER, VRD_CLEAN}, "DR-13");
      end_checks();
    endtask

    // K = 33, pass-first lost into one row, and a dropped shadow row write. The flag entering
    // cell (row, 0) has no deposit site, so the flag of that cell is cleared, which stops the swap
    // from column 1 on, the checksum cell included.
    task test_fault_dr15();
      mnt_layer l;
      mnt_fault_model m;
      mnt_fault a, b;
      bit [3:0] code;
      int g, row;
      fault_start();
      set_irq_enable(4'hf);
      l   = fault_make(n, 33, 3, 1, 1, n == 8 ? 10 : 16, n == 8 ? 10 : 16);
      m   = fault_model(l);
      g   = m.kg - 1;
      row = 7;
      a   = fault_new(l, SITE_CELL_FIRST, g, 0, 3, 0, row, 0, FK_CLEAR);
      b   = fault_new(l, SITE_CELL_WSH, g, m.tiles - 1, 4, 0, row, 0, FK_DROP);
      fault_add(a);
      fault_add(b);
      fault_run(l, code);
      fault_done(a);
      fault_done(b);
      if (b.why != "") mnt_report::error({"DR-15 dropped row: ", b.why});
      fault_expect(l, m.tile_index(g, 0), '{VRD_CHECKER, VRD_CLEAN}, "DR-15 pass-first lost");
      fault_expect(l, m.tile_index(g, m.tiles - 1), '{VRD_CHECKER, VRD_CLEAN},
                   "DR-15 shadow row dropped");
      end_checks();
    endtask

    // a word of a checked tile changes between its verdict and the drain
    task test_fault_dr14();
      mnt_layer l;
      mnt_fault_model m;
      bit [3:0] code;
      logic [31:0] old, now;
      int prior, reads;
      fault_start();
      set_irq_enable(4'hf);
      l = fault_make(n, n, 1, 1, 0, 4, 4, 1);
      m = fault_model(l);
      prior = fault_inj.retry_jobs;
      fault_push(l);
      repeat (200000) begin
        @(negedge sys.clk);
        if (m.observed.exists(0)) break;
      end
      reads = 0;
      repeat (2000) begin
        @(negedge sys.clk);
        if (tb.dut.out_acc_rd_en === 1'b1) begin
          reads++;
          if (reads == 3) break;
        end
      end
      mnt_report::check(reads == 3 && m.observed.exists(0),
                        "DR-14: no drain read after the verdict");
      repeat (prm::ACC_RD_LAT) @(negedge sys.clk);
      tb.inject.corrupt_read(0, 3, old, now);
      mnt_report::note($sformatf("DR-14: lane 0 word of the third drain read %h -> %h", old, now));

      // the drain reads pixels in order, so pixel 2 fails the re-check and the tile is retried
      m.drain_tile.push_back(0);
      m.drain_pixel.push_back(reads - 1);
      fault_end(l, code, prior);
      mnt_report::check(code == CODE_OK, "DR-14: layer must end OK");
      mnt_report::check(m.drain_tile.size() == 0, "DR-14: the drain re-check did not fail");
      fault_expect(l, 0, '{VRD_CLEAN, VRD_CLEAN}, "DR-14");
      end_checks();
    endtask

    // P = 1 and full tiles back to back, fault-free
    task test_fault_dr16();
      mnt_layer l;
      fault_start();
      set_irq_enable(4'h3);
      l = make(n, n, 1, 1, 0, n == 8 ? 12 : 16, n == 8 ? 16 : 32);
      mnt_report::note(l.cfg.str());
      mnt_report::check(l.cfg.passes() == 1 && l.cfg.npix() % (8 * n) == 0 && l.cfg.tiles() >= 2,
                        "DR-16: layer shape");
      push(l);
      finish_layer(l, CODE_OK);
      end_checks();
    endtask

    // a sideband upset must end in a CHECKER verdict and a retry of its own tile
    task fault_side(string what, int site, int tile, int pass, int pixel, int stage, int c, int k,
                    int r, int s, int h, int w);
      mnt_layer l;
      mnt_fault_model m;
      mnt_fault f;
      bit [3:0] code;
      fault_start();
      set_irq_enable(4'hf);
      l = fault_make(c, k, r, s, r / 2, h, w);
      m = fault_model(l);
      f = fault_new(
          l,
          site,
          0,
          tile,
          pass < 0 ? m.passes - 1 : pass,
          pixel < 0 ? m.tile_count(
              tile
          ) - 1 : pixel,
          stage,
          0,
          FK_FLIP
      );
      fault_add(f);
      fault_run(l, code);
      fault_done(f);
      fault_expect(l, tile, '{VRD_CHECKER, VRD_CLEAN}, what);
      fault_settle();
      end_checks();
    endtask

    // DR-15 at a layer boundary. Layer a has one pass, so the first pass of layer b must carry a
    // new tag. Clearing pass-first in cell (3, 0) keeps the old weights from column 1 on, the
    // checksum cell included. Only lane 1 of row 3 differs between the layers, so without the tag
    // check the tile would show one row syndrome and be written with a wrong lane 1.
    task test_fault_tag_layer();
      mnt_layer a, b;
      mnt_fault_model ma, mb;
      mnt_fault f;
      bit [3:0] code;
      fault_start();
      set_irq_enable(4'hf);
      a  = fault_make(n, 2, 1, 1, 0, 4, 4, 1);
      b  = fault_make(n, 2, 1, 1, 0, 4, 4, 1);
      ma = fault_model(a);
      mb = fault_model(b);
      for (int c = 0; c < n; c++)
        for (int k = 2; k < n; k++) begin
          mem.wr8(ma.wgt_addr(0, 0, c, k), 0);
          mem.wr8(mb.wgt_addr(0, 0, c, k), 0);
        end
      ma.build(mem);
      mem.wr8(mb.wgt_addr(0, 0, 3, 0), 8'(ma.wgt_at(0, 0, 3, 0)));
      mem.wr8(mb.wgt_addr(0, 0, 3, 1), 8'(ma.wgt_at(0, 0, 3, 1) + 5));
      mb.build(mem);
      fault_run(a, code);
      f = fault_new(b, SITE_CELL_FIRST, 0, 0, 0, 0, 3, 0, FK_CLEAR);
      fault_add(f);
      fault_run(b, code);
      fault_done(f);
      fault_expect(b, 0, '{VRD_CHECKER, VRD_CLEAN}, "pass-first lost in the first pass of a layer");
      end_checks();
    endtask


    // pairs of corrupted data values: same lane, same pixel, cancelling in their shared row or
    // column, and two hits on one accumulator in different passes
    localparam int PAIR_LANE = 0;
    localparam int PAIR_PIXEL = 1;
    localparam int PAIR_ROW_CANCEL = 2;
    localparam int PAIR_COL_CANCEL = 3;
    localparam int PAIR_SAME = 4;
    localparam int PAIR_SAME_CANCEL = 5;
    localparam int PAIR_PASSES = 6;
    localparam int PAIR_KINDS = 7;

    int pair_made[PAIR_KINDS];
    int pair_seen[PAIR_KINDS][8];

    function string pair_name(int kind);
      case (kind)
        PAIR_LANE: return "same lane";
        PAIR_PIXEL: return "same pixel";
        PAIR_ROW_CANCEL: return "same lane, e2 = -e1";
        PAIR_COL_CANCEL: return "same pixel, e2 = -e1";
        PAIR_SAME: return "one accumulator";
        PAIR_SAME_CANCEL: return "one accumulator, e2 = -e1";
        default: return "different passes";
      endcase
    endfunction

    // one planned addition at a MAC or accumulator site of lane k, pixel p, pass j
    function mnt_fault pair_fault(mnt_layer l, int g, int t, int attempt, int pass, int pixel,
                                  int lane, int delta);
      mnt_fault f;
      int sites[3];
      sites = '{SITE_CELL_PROD, SITE_CELL_SUM, SITE_ACC_SUM};
      f = fault_new(l, sites[fault_rng.below(3)], g, t, pass, pixel, fault_rng.below(n), lane,
                    FK_ADD, attempt);
      f.add_value = delta;
      return f;
    endfunction

    // a small nonzero value, so that no partial sum of the array wraps
    function int pair_delta();
      int d;
      d = fault_rng.range(1, 96);
      return fault_rng.percent(50) ? d : -d;
    endfunction

    function bit pair_plan(mnt_layer l, int g, int t, int attempt, int kind,
                           output mnt_fault a, output mnt_fault b);
      mnt_fault_model m;
      int pixels, p1, p2, k1, k2, j1, j2, d1, d2;
      m = fault_model(l);
      pixels = m.tile_count(t);
      for (int tries = 0; tries < 80; tries++) begin
        p1 = fault_rng.below(pixels);
        p2 = fault_rng.below(pixels);
        k1 = fault_rng.below(n);
        k2 = fault_rng.below(n);
        j1 = fault_rng.below(m.passes);
        j2 = fault_rng.below(m.passes);
        d1 = pair_delta();
        d2 = pair_delta();
        case (kind)
          PAIR_LANE, PAIR_ROW_CANCEL: k2 = k1;
          PAIR_PIXEL, PAIR_COL_CANCEL: p2 = p1;
          PAIR_SAME, PAIR_SAME_CANCEL: begin
            k2 = k1;
            p2 = p1;
          end
          default: ;
        endcase
        if (kind inside {PAIR_ROW_CANCEL, PAIR_COL_CANCEL, PAIR_SAME_CANCEL}) d2 = -d1;
        else if (d1 + d2 == 0) continue;
        if (kind inside {PAIR_LANE, PAIR_ROW_CANCEL, PAIR_PASSES} && p1 == p2) continue;
        if (kind inside {PAIR_PIXEL, PAIR_COL_CANCEL, PAIR_PASSES} && k1 == k2) continue;
        if (kind inside {PAIR_SAME, PAIR_SAME_CANCEL, PAIR_PASSES} && j1 == j2) continue;
        a = pair_fault(l, g, t, attempt, j1, p1, k1, d1);
        b = pair_fault(l, g, t, attempt, j2, p2, k2, d2);
        if (!fault_inj.distinct(a) || !fault_inj.distinct(b)) continue;
        return 1;
      end
      return 0;
    endfunction

    // net errors of a tile attempt as the injections left them
    function int pair_values(mnt_layer l, int tile, int attempt);
      mnt_fault_model m;
      m = fault_model(l);
      if (!m.has_effect(tile, attempt)) return 0;
      return m.effects[tile][attempt].values();
    endfunction

    task test_fault_pairs();
      mnt_layer l;
      mnt_fault_model m;
      mnt_fault a, b;
      mnt_fault pair_a[$];
      mnt_fault pair_b[$];
      int pair_kind[$];
      bit [3:0] code;
      int layers, kind, tile, values;
      bit [2:0] seen;
      fault_start();
      set_irq_enable(4'hf);
      layers = n == 8 ? 14 : 5;
      void'($value$plusargs("FAULT_LAYERS=%d", layers));
      kind = 0;
      for (int i = 0; i < layers; i++) begin
        if (n == 8)
          l = fault_make(fault_rng.range(n / 2, 2 * n), fault_rng.range(n + 1, 2 * n), 3, 1, 1,
                         fault_rng.range(8, 12), fault_rng.range(8, 12), fault_rng.percent(30));
        else
          l = fault_make(fault_rng.range(n / 2, n), fault_rng.range(n / 2, n), 3, 1, 1, 16,
                         fault_rng.range(16, 24), fault_rng.percent(30));
        m = fault_model(l);
        pair_a.delete();
        pair_b.delete();
        pair_kind.delete();
        for (int g = 0; g < m.kg; g++)
        for (int t = 0; t < m.tiles; t++) begin
          if (!pair_plan(l, g, t, 0, kind, a, b)) continue;
          fault_add(a);
          fault_add(b);
          pair_a.push_back(a);
          pair_b.push_back(b);
          pair_kind.push_back(kind);
          kind = (kind + 1) % PAIR_KINDS;
        end

        // every fourth layer also corrupts the retry of its last tile, which must end the layer
        if (i % 4 == 3 && pair_kind.size() > 0 && pair_kind[$] inside {PAIR_LANE, PAIR_PIXEL,
                                                                     PAIR_ROW_CANCEL,
                                                                     PAIR_COL_CANCEL, PAIR_PASSES})
          if (pair_plan(l, m.kg - 1, m.tiles - 1, 1, PAIR_PASSES, a, b)) begin
            fault_add(a);
            fault_add(b);
          end
        fault_run(l, code);
        fault_settle();

        // the cases each pair reached, by the net errors it left
        foreach (pair_a[i]) begin
          tile = pair_a[i].tile();
          if (!pair_a[i].done || !pair_b[i].done) continue;
          values = pair_values(l, tile, 0);
          pair_made[pair_kind[i]]++;
          if (!m.observed.exists(tile)) continue;
          seen = m.observed[tile][0];
          pair_seen[pair_kind[i]][seen]++;
          if (values >= 2)
            mnt_report::check(!(seen inside {VRD_CORRECTED, VRD_ROW_CHECK, VRD_COL_CHECK}),
                              $sformatf("%s, tile %0d: two corrupted values, verdict %s",
                                        pair_name(pair_kind[i]), tile, kind_name(seen)));
        end
      end
      fault_report($sformatf("value pairs, N = %0d", n));
      mnt_report::note("value pairs: case, pairs injected, first verdicts");
      for (int k = 0; k < PAIR_KINDS; k++) begin
        string text;
        text = "";
        for (int v = 0; v < 8; v++)
        if (pair_seen[k][v] != 0) text = {text, $sformatf(" %s %0d", kind_name(v), pair_seen[k][v])};
        mnt_report::note($sformatf("  %-28s %3d %s", pair_name(k), pair_made[k], text));
        mnt_report::check(pair_made[k] > 0, $sformatf("value pairs: no pair of case %s", pair_name(k)
                          ));
      end
      end_checks();
    endtask

    // A checker fault of one bank for one cycle, from 3 cycles before the verdict of that bank
    // is presented up to the cycle it is taken, which must fail the tile, and in the cycle after
    // the take, which belongs to the bank's next tile. Odd tiles also carry one corrupted
    // accumulator, so that a late fault meets a decided correction. The offsets are timed from
    // the tile's end on arr_acc_end_valid, with the delay from end to verdict measured on tile 0
    // and tile 1 of the first layer.
    // a member, not a local, because Verilator cannot write a local that a forked block reads
    mnt_fault late_data_fault[int];

    task test_fault_late(bit from_array);
      mnt_layer l;
      mnt_fault_model m;
      mnt_fault f;
      bit [3:0] code;
      bit [3:0] source;
      int prior, layer_count, late_corrected;
      int delay[2];
      bit calibrated[2];
      int plan_offset[2][$];
      int achieved[2][int];
      string what;
      process late_proc;
      what = from_array ? "array sideband fault" : "weight row-check fault";
      source = from_array ? CHK_SIDEBAND : CHK_WEIGHTS;
      hang_start();
      set_irq_enable(4'hf);
      calibrated = '{0, 0};
      plan_offset[0] = '{-3, -2, -1, 0, 1};
      plan_offset[1] = '{-3, -2, -1, 0, -3, -2, -1, 0};
      for (layer_count = 0; layer_count < 6 && (plan_offset[0].size() + plan_offset[1].size() != 0);
           layer_count++) begin
        longint end_at[2], force_at[2], take_at[2];
        int jobs_at_take[2];
        int force_tile[2], force_offset[2], force_kind[2];
        bit armed[2], next_pending[2];
        longint cycle_now;
        l = fault_make(n, n, 3, 1, 1, n == 8 ? 16 : 32, n == 8 ? 32 : 64);
        m = fault_model(l);
        late_data_fault.delete();
        for (int t = 1; t < m.tiles; t += 2) begin
          f = fault_random(l, 0, t, 0, SITE_ACC_SUM);
          if (f == null || f.lane >= n) continue;
          fault_add(f);
          late_data_fault[t] = f;
        end
        prior = fault_inj.retry_jobs;
        fault_push(l);
        armed = '{0, 0};
        next_pending = '{0, 0};
        force_at = '{-1, -1};
        jobs_at_take = '{0, 0};
        cycle_now = 0;
        fork
          begin
            late_proc = process::self();
            forever begin
              @(negedge sys.clk);
              cycle_now++;
              for (int b = 0; b < 2; b++) begin
                int kind;
                bit flag_bank;

                // a fault in the cycle after a take goes to the next tile of the bank
                if (next_pending[b] && progress.bank_busy[b] && progress.jobs[b] > jobs_at_take[b]) begin
                  mnt_fault_effect e;
                  e = m.effect(progress.bank_tile[b], progress.bank_retry[b]);
                  e.bits |= source;
                  next_pending[b] = 0;
                  mnt_report::note($sformatf("%s after the take: expected on tile %0d attempt %0d",
                                             what, progress.bank_tile[b], progress.bank_retry[b]));
                end
                if (tb.dut.arr_acc_end_valid === 1'b1 && int'(tb.dut.arr_acc_end_bank) == b &&
                    progress.bank_busy[b] && !progress.bank_retry[b]) begin
                  end_at[b] = cycle_now;
                  armed[b] = 1;
                  force_at[b] = -1;
                  force_tile[b] = progress.bank_tile[b];
                  kind = late_data_fault.exists(force_tile[b]) && late_data_fault[force_tile[b]].done;
                  force_kind[b] = kind;
                  if (calibrated[kind] && plan_offset[kind].size() != 0) begin
                    force_offset[b] = plan_offset[kind].pop_front();
                    force_at[b] = cycle_now + delay[kind] + force_offset[b];
                  end
                end
                // up to and including the take the fault belongs to the tile, later to the next
                if (force_at[b] == cycle_now) begin
                  if (armed[b]) begin
                    mnt_fault_effect e;
                    e = m.effect(force_tile[b], 0);
                    e.bits |= source;
                  end else begin
                    next_pending[b] = 1;
                    late_note(what, force_tile[b], b, force_kind[b], int'(cycle_now - take_at[b]),
                              force_offset[b], achieved);
                  end
                  // the forked call must not see the loop index move on
                  flag_bank = b;
                  fork
                    tb.inject.checker_flag(from_array, flag_bank);
                  join_none
                end
                if (armed[b] && tb.dut.acc_cmd_vrd_valid === 1'b1 &&
                    tb.dut.cmd_acc_vrd_ready === 1'b1 && int'(tb.dut.acc_cmd_vrd_bank) == b) begin
                  armed[b] = 0;
                  take_at[b] = cycle_now;
                  jobs_at_take[b] = progress.jobs[b];
                  kind = force_kind[b];
                  if (!calibrated[kind] && force_at[b] < 0) begin
                    delay[kind] = int'(cycle_now - end_at[b]);
                    calibrated[kind] = 1;
                    mnt_report::note($sformatf(
                                     "%s: verdict of a tile %s taken %0d cycles after its end",
                                     what,
                                     kind ? "with one corrupted value" : "without a fault",
                                     delay[kind]
                                     ));
                  end else if (force_at[b] >= 0 && force_at[b] <= cycle_now)
                    late_note(what, force_tile[b], b, kind, int'(force_at[b] - cycle_now),
                              force_offset[b], achieved);
                end
              end
            end
          end
        join_none
        fault_end(l, code, prior);
        if (late_proc != null) late_proc.kill();
        late_proc = null;
      end
      for (int o = -3; o <= 1; o++)
        mnt_report::check(achieved[0].exists(o), $sformatf(
                          "%s: no flag %0d cycles from the take of a tile without a fault", what, o
                          ));

      // the verdict of a corrected tile comes after a delay that depends on the error, so only
      // some of its planned offsets fall into the last cycles before the take
      late_corrected = 0;
      for (int o = -3; o <= 0; o++) if (achieved[1].exists(o)) late_corrected += achieved[1][o];
      mnt_report::check(late_corrected >= 2, $sformatf(
                        "%s: %0d flags within 3 cycles of the take of a tile with one corrupted value",
                        what,
                        late_corrected
                        ));
      end_checks();
    endtask

    function void late_note(string what, int tile, int bank, int kind, int offset, int planned,
                            ref int achieved[2][int]);
      if (achieved[kind].exists(offset)) achieved[kind][offset]++;
      else achieved[kind][offset] = 1;
      mnt_report::note($sformatf(
                       "%s: tile %0d bank %0d%s, flag %0d cycles from the take (planned %0d)",
                       what,
                       tile,
                       bank,
                       kind ? " with one corrupted value" : "",
                       offset,
                       planned
                       ));
    endfunction

    // A drain re-check failure of tile 0, timed so that the command processor holds the next
    // verdict for one cycle while that tile's last pass waits for it. The failing pixel is the
    // first of the tile's second write request, so the failure waits for the write response of
    // the first request and moves with the write latency. The tile fed into bank 0 after tile 0
    // waits only for the drain reads of tile 0, so its verdict does not move with the latency.
    // members, not locals, because Verilator cannot write a local that a forked block reads
    longint ovl_cycle;
    longint ovl_fault_at;
    longint ovl_hold_at;
    longint ovl_read_at;
    longint ovl_write_at;
    int ovl_pass[$];
    int ovl_hold_await;
    int ovl_start_after;
    int ovl_start_await;
    int ovl_margin;
    int ovl_margin_min;
    int ovl_overlaps;
    longint ovl_verdict_at[$];
    int ovl_verdict_tile[$];
    bit ovl_verdict_retry[$];
    longint ovl_response_at;
    longint ovl_drained_at;
    int ovl_reads;
    int ovl_tile_pixels;

    // last passes in the order they start: 1 when started with a verdict awaited, 2 when also
    // the first after the hold
    task ovl_watch();
      logic [5:0] state;
      int pass, bank;
      forever begin
        @(negedge sys.clk);
        ovl_cycle++;
        state = tb.inject.overlap_state();
        if (tb.dut.out_cmd_drain_fault === 1'b1) ovl_fault_at = ovl_cycle;

        // verdicts, the first write response after tile 0's verdict and its last drain read
        if (tb.dut.acc_cmd_vrd_valid === 1'b1 && tb.dut.cmd_acc_vrd_ready === 1'b1) begin
          bank = int'(tb.dut.acc_cmd_vrd_bank);
          ovl_verdict_at.push_back(ovl_cycle);
          ovl_verdict_tile.push_back(fault_inj.bank_tile[bank]);
          ovl_verdict_retry.push_back(fault_inj.bank_retry[bank]);
        end
        if (ovl_verdict_at.size() > 0 && ovl_response_at < 0 && axi_vif.bvalid === 1'b1 &&
            axi_vif.bready === 1'b1)
          ovl_response_at = ovl_cycle;
        if (ovl_verdict_at.size() > 0 && tb.dut.out_acc_rd_en === 1'b1 &&
            ovl_reads < ovl_tile_pixels) begin
          ovl_reads++;
          if (ovl_reads == ovl_tile_pixels) ovl_drained_at = ovl_cycle;
        end

        if (state[3] && tb.dut.cmd_acc_vrd_ready === 1'b0) begin
          ovl_hold_at = ovl_cycle;
          ovl_hold_await = int'(state[1:0]);
          ovl_start_after = -1;
        end
        if (state[4]) ovl_read_at = ovl_cycle;

        if (state[2]) begin
          pass = 0;
          if (state[1:0] == 2'd1) begin
            ovl_overlaps++;
            pass = 1;
          end
          if (ovl_hold_at >= 0 && ovl_start_after < 0) begin
            ovl_start_after = int'(ovl_cycle - ovl_hold_at);
            ovl_start_await = int'(state[1:0]);
            pass += 2;
          end
          ovl_pass.push_back(pass);
        end

        // every snapshot of lane 0 is read before the next tile's last pass writes it again
        if (state[5]) begin
          mnt_report::check(ovl_write_at < 0 || ovl_read_at > ovl_write_at, $sformatf(
                            "overlap: lane 0 snapshot of cycle %0d overwritten unread in cycle %0d",
                            ovl_write_at, ovl_cycle));
          pass = ovl_pass.size() != 0 ? ovl_pass.pop_front() : 0;
          if (pass[0] && ovl_read_at >= 0) begin
            if (ovl_margin_min < 0 || ovl_cycle - ovl_read_at < ovl_margin_min)
              ovl_margin_min = int'(ovl_cycle - ovl_read_at);
            if (pass[1]) ovl_margin = int'(ovl_cycle - ovl_read_at);
          end
          ovl_write_at = ovl_cycle;
        end
      end
    endtask

    function void ovl_clear();
      ovl_cycle = 0;
      ovl_fault_at = -1;
      ovl_hold_at = -1;
      ovl_read_at = -1;
      ovl_write_at = -1;
      ovl_start_after = -1;
      ovl_margin = -1;
      ovl_pass.delete();
      ovl_verdict_at.delete();
      ovl_verdict_tile.delete();
      ovl_verdict_retry.delete();
      ovl_response_at = -1;
      ovl_drained_at = -1;
      ovl_reads = 0;
    endfunction

    task test_fault_overlap();
      mnt_layer l;
      mnt_fault_model m;
      bit [3:0] code;
      logic [31:0] old, now;
      int overlap_min, last_pixels, pixel, prior, reads, latency, hit_await, target_tile;
      longint target;
      bit hit;
      string seen;
      process watch;
      ovl_overlaps = 0;
      ovl_margin_min = -1;
      fault_start();
      set_irq_enable(4'hf);

      // full single-pass tiles, the last tile with the fewest pixels that may overlap. At N = 8
      // no pass is that long, so every last pass waits for the verdict before it. At N = 32 the
      // drain of a full INT8 tile is slower than its pass, so only the second tile of a layer
      // finds a free bank early enough to overlap.
      ovl_tile_pixels = n == 8 ? mnt_const#(8)::TILE_PIX : mnt_const#(32)::TILE_PIX;
      overlap_min = n == 8 ? mnt_const#(8)::LAST_OVERLAP_MIN : mnt_const#(32)::LAST_OVERLAP_MIN;
      last_pixels = (overlap_min <= ovl_tile_pixels) ? overlap_min : 5 * n;
      hit_await = (overlap_min <= ovl_tile_pixels) ? 2 : 1;

      // the first layer has a write latency long enough that the drain fault waits for the write
      // response and not for the drain reads of tile 0
      pixel = 16;
      latency = 4 * ovl_tile_pixels + 64;
      target = -1;
      target_tile = -1;
      hit = 0;
      for (int layer = 0; layer < 6 && !hit; layer++) begin
        axi.timing.blat_min = latency;
        axi.timing.blat_max = latency;
        l = fault_make(n, n, 1, 1, 0, (3 * ovl_tile_pixels + last_pixels) / n, n);
        m = fault_model(l);
        prior = fault_inj.retry_jobs;
        ovl_clear();
        fork
          begin
            watch = process::self();
            ovl_watch();
          end
        join_none
        fault_push(l);

        // pixel of the drain of tile 0 that fails the re-check
        repeat (400000) begin
          @(negedge sys.clk);
          if (m.observed.exists(0)) break;
        end
        reads = 0;
        repeat (4000) begin
          @(negedge sys.clk);
          if (tb.dut.out_acc_rd_en === 1'b1) begin
            reads++;
            if (reads == pixel + 1) break;
          end
        end
        mnt_report::check(reads == pixel + 1, "overlap: drain of tile 0 not read");
        repeat (prm::ACC_RD_LAT) @(negedge sys.clk);
        tb.inject.corrupt_read(1, 5, old, now);
        m.drain_tile.push_back(0);
        m.drain_pixel.push_back(pixel);

        fault_end(l, code, prior);
        if (watch != null) watch.kill();
        watch = null;
        mnt_report::check(code == CODE_OK, "overlap: layer must end OK");
        mnt_report::check(m.drain_tile.size() == 0, "overlap: the drain re-check did not fail");
        fault_expect(l, 0, '{VRD_CLEAN, VRD_CLEAN}, "overlap, tile 0");
        for (int t = 1; t < m.tiles; t++) fault_expect(l, t, '{VRD_CLEAN}, "overlap");
        hit = ovl_hold_at >= 0 && ovl_hold_await >= 1;
        seen = "";
        foreach (ovl_verdict_at[i])
          seen = {seen, $sformatf(" %0d (tile %0d%s)", ovl_verdict_at[i], ovl_verdict_tile[i],
                                  ovl_verdict_retry[i] ? ", retry" : "")};
        mnt_report::note($sformatf(
                         "overlap: layer %0d, pixel %0d fails, write latency %0d, first write response at %0d, tile 0 drained at %0d, drain fault at %0d, %s",
                         layer, pixel, latency, ovl_response_at, ovl_drained_at, ovl_fault_at,
                         ovl_hold_at >= 0 ? $sformatf(
                         "verdict held at %0d with %0d verdicts awaited", ovl_hold_at,
                         ovl_hold_await) : "no verdict held"));
        mnt_report::note({"overlap: verdicts at", seen});
        if (ovl_hold_at >= 0 && ovl_start_after >= 0)
          mnt_report::note($sformatf(
                           "overlap: next last pass %0d cycles after the hold with %0d verdicts awaited%s",
                           ovl_start_after, ovl_start_await, ovl_margin < 0 ? "" : $sformatf(
                           ", its lane 0 snapshot written %0d cycles after the read of the one before",
                           ovl_margin)));
        if (hit) break;

        // The target is the first verdict of a first attempt after the drain reads of tile 0.
        // Its cycle is taken once, and the latency then moves the drain fault by the cycles it
        // missed the cycle before that verdict.
        if (target < 0) begin
          foreach (ovl_verdict_at[i])
            if (target < 0 && ovl_verdict_tile[i] != 0 && !ovl_verdict_retry[i] &&
                ovl_verdict_at[i] > ovl_drained_at + (ovl_fault_at - ovl_response_at) + 1) begin
              target = ovl_verdict_at[i];
              target_tile = ovl_verdict_tile[i];
            end
          if (target < 0 || ovl_fault_at < 0) break;
          mnt_report::note($sformatf("overlap: aiming at the verdict of tile %0d at %0d", target_tile,
                                     target));
        end
        foreach (ovl_verdict_at[i])
          if (ovl_verdict_tile[i] == target_tile && !ovl_verdict_retry[i] &&
              ovl_verdict_at[i] != target)
            mnt_report::note($sformatf("overlap: the verdict of tile %0d moved to %0d", target_tile,
                                       ovl_verdict_at[i]));
        latency += int'(target - 1 - ovl_fault_at);
        if (latency < 1) break;
      end
      axi.timing = new();
      mnt_report::note($sformatf(
                       "overlap: %0d last passes started while a verdict was awaited, lane 0 snapshot written at least %0d cycles after the read of the one before",
                       ovl_overlaps, ovl_margin_min));
      mnt_report::check(hit, "overlap: no verdict held by the drain fault");
      if (hit)
        mnt_report::check(ovl_hold_at == ovl_fault_at + 1, $sformatf(
                          "overlap: verdict held at %0d, the drain fault was at %0d", ovl_hold_at,
                          ovl_fault_at));

      // two tiles, the second as short as a pass may be and still overlap
      if (hit_await == 2) begin
        l = fault_make(n, n, 1, 1, 0, (ovl_tile_pixels + last_pixels) / n, n);
        ovl_clear();
        ovl_margin_min = -1;
        fork
          begin
            watch = process::self();
            ovl_watch();
          end
        join_none
        fault_run(l, code);
        if (watch != null) watch.kill();
        watch = null;
        mnt_report::check(code == CODE_OK, "overlap: short last tile, layer must end OK");
        mnt_report::note($sformatf(
                         "overlap: last pass of %0d pixels, lane 0 snapshot written %0d cycles after the read of the one before",
                         last_pixels, ovl_margin_min));
        mnt_report::check(ovl_margin_min > 0, "overlap: the short last pass did not overlap a verdict");
      end
      end_checks();
    endtask

    task test_fault(string name);
      case (name)
        "fault_campaign": test_fault_campaign();
        "fault_dr1": test_fault_dr1();
        "fault_dr2": test_fault_dr2();
        "fault_dr3": test_fault_dr3();
        "fault_dr4": test_fault_dr4();
        "fault_dr5": test_fault_dr5();
        "fault_colcheck": test_fault_colcheck();
        "fault_copy_pixel": test_fault_copy_pixel();
        "fault_retry_last": test_fault_retry_last();
        "fault_back_to_back": test_fault_back_to_back();
        "fault_writes_outstanding": test_fault_writes_outstanding();
        "fault_reset": test_fault_reset();
        "fault_dr13": test_fault_dr13();
        "fault_dr14": test_fault_dr14();
        "fault_dr15": test_fault_dr15();
        "fault_dr16": test_fault_dr16();
        "fault_tag_layer": test_fault_tag_layer();
        "fault_pairs": test_fault_pairs();
        "fault_late_wgt": test_fault_late(0);
        "fault_late_side": test_fault_late(1);
        "fault_overlap": test_fault_overlap();
        "fault_side_last":
        fault_side("tile_last lost at the last pixel", SITE_SIDE_TILE_LAST, 1, -1, -1, 2, 2 * n, n,
                   1, 1, n == 8 ? 16 : 24, n == 8 ? 24 : 32);
        "fault_side_first":
        fault_side("pass-first lost in a short tile", SITE_SIDE_FIRST, 1, 0, 0, 7, n + 4, 2 * n + 2,
                   1, 1, n == 8 ? 10 : 18, n == 8 ? 11 : 20);
        "fault_side_first_exit":
        fault_side("pass-first lost in pass 2", SITE_SIDE_FIRST, 0, 2, 0, n + 1, 4, n + 6, 3, 1, 11,
                   7);
        "fault_side_valid":
        fault_side("valid lost in pass 3", SITE_SIDE_VALID, 1, 3, 1, n + 2, n + 2, 2 * n - 1, 3, 2,
                   12, 21);
        "fault_side_bank_early":
        fault_side("bank flipped in the first pass", SITE_SIDE_BANK, 1, 0, 30, 2, 3 * n, 2 * n - 1,
                   1, 1, n == 8 ? 8 : 16, n == 8 ? 13 : 24);
        "fault_side_bank":
        fault_side("bank flipped during a drain", SITE_SIDE_BANK, 2, -1, 21, n + 2, 2 * n, n, 1, 1,
                   n == 8 ? 16 : 24, n == 8 ? 24 : 32);
        default: mnt_report::error($sformatf("unknown fault test %s", name));
      endcase
    endtask

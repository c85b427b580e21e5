    mnt_progress_watch progress;

    task hang_start();
      fault_start();
      if (progress != null) return;
      progress = new(probe, axi_vif, axi, sb, n);
      fork
        progress.run();
      join_none
    endtask

    function mnt_layer hang_make(int c, int k, int r, int s, int pad, int h, int w, bit raw = 0);
      mnt_layer_cfg cfg;
      mnt_layer l;
      mnt_free_model m;
      cfg = new_cfg();
      cfg.set_conv(c, k, r, s, pad, h, w);
      cfg.raw = raw;
      place(cfg);
      l = new(cfg);
      cfg.pack(l.desc, rng);
      l.valid = desc_valid(l.desc, n, sp_words);
      for (int i = 0; i < DESC_WORDS; i++) mem.wr32(cfg.desc_addr + 4 * i, l.desc[i]);
      if (!l.valid) mnt_report::error({"hang test layer is not legal: ", cfg.str()});
      m = new(cfg);
      m.period = period;
      m.sum_w = fault_inj.sum_w;
      m.ck_sum_w = fault_inj.ck_sum_w;
      l.model = m;
      fill(m, 0, 0);
      m.build(mem);
      sb.register(l);
      mnt_report::note(cfg.str());
      return l;
    endfunction

    function bit [127:0] timeout_entry(mnt_layer l, int tile, bit retry, int source);
      mnt_verdict v;
      bit [31:0] entry[4];
      v = new();
      v.kind = VRD_TIMEOUT;
      v.lane = 0;
      v.pixel = 0;
      v.syndrome = 32'h1 << source;
      l.model.log_entry(v, tile / l.model.tiles, tile % l.model.tiles, retry, entry);
      return {entry[3], entry[2], entry[1], entry[0]};
    endfunction

    function string entry_text(bit [127:0] e);
      return $sformatf(
          "kind %s tile %0d retry %0d channel %0d pixel %0d syndrome %h",
          kind_name(
              e[32+LOG_KIND_LSB+:VRD_W]
          ),
          e[32+:prm::LAYER_TILE_W],
          e[32+LOG_RETRY_BIT],
          e[LOG_CHANNEL_LSB+:13],
          e[64+:prm::LAYER_PIX_W],
          e[96+:32]
      );
    endfunction

    // end of a layer whose log, code and failing tile the test gives
    task hang_end(mnt_layer l, bit [3:0] want, bit [127:0] expect_log[$], int fail_tile,
                  int retries_before, output bit [3:0] code, input longint limit = 0);
      bit [31:0] lstat, st, irq, v;
      bit seen, empty;
      int retry_jobs;
      wait_end(l, lstat, seen, limit);
      fault_draining = 0;
      wait (!fault_drain_busy);
      hung = !seen;
      code = 4'hf;
      if (!seen) begin
        fault_inj.drop_pending(l, "layer did not end");
        return;
      end
      do fault_pop(empty); while (!empty);
      l.ended = 1;
      code = lstat[LSTAT_CODE_LSB+:LSTAT_CODE_W];
      retry_jobs = fault_inj.retry_jobs - retries_before;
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

      // error log
      mnt_report::check(
          fault_log.size() == expect_log.size(), $sformatf(
          "%s: %0d error-log entries, expected %0d", l.name, fault_log.size(), expect_log.size()));
      foreach (fault_log[i])
        if (i < expect_log.size())
          mnt_report::check(fault_log[i] == expect_log[i], $sformatf(
                            "%s: log entry %0d is %s, expected %s",
                            l.name,
                            i,
                            entry_text(
                                fault_log[i]
                            ),
                            entry_text(
                                expect_log[i]
                            )
                            ));
        else mnt_report::note($sformatf("%s: extra log entry %s", l.name, entry_text(fault_log[i])));

      // counters
      expect_reg(REG_CNT_CORRECTED, fault_corrected, {l.name, ": CNT_CORRECTED"});
      rd(REG_CNT_RETRIES, v);
      mnt_report::check(
          v == fault_retries + retry_jobs, $sformatf(
          "%s: CNT_RETRIES %0d, %0d retry jobs seen", l.name, v - fault_retries, retry_jobs));
      fault_retries = v;
      if (want == CODE_UNCORRECTABLE) fault_uncorr++;
      else if (want == CODE_OK) ok_layers++;
      expect_reg(REG_CNT_UNCORR, fault_uncorr, {l.name, ": CNT_UNCORR"});
      expect_reg(REG_CNT_LAYERS, ok_layers, {l.name, ": CNT_LAYERS"});
      if (code != want) begin
        rd(REG_CNT_UNCORR, v);
        fault_uncorr = v;
        rd(REG_CNT_LAYERS, v);
        ok_layers = v;
      end
      expect_reg(REG_CNT_LOG_DROPPED, 0, {l.name, ": CNT_LOG_DROPPED"});

      // interrupt, fault output, queue
      rd(REG_IRQ_STATUS, irq);
      v = 0;
      v[want==CODE_OK?IRQ_LAYER_DONE : IRQ_LAYER_ERROR] = 1;
      mnt_report::check(irq == v, $sformatf("%s: IRQ_STATUS %h, expected %h", l.name, irq, v));
      wr(REG_IRQ_STATUS, 32'hf);
      rd(REG_STATUS, st);
      if (want == CODE_UNCORRECTABLE)
        mnt_report::check(
            st[STATUS_HALTED] && st[STATUS_FAULT] && !st[STATUS_BUSY] && probe.fault === 1'b1,
            $sformatf("%s: STATUS %h, fault_o %b after UNCORRECTABLE", l.name, st, probe.fault));
      else
        mnt_report::check(!st[STATUS_HALTED] && !st[STATUS_FAULT] && probe.fault === 1'b0,
                          $sformatf("%s: STATUS %h, fault_o %b", l.name, st, probe.fault));

      // image, and nothing of the tile in question
      sb.check_image(l, want == CODE_OK);
      if (fail_tile >= 0)
        mnt_report::check(fault_tile_bytes(l, fail_tile, 0) == 0, $sformatf(
                          "%s: %0d bytes of tile %0d written",
                          l.name,
                          fault_tile_bytes(
                              l, fail_tile, 0
                          ),
                          fail_tile
                          ));
      mnt_report::check(l.errors == 0, $sformatf(
                        "%s: %0d errors on the bus or at the verdict port", l.name, l.errors));
      fault_inj.drop_pending(l, "layer ended first");
      if (code != CODE_OK) begin
        wr(REG_CTRL, 32'h1 << CTRL_FAULT_CLR);
        cycles(2);
        mnt_report::check(probe.fault === 1'b0, {l.name, ": fault_o after FAULT_CLR"});
        wr(REG_CTRL, 32'h1 << CTRL_RESUME);
      end
    endtask

    // waits for the start of one pass of a first attempt, in the middle of that cycle
    task hang_wait_pass(int tile, int pass, bit retry = 0);
      forever begin
        @(progress.pass_started);
        if (progress.pass_tile == tile && progress.pass_index == pass &&
            progress.pass_retry == retry)
          return;
      end
    endtask

    // a fault-free layer after RESUME
    task hang_next();
      mnt_layer l;
      bit [3:0] code;
      l = fault_make(n + 1, n + 2, 3, 1, 1, 6, 6);
      fault_run(l, code);
      mnt_report::check(code == CODE_OK, "the layer after RESUME must end OK");
    endtask

    // the tile bound: the end of one tile's last pass never reaches the accumulator
    task test_hang_tile();
      mnt_layer l;
      bit [127:0] expect_log[$];
      bit [3:0] code;
      int target, prior, bank;
      longint nominal, fed, abort_delay;
      bit held;
      process helper;
      hang_start();
      set_irq_enable(4'hf);
      for (int round = 0; round < 2; round++) begin
        l = hang_make(n, n + (round == 0 ? 0 : 3), 3, 1, 1, n == 8 ? 16 : 32, n == 8 ? 16 : 32,
                      round);
        target = round == 0 ? 2 : l.model.kg * l.model.tiles - 1;
        prior = fault_inj.retry_jobs;
        fault_push(l);
        held = 0;
        fed = -1;
        progress.abort_at = -1;
        fork
          begin
            longint start;
            helper = process::self();

            // the array presents the end in cycle T0 + L - 1 + ARR_OUT_LAT + N + 1
            hang_wait_pass(target, l.model.passes - 1);
            start = progress.cycle;
            bank = progress.pass_bank;
            fed = start + progress.pass_pixels - 1;
            nominal = fed + (n + 2) + n + 1;
            tb.inject.array_checks(0);
            repeat (nominal - 4 - start) @(negedge sys.clk);
            tb.inject.hold_tile_end(1);
            held = 1;
            repeat (9) @(negedge sys.clk);
            tb.inject.hold_tile_end(0);
          end
        join_none
        // a layer without the bound would run into the long end-of-layer limit, so the abort is
        // awaited for a few bound lengths after the hold and the end only briefly after that
        for (longint c = 0; c < l.cycle_bound(axi.timing.slow()) && !held; c++)
          @(negedge sys.clk);
        for (int c = 0; c < 4 * prm::TILE_VERDICT_MAX + 4000 && held && progress.abort_at < 0; c++)
          @(negedge sys.clk);
        mnt_report::check(progress.abort_at >= 0, $sformatf(
                          "tile %0d: no clean abort within %0d cycles of its held end",
                          target,
                          4 * prm::TILE_VERDICT_MAX + 4000
                          ));
        expect_log.delete();
        expect_log.push_back(timeout_entry(l, target, 0, TMO_SRC_TILE));
        hang_end(l, CODE_UNCORRECTABLE, expect_log, target, prior, code,
                 progress.abort_at >= 0 ? 0 : 4 * prm::ABORT_IDLE_MAX);
        if (helper != null) helper.kill();
        helper = null;
        tb.inject.hold_tile_end(0);
        if (hung) fault_settle();
        tb.inject.array_checks(1);
        mnt_report::check(held, $sformatf("tile %0d: its last pass was not seen", target));
        if (held && progress.abort_at >= 0) begin
          abort_delay = progress.abort_at - fed;
          mnt_report::note($sformatf(
                           "tile %0d in bank %0d: last pixel fed at cycle %0d, abort %0d cycles later",
                           target,
                           bank,
                           fed,
                           abort_delay
                           ));
          mnt_report::check(abort_delay > prm::TILE_VERDICT_MAX && abort_delay <=
                                prm::TILE_VERDICT_MAX + 16, $sformatf(
                            "tile bound passed %0d cycles after the last pixel, bound %0d",
                            abort_delay,
                            prm::TILE_VERDICT_MAX
                            ));
        end
        hang_next();
      end
      end_checks();
    endtask

    // the stall bound: the shadow is never ready again from one pass on
    task test_hang_stall();
      mnt_layer l;
      bit [127:0] expect_log[$];
      bit [3:0] code;
      int target, pass, prior, tile;
      bit held, retry;
      process helper;
      hang_start();
      set_irq_enable(4'hf);
      for (int round = 0; round < 2; round++) begin
        l = hang_make(n + 2, n + 5, 3, 1, 1, n == 8 ? 12 : 20, n == 8 ? 12 : 20, round);
        target = round == 0 ? 1 : l.model.kg * l.model.tiles - 1;
        pass = round == 0 ? 4 : 0;
        prior = fault_inj.retry_jobs;
        fault_push(l);
        held = 0;
        progress.abort_at = -1;
        fork
          begin
            helper = process::self();
            hang_wait_pass(target, pass);
            @(negedge sys.clk);
            tb.inject.hold_shadow_ready(1);
            held = 1;
          end
        join_none

        // the expected entry names the oldest job without a verdict when the bound passed
        for (longint c = 0; c < l.cycle_bound(axi.timing.slow()) && !held; c++)
          @(negedge sys.clk);
        for (int c = 0; c < 4 * prm::LAYER_STALL_MAX + 20000 && held && progress.abort_at < 0; c++)
          @(negedge sys.clk);
        mnt_report::check(progress.abort_at >= 0, $sformatf(
                          "stall from pass %0d of tile %0d: no clean abort within %0d cycles of the hold",
                          pass,
                          target,
                          4 * prm::LAYER_STALL_MAX + 20000
                          ));
        tile = progress.oldest_valid ? progress.oldest_tile : 0;
        retry = progress.oldest_valid ? progress.oldest_retry : 0;
        expect_log.delete();
        expect_log.push_back(timeout_entry(l, tile, retry, TMO_SRC_STALL));
        if (progress.abort_at >= 0)
          mnt_report::note($sformatf(
                         "shadow held from pass %0d of tile %0d, abort after %0d quiet cycles, oldest open tile %0d retry %0d",
                         pass,
                         target,
                         progress.quiet_at_abort,
                         tile,
                         retry
                         ));
        hang_end(l, CODE_UNCORRECTABLE, expect_log, progress.oldest_valid ? tile : -1, prior, code,
                 progress.abort_at >= 0 ? 0 : 4 * prm::ABORT_IDLE_MAX);
        if (helper != null) helper.kill();
        helper = null;
        tb.inject.hold_shadow_ready(0);
        mnt_report::check(held, $sformatf("pass %0d of tile %0d was not seen", pass, target));
        if (held && progress.abort_at >= 0)
          mnt_report::check(
              progress.quiet_at_abort >= prm::LAYER_STALL_MAX - 2 &&
                  progress.quiet_at_abort <= prm::LAYER_STALL_MAX + 16,
              $sformatf(
                  "stall bound passed after %0d quiet cycles, bound %0d",
                  progress.quiet_at_abort,
                  prm::LAYER_STALL_MAX
              ));
        if (hung) begin
          fault_settle();
          continue;
        end
        hang_next();
      end
      end_checks();
    endtask

    // slow memory never passes a bound in a fault-free layer
    task test_hang_slow();
      mnt_layer l;
      bit [3:0] code;
      hang_start();
      set_irq_enable(4'hf);
      for (int round = 0; round < 3; round++) begin
        axi.timing = new();
        case (round)
          0: begin
            axi.timing.rlat_min = 1500;
            axi.timing.rlat_max = 3000;
            axi.timing.blat_min = 1500;
            axi.timing.blat_max = 3000;
          end
          1: begin
            axi.timing.rlat_min = 5000;
            axi.timing.rlat_max = 5000;
            axi.timing.blat_min = 5000;
            axi.timing.blat_max = 5000;
          end
          default: begin
            axi.timing.busy(rng);
            axi.timing.block_period = 7000;
            axi.timing.block_len = 5000;
          end
        endcase
        mnt_report::note({"memory: ", axi.timing.str(), $sformatf(
                         ", held off %0d of every %0d cycles",
                         axi.timing.block_len,
                         axi.timing.block_period
                         )});
        l = fault_make(n + 3, n == 8 ? 2 * n + 1 : n + 1, 3, 1, 1, n == 8 ? 12 : 16, n == 8 ? 12 : 20,
                       round == 1);
        fault_run(l, code);
        mnt_report::check(code == CODE_OK, $sformatf("slow memory, round %0d: layer must end OK",
                                                     round));
        if (hung) fault_settle();
      end
      axi.timing = new();
      end_checks();
    endtask

    // single bit flips of the array's pass record
    int record_outcomes[7][OUTCOMES];

    task test_hang_record();
      mnt_layer l;
      mnt_free_model m;
      bit [127:0] expect_log[$];
      bit [3:0] code;
      int layers, field, tile, pass, delay, index, bit_index, prior, outcome, width;
      int fields[8];
      string text;
      bit flipped;
      process helper;
      logic [127:0] old, now;
      hang_start();
      set_irq_enable(4'hf);
      fields = '{0, 1, 2, 2, 2, 3, 4, 5};
      layers = n == 8 ? 48 : 14;
      void'($value$plusargs("RECORD_LAYERS=%d", layers));
      for (int i = 0; i < layers; i++) begin
        l = record_layer(i);
        m = hang_model(l);
        m.free = 1;
        for (int d = 0; d < 8; d++) m.drain_any.push_back(-1);
        field = i % 9 == 8 ? 6 : fields[fault_rng.below(8)];
        tile = fault_rng.below(m.kg * m.tiles);
        pass = fault_rng.below(m.passes);
        delay = fault_rng.below(m.tile_count(tile % m.tiles) + 3 * n + 6);
        index = fault_rng.below(4);
        width = tb.inject.record_width(field);
        bit_index = fault_rng.below(width);
        if (field == 2) begin
          case (fault_rng.below(4))
            0: bit_index = 4;
            1: bit_index = 2;
            2: bit_index = fault_rng.below(2);
            default: bit_index = 3;
          endcase
        end
        prior = fault_inj.retry_jobs;
        flipped = 0;
        text = "";
        fault_push(l);
        fork
          begin
            helper = process::self();
            hang_wait_pass(tile, pass);
            repeat (delay) @(negedge sys.clk);
            tb.inject.array_checks(0);
            mon.upset_mode = 1;

            // the entry in flight is near one of the pointers
            if (field == 2)
              case (index)
                0: index = tb.inject.record_pointer(3) + tb.inject.record_depth() - 1;
                1: index = tb.inject.record_pointer(4);
                2: index = tb.inject.record_pointer(5);
                default: index = fault_rng.below(tb.inject.record_depth());
              endcase
            tb.inject.record_flip(field, index, bit_index, old, now, width, flipped);
            text = $sformatf(
                "%s%s bit %0d, %h -> %h, tile %0d pass %0d, %0d cycles after its start",
                record_field_name(
                    field
                ),
                field == 2 ? $sformatf("[%0d]", index % tb.inject.record_depth()) : "",
                bit_index,
                old,
                now,
                tile,
                pass,
                delay
            );
            mnt_report::note({"record upset: ", text});
          end
        join_none
        record_end(l, prior, outcome);
        if (helper != null) helper.kill();
        helper = null;

        // a hung array is reset before its checkers are on again
        if (hung) fault_settle();
        tb.inject.array_checks(1);
        mon.upset_mode = 0;
        if (!flipped) begin
          mnt_report::note($sformatf("%s: no record upset, the pass was not reached or the field cannot be written here", l.name));
          continue;
        end
        record_outcomes[field][outcome]++;
        if (outcome == OUT_WRONG)
          mnt_report::error($sformatf("%s: record upset %s ended wrong", l.name, text));
        if (code_of(l) != CODE_OK) hang_next();
      end
      hang_next();
      mnt_report::note("record upsets: field, written, retried, uncorrectable by CHECKER, by TIMEOUT, wrong");
      for (int f = 0; f < 7; f++)
        mnt_report::note($sformatf(
                         "  %-12s %4d %4d %4d %4d %4d",
                         record_field_name(
                             f
                         ),
                         record_outcomes[f][0],
                         record_outcomes[f][1],
                         record_outcomes[f][2],
                         record_outcomes[f][3],
                         record_outcomes[f][4]
                         ));
      mnt_report::note($sformatf("protocol events at the verdict port after upsets: %0d",
                                 mon.upset_events));
      end_checks();
    endtask

    bit [3:0] record_code[mnt_layer];

    function bit [3:0] code_of(mnt_layer l);
      return record_code.exists(l) ? record_code[l] : 4'hf;
    endfunction

    function mnt_free_model hang_model(mnt_layer l);
      mnt_free_model m;
      void'($cast(m, l.model));
      return m;
    endfunction

    function mnt_layer record_layer(int index);
      int pick;
      pick = fault_rng.below(3);
      if (n == 8)
        case (pick)
          0: return hang_make(rng.range(2, 2 * n), rng.range(2, 2 * n + 3), 3, 1, 1, rng.range(6, 11),
                              rng.range(6, 11), rng.percent(30));
          1: return hang_make(rng.range(n / 2, 3 * n), rng.range(2, 3 * n), 1, 1, 0, rng.range(6, 14),
                              rng.range(6, 14), rng.percent(30));
          default: return hang_make(rng.range(2, n + 3), rng.range(2, 2 * n), 3, 2, 1, rng.range(12, 22),
                                    rng.range(12, 22), rng.percent(30));
        endcase
      if (pick == 0)
        return hang_make(rng.range(8, n), rng.range(n / 2, 2 * n), 1, 1, 0, rng.range(16, 24),
                         rng.range(24, 32), rng.percent(30));
      return hang_make(rng.range(8, n), rng.range(8, n + 8), 3, 1, 1, rng.range(8, 15), rng.range(
                       8, 15), rng.percent(30));
    endfunction

    // outcome class of a layer with a record upset: the layer ends, every written byte is correct,
    // and an uncorrectable layer ends on a second CHECKER verdict or a TIMEOUT entry
    task record_end(mnt_layer l, int retries_before, output int outcome);
      mnt_free_model m;
      mnt_fault_record rec;
      bit [127:0] expect_log[$];
      bit [31:0] entry[4];
      bit [127:0] last;
      bit [3:0] code;
      bit [2:0] kind;
      int fail_tile, extra;
      m = hang_model(l);
      outcome = OUT_WRONG;

      // the log follows the verdicts as the block reported them
      wait_end_record(l, code);
      if (hung) return;
      fail_tile = -1;
      foreach (m.history[i]) begin
        rec = m.history[i];
        // the tile of a failed drain re-check is not known here, so it is taken from the log
        // entry in the same place when that entry is a drain re-check at the same tile pixel
        if (rec.drain && rec.tile < 0) begin
          last = expect_log.size() < fault_log.size() ? fault_log[expect_log.size()] : '0;
          if (last[32+LOG_KIND_LSB+:VRD_W] == VRD_CHECKER &&
              last[96+:32] == 32'h1 << CHK_SRC_DRAIN && last[64+:prm::LAYER_PIX_W] % m.tile_pix ==
                  rec.v.pixel)
            expect_log.push_back(last);
          else expect_log.push_back('0);
          continue;
        end
        if (rec.v.kind != VRD_CLEAN || rec.attempt > 0 || rec.drain) begin
          m.log_entry(rec.v, rec.tile / m.tiles, rec.tile % m.tiles, rec.attempt > 0, entry);
          expect_log.push_back({entry[3], entry[2], entry[1], entry[0]});
        end
        if (rec.attempt > 0 && (rec.v.kind inside {VRD_UNCORR, VRD_CHECKER} || rec.drain) &&
            fail_tile < 0)
          fail_tile = rec.tile;
      end
      extra = fault_log.size() - expect_log.size();
      last = fault_log.size() > 0 ? fault_log[fault_log.size()-1] : '0;
      kind = last[32+LOG_KIND_LSB+:VRD_W];
      if (code == CODE_UNCORRECTABLE && extra == 1 && kind == VRD_TIMEOUT) begin
        expect_log.push_back(last);
        fail_tile = last[32+:prm::LAYER_TILE_W];
        mnt_report::check(last[96+:32] inside {32'h1 << TMO_SRC_TILE, 32'h1 << TMO_SRC_STALL} &&
                              last[LOG_CHANNEL_LSB+:13] % n == 0,
                          $sformatf("%s: TIMEOUT entry %s", l.name, entry_text(last)));
      end
      record_check(l, code, expect_log, fail_tile, retries_before);
      if (code == CODE_OK) outcome = fault_inj.retry_jobs > retries_before ? OUT_RETRIED : OUT_WRITTEN;
      else if (code == CODE_UNCORRECTABLE && kind == VRD_TIMEOUT) outcome = OUT_UNCORR_TIMEOUT;
      else if (code == CODE_UNCORRECTABLE && kind == VRD_CHECKER && last[32+LOG_RETRY_BIT])
        outcome = OUT_UNCORR_CHECKER;
      if (code == CODE_UNCORRECTABLE && outcome == OUT_WRONG)
        mnt_report::error($sformatf(
                          "%s: UNCORRECTABLE with the last log entry %s", l.name, entry_text(last)));
    endtask

    task wait_end_record(mnt_layer l, output bit [3:0] code);
      bit [31:0] lstat;
      bit seen, empty;
      wait_end(l, lstat, seen);
      fault_draining = 0;
      wait (!fault_drain_busy);
      hung = !seen;
      code = 4'hf;
      if (!seen) begin
        mnt_report::error($sformatf("%s: the layer hung after a record upset", l.name));
        fault_inj.drop_pending(l, "layer did not end");
        return;
      end
      do fault_pop(empty); while (!empty);
      code = lstat[LSTAT_CODE_LSB+:LSTAT_CODE_W];
      record_code[l] = code;
      mnt_report::check(lstat[31:LSTAT_LAYER_LSB] == l.cfg.layer_id,
                        $sformatf("%s: LAYER_STATUS %h", l.name, lstat));
    endtask

    // the checks of hang_end for the code the layer reported, which must be OK or UNCORRECTABLE
    task record_check(mnt_layer l, bit [3:0] code, bit [127:0] expect_log[$], int fail_tile,
                      int retries_before);
      bit [31:0] st, irq, v;
      int retry_jobs;
      l.ended = 1;
      retry_jobs = fault_inj.retry_jobs - retries_before;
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
      mnt_report::check(code inside {CODE_OK, CODE_UNCORRECTABLE}, $sformatf(
                        "%s: code %s after a record upset", l.name, code_name(code)));
      mnt_report::check(
          fault_log.size() == expect_log.size(), $sformatf(
          "%s: %0d error-log entries, %0d verdicts to log", l.name, fault_log.size(),
          expect_log.size()));
      foreach (fault_log[i])
        if (i < expect_log.size())
          mnt_report::check(fault_log[i] == expect_log[i], $sformatf(
                            "%s: log entry %0d is %s, the verdict was %s",
                            l.name,
                            i,
                            entry_text(
                                fault_log[i]
                            ),
                            entry_text(
                                expect_log[i]
                            )
                            ));
      rd(REG_CNT_CORRECTED, v);
      fault_corrected = v;
      rd(REG_CNT_RETRIES, v);
      mnt_report::check(
          v == fault_retries + retry_jobs, $sformatf(
          "%s: CNT_RETRIES %0d, %0d retry jobs seen", l.name, v - fault_retries, retry_jobs));
      fault_retries = v;
      if (code == CODE_UNCORRECTABLE) fault_uncorr++;
      else if (code == CODE_OK) ok_layers++;
      expect_reg(REG_CNT_UNCORR, fault_uncorr, {l.name, ": CNT_UNCORR"});
      expect_reg(REG_CNT_LAYERS, ok_layers, {l.name, ": CNT_LAYERS"});
      expect_reg(REG_CNT_LOG_DROPPED, 0, {l.name, ": CNT_LOG_DROPPED"});
      rd(REG_IRQ_STATUS, irq);
      mnt_report::check(irq[code == CODE_OK ? IRQ_LAYER_DONE : IRQ_LAYER_ERROR], $sformatf(
                        "%s: IRQ_STATUS %h", l.name, irq));
      wr(REG_IRQ_STATUS, 32'hf);
      rd(REG_STATUS, st);
      if (code == CODE_UNCORRECTABLE)
        mnt_report::check(st[STATUS_HALTED] && st[STATUS_FAULT] && probe.fault === 1'b1, $sformatf(
                          "%s: STATUS %h, fault_o %b after UNCORRECTABLE", l.name, st, probe.fault));
      else
        mnt_report::check(!st[STATUS_HALTED] && !st[STATUS_FAULT] && probe.fault === 1'b0,
                          $sformatf("%s: STATUS %h, fault_o %b", l.name, st, probe.fault));
      sb.check_image(l, code == CODE_OK);
      if (fail_tile >= 0)
        mnt_report::check(fault_tile_bytes(l, fail_tile, 0) == 0, $sformatf(
                          "%s: %0d bytes of tile %0d written after it failed",
                          l.name,
                          fault_tile_bytes(
                              l, fail_tile, 0
                          ),
                          fail_tile
                          ));
      mnt_report::check(l.errors == 0, $sformatf(
                        "%s: %0d errors on the bus or at the verdict port", l.name, l.errors));
      fault_inj.drop_pending(l, "layer ended first");
      if (code != CODE_OK) begin
        wr(REG_CTRL, 32'h1 << CTRL_FAULT_CLR);
        cycles(2);
        mnt_report::check(probe.fault === 1'b0, {l.name, ": fault_o after FAULT_CLR"});
        wr(REG_CTRL, 32'h1 << CTRL_RESUME);
      end
    endtask

    task test_hang(string name);
      case (name)
        "hang_tile": test_hang_tile();
        "hang_stall": test_hang_stall();
        "hang_slow": test_hang_slow();
        "hang_record": test_hang_record();
        default: mnt_report::error($sformatf("unknown hang test %s", name));
      endcase
    endtask

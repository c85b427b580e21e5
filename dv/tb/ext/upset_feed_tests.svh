    // single upsets of the feeder's pass flags at the array input
    int feed_outcomes[4][OUTCOMES];

    function automatic string feed_field_name(int field);
      case (field)
        0: return "bank";
        1: return "pass_first";
        2: return "tile_first";
        3: return "tile_last";
        default: return "?";
      endcase
    endfunction

    task feed_reset();
      mnt_report::note("resetting the block after a feeder upset");
      reset();
      wr(REG_IRQ_ENABLE, irq_enable);
      fault_corrected = 0;
      fault_retries = 0;
      fault_uncorr = 0;
    endtask

    // The end of a layer with a feeder upset. A verdict that the command processor refuses is
    // logged as the check of its own records in place of the verdict, and its tile stays
    // unwritten. A TIMEOUT entry names the tile of its bound or the oldest open job.
    task feed_end(mnt_layer l, int retries_before, output int outcome);
      mnt_free_model m;
      mnt_fault_record rec;
      bit [127:0] expect_log[$];
      bit [31:0] entry[4];
      bit [127:0] last, want;
      bit [3:0] code;
      bit [2:0] kind;
      bit retry, found, refused;
      int fail_tile, extra, tile;
      m = hang_model(l);
      outcome = OUT_WRONG;
      wait_end_record(l, code);
      if (hung) return;
      fail_tile = -1;
      refused = progress.refusal_seen;
      foreach (m.history[i]) begin
        rec = m.history[i];
        if (refused && i == progress.refusal_index) begin
          expect_log.push_back(sched_entry(l));
          if (progress.refusal_has_tile) begin
            mnt_report::check(!rec.drain && rec.tile == progress.refusal_tile &&
                                  (rec.attempt > 0) == progress.refusal_retry,
                              $sformatf("%s: refused verdict of tile %0d is the one recorded",
                                        l.name, progress.refusal_tile));
            if (fail_tile < 0) fail_tile = progress.refusal_tile;
            continue;
          end
        end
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
      if (refused && progress.refusal_index >= m.history.size()) expect_log.push_back(sched_entry(l));

      // the bound's tile must be open at the abort, the stall bound names the oldest one
      extra = fault_log.size() - expect_log.size();
      last = fault_log.size() > 0 ? fault_log[fault_log.size()-1] : '0;
      kind = last[32+LOG_KIND_LSB+:VRD_W];
      if (code == CODE_UNCORRECTABLE && extra == 1 && kind == VRD_TIMEOUT) begin
        want = '0;
        if (last[96+:32] == 32'h1 << TMO_SRC_STALL) begin
          tile = progress.oldest_valid ? progress.oldest_tile : 0;
          retry = progress.oldest_valid ? progress.oldest_retry : 0;
          want = timeout_entry(l, tile, retry, TMO_SRC_STALL);
          if (progress.oldest_valid && fail_tile < 0) fail_tile = tile;
        end else begin
          tile = last[32+:prm::LAYER_TILE_W];
          retry = last[32+LOG_RETRY_BIT];
          found = 0;
          foreach (progress.abort_tile[j])
            if (progress.abort_tile[j] == tile && progress.abort_retry[j] == retry) found = 1;
          if (found) want = timeout_entry(l, tile, retry, TMO_SRC_TILE);
          if (fail_tile < 0) fail_tile = tile;
        end
        mnt_report::check(last == want, $sformatf("%s: TIMEOUT entry %s names an open tile",
                                                  l.name, entry_text(last)));
        expect_log.push_back(last);
      end
      record_check(l, code, expect_log, fail_tile, retries_before);
      if (code == CODE_OK) outcome = fault_inj.retry_jobs > retries_before ? OUT_RETRIED : OUT_WRITTEN;
      else if (code == CODE_UNCORRECTABLE && kind == VRD_TIMEOUT) outcome = OUT_UNCORR_TIMEOUT;
      else if (code == CODE_UNCORRECTABLE && (refused || fail_tile >= 0))
        outcome = OUT_UNCORR_CHECKER;
      if (code == CODE_UNCORRECTABLE && outcome == OUT_WRONG)
        mnt_report::error($sformatf(
                          "%s: UNCORRECTABLE with the last log entry %s", l.name, entry_text(last)));
    endtask

    task test_upset_feed();
      mnt_layer l;
      mnt_free_model m;
      int layers, field, tile, pass, delay, prior, outcome, other, drained, flips;
      bit whole, flipped;
      string text;
      process helper;
      logic [4:0] old, now;
      hang_start();
      set_irq_enable(4'hf);
      layers = n == 8 ? 48 : 12;
      void'($value$plusargs("UPSET_LAYERS=%d", layers));
      drained = 0;
      flips = 0;
      for (int i = 0; i < layers; i++) begin
        l = record_layer(i);
        m = hang_model(l);
        m.free = 1;
        for (int d = 0; d < 8; d++) m.drain_any.push_back(-1);
        field = fault_rng.below(4);
        whole = fault_rng.below(2);
        tile = fault_rng.below(m.kg * m.tiles);

        // first and last passes and the first pixel are where the flags change meaning
        case (fault_rng.below(4))
          0: pass = 0;
          1: pass = m.passes - 1;
          default: pass = fault_rng.below(m.passes);
        endcase
        delay = fault_rng.percent(50) ? 0 : fault_rng.below(m.tile_count(tile % m.tiles) + 4);
        prior = fault_inj.retry_jobs;
        flipped = 0;
        text = "";
        fault_push(l);
        fork
          begin
            helper = process::self();
            hang_wait_pass(tile, pass);
            repeat (delay) @(negedge sys.clk);
            tb.inject.feed_checks(0);
            mon.upset_mode = 1;

            // the latency monitor takes the tile's end from the sideband flags that are upset
            verdict_latency.limit = 1 << 30;
            other = tb.inject.bank_owner(1 - int'(tb.dut.act_arr_bank));
            tb.inject.feed_flip(field, whole, old, now);
            flipped = 1;
            text = $sformatf(
                "%s %s, %b -> %b, tile %0d pass %0d, %0d cycles after its start, other bank owner %0d",
                feed_field_name(
                    field
                ),
                whole ? "rest of pass" : "one pixel",
                old,
                now,
                tile,
                pass,
                delay,
                other
            );
            mnt_report::note({"feeder upset: ", text});
          end
        join_none
        feed_end(l, prior, outcome);
        if (helper != null) helper.kill();
        helper = null;
        if (hung) fault_settle();

        // the checkers of the feeder keep records of the upset pass, so a fault-free layer runs
        // without them and the block is reset before they are on again
        if (flipped && !hung) hang_next();
        feed_reset();
        tb.inject.feed_checks(1);
        mon.upset_mode = 0;
        verdict_latency.limit = prm::VERDICT_MAX_LAT;
        if (!flipped) begin
          mnt_report::note($sformatf("%s: no feeder upset, the pass was not reached", l.name));
          continue;
        end
        flips++;
        if (other >= 2) drained++;
        feed_outcomes[field][outcome]++;
        if (outcome == OUT_WRONG)
          mnt_report::error($sformatf("%s: feeder upset %s ended wrong", l.name, text));
      end
      hang_next();
      mnt_report::note("feeder upsets: field, written, retried, uncorrectable by CHECKER, by TIMEOUT, wrong");
      for (int f = 0; f < 4; f++)
        mnt_report::note($sformatf(
                         "  %-12s %4d %4d %4d %4d %4d",
                         feed_field_name(
                             f
                         ),
                         feed_outcomes[f][0],
                         feed_outcomes[f][1],
                         feed_outcomes[f][2],
                         feed_outcomes[f][3],
                         feed_outcomes[f][4]
                         ));
      mnt_report::check(flips > layers / 2, $sformatf(
                        "%0d of %0d layers reached their upset", flips, layers));
      mnt_report::check(drained > 0, $sformatf(
                        "%0d upsets while the other bank was drained", drained));
      end_checks();
    endtask

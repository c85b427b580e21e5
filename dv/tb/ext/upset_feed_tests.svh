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
        record_end(l, prior, outcome);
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

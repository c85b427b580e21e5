    // lost and misdirected reports of a tile's last pixel from the feeder
    localparam int REPORT_LOST = 0;
    localparam int REPORT_BANK = 1;

    // the other bank in the cycle before the report
    localparam int OTHER_FREE = 0;
    localparam int OTHER_WAITING = 1;
    localparam int OTHER_ARMED = 2;
    localparam int OTHER_DRAINED = 3;

    int report_other[2][4];
    int report_written[2];
    int report_retried[2];

    function string report_kind_name(int kind);
      return kind == REPORT_LOST ? "report lost" : "report bank flipped";
    endfunction

    function string report_other_name(int other);
      case (other)
        OTHER_FREE: return "free";
        OTHER_WAITING: return "fed, its tile not yet reported";
        OTHER_ARMED: return "fed, its tile waiting for its verdict";
        default: return "drained";
      endcase
    endfunction

    // Tiles of 18 passes, so that the tile issued into the other bank needs longer than the tile
    // bound from the report to its own verdict, and tiles of two and nine passes.
    function mnt_layer report_layer(int index);
      case (index % 3)
        0:
        return n == 8 ? fault_make(n + 3, 2 * n, 3, 1, 1, 10, 10, rng.percent(30)) :
            fault_make(n + 8, n + 4, 3, 1, 1, 20, 20, rng.percent(30));
        1:
        return n == 8 ? fault_make(2 * n, n + 2, 1, 1, 0, 12, 12, rng.percent(30)) :
            fault_make(2 * n, n + 4, 1, 1, 0, 24, 24, rng.percent(30));
        default:
        return n == 8 ? fault_make(n, n, 3, 1, 1, 14, 14, rng.percent(30)) :
            fault_make(n, n, 3, 1, 1, 24, 24, rng.percent(30));
      endcase
    endfunction

    // One report of the last pixel of a tile's first attempt is lost or goes to the other bank,
    // and in every second layer that attempt also carries a fault that fails its checks. The
    // layer must end OK with its whole image, every tile written by its first attempt and the
    // failing one by a single clean retry.
    task upset_report_one(int kind, int index);
      mnt_layer l;
      mnt_fault_model m;
      mnt_fault_record rec;
      mnt_fault f;
      bit [127:0] expect_log[$];
      bit [31:0] entry[4];
      bit [31:0] v;
      bit [3:0] code;
      int tile, bank, other, owner, prior, attempts, count, dropped;
      longint report_at;
      bit reached, failing;
      string text;
      process helper;
      l = report_layer(index);
      m = fault_model(l);
      tile = index % 4 == 3 ? m.kg * m.tiles - 1 : fault_rng.below(m.kg * m.tiles);
      f = null;
      if (index % 2 == 1) f = fault_failing(l, tile / m.tiles, tile % m.tiles, 0);
      if (f != null) fault_add(f);
      prior = fault_inj.retry_jobs;
      reached = 0;
      other = OTHER_FREE;
      text = "";
      fault_push(l);
      fork
        begin
          helper = process::self();
          hang_wait_pass(tile, m.passes - 1);
          bank = progress.pass_bank;
          report_at = progress.cycle + progress.pass_pixels - 1;
          dropped = tb.inject.tile_fed_dropped;
          if (kind == REPORT_LOST) tb.inject.tile_fed_drop(1);
          else
            fork
              tb.inject.tile_fed_bank_flip();
            join_none

          // the feeder reports the tile with the last pixel of its last pass
          repeat (progress.pass_pixels - 2) @(negedge sys.clk);
          owner = tb.inject.bank_owner(1 - bank);
          if (owner >= 2) other = OTHER_DRAINED;
          else if (owner == 1) other = progress.armed[1-bank] ? OTHER_ARMED : OTHER_WAITING;
          reached = 1;
          text = $sformatf(
              "%s, tile %0d bank %0d%s, last pixel at cycle %0d, other bank %s",
              report_kind_name(
                  kind
              ),
              tile,
              bank,
              f != null ? " with a failing fault" : "",
              report_at,
              report_other_name(
                  other
              )
          );
          mnt_report::note({"report upset: ", text});
        end
      join_none
      wait_end_record(l, code);
      if (helper != null) helper.kill();
      helper = null;
      tb.inject.tile_fed_drop(0);
      if (hung) begin
        fault_settle();
        return;
      end
      mnt_report::check(reached, $sformatf("%s: the last pass of tile %0d was not reached", l.name,
                                           tile));
      if (reached && kind == REPORT_LOST)
        mnt_report::check(tb.inject.tile_fed_dropped == dropped + 1, $sformatf(
                          "%s: the report of tile %0d was not dropped", l.name, tile));

      // The array's tile end arms the bound that the report left unarmed, so the verdict is
      // taken as usual: a CLEAN tile is written at once and a failing one is retried.
      if (f != null) fault_done(f);
      failing = f != null && f.done && m.expect_kind(tile / m.tiles, tile % m.tiles, 0) inside {
          VRD_UNCORR, VRD_CHECKER};
      if (f != null && f.done && !failing)
        mnt_report::error($sformatf("%s: the fault of tile %0d does not fail its checks: %s",
                                    l.name, tile, f.str()));
      attempts = m.observed.exists(tile) ? m.observed[tile].size() : 0;
      if (code == CODE_OK)
        for (int t = 0; t < m.kg * m.tiles; t++) begin
          count = m.observed.exists(t) ? m.observed[t].size() : 0;
          mnt_report::check(count == (t == tile && failing ? 2 : 1), $sformatf(
                            "%s: tile %0d has %0d verdicts%s", l.name, t, count,
                            t == tile ? ", the upset's tile" : ""));
        end
      foreach (m.history[i]) begin
        rec = m.history[i];
        if (rec.v.kind != VRD_CLEAN || rec.attempt > 0 || rec.drain) begin
          m.log_entry(rec.v, rec.tile / m.tiles, rec.tile % m.tiles, rec.attempt > 0, entry);
          expect_log.push_back({entry[3], entry[2], entry[1], entry[0]});
        end
      end
      mnt_report::check(code == CODE_OK, $sformatf("%s: %s ended %s", l.name, text, code_name(code)));
      rd(REG_CNT_CORRECTED, v);
      mnt_report::check(v == fault_corrected, $sformatf(
                        "%s: CNT_CORRECTED %0d, no tile was corrected", l.name, v - fault_corrected));
      record_check(l, code, expect_log, -1, prior);
      if (reached) begin
        report_other[kind][other]++;
        if (attempts > 1) report_retried[kind]++;
        else report_written[kind]++;
      end
      if (code != CODE_OK) hang_next();
    endtask

    task test_upset_report();
      int layers;
      hang_start();
      set_irq_enable(4'hf);
      layers = n == 8 ? 16 : 8;
      void'($value$plusargs("UPSET_LAYERS=%d", layers));
      for (int i = 0; i < layers; i++) upset_report_one(i % 2, i / 2);
      mnt_report::note("report upsets: kind, written, retried, other bank free, fed and not reported, fed and waiting, drained");
      for (int kind = 0; kind < 2; kind++) begin
        mnt_report::note($sformatf(
                         "  %-20s %4d %4d %4d %4d %4d %4d",
                         report_kind_name(
                             kind
                         ),
                         report_written[kind],
                         report_retried[kind],
                         report_other[kind][OTHER_FREE],
                         report_other[kind][OTHER_WAITING],
                         report_other[kind][OTHER_ARMED],
                         report_other[kind][OTHER_DRAINED]
                         ));
        mnt_report::check(report_written[kind] + report_retried[kind] > 0, $sformatf(
                          "no %s was reached", report_kind_name(kind)));
      end
      mnt_report::check(report_other[REPORT_BANK][OTHER_WAITING] > 0,
                        "no report went to a bank whose tile was fed and not yet reported");
      end_checks();
    endtask

    // A stuck pixel bit in the first accumulator lane or a stuck drain bank select, held for a
    // whole layer of single-pass tiles. The checksum lane keeps its own pixel and bank, so every
    // drained tile that the fault changes must fail the drain re-check and no wrong byte may leave.
    function bit drain_entry(bit [127:0] e);
      return e[32+LOG_KIND_LSB+:VRD_W] == VRD_CHECKER && e[96+:32] == 32'h1 << CHK_SRC_DRAIN;
    endfunction

    task test_fault_hold(string name);
      mnt_layer l;
      mnt_free_model m;
      bit [3:0] code;
      bit [127:0] first;
      int prior, outcome, side, drains;
      bit pixel;
      pixel = name == "fault_hold_pixel";
      side = n == 8 ? 12 : 24;
      hang_start();
      set_irq_enable(4'hf);

      // both banks hold the tiles of a fault-free layer
      l = fault_make(n, n, 1, 1, 0, side, side);
      fault_run(l, code);
      mnt_report::check(code == CODE_OK, "the layer before the held fault must end OK");

      l = hang_make(n, n, 1, 1, 0, side, side, rng.percent(50));
      m = hang_model(l);
      m.free = 1;
      for (int d = 0; d < 8; d++) m.drain_any.push_back(-1);
      prior = fault_inj.retry_jobs;

      // the accumulator's checkers see the held value in the lane sideband and the bank read
      tb.inject.array_checks(0);
      if (pixel) tb.inject.hold_lane_pixel(1);
      else tb.inject.hold_drain_bank(1);
      fault_push(l);
      record_end(l, prior, outcome);
      if (pixel) tb.inject.hold_lane_pixel(0);
      else tb.inject.hold_drain_bank(0);
      tb.inject.array_checks(1);
      if (hung) return;
      code = code_of(l);

      // besides the drain failures the log holds the CLEAN verdicts of the retries
      drains = 0;
      foreach (fault_log[i]) begin
        mnt_report::note($sformatf("%s: log entry %0d: %s", name, i, entry_text(fault_log[i])));
        if (drain_entry(fault_log[i])) drains++;
        else
          mnt_report::check(fault_log[i][32+LOG_KIND_LSB+:VRD_W] == VRD_CLEAN &&
                                fault_log[i][32+LOG_RETRY_BIT], $sformatf(
                            "%s: log entry %0d is %s", name, i, entry_text(fault_log[i])));
      end
      first  = fault_log.size() > 0 ? fault_log[0] : '0;
      mnt_report::note($sformatf("%s: %s, %0d drain re-check entries of %0d", name, outcome_name(
                       outcome), drains, fault_log.size()));

      // every tile writes to a wrong word, so tile 0 fails its drain twice
      if (pixel) begin
        mnt_report::check(code == CODE_UNCORRECTABLE && outcome == OUT_UNCORR_CHECKER, $sformatf(
                          "%s: ended %s, %s", name, code_name(code), outcome_name(outcome)));
        mnt_report::check(drain_entry(first) && first[32+:prm::LAYER_TILE_W] == 0 &&
                              !first[32+LOG_RETRY_BIT], $sformatf(
                          "%s: first log entry %s", name, entry_text(first)));
      end else begin
        // a tile drained from bank 1 fails, its retry may land in bank 0 and pass
        mnt_report::check(drains > 0, $sformatf("%s: no drain of bank 1 failed", name));
        mnt_report::check(code == CODE_UNCORRECTABLE || outcome == OUT_RETRIED, $sformatf(
                          "%s: ended %s, %s", name, code_name(code), outcome_name(outcome)));
      end

      if (code != CODE_OK) hang_next();
      end_checks();
    endtask

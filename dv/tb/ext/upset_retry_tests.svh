    // field numbers of the retry and drain records, as mnt_tb_inject numbers them, then the
    // stored count once the retry's k-group is released and the flag of a bank fed with a retry
    localparam int RETRY_FIELDS = 16;
    localparam int RETRY_FIELD_STORED = 2;
    localparam int RETRY_FIELD_HEAD = 5;
    localparam int RETRY_FIELD_DRAIN = 8;
    localparam int RETRY_FIELD_DRAIN_OUT = 13;
    localparam int RETRY_FIELD_RELEASED = 14;
    localparam int RETRY_FIELD_SECOND = 15;

    int retry_flips[RETRY_FIELDS];
    int retry_missed[RETRY_FIELDS];

    function string retry_field_name(int field);
      case (field)
        0: return "retry_wr_q";
        1: return "retry_rd_q";
        2: return "retry_stored_q";
        3: return "retry_parity_q";
        4: return "retry slot";
        5: return "retry_head_q";
        6: return "retry_head_copy_q";
        7: return "retry head entry";
        8: return "drain_wr_q";
        9: return "drain_rd_q";
        10: return "drain_level_q";
        11: return "drain_parity_q";
        12: return "drain slot";
        13: return "drain read entry";
        14: return "stored, released";
        15: return "bank_retry_q";
        default: return "?";
      endcase
    endfunction

    // A retry is pending from its push until the job is issued, first in the memory and then in
    // the head register. The drain record read out for a failed drain re-check is copied into the
    // retry records in the cycle after its read, so that cycle is the one for its flip. The count
    // goes from 0 to 1 after k-group 0 is released and before the layer's last release.
    function bit retry_phase(int field, int groups);
      bit pending;
      int released;
      pending = tb.inject.retry_stored() > 0 || tb.inject.retry_head();
      released = tb.inject.groups_released();
      if (field == RETRY_FIELD_RELEASED)
        return released > 0 && released < groups && !pending;
      if (field == RETRY_FIELD_SECOND) return tb.inject.bank_fed(1) >= 0;
      if (field < RETRY_FIELD_HEAD) return tb.inject.retry_stored() > 0;
      if (field < RETRY_FIELD_DRAIN) return tb.inject.retry_head();
      if (field < RETRY_FIELD_DRAIN_OUT) return pending && tb.inject.drain_level() > 0;
      return tb.inject.drain_fault_read();
    endfunction

    // A word of one pixel of the tile is corrupted on the bank read port as it is drained, so the
    // drain re-check fails there. The retry then waits for a bank while later tiles drain.
    task retry_drain_fault(mnt_fault_model m, int tile, int pixel);
      int bank;
      logic [31:0] old, now;
      forever begin
        @(negedge sys.clk);
        if (tb.dut.cmd_out_drain_valid === 1'b1 && tb.dut.out_cmd_drain_ready === 1'b1 &&
            tb.dut.cmd_out_drain_kgroup == 0 &&
            int'(tb.dut.cmd_out_drain_oy) * m.cfg.w_out + int'(tb.dut.cmd_out_drain_ox) ==
                tile * m.tile_pix)
          break;
      end
      bank = int'(tb.dut.cmd_out_drain_bank);
      forever begin
        @(negedge sys.clk);
        if (tb.dut.out_acc_rd_en === 1'b1 && int'(tb.dut.out_acc_rd_bank) == bank &&
            int'(tb.dut.out_acc_rd_pixel) == pixel)
          break;
      end
      m.drain_tile.push_back(tile);
      m.drain_pixel.push_back(pixel);
      repeat (prm::ACC_RD_LAT) @(negedge sys.clk);
      tb.inject.corrupt_read(0, 3, old, now);
      mnt_report::note($sformatf("tile %0d pixel %0d drained as %h in place of %h", tile, pixel,
                                 now, old));
    endtask

    // log entries that the model's verdicts call for, in verdict order, without the entry of a
    // failed drain re-check whose drain record fails its own check and of a refused verdict
    function void retry_model_log(mnt_fault_model m, int upto, int lost_drain, int refused,
                                  ref bit [127:0] entries[$]);
      mnt_fault_record rec;
      bit [31:0] entry[4];
      entries.delete();
      for (int i = 0; i < m.history.size() && i < upto; i++) begin
        rec = m.history[i];
        if (rec.drain && rec.tile == lost_drain) continue;
        if (i == refused) continue;
        if (rec.v.kind != VRD_CLEAN || rec.attempt > 0 || rec.drain) begin
          m.log_entry(rec.v, rec.tile / m.tiles, rec.tile % m.tiles, rec.attempt > 0, entry);
          entries.push_back({entry[3], entry[2], entry[1], entry[0]});
        end
      end
    endfunction

    function mnt_layer retry_layer();
      if (n == 8) return fault_make(n + 1, 2 * n - 1, 3, 1, 1, 16, 16, rng.percent(30));
      return fault_make(n, n + 2, 3, 1, 1, 24, 32, rng.percent(30));
    endfunction

    // One layer in which a tile of k-group 0 fails its first attempt, by a forced checksum fault
    // for the retry fields and by a failed drain re-check for the drain fields, and one bit of a
    // record field is flipped while that retry waits. The record check must end the layer
    // UNCORRECTABLE with its own log entry and no wrong byte.
    task upset_retry_one(int field);
      mnt_layer l;
      mnt_fault_model m;
      mnt_fault f;
      bit [127:0] model_log[$];
      bit [127:0] expect_log[$];
      bit [127:0] check_entry;
      bit [3:0] code;
      int tile, pixel, lost_drain, refused, bit_index, width, prior, verdicts_before;
      int logged_before, at, bank;
      bit flipped, by_drain;
      string text;
      logic [127:0] old, now;
      logic old_flag, new_flag;
      process helper;
      l = retry_layer();
      m = fault_model(l);
      by_drain = field >= RETRY_FIELD_DRAIN && field <= RETRY_FIELD_DRAIN_OUT;
      tile = by_drain ? fault_rng.below(m.tiles - 1) : fault_rng.range(1, m.tiles - 1);
      pixel = fault_rng.below(m.tile_count(tile));
      f = null;
      if (!by_drain) begin
        while (f == null) f = fault_failing(l, 0, tile, 0);
        fault_add(f);
      end
      width = field == RETRY_FIELD_SECOND ? 1 :
          tb.inject.retry_width(field == RETRY_FIELD_RELEASED ? RETRY_FIELD_STORED : field);
      bit_index = field == RETRY_FIELD_RELEASED ? 0 : fault_rng.below(width);
      prior = fault_inj.retry_jobs;
      flipped = 0;
      verdicts_before = 0;
      text = "";
      fault_push(l);
      fork
        begin
          helper = process::self();
          if (by_drain) retry_drain_fault(m, tile, pixel);
          do @(negedge sys.clk); while (!retry_phase(field, m.kg));
          $assertoff(0, tb.dut.u_cmd);
          verdicts_before = m.history.size();
          if (field == RETRY_FIELD_SECOND) begin
            bank = tb.inject.bank_fed(1);
            tb.inject.bank_flag_flip(bank, 1'b0, old_flag, new_flag);
            old = 128'(old_flag);
            now = 128'(new_flag);
            flipped = 1;
          end else begin
            tb.inject.retry_flip(field == RETRY_FIELD_RELEASED ? RETRY_FIELD_STORED : field,
                                 bit_index, old, now, width, flipped);
          end
          text = $sformatf("%s bit %0d, %h -> %h, tile %0d failed its %s", retry_field_name(
                           field), bit_index, old, now, tile, by_drain ? "drain" : "verdict");
          mnt_report::note({"retry record upset: ", text});
        end
      join_none
      wait_end_record(l, code);
      if (helper != null) helper.kill();
      helper = null;
      if (hung) fault_settle();
      $asserton(0, tb.dut.u_cmd);
      if (f != null) fault_done(f);
      if (hung) return;
      if (by_drain)
        mnt_report::check(m.drain_tile.size() == 0, $sformatf(
                          "%s: the drain re-check of tile %0d did not fail", l.name, tile));

      // the model's entries, with the record check's entry somewhere after the flip, because
      // verdicts taken under the abort are still logged
      lost_drain = flipped && field == RETRY_FIELD_DRAIN_OUT ? tile : -1;

      // the second attempt whose flag was flipped has its verdict refused
      refused = -1;
      if (flipped && field == RETRY_FIELD_SECOND)
        for (int i = verdicts_before; i < m.history.size() && refused < 0; i++)
          if (m.history[i].tile == tile && m.history[i].attempt > 0 && !m.history[i].drain)
            refused = i;
      retry_model_log(m, m.history.size(), lost_drain, refused, model_log);
      expect_log = model_log;
      if (flipped) begin
        retry_flips[field]++;
        check_entry = sched_entry(l);
        retry_model_log(m, verdicts_before, lost_drain, refused, expect_log);
        logged_before = expect_log.size();
        at = -1;
        foreach (fault_log[i]) if (fault_log[i] == check_entry && at < 0) at = i;
        mnt_report::check(at >= logged_before, $sformatf(
                          "%s: record check entry at %0d, %0d entries were logged before the upset",
                          l.name, at, logged_before));
        expect_log = model_log;
        expect_log.insert(at >= 0 ? at : expect_log.size(), check_entry);
      end else begin
        retry_missed[field]++;
        mnt_report::note($sformatf("%s: %s not flipped, no retry was pending in the phase it needs",
                                   l.name, retry_field_name(field)));
      end
      mnt_report::check(code == (flipped ? CODE_UNCORRECTABLE : CODE_OK), $sformatf(
                        "%s: %s ended %s", l.name, flipped ? text : "no upset", code_name(code)));
      record_check(l, code, expect_log, -1, prior);
      if (code != CODE_OK) hang_next();
    endtask

    task test_upset_retry();
      int layers;
      fault_start();
      set_irq_enable(4'hf);
      layers = n == 8 ? 2 : 1;
      void'($value$plusargs("UPSET_LAYERS=%d", layers));
      for (int field = 0; field < RETRY_FIELDS; field++)
        for (int i = 0; i < layers; i++) upset_retry_one(field);
      mnt_report::note("retry and drain record upsets: field, flipped, not reached");
      for (int field = 0; field < RETRY_FIELDS; field++) begin
        mnt_report::note($sformatf("  %-18s %4d %4d", retry_field_name(field), retry_flips[field],
                                   retry_missed[field]));
        mnt_report::check(retry_flips[field] > 0, $sformatf(
                          "%s was never flipped in its phase", retry_field_name(field)));
      end
      end_checks();
    endtask

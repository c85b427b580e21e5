    // single bit flips of the weight loader's load state while the next k-group loads
    localparam int LOAD_FIELDS = 10;
    localparam int LOAD_FIELD_REQ_ADDR = 6;
    localparam int LOAD_FIELD_KGROUP = 8;
    localparam int LOAD_FIELD_OFFSET = 9;
    int load_outcomes[LOAD_FIELDS][OUTCOMES];

    // slots of the load in progress, from the command and the model
    int load_first;
    int load_passes;
    int load_group;
    int load_stray;
    int load_blocked;
    bit load_watching;

    function string load_field_name(int field);
      case (field)
        0: return "commit slot";
        1: return "commit row";
        2: return "commit count";
        3: return "land write";
        4: return "land feed";
        5: return "land commit";
        6: return "req address";
        7: return "req count";
        8: return "k-group";
        9: return "offset";
        default: return "?";
      endcase
    endfunction

    // every store write is checked against the slots of the load in progress, and a commit
    // without a write is counted as blocked
    task load_watch();
      int slot;
      bit wrote;
      forever begin
        @(negedge sys.clk);
        if (!load_watching) continue;
        if (tb.dut.cmd_wgt_load_valid && tb.dut.wgt_cmd_load_ready) begin
          load_group = int'(tb.dut.cmd_wgt_load_kgroup);
          load_first = load_passes <= 32 ? 32 * (load_group % 2) : 0;
          mnt_report::check(int'(tb.dut.cmd_wgt_load_slot) == load_first, $sformatf(
                            "load of k-group %0d into slot %0d, expected %0d",
                            load_group,
                            tb.dut.cmd_wgt_load_slot,
                            load_first
                            ));
        end
        wrote = tb.inject.store_write(slot);
        if (wrote && ((slot - load_first) & 63) >= load_passes) begin
          load_stray++;
          if (load_stray <= 8)
            mnt_report::error($sformatf(
                              "weight store write to slot %0d during the load of k-group %0d into slots %0d to %0d",
                              slot,
                              load_group,
                              load_first,
                              (load_first + load_passes - 1) % 64
                              ));
        end
        if (tb.inject.load_commit() && !wrote) load_blocked++;
      end
    endtask

    function mnt_layer load_layer(int index);
      if (n == 8)
        return hang_make(index % 2 == 0 ? 2 * n : n + 3, index % 3 == 0 ? 3 * n : 2 * n + 1, 3, 1, 1,
                         rng.range(10, 14), rng.range(10, 14), rng.percent(30));
      return hang_make(2 * n, 3 * n, 3, 1, 1, 24, 24, index % 2);
    endfunction

    // the flip waits for the load command of k-group g, then for a number of commits, or for the
    // cycle in which the loader uses its k-group or offset register
    task load_upset(int g, int field, int commits, int bit_index, output bit flipped,
                    output string text);
      logic [63:0] old, now;
      int seen, width, phase;
      flipped = 0;
      forever begin
        @(negedge sys.clk);
        if (tb.dut.cmd_wgt_load_valid && tb.dut.wgt_cmd_load_ready &&
            int'(tb.dut.cmd_wgt_load_kgroup) == g)
          break;
      end
      seen = 0;
      if (field == LOAD_FIELD_KGROUP || field == LOAD_FIELD_OFFSET) begin
        repeat (field == LOAD_FIELD_KGROUP ? 1 : 2) @(negedge sys.clk);
      end else begin
        @(negedge sys.clk);
        while (seen < commits) begin
          if (tb.inject.load_commit()) seen++;
          if (seen < commits) @(negedge sys.clk);
        end
      end
      phase = tb.inject.load_phase();
      tb.inject.wgt_checks(0);
      mon.upset_mode = 1;
      tb.inject.load_flip(field, bit_index, old, now, width, flipped);
      text = $sformatf(
          "%s bit %0d, %h -> %h, load of k-group %0d, commit %0d, load state %0d",
          load_field_name(
              field
          ),
          bit_index,
          old,
          now,
          g,
          seen,
          phase
      );
      mnt_report::note({"load upset: ", text});
    endtask

    // the end of a layer with a load upset, as for a record upset, except that a TIMEOUT entry of
    // the stall bound names a tile that must stay unwritten only while a job was open at the abort
    task load_end(mnt_layer l, int retries_before, output int outcome);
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
      wait_end_record(l, code);
      if (hung) return;
      fail_tile = -1;
      foreach (m.history[i]) begin
        rec = m.history[i];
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
        mnt_report::check(last[96+:32] inside {32'h1 << TMO_SRC_TILE, 32'h1 << TMO_SRC_STALL} &&
                              last[LOG_CHANNEL_LSB+:13] % n == 0,
                          $sformatf("%s: TIMEOUT entry %s", l.name, entry_text(last)));
        if (last[96+:32] == 32'h1 << TMO_SRC_TILE || progress.oldest_valid)
          fail_tile = last[32+:prm::LAYER_TILE_W];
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

    // the commit position and the landing pointers, or the request address, the request count, the
    // k-group and the offset
    task test_upset_wgt(bit request);
      mnt_layer l;
      mnt_free_model m;
      int layers, field, bit_index, commits, g, prior, outcome, blocked_before;
      int plan_field[$];
      int plan_bit[$];
      bit flipped;
      string text;
      process helper;
      hang_start();
      set_irq_enable(4'hf);
      load_watching = 1;
      fork
        load_watch();
      join_none

      // the review case first, then every field with a chosen and a random bit
      if (request) begin
        plan_field = '{6, 7, 8, 9, 6, 7, 8, 9};
        plan_bit = '{-1, -1, 0, -1, -1, -1, -1, -1};
      end else begin
        plan_field = '{0, 0, 0, 3, 3, 1, 2, 4, 5, 0, 3, 1, 2, 4, 5};
        plan_bit = '{5, 0, 4, 5, 3, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1};
      end
      layers = n == 8 ? (request ? 12 : 24) : 3;
      void'($value$plusargs("UPSET_LAYERS=%d", layers));
      for (int i = 0; i < layers; i++) begin
        l = load_layer(i);
        m = hang_model(l);
        m.free = 1;
        for (int d = 0; d < 8; d++) m.drain_any.push_back(-1);
        load_passes = m.passes;
        if (m.passes > 32 || m.kg < 2)
          mnt_report::error($sformatf("%s: %0d passes and %0d k-groups do not overlap loads",
                                      l.name, m.passes, m.kg));
        field = i < plan_field.size() ? plan_field[i] :
            request ? LOAD_FIELD_REQ_ADDR + fault_rng.below(4) : fault_rng.below(LOAD_FIELD_REQ_ADDR);
        bit_index = i < plan_bit.size() ? plan_bit[i] : -1;
        if (bit_index < 0) bit_index = fault_rng.below(tb.inject.load_width(field));
        // the request address is flipped in its beat-aligned bits, which a request could carry
        if (field == LOAD_FIELD_REQ_ADDR && plan_bit.size() <= i) bit_index = $clog2(n) + fault_rng.below(12);
        g = 1 + fault_rng.below(m.kg - 1);
        commits = fault_rng.below(m.passes * n);
        if (i == 0 && !request) begin
          g = 1;
          commits = n + 1;
        end
        prior = fault_inj.retry_jobs;
        blocked_before = load_blocked;
        flipped = 0;
        text = "";
        progress.abort_at = -1;
        progress.oldest_valid = 0;
        fault_push(l);
        fork
          begin
            helper = process::self();
            load_upset(g, field, commits, bit_index, flipped, text);
          end
        join_none
        load_end(l, prior, outcome);
        if (helper != null) helper.kill();
        helper = null;
        if (hung) fault_settle();
        tb.inject.wgt_checks(1);
        mon.upset_mode = 0;
        mnt_report::check(flipped, $sformatf("%s: the load of k-group %0d was not reached", l.name,
                                             g));
        if (!flipped) continue;
        load_outcomes[field][outcome]++;
        mnt_report::note($sformatf("%s: %s, %0d commits without a store write", l.name,
                                   outcome_name(outcome), load_blocked - blocked_before));
        if (outcome == OUT_WRONG)
          mnt_report::error($sformatf("%s: load upset %s ended wrong", l.name, text));

        // slot 33 moved to slot 1 lies outside the load's slots, so its rows must not be written
        if (i == 0 && !request)
          mnt_report::check(load_blocked > blocked_before, $sformatf(
                            "%s: the commit moved out of the load's slots was written", l.name));
        if (code_of(l) != CODE_OK) hang_next();
      end
      hang_next();
      load_watching = 0;
      mnt_report::check(load_stray == 0, $sformatf(
                        "%0d weight store writes outside the slots of the load", load_stray));
      mnt_report::note("load upsets: field, written, retried, uncorrectable by CHECKER, by TIMEOUT, wrong");
      for (int f = 0; f < LOAD_FIELDS; f++)
        mnt_report::note($sformatf(
                         "  %-13s %4d %4d %4d %4d %4d",
                         load_field_name(
                             f
                         ),
                         load_outcomes[f][0],
                         load_outcomes[f][1],
                         load_outcomes[f][2],
                         load_outcomes[f][3],
                         load_outcomes[f][4]
                         ));
      end_checks();
    endtask

    task test_upset(string name);
      case (name)
        "upset_wgt": test_upset_wgt(0);
        "upset_wgt_req": test_upset_wgt(1);
        default: mnt_report::error($sformatf("unknown upset test %s", name));
      endcase
    endtask

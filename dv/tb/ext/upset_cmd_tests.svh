    localparam int UPSET_VERDICT_BANK = 0;
    localparam int UPSET_BANK_STATE = 1;
    localparam int UPSET_NEST_TILE = 2;
    localparam int UPSET_BANK_ORIGIN = 3;
    localparam int UPSET_BANK_SECOND = 4;
    localparam int UPSET_BANK_NOCLEAN = 5;
    localparam int UPSET_KINDS = 6;

    int upset_outcomes[UPSET_KINDS][2];

    function string upset_kind_name(int kind);
      case (kind)
        UPSET_VERDICT_BANK: return "verdict bank";
        UPSET_BANK_STATE: return "bank state";
        UPSET_NEST_TILE: return "nest tile";
        UPSET_BANK_ORIGIN: return "bank origin";
        UPSET_BANK_SECOND: return "bank second";
        UPSET_BANK_NOCLEAN: return "bank non-clean";
        default: return "?";
      endcase
    endfunction

    // enough tiles that a skipped index leaves tiles unissued, and passes long enough that the
    // other bank is still being fed when a verdict arrives
    function mnt_layer upset_layer(int kind);
      if (n == 8) begin
        if (kind == UPSET_NEST_TILE) return hang_make(n + 2, n, 3, 1, 1, 30, 30, rng.percent(30));
        return hang_make(n + 3, 2 * n, 3, 1, 1, rng.range(14, 20), rng.range(14, 20), rng.percent(30));
      end
      if (kind == UPSET_NEST_TILE) return hang_make(n, n, 1, 1, 0, 40, 40, rng.percent(30));
      return hang_make(n + 8, n, 3, 1, 1, 24, 24, rng.percent(30));
    endfunction

    // entry of a failed check of the command processor's own records
    function bit [127:0] sched_entry(mnt_layer l);
      mnt_verdict v;
      bit [31:0] entry[4];
      v = new();
      v.kind = VRD_CHECKER;
      v.lane = 0;
      v.pixel = 0;
      v.syndrome = 32'h1 << CHK_SRC_SCHED;
      l.model.log_entry(v, 0, 0, 1'b1, entry);
      return {entry[3], entry[2], entry[1], entry[0]};
    endfunction

    // one upset of the given kind in a layer, which must end UNCORRECTABLE with the record
    // check entry alone and no wrong byte, or OK with the whole image when nothing was flipped
    task upset_one(int kind, int index);
      mnt_layer l;
      mnt_free_model m;
      bit [127:0] expect_log[$];
      bit [3:0] code;
      int prior, tile, pass, skip, bank, bit_index, corrected_before, model_corrected;
      bit flipped, waiting;
      string text;
      logic old_bank, old_flag, new_flag;
      logic [1:0] old_state, new_state;
      logic [31:0] old_tile, new_tile;
      process helper;
      l = upset_layer(kind);
      m = hang_model(l);
      m.free = 1;
      for (int d = 0; d < 8; d++) m.drain_any.push_back(-1);
      tile = kind == UPSET_NEST_TILE ? (m.tiles > 5 ? 4 : 0) : fault_rng.below(m.kg * m.tiles - 1);
      pass = fault_rng.below(m.passes);
      skip = fault_rng.range(1, m.kg * m.tiles - 2);
      bank = index % 2;
      bit_index = kind == UPSET_BANK_STATE ? (index / 2) % 2 :
          kind == UPSET_NEST_TILE ? (index == 0 && m.tiles > 8 ? 3 : fault_rng.below(4)) :
          kind == UPSET_BANK_ORIGIN ? fault_rng.below(3) : 0;
      waiting = kind == UPSET_BANK_NOCLEAN && index % 2 == 0;
      prior = fault_inj.retry_jobs;
      corrected_before = fault_corrected;
      flipped = 0;
      text = "";
      fault_push(l);
      fork
        begin
          helper = process::self();
          if (kind == UPSET_VERDICT_BANK) begin
            repeat (skip) @(negedge sys.clk iff tb.dut.acc_cmd_vrd_valid === 1'b1);
          end else begin
            hang_wait_pass(tile, kind == UPSET_NEST_TILE ? 0 : pass);
            repeat (fault_rng.below(m.tile_count(tile % m.tiles))) @(negedge sys.clk);
          end

          // the non-clean flag is live only from a kept verdict until its drain is issued, which
          // is often the next cycle, so the flip lands in a cycle in which the verdict waits
          if (waiting) do @(negedge sys.clk); while (tb.inject.bank_drain_waiting() < 0);

          // the checkers of both units watch the flipped values as well, and the array's checks
          // the bank ownership that a flipped bank state changes
          $assertoff(0, tb.dut.u_cmd);
          $assertoff(0, tb.dut.u_acc);
          $assertoff(0, tb.dut.u_array);
          mon.upset_mode = 1;
          case (kind)
            UPSET_VERDICT_BANK: begin
              // the latency monitor reads the flipped bank too, and the layer aborts
              if (verdict_latency != null) verdict_latency.aborted = 1;
              tb.inject.verdict_bank_flip(old_bank);
              text = $sformatf("verdict bank %0d -> %0d after %0d verdicts", old_bank, !old_bank,
                               skip);
            end
            UPSET_BANK_STATE: begin
              tb.inject.bank_state_flip(bank, bit_index, old_state, new_state);
              text = $sformatf("bank %0d state %0d -> %0d in tile %0d pass %0d", bank, old_state,
                               new_state, tile, pass);
            end
            UPSET_NEST_TILE: begin
              tb.inject.nest_tile_flip(bit_index, old_tile, new_tile);
              text = $sformatf("nest tile %0d -> %0d in tile %0d", old_tile, new_tile, tile);
            end
            UPSET_BANK_SECOND, UPSET_BANK_NOCLEAN: begin
              bank = -1;
              while (bank < 0) begin
                bank = waiting ? tb.inject.bank_drain_waiting() : tb.inject.bank_fed(0);
                if (bank < 0) @(negedge sys.clk);
              end
              tb.inject.bank_flag_flip(bank, kind == UPSET_BANK_NOCLEAN, old_flag, new_flag);
              text = $sformatf("bank %0d %s flag %b -> %b in tile %0d pass %0d%s", bank,
                               kind == UPSET_BANK_NOCLEAN ? "non-clean" : "second-attempt",
                               old_flag, new_flag, tile, pass,
                               waiting ? " while its drain waits" : "");
            end
            default: begin
              tb.inject.bank_origin_flip(bit_index, bank, old_tile, new_tile);
              text = $sformatf("bank %0d origin column %0d -> %0d in tile %0d pass %0d", bank,
                               old_tile, new_tile, tile, pass);
            end
          endcase
          flipped = 1;
          mnt_report::note({"command processor upset: ", text});
        end
      join_none
      wait_end_record(l, code);
      if (helper != null) helper.kill();
      helper = null;
      if (hung) fault_settle();
      $asserton(0, tb.dut.u_cmd);
      $asserton(0, tb.dut.u_acc);
      $asserton(0, tb.dut.u_array);
      mon.upset_mode = 0;
      if (hung) return;
      if (flipped) expect_log.push_back(sched_entry(l));
      mnt_report::check(code == (flipped ? CODE_UNCORRECTABLE : CODE_OK), $sformatf(
                        "%s: %s ended %s", l.name, flipped ? text : "no upset", code_name(code)));
      record_check(l, code, expect_log, -1, prior);

      // a tile is counted as corrected only after a non-clean verdict of the model
      model_corrected = 0;
      foreach (m.history[i])
        if (m.history[i].v.kind inside {VRD_CORRECTED, VRD_ROW_CHECK, VRD_COL_CHECK})
          model_corrected++;
      mnt_report::check(fault_corrected - corrected_before <= model_corrected, $sformatf(
                        "%s: CNT_CORRECTED rose by %0d, the model has %0d non-clean verdicts",
                        l.name, fault_corrected - corrected_before, model_corrected));
      upset_outcomes[kind][code == CODE_OK]++;
      if (code != CODE_OK) hang_next();
    endtask

    task test_upset_cmd();
      int layers;
      hang_start();
      set_irq_enable(4'hf);
      layers = n == 8 ? 3 : 1;
      void'($value$plusargs("UPSET_LAYERS=%d", layers));
      for (int kind = 0; kind < UPSET_KINDS; kind++)
        for (int i = 0; i < layers; i++) upset_one(kind, i);
      mnt_report::note("command processor upsets: kind, uncorrectable, ok");
      for (int kind = 0; kind < UPSET_KINDS; kind++)
        mnt_report::note($sformatf(
                         "  %-14s %4d %4d",
                         upset_kind_name(
                             kind
                         ),
                         upset_outcomes[kind][0],
                         upset_outcomes[kind][1]
                         ));
      end_checks();
    endtask

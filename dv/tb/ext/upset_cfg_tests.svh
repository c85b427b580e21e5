    localparam int CFG_FIELDS = 31;
    localparam int CFG_FIELD_LAYER_ID = 30;

    int cfg_flips[CFG_FIELDS];

    function string cfg_field_name(int field);
      string names[CFG_FIELDS] = '{
          "LAYER", "R", "STRIDE2", "PAD_TOP", "PAD_LEFT", "RELU", "RAW", "C", "K", "CG", "KG",
          "passes", "H_IN", "W_IN", "H_OUT", "W_OUT", "IN_BASE", "IN_PLANE", "IN_ROW", "WGT_BASE",
          "PARAM_BASE", "OUT_BASE", "OUT_PLANE", "OUT_ROW", "slot split", "last tile",
          "last tile pixels", "tile step rows", "tile step columns", "parity", "layer id"
      };
      return names[field];
    endfunction

    // two k-groups of several tiles, so that a flip in k-group 0 still has loads, tiles and
    // writes of the layer ahead of it
    function mnt_layer cfg_layer();
      if (n == 8) return hang_make(n + 3, 2 * n, 3, 1, 1, rng.range(14, 20), rng.range(14, 20),
                                   rng.percent(30));
      return hang_make(n + 8, 2 * n, 3, 1, 1, 20, 20, rng.percent(30));
    endfunction

    // One bit of one configuration field flipped while a tile of k-group 0 is being fed. The
    // parity check must end the layer UNCORRECTABLE with its record check entry alone, fault_o
    // and no wrong byte.
    task upset_cfg_one(int field);
      mnt_layer l;
      mnt_free_model m;
      bit [127:0] expect_log[$];
      bit [3:0] code;
      int prior, tile, pass, bit_index, width;
      bit flipped;
      string text;
      logic [63:0] old, now;
      process helper;
      l = cfg_layer();
      m = hang_model(l);
      m.free = 1;
      for (int d = 0; d < 8; d++) m.drain_any.push_back(-1);
      tile = fault_rng.below(m.tiles);
      pass = fault_rng.below(m.passes);
      width = tb.inject.cfg_width(field);
      bit_index = fault_rng.below(width);
      prior = fault_inj.retry_jobs;
      flipped = 0;
      text = "";
      fault_push(l);
      fork
        begin
          helper = process::self();
          hang_wait_pass(tile, pass);
          repeat (fault_rng.below(m.tile_count(tile))) @(negedge sys.clk);
          if (tb.inject.cfg_live()) begin
            // the command processor's checker asserts that the configuration holds still
            $assertoff(0, tb.dut.u_cmd);
            mon.upset_mode = 1;
            tb.inject.cfg_flip(field, bit_index, old, now, width, flipped);
            text = $sformatf("%s bit %0d, %h -> %h in tile %0d pass %0d", cfg_field_name(field),
                             bit_index, old, now, tile, pass);
            mnt_report::note({"configuration upset: ", text});
          end
        end
      join_none
      wait_end_record(l, code);
      if (helper != null) helper.kill();
      helper = null;
      if (hung) fault_settle();
      $asserton(0, tb.dut.u_cmd);
      mon.upset_mode = 0;
      if (hung) return;
      mnt_report::check(flipped, $sformatf("%s: %s was not flipped while the layer ran", l.name,
                                           cfg_field_name(field)));
      if (flipped) begin
        cfg_flips[field]++;
        expect_log.push_back(sched_entry(l));
      end
      mnt_report::check(code == (flipped ? CODE_UNCORRECTABLE : CODE_OK), $sformatf(
                        "%s: %s ended %s", l.name, flipped ? text : "no upset", code_name(code)));
      record_check(l, code, expect_log, -1, prior);
      if (code != CODE_OK) hang_next();
    endtask

    // the reported layer number is flipped in a test of its own, because LAYER_STATUS and the
    // error log then name the flipped layer
    task test_upset_cfg(string name);
      int layers, first, last;
      hang_start();
      set_irq_enable(4'hf);
      layers = 1;
      void'($value$plusargs("UPSET_LAYERS=%d", layers));
      first = name == "upset_cfg_layer" ? CFG_FIELD_LAYER_ID : 0;
      last = name == "upset_cfg_layer" ? CFG_FIELD_LAYER_ID : CFG_FIELD_LAYER_ID - 1;
      for (int field = first; field <= last; field++)
        for (int i = 0; i < layers; i++) upset_cfg_one(field);
      mnt_report::note("configuration upsets: field, flipped");
      for (int field = first; field <= last; field++)
        mnt_report::note($sformatf("  %-18s %4d", cfg_field_name(field), cfg_flips[field]));
      end_checks();
    endtask

    // The enable of the configuration check flipped while a tile of k-group 0 is fed. The flip
    // itself must end the layer as a record check, or the check must stay on, which a flip of a
    // configuration field some cycles later in the same layer shows. Either way the layer ends
    // UNCORRECTABLE with fault_o and the record check's entry alone.
    localparam int LIVE_ENABLE = 0;
    localparam int LIVE_FIELD = 1;
    localparam int LIVE_IDLE = 2;

    int live_outcomes[3];

    function string live_outcome_name(int outcome);
      case (outcome)
        LIVE_ENABLE: return "enable flip ended the layer";
        LIVE_FIELD: return "later field flip ended the layer";
        default: return "enable flipped between layers";
      endcase
    endfunction

    task upset_cfg_live_one();
      mnt_layer l;
      mnt_free_model m;
      bit [127:0] expect_log[$];
      bit [3:0] code;
      int prior, tile, pass, field, bit_index, width, gap;
      bit flipped, field_flipped, aborted;
      longint live_at, field_at;
      logic live_old, live_now;
      logic [63:0] old, now;
      string text;
      process helper;
      l = cfg_layer();
      m = hang_model(l);
      m.free = 1;
      for (int d = 0; d < 8; d++) m.drain_any.push_back(-1);
      tile = fault_rng.below(m.tiles);
      pass = fault_rng.below(m.passes);
      field = fault_rng.below(CFG_FIELD_LAYER_ID);
      width = tb.inject.cfg_width(field);
      bit_index = fault_rng.below(width);
      gap = fault_rng.range(20, 400);
      prior = fault_inj.retry_jobs;
      flipped = 0;
      field_flipped = 0;
      aborted = 0;
      live_at = -1;
      field_at = -1;
      text = "";
      fault_push(l);
      fork
        begin
          helper = process::self();
          hang_wait_pass(tile, pass);
          repeat (fault_rng.below(m.tile_count(tile))) @(negedge sys.clk);
          if (tb.inject.cfg_live()) begin
            $assertoff(0, tb.dut.u_cmd);
            mon.upset_mode = 1;
            live_at = progress.cycle;
            tb.inject.cfg_live_flip(live_old, live_now);
            flipped = 1;
            text = $sformatf("enable %b -> %b in tile %0d pass %0d at cycle %0d", live_old,
                             live_now, tile, pass, live_at);
            mnt_report::note({"configuration enable upset: ", text});

            // a field flip once the layer aborts would not be checked, and need not be
            repeat (gap) @(negedge sys.clk);
            aborted = progress.abort_at >= 0;
            if (!aborted) begin
              field_at = progress.cycle;
              tb.inject.cfg_flip(field, bit_index, old, now, width, field_flipped);
              text = $sformatf("%s, then %s bit %0d, %h -> %h at cycle %0d", text,
                               cfg_field_name(field), bit_index, old, now, field_at);
              mnt_report::note($sformatf("configuration upset: %s bit %0d, %h -> %h at cycle %0d",
                                         cfg_field_name(field), bit_index, old, now, field_at));
            end
          end
        end
      join_none
      wait_end_record(l, code);
      if (helper != null) helper.kill();
      helper = null;
      if (hung) fault_settle();
      $asserton(0, tb.dut.u_cmd);
      mon.upset_mode = 0;
      if (hung) return;
      mnt_report::check(flipped, $sformatf("%s: the enable was not flipped while the layer ran",
                                           l.name));
      // the outcome is taken from the cycle of the abort, because the layer may end before the
      // field flip was due
      aborted = flipped && progress.abort_at >= live_at &&
          (field_at < 0 || progress.abort_at < field_at);
      if (flipped) begin
        mnt_report::check(aborted || field_flipped, $sformatf(
                          "%s: the layer ended neither on the enable flip nor before the field flip",
                          l.name));
        if (aborted)
          mnt_report::note($sformatf("%s: clean abort %0d cycles after the enable flip", l.name,
                                     progress.abort_at - live_at));
        else if (progress.abort_at >= 0)
          mnt_report::note($sformatf("%s: clean abort %0d cycles after the field flip", l.name,
                                     progress.abort_at - field_at));
        live_outcomes[aborted ? LIVE_ENABLE : LIVE_FIELD]++;
        expect_log.push_back(sched_entry(l));
      end
      mnt_report::check(code == (flipped ? CODE_UNCORRECTABLE : CODE_OK), $sformatf(
                        "%s: %s ended %s", l.name, flipped ? text : "no upset", code_name(code)));
      record_check(l, code, expect_log, -1, prior);
      if (code != CODE_OK) hang_next();
    endtask

    // the enable flipped while no layer runs, which must neither log nor raise fault_o, and the
    // next layer must end OK
    task upset_cfg_live_idle();
      bit [31:0] st;
      logic live_old, live_now;
      cycles(20);
      mnt_report::check(!tb.inject.cfg_live(), "the configuration check is live between layers");
      $assertoff(0, tb.dut.u_cmd);
      tb.inject.cfg_live_flip(live_old, live_now);
      mnt_report::note($sformatf("configuration enable upset between layers: %b -> %b", live_old,
                                 live_now));
      cycles(200);
      rd(REG_STATUS, st);
      mnt_report::check(!st[STATUS_FAULT] && !st[STATUS_HALTED] && probe.fault === 1'b0, $sformatf(
                        "STATUS %h, fault_o %b after the enable flip between layers", st, probe.fault));
      expect_reg(REG_LOG_STATUS, 0, "LOG_STATUS after the enable flip between layers");
      live_outcomes[LIVE_IDLE]++;

      // the checker of the command processor holds the two copies equal, and the next layer start
      // writes both
      hang_next();
      $asserton(0, tb.dut.u_cmd);
    endtask

    task test_upset_cfg_live();
      int layers;
      hang_start();
      set_irq_enable(4'hf);
      layers = n == 8 ? 6 : 3;
      void'($value$plusargs("UPSET_LAYERS=%d", layers));
      for (int i = 0; i < layers; i++) upset_cfg_live_one();
      upset_cfg_live_idle();
      mnt_report::note("configuration enable upsets: outcome, layers");
      for (int outcome = 0; outcome < 3; outcome++)
        mnt_report::note($sformatf("  %-36s %4d", live_outcome_name(outcome), live_outcomes[outcome]));
      end_checks();
    endtask

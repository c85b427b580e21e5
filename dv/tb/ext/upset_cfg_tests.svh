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

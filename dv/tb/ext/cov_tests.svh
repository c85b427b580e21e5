    int cov_aborted_verdicts;

    function mnt_layer cov_shaped(int c, int k, int r, int s, int pad_top, int pad_left, int h,
                                  int w, bit raw, bit relu);
      mnt_layer_cfg cfg;
      cfg = new_cfg();
      cfg.set_conv(c, k, r, s, 0, h, w);
      cfg.pad_top  = pad_top;
      cfg.pad_left = pad_left;
      cfg.derive_out();
      cfg.raw  = raw;
      cfg.relu = relu;
      place(cfg);
      return commit(cfg, 0, 2);
    endfunction

    // 7x7 at stride 2 and every padding value on each side
    task test_cov_shapes();
      mnt_layer layers[$];
      set_irq_enable(4'h3);
      layers.push_back(cov_shaped(n - 1, n + 3, 7, 2, 5, 6, 13, 10, 0, 1));
      layers.push_back(cov_shaped(n, n, 7, 1, 6, 5, 9, 9, 1, 0));
      layers.push_back(cov_shaped(n + 5, 2 * n, 5, 2, 2, 4, 12, 11, 0, 0));
      layers.push_back(cov_shaped(2 * n, n - 2, 5, 1, 3, 2, 8, 14, 0, 1));
      layers.push_back(cov_shaped(n + 1, n + 1, 3, 2, 1, 0, 9, 16, 0, 0));
      layers.push_back(cov_shaped(n - 3, 1, 7, 2, 4, 1, 15, 8, 1, 1));
      foreach (layers[i]) begin
        mnt_report::check(layers[i].valid, {"shaped layer is legal: ", layers[i].cfg.str()});
        mnt_report::note(layers[i].cfg.str());
        push(layers[i]);
      end
      foreach (layers[i]) finish_layer(layers[i], CODE_OK);
      end_checks();
    endtask

    task cov_count_aborted_verdicts();
      forever begin
        @(posedge sys.clk);
        if (probe.vrd_valid === 1'b1 && probe.vrd_ready === 1'b1 && probe.cmd_abort === 1'b1)
          cov_aborted_verdicts++;
      end
    endtask

    // copy of a placed layer 1 MiB further per index, with the same offsets in every 4 KiB page,
    // so that its bursts and therefore its timing repeat exactly
    function mnt_layer cov_twin(mnt_layer_cfg t, int index);
      mnt_layer_cfg cfg;
      bit [31:0] shift;
      shift = 32'h4000_0000 + 32'(index) * 32'h0010_0000;
      cfg = new_cfg();
      cfg.set_conv(t.c, t.k, t.r(), t.s(), 0, t.h_in, t.w_in);
      cfg.pad_top = t.pad_top;
      cfg.pad_left = t.pad_left;
      cfg.h_out = t.h_out;
      cfg.w_out = t.w_out;
      cfg.in_plane = t.in_plane;
      cfg.in_row = t.in_row;
      cfg.out_plane = t.out_plane;
      cfg.out_row = t.out_row;
      cfg.desc_addr = t.desc_addr + shift;
      cfg.in_base = t.in_base + shift;
      cfg.wgt_base = t.wgt_base + shift;
      cfg.param_base = t.param_base + shift;
      cfg.out_base = t.out_base + shift;
      cfg.layer_id = new_id();
      return commit(cfg);
    endfunction

    // ABORT swept across the first verdict of a layer, so that some verdicts arrive under the
    // clean abort and free their bank. A clean layer follows every abort.
    task test_cov_abort_verdict();
      mnt_layer_cfg shape;
      mnt_layer l;
      longint t0, first;
      int h, index;
      h = n == 8 ? 12 : 20;
      set_irq_enable(4'h3);
      cov_aborted_verdicts = 0;
      fork
        cov_count_aborted_verdicts();
      join_none
      shape = new_cfg();
      shape.set_conv(n + 1, n - 1, 3, 1, 1, h, h);
      place(shape);

      // cycles from the descriptor read to the first verdict, without abort
      l = cov_twin(shape, 0);
      push(l);
      wait_started(l);
      t0 = cycle;
      first = -1;
      while (first < 0 && cycle - t0 < 100000) begin
        @(posedge sys.clk);
        if (probe.vrd_valid === 1'b1 && probe.vrd_ready === 1'b1) first = cycle - t0;
      end
      finish_layer(l, CODE_OK);
      mnt_report::check(first > 0, "no verdict in the layer without abort");
      mnt_report::note($sformatf("first verdict %0d cycles after the descriptor read", first));

      index = 1;
      for (int delay = int'(first) - 16; first > 0 && delay <= first + 2; delay++) begin
        l = cov_twin(shape, index++);
        push(l);
        wait_started(l);
        cycles(delay);
        wr(REG_CTRL, 32'h1 << CTRL_ABORT);
        finish_layer(l, CODE_ABORTED);
        if (hung) begin
          recover();
          continue;
        end
        wr(REG_CTRL, 32'h1 << CTRL_RESUME);
        l = cov_twin(shape, index++);
        push(l);
        finish_layer(l, CODE_OK);
      end
      mnt_report::check(cov_aborted_verdicts > 0, "no verdict arrived during a clean abort");
      mnt_report::note($sformatf("%0d verdicts during a clean abort", cov_aborted_verdicts));
      end_checks();
    endtask

    int cov_bready_low;

    task cov_count_bready_low();
      forever begin
        @(posedge sys.clk);
        if (axi_vif.bvalid === 1'b1 && axi_vif.bready === 1'b0 && sys.rst_n === 1'b1)
          cov_bready_low++;
      end
    endtask

    // read and write error responses at once. A write error waits while read errors are
    // reported, and BREADY falls when a second response arrives behind it. The read errors
    // start at another input row and the write responses take another latency in every layer,
    // until one layer has shown BREADY low. The rows suit N = 8, where tile 0 is written while
    // rows 6 to 9 are read.
    task test_cov_error_collision();
      mnt_layer l;
      mnt_layer g;
      mnt_model m;
      mnt_err_range reads;
      mnt_err_range writes;
      int h, row, waited;
      if (n != 8) begin
        mnt_report::error("cov_error_collision is defined for N = 8 only");
        return;
      end
      h = 40;
      set_irq_enable(4'h3);
      axi.timing = new();
      axi.timing.rlat_min = 2;
      axi.timing.rlat_max = 6;
      cov_bready_low = 0;
      fork
        cov_count_bready_low();
      join_none

      for (int attempt = 0; attempt < 80 && cov_bready_low == 0; attempt++) begin
        row = 4 + attempt % 8;
        axi.timing.blat_min = 10 + 10 * (attempt / 8 % 5);
        axi.timing.blat_max = axi.timing.blat_min + 40;
        l = make(n, n, 1, 1, 0, h, h);
        m = l.model;
        l.name = $sformatf("%s (read errors from input row %0d, write errors, %s)", l.name, row,
                           axi.timing.str());
        reads = new(m.in_addr(0, row, 0), m.in_addr(0, h - 1, h - 1) + n, 0, RESP_SLVERR);
        writes = new(l.cfg.out_base, l.cfg.out_base + l.cfg.out_extent(), 1, RESP_DECERR);
        axi.err_ranges.push_back(reads);
        axi.err_ranges.push_back(writes);
        push(l);
        waited = 0;
        while (!l.err_seen && waited < 200000) begin
          @(posedge sys.clk);
          waited++;
        end
        mnt_report::check(l.err_seen, {l.name, ": no error response"});
        finish_layer(l, l.err_code);
        axi.err_ranges.delete();
        if (hung) begin
          recover();
          continue;
        end
        wr(REG_CTRL, 32'h1 << CTRL_RESUME);
        g = make(n, n, 1, 1, 0, 4, 4);
        push(g);
        finish_layer(g, CODE_OK);
      end
      mnt_report::check(cov_bready_low > 0, "BREADY never fell with a write error waiting");
      mnt_report::note($sformatf("%0d cycles of BVALID with BREADY low", cov_bready_low));
      end_checks();
    endtask

    // one corrected value in each of 20 tiles fills the error log and drops the last entries
    task test_cov_log_overflow();
      mnt_layer l;
      mnt_fault_model m;
      mnt_fault_record rec;
      bit [31:0] lstat, v, e0, e1, e2, e3;
      bit [31:0] entry[4];
      bit [127:0] expect_log[$];
      bit seen;
      int corrected;
      if (n != 8) begin
        mnt_report::error("cov_log_overflow is defined for N = 8 only");
        return;
      end
      fault_start();
      set_irq_enable(4'h1 << IRQ_LOG_OVERFLOW);
      l = fault_make(n, n, 1, 1, 0, 32, 40);
      void'($cast(m, l.model));
      for (int t = 0; t < m.tiles; t++)
        fault_add(fault_new(l, SITE_ACC_SUM, 0, t, 0, fault_rng.below(m.tile_count(t)), 0,
                            fault_rng.below(n), FK_FLIP));
      push(l);
      wait_end(l, lstat, seen);
      if (!seen) return;

      // the oldest 16 entries are kept and the rest counted as dropped
      corrected = 0;
      foreach (m.history[i]) begin
        rec = m.history[i];
        if (rec.v.kind inside {VRD_CORRECTED, VRD_ROW_CHECK, VRD_COL_CHECK}) corrected++;
        if (rec.v.kind != VRD_CLEAN || rec.attempt > 0 || rec.drain) begin
          m.log_entry(rec.v, rec.tile / m.tiles, rec.tile % m.tiles, rec.attempt > 0, entry);
          expect_log.push_back({entry[3], entry[2], entry[1], entry[0]});
        end
      end
      mnt_report::check(lstat[LSTAT_CODE_LSB+:LSTAT_CODE_W] == CODE_OK && corrected == m.tiles &&
                        expect_log.size() == m.tiles, $sformatf(
                        "%s: code %s, %0d corrected tiles and %0d log entries predicted", l.name,
                        code_name(lstat[3:0]), corrected, expect_log.size()));
      mnt_report::note($sformatf("%s ended %s with %0d log entries predicted", l.name,
                                 code_name(lstat[3:0]), expect_log.size()));
      expect_reg(REG_LOG_STATUS, LOG_DEPTH, {l.name, ": LOG_STATUS"});
      expect_reg(REG_CNT_LOG_DROPPED, expect_log.size() - LOG_DEPTH, {l.name, ": CNT_LOG_DROPPED"});
      expect_reg(REG_CNT_CORRECTED, corrected, {l.name, ": CNT_CORRECTED"});
      expect_reg(REG_IRQ_STATUS, 32'hd, {l.name, ": IRQ_STATUS"});
      irq_level(1, "LOG_OVERFLOW pending and enabled");
      for (int i = 0; i < LOG_DEPTH; i++) begin
        rd(REG_LOG_ENTRY0, e0);
        rd(REG_LOG_ENTRY1, e1);
        rd(REG_LOG_ENTRY2, e2);
        rd(REG_LOG_ENTRY3, e3);
        mnt_report::check({e3, e2, e1, e0} == expect_log[i], $sformatf(
                          "%s: log entry %0d is %h, expected %h", l.name, i, {e3, e2, e1, e0},
                          expect_log[i]));
        wr(REG_LOG_POP, 32'h1);
      end
      expect_reg(REG_LOG_STATUS, 0, {l.name, ": LOG_STATUS after 16 pops"});
      wr(REG_IRQ_STATUS, 32'h1 << IRQ_LOG_OVERFLOW);
      irq_level(0, "after W1C of LOG_OVERFLOW");
      wr(REG_IRQ_STATUS, 32'hf);
      sb.check_image(l, 1);
      mnt_report::check(l.errors == 0, $sformatf(
                        "%s: %0d errors on the bus or at the verdict port", l.name, l.errors));
      ok_layers++;
      end_checks();
    endtask

    // inputs mostly -128, weights mostly -128 or 127 by output channel, so that most products are
    // +-2^14 and every accumulator is near its largest magnitude
    function void wrap_fill(mnt_model m);
      bit [7:0] w;
      for (int c = 0; c < m.cfg.c; c++)
      for (int y = 0; y < m.cfg.h_in; y++)
      for (int x = 0; x < m.cfg.w_in; x++)
      mem.wr8(m.in_addr(c, y, x), rng.percent(15) ? 8'h7f : 8'h80);
      for (int ky = 0; ky < m.r; ky++)
      for (int kx = 0; kx < m.r; kx++)
      for (int c = 0; c < m.cg * n; c++)
      for (int k = 0; k < m.kg * n; k++) begin
        w = k % 3 == 1 ? 8'h7f : 8'h80;
        if (rng.percent(8)) w = rng.byte8();
        mem.wr8(m.wgt_addr(ky, kx, c, k), w);
      end

      // a bias just inside the INT32 range, towards the sign of the channel's sums
      for (int k = 0; k < m.kg * n; k++) begin
        mem.wr32(m.bias_addr(k), k % 3 == 1 ? 32'h8010_0000 + k : 32'h7ff0_0000 - k);
        mem.wr32(m.mult_addr(k), 1);
        mem.wr8(m.shift_addr(k), 8'd24);
      end
    endfunction

    function mnt_layer wrap_layer(bit raw, bit with_faults);
      mnt_layer_cfg cfg;
      mnt_layer l;
      mnt_fault_model fm;
      cfg = new_cfg();
      cfg.set_conv(7 * n, n, 3, 1, 1, 16, n == 8 ? 16 : 32);
      cfg.raw = raw;
      place(cfg);
      l = new(cfg);
      cfg.pack(l.desc, rng);
      l.valid = desc_valid(l.desc, n, sp_words);
      mnt_report::check(l.valid, {"wraparound layer is legal: ", cfg.str()});
      for (int i = 0; i < DESC_WORDS; i++) mem.wr32(cfg.desc_addr + 4 * i, l.desc[i]);
      if (with_faults) begin
        fm = new(cfg);
        fm.period = period;
        fm.sum_w = fault_inj.sum_w;
        fm.ck_sum_w = fault_inj.ck_sum_w;
        l.model = fm;
      end else l.model = new(cfg);
      wrap_fill(l.model);
      l.model.build(mem);
      sb.register(l);
      mnt_report::note(cfg.str());
      return l;
    endfunction

    // sums of the layer in 64 bits: tile row sums and biased accumulators outside INT32, and
    // the largest accumulator and checksum-lane value
    function void wrap_count(mnt_layer l, output int rows, output int biased);
      mnt_model m;
      longint sum, top_acc, top_col, a;
      m = l.model;
      rows = 0;
      biased = 0;
      top_acc = 0;
      top_col = 0;
      for (int t = 0; t < m.tiles; t++)
      for (int k = 0; k < l.cfg.k; k++) begin
        sum = 0;
        for (int p = 0; p < m.tile_count(t); p++) sum += m.acc[k*m.npix+t*m.tile_pix+p];
        if (sum > 64'sh7fff_ffff || sum < -64'sh8000_0000) rows++;
      end
      for (int p = 0; p < m.npix; p++) begin
        sum = 0;
        for (int k = 0; k < l.cfg.k; k++) begin
          a = m.acc[k*m.npix+p];
          sum += a;
          if (a > top_acc || -a > top_acc) top_acc = a < 0 ? -a : a;
          a += longint'(m.bias[k]);
          if (a > 64'sh7fff_ffff || a < -64'sh8000_0000) biased++;
        end
        if (sum > top_col || -sum > top_col) top_col = sum < 0 ? -sum : sum;
      end
      mnt_report::note($sformatf(
                       "%s: %0d tile row sums and %0d biased accumulators pass the INT32 range; largest accumulator %0d, largest checksum-lane value %0d",
                       l.name, rows, biased, top_acc, top_col));
      mnt_report::check(top_acc <= 64'sh7fff_ffff && top_col <= 64'sh7fff_ffff, $sformatf(
                        "%s: an accumulator or checksum-lane value passes the INT32 range", l.name));
    endfunction

    // tile row sums past 2^31 (N = 32 only), a bias addition past 2^31, and a corrupted
    // accumulator whose wrong value passes 2^31 and is corrected
    task test_wrap();
      mnt_layer l;
      mnt_fault_model m;
      mnt_fault f;
      bit [3:0] code;
      int rows, biased, lane;
      set_irq_enable(4'h3);
      mon.full_syndromes = 1;

      l = wrap_layer(1, 0);
      wrap_count(l, rows, biased);
      if (n == 32) mnt_report::check(rows > 0, $sformatf("%s: no tile row sum passes 2^31", l.name));
      push(l);
      finish_layer(l, CODE_OK);

      l = wrap_layer(0, 0);
      wrap_count(l, rows, biased);
      mnt_report::check(biased > 0, $sformatf("%s: no biased accumulator passes 2^31", l.name));
      push(l);
      finish_layer(l, CODE_OK);
      mon.full_syndromes = 0;

      // lane 0 holds a large positive sum, so the added value takes it past 2^31
      fault_start();
      set_irq_enable(4'hf);
      l = wrap_layer(1, 1);
      m = fault_model(l);
      lane = 0;
      f = fault_new(l, SITE_ACC_SUM, 0, 0, m.passes - 1, 2 * n + 3, 0, lane, FK_ADD);
      f.add_value = 32'h7ff0_0000;
      fault_add(f);
      fault_run(l, code);
      fault_done(f);
      mnt_report::check(
          longint'(m.acc[lane*m.npix+2*n+3]) + 64'sh7ff0_0000 > 64'sh7fff_ffff, $sformatf(
          "%s: the corrupted accumulator stays inside INT32", l.name));
      fault_expect(l, 0, '{VRD_CORRECTED}, "wrapped accumulator");
      mnt_report::check(code == CODE_OK, "wrapped accumulator: layer must end OK");
      end_checks();
    endtask

    // stride 2 with padding and an output width that puts tile starts inside output rows
    task test_edge_s2();
      mnt_layer layers[$];
      mnt_layer l;
      int mid, first;
      set_irq_enable(4'h3);
      layers.push_back(make(n + 3, n - 3, 3, 2, 1, n == 8 ? 27 : 45, n == 8 ? 27 : 45));
      layers.push_back(make(n, n + 1, 5, 2, 2, n == 8 ? 23 : 35, n == 8 ? 23 : 35, 1));
      layers.push_back(make(5, n, 7, 2, 3, n == 8 ? 25 : 37, n == 8 ? 25 : 37, 0, 1));
      foreach (layers[i]) begin
        l = layers[i];
        mnt_report::check(l.valid, {"stride-2 layer is legal: ", l.cfg.str()});
        mid = 0;
        for (int t = 1; t < l.cfg.tiles(); t++) begin
          first = t * 8 * n;
          if (first % l.cfg.w_out != 0) mid++;
        end
        mnt_report::check(mid > 0, $sformatf("%s: no tile starts inside an output row", l.name));
        mnt_report::note($sformatf("%s: %0d of %0d tiles start inside an output row", l.cfg.str(),
                                   mid, l.cfg.tiles()));
        push(l);
      end
      foreach (layers[i]) finish_layer(layers[i], CODE_OK);
      end_checks();
    endtask

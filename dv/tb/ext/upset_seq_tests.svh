    // upsets of the array's second pass-sequence copy and of the sideband between the head check
    // and the check point
    int seq_flips;
    int seq_missed;
    int mid_flips;
    int mid_missed;

    // passes enough for a middle pass, and long enough that the next tile is issued meanwhile
    function mnt_layer seq_layer(int index);
      if (index % 2 == 0)
        return n == 8 ? fault_make(n + 3, 2 * n, 3, 1, 1, 10, 10, rng.percent(30)) :
            fault_make(n + 8, n + 4, 3, 1, 1, 20, 20, rng.percent(30));
      return n == 8 ? fault_make(n, n + 3, 3, 1, 1, 12, 12, rng.percent(30)) :
          fault_make(n, n, 3, 1, 1, 24, 24, rng.percent(30));
    endfunction

    // One bit of the second copy's count of passes left flipped in a middle pass of a tile's
    // first attempt. That tile alone must get a CHECKER verdict with the sideband bit and be
    // written by a clean retry.
    task upset_seq_one(int index);
      mnt_layer l;
      mnt_fault_model m;
      mnt_fault_effect e;
      bit [3:0] code;
      int tile, pass, delay, bit_index, prior;
      longint at;
      bit flipped;
      logic [15:0] old, now;
      string text;
      process helper;
      l = seq_layer(index);
      m = fault_model(l);
      tile = fault_rng.below(m.kg * m.tiles);
      pass = fault_rng.range(1, m.passes - 2);
      delay = fault_rng.below(m.tile_count(tile % m.tiles));
      bit_index = fault_rng.below(7);
      prior = fault_inj.retry_jobs;
      flipped = 0;
      text = "";
      fault_push(l);
      fork
        begin
          helper = process::self();
          hang_wait_pass(tile, pass);
          repeat (delay) @(negedge sys.clk);

          // the array's checkers compare the two copies as well
          tb.inject.array_checks(0);
          at = progress.cycle;
          tb.inject.seq2_count_flip(bit_index, old, now, flipped);
          if (flipped) begin
            e = m.effect(tile, 0);
            e.bits |= CHK_SIDEBAND;
            text = $sformatf(
                "second sequence count bit %0d, %0d -> %0d, tile %0d pass %0d, cycle %0d, %0d after the pass start",
                bit_index,
                old,
                now,
                tile,
                pass,
                at,
                delay
            );
            mnt_report::note({"sequence upset: ", text});
          end
        end
      join_none
      fault_end(l, code, prior);
      if (helper != null) helper.kill();
      helper = null;
      tb.inject.array_checks(1);
      if (hung) begin
        fault_settle();
        return;
      end
      if (!flipped) begin
        seq_missed++;
        mnt_report::note($sformatf("%s: the second sequence count of tile %0d was not flipped",
                                   l.name, tile));
        return;
      end
      seq_flips++;
      fault_expect(l, tile, '{VRD_CHECKER, VRD_CLEAN}, "second sequence count");
      mnt_report::check(code == CODE_OK, $sformatf("%s: %s ended %s", l.name, text, code_name(code)
                        ));
    endtask

    task test_upset_seq();
      int layers;
      hang_start();
      set_irq_enable(4'hf);
      layers = n == 8 ? 10 : 4;
      void'($value$plusargs("UPSET_LAYERS=%d", layers));
      for (int i = 0; i < layers; i++) upset_seq_one(i);
      mnt_report::note($sformatf("second sequence count upsets: %0d flipped, %0d not flipped",
                                 seq_flips, seq_missed));
      mnt_report::check(seq_flips == layers, $sformatf(
                        "%0d of %0d layers flipped the second sequence count", seq_flips, layers));
      end_checks();
    endtask

    // drain jobs and drain reads per bank, for the sideband upset below
    mnt_layer mid_layer;
    int mid_drain_tile[2];
    int mid_drain_read[2];

    task mid_watch();
      int bank, pixel;
      forever begin
        @(negedge sys.clk);
        if (tb.dut.cmd_out_drain_valid === 1'b1 && tb.dut.out_cmd_drain_ready === 1'b1 &&
            mid_layer != null) begin
          bank = int'(tb.dut.cmd_out_drain_bank);
          pixel = int'(tb.dut.cmd_out_drain_oy) * mid_layer.cfg.w_out +
              int'(tb.dut.cmd_out_drain_ox);
          mid_drain_tile[bank] = mid_layer.model.tile_index(int'(tb.dut.cmd_out_drain_kgroup),
                                                            pixel / mid_layer.model.tile_pix);
          mid_drain_read[bank] = -1;
        end
        if (tb.dut.out_acc_rd_en === 1'b1)
          mid_drain_read[int'(tb.dut.out_acc_rd_bank)] = int'(tb.dut.out_acc_rd_pixel);
      end
    endtask

    // tiles of two and nine passes, INT8 and RAW, so that one tile is fed while the one before is
    // drained
    function mnt_layer mid_make(int index);
      case (index % 3)
        0: return fault_make(2 * n, n, 1, 1, 0, n == 8 ? 16 : 32, n == 8 ? 16 : 32, 1);
        1: return fault_make(n, n + 2, 3, 1, 1, n == 8 ? 16 : 32, n == 8 ? 12 : 24, 0);
        default: return fault_make(2 * n, n, 1, 1, 0, n == 8 ? 16 : 24, n == 8 ? 20 : 32, 0);
      endcase
    endfunction

    // The bank bit of a pixel of a tile's first attempt flipped between the head check and the
    // check point, while the other bank is drained and its drain has not yet read the pixels that
    // the flipped bank would name. The tile must get a CHECKER verdict with the sideband bit and a
    // clean retry, and the drained tile must be written without a drain re-check failure.
    task upset_mid_one(int index);
      mnt_layer l;
      mnt_fault_model m;
      mnt_fault_effect e;
      bit [3:0] code;
      int tile, bank, pixels, drained, read, prior, start;
      longint at;
      bit flipped;
      string text;
      process helper;
      l = mid_make(index);
      m = fault_model(l);
      mid_layer = l;
      mid_drain_tile = '{0, 0};
      mid_drain_read = '{-1, -1};
      prior = fault_inj.retry_jobs;
      flipped = 0;
      drained = -1;
      text = "";
      fault_push(l);
      fork
        begin
          helper = process::self();
          while (!flipped) begin
            @(progress.pass_started);
            if (progress.pass_retry) continue;
            tile = progress.pass_tile;
            bank = progress.pass_bank;
            pixels = progress.pass_pixels;

            // every stage from the head to the check point holds a pixel of this pass from
            // cycle T0 + 2N + 2 on, and the checksum word of the flipped pixel is written within
            // about N + 16 cycles, in which the drain reads no more than N + 16 pixels
            start = 2 * n + 2;
            repeat (start) @(negedge sys.clk);
            for (int c = start; c < pixels + n && !flipped; c++) begin
              read = mid_drain_read[1-bank];
              if (tb.inject.acc_bank_draining(1 - bank) && tb.inject.side_mid_bank() == bank &&
                  read + n + 16 < c - 2 * n - 2 &&
                  c - n - 2 < m.tile_count(mid_drain_tile[1-bank] % m.tiles)) begin
                tb.inject.array_checks(0);
                at = progress.cycle;
                tb.inject.side_bank_mid_flip(flipped);
                if (flipped) begin
                  drained = mid_drain_tile[1-bank];
                  e = m.effect(tile, 0);
                  e.bits |= CHK_SIDEBAND;
                  text = $sformatf(
                      "bank bit between head and check point, tile %0d bank %0d, cycle %0d, %0d after the pass start, tile %0d drained in bank %0d up to pixel %0d",
                      tile,
                      bank,
                      at,
                      c,
                      drained,
                      1 - bank,
                      read
                  );
                  mnt_report::note({"sideband upset: ", text});
                end
              end
              if (!flipped) @(negedge sys.clk);
            end
          end
        end
      join_none
      fault_end(l, code, prior);
      if (helper != null) helper.kill();
      helper = null;
      tb.inject.array_checks(1);
      mid_layer = null;
      if (hung) begin
        fault_settle();
        return;
      end
      if (!flipped) begin
        mid_missed++;
        mnt_report::note($sformatf("%s: no pixel was flipped while the other bank drained", l.name));
        return;
      end
      mid_flips++;
      fault_expect(l, tile, '{VRD_CHECKER, VRD_CLEAN}, "bank bit between head and check point");
      fault_expect(l, drained, '{VRD_CLEAN}, "tile drained in the other bank");
      mnt_report::check(code == CODE_OK, $sformatf("%s: %s ended %s", l.name, text, code_name(code)
                        ));
    endtask

    task test_upset_mid();
      int layers;
      process watch;
      hang_start();
      set_irq_enable(4'hf);
      layers = n == 8 ? 9 : 6;
      void'($value$plusargs("UPSET_LAYERS=%d", layers));
      fork
        begin
          watch = process::self();
          mid_watch();
        end
      join_none
      for (int i = 0; i < layers; i++) upset_mid_one(i);
      if (watch != null) watch.kill();
      mnt_report::note($sformatf("sideband bank upsets during a drain: %0d flipped, %0d layers without a flip",
                                 mid_flips, mid_missed));
      mnt_report::check(mid_flips >= layers - layers / 3, $sformatf(
                        "%0d of %0d layers flipped a bank bit during a drain", mid_flips, layers));
      end_checks();
    endtask

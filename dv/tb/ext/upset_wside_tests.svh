    // Single upsets of the write side's control, one planned upset per layer, with the output
    // watch and the end checks of the output upset tests.
    localparam int WCTL_FIELDS = 7;
    localparam int WALK_PARTS = 7;

    int wctl_made[WCTL_FIELDS][2];
    int wctl_outcome[WCTL_FIELDS][2][3];
    int walk_made[WALK_PARTS];
    int walk_outcome[WALK_PARTS][4];
    int pload_made;
    int pload_outcome[3];
    int wq_made[6][2];
    int wq_outcome[6][3];

    function string wctl_name(int field);
      case (field)
        0: return "WVALID";
        1: return "WLAST";
        2: return "send count";
        3: return "AWVALID";
        4: return "AW length";
        5: return "send pointer";
        default: return "length of the burst sent";
      endcase
    endfunction

    // the register of the output walk, its field and its first bit within the field
    function string walk_name(int part);
      case (part)
        0: return "pixel index";
        1: return "pixels left";
        2: return "address";
        3: return "next row address";
        4: return "open address";
        5: return "k-group";
        default: return "k-group of the waiting job";
      endcase
    endfunction

    function int walk_field(int part);
      return part < 2 ? 0 : part < 5 ? 1 : 2;
    endfunction

    function int walk_width(int part);
      return tb.inject.out_walk_width(part);
    endfunction

    function int walk_offset(int part);
      int first, offset;
      first = part < 2 ? 0 : part < 5 ? 2 : 5;
      offset = 0;
      for (int i = first; i < part; i++) offset += walk_width(i);
      return offset;
    endfunction

    // the voted registers of the output stage's request path, then the write buffer's pointers
    function string wq_name(int field);
      case (field)
        0: return "request valid";
        1: return "request queue write pointer";
        2: return "request queue read pointer";
        3: return "beats owed";
        4: return "buffer write pointer";
        default: return "buffer read pointer";
      endcase
    endfunction

    // the output tile of the beat that the write data channel presents now, or -1
    function int wside_presented_tile(mnt_layer l);
      mnt_axi_burst b;
      bit [31:0] a;
      if (axi_vif.wvalid !== 1'b1) return -1;
      b = axi.w_target();
      if (b == null) return -1;
      a = b.addr + b.beats * n;
      if (!l.model.beat_tile.exists(a)) return -1;
      return l.model.beat_tile[a];
    endfunction

    // the log entries that the model's records call for, in order
    function void wside_expect(mnt_fault_model m, ref bit [127:0] expect_log[$], output bit [3:0] want);
      bit [31:0] entry[4];
      mnt_fault_record rec;
      want = CODE_OK;
      foreach (m.history[i]) begin
        rec = m.history[i];
        if (rec.v.kind != VRD_CLEAN || rec.attempt > 0 || rec.drain) begin
          m.log_entry(rec.v, rec.tile / m.tiles, rec.tile % m.tiles, rec.attempt > 0, entry);
          expect_log.push_back({entry[3], entry[2], entry[1], entry[0]});
        end
        if (rec.attempt > 0 && (rec.drain || rec.v.kind inside {VRD_UNCORR, VRD_CHECKER}))
          want = CODE_UNCORRECTABLE;
      end
    endfunction

    // beats of a failed tile that its retry did not write again
    function int wside_unwritten(mnt_layer l, int tile);
      int count;
      count = 0;
      foreach (l.model.beat_tile[a])
        if (l.model.beat_tile[a] == tile && l.model.beat_strb[a] != 0 &&
            (!sb.beat_last.exists(a) || sb.beat_last[a] <= l.vrd_time[tile]))
          count++;
      return count;
    endfunction

    function void wside_clear();
      sb.zero_beats.delete();
      sb.mark_armed = 0;
      sb.mark_loose = 0;
      sb.mark_beat = null;
      sb.mark_wrong = 0;
      sb.mark_stray.delete();
    endfunction

    // One copy of a voted register is flipped. With presented set, WVALID, WLAST or the send count
    // is flipped while a beat of the output is on the write data channel, and only that beat's
    // tile may fail, once. Otherwise the flip is made while WVALID is low, or for the other
    // registers while the channel they control is valid, and nothing may be reported.
    task wctl_one(int field, bit presented);
      mnt_layer l;
      mnt_fault_model m;
      bit [127:0] expect_log[$];
      bit [31:0] v;
      bit [3:0] code, want;
      bit ok;
      int tile, count, copy, bit_index, beat_tile, prior, errors_before, outcome, wait_pixel;
      longint flip_cycle;
      string what;
      process helper;
      l = out_layer(fault_rng.percent(50), 1);
      m = fault_model(l);
      tile = out_pick_tile(m);
      count = m.tile_count(tile % m.tiles);
      wait_pixel = fault_rng.range(4, count / 2);
      copy = fault_rng.below(3);
      bit_index = field inside {0, 1, 3} ? 0 : fault_rng.below(4);
      what = $sformatf("%s copy %0d bit %0d%s", wctl_name(field), copy, bit_index,
                       presented ? " under a presented beat" : "");
      wside_clear();
      axi.timing = new();
      axi.timing.awready_pct = 40;
      axi.timing.wready_pct = 30;
      ok = 0;
      beat_tile = -1;
      flip_cycle = -1;
      prior = fault_inj.retry_jobs;
      errors_before = mnt_report::failed;
      // a disagreeing copy breaks the fault-free properties of the DMA's bound checker
      tb.inject.wbuf_checks(0);
      fault_push(l);
      fork
        begin
          helper = process::self();
          while (out_watch.cur != l) @(out_watch.sampled);
          out_wait_read(tile, 0, wait_pixel);
          for (int tries = 0; tries < 20000 && !ok; tries++) begin
            if (tries > 0) @(out_watch.sampled);
            case (field)
              0, 1, 2:
              if (presented ? wside_presented_tile(l) < 0 : axi_vif.wvalid !== 1'b0) continue;
              3, 4: if (axi_vif.awvalid !== 1'b1) continue;
              default: if (axi_vif.wvalid !== 1'b1) continue;
            endcase
            beat_tile = presented ? wside_presented_tile(l) : -1;
            tb.inject.dma_wctl_flip(field, copy, bit_index, ok);
            if (!ok && bit_index > 0) begin
              bit_index = 0;
              what = $sformatf("%s copy %0d bit 0%s", wctl_name(field), copy,
                               presented ? " under a presented beat" : "");
              tb.inject.dma_wctl_flip(field, copy, bit_index, ok);
            end
            if (!ok) break;
          end
          if (ok) begin
            flip_cycle = out_watch.cycle;
            mnt_report::note($sformatf("write control upset: %s, beat of tile %0d", what,
                                       beat_tile));
          end
        end
      join_none
      wait_end_record(l, code);
      if (helper != null) helper.kill();
      helper = null;
      tb.inject.wbuf_checks(1);
      axi.timing = new();
      if (hung) begin
        fault_settle();
        wctl_outcome[field][presented][2]++;
        return;
      end
      mnt_report::check(ok, $sformatf("%s: the planned %s upset was never made", l.name, what));
      if (ok) wctl_made[field][presented]++;

      if (ok && presented) m.out_fault(beat_tile, 0, 0, 32'h1 << OUT_SYNDROME_BIT);
      wside_expect(m, expect_log, want);
      mnt_report::check(code == want, $sformatf("%s: %s ended %s, expected %s", l.name, what,
                                                code_name(code), code_name(want)));
      mnt_report::check(fault_inj.retry_jobs - prior == (ok && presented ? 1 : 0), $sformatf(
                        "%s: %0d retry jobs after the %s upset", l.name,
                        fault_inj.retry_jobs - prior, what));
      mnt_report::check(sb.zero_beats.size() == 0, $sformatf(
                        "%s: %0d beats with WSTRB all low after the %s upset", l.name,
                        sb.zero_beats.size(), what));
      rd(REG_CNT_CORRECTED, v);
      mnt_report::check(v == fault_corrected, $sformatf("%s: CNT_CORRECTED went from %0d to %0d",
                                                        l.name, fault_corrected, v));
      record_check(l, code, expect_log, -1, prior);
      if (code == CODE_OK && ok && presented)
        mnt_report::check(wside_unwritten(l, beat_tile) == 0, $sformatf(
                          "%s: %0d beats of tile %0d not written by its retry", l.name,
                          wside_unwritten(l, beat_tile), beat_tile));
      outcome = mnt_report::failed != errors_before ? 2 : code == CODE_OK ? 0 : 1;
      wctl_outcome[field][presented][outcome]++;
      if (code != CODE_OK) hang_next();
    endtask

    // One bit of one register of the output walk, in mid-drain of the chosen tile or, for the
    // waiting job's k-group, while a drain job waits. Every entry must be a failed output check
    // of the walked job's tile or of a tile drained after it, the first one of the walked tile's
    // own attempt. A register whose flip shows in every later read must give an entry.
    task walk_one(int part, bit raw);
      mnt_layer l;
      mnt_fault_model m;
      bit [127:0] expect_log[$];
      bit [127:0] e;
      logic [127:0] old, now;
      bit [31:0] v;
      bit [3:0] code, want;
      bit ok, waiting, must_fail;
      int tile, count, bit_index, job_tile, flip_read, drains_at, prior, errors_before;
      int outcome, entry_tile, entry_attempt, entry_pixel, first_tile, first_pixel, last;
      string what;
      process helper;
      l = out_layer(raw);
      m = fault_model(l);
      tile = out_pick_tile(m);
      count = m.tile_count(tile % m.tiles);
      waiting = part == 6;
      must_fail = part inside {0, 1, 6};
      bit_index = walk_offset(part) + fault_rng.below(walk_width(part));
      // a pixel index or count bit above the tile's size is still compared, but the low bits
      // are the ones a drain walks through
      if (part <= 1 && walk_width(part) > 4) bit_index = walk_offset(part) + fault_rng.below(
          walk_width(part) - 1);
      what = $sformatf("walk %s bit %0d", walk_name(part), bit_index - walk_offset(part));
      wside_clear();
      axi.timing = new();
      ok = 0;
      job_tile = -1;
      flip_read = -1;
      drains_at = 0;
      prior = fault_inj.retry_jobs;
      errors_before = mnt_report::failed;
      tb.inject.out_checks(0);
      fault_push(l);
      fork
        begin
          helper = process::self();
          while (out_watch.cur != l) @(out_watch.sampled);
          // a job waits only while another one is walked, which the last tile never is
          if (waiting) while (out_watch.drain_tile_q.size() == 0) @(out_watch.sampled);
          else out_wait_read(tile, 0, fault_rng.range(4, count - 16));
          tb.inject.out_walk_flip(walk_field(part), bit_index, old, now, ok);
          if (ok) begin
            @(out_watch.sampled);
            drains_at = out_watch.drain_tile_q.size();
            job_tile = waiting ? out_watch.drain_tile_q[drains_at-1] : out_watch.read_tile;
            flip_read = waiting ? 0 : out_watch.read_pixel;
            if (waiting) drains_at--;
            mnt_report::note($sformatf("walk upset: %s, %h -> %h, job of tile %0d, pixel %0d read",
                                       what, old, now, job_tile, flip_read));
          end
        end
      join_none
      wait_end_record(l, code);
      if (helper != null) helper.kill();
      helper = null;
      tb.inject.out_checks(1);
      if (hung) begin
        fault_settle();
        walk_outcome[part][3]++;
        return;
      end
      mnt_report::check(ok, $sformatf("%s: the planned %s upset was never made", l.name, what));
      if (ok) walk_made[part]++;

      // entries, checked against what the walk can have marked, then taken into the model
      first_tile = -1;
      first_pixel = -1;
      foreach (fault_log[i]) begin
        e = fault_log[i];
        entry_tile = int'(e[32+:prm::LAYER_TILE_W]);
        entry_attempt = int'(e[32+LOG_RETRY_BIT]);
        entry_pixel = int'(e[64+:prm::LAYER_PIX_W]) % l.model.tile_pix;
        if (!ok || e[32+LOG_KIND_LSB+:VRD_W] != VRD_CHECKER || e[96+:32] != 32'h1 << OUT_SYNDROME_BIT)
          continue;
        if (first_tile < 0) begin
          first_tile = entry_tile;
          first_pixel = entry_pixel;
          mnt_report::check(entry_tile == job_tile && entry_attempt == 0, $sformatf(
                            "%s: the first entry after the %s upset is %s, the walked job was tile %0d",
                            l.name, what, entry_text(e), job_tile));
          // a flipped pixel index makes the walk read from the flipped index on
          mnt_report::check(waiting ? entry_pixel == 0 : entry_pixel >= flip_read - 1 ||
                            (part == 0 && entry_pixel == int'(now)), $sformatf(
                            "%s: %s upset logged pixel %0d, pixel %0d had been read", l.name,
                            what, entry_pixel, flip_read));
        end else begin
          mnt_report::check(entry_tile == job_tile || out_watch.drain_tile_q.size() > drains_at,
                            $sformatf("%s: entry %s after the %s upset, no later drain", l.name,
                                      entry_text(e), what));
        end
        m.out_fault(entry_tile, entry_attempt, entry_pixel, 32'h1 << OUT_SYNDROME_BIT);
      end
      if (ok && must_fail)
        mnt_report::check(first_tile >= 0, $sformatf(
                          "%s: the %s upset failed no output check", l.name, what));

      // no beat of the failed pixel or a later one reached the bus in the failed attempt, and
      // after a pixel index upset none read after the flip
      if (first_tile >= 0 && part == 0) first_pixel = flip_read + 1;
      if (first_tile >= 0) begin
        last = -1;
        foreach (out_watch.w_tile[i])
          if (out_watch.w_tile[i] == first_tile && out_watch.w_attempt[i] == 0 &&
              !out_watch.w_zero[i] && out_watch.w_pixel[i] > last)
            last = out_watch.w_pixel[i];
        mnt_report::check(last < first_pixel || (raw && last == first_pixel), $sformatf(
                          "%s: pixel %0d of tile %0d reached the bus after pixel %0d failed",
                          l.name, last, first_tile, first_pixel));
      end

      wside_expect(m, expect_log, want);
      mnt_report::check(code == want, $sformatf("%s: %s ended %s, expected %s", l.name, what,
                                                code_name(code), code_name(want)));
      mnt_report::check(sb.zero_beats.size() == 0, $sformatf(
                        "%s: %0d beats with WSTRB all low after the %s upset", l.name,
                        sb.zero_beats.size(), what));
      rd(REG_CNT_CORRECTED, v);
      mnt_report::check(v == fault_corrected, $sformatf("%s: CNT_CORRECTED went from %0d to %0d",
                                                        l.name, fault_corrected, v));
      record_check(l, code, expect_log, -1, prior);
      if (code == CODE_OK && first_tile >= 0)
        mnt_report::check(wside_unwritten(l, first_tile) == 0, $sformatf(
                          "%s: %0d beats of tile %0d not written by its retry", l.name,
                          wside_unwritten(l, first_tile), first_tile));
      outcome = mnt_report::failed != errors_before ? 3 : first_tile < 0 ? 0 : code == CODE_OK ? 1 : 2;
      walk_outcome[part][outcome]++;
      if (code != CODE_OK) hang_next();
    endtask

    // The write of one beat of a parameter load is lost. The load never reports done, or its
    // stale slot fails every tile of the k-group that uses it, so the layer must end UNCORRECTABLE
    // with no byte of that k-group written.
    task pload_one();
      mnt_layer l;
      mnt_fault_model m;
      bit [127:0] expect_log[$];
      bit [127:0] e;
      bit [3:0] code, want;
      bit called;
      int beat, group, target, prior, errors_before, outcome, bytes, entry_tile, kind;
      int missing, timeouts;
      process helper;
      l = out_layer(0);
      m = fault_model(l);
      beat = fault_rng.below(9);
      target = fault_rng.below(m.kg);
      group = -1;
      called = 0;
      wside_clear();
      axi.timing = new();
      prior = fault_inj.retry_jobs;
      errors_before = mnt_report::failed;
      tb.inject.out_checks(0);
      fault_push(l);
      fork
        begin
          helper = process::self();
          while (out_watch.cur != l) @(out_watch.sampled);
          if (target > 0)
            while (!out_watch.param_beats.exists(target - 1) ||
                   out_watch.param_beats[target-1] < 9)
              @(out_watch.sampled);
          called = !out_watch.param_beats.exists(target);
          tb.inject.out_param_write_drop(beat);
        end
      join_none
      wait_end_record(l, code);
      if (helper != null) helper.kill();
      helper = null;
      tb.inject.out_checks(1);
      if (hung) begin
        fault_settle();
        pload_outcome[2]++;
        return;
      end
      // A load is taken only after the done of the one before, which follows its last beat, so
      // the drop made from the last beat of k-group target - 1 on hits the load of target.
      if (called && out_watch.param_beats.exists(target)) group = target;
      mnt_report::note($sformatf("%s: lost write planned for parameter beat %0d of k-group %0d",
                                 l.name, beat, group));
      mnt_report::check(group >= 0 && group < m.kg, $sformatf(
                        "%s: the load of k-group %0d did not start after the planned drop of beat %0d",
                        l.name, target, beat));
      if (group >= 0) pload_made++;

      // every failed output check is of a tile of that k-group, and a TIMEOUT may end the list
      timeouts = 0;
      foreach (fault_log[i]) begin
        e = fault_log[i];
        kind = int'(e[32+LOG_KIND_LSB+:VRD_W]);
        entry_tile = int'(e[32+:prm::LAYER_TILE_W]);
        if (kind == VRD_TIMEOUT && i == fault_log.size() - 1) begin
          timeouts++;
          continue;
        end
        if (kind != VRD_CHECKER || e[96+:32] != 32'h1 << OUT_SYNDROME_BIT ||
            entry_tile / m.tiles != group) begin
          mnt_report::error($sformatf("%s: entry %s after the lost parameter write of k-group %0d",
                                      l.name, entry_text(e), group));
          continue;
        end
        m.out_fault(entry_tile, int'(e[32+LOG_RETRY_BIT]), 0, 32'h1 << OUT_SYNDROME_BIT);
      end
      wside_expect(m, expect_log, want);
      if (timeouts > 0) begin
        e = fault_log[fault_log.size()-1];
        mnt_report::check(e[96+:32] == 32'h1 << TMO_SRC_STALL, $sformatf(
                          "%s: TIMEOUT entry %s, the stall bound expected", l.name, entry_text(e)));
        expect_log.push_back(e);
        want = CODE_UNCORRECTABLE;
      end
      mnt_report::check(code == CODE_UNCORRECTABLE && want == CODE_UNCORRECTABLE, $sformatf(
                        "%s: ended %s after the lost write of parameter beat %0d of k-group %0d",
                        l.name, code_name(code), beat, group));
      if (code == CODE_UNCORRECTABLE) record_check(l, code, expect_log, -1, prior);
      else begin
        l.ended = 1;
        sb.check_image(l, 0);
      end

      // nothing of the k-group is written, and before a stall every earlier k-group is complete
      bytes = 0;
      missing = 0;
      for (int t = 0; t < m.tiles && group >= 0; t++) begin
        bytes += fault_tile_bytes(l, m.tile_index(group, t), 0);
        if (timeouts > 0)
          for (int g = 0; g < group; g++)
            foreach (l.model.beat_tile[a])
              if (l.model.beat_tile[a] == m.tile_index(g, t) && l.model.beat_strb[a] != 0 &&
                  !sb.beat_last.exists(a))
                missing++;
      end
      mnt_report::check(bytes == 0, $sformatf(
                        "%s: %0d bytes of k-group %0d written with a lost parameter write",
                        l.name, bytes, group));
      mnt_report::check(missing == 0, $sformatf(
                        "%s: %0d beats of the k-groups before %0d unwritten at the stall",
                        l.name, missing, group));
      outcome = mnt_report::failed != errors_before ? 2 : timeouts > 0 ? 0 : 1;
      pload_outcome[outcome]++;
      hang_next();
    endtask

    // One copy of a voted register of the output stage's request path or of the write buffer's
    // pointers is flipped, while the DMA is offered a request (busy set) or, for the request valid,
    // also while none is offered. The copy is outvoted, so the layer must end OK with every byte
    // written once right. The interface specification does not say whether the disagreement is
    // reported, so one failed output check of one tile, with its retry, is accepted and counted.
    task wq_one(int field, bit busy);
      mnt_layer l;
      mnt_fault_model m;
      bit [127:0] expect_log[$];
      bit [127:0] e;
      bit [31:0] v;
      bit [3:0] code, want;
      bit ok;
      int tile, count, bit_index, prior, errors_before, outcome, failed_tile;
      string what;
      process helper;
      l = out_layer(fault_rng.percent(50), 1);
      m = fault_model(l);
      tile = out_pick_tile(m);
      count = m.tile_count(tile % m.tiles);
      bit_index = field == 0 ? 0 : fault_rng.below(3);
      wside_clear();
      axi.timing = new();
      axi.timing.awready_pct = 40;
      axi.timing.wready_pct = 30;
      ok = 0;
      prior = fault_inj.retry_jobs;
      errors_before = mnt_report::failed;
      // a disagreeing copy breaks the fault-free properties of the stage's bound checker
      tb.inject.wbuf_checks(0);
      fault_push(l);
      fork
        begin
          helper = process::self();
          while (out_watch.cur != l) @(out_watch.sampled);
          out_wait_read(tile, 0, fault_rng.range(4, count / 2));
          for (int tries = 0; tries < 20000 && !ok; tries++) begin
            if (tries > 0) @(out_watch.sampled);
            case (field)
              0: if (tb.dut.out_dma_wr_valid !== busy) continue;
              1, 2: if (tb.dut.out_dma_wr_valid !== 1'b1) continue;
              default: if (tb.dut.out_dma_wd_valid !== 1'b1) continue;
            endcase
            for (int b = bit_index; b >= 0 && !ok; b--) begin
              bit_index = b;
              if (field < 4) tb.inject.out_wreq_flip(field, bit_index, ok);
              else tb.inject.out_buf_ptr_flip(field == 5, bit_index, ok);
            end
            if (!ok) break;
          end
          if (ok)
            mnt_report::note($sformatf("write path upset: %s bit %0d%s", wq_name(field),
                                       bit_index, busy ? "" : " with no request offered"));
        end
      join_none
      wait_end_record(l, code);
      if (helper != null) helper.kill();
      helper = null;
      tb.inject.wbuf_checks(1);
      axi.timing = new();
      what = $sformatf("%s bit %0d", wq_name(field), bit_index);
      if (hung) begin
        fault_settle();
        wq_outcome[field][2]++;
        return;
      end
      mnt_report::check(ok, $sformatf("%s: the planned %s upset was never made", l.name, what));
      if (ok) wq_made[field][busy]++;

      failed_tile = -1;
      foreach (fault_log[i]) begin
        e = fault_log[i];
        if (i == 0 && e[32+LOG_KIND_LSB+:VRD_W] == VRD_CHECKER && !e[32+LOG_RETRY_BIT] &&
            e[96+:32] == 32'h1 << OUT_SYNDROME_BIT && e[64+:prm::LAYER_PIX_W] % m.tile_pix == 0) begin
          failed_tile = int'(e[32+:prm::LAYER_TILE_W]);
          m.out_fault(failed_tile, 0, 0, 32'h1 << OUT_SYNDROME_BIT);
        end
      end
      wside_expect(m, expect_log, want);
      mnt_report::check(code == CODE_OK, $sformatf("%s: %s upset, ended %s", l.name, what,
                                                   code_name(code)));
      mnt_report::check(fault_inj.retry_jobs - prior == (failed_tile >= 0 ? 1 : 0), $sformatf(
                        "%s: %0d retry jobs after the %s upset", l.name,
                        fault_inj.retry_jobs - prior, what));
      mnt_report::check(sb.zero_beats.size() <= (failed_tile >= 0 ? 1 : 0), $sformatf(
                        "%s: %0d beats with WSTRB all low after the %s upset", l.name,
                        sb.zero_beats.size(), what));
      rd(REG_CNT_CORRECTED, v);
      mnt_report::check(v == fault_corrected, $sformatf("%s: CNT_CORRECTED went from %0d to %0d",
                                                        l.name, fault_corrected, v));
      record_check(l, code, expect_log, -1, prior);
      if (code == CODE_OK && failed_tile >= 0)
        mnt_report::check(wside_unwritten(l, failed_tile) == 0, $sformatf(
                          "%s: %0d beats of tile %0d not written by its retry", l.name,
                          wside_unwritten(l, failed_tile), failed_tile));
      outcome = mnt_report::failed != errors_before ? 2 : failed_tile < 0 ? 0 : 1;
      wq_outcome[field][outcome]++;
      if (code != CODE_OK) hang_next();
    endtask

    task test_upset_wside(string name);
      int layers;
      out_start();
      set_irq_enable(4'hf);
      layers = n == 8 ? 2 : 1;
      void'($value$plusargs("UPSET_LAYERS=%d", layers));
      case (name)
        "upset_out_wctl": begin
          for (int f = 0; f < WCTL_FIELDS; f++)
            for (int i = 0; i < layers; i++) begin
              wctl_one(f, f <= 2);
              if (f <= 2) wctl_one(f, 0);
            end
          mnt_report::note(
              "write control upsets: register, made under a beat, made otherwise, ended OK, wrong");
          for (int f = 0; f < WCTL_FIELDS; f++)
            mnt_report::note($sformatf("  %-26s %4d %4d %4d %4d", wctl_name(f), wctl_made[f][1],
                                       wctl_made[f][0],
                                       wctl_outcome[f][1][0] + wctl_outcome[f][0][0],
                                       wctl_outcome[f][1][2] + wctl_outcome[f][0][2]));
        end
        "upset_out_walk": begin
          for (int p = 0; p < WALK_PARTS; p++)
            for (int i = 0; i < layers; i++) walk_one(p, i == 1);
          mnt_report::note(
              "walk upsets: register, made, no effect, retried and correct, UNCORRECTABLE, wrong");
          for (int p = 0; p < WALK_PARTS; p++)
            mnt_report::note($sformatf("  %-26s %4d %4d %4d %4d %4d", walk_name(p), walk_made[p],
                                       walk_outcome[p][0], walk_outcome[p][1], walk_outcome[p][2],
                                       walk_outcome[p][3]));
        end
        "upset_out_pload": begin
          for (int i = 0; i < 2 * layers; i++) pload_one();
          mnt_report::note($sformatf(
                           "lost parameter writes: made %0d, stall bound %0d, failed tiles %0d, wrong %0d",
                           pload_made, pload_outcome[0], pload_outcome[1], pload_outcome[2]));
        end
        "upset_out_wreq", "upset_out_bufptr": begin
          for (int f = name == "upset_out_wreq" ? 0 : 4; f < (name == "upset_out_wreq" ? 4 : 6); f++)
            for (int i = 0; i < layers; i++) begin
              wq_one(f, 1);
              if (f == 0) wq_one(f, 0);
            end
          mnt_report::note("write path upsets: register, made, no effect, one tile retried, wrong");
          for (int f = 0; f < 6; f++)
            if ((f < 4) == (name == "upset_out_wreq"))
              mnt_report::note($sformatf("  %-28s %4d %4d %4d %4d", wq_name(f),
                                         wq_made[f][0] + wq_made[f][1], wq_outcome[f][0],
                                         wq_outcome[f][1], wq_outcome[f][2]));
        end
        default: mnt_report::error($sformatf("unknown write side upset test %s", name));
      endcase
      end_checks();
    endtask

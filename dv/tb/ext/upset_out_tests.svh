    // Single upsets of the output path after the drain re-check, one planned flip per layer (two
    // for the cases that also hit the retry). The model logs a CHECKER entry with the output bit
    // after the verdict of every failed attempt, and the bus must show the beats the interface
    // specification gives for the place where the failure is found.
    mnt_out_watch out_watch;
    int out_made[OSITES][20];
    int out_outcome[OSITES][20][3];
    int out_stray;
    int out_left_wrong;
    int out_tile_group;

    // result of the flip, written by the helper process of a layer
    bit out_flipped;
    bit out_second;
    longint out_at[2];
    tb_time out_time[2];
    int out_tile[2];
    int out_lo[2];
    int out_hi[2];
    string out_text;

    task out_start();
      fault_start();
      if (out_watch != null) return;
      out_watch = new(probe, sb, n);
      out_watch.trace = $test$plusargs("OUT_TRACE");
      axi.observers.push_back(out_watch);
      fork
        out_watch.run();
      join_none
      sb.zero_ok = 1;
    endtask

    // Two k-groups with idle lanes in the second. A flip in the write buffer or the write data
    // register is told by the one beat sent with every strobe low, so there a RAW layer keeps a
    // live channel in each of a pixel's four beats.
    function mnt_layer out_layer(bit raw, bit live_beats = 0);
      mnt_layer l;
      mnt_fault_model m;
      int k;
      k = rng.range(n + 1, 2 * n);
      if (raw && live_beats) k = 2 * n - rng.below(n / 4);
      if (n == 8 && fault_rng.percent(50))
        l = fault_make(rng.range(n + 1, 2 * n), k, 3, 1, 1, rng.range(9, 11), rng.range(9, 12), raw);
      else if (n == 8)
        l = fault_make(rng.range(n / 2, 2 * n), k, 1, 1, 0, rng.range(9, 12), rng.range(10, 14), raw);
      else l = fault_make(n, k, 1, 1, 0, rng.range(16, 18), rng.range(18, 22), raw);
      m = fault_model(l);
      m.drain_port_off = 1;
      return l;
    endfunction

    // a tile of at least 24 pixels, so that a flip in mid-drain holds no pixel of another tile
    function int out_pick_tile(mnt_fault_model m);
      int t;
      do t = fault_rng.below(m.tiles); while (m.tile_count(t) < 24);
      return m.tile_index(fault_rng.below(m.kg), t);
    endfunction

    // waits until the drain of the tile's attempt has read the given pixel from its bank
    task out_wait_read(int tile, int attempt, int pixel);
      forever begin
        @(out_watch.sampled);
        if (out_watch.read_tile == tile && out_watch.read_attempt == attempt &&
            out_watch.read_pixel >= pixel)
          return;
      end
    endtask

    // pixels that can be in flight after the bank read and before the write buffer: read by now,
    // and not yet on the bus in this attempt, where a RAW pixel may have sent some of its beats
    function void out_window(int k, int tile, int count, bit raw);
      out_lo[k] = out_watch.bus_pixel.exists(tile) ? out_watch.bus_pixel[tile] + !raw : 0;
      out_hi[k] = out_watch.read_pixel + 1;
      if (out_hi[k] > count - 1) out_hi[k] = count - 1;
    endfunction

    // the output beat that the write data channel presents now, or -1
    function int out_presented();
      mnt_axi_burst b;
      bit [31:0] a;
      if (axi_vif.wvalid !== 1'b1 || axi_vif.wready !== 1'b0) return -1;
      b = axi.w_target();
      if (b == null) return -1;
      a = b.addr + b.beats * n;
      if (sb.cur == null || !sb.cur.model.beat_tile.exists(a)) return -1;
      return sb.cur.model.beat_tile[a];
    endfunction

    // one flip of the planned site in attempt k of the chosen tile
    task out_flip(mnt_layer l, int site, int field, int k, int tile, int lane, int bit_index);
      mnt_fault_model m;
      logic [127:0] old, now;
      logic [63:0] mask;
      bit ok;
      int count, g, bits;
      m = fault_model(l);
      count = m.tile_count(tile % m.tiles);
      ok = 0;
      old = 0;
      now = 0;
      while (out_watch.cur != l) @(out_watch.sampled);
      case (site)
        OSITE_PARAM: begin
          // after the k-group's table has arrived and before its first drain
          g = tile;
          forever begin
            @(out_watch.sampled);
            if (out_watch.param_beats.exists(g) && out_watch.param_beats[g] >= 9) break;
          end
          repeat (16) @(out_watch.sampled);
          foreach (out_watch.drain_group_q[i])
          if (out_watch.drain_group_q[i] == g) begin
            out_text = $sformatf("k-group %0d was drained before its parameters could be flipped",
                                 g);
            return;
          end
          tb.inject.out_param_flip(field, g * n + lane, bit_index, old, now);
          ok = old !== now;
          out_tile[k] = -1;
        end
        OSITE_LANE, OSITE_RAW: begin
          // a first call past the last bit flips nothing and gives the width of the registers
          out_wait_read(tile, k, fault_rng.range(4, count - 16));
          if (site == OSITE_LANE) tb.inject.out_lane_flip(lane, field, 1 << 20, old, now, bits, ok);
          else tb.inject.out_raw_flip(1 << 20, old, now, bits, ok);
          bit_index = bits > 0 ? bit_index % bits : 0;
          if (site == OSITE_LANE) tb.inject.out_lane_flip(lane, field, bit_index, old, now, bits, ok);
          else tb.inject.out_raw_flip(bit_index, old, now, bits, ok);
          out_window(k, tile, count, l.cfg.raw);
          out_tile[k] = tile;
        end
        OSITE_META: begin
          out_wait_read(tile, k, fault_rng.range(4, count - 16));
          tb.inject.out_meta_flip(field, bit_index, old, now, bits, ok);
          out_window(k, tile, count, l.cfg.raw);
          out_tile[k] = tile;
        end
        OSITE_FORCE: begin
          out_wait_read(tile, k, fault_rng.range(4, count - 16));
          mask = 64'h1 << bit_index;
          tb.inject.out_lane_force(lane, field, mask, 1, ok);
          old = 0;
          now = 128'(mask);
          out_window(k, tile, count, l.cfg.raw);
          out_tile[k] = tile;
        end
        OSITE_BUF: begin
          out_wait_read(tile, k, fault_rng.range(4, count / 2));
          for (int tries = 0; tries < 400 && !ok; tries++) begin
            if (tries > 0) @(out_watch.sampled);
            tb.inject.out_buf_flip(field, bit_index, old, now, ok);
          end
          out_tile[k] = -1;
        end
        OSITE_WREG: begin
          out_wait_read(tile, k, fault_rng.range(4, count / 2));
          for (int tries = 0; tries < 2000 && !ok; tries++) begin
            if (tries > 0) @(out_watch.sampled);
            if (field % 2 == 1 && out_presented() < 0) continue;
            tb.inject.dma_wreg_flip(field / 2, bit_index, field % 2, old, now, ok);
          end
          out_tile[k] = field % 2 == 1 && ok ? out_presented() : -1;
          if (ok) begin
            sb.mark_from = $time;
            sb.mark_loose = field % 2;
            sb.mark_armed = 1;
          end
        end
        default: ;
      endcase
      if (!ok) begin
        out_text = $sformatf("%s: no target held a value in attempt %0d of tile %0d",
                             out_site_name(site, field), k, tile);
        return;
      end
      out_at[k] = out_watch.cycle;
      out_time[k] = $time;
      if (k == 0) out_flipped = 1;
      else out_second = 1;
      out_text = $sformatf("%s lane %0d bit %0d, %h -> %h, tile %0d attempt %0d", out_site_name(
                           site, field), lane, bit_index, old, now, tile, k);
      if (site == OSITE_PARAM) out_text = $sformatf("%s channel %0d bit %0d, %h -> %h",
                                                    out_site_name(site, field), g * n + lane,
                                                    bit_index, old, now);
      mnt_report::note({"output upset: ", out_text});
    endtask

    function int out_bit(int site, int field);
      case (site)
        OSITE_PARAM: return field == 2 ? fault_rng.below(6) : fault_rng.below(32);
        OSITE_LANE, OSITE_RAW: return fault_rng.below(1 << 16);
        OSITE_META: return field == 0 ? fault_rng.below(n) : 0;
        OSITE_BUF:
        case (field)
          0: return fault_rng.below(8 * n);
          1: return fault_rng.below(n);
          2: return 0;
          default: return fault_rng.below(n + 1);
        endcase
        OSITE_WREG: return field / 2 == 0 ? fault_rng.below(8 * n) : fault_rng.below(n);
        OSITE_FORCE: return field == 0 ? fault_rng.below(33) : fault_rng.below(64);
        default: return 0;
      endcase
    endfunction

    // the logged CHECKER entry of a tile's attempt, or -1
    function int out_logged(mnt_layer l, int tile, int attempt);
      bit [127:0] e;
      foreach (fault_log[i]) begin
        e = fault_log[i];
        if (e[32+LOG_KIND_LSB+:VRD_W] == VRD_CHECKER && e[32+:prm::LAYER_TILE_W] == tile &&
            e[32+LOG_RETRY_BIT] == (attempt > 0))
          return int'(e[64+:prm::LAYER_PIX_W]) % l.model.tile_pix;
      end
      return -1;
    endfunction

    // Failures of several tiles come in an order that depends on the exact timing of their drains
    // and verdicts. The log is taken in place of the model's order when it holds the same entries
    // and keeps the model's order within every tile.
    function void out_reorder(ref bit [127:0] expect_log[$]);
      bit [127:0] left[$];
      int at;
      if (fault_log.size() != expect_log.size()) return;
      left = expect_log;
      foreach (fault_log[i]) begin
        at = -1;
        foreach (left[j]) if (at < 0 && left[j] == fault_log[i]) at = j;
        if (at < 0) return;
        for (int j = 0; j < at; j++)
          if (left[j][32+:prm::LAYER_TILE_W] == fault_log[i][32+:prm::LAYER_TILE_W]) return;
        left.delete(at);
      end
      expect_log = fault_log;
    endfunction

    // The entry's pixel must be one that was in flight at the flip, and no beat of that pixel or
    // a later one may have reached the bus in that attempt (a RAW pixel's earlier beats may).
    function int out_pixel(mnt_layer l, int k, int tile, string what);
      int p, last;
      p = out_logged(l, tile, k);
      mnt_report::check(p >= out_lo[k] && p <= out_hi[k], $sformatf(
                        "%s: %s, logged pixel %0d of tile %0d, the pixels in flight were %0d to %0d",
                        l.name, what, p, tile, out_lo[k], out_hi[k]));
      if (p < out_lo[k] || p > out_hi[k]) p = out_lo[k];
      last = -1;
      foreach (out_watch.w_tile[i])
        if (out_watch.w_tile[i] == tile && out_watch.w_attempt[i] == k && !out_watch.w_zero[i] &&
            out_watch.w_pixel[i] > last)
          last = out_watch.w_pixel[i];
      mnt_report::check(last < p || (l.cfg.raw && last == p), $sformatf(
                        "%s: %s, pixel %0d of tile %0d reached the bus after pixel %0d failed",
                        l.name, what, last, tile, p));
      return p;
    endfunction

    // Ends a layer and checks it against the model's entries for the flips that were made. A
    // parameter upset persists in the store, so a second failure of the retry is allowed for it.
    task out_finish(mnt_layer l, int site, int field, bit twice, int prior, int errors_before);
      mnt_fault_model m;
      mnt_fault_record rec;
      bit [127:0] expect_log[$];
      bit [31:0] entry[4];
      bit [31:0] v;
      bit [3:0] code, want;
      int tile, p, zeros, retry_jobs, outcome, first, first_failed;
      string what;
      m = fault_model(l);
      wait_end_record(l, code);
      if (hung) begin
        fault_settle();
        out_outcome[site][field][2]++;
        return;
      end
      what = $sformatf("%s upset", out_site_name(site, field));
      mnt_report::check(out_flipped, $sformatf("%s: the planned %s was never made (%s)", l.name,
                                               what, out_text));
      mnt_report::check(!twice || out_second, $sformatf(
                        "%s: the planned %s of the retry was never made", l.name, what));
      if (out_flipped) out_made[site][field]++;

      // the failing tile and the pixel of each failed attempt
      tile = -1;
      first_failed = 0;
      zeros = 0;
      foreach (sb.zero_beats[i]) if (sb.zero_beats[i] != sb.mark_beat || !sb.mark_loose) zeros++;
      if (out_flipped)
        case (site)
          OSITE_PARAM: begin
            // The flipped value stays in the store, so every attempt of the k-group drained
            // after the flip fails at its first pixel, until a retry fails and the layer aborts.
            // A failure may be reported as late as the end of its tile's drain, so a drain that
            // starts less than 2 x 8N + 64 cycles before the abort may fail without an entry.
            foreach (out_watch.drain_tile_q[i]) begin
              if (out_watch.drain_group_q[i] != out_tile_group ||
                  out_watch.drain_at_q[i] < out_at[0])
                continue;
              if (out_watch.abort_at >= 0 && out_watch.drain_at_q[i] >= out_watch.abort_at)
                continue;
              if (out_watch.abort_at >= 0 &&
                  out_watch.drain_at_q[i] + 2 * m.tile_pix + 64 > out_watch.abort_at &&
                  out_logged(l, out_watch.drain_tile_q[i], out_watch.drain_attempt_q[i]) < 0)
                continue;
              m.out_fault(out_watch.drain_tile_q[i], out_watch.drain_attempt_q[i], 0,
                          32'h1 << OUT_SYNDROME_BIT);
              if (tile < 0) tile = out_watch.drain_tile_q[i];
              if (out_watch.drain_attempt_q[i] == 0) first_failed++;
            end
            mnt_report::check(tile >= 0, $sformatf(
                              "%s: no tile of k-group %0d was drained after the %s", l.name,
                              out_tile_group, what));
          end
          OSITE_BUF, OSITE_WREG: begin
            if (site == OSITE_WREG && field % 2 == 1) begin
              tile = out_tile[0];
              mnt_report::check(sb.mark_beat != null && l.model.beat_tile.exists(
                                sb.mark_beat.addr) && l.model.beat_tile[sb.mark_beat.addr] == tile,
                                $sformatf("%s: the beat presented at the %s is not of tile %0d",
                                          l.name, what, tile));
            end else begin
              // the failed beat is sent with every strobe low
              first = -1;
              foreach (sb.zero_beats[i])
                if (first < 0 && sb.zero_beats[i].t >= out_time[0]) first = i;
              if (first >= 0) tile = l.model.beat_tile[sb.zero_beats[first].addr];
              mnt_report::check(first >= 0, $sformatf(
                                "%s: no beat was sent with WSTRB all low after the %s", l.name,
                                what));
              // the beat taken in at the flip is the next one on the bus
              if (site == OSITE_WREG && first >= 0)
                mnt_report::check(sb.mark_beat == sb.zero_beats[first], $sformatf(
                                  "%s: the beat sent with WSTRB all low is not the one taken at the %s",
                                  l.name, what));
            end
            if (tile >= 0) m.out_fault(tile, 0, 0, 32'h1 << OUT_SYNDROME_BIT);
          end
          default: begin
            tile = out_tile[0];
            p = out_pixel(l, 0, tile, what);
            m.out_fault(tile, 0, p, 32'h1 << OUT_SYNDROME_BIT);
            if (out_second) begin
              p = out_pixel(l, 1, tile, {what, " of the retry"});
              m.out_fault(tile, 1, p, 32'h1 << OUT_SYNDROME_BIT);
            end
          end
        endcase

      // beats sent with every strobe low, apart from a presented beat whose strobe was flipped
      if (site == OSITE_BUF || (site == OSITE_WREG && field % 2 == 0))
        mnt_report::check(zeros == (out_flipped ? 1 : 0), $sformatf(
                          "%s: %0d beats with WSTRB all low after the %s, one expected", l.name,
                          zeros, what));
      else
        mnt_report::check(zeros == 0, $sformatf(
                          "%s: %0d beats with WSTRB all low, none expected after the %s", l.name,
                          zeros, what));

      // the entries the model's records call for, in order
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
      mnt_report::check(code == want, $sformatf("%s: %s ended %s, expected %s", l.name, out_text,
                                                code_name(code), code_name(want)));
      rd(REG_CNT_CORRECTED, v);
      mnt_report::check(v == fault_corrected, $sformatf("%s: CNT_CORRECTED went from %0d to %0d",
                                                        l.name, fault_corrected, v));
      retry_jobs = fault_inj.retry_jobs - prior;
      if (site == OSITE_PARAM) begin
        mnt_report::check(retry_jobs >= 1 && retry_jobs <= first_failed, $sformatf(
                          "%s: %0d retry jobs for %0d failed first attempts after the %s", l.name,
                          retry_jobs, first_failed, what));
        out_reorder(expect_log);
      end else
        mnt_report::check(retry_jobs == (tile >= 0 ? 1 : 0), $sformatf(
                          "%s: %0d retry jobs after the %s", l.name, retry_jobs, what));
      record_check(l, code, expect_log, -1, prior);

      // the retry writes the failed tile again in full
      if (code == CODE_OK && tile >= 0) begin
        mnt_report::check(l.verdicts == m.kg * m.tiles + 1, $sformatf(
                          "%s: %0d verdicts for %0d tiles and one retry", l.name, l.verdicts,
                          m.kg * m.tiles));
        p = 0;
        foreach (l.model.beat_tile[a])
          if (l.model.beat_tile[a] == tile && l.model.beat_strb[a] != 0 &&
              (!sb.beat_last.exists(a) || sb.beat_last[a] <= l.vrd_time[tile]))
            p++;
        mnt_report::check(p == 0, $sformatf("%s: %0d beats of tile %0d not written by its retry",
                                            l.name, p, tile));
      end

      // wrong bytes of a beat flipped on the bus are overwritten, or the layer raised fault_o
      if (sb.mark_loose && sb.mark_beat != null) begin
        p = 0;
        foreach (l.model.exp_byte[a]) if (mem.bytes.exists(a) && mem.bytes[a] != l.model.exp_byte[a]) p++;
        mnt_report::note($sformatf(
                         "%s: the presented beat carried %0d wrong bytes and %0d strobed bytes outside the output, %0d wrong bytes left",
                         l.name, sb.mark_wrong, sb.mark_stray.size(), p));
        out_stray += sb.mark_stray.size();
        out_left_wrong += p;
        mnt_report::check(p == 0 || code == CODE_UNCORRECTABLE, $sformatf(
                          "%s: %0d wrong bytes left in memory without fault_o", l.name, p));
      end
      outcome = mnt_report::failed != errors_before ? 2 : code == CODE_OK ? 0 : 1;
      out_outcome[site][field][outcome]++;
      if (code != CODE_OK) hang_next();
    endtask

    // one layer with its planned flip, and a second one in the retry when twice is set
    task out_upset_one(int site, int field, bit raw, bit twice = 0);
      mnt_layer l;
      mnt_fault_model m;
      int tile, lane, bit_index, prior, errors_before;
      process helper;
      l = out_layer(raw, site == OSITE_BUF || site == OSITE_WREG);
      m = fault_model(l);
      tile = site == OSITE_PARAM ? fault_rng.below(m.kg) : out_pick_tile(m);
      out_tile_group = tile;
      lane = site == OSITE_PARAM ? fault_rng.below(n) : fault_rng.below(n / 2);
      bit_index = out_bit(site, field);
      out_flipped = 0;
      out_second = 0;
      out_text = "no flip";
      out_lo = '{0, 0};
      out_hi = '{-1, -1};
      sb.zero_beats.delete();
      sb.mark_armed = 0;
      sb.mark_loose = 0;
      sb.mark_beat = null;
      sb.mark_wrong = 0;
      sb.mark_stray.delete();
      axi.timing = new();
      if (site == OSITE_BUF) begin
        axi.timing.awready_pct = 25;
        axi.timing.wready_pct = 50;
      end
      if (site == OSITE_WREG) axi.timing.wready_pct = 30;
      // a flip of the presented beat breaks the stability rule of the write channel on purpose,
      // and every flip breaks the fault-free properties of the unit's bound checker
      probe.w_upset = site == OSITE_WREG && field % 2 == 1;
      if (site == OSITE_BUF || site == OSITE_WREG) tb.inject.wbuf_checks(0);
      else tb.inject.out_checks(0);
      prior = fault_inj.retry_jobs;
      errors_before = mnt_report::failed;
      fault_push(l);
      fork
        begin
          helper = process::self();
          out_flip(l, site, field, 0, tile, lane, bit_index);
          if (twice && out_flipped) out_flip(l, site, field, 1, tile, lane, out_bit(site, field));
        end
      join_none
      out_finish(l, site, field, twice, prior, errors_before);
      if (helper != null) helper.kill();
      helper = null;
      tb.inject.wbuf_checks(1);
      tb.inject.out_checks(1);
      probe.w_upset = 0;
      sb.mark_armed = 0;
      axi.timing = new();
    endtask

    // Output checks that meet the clean abort, in four modes. 0: a beat of an issued burst is
    // flipped as the write data register takes it during the abort after CTRL.ABORT, which must
    // end ABORTED with that beat sent with every strobe low and no entry. 1: the presented beat is
    // flipped during the abort, which must end UNCORRECTABLE with no entry. 2 and 3: the presented
    // beat is flipped in normal operation, and CTRL.ABORT (2) or a SLVERR write response (3) comes
    // once the tile's retry drains, which must end UNCORRECTABLE with client 0 and ERR_ADDR
    // unchanged, after the entries of the failed attempt and the retry's verdict.
    function string out_meet_name(int mode);
      case (mode)
        0: return "W data taken in during the abort";
        1: return "W data presented during the abort";
        2: return "W data presented, then ABORT";
        default: return "W data presented, then SLVERR";
      endcase
    endfunction

    task out_meet_abort(bit raw, int mode);
      mnt_layer l;
      mnt_fault_model m;
      bit [127:0] expect_log[$];
      bit [31:0] entry[4];
      bit [31:0] lstat, ea, st, irq;
      bit [3:0] code;
      bit ok, aborted;
      int tile, prior, count, bit_index, zeros, errors_before, failed, wrong;
      logic [127:0] old, now;
      string what;
      process helper;
      l = out_layer(raw, 1);
      m = fault_model(l);
      tile = out_pick_tile(m);
      count = m.tile_count(tile % m.tiles);
      bit_index = fault_rng.below(8 * n);
      what = out_meet_name(mode);
      sb.zero_beats.delete();
      sb.mark_armed = 0;
      sb.mark_loose = 0;
      sb.mark_beat = null;
      sb.mark_wrong = 0;
      sb.mark_stray.delete();
      axi.timing = new();
      axi.timing.wready_pct = 20;
      prior = fault_inj.retry_jobs;
      errors_before = mnt_report::failed;
      ok = 0;
      aborted = 0;
      out_tile[0] = -1;
      probe.w_upset = mode != 0;
      tb.inject.wbuf_checks(0);
      fault_push(l);
      fork
        begin
          helper = process::self();
          while (out_watch.cur != l) @(out_watch.sampled);
          out_wait_read(tile, 0, count / 2);
          if (mode <= 1) begin
            while (axi.wr_q.size() == 0) @(out_watch.sampled);
            wr(REG_CTRL, 32'h1 << CTRL_ABORT);
            aborted = 1;
            while (probe.cmd_abort !== 1'b1) @(out_watch.sampled);
          end
          while (!ok && (mode >= 2 || axi.wr_q.size() != 0 || axi_vif.wvalid === 1'b1)) begin
            if (mode == 0 || out_presented() >= 0)
              tb.inject.dma_wreg_flip(0, bit_index, mode != 0, old, now, ok);
            if (!ok) @(out_watch.sampled);
          end
          out_tile[0] = mode != 0 ? out_presented() : -1;
          sb.mark_from = $time;
          sb.mark_loose = mode != 0;
          sb.mark_armed = 1;
          out_at[0] = out_watch.cycle;
          mnt_report::note($sformatf("output upset, %s: bit %0d, %h -> %h", what, bit_index, old,
                                     now));
          if (mode >= 2) begin
            while (out_tile[0] < 0 || !out_watch.drains.exists(out_tile[0]) ||
                   out_watch.drains[out_tile[0]] < 2)
              @(out_watch.sampled);
            if (mode == 2) wr(REG_CTRL, 32'h1 << CTRL_ABORT);
            else axi.b_error_next = 1;
            aborted = 1;
          end
        end
      join_none
      wait_end_record(l, code);
      if (helper != null) helper.kill();
      helper = null;
      axi.timing = new();
      axi.b_error_next = 0;
      tb.inject.wbuf_checks(1);
      probe.w_upset = 0;
      if (hung) begin
        fault_settle();
        out_outcome[OSITE_WREG][8 + mode][2]++;
        return;
      end
      mnt_report::check(aborted && ok, $sformatf("%s: the planned %s was never made", l.name,
                                                 what));
      if (ok) out_made[OSITE_WREG][8 + mode]++;

      // only a failure before the abort is logged and retried
      if (mode >= 2 && out_tile[0] >= 0) m.out_fault(out_tile[0], 0, 0, 32'h1 << OUT_SYNDROME_BIT);
      foreach (m.history[i])
        if (m.history[i].v.kind != VRD_CLEAN || m.history[i].attempt > 0 || m.history[i].drain) begin
          m.log_entry(m.history[i].v, m.history[i].tile / m.tiles, m.history[i].tile % m.tiles,
                      m.history[i].attempt > 0, entry);
          expect_log.push_back({entry[3], entry[2], entry[1], entry[0]});
        end
      rd(REG_LAYER_STATUS, lstat);
      rd(REG_ERR_ADDR, ea);
      mnt_report::check(code == (mode == 0 ? CODE_ABORTED : CODE_UNCORRECTABLE), $sformatf(
                        "%s: %s ended %s", l.name, what, code_name(code)));
      mnt_report::check(lstat[LSTAT_CLIENT_LSB+:LSTAT_CLIENT_W] == 0 && ea == err_addr, $sformatf(
                        "%s: %s, LAYER_STATUS %h and ERR_ADDR %h, ERR_ADDR was %h", l.name, what,
                        lstat, ea, err_addr));
      mnt_report::check(fault_inj.retry_jobs - prior == (mode >= 2 ? 1 : 0), $sformatf(
                        "%s: %0d retry jobs after the %s", l.name, fault_inj.retry_jobs - prior,
                        what));
      zeros = 0;
      foreach (sb.zero_beats[i]) if (sb.zero_beats[i] != sb.mark_beat || mode == 0) zeros++;
      if (mode == 0)
        mnt_report::check(zeros == (ok ? 1 : 0) && (!ok || sb.zero_beats[0] == sb.mark_beat),
                          $sformatf("%s: %0d beats with WSTRB all low after the %s, one expected, the beat taken at the flip",
                                    l.name, zeros, what));
      else
        mnt_report::check(zeros == 0, $sformatf("%s: %0d beats with WSTRB all low after the %s",
                                                l.name, zeros, what));
      if (code != CODE_UNCORRECTABLE) begin
        l.ended = 1;
        mnt_report::check(fault_log == expect_log, $sformatf(
                          "%s: %0d log entries, %0d expected", l.name, fault_log.size(),
                          expect_log.size()));
        rd(REG_CNT_RETRIES, st);
        mnt_report::check(st == fault_retries + fault_inj.retry_jobs - prior, $sformatf(
                          "%s: CNT_RETRIES %0d, %0d retry jobs seen", l.name, st - fault_retries,
                          fault_inj.retry_jobs - prior));
        fault_retries = st;
        err_addr = ea;
        expect_reg(REG_CNT_UNCORR, fault_uncorr, {l.name, ": CNT_UNCORR"});
        expect_reg(REG_CNT_LAYERS, ok_layers, {l.name, ": CNT_LAYERS"});
        rd(REG_IRQ_STATUS, irq);
        mnt_report::check(irq[IRQ_LAYER_ERROR] && !irq[IRQ_CORRECTED], $sformatf(
                          "%s: IRQ_STATUS %h", l.name, irq));
        wr(REG_IRQ_STATUS, 32'hf);
        rd(REG_STATUS, st);
        mnt_report::check(st[STATUS_HALTED] && !st[STATUS_FAULT] && probe.fault === 1'b0,
                          $sformatf("%s: STATUS %h, fault_o %b after ABORTED", l.name, st,
                                    probe.fault));
        sb.check_image(l, 0);
        mnt_report::check(l.errors == 0, $sformatf(
                          "%s: %0d errors on the bus or at the verdict port", l.name, l.errors));
        fault_inj.drop_pending(l, "layer ended first");
        wr(REG_CTRL, 32'h1 << CTRL_RESUME);
      end else begin
        // a bus error of the layer is reported by the code alone, and fault_o comes instead
        if (mode == 3) l.err_seen = 0;
        record_check(l, code, expect_log, -1, prior);
      end
      // wrong bytes of the beat flipped on the bus are left only under fault_o
      if (mode != 0 && sb.mark_beat != null) begin
        wrong = 0;
        foreach (l.model.exp_byte[a])
          if (mem.bytes.exists(a) && mem.bytes[a] != l.model.exp_byte[a]) wrong++;
        mnt_report::note($sformatf(
                         "%s: the presented beat carried %0d wrong bytes, %0d wrong bytes left",
                         l.name, sb.mark_wrong, wrong));
        mnt_report::check(wrong == 0 || code == CODE_UNCORRECTABLE, $sformatf(
                          "%s: %0d wrong bytes left in memory without fault_o", l.name, wrong));
      end
      failed = mnt_report::failed != errors_before;
      out_outcome[OSITE_WREG][8 + mode][failed ? 2 : 1]++;
      sb.mark_armed = 0;
      hang_next();
    endtask

    // A word of pixel p is corrupted on the bank read port, so the drain re-check fails there, and
    // then a lane register holding an earlier pixel, which is still on its way to the write
    // buffer, is flipped. One entry with the drain and output bits must give the earlier pixel,
    // and one retry follows.
    task out_meet_drain();
      mnt_layer l;
      mnt_fault_model m;
      bit [127:0] expect_log[$];
      bit [31:0] entry[4];
      bit [3:0] code;
      logic [127:0] old, now;
      logic [31:0] word_old, word_now;
      int tile, count, p, q, bank, lane, stage, prior, errors_before, outcome, bits;
      bit ok;
      process helper;
      l = out_layer(0);
      m = fault_model(l);
      tile = out_pick_tile(m);
      count = m.tile_count(tile % m.tiles);
      p = fault_rng.range(16, count - 4);
      lane = fault_rng.below(n / 2);
      stage = 3 + fault_rng.below(7);
      sb.zero_beats.delete();
      sb.mark_armed = 0;
      axi.timing = new();
      prior = fault_inj.retry_jobs;
      errors_before = mnt_report::failed;
      out_flipped = 0;
      out_lo = '{0, 0};
      out_hi = '{-1, -1};
      tb.inject.out_checks(0);
      fault_push(l);
      fork
        begin
          helper = process::self();
          while (out_watch.cur != l) @(out_watch.sampled);
          out_wait_read(tile, 0, 0);
          bank = tb.dut.cmd_out_drain_bank;
          for (int b = 0; b < 2; b++)
            if (out_watch.bank_open[b] && out_watch.bank_tile[b] == tile) bank = b;
          do
            @(out_watch.sampled);
          while (!(tb.dut.out_acc_rd_en === 1'b1 && int'(tb.dut.out_acc_rd_bank) == bank &&
                   int'(tb.dut.out_acc_rd_pixel) == p));
          repeat (prm::ACC_RD_LAT) @(negedge sys.clk);
          tb.inject.corrupt_read(0, 3, word_old, word_now);
          tb.inject.out_lane_flip(lane, stage, fault_rng.below(8), old, now, bits, ok);
          out_window(0, tile, count, 0);
          if (out_hi[0] > p - 1) out_hi[0] = p - 1;
          out_flipped = ok;
          mnt_report::note($sformatf(
                           "drain fault at pixel %0d of tile %0d, lane %0d stage %0d %h -> %h",
                           p, tile, lane, stage, old, now));
        end
      join_none
      wait_end_record(l, code);
      if (helper != null) helper.kill();
      helper = null;
      tb.inject.out_checks(1);
      if (hung) begin
        fault_settle();
        out_outcome[OSITE_LANE][0][2]++;
        return;
      end
      mnt_report::check(out_flipped, $sformatf("%s: the lane flip beside the drain fault was never made",
                                               l.name));
      if (out_flipped) begin
        out_made[OSITE_LANE][0]++;
        q = out_pixel(l, 0, tile, "output and drain failure");
        m.out_fault(tile, 0, q, 32'h1 << OUT_SYNDROME_BIT | 32'h1 << CHK_SRC_DRAIN);
      end else m.out_fault(tile, 0, p, 32'h1 << CHK_SRC_DRAIN);
      foreach (m.history[i])
        if (m.history[i].v.kind != VRD_CLEAN || m.history[i].attempt > 0 || m.history[i].drain) begin
          m.log_entry(m.history[i].v, m.history[i].tile / m.tiles, m.history[i].tile % m.tiles,
                      m.history[i].attempt > 0, entry);
          expect_log.push_back({entry[3], entry[2], entry[1], entry[0]});
        end
      mnt_report::check(code == CODE_OK, $sformatf("%s: ended %s after one failed attempt", l.name,
                                                   code_name(code)));
      mnt_report::check(fault_inj.retry_jobs - prior == 1, $sformatf(
                        "%s: %0d retry jobs for one failed attempt", l.name,
                        fault_inj.retry_jobs - prior));
      mnt_report::check(sb.zero_beats.size() == 0, $sformatf(
                        "%s: %0d beats with WSTRB all low", l.name, sb.zero_beats.size()));
      record_check(l, code, expect_log, -1, prior);
      outcome = mnt_report::failed != errors_before ? 2 : code == CODE_OK ? 0 : 1;
      out_outcome[OSITE_LANE][0][outcome]++;
      if (code != CODE_OK) hang_next();
    endtask

    function void out_report(int site, int fields, int first = 0);
      mnt_report::note("output upsets: site, made, retried and correct, UNCORRECTABLE, wrong");
      for (int f = first; f < first + fields; f++)
        mnt_report::note($sformatf("  %-22s %4d %4d %4d %4d", out_site_name(site, f),
                                   out_made[site][f], out_outcome[site][f][0],
                                   out_outcome[site][f][1], out_outcome[site][f][2]));
    endfunction

    task test_upset_out(string name);
      int layers, check_a, check_b;
      out_start();
      set_irq_enable(4'hf);
      layers = n == 8 ? 2 : 1;
      void'($value$plusargs("UPSET_LAYERS=%d", layers));
      case (name)
        "upset_out_param": begin
          for (int f = 0; f < 3; f++) for (int i = 0; i < layers; i++) out_upset_one(OSITE_PARAM, f, 0);
          out_report(OSITE_PARAM, 3);
        end
        "upset_out_lane": begin
          for (int s = 1; s <= 9; s++) out_upset_one(OSITE_LANE, s, 0);
          // at N = 32 two random stages of the lane check keep the run short
          check_a = 11 + fault_rng.below(9);
          check_b = 11 + (check_a - 11 + 1 + fault_rng.below(8)) % 9;
          for (int s = 11; s <= 19; s++)
            if (n == 8 || s == check_a || s == check_b) out_upset_one(OSITE_LANE, s, 0);
          out_upset_one(OSITE_LANE, 1 + fault_rng.below(9), 0, 1);
          for (int i = 0; i < layers; i++) out_upset_one(OSITE_RAW, 0, 1);
          out_upset_one(OSITE_RAW, 0, 1, 1);
          out_report(OSITE_LANE, 9, 1);
          out_report(OSITE_LANE, 9, 11);
          out_report(OSITE_RAW, 1);
        end
        "upset_out_flags": begin
          // the half flag marks the end of a RAW pixel
          for (int f = 0; f < 4; f++)
            for (int i = f == 2 ? 1 : 0; i < 2; i++) out_upset_one(OSITE_META, f, i);
          out_report(OSITE_META, 4);
        end
        "upset_out_buf": begin
          for (int f = 0; f < 4; f++) for (int i = 0; i < layers; i++) out_upset_one(OSITE_BUF, f, i % 2 == 1 || (n == 32 && f >= 2));
          out_report(OSITE_BUF, 4);
        end
        "upset_out_wreg": begin
          for (int f = 0; f < 4; f++) for (int i = 0; i < layers; i++) out_upset_one(OSITE_WREG, f, i % 2 == 1 || (n == 32 && f % 2 == 1));
          out_report(OSITE_WREG, 4);
          mnt_report::note($sformatf("strobed bytes outside the output from flipped beats: %0d, wrong bytes left under fault_o: %0d", out_stray, out_left_wrong));
        end
        "upset_out_meet", "upset_out_abort": begin
          if (name == "upset_out_meet") begin
            for (int i = 0; i < 2; i++) out_meet_abort(i == 1, 0);
            for (int i = 0; i < layers; i++) out_meet_drain();
          end else
            for (int mode = 1; mode < 4; mode++)
              for (int i = 0; i < layers; i++) out_meet_abort(i == 1, mode);
          mnt_report::note("output upsets: case, made, ended as expected, wrong");
          for (int mode = 0; mode < 4; mode++)
            if ((mode == 0) == (name == "upset_out_meet"))
              mnt_report::note($sformatf("  %-34s %4d %4d %4d", out_meet_name(mode),
                                         out_made[OSITE_WREG][8+mode],
                                         out_outcome[OSITE_WREG][8+mode][1],
                                         out_outcome[OSITE_WREG][8+mode][2]));
          if (name == "upset_out_meet")
            mnt_report::note($sformatf("  %-34s %4d %4d %4d", "lane and drain",
                                       out_made[OSITE_LANE][0], out_outcome[OSITE_LANE][0][0],
                                       out_outcome[OSITE_LANE][0][2]));
        end
        "upset_out_force": begin
          for (int f = 0; f < 3; f++) for (int i = 0; i < layers; i++) out_upset_one(OSITE_FORCE, f, 0);
          out_report(OSITE_FORCE, 3);
        end
        default: mnt_report::error($sformatf("unknown output upset test %s", name));
      endcase
      end_checks();
    endtask

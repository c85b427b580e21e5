    mnt_err_watch meet_errs;
    tb_time meet_abort_t;
    tb_time meet_drain_t;
    tb_time meet_vrd_t[$];
    int meet_index;

    task meet_start();
      if (meet_errs != null) return;
      meet_errs = new();
      axi.observers.push_back(meet_errs);
      axi.timing = new();
      meet_index = 0;
      fork
        meet_watch();
      join_none
    endtask

    // access phase of a CTRL.ABORT write, verdict takes and the first drain fault of a layer
    task meet_watch();
      forever begin
        @(posedge sys.clk);
        if (apb_vif.psel === 1'b1 && apb_vif.penable === 1'b1 && apb_vif.pwrite === 1'b1 &&
            apb_vif.pready === 1'b1 && apb_vif.paddr == REG_CTRL && apb_vif.pwdata[CTRL_ABORT])
          meet_abort_t = $time;
        if (probe.vrd_valid === 1'b1 && probe.vrd_ready === 1'b1) meet_vrd_t.push_back($time);
        if (tb.dut.out_cmd_drain_fault === 1'b1 && meet_drain_t == 0) meet_drain_t = $time;
      end
    endtask

    function int meet_cycles(tb_time later, tb_time earlier);
      return int'((longint'(later) - longint'(earlier)) / longint'(period));
    endfunction

    function bit [3:0] meet_code(bit write, bit [1:0] resp);
      if (write) return resp == RESP_SLVERR ? CODE_WR_SLVERR : CODE_WR_DECERR;
      return resp == RESP_SLVERR ? CODE_RD_SLVERR : CODE_RD_DECERR;
    endfunction

    function void meet_clear();
      meet_errs.clear();
      meet_abort_t = 0;
      meet_drain_t = 0;
      meet_vrd_t.delete();
    endfunction

    // LAYER_STATUS and ERR_ADDR of the layer that just ended, against the cause the interface
    // gives for the meeting; ERR_ADDR is then taken as read so that one miss does not spread
    task meet_status(mnt_layer l, bit [3:0] want, bit [2:0] client, bit [31:0] addr, string what);
      bit [31:0] lstat, ea;
      rd(REG_LAYER_STATUS, lstat);
      rd(REG_ERR_ADDR, ea);
      mnt_report::check(
          lstat[LSTAT_CODE_LSB+:LSTAT_CODE_W] == want &&
              lstat[LSTAT_CLIENT_LSB+:LSTAT_CLIENT_W] == client && ea == addr,
          $sformatf(
              "%s, %s: code %s client %0d ERR_ADDR %h, expected %s client %0d ERR_ADDR %h",
              l.name, what, code_name(lstat[3:0]), lstat[10:8], ea, code_name(want), client, addr));
      err_addr = ea;
    endtask

    function void meet_range(bit [31:0] a, bit write);
      mnt_err_range range;
      range = new(a, a + n, write, write ? RESP_DECERR : RESP_SLVERR);
      axi.err_ranges.push_back(range);
    endfunction

    function void meet_plant(mnt_layer l, bit write);
      mnt_model m;
      m = l.model;
      if (write) meet_range(m.out_addr(0, (m.npix - 12) / l.cfg.w_out, (m.npix - 12) % l.cfg.w_out), 1);
      else meet_range(m.in_addr(0, l.cfg.h_in / 2, 0), 0);
    endfunction

    // CTRL.ABORT from 3 cycles before an error response to 2 cycles after it. An ABORT two cycles
    // after the response or later leaves the code of the bus error.
    task meet_abort_sweep(bit write);
      mnt_layer_cfg shape;
      mnt_layer l;
      tb_time t_err;
      longint target;
      int rel, offset, same;
      bit measured;
      bit [3:0] code, want;
      string what;
      code = write ? CODE_WR_DECERR : CODE_RD_SLVERR;
      shape = new_cfg();
      shape.set_conv(n, n, 1, 1, 0, 16, 16);
      place(shape);

      // the response cycle without abort, the same in every copy
      l = cov_twin(shape, meet_index++);
      meet_plant(l, write);
      meet_clear();
      push(l);
      finish_layer(l, code);
      axi.err_ranges.delete();
      if (hung) begin
        recover();
        return;
      end
      t_err = write ? meet_errs.wr_t : meet_errs.rd_t;
      rel = meet_cycles(t_err, l.t_desc_accept);
      measured = t_err != 0;
      mnt_report::check(measured, $sformatf("%s: no error response", l.name));
      mnt_report::note($sformatf("%s: error response %0d cycles after the descriptor read", l.name,
                                 rel));
      wr(REG_CTRL, 32'h1 << CTRL_RESUME);

      same = 0;
      for (int aim = -3; measured && aim <= 2; aim++) begin
        l = cov_twin(shape, meet_index++);
        meet_plant(l, write);
        meet_clear();
        push(l);
        wait_started(l);

        // the access phase comes three edges after the call
        target = longint'(l.t_desc_accept) + longint'(rel + aim - 3) * longint'(period);
        while (longint'($time) < target) @(posedge sys.clk);
        wr(REG_CTRL, 32'h1 << CTRL_ABORT);
        wait_end_quiet(l);
        t_err = write ? meet_errs.wr_t : meet_errs.rd_t;
        offset = t_err == 0 ? -99 : meet_cycles(meet_abort_t, t_err);
        if (t_err != 0 && offset == 0) same++;
        want = (t_err != 0 && offset >= 2) ? code : CODE_ABORTED;
        what = t_err == 0 ? "ABORT before any error response" :
            $sformatf("ABORT %0d cycles after the %s error response", offset,
                      write ? "write" : "read");
        mnt_report::note({l.name, ": ", what});
        finish_layer(l, want);
        axi.err_ranges.delete();
        if (hung) begin
          recover();
          continue;
        end
        if (want == CODE_ABORTED) meet_status(l, want, 0, err_addr, what);
        else
          meet_status(l, want, write ? prm::CLIENT_WRITE : meet_errs.rd_id,
                      write ? meet_errs.wr_addr : meet_errs.rd_addr, what);
        wr(REG_CTRL, 32'h1 << CTRL_RESUME);
      end
      mnt_report::check(same > 0, $sformatf(
                        "no ABORT met a %s error response in its cycle", write ? "write" : "read"));

      l = cov_twin(shape, meet_index++);
      push(l);
      finish_layer(l, CODE_OK);
    endtask

    // lets finish_layer find the end, only the bus activity is awaited here
    task wait_end_quiet(mnt_layer l);
      bit [31:0] st;
      repeat (100000) begin
        rd(REG_STATUS, st);
        if (!st[STATUS_BUSY]) return;
      end
    endtask

    task test_meet_err_abort();
      meet_start();
      set_irq_enable(4'h3);
      meet_abort_sweep(0);
      meet_abort_sweep(1);
      end_checks();
    endtask

    // read and write error responses in one cycle. A run without errors gives the cycle of every
    // input read and of the first write response, and the write latency then moves that response
    // onto the read of a chosen input word, one cycle either side as well.
    task test_meet_rd_wr_err();
      mnt_layer_cfg shape;
      mnt_layer l;
      mnt_model m;
      bit [31:0] word, out;
      tb_time t_word, t_b;
      int base_lat, lat, same;
      bit found, read_first;
      bit [3:0] want;
      string what;
      meet_start();
      set_irq_enable(4'h3);
      base_lat = 8;
      axi.timing.blat_min = base_lat;
      axi.timing.blat_max = base_lat;
      shape = new_cfg();
      shape.set_conv(n, n, 1, 1, 0, n == 8 ? 40 : 48, n == 8 ? 40 : 48);
      place(shape);

      l = cov_twin(shape, meet_index++);
      meet_clear();
      push(l);
      finish_layer(l, CODE_OK);
      t_b = meet_errs.b_t;

      // the first input word read at least 4 cycles after the first write response
      found = 0;
      word = 0;
      t_word = 0;
      m = l.model;
      for (int y = 0; y < l.cfg.h_in && !found; y++)
      for (int x = 0; x < l.cfg.w_in && !found; x++)
      if (meet_errs.rd_at.exists(m.in_addr(0, y, x)) &&
          meet_errs.rd_at[m.in_addr(0, y, x)] >= t_b + 4 * period) begin
        found = 1;
        word = m.in_addr(0, y, x) - l.cfg.in_base;
        t_word = meet_errs.rd_at[m.in_addr(0, y, x)];
        mnt_report::note($sformatf(
                         "input (%0d, %0d) is read %0d cycles after the first write response",
                         y, x, meet_cycles(t_word, t_b)));
      end
      mnt_report::check(t_b != 0 && found, "no input read after the first write response");

      same = 0;
      for (int shift = -1; found && shift <= 1; shift++) begin
        lat = base_lat + meet_cycles(t_word, t_b) + shift;
        axi.timing.blat_min = lat;
        axi.timing.blat_max = lat;
        l = cov_twin(shape, meet_index++);
        out = l.cfg.out_base;
        meet_range(l.cfg.in_base + word, 0);
        meet_range(out, 1);
        meet_clear();
        push(l);
        wait_started(l);
        wait_end_quiet(l);
        mnt_report::check(meet_errs.rd_t != 0 || meet_errs.wr_t != 0, $sformatf(
                          "%s: no error response", l.name));
        read_first = meet_errs.rd_t != 0 && (meet_errs.wr_t == 0 || meet_errs.rd_t <= meet_errs.wr_t);
        if (meet_errs.rd_t != 0 && meet_errs.rd_t == meet_errs.wr_t) same++;
        what = $sformatf("write latency %0d, write error response %0d cycles after the read error",
                         lat, meet_cycles(meet_errs.wr_t, meet_errs.rd_t));
        mnt_report::note({l.name, ": ", what});
        want = read_first ? meet_code(0, meet_errs.rd_resp) : meet_code(1, meet_errs.wr_resp);
        finish_layer(l, want);
        axi.err_ranges.delete();
        if (hung) begin
          recover();
          continue;
        end
        if (read_first) meet_status(l, want, meet_errs.rd_id, meet_errs.rd_addr, what);
        else meet_status(l, want, prm::CLIENT_WRITE, meet_errs.wr_addr, what);
        wr(REG_CTRL, 32'h1 << CTRL_RESUME);
      end
      mnt_report::check(same > 0, "no read and write error response met in one cycle");

      axi.timing = new();
      l = cov_twin(shape, meet_index++);
      push(l);
      finish_layer(l, CODE_OK);
      end_checks();
    endtask

    // copy of a placed layer for the fault tests, as cov_twin places it
    function mnt_layer meet_fault_twin(mnt_layer_cfg t, int index);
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
      return fault_commit(cfg);
    endfunction

    // a drain fault of tile 0 and the CORRECTED verdict of tile 1 in one cycle. The drain fault
    // waits for the write responses of the requests before the failing pixel, so the write
    // latency moves it onto the verdict.
    mnt_layer_cfg meet_shape;

    task meet_log_run(int lat, output int offset, output bit ok);
      mnt_layer l;
      mnt_fault_model m;
      mnt_fault f;
      logic [31:0] old, now;
      bit [3:0] code;
      bit [2:0] kind;
      bit [31:0] e1, e3;
      int pixel, reads, prior, at_vrd, at_drain;
      ok = 0;
      offset = 0;
      // the requests before the pixel stay within the outstanding writes, so that the drain fault
      // moves one cycle per cycle of latency
      pixel = n == 8 ? 5 * n : 100;
      axi.timing.blat_min = lat;
      axi.timing.blat_max = lat;
      l = meet_fault_twin(meet_shape, meet_index++);
      m = fault_model(l);
      f = fault_new(l, SITE_ACC_SUM, 0, 1, 0, 3, 0, 2, FK_ADD);
      f.add_value = 1000;
      fault_add(f);
      meet_clear();
      prior = fault_inj.retry_jobs;
      fault_push(l);

      // corrupt the drain read of the chosen pixel of tile 0
      repeat (200000) begin
        @(negedge sys.clk);
        if (m.observed.exists(0)) break;
      end
      reads = 0;
      repeat (4000) begin
        @(negedge sys.clk);
        if (tb.dut.out_acc_rd_en === 1'b1) begin
          reads++;
          if (reads == pixel + 1) break;
        end
      end
      repeat (prm::ACC_RD_LAT) @(negedge sys.clk);
      tb.inject.corrupt_read(0, 3, old, now);
      m.drain_tile.push_back(0);
      m.drain_pixel.push_back(pixel);
      fault_end(l, code, prior);
      fault_done(f);
      mnt_report::check(code == CODE_OK, $sformatf("%s: code %s", l.name, code_name(code)));
      if (hung) begin
        recover();
        return;
      end

      // the second verdict taken is the first attempt of tile 1
      if (meet_drain_t == 0 || meet_vrd_t.size() < 2) begin
        mnt_report::error($sformatf("%s: drain fault or verdict of tile 1 not seen", l.name));
        return;
      end
      offset = meet_cycles(meet_vrd_t[1], meet_drain_t);
      mnt_report::note($sformatf(
                       "%s: write latency %0d, verdict of tile 1 %0d cycles after the drain fault of tile 0",
                       l.name, lat, offset));
      at_vrd = -1;
      at_drain = -1;
      foreach (fault_log[i]) begin
        e1 = fault_log[i][63:32];
        e3 = fault_log[i][127:96];
        kind = e1[LOG_KIND_LSB+:VRD_W];
        if (kind == VRD_CORRECTED && e1[prm::LAYER_TILE_W-1:0] == 1 && at_vrd < 0) at_vrd = i;
        if (kind == VRD_CHECKER && e1[prm::LAYER_TILE_W-1:0] == 0 &&
            e3 == 32'h1 << CHK_SRC_DRAIN && at_drain < 0)
          at_drain = i;
      end
      mnt_report::check(
          at_vrd >= 0 && at_drain >= 0 && (at_vrd < at_drain) == (offset <= 0), $sformatf(
          "%s: verdict entry %0d and drain-fault entry %0d of the log, verdict %0d cycles after the drain fault",
          l.name, at_vrd, at_drain, offset));
      ok = 1;
    endtask

    task test_meet_log_order();
      int lat, offset, last, runs, met;
      bit ok;
      meet_start();
      fault_start();
      set_irq_enable(4'hf);
      meet_shape = new_cfg();
      meet_shape.set_conv(n, n, 3, 1, 1, n == 8 ? 16 : 24, n == 8 ? 16 : 24);
      place(meet_shape);

      // latency steps of the offset seen until the two meet, then one cycle either side
      lat = 2;
      met = -1;
      for (runs = 0; runs < 8 && met < 0; runs++) begin
        meet_log_run(lat, offset, ok);
        if (!ok) break;
        if (offset == 0) met = lat;
        else if (offset < 0 && lat + offset < 1) lat = 1;
        else if (runs > 0 && (offset < 0) != (last < 0)) lat = lat + offset / 2;
        else lat = lat + offset;
        last = offset;
      end
      mnt_report::check(met >= 0, "no verdict met a drain fault in its cycle");
      if (met >= 0) begin
        meet_log_run(met - 1, offset, ok);
        meet_log_run(met + 1, offset, ok);
      end
      axi.timing = new();
      end_checks();
    endtask

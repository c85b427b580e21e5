package tb_dma_pkg;

  localparam int WMAX = 256;
  localparam int SMAX = 32;
  localparam int AXI_BEATS_MAX = 16;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  typedef logic [WMAX-1:0] word_t;
  typedef logic [SMAX-1:0] strb_t;

  typedef struct packed {
    logic [3:0]  id;
    logic [31:0] addr;
    logic [7:0]  len;
    logic [7:0]  beat;
    logic [63:0] ready;
  } rburst_t;

  typedef struct packed {
    logic [31:0] addr;
    logic [7:0]  len;
    logic [7:0]  beat;
    logic [1:0]  resp;
  } wburst_t;

  typedef struct packed {
    logic [1:0]  resp;
    logic [31:0] addr;
    logic [63:0] ready;
  } bresp_t;

  typedef struct packed {
    word_t data;
    strb_t strb;
    logic  last;
  } wearly_t;

  typedef struct packed {
    logic [1:0]  resp;
    logic [3:0]  id;
    logic [31:0] addr;
  } report_t;

  typedef struct packed {
    logic [31:0] addr;
    logic [7:0]  len;
  } burst_t;

  typedef struct packed {
    word_t data;
    logic  last;
    logic  err;
  } rbeat_t;

  typedef struct packed {
    logic [31:0] addr;
    word_t       data;
    strb_t       strb;
  } wbeat_t;

  // xorshift, identical sequence on every simulator
  class tb_rng;
    logic [63:0] state;

    function new(logic [63:0] seed);
      state = seed ^ 64'h9E37_79B9_7F4A_7C15;
      if (state == 0) state = 64'h1;
    endfunction

    function logic [63:0] next();
      state = state ^ (state << 13);
      state = state ^ (state >> 7);
      state = state ^ (state << 17);
      return state;
    endfunction

    function int unsigned range(int unsigned lo, int unsigned hi);
      logic [63:0] r;
      r = next();
      return lo + int'(r % 64'(hi - lo + 1));
    endfunction

    function bit chance(int unsigned pct);
      return range(0, 99) < pct;
    endfunction

    function word_t word();
      word_t w;
      for (int k = 0; k < WMAX / 64; k++) w[k*64+:64] = next();
      return w;
    endfunction
  endclass

  // contents of memory never written, a function of the beat address only
  function automatic word_t mem_default(longint unsigned beat);
    word_t w;
    logic [63:0] z;
    for (int k = 0; k < WMAX / 64; k++) begin
      z = 64'(beat) * 64'd4 + 64'(k) + 64'h1234_5678;
      z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
      z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
      w[k*64+:64] = z ^ (z >> 31);
    end
    return w;
  endfunction

  // 4 KiB split, worked out from byte counts
  function automatic void split_request(input logic [31:0] addr, input int len, input int nbytes,
                                        ref burst_t out[$]);
    int unsigned page_off;
    int unsigned room;
    burst_t b;
    page_off = addr % 4096;
    room = (4096 - page_off) / nbytes;
    if (len + 1 <= room) begin
      b.addr = addr;
      b.len  = 8'(len);
      out.push_back(b);
    end else begin
      b.addr = addr;
      b.len  = 8'(room - 1);
      out.push_back(b);
      b.addr = addr + room * nbytes;
      b.len  = 8'(len - room);
      out.push_back(b);
    end
  endfunction

  class tb_sb;
    int nbytes;
    int errors;
    int shown;
    string scenario;

    // read expectations per client
    rbeat_t rd_exp[4][$];
    burst_t ar_exp[4][$];
    int rd_model_beats[4];
    int rd_dut_beats[4];

    // write expectations
    logic [31:0] wr_req_addr[$];
    int wr_req_len[$];
    int wr_req_fed[$];
    int rd_err_drops;
    burst_t aw_exp[$];
    wbeat_t w_exp[$];
    int done_bursts[$];
    int bursts_pushed;
    int bursts_responded;
    longint last_b_cycle;
    int done_lat_max;
    word_t image[longint unsigned];
    logic [1:0] wr_err_map[longint unsigned];
    logic [1:0] rd_err_map[longint unsigned];

    // error reports
    report_t rd_err_exp[$];
    report_t wr_err_exp[$];
    int reports_seen;

    // stimulus actually exercised, over the whole run
    int total_rd_splits;
    int total_wr_splits;
    int total_dones;

    function new(int nbytes);
      this.nbytes = nbytes;
      errors = 0;
      shown = 0;
      scenario = "";
    endfunction

    function void fail(string msg);
      errors++;
      if (shown < 20) begin
        shown++;
        $error("dma %s: %s", scenario, msg);
      end
    endfunction

    function logic [1:0] rd_resp_of(longint unsigned beat);
      if (rd_err_map.exists(beat)) return rd_err_map[beat];
      return RESP_OKAY;
    endfunction

    function logic [1:0] wr_resp_of(logic [31:0] addr, int len);
      for (int k = 0; k <= len; k++) begin
        longint unsigned beat = longint'(addr / nbytes) + k;
        if (wr_err_map.exists(beat)) return wr_err_map[beat];
      end
      return RESP_OKAY;
    endfunction

    // read side
    function void rd_request(int client, logic [31:0] addr, int len, word_t data[$]);
      burst_t parts[$];
      rbeat_t e;
      split_request(addr, len, nbytes, parts);
      if (parts.size() > 1) total_rd_splits++;
      foreach (parts[k]) ar_exp[client].push_back(parts[k]);
      for (int k = 0; k <= len; k++) begin
        e.data = data[k];
        e.last = (k == len);
        e.err  = rd_resp_of(longint'(addr / nbytes) + k) [1];
        rd_exp[client].push_back(e);
      end
    endfunction

    function void ar_seen(int id, logic [31:0] addr, int len, int size, int burst, int shift);
      burst_t e;
      if (id > 3) begin
        fail($sformatf("arid %0d is not a read client", id));
        return;
      end
      if (size != shift || burst != 1) fail($sformatf("ar size %0d burst %0d", size, burst));
      if (ar_exp[id].size() == 0) begin
        fail($sformatf("unexpected ar id %0d addr %h len %0d", id, addr, len));
        return;
      end
      e = ar_exp[id].pop_front();
      if (e.addr != addr || int'(e.len) != len)
        fail($sformatf("ar id %0d got %h/%0d expected %h/%0d", id, addr, len, e.addr, e.len));
    endfunction

    function void rd_beat(int client, word_t data, logic last, logic err, int nbits);
      rbeat_t e;
      word_t  mask;
      rd_dut_beats[client]++;
      if (rd_exp[client].size() == 0) begin
        fail($sformatf("client %0d got a beat it did not request", client));
        return;
      end
      e = rd_exp[client].pop_front();
      mask = (nbits >= WMAX) ? '1 : ((word_t'(1) << nbits) - 1);
      if ((e.data & mask) !== (data & mask))
        fail($sformatf("client %0d data %h expected %h", client, data & mask, e.data & mask));
      if (e.last !== last) fail($sformatf("client %0d last %b expected %b", client, last, e.last));
      if (e.err !== err) fail($sformatf("client %0d err %b expected %b", client, err, e.err));
    endfunction

    // write side
    function void wr_request(logic [31:0] addr, int len);
      burst_t parts[$];
      split_request(addr, len, nbytes, parts);
      if (parts.size() > 1) total_wr_splits++;
      foreach (parts[k]) begin
        aw_exp.push_back(parts[k]);
        if (wr_resp_of(parts[k].addr, int'(parts[k].len)) != RESP_OKAY) begin
          report_t r;
          r.resp = wr_resp_of(parts[k].addr, int'(parts[k].len));
          r.id   = 4'd0;
          r.addr = parts[k].addr;
          wr_err_exp.push_back(r);
        end
      end
      bursts_pushed += parts.size();
      done_bursts.push_back(bursts_pushed);
      wr_req_addr.push_back(addr);
      wr_req_len.push_back(len);
      wr_req_fed.push_back(0);
    endfunction

    function void wr_beat(word_t data, strb_t strb, int nbits);
      wbeat_t e;
      longint unsigned beat;
      word_t old;
      if (wr_req_addr.size() == 0) begin
        fail("write beat without a request");
        return;
      end
      e.addr = wr_req_addr[0] + wr_req_fed[0] * nbytes;
      e.data = data;
      e.strb = strb;
      w_exp.push_back(e);
      beat = longint'(e.addr / nbytes);
      old  = image.exists(beat) ? image[beat] : mem_default(beat);
      for (int b = 0; b < nbytes; b++) if (strb[b]) old[b*8+:8] = data[b*8+:8];
      image[beat] = old;
      wr_req_fed[0]++;
      if (wr_req_fed[0] == wr_req_len[0] + 1) begin
        void'(wr_req_addr.pop_front());
        void'(wr_req_len.pop_front());
        void'(wr_req_fed.pop_front());
      end
    endfunction

    function void aw_seen(logic [31:0] addr, int len, int id, int size, int burst, int shift);
      burst_t e;
      if (id != 0 || size != shift || burst != 1)
        fail($sformatf("aw id %0d size %0d burst %0d", id, size, burst));
      if (aw_exp.size() == 0) begin
        fail($sformatf("unexpected aw %h len %0d", addr, len));
        return;
      end
      e = aw_exp.pop_front();
      if (e.addr != addr || int'(e.len) != len)
        fail($sformatf("aw got %h/%0d expected %h/%0d", addr, len, e.addr, e.len));
    endfunction

    function void w_seen(logic [31:0] addr, word_t data, strb_t strb, int nbits);
      wbeat_t e;
      word_t  mask;
      strb_t  smask;
      if (w_exp.size() == 0) begin
        fail($sformatf("unexpected w beat at %h", addr));
        return;
      end
      e = w_exp.pop_front();
      mask = (nbits >= WMAX) ? '1 : ((word_t'(1) << nbits) - 1);
      smask = (nbytes >= SMAX) ? '1 : ((strb_t'(1) << nbytes) - 1);
      if (e.addr != addr) fail($sformatf("w beat for %h expected %h", addr, e.addr));
      if ((e.data & mask) !== (data & mask)) fail($sformatf("w data at %h differs", addr));
      if ((e.strb & smask) !== (strb & smask))
        fail($sformatf("w strobe at %h %h expected %h", addr, strb & smask, e.strb & smask));
    endfunction

    function void b_seen(longint cycle);
      bursts_responded++;
      last_b_cycle = cycle;
    endfunction

    function void done_seen(longint cycle);
      if (done_bursts.size() == 0) begin
        fail("write done without a request");
        return;
      end
      if (bursts_responded < done_bursts[0])
        fail($sformatf("write done after %0d of %0d responses", bursts_responded, done_bursts[0]));
      else if (cycle - last_b_cycle > done_lat_max)
        fail($sformatf("write done %0d cycles after its response", cycle - last_b_cycle));
      void'(done_bursts.pop_front());
      total_dones++;
    endfunction

    // error reports
    function void report_seen(logic [3:0] code, logic [2:0] client, logic [31:0] addr,
                              logic [3:0] code_rd_slv, logic [3:0] code_rd_dec,
                              logic [3:0] code_wr_slv, logic [3:0] code_wr_dec, int client_write);
      report_t e;
      logic [3:0] want;
      reports_seen++;
      if (code == code_rd_slv || code == code_rd_dec) begin
        if (rd_err_exp.size() == 0) begin
          fail($sformatf("read error report %0d at %h not expected", code, addr));
          return;
        end
        e = rd_err_exp.pop_front();
        want = (e.resp == RESP_DECERR) ? code_rd_dec : code_rd_slv;
        if (code != want || client != 3'(e.id) || addr != e.addr)
          fail($sformatf(
               "read error report %0d/%0d/%h expected %0d/%0d/%h",
               code,
               client,
               addr,
               want,
               e.id,
               e.addr
               ));
      end else if (code == code_wr_slv || code == code_wr_dec) begin
        if (wr_err_exp.size() == 0) begin
          fail($sformatf("write error report %0d at %h not expected", code, addr));
          return;
        end
        e = wr_err_exp.pop_front();
        want = (e.resp == RESP_DECERR) ? code_wr_dec : code_wr_slv;
        if (code != want || int'(client) != client_write || addr != e.addr)
          fail($sformatf(
               "write error report %0d/%0d/%h expected %0d/%0d/%h",
               code,
               client,
               addr,
               want,
               client_write,
               e.addr
               ));
      end else begin
        fail($sformatf("error report with code %0d", code));
      end
    endfunction

    // the model saw a read beat with an error
    function void rd_err_emitted(report_t r);
      rd_err_exp.push_back(r);
    endfunction

    // a read error whose report gave way to a write error that had waited long
    function void rd_err_dropped();
      if (rd_err_exp.size() == 0) begin
        fail("read error report dropped without a read error");
        return;
      end
      void'(rd_err_exp.pop_front());
      rd_err_drops++;
    endfunction

    function bit busy();
      int n = 0;
      for (int c = 0; c < 4; c++) n += rd_exp[c].size() + ar_exp[c].size();
      return n > 0 || aw_exp.size() > 0 || w_exp.size() > 0 || done_bursts.size() > 0 ||
          rd_err_exp.size() > 0 || wr_err_exp.size() > 0 || wr_req_addr.size() > 0;
    endfunction

    function void end_checks(string where);
      for (int c = 0; c < 4; c++) begin
        if (rd_exp[c].size() != 0)
          fail($sformatf("%s: client %0d missing %0d beats", where, c, rd_exp[c].size()));
        if (ar_exp[c].size() != 0)
          fail($sformatf("%s: client %0d missing %0d bursts", where, c, ar_exp[c].size()));
        if (rd_model_beats[c] != rd_dut_beats[c])
          fail($sformatf(
               "%s: client %0d bus beats %0d delivered %0d",
               where,
               c,
               rd_model_beats[c],
               rd_dut_beats[c]
               ));
      end
      if (aw_exp.size() != 0) fail($sformatf("%s: %0d write bursts missing", where, aw_exp.size()));
      if (w_exp.size() != 0) fail($sformatf("%s: %0d write beats missing", where, w_exp.size()));
      if (done_bursts.size() != 0)
        fail($sformatf("%s: %0d done pulses missing", where, done_bursts.size()));
      if (rd_err_exp.size() != 0)
        fail($sformatf("%s: %0d read error reports missing", where, rd_err_exp.size()));
      if (wr_err_exp.size() != 0)
        fail($sformatf("%s: %0d write error reports missing", where, wr_err_exp.size()));
      if (wr_req_addr.size() != 0) fail($sformatf("%s: write data short", where));
    endfunction

    // drop what an abort or a reset cancelled
    function void flush();
      for (int c = 0; c < 4; c++) begin
        rd_exp[c].delete();
        ar_exp[c].delete();
        rd_model_beats[c] = 0;
        rd_dut_beats[c]   = 0;
      end
      aw_exp.delete();
      w_exp.delete();
      done_bursts.delete();
      wr_req_addr.delete();
      wr_req_len.delete();
      wr_req_fed.delete();
      rd_err_exp.delete();
      wr_err_exp.delete();
      image.delete();
      bursts_pushed = 0;
      bursts_responded = 0;
      last_b_cycle = 0;
    endfunction
  endclass

  // axi slave memory with random latency, backpressure, interleaving and error injection
  class tb_axi_mem;
    int nbytes;
    int nbits;
    int shift;
    tb_rng rng;
    tb_sb sb;
    word_t mem[longint unsigned];

    // knobs
    int lat_min = 1;
    int lat_max = 1;
    int b_min = 1;
    int b_max = 1;
    int arready_pct = 100;
    int awready_pct = 100;
    int wready_pct = 100;
    int bready_delay_pct = 0;
    int rgap_pct = 0;
    bit interleave = 1;
    bit w_early = 0;

    // state
    rburst_t rpend[$];
    wburst_t wpend[$];
    wearly_t wearly[$];
    bresp_t bpend[$];
    int rcur;
    longint cycle;
    int rd_out;
    int wr_out;
    int rd_out_max;
    int wr_out_max;
    int r_beats;

    // outputs
    logic arready;
    logic awready;
    logic wready;
    logic rvalid;
    logic [3:0] rid;
    word_t rdata;
    logic [1:0] rresp;
    logic rlast;
    logic bvalid;
    logic [1:0] bresp;
    int rsel;

    function new(int nbytes, int shift, tb_rng rng, tb_sb sb);
      this.nbytes = nbytes;
      this.nbits = 8 * nbytes;
      this.shift = shift;
      this.rng = rng;
      this.sb = sb;
      reset();
    endfunction

    function void reset();
      rpend.delete();
      wpend.delete();
      wearly.delete();
      bpend.delete();
      rcur = -1;
      rd_out = 0;
      wr_out = 0;
      arready = 0;
      awready = 0;
      wready = 0;
      rvalid = 0;
      bvalid = 0;
      rid = 0;
      rdata = 0;
      rresp = 0;
      rlast = 0;
      bresp = 0;
      rsel = -1;
    endfunction

    function word_t peek(longint unsigned beat);
      if (mem.exists(beat)) return mem[beat];
      return mem_default(beat);
    endfunction

    function bit quiet();
      return rpend.size() == 0 && wpend.size() == 0 && bpend.size() == 0 && wearly.size() == 0;
    endfunction

    function void apply_w(longint now, word_t wdata, strb_t wstrb, logic wlast);
      wburst_t b = wpend[0];
      logic [31:0] addr = b.addr + b.beat * nbytes;
      longint unsigned beat = longint'(addr / nbytes);
      word_t w = peek(beat);
      sb.w_seen(addr, wdata, wstrb, nbits);
      for (int k = 0; k < nbytes; k++) if (wstrb[k]) w[k*8+:8] = wdata[k*8+:8];
      mem[beat] = w;
      if (wlast !== (b.beat == b.len))
        sb.fail($sformatf("wlast %b on beat %0d of %0d", wlast, b.beat, b.len));
      if (b.beat == b.len) begin
        bresp_t r;
        r.resp  = b.resp;
        r.addr  = b.addr;
        r.ready = 64'(now + rng.range(b_min, b_max));
        bpend.push_back(r);
        void'(wpend.pop_front());
      end else begin
        wpend[0].beat = b.beat + 1;
      end
    endfunction

    // transfers of the cycle that just ended
    function void sample (longint now, logic arvalid, logic [3:0] arid, logic [31:0] araddr,
                          logic [7:0] arlen, logic [2:0] arsize, logic [1:0] arburst, logic awvalid,
                          logic [3:0] awid, logic [31:0] awaddr, logic [7:0] awlen,
                          logic [2:0] awsize, logic [1:0] awburst, logic wvalid, word_t wdata,
                          strb_t wstrb, logic wlast, logic rready, logic bready);
      cycle = now;
      if (arvalid && arready) begin
        rburst_t b;
        b.id = arid;
        b.addr = araddr;
        b.len = arlen;
        b.beat = 0;
        b.ready = 64'(now + rng.range(lat_min, lat_max));
        rpend.push_back(b);
        rd_out++;
        if (rd_out > rd_out_max) rd_out_max = rd_out;
        sb.ar_seen(int'(arid), araddr, int'(arlen), int'(arsize), int'(arburst), shift);
      end
      if (awvalid && awready) begin
        wburst_t b;
        b.addr = awaddr;
        b.len  = awlen;
        b.beat = 0;
        b.resp = sb.wr_resp_of(awaddr, int'(awlen));
        wpend.push_back(b);
        wr_out++;
        if (wr_out > wr_out_max) wr_out_max = wr_out;
        sb.aw_seen(awaddr, int'(awlen), int'(awid), int'(awsize), int'(awburst), shift);
      end
      while (wearly.size() > 0 && wpend.size() > 0) begin
        wearly_t e = wearly.pop_front();
        apply_w(now, e.data, e.strb, e.last);
      end
      if (wvalid && wready) begin
        if (wpend.size() == 0) begin
          wearly_t e;
          if (!w_early) sb.fail("w beat before its address");
          e.data = wdata;
          e.strb = wstrb;
          e.last = wlast;
          wearly.push_back(e);
        end else begin
          apply_w(now, wdata, wstrb, wlast);
        end
      end
      if (rvalid && rready) begin
        rburst_t b = rpend[rsel];
        if (rresp != RESP_OKAY) begin
          report_t r;
          r.resp = rresp;
          r.id   = b.id;
          r.addr = b.addr;
          sb.rd_err_emitted(r);
        end
        if (b.id < 4) sb.rd_model_beats[b.id]++;
        r_beats++;
        if (b.beat == b.len) begin
          rpend.delete(rsel);
          rd_out--;
          rcur = -1;
        end else begin
          rpend[rsel].beat = b.beat + 1;
          rcur = int'(b.id);
        end
        rvalid = 0;
      end
      if (bvalid && bready) begin
        void'(bpend.pop_front());
        wr_out--;
        sb.b_seen(now);
        bvalid = 0;
      end
    endfunction

    // drive values for the next cycle
    function void drive();
      int cand [$];
      int first[4];
      arready = rng.chance(arready_pct);
      awready = rng.chance(awready_pct);
      // a slave may take write data ahead of its address
      if (w_early) wready = (wearly.size() < 2 * AXI_BEATS_MAX) && rng.chance(wready_pct);
      else wready = (wpend.size() > 0) && rng.chance(wready_pct);
      if (!bvalid && bpend.size() > 0 && bpend[0].ready <= 64'(cycle) && !rng.chance(
              bready_delay_pct
          )) begin
        bvalid = 1;
        bresp  = bpend[0].resp;
      end
      if (!rvalid && !rng.chance(rgap_pct)) begin
        for (int i = 0; i < 4; i++) first[i] = -1;
        foreach (rpend[k]) begin
          if (rpend[k].id < 4 && first[rpend[k].id] < 0) first[rpend[k].id] = k;
        end
        for (int i = 0; i < 4; i++) begin
          if (first[i] >= 0 && rpend[first[i]].ready <= 64'(cycle)) cand.push_back(first[i]);
        end
        if (cand.size() > 0) begin
          // keep an open burst going unless interleaving
          if (!interleave && rcur >= 0 && first[rcur] >= 0) rsel = first[rcur];
          else if (interleave) rsel = cand[rng.range(0, cand.size()-1)];
          else rsel = cand[0];
          if (rpend[rsel].ready <= 64'(cycle)) begin
            rburst_t b = rpend[rsel];
            longint unsigned beat = longint'(b.addr / nbytes) + b.beat;
            rvalid = 1;
            rid = b.id;
            rdata = peek(beat);
            rresp = sb.rd_resp_of(beat);
            rlast = (b.beat == b.len);
          end
        end
      end
    endfunction
  endclass

  class tb_rd_drv;
    int id;
    int room;
    int out_beats;
    int idle_pct;
    int nbytes;
    bit junk;
    tb_rng rng;
    logic [31:0] addr_q[$];
    int len_q[$];
    logic valid;
    logic [31:0] addr;
    logic [3:0] len;
    longint wait_start;
    longint wait_max;

    function new(int id, int nbytes, tb_rng rng);
      this.id = id;
      this.nbytes = nbytes;
      this.rng = rng;
      room = 64;
      idle_pct = 0;
      flush();
    endfunction

    function void flush();
      addr_q.delete();
      len_q.delete();
      valid = 0;
      out_beats = 0;
      junk = 0;
      wait_max = 0;
    endfunction

    function void add(logic [31:0] a, int l);
      addr_q.push_back(a);
      len_q.push_back(l);
    endfunction

    function void accepted(longint now);
      out_beats += int'(len) + 1;
      valid = 0;
      if (now - wait_start > wait_max) wait_max = now - wait_start;
    endfunction

    function void beat();
      out_beats--;
    endfunction

    function bit empty();
      return !valid && addr_q.size() == 0;
    endfunction

    function void drive(longint now);
      if (valid) return;
      if (junk) begin
        if (rng.chance(60)) begin
          valid = 1;
          addr = 32'(rng.range(0, 32'h00FF_FFFF)) * nbytes;
          len = 4'(rng.range(0, 15));
          wait_start = now;
        end
        return;
      end
      if (addr_q.size() == 0 || rng.chance(idle_pct)) return;
      if (out_beats + len_q[0] + 1 > room) return;
      valid = 1;
      addr = addr_q.pop_front();
      len = 4'(len_q.pop_front());
      wait_start = now;
    endfunction
  endclass

  class tb_wr_drv;
    int nbytes;
    int req_idle_pct;
    int ahead_max;
    int strb_mode;
    int code_bad_pct;
    bit junk;
    tb_rng rng;
    logic [31:0] addr_q[$];
    int len_q[$];
    int owed_q[$];
    logic req_valid;
    logic [31:0] req_addr;
    logic [3:0] req_len;
    logic wd_valid;
    word_t wd_data;
    strb_t wd_strb;
    logic wd_last;
    // bits of the beat's code to flip, bit nbytes is the copy of last
    logic [63:0] code_flip;

    function new(int nbytes, tb_rng rng);
      this.nbytes = nbytes;
      this.rng = rng;
      req_idle_pct = 0;
      ahead_max = 4;
      strb_mode = 0;
      code_bad_pct = 0;
      flush();
    endfunction

    function void flush();
      addr_q.delete();
      len_q.delete();
      owed_q.delete();
      req_valid = 0;
      wd_valid = 0;
      code_flip = '0;
      junk = 0;
    endfunction

    function void add(logic [31:0] a, int l);
      addr_q.push_back(a);
      len_q.push_back(l);
    endfunction

    // every request taken owes its beats, also under abort
    function void req_accepted();
      owed_q.push_back(int'(req_len) + 1);
      req_valid = 0;
    endfunction

    function void wd_accepted();
      wd_valid = 0;
      if (owed_q.size() == 0) return;
      owed_q[0]--;
      if (owed_q[0] == 0) void'(owed_q.pop_front());
    endfunction

    function bit empty();
      return !req_valid && !wd_valid && addr_q.size() == 0 && owed_q.size() == 0;
    endfunction

    function strb_t strobe();
      strb_t s;
      int pick;
      s = '0;
      pick = (strb_mode == 1) ? 0 : int'(rng.range(0, 9));
      if (pick < 6) for (int k = 0; k < nbytes; k++) s[k] = 1'b1;
      else if (pick < 9) s = strb_t'(rng.next());
      return s;
    endfunction

    function void drive();
      if (junk) begin
        if (!req_valid && rng.chance(50)) begin
          req_valid = 1;
          req_addr  = 32'(rng.range(0, 32'h00FF_FFFF)) * nbytes;
          req_len   = 4'(rng.range(0, 15));
        end
      end else if (!req_valid && addr_q.size() > 0 && owed_q.size() < ahead_max && !rng.chance(
              req_idle_pct
          )) begin
        req_valid = 1;
        req_addr  = addr_q.pop_front();
        req_len   = 4'(len_q.pop_front());
      end
      // the client holds every beat it owes, so an owed beat is always offered
      if (!wd_valid && owed_q.size() > 0) begin
        wd_valid  = 1;
        wd_data   = rng.word();
        wd_strb   = strobe();
        wd_last   = (owed_q[0] == 1);
        code_flip = '0;
        if (!junk && rng.chance(code_bad_pct)) code_flip[rng.range(0, nbytes)] = 1'b1;
      end
    endfunction
  endclass

endpackage

module tb_mnt_dma #(
    parameter int N = 8,
    parameter int SEED = 1
);

  import tb_dma_pkg::*;

  `include "mnt_params.vh"
  `include "mnt_regs.vh"

  localparam int WATCHDOG_CYCLES = 4000;
  localparam int PAGE_BYTES = 4096;
  localparam int B_STALL_MAX = 64;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = ~clk;

  // dut ports
  logic [3:0] axi_awid;
  logic [31:0] axi_awaddr;
  logic [7:0] axi_awlen;
  logic [2:0] axi_awsize;
  logic [1:0] axi_awburst;
  logic axi_awvalid;
  logic axi_awready;
  logic [WORD_W-1:0] axi_wdata;
  logic [STRB_W-1:0] axi_wstrb;
  logic axi_wlast;
  logic axi_wvalid;
  logic axi_wready;
  logic [3:0] axi_bid;
  logic [1:0] axi_bresp;
  logic axi_bvalid;
  logic axi_bready;
  logic [3:0] axi_arid;
  logic [31:0] axi_araddr;
  logic [7:0] axi_arlen;
  logic [2:0] axi_arsize;
  logic [1:0] axi_arburst;
  logic axi_arvalid;
  logic axi_arready;
  logic [3:0] axi_rid;
  logic [WORD_W-1:0] axi_rdata;
  logic [1:0] axi_rresp;
  logic axi_rlast;
  logic axi_rvalid;
  logic axi_rready;
  logic cmd_abort;
  logic dma_idle;
  logic [3:0] rd_req_valid;
  logic [3:0] rd_req_ready;
  logic [31:0] rd_req_addr[4];
  logic [3:0] rd_req_len[4];
  logic [3:0] rd_valid;
  logic [WORD_W-1:0] rd_data;
  logic rd_last;
  logic rd_err;
  logic wr_valid;
  logic wr_ready;
  logic [31:0] wr_addr;
  logic [3:0] wr_len;
  logic wr_par;
  logic wd_valid;
  logic wd_ready;
  logic [WORD_W-1:0] wd_data;
  logic [STRB_W-1:0] wd_strb;
  logic wd_last;
  logic [N:0] wd_code;
  logic wd_in_bad;
  logic wd_reg_bad;
  logic wd_reg_bad_cmd;
  logic wr_done;
  logic err_valid;
  logic [3:0] err_code;
  logic [2:0] err_client;
  logic [31:0] err_addr;

  mnt_dma #(
      .N(N)
  ) u_dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .axi_awid_o          (axi_awid),
      .axi_awaddr_o        (axi_awaddr),
      .axi_awlen_o         (axi_awlen),
      .axi_awsize_o        (axi_awsize),
      .axi_awburst_o       (axi_awburst),
      .axi_awvalid_o       (axi_awvalid),
      .axi_awready_i       (axi_awready),
      .axi_wdata_o         (axi_wdata),
      .axi_wstrb_o         (axi_wstrb),
      .axi_wlast_o         (axi_wlast),
      .axi_wvalid_o        (axi_wvalid),
      .axi_wready_i        (axi_wready),
      .axi_bid_i           (axi_bid),
      .axi_bresp_i         (axi_bresp),
      .axi_bvalid_i        (axi_bvalid),
      .axi_bready_o        (axi_bready),
      .axi_arid_o          (axi_arid),
      .axi_araddr_o        (axi_araddr),
      .axi_arlen_o         (axi_arlen),
      .axi_arsize_o        (axi_arsize),
      .axi_arburst_o       (axi_arburst),
      .axi_arvalid_o       (axi_arvalid),
      .axi_arready_i       (axi_arready),
      .axi_rid_i           (axi_rid),
      .axi_rdata_i         (axi_rdata),
      .axi_rresp_i         (axi_rresp),
      .axi_rlast_i         (axi_rlast),
      .axi_rvalid_i        (axi_rvalid),
      .axi_rready_o        (axi_rready),
      .cmd_abort_i         (cmd_abort),
      .dma_idle_o          (dma_idle),
      .cmd_dma_rd_valid_i  (rd_req_valid[CLIENT_DESC]),
      .dma_cmd_rd_ready_o  (rd_req_ready[CLIENT_DESC]),
      .cmd_dma_rd_addr_i   (rd_req_addr[CLIENT_DESC]),
      .cmd_dma_rd_len_i    (rd_req_len[CLIENT_DESC]),
      .out_dma_rd_valid_i  (rd_req_valid[CLIENT_PARAM]),
      .dma_out_rd_ready_o  (rd_req_ready[CLIENT_PARAM]),
      .out_dma_rd_addr_i   (rd_req_addr[CLIENT_PARAM]),
      .out_dma_rd_len_i    (rd_req_len[CLIENT_PARAM]),
      .wgt_dma_rd_valid_i  (rd_req_valid[CLIENT_WGT]),
      .dma_wgt_rd_ready_o  (rd_req_ready[CLIENT_WGT]),
      .wgt_dma_rd_addr_i   (rd_req_addr[CLIENT_WGT]),
      .wgt_dma_rd_len_i    (rd_req_len[CLIENT_WGT]),
      .act_dma_rd_valid_i  (rd_req_valid[CLIENT_ACT]),
      .dma_act_rd_ready_o  (rd_req_ready[CLIENT_ACT]),
      .act_dma_rd_addr_i   (rd_req_addr[CLIENT_ACT]),
      .act_dma_rd_len_i    (rd_req_len[CLIENT_ACT]),
      .dma_cmd_rd_valid_o  (rd_valid[CLIENT_DESC]),
      .dma_out_rd_valid_o  (rd_valid[CLIENT_PARAM]),
      .dma_wgt_rd_valid_o  (rd_valid[CLIENT_WGT]),
      .dma_act_rd_valid_o  (rd_valid[CLIENT_ACT]),
      .dma_rd_data_o       (rd_data),
      .dma_rd_last_o       (rd_last),
      .dma_rd_err_o        (rd_err),
      .out_dma_wr_valid_i  (wr_valid),
      .dma_out_wr_ready_o  (wr_ready),
      .out_dma_wr_addr_i   (wr_addr),
      .out_dma_wr_len_i    (wr_len),
      .out_dma_wr_par_i    (wr_par),
      .out_dma_wd_valid_i  (wd_valid),
      .dma_out_wd_ready_o  (wd_ready),
      .out_dma_wd_data_i   (wd_data),
      .out_dma_wd_strb_i   (wd_strb),
      .out_dma_wd_last_i   (wd_last),
      .out_dma_wd_code_i   (wd_code),
      .dma_out_wd_in_bad_o (wd_in_bad),
      .dma_out_wd_reg_bad_o(wd_reg_bad),
      .dma_out_wr_done_o   (wr_done),
      .dma_cmd_err_valid_o (err_valid),
      .dma_cmd_err_code_o  (err_code),
      .dma_cmd_err_client_o(err_client),
      .dma_cmd_err_addr_o  (err_addr),
      .dma_cmd_wd_reg_bad_o(wd_reg_bad_cmd)
  );

  // environment
  tb_rng rng;
  tb_sb sb;
  tb_axi_mem mem;
  tb_rd_drv rdrv[4];
  tb_wr_drv wdrv;

  longint cycle = 0;
  longint progress_cycle = 0;
  bit watchdog_fired = 0;
  bit running = 0;
  bit abort_phase = 0;
  int tb_errors = 0;
  int cycles_out_of_reset = 0;
  int b_stall = 0;

  // measurement windows
  bit count_window = 0;
  longint window_r_beats = 0;
  longint window_wd_beats = 0;
  longint window_cycles = 0;
  longint wr_req_cycle = -1;
  longint wr_lat_max = 0;
  int rd_grants[4];

  // write data checks: beats taken with a bad code, register flips owed a report
  int code_bad_taken = 0;
  int reg_flips = 0;
  int reg_flips_owed = 0;
  int vote_flips = 0;
  int vote_flips_shown = 0;

  // the request on the port while this is set has its parity inverted
  bit wr_par_flip = 0;
  int par_taken = 0;
  int par_owed = 0;
  int par_reported = 0;

  function automatic void tb_fail(string msg);
    tb_errors++;
    $error("dma %s: %s", sb.scenario, msg);
  endfunction

  // inputs change mid-cycle, away from the sampling edge
  function automatic void drive_outputs();
    axi_arready = mem.arready;
    axi_awready = mem.awready;
    axi_wready = mem.wready;
    axi_rvalid = mem.rvalid;
    axi_rid = mem.rid;
    axi_rdata = mem.rdata[WORD_W-1:0];
    axi_rresp = mem.rresp;
    axi_rlast = mem.rlast;
    axi_bvalid = mem.bvalid;
    axi_bresp = mem.bresp;
    for (int c = 0; c < 4; c++) begin
      rd_req_valid[c] = rdrv[c].valid;
      rd_req_addr[c]  = rdrv[c].addr;
      rd_req_len[c]   = rdrv[c].len;
    end
    wr_valid = wdrv.req_valid;
    wr_addr  = wdrv.req_addr;
    wr_len   = wdrv.req_len;
    wr_par   = ^{wr_addr[31:BEAT_SHIFT], wr_len} ^ wr_par_flip;
    wd_valid = wdrv.wd_valid;
    wd_data  = wdrv.wd_data[WORD_W-1:0];
    wd_strb  = wdrv.wd_strb[STRB_W-1:0];
    wd_last  = wdrv.wd_last;
    for (int b = 0; b < N; b++) wd_code[b] = ^{wd_data[8*b+:8], wd_strb[b]};
    wd_code[N] = wd_last;
    wd_code = wd_code ^ wdrv.code_flip[N:0];
  endfunction

  // everything is sampled with the values of the cycle that ends at this edge
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      if (axi_arvalid !== 1'b0 || axi_awvalid !== 1'b0 || axi_wvalid !== 1'b0 ||
          axi_rready !== 1'b0 || axi_bready !== 1'b0)
        tb_fail("bus not quiet in reset");
      cycles_out_of_reset = 0;
      for (int c = 0; c < 4; c++) rdrv[c].drive(cycle);
      wdrv.drive();
    end else begin
      bit moved;
      moved = (axi_arvalid && axi_arready) || (axi_awvalid && axi_awready) ||
          (axi_wvalid && axi_wready) || (axi_rvalid && axi_rready) ||
          (axi_bvalid && axi_bready) || (|rd_valid) || (|(rd_req_valid & rd_req_ready)) ||
          (wr_valid && wr_ready) || (wd_valid && wd_ready) || wr_done;

      // bus side, read data is never held off once out of reset, and a response only briefly
      cycles_out_of_reset++;
      if (cycles_out_of_reset > 1 && axi_rready !== 1'b1) tb_fail("rready low");
      b_stall = (axi_bvalid && !axi_bready) ? b_stall + 1 : 0;
      if (b_stall == B_STALL_MAX) tb_fail($sformatf("bready low for %0d cycles", B_STALL_MAX));
      if (axi_arvalid && axi_arready && axi_arid < 4) rd_grants[axi_arid]++;
      if (count_window) begin
        window_cycles++;
        if (axi_rvalid && axi_rready) window_r_beats++;
        if (wd_valid && wd_ready) window_wd_beats++;
      end
      mem.sample(cycle, axi_arvalid, axi_arid, axi_araddr, axi_arlen, axi_arsize, axi_arburst,
                 axi_awvalid, axi_awid, axi_awaddr, axi_awlen, axi_awsize, axi_awburst, axi_wvalid,
                 word_t'(axi_wdata), strb_t'(axi_wstrb), axi_wlast, axi_rready, axi_bready);
      if (mem.rd_out > DMA_RD_OUT_MAX) tb_fail($sformatf("%0d reads outstanding", mem.rd_out));
      if (mem.wr_out > DMA_WR_OUT_MAX) tb_fail($sformatf("%0d writes outstanding", mem.wr_out));

      // client side
      if ($countones(rd_valid) > 1) tb_fail("read data to two clients");
      for (int c = 0; c < 4; c++) begin
        if (rd_valid[c]) begin
          sb.rd_beat(c, word_t'(rd_data), rd_last, rd_err, WORD_W);
          rdrv[c].beat();
        end
      end
      if (wr_done) sb.done_seen(cycle);
      if (err_valid && err_code == CODE_REQ_CHECK && int'(err_client) == CLIENT_WRITE &&
          par_owed > 0) begin
        par_owed--;
        par_reported++;
      end else if (err_valid)
        sb.report_seen(err_code, err_client, err_addr, CODE_RD_SLVERR, CODE_RD_DECERR,
                       CODE_WR_SLVERR, CODE_WR_DECERR, CLIENT_WRITE);
      if (u_dut.rd_err_valid && u_dut.wr_err_first) sb.rd_err_dropped();
      if (axi_awvalid && axi_awready && wr_req_cycle >= 0) begin
        if (cycle - wr_req_cycle > wr_lat_max) wr_lat_max = cycle - wr_req_cycle;
        wr_req_cycle = -1;
      end
      if (cmd_abort && abort_phase) begin
        if (rd_req_ready !== 4'hF || wr_ready !== 1'b1)
          tb_fail("a client is held off during abort");
      end
      for (int c = 0; c < 4; c++) begin
        if (rd_req_valid[c] && rd_req_ready[c]) begin
          rdrv[c].accepted(cycle);
          if (!cmd_abort) begin
            word_t data[$];
            data.delete();
            for (int k = 0; k <= int'(rd_req_len[c]); k++)
            data.push_back(mem.peek(longint'(rd_req_addr[c] / N) + k));
            sb.rd_request(c, rd_req_addr[c], int'(rd_req_len[c]), data);
          end
        end
      end
      if (wr_valid && wr_ready) begin
        wdrv.req_accepted();
        if (wr_par_flip) begin
          wr_par_flip = 0;
          par_taken++;
          par_owed++;
        end else if (!cmd_abort) begin
          sb.wr_request(wr_addr, int'(wr_len));
          if (wr_len == 0) wr_req_cycle = cycle;
        end
      end
      // under abort the beats of requests taken before it still go to the model, as the dma
      // sends those of issued bursts
      // a beat taken with a bad code is flagged in that cycle and writes no byte, and outside
      // abort every beat taken goes to the data register
      if (wd_in_bad && !(wd_valid && wd_ready && wdrv.code_flip != 0))
        tb_fail("write data flagged without a bad code");
      if (wd_valid && wd_ready && !cmd_abort && wdrv.code_flip != 0) begin
        if (wd_in_bad !== 1'b1) tb_fail("beat with a bad code taken without a flag");
        code_bad_taken++;
      end
      if (wd_reg_bad) begin
        if (reg_flips_owed == 0) tb_fail("data register flagged without a flip");
        else reg_flips_owed--;
      end
      if (wd_valid && wd_ready) begin
        wdrv.wd_accepted();
        if (!cmd_abort || sb.wr_req_addr.size() > 0)
          sb.wr_beat(word_t'(wd_data), wd_in_bad ? '0 : strb_t'(wd_strb), WORD_W);
      end

      // watchdog
      if (moved || !running) progress_cycle = cycle;
      else if (cycle - progress_cycle > WATCHDOG_CYCLES && !watchdog_fired) begin
        watchdog_fired = 1;
        tb_fail($sformatf("no progress for %0d cycles", WATCHDOG_CYCLES));
      end

      // next cycle
      mem.drive();
      for (int c = 0; c < 4; c++) rdrv[c].drive(cycle);
      wdrv.drive();
    end
  end

  always @(negedge clk) drive_outputs();

  // scenario helpers
  function automatic logic [31:0] pick_addr(logic [31:0] base, int span_pages, int cross_pct,
                                            int len);
    int unsigned page_beats = PAGE_BYTES / N;
    int unsigned page = rng.range(0, span_pages - 1);
    int unsigned beat;
    if (rng.chance(cross_pct)) beat = page_beats - 1 - rng.range(0, (len > 0) ? len - 1 : 0);
    else beat = rng.range(0, page_beats - 1);
    return base + page * PAGE_BYTES + beat * N;
  endfunction

  function automatic int pick_len(int full_pct);
    if (rng.chance(full_pct)) return 15;
    return int'(rng.range(0, 15));
  endfunction

  function automatic void knobs_default();
    mem.lat_min = 1;
    mem.lat_max = 1;
    mem.b_min = 1;
    mem.b_max = 1;
    mem.arready_pct = 100;
    mem.awready_pct = 100;
    mem.wready_pct = 100;
    mem.bready_delay_pct = 0;
    mem.rgap_pct = 0;
    mem.interleave = 0;
    mem.w_early = 0;
    for (int c = 0; c < 4; c++) begin
      rdrv[c].room = 64;
      rdrv[c].idle_pct = 0;
    end
    wdrv.req_idle_pct = 0;
    wdrv.ahead_max = 4;
    wdrv.strb_mode = 0;
    sb.rd_err_map.delete();
    sb.wr_err_map.delete();
    sb.done_lat_max = 6;
  endfunction

  function automatic void knobs_random();
    mem.lat_min = int'(rng.range(1, 10));
    mem.lat_max = mem.lat_min + int'(rng.range(0, 60));
    mem.b_min = int'(rng.range(1, 5));
    mem.b_max = mem.b_min + int'(rng.range(0, 30));
    mem.arready_pct = int'(rng.range(30, 100));
    mem.awready_pct = int'(rng.range(30, 100));
    mem.wready_pct = int'(rng.range(30, 100));
    mem.bready_delay_pct = int'(rng.range(0, 50));
    mem.rgap_pct = int'(rng.range(0, 50));
    mem.interleave = 1;
    mem.w_early = rng.chance(50);
    for (int c = 0; c < 4; c++) begin
      rdrv[c].room = int'(rng.range(16, 64));
      rdrv[c].idle_pct = int'(rng.range(0, 60));
    end
    wdrv.req_idle_pct = int'(rng.range(0, 60));
    wdrv.ahead_max = int'(rng.range(1, 6));
  endfunction

  function automatic void add_reads(int client, logic [31:0] base, int count, int cross_pct,
                                    int full_pct);
    for (int k = 0; k < count; k++) begin
      int len = pick_len(full_pct);
      rdrv[client].add(pick_addr(base, 16, cross_pct, len), len);
    end
  endfunction

  function automatic void add_writes(logic [31:0] base, int count, int cross_pct, int full_pct);
    for (int k = 0; k < count; k++) begin
      int len = pick_len(full_pct);
      wdrv.add(pick_addr(base, 16, cross_pct, len), len);
    end
  endfunction

  // mark single beats and whole bursts of a region bad
  function automatic void add_read_errors(logic [31:0] base, int beats, int blocks);
    int unsigned region_beats = 16 * PAGE_BYTES / N;
    for (int k = 0; k < beats; k++)
    sb.rd_err_map[longint'(base/N)+rng.range(0, region_beats-1)] = rng.chance(50) ? RESP_SLVERR :
        RESP_DECERR;
    for (int k = 0; k < blocks; k++) begin
      longint unsigned first = longint'(base / N) + 16 * rng.range(0, region_beats / 16 - 1);
      logic [1:0] resp = rng.chance(50) ? RESP_SLVERR : RESP_DECERR;
      for (int b = 0; b < 16; b++) sb.rd_err_map[first+b] = resp;
    end
  endfunction

  function automatic void add_write_errors(logic [31:0] base, int beats);
    int unsigned region_beats = 16 * PAGE_BYTES / N;
    for (int k = 0; k < beats; k++)
    sb.wr_err_map[longint'(base/N)+rng.range(0, region_beats-1)] = rng.chance(50) ? RESP_SLVERR :
        RESP_DECERR;
  endfunction

  function automatic bit all_drained();
    bit d = wdrv.empty() && !sb.busy() && mem.quiet() && dma_idle;
    for (int c = 0; c < 4; c++) d = d && rdrv[c].empty();
    return d;
  endfunction

  task automatic wait_drained(int limit);
    int n = 0;
    while (!all_drained() && !watchdog_fired && n < limit) begin
      @(negedge clk);
      n++;
    end
    if (!all_drained() && !watchdog_fired)
      tb_fail($sformatf("not drained after %0d cycles", limit));
    repeat (4) @(negedge clk);
  endtask

  // compare memory with the image built from the client's beats
  function automatic void check_image();
    foreach (sb.image[beat]) begin
      word_t got = mem.peek(beat);
      word_t mask = (WORD_W >= WMAX) ? '1 : ((word_t'(1) << WORD_W) - 1);
      if ((got & mask) !== (sb.image[beat] & mask))
        tb_fail($sformatf("memory at %h differs from the written image", beat * N));
    end
  endfunction

  int passed = 0;
  int failed = 0;
  int scen_errors;

  task automatic scenario_start(string name);
    @(negedge clk);
    sb.scenario = name;
    scen_errors = sb.errors + tb_errors;
    watchdog_fired = 0;
    progress_cycle = cycle;
    running = 1;
  endtask

  task automatic scenario_end(int limit);
    wait_drained(limit);
    sb.end_checks("end");
    check_image();
    running = 0;
    if (sb.errors + tb_errors == scen_errors) begin
      passed++;
      $display("dma scenario %s passed", sb.scenario);
    end else begin
      failed++;
      $display("dma scenario %s FAILED", sb.scenario);
    end
    sb.flush();
    knobs_default();
  endtask

  function automatic logic [31:0] rd_base(int s);
    return 32'h1000_0000 + 32'(s) * 32'h0010_0000;
  endfunction

  function automatic logic [31:0] wr_base(int s);
    return 32'h8000_0000 + 32'(s) * 32'h0010_0000;
  endfunction

  // scenarios
  task automatic scen_read_basic();
    scenario_start("read_basic");
    for (int c = 0; c < 4; c++) begin
      add_reads(c, rd_base(1), 12, 0, 30);
      wait_drained(20000);
    end
    for (int c = 0; c < 4; c++) add_reads(c, rd_base(1) + 32'h8_0000, 10, 0, 30);
    scenario_end(20000);
  endtask

  task automatic scen_read_random();
    scenario_start("read_random");
    knobs_random();
    for (int c = 0; c < 4; c++) add_reads(c, rd_base(2), 60, 15, 30);
    scenario_end(100000);
  endtask

  task automatic scen_read_cross();
    scenario_start("read_4k_cross");
    knobs_random();
    for (int c = 0; c < 4; c++) add_reads(c, rd_base(3), 40, 100, 30);
    scenario_end(100000);
  endtask

  task automatic scen_read_errors();
    scenario_start("read_errors");
    knobs_random();
    sb.done_lat_max = 60;
    add_read_errors(rd_base(4), 80, 12);
    for (int c = 0; c < 4; c++) add_reads(c, rd_base(4), 60, 20, 40);
    scenario_end(100000);
  endtask

  task automatic scen_write_basic();
    scenario_start("write_basic");
    wdrv.strb_mode = 1;
    add_writes(wr_base(5), 60, 0, 30);
    scenario_end(40000);
  endtask

  task automatic scen_write_random();
    scenario_start("write_random");
    knobs_random();
    add_writes(wr_base(6), 120, 20, 30);
    scenario_end(100000);
  endtask

  task automatic scen_write_errors();
    scenario_start("write_errors");
    knobs_random();
    add_write_errors(wr_base(7), 60);
    add_writes(wr_base(7), 120, 20, 30);
    scenario_end(100000);
  endtask

  task automatic scen_mixed();
    scenario_start("mixed_traffic");
    knobs_random();
    sb.done_lat_max = 60;
    add_read_errors(rd_base(8), 40, 6);
    add_write_errors(wr_base(8), 30);
    for (int c = 0; c < 4; c++) add_reads(c, rd_base(8), 80, 20, 30);
    add_writes(wr_base(8), 150, 20, 30);
    scenario_end(200000);
    // read back what was written, through every client
    scenario_start("read_back");
    knobs_random();
    for (int c = 0; c < 4; c++) add_reads(c, wr_base(8), 30, 20, 30);
    scenario_end(100000);
  endtask

  // eight 16-beat bursts in flight cover a 100-cycle latency
  task automatic scen_read_throughput();
    real util;
    scenario_start("read_throughput");
    mem.lat_min = 100;
    mem.lat_max = 100;
    mem.interleave = 0;
    mem.w_early = 0;
    for (int c = 0; c < 4; c++) begin
      rdrv[c].room = 64;
      for (int k = 0; k < 60; k++) rdrv[c].add(rd_base(9) + 32'(c * 64 + k) * 16 * N, 15);
    end
    mem.rd_out_max = 0;
    repeat (400) @(negedge clk);
    window_r_beats = 0;
    window_cycles  = 0;
    count_window   = 1;
    repeat (2000) @(negedge clk);
    count_window = 0;
    util = real'(window_r_beats) / real'(window_cycles);
    $display("dma read channel busy %0.3f over %0d cycles, %0d reads outstanding at most", util,
             window_cycles, mem.rd_out_max);
    if (util < 0.97) tb_fail($sformatf("read channel busy only %0.3f", util));
    if (mem.rd_out_max != DMA_RD_OUT_MAX)
      tb_fail($sformatf("at most %0d reads outstanding", mem.rd_out_max));
    scenario_end(100000);
  endtask

  task automatic scen_write_stream();
    real util;
    scenario_start("write_stream");
    // isolated single-beat writes
    wr_lat_max = 0;
    for (int k = 0; k < 20; k++) begin
      wdrv.add(wr_base(10) + 32'(k) * 64 * N, 0);
      wait_drained(2000);
    end
    $display("dma single-beat write, request to address in %0d cycles at most", wr_lat_max);
    if (wr_lat_max > 4) tb_fail($sformatf("single-beat write took %0d cycles", wr_lat_max));
    // back-to-back single beats against slow responses fill the write slots
    mem.wr_out_max = 0;
    mem.b_min = 60;
    mem.b_max = 80;
    wdrv.ahead_max = 8;
    for (int k = 0; k < 60; k++) wdrv.add(wr_base(10) + 32'h2_0000 + 32'(k) * 4 * N, 0);
    wait_drained(20000);
    $display("dma %0d writes outstanding at most", mem.wr_out_max);
    if (mem.wr_out_max != DMA_WR_OUT_MAX)
      tb_fail($sformatf("at most %0d writes outstanding", mem.wr_out_max));
    // full bursts streamed by the client
    mem.b_min = 20;
    mem.b_max = 40;
    wdrv.ahead_max = 2;
    for (int k = 0; k < 80; k++) wdrv.add(wr_base(10) + 32'h4_0000 + 32'(k) * 16 * N, 15);
    repeat (100) @(negedge clk);
    window_wd_beats = 0;
    window_cycles = 0;
    count_window = 1;
    repeat (800) @(negedge clk);
    count_window = 0;
    util = real'(window_wd_beats) / real'(window_cycles);
    $display("dma write data accepted on %0.3f of cycles", util);
    if (util < 0.95) tb_fail($sformatf("write data accepted on only %0.3f of cycles", util));
    scenario_end(100000);
  endtask

  task automatic scen_fairness();
    int total;
    scenario_start("fairness");
    mem.lat_min = 20;
    mem.lat_max = 60;
    mem.interleave = 1;
    for (int c = 0; c < 4; c++) begin
      rdrv[c].room = 256;
      rd_grants[c] = 0;
      for (int k = 0; k < 200; k++) rdrv[c].add(rd_base(11) + 32'(c * 256 + k) * 4 * N, 3);
    end
    repeat (1500) @(negedge clk);
    total = 0;
    for (int c = 0; c < 4; c++) total += rd_grants[c];
    for (int c = 0; c < 4; c++) begin
      $display("dma client %0d got %0d of %0d bursts, waited %0d cycles at most", c, rd_grants[c],
               total, rdrv[c].wait_max);
      if (rd_grants[c] * 5 < total) tb_fail($sformatf("client %0d starved", c));
    end
    scenario_end(100000);
  endtask

  task automatic abort_episode(int region, int mode);
    bit stalled = (mode == 1);
    int hold;
    knobs_random();
    sb.done_lat_max = 60;
    // a slow address channel leaves bursts queued inside the dma when abort rises
    if (stalled || rng.chance(50)) begin
      mem.arready_pct = int'(rng.range(5, 30));
      mem.awready_pct = int'(rng.range(5, 30));
    end
    if (stalled) mem.arready_pct = 0;
    for (int c = 0; c < 4; c++) add_reads(c, rd_base(region), 40, 20, 30);
    add_writes(wr_base(region), 60, 20, 30);
    if (stalled) begin
      // abort rises in the cycle the stalled address is finally taken
      int n = 0;
      while (n < 8) begin
        @(negedge clk);
        n = axi_arvalid ? n + 1 : 0;
      end
      mem.arready_pct = 100;
      @(negedge clk);
    end else if (mode == 2) begin
      // abort rises while a just-taken request waits for arbitration on a free channel
      int n = 0;
      mem.arready_pct = 100;
      for (int c = 0; c < 4; c++) rdrv[c].idle_pct = 90;
      repeat (rng.range(20, 200)) @(negedge clk);
      while (!(|(rd_req_valid & rd_req_ready)) && n < 2000) begin
        @(negedge clk);
        n++;
      end
      @(negedge clk);
    end else begin
      repeat (rng.range(20, 400)) @(negedge clk);
    end
    // abort with traffic in flight, clients keep offering requests that must be dropped
    cmd_abort   = 1;
    abort_phase = 1;
    // a request already on a port is held until taken, which abort makes immediate
    for (int c = 0; c < 4; c++) begin
      rdrv[c].addr_q.delete();
      rdrv[c].len_q.delete();
      rdrv[c].junk = 1;
    end
    wdrv.addr_q.delete();
    wdrv.len_q.delete();
    wdrv.junk = 1;
    hold = int'(rng.range(20, 60));
    repeat (hold) @(negedge clk);
    for (int c = 0; c < 4; c++) rdrv[c].junk = 0;
    wdrv.junk = 0;
    repeat (2) @(negedge clk);
    for (int c = 0; c < 4; c++) begin
      if (rdrv[c].valid) tb_fail($sformatf("client %0d request not taken under abort", c));
      rdrv[c].flush();
    end
    if (wdrv.req_valid) tb_fail("write request not taken under abort");
    begin
      int n = 0;
      while ((!dma_idle || !wdrv.empty()) && n < 20000) begin
        @(negedge clk);
        n++;
      end
      if (!dma_idle) tb_fail("not idle under abort");
      if (!wdrv.empty()) tb_fail("owed write beats not taken under abort");
    end
    wdrv.flush();
    if (!mem.quiet()) tb_fail("idle with bursts still open on the bus");
    for (int c = 0; c < 4; c++)
      if (sb.rd_model_beats[c] != sb.rd_dut_beats[c])
        tb_fail($sformatf("client %0d lost beats under abort", c));
    cmd_abort   = 0;
    abort_phase = 0;
    sb.flush();
    knobs_default();
  endtask

  task automatic scen_abort();
    scenario_start("abort");
    for (int k = 0; k < 24; k++) abort_episode(12, k % 3);
    // fresh traffic after the aborts
    knobs_random();
    for (int c = 0; c < 4; c++) add_reads(c, rd_base(13), 30, 20, 30);
    add_writes(wr_base(13), 40, 20, 30);
    scenario_end(100000);
  endtask

  task automatic scen_reset();
    scenario_start("reset");
    for (int k = 0; k < 3; k++) begin
      knobs_random();
      for (int c = 0; c < 4; c++) add_reads(c, rd_base(14), 40, 20, 30);
      add_writes(wr_base(14 + k), 60, 20, 30);
      repeat (rng.range(50, 400)) @(negedge clk);
      rst_n = 0;
      mem.reset();
      for (int c = 0; c < 4; c++) rdrv[c].flush();
      wdrv.flush();
      sb.flush();
      // requests wait at the ports so the first cycles after reset carry traffic
      knobs_random();
      for (int c = 0; c < 4; c++) add_reads(c, rd_base(17), 30, 20, 30);
      add_writes(wr_base(17 + k), 40, 20, 30);
      repeat (3) @(negedge clk);
      rst_n = 1;
      if (k < 2) begin
        wait_drained(100000);
        sb.end_checks("after reset");
        check_image();
        sb.flush();
      end
    end
    scenario_end(100000);
  endtask

  // One bit of the data register flipped while its beat waits for WREADY, a data bit of a byte
  // without a strobe so that memory is unchanged, or else a bit of its code. Called after the
  // inputs of the cycle are driven.
  task automatic flip_w_register();
    int b;
    int k;
    logic [STRB_W-1:0] strb;
    strb = u_dut.u_wr.w_strb_q;
    b = -1;
    for (int n = 0; n < N; n++) if (!strb[n] && (b < 0 || rng.chance(50))) b = n;
    if (b >= 0) begin
      k = 8 * b + int'(rng.range(0, 7));
      u_dut.u_wr.w_data_q[k] = !u_dut.u_wr.w_data_q[k];
      sb.w_exp[0].data[k] = !sb.w_exp[0].data[k];
    end else begin
      k = int'(rng.range(0, N));
      u_dut.u_wr.u_wd_check.w_code_q[k] = !u_dut.u_wr.u_wd_check.w_code_q[k];
    end
    reg_flips++;
    reg_flips_owed++;
  endtask

  // beats with a bad code among random writes, and flips of the data register
  task automatic scen_write_code();
    int flips = 0;
    bit pick;
    scenario_start("write_code");
    // a flipped data register changes WDATA under WVALID, as a real upset would
    $assertoff(0, u_dut.u_mnt_dma_chk.a_w_stable);
    $assertoff(0, u_dut.u_mnt_dma_chk.a_wd_code);
    $assertoff(0, u_dut.u_mnt_dma_chk.a_wd_in_good);
    $assertoff(0, u_dut.u_mnt_dma_chk.a_wd_reg_good);
    knobs_random();
    mem.wready_pct = int'(rng.range(30, 70));
    wdrv.code_bad_pct = 10;
    add_writes(wr_base(21), 150, 20, 30);
    while (!all_drained() && !watchdog_fired) begin
      @(negedge clk);
      #1;
      pick = rng.chance(20);
      if (axi_wvalid && !axi_wready && !u_dut.u_wr.u_wd_check.w_reported_q && flips < 30 && pick)
      begin
        flip_w_register();
        flips++;
      end
    end
    wdrv.code_bad_pct = 0;
    scenario_end(100000);
    if (reg_flips_owed != 0) tb_fail($sformatf("%0d register flips not flagged", reg_flips_owed));
    $asserton(0, u_dut.u_mnt_dma_chk.a_w_stable);
    $asserton(0, u_dut.u_mnt_dma_chk.a_wd_code);
    $asserton(0, u_dut.u_mnt_dma_chk.a_wd_in_good);
    $asserton(0, u_dut.u_mnt_dma_chk.a_wd_reg_good);
  endtask

  localparam int VOTE_FIELDS = 12;

  `define TB_VOTE_FLIP(target) \
    begin \
      bit_index = int'(rng.range(0, $bits(target.copy_q[0]) - 1)); \
      target.copy_q[copy][bit_index] = !target.copy_q[copy][bit_index]; \
    end

  // One bit of one copy of a voted register of the write side, flipped after the inputs of the
  // cycle are driven. A control copy of the data channel outvoted while an unreported beat is
  // presented is owed a report for that beat.
  task automatic flip_vote(int field);
    int copy;
    int bit_index;
    int entry;
    bit owed;
    copy = int'(rng.range(0, 2));
    entry = int'(rng.range(0, 15));
    owed = field < 3 && u_dut.u_wr.w_valid && !u_dut.u_wr.u_wd_check.w_reported_q;
    case (field)
      0: `TB_VOTE_FLIP(u_dut.u_wr.u_w_valid)
      1: `TB_VOTE_FLIP(u_dut.u_wr.u_w_last)
      2: `TB_VOTE_FLIP(u_dut.u_wr.u_send_cnt)
      3: `TB_VOTE_FLIP(u_dut.u_wr.u_aw_valid)
      4: `TB_VOTE_FLIP(u_dut.u_wr.u_aw_hide)
      5: `TB_VOTE_FLIP(u_dut.u_wr.u_aw_len)
      6: `TB_VOTE_FLIP(u_dut.u_wr.u_queue_wr)
      7: `TB_VOTE_FLIP(u_dut.u_wr.u_queue_issue)
      8: `TB_VOTE_FLIP(u_dut.u_wr.u_queue_send)
      9: `TB_VOTE_FLIP(u_dut.u_wr.u_queue_resp)
      10: `TB_VOTE_FLIP(u_dut.u_wr.u_split_valid)
      default:
      case (entry)
        0: `TB_VOTE_FLIP(u_dut.u_wr.g_len[0].u_len)
        1: `TB_VOTE_FLIP(u_dut.u_wr.g_len[1].u_len)
        2: `TB_VOTE_FLIP(u_dut.u_wr.g_len[2].u_len)
        3: `TB_VOTE_FLIP(u_dut.u_wr.g_len[3].u_len)
        4: `TB_VOTE_FLIP(u_dut.u_wr.g_len[4].u_len)
        5: `TB_VOTE_FLIP(u_dut.u_wr.g_len[5].u_len)
        6: `TB_VOTE_FLIP(u_dut.u_wr.g_len[6].u_len)
        7: `TB_VOTE_FLIP(u_dut.u_wr.g_len[7].u_len)
        8: `TB_VOTE_FLIP(u_dut.u_wr.g_len[8].u_len)
        9: `TB_VOTE_FLIP(u_dut.u_wr.g_len[9].u_len)
        10: `TB_VOTE_FLIP(u_dut.u_wr.g_len[10].u_len)
        11: `TB_VOTE_FLIP(u_dut.u_wr.g_len[11].u_len)
        12: `TB_VOTE_FLIP(u_dut.u_wr.g_len[12].u_len)
        13: `TB_VOTE_FLIP(u_dut.u_wr.g_len[13].u_len)
        14: `TB_VOTE_FLIP(u_dut.u_wr.g_len[14].u_len)
        default: `TB_VOTE_FLIP(u_dut.u_wr.g_len[15].u_len)
      endcase
    endcase
    vote_flips++;
    if (owed) begin
      reg_flips_owed++;
      vote_flips_shown++;
    end
  endtask

  `undef TB_VOTE_FLIP

  // Single upsets of the voted copies among random writes, 4 KiB splits and backpressure. The
  // bus must stay legal (WLAST on the burst's last beat, valid and payload held until ready),
  // memory must end equal to the written image, and only a control copy of the data channel
  // outvoted under a presented beat is reported.
  task automatic scen_write_votes();
    scenario_start("write_votes");
    $assertoff(0, u_dut.u_mnt_dma_chk.a_wr_copies_agree);
    $assertoff(0, u_dut.u_mnt_dma_chk.a_wd_reg_good);
    knobs_random();
    mem.wready_pct = int'(rng.range(30, 70));
    add_writes(wr_base(22), 150, 30, 30);
    while (!all_drained() && !watchdog_fired) begin
      @(negedge clk);
      #1;
      if (rng.chance(25)) flip_vote(int'(rng.range(0, VOTE_FIELDS - 1)));
    end
    scenario_end(100000);
    if (reg_flips_owed != 0) tb_fail($sformatf("%0d control copy flips not flagged", reg_flips_owed));
    $asserton(0, u_dut.u_mnt_dma_chk.a_wr_copies_agree);
    $asserton(0, u_dut.u_mnt_dma_chk.a_wd_reg_good);
  endtask

  // A request whose parity is wrong at the client port is taken, never reaches the address
  // channel, holds its beats and is reported once. The abort that follows drops it.
  task automatic scen_write_par();
    int n;
    logic [31:0] base;
    scenario_start("write_par");
    for (int k = 0; k < 6; k++) begin
      base = wr_base(23) + 32'(k) * 32'h0001_0000;
      add_writes(base, 8, 20, 30);
      wait_drained(20000);
      wr_par_flip = 1;
      wdrv.add(base + 32'h0000_8000, int'(rng.range(0, 15)));
      n = 0;
      while (n < 200) begin
        @(negedge clk);
        if (axi_awvalid) tb_fail("request with a bad parity reached the address channel");
        n++;
      end
      if (wr_par_flip) tb_fail("request with a bad parity not taken");
      if (par_owed != 0) tb_fail("request with a bad parity not reported");
      if (wdrv.owed_q.size() == 0) tb_fail("beats of a hidden request were taken");

      // abort drops the hidden request and its beats
      cmd_abort   = 1;
      abort_phase = 1;
      n = 0;
      while ((!dma_idle || !wdrv.empty()) && n < 2000) begin
        @(negedge clk);
        n++;
      end
      if (!dma_idle) tb_fail("not idle under abort");
      if (!wdrv.empty()) tb_fail("beats of a hidden request not taken under abort");
      cmd_abort   = 0;
      abort_phase = 0;
      wdrv.flush();
      sb.flush();
      repeat (4) @(negedge clk);
    end
    add_writes(wr_base(24), 20, 20, 30);
    scenario_end(100000);
  endtask

  // read errors stream while write errors wait for the report port
  task automatic scen_error_collision();
    int unsigned page_beats = PAGE_BYTES / N;
    scenario_start("error_collision");
    sb.done_lat_max = 200;
    mem.lat_min = 2;
    mem.lat_max = 6;
    mem.b_min = 1;
    mem.b_max = 3;
    mem.interleave = 0;
    wdrv.ahead_max = 8;
    for (int k = 0; k < int'(page_beats); k += 16) begin
      logic [1:0] resp = rng.chance(50) ? RESP_SLVERR : RESP_DECERR;
      for (int b = 0; b < 16; b++) sb.rd_err_map[longint'(rd_base(20)/N)+k+b] = resp;
    end
    for (int k = 0; k < int'(page_beats); k++)
      sb.wr_err_map[longint'(wr_base(20)/N)+k] = rng.chance(50) ? RESP_SLVERR : RESP_DECERR;
    for (int c = 0; c < 4; c++)
      for (int k = 0; k < 40; k++)
        rdrv[c].add(rd_base(20) + 32'(rng.range(0, page_beats / 16 - 1)) * 16 * N, 15);
    for (int k = 0; k < 300; k++)
      wdrv.add(wr_base(20) + 32'(rng.range(0, page_beats - 2)) * N, int'(rng.range(0, 1)));
    scenario_end(100000);
  endtask

  int unsigned seed;

  initial begin
    seed = SEED;
    void'($value$plusargs("seed=%d", seed));
    rng = new(64'(seed));
    sb = new(N);
    sb.done_lat_max = 6;
    mem = new(N, BEAT_SHIFT, rng, sb);
    for (int c = 0; c < 4; c++) rdrv[c] = new(c, N, rng);
    wdrv = new(N, rng);
    knobs_default();
    cmd_abort = 0;
    axi_bid = 4'd0;
    rst_n = 0;
    drive_outputs();
    repeat (5) @(negedge clk);
    rst_n = 1;
    repeat (5) @(negedge clk);

    scen_read_basic();
    scen_read_random();
    scen_read_cross();
    scen_read_errors();
    scen_write_basic();
    scen_write_random();
    scen_write_errors();
    scen_write_code();
    scen_write_votes();
    scen_write_par();
    scen_error_collision();
    scen_mixed();
    scen_read_throughput();
    scen_write_stream();
    scen_fairness();
    scen_abort();
    scen_reset();

    $display(
        "dma stimulus: %0d read and %0d write requests split at 4 KiB, %0d error reports, %0d write done pulses",
        sb.total_rd_splits, sb.total_wr_splits, sb.reports_seen, sb.total_dones);
    $display("dma read error reports dropped for a write error held %0d times", sb.rd_err_drops);
    $display("dma write data: %0d beats taken with a bad code, %0d data register flips",
             code_bad_taken, reg_flips);
    $display("dma request parity: %0d requests with a bad parity taken, %0d reported",
             par_taken, par_reported);
    $display("dma voted copies: %0d flips, %0d of them under a presented beat and reported",
             vote_flips, vote_flips_shown);
    if (sb.total_rd_splits == 0 || sb.total_wr_splits == 0 || sb.reports_seen == 0 ||
        sb.total_dones == 0 || code_bad_taken == 0 || reg_flips == 0 || vote_flips == 0 ||
        vote_flips_shown == 0 || par_taken == 0 || par_reported != par_taken)
      tb_fail("part of the stimulus never ran");
    $display("dma: %0d passed, %0d failed", passed, failed);
    if (failed != 0 || sb.errors != 0 || tb_errors != 0) $fatal(1, "dma testbench failed");
    $finish;
  end

endmodule

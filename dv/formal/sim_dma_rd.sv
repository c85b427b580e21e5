module sim_dma_rd;

  localparam int N = 8;
  localparam int CYCLES = 40000;
  localparam int OUT_MAX = 8;
  localparam int WAIT_MAX = 9;
  localparam int PROPS = 10;

  typedef struct {
    logic [31:0] addr;
    logic [3:0]  len;
  } burst_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  logic abort;
  logic [3:0] req_valid;
  logic [3:0] req_ready;
  logic [31:0] req_addr[4];
  logic [3:0] req_len[4];
  logic [3:0] arid;
  logic [31:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic arvalid;
  logic arready;
  logic [3:0] rid;
  logic [63:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;
  logic rready;
  logic [3:0] rd_valid;
  logic [63:0] rd_data;
  logic rd_last;
  logic rd_err;
  logic err_valid;
  logic err_decerr;
  logic [1:0] err_client;
  logic [31:0] err_addr;
  logic idle;

  mnt_dma_rd #(
      .N(N)
  ) dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .abort_i      (abort),
      .req_valid_i  (req_valid),
      .req_ready_o  (req_ready),
      .req_addr_i   ({req_addr[3], req_addr[2], req_addr[1], req_addr[0]}),
      .req_len_i    ({req_len[3], req_len[2], req_len[1], req_len[0]}),
      .axi_arid_o   (arid),
      .axi_araddr_o (araddr),
      .axi_arlen_o  (arlen),
      .axi_arsize_o (arsize),
      .axi_arburst_o(arburst),
      .axi_arvalid_o(arvalid),
      .axi_arready_i(arready),
      .axi_rid_i    (rid),
      .axi_rdata_i  (rdata),
      .axi_rresp_i  (rresp),
      .axi_rlast_i  (rlast),
      .axi_rvalid_i (rvalid),
      .axi_rready_o (rready),
      .rd_valid_o   (rd_valid),
      .rd_data_o    (rd_data),
      .rd_last_o    (rd_last),
      .rd_err_o     (rd_err),
      .err_valid_o  (err_valid),
      .err_decerr_o (err_decerr),
      .err_client_o (err_client),
      .err_addr_o   (err_addr),
      .idle_o       (idle)
  );

  wire ar_hs = arvalid && arready;
  wire r_hs = rvalid && rready;
  wire [3:0] take = req_valid & req_ready & {4{!abort}};

  // a burst's read data names its beat address and id, so order errors show in the data
  function automatic logic [63:0] beat_data(logic [31:0] addr, logic [3:0] id);
    return {addr, 28'h5a5a5a5, id};
  endfunction

  // address range that often ends near a 4 KiB boundary
  function automatic logic [31:0] pick_addr();
    logic [31:0] addr = $urandom;
    if ($urandom_range(99) < 40) addr[11:0] = 12'hfff - 12'($urandom_range(160));
    return {addr[31:3], 3'b000};
  endfunction

  // clients, which now and then withdraw a waiting request once the abort is high
  int req_weight;
  logic [3:0] req_offer;
  logic [3:0] req_withdraw;
  assign req_valid = req_offer & ~({4{abort}} & req_withdraw);
  always_ff @(posedge clk) begin
    req_withdraw <= 4'($urandom);
    for (int c = 0; c < 4; c++) begin
      if (!rst_n) begin
        req_offer[c] <= 1'b0;
      end else if (!req_offer[c] || req_ready[c]) begin
        req_offer[c] <= $urandom_range(99) < req_weight;
        req_addr[c] <= pick_addr();
        req_len[c] <= $urandom_range(15);
      end
    end
  end

  // slave with random address readiness, per-id bursts in order, interleaved across ids
  burst_t slave_q[4][$];
  int slave_beat[4];
  int arready_weight;
  int rvalid_weight;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int id = 0; id < 4; id++) begin
        slave_q[id] = {};
        slave_beat[id] = 0;
      end
      arready <= 1'b0;
      rvalid <= 1'b0;
    end else begin
      if (ar_hs) slave_q[arid[1:0]].push_back('{araddr, arlen[3:0]});
      if (r_hs) begin
        if (rlast) begin
          void'(slave_q[rid[1:0]].pop_front());
          slave_beat[rid[1:0]] = 0;
        end else begin
          slave_beat[rid[1:0]]++;
        end
      end
      arready <= $urandom_range(99) < arready_weight;
      if (!rvalid || rready) begin
        automatic int start = $urandom_range(3);
        rvalid <= 1'b0;
        if ($urandom_range(99) < rvalid_weight) begin
          for (int step = 0; step < 4; step++) begin
            automatic int id = (start + step) % 4;
            if (!rvalid_pick(id)) continue;
            rvalid <= 1'b1;
            rid <= 4'(id);
            rdata <= beat_data(slave_q[id][0].addr + 32'(slave_beat[id] * N), 4'(id));
            rresp <= ($urandom_range(99) < 3) ? 2'(2 + $urandom_range(1)) : 2'(0 + $urandom_range(1));
            rlast <= slave_beat[id] == int'(slave_q[id][0].len);
            break;
          end
        end
      end
    end
  end

  function automatic bit rvalid_pick(int id);
    return slave_q[id].size() != 0;
  endfunction

  // abort now and then, released once the unit is idle
  int abort_left;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      abort <= 1'b0;
      abort_left <= 0;
    end else if (!abort) begin
      if ($urandom_range(999) == 0) begin
        abort <= 1'b1;
        abort_left <= $urandom_range(40);
      end
    end else if (abort_left != 0) begin
      abort_left <= abort_left - 1;
    end else if (idle) begin
      abort <= 1'b0;
    end
  end

  // reference: bursts each client is owed on the bus, requests and beats it is owed back
  burst_t want_ar[4][$];
  burst_t want_rd[4][$];
  int want_beat[4];
  int bus_out;
  logic [3:0] ar_match_q;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < 4; c++) begin
        want_ar[c] = {};
        want_rd[c] = {};
        want_beat[c] = 0;
      end
      bus_out <= 0;
    end else begin
      bus_out <= bus_out + int'(ar_hs) - int'(r_hs && rlast);
      if (abort) begin
        for (int c = 0; c < 4; c++) begin
          want_ar[c] = {};
          want_rd[c] = {};
          want_beat[c] = 0;
        end
      end else begin
        if (ar_hs) void'(want_ar[arid[1:0]].pop_front());
        for (int c = 0; c < 4; c++) begin
          if (rd_valid[c]) begin
            if (rd_last) begin
              void'(want_rd[c].pop_front());
              want_beat[c] = 0;
            end else begin
              want_beat[c]++;
            end
          end
          if (take[c]) begin
            automatic logic [9:0] last_beat = 10'(req_addr[c][11:3]) + 10'(req_len[c]);
            want_rd[c].push_back('{req_addr[c], req_len[c]});
            if (last_beat[9]) begin
              want_ar[c].push_back('{req_addr[c], 4'(9'd511 - req_addr[c][11:3])});
              want_ar[c].push_back('{{req_addr[c][31:12] + 20'd1, 12'd0}, last_beat[3:0]});
            end else begin
              want_ar[c].push_back('{req_addr[c], req_len[c]});
            end
          end
        end
      end
    end
  end

  // expected address burst and read beat of each client, from the queues after each edge
  logic [3:0] ar_want;
  logic [31:0] ar_want_addr[4];
  logic [3:0] ar_want_len[4];
  logic [3:0] rd_want;
  logic [3:0] rd_want_last;
  logic [63:0] rd_want_data[4];
  always @(posedge clk) begin
    #1;
    for (int c = 0; c < 4; c++) begin
      ar_want[c] <= want_ar[c].size() != 0;
      rd_want[c] <= want_rd[c].size() != 0;
      if (want_ar[c].size() != 0) begin
        ar_want_addr[c] <= want_ar[c][0].addr;
        ar_want_len[c] <= want_ar[c][0].len;
      end
      if (want_rd[c].size() != 0) begin
        rd_want_last[c] <= want_beat[c] == int'(want_rd[c][0].len);
        rd_want_data[c] <= beat_data(want_rd[c][0].addr + 32'(want_beat[c] * N), 4'(c));
      end
    end
  end
  wire ar_expected = ar_want[arid[1:0]] && araddr == ar_want_addr[arid[1:0]] &&
      arlen[3:0] == ar_want_len[arid[1:0]];
  logic [3:0] rd_expected;
  always_comb begin
    for (int c = 0; c < 4; c++) begin
      rd_expected[c] = rd_want[c] && rd_last == rd_want_last[c] && rd_data == rd_want_data[c];
    end
  end

  // usable cycles a client waits with an address owed
  int wait_cnt[4];
  logic [3:0] owed;
  always_comb for (int c = 0; c < 4; c++) owed[c] = dut.hold_valid_q[c] || ar_want[c];
  always_ff @(posedge clk) begin
    for (int c = 0; c < 4; c++) begin
      if (!rst_n || abort || (ar_hs && arid[1:0] == c) || !owed[c]) wait_cnt[c] <= 0;
      else if (arready && bus_out <= OUT_MAX - 3) wait_cnt[c] <= wait_cnt[c] + 1;
    end
  end

  // traffic phases
  initial begin
    req_weight = 50;
    arready_weight = 70;
    rvalid_weight = 60;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      if (cycle % 1000 == 0) begin
        req_weight = $urandom_range(10, 100);
        arready_weight = $urandom_range(20, 100);
        rvalid_weight = $urandom_range(20, 100);
      end
      @(posedge clk);
    end
    report();
  end

  int fails[PROPS];
  int hits[PROPS];
  string names[PROPS] = '{"outstanding", "burst_shape", "ar_stable", "abort_quiet", "routing",
                          "no_stray_beat", "ar_order", "rd_order", "progress", "idle_true"};

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  wire ar_new = arvalid && !$past(arvalid && !arready);

  outstanding: assert property (bus_out <= OUT_MAX) else fails[0]++;
  burst_shape: assert property (arvalid |-> arlen <= 15 && 10'(araddr[11:3]) + 10'(arlen) < 10'd512 &&
                                araddr[2:0] == 0 && arsize == 3'd3 && arburst == 2'b01 &&
                                arid < 4) else fails[1]++;
  ar_stable: assert property (arvalid && !arready |=> arvalid && $stable(araddr) && $stable(arlen) &&
                              $stable(arid)) else fails[2]++;
  abort_quiet: assert property (abort |=> !ar_new) else fails[3]++;
  routing: assert property (r_hs |=> rd_valid == 4'b1 << $past(rid[1:0]) && rd_data == $past(rdata) &&
                            rd_err == $past(rresp[1]) && err_valid == $past(rresp[1])) else fails[4]++;
  no_stray_beat: assert property (!r_hs |=> rd_valid == 0 && !err_valid) else fails[5]++;
  ar_order: assert property (ar_hs && !abort |-> ar_expected) else fails[6]++;
  rd_order: assert property (!abort && rd_valid != 0 |-> (rd_valid & ~rd_expected) == 0)
    else fails[7]++;
  progress: assert property (wait_cnt[0] <= WAIT_MAX && wait_cnt[1] <= WAIT_MAX &&
                             wait_cnt[2] <= WAIT_MAX && wait_cnt[3] <= WAIT_MAX) else fails[8]++;
  idle_true: assert property (idle |-> bus_out == 0 && !arvalid && owed == 0) else fails[9]++;

  cover property (bus_out == OUT_MAX) hits[0]++;
  cover property (arvalid && 10'(araddr[11:3]) + 10'(arlen) == 10'd511) hits[1]++;
  cover property (arvalid && !arready) hits[2]++;
  cover property (abort) hits[3]++;
  cover property (r_hs && rid != $past(rid)) hits[4]++;
  cover property (!r_hs) hits[5]++;
  cover property (ar_hs && !abort && araddr[11:0] == 0) hits[6]++;
  cover property (!abort && rd_valid != 0 && rd_last) hits[7]++;
  cover property (wait_cnt[0] >= 3) hits[8]++;
  cover property (idle && $past(!idle)) hits[9]++;

  task automatic report();
    int passed = 0;
    int failed = 0;
    for (int prop = 0; prop < PROPS; prop++) begin
      if (fails[prop] == 0 && hits[prop] != 0) begin
        passed++;
      end else begin
        failed++;
        $display("%s: %0d failures, %0d cycles exercised", names[prop], fails[prop], hits[prop]);
      end
    end
    $display("formal-sim dma_rd: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "formal-sim dma_rd failed");
    $finish;
  endtask

endmodule

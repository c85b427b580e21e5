module sim_dma_wr;

  localparam int N = 8;
  localparam int CYCLES = 40000;
  localparam int OUT_MAX = 8;
  localparam int PROPS = 16;
  localparam int DONE_MAX = 3;
  localparam int CLIENT_BEATS = 32;
  localparam int ERR_WAIT_MAX = 32;

  typedef struct {
    logic [31:0] addr;
    logic [3:0]  len;
  } burst_t;

  typedef struct {
    int total;
    int issued;
    int answered;
    bit partial;
  } request_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  logic abort;
  logic req_valid;
  logic req_ready;
  logic [31:0] req_addr;
  logic [3:0] req_len;
  logic wd_valid;
  logic wd_ready;
  logic [63:0] wd_data;
  logic [7:0] wd_strb;
  logic wd_last;
  logic [8:0] wd_code;
  logic in_bad;
  logic reg_bad;
  logic done;
  logic [31:0] awaddr;
  logic [7:0] awlen;
  logic awvalid;
  logic awready;
  logic [63:0] wdata;
  logic [7:0] wstrb;
  logic wlast;
  logic wvalid;
  logic wready;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic err_block;
  logic err_valid;
  logic err_first;
  logic err_decerr;
  logic [31:0] err_addr;
  logic idle;

  // the client forms the request parity where it checked the request
  wire req_par = ^{req_addr[31:3], req_len};

  mnt_dma_wr #(
      .N(N)
  ) dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .abort_i      (abort),
      .req_valid_i  (req_valid),
      .req_ready_o  (req_ready),
      .req_addr_i   (req_addr),
      .req_len_i    (req_len),
      .req_par_i    (req_par),
      .wd_valid_i   (wd_valid),
      .wd_ready_o   (wd_ready),
      .wd_data_i    (wd_data),
      .wd_strb_i    (wd_strb),
      .wd_last_i    (wd_last),
      .wd_code_i    (wd_code),
      .wd_in_bad_o  (in_bad),
      .wd_reg_bad_o (reg_bad),
      .done_o       (done),
      .axi_awaddr_o (awaddr),
      .axi_awlen_o  (awlen),
      .axi_awvalid_o(awvalid),
      .axi_awready_i(awready),
      .axi_wdata_o  (wdata),
      .axi_wstrb_o  (wstrb),
      .axi_wlast_o  (wlast),
      .axi_wvalid_o (wvalid),
      .axi_wready_i (wready),
      .axi_bresp_i  (bresp),
      .axi_bvalid_i (bvalid),
      .axi_bready_o (bready),
      .err_block_i  (err_block),
      .err_valid_o  (err_valid),
      .err_first_o  (err_first),
      .err_decerr_o (err_decerr),
      .err_addr_o   (err_addr),
      .idle_o       (idle)
  );

  wire aw_hs = awvalid && awready;
  wire w_hs = wvalid && wready;
  wire b_hs = bvalid && bready;
  wire req_hs = req_valid && req_ready;
  wire wd_hs = wd_valid && wd_ready;
  wire req_take = req_hs && !abort;

  logic aw_held;
  logic w_held;
  always_ff @(posedge clk) begin
    aw_held <= rst_n && awvalid && !awready;
    w_held <= rst_n && wvalid && !wready;
  end
  wire aw_new = awvalid && !aw_held;

  function automatic logic [31:0] pick_addr();
    logic [31:0] addr = $urandom;
    if ($urandom_range(99) < 40) addr[11:0] = 12'hfff - 12'($urandom_range(160));
    return {addr[31:3], 3'b000};
  endfunction

  // output stage: a request only with room for its beats, and every owed beat offered, also
  // under abort, where requests stop once the abort is to be released. A waiting request is now
  // and then withdrawn once the abort is high.
  int req_weight;
  logic req_offer;
  logic req_withdraw;
  assign req_valid = req_offer && !(abort && req_withdraw);
  int beats_owed;
  int abort_left;
  int request_beats[$];
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_offer <= 1'b0;
      wd_valid <= 1'b0;
      beats_owed <= 0;
      request_beats = {};
    end else begin
      automatic int owed = beats_owed;
      automatic logic [3:0] len = 4'($urandom_range(15));
      automatic logic [63:0] data = {$urandom, $urandom};
      automatic logic [7:0] strb = $urandom;
      if (req_hs) begin
        owed += int'(req_len) + 1;
        request_beats.push_back(int'(req_len) + 1);
      end
      if (wd_hs) begin
        owed--;
        request_beats[0]--;
        if (request_beats[0] == 0) void'(request_beats.pop_front());
      end
      req_withdraw <= 1'($urandom);
      if (!req_offer || req_ready) begin
        req_offer <= $urandom_range(99) < req_weight && owed + int'(len) + 1 <= CLIENT_BEATS &&
            !(abort && abort_left == 0);
        req_addr <= pick_addr();
        req_len <= len;
      end
      // every beat carries a good code
      if (!wd_valid || wd_ready) begin
        wd_valid <= owed != 0;
        wd_data <= data;
        wd_strb <= strb;
        wd_last <= request_beats.size() != 0 && request_beats[0] == 1;
        for (int b = 0; b < 8; b++) wd_code[b] <= ^{data[8*b+:8], strb[b]};
        wd_code[8] <= request_beats.size() != 0 && request_beats[0] == 1;
      end
      beats_owed <= owed;
    end
  end

  // slave: random readiness, a response only after a burst's address and last beat
  int aw_open;
  int w_open;
  int ready_weight;
  int block_weight;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      awready <= 1'b0;
      wready <= 1'b0;
      bvalid <= 1'b0;
      bresp <= 2'b00;
      err_block <= 1'b0;
      aw_open <= 0;
      w_open <= 0;
    end else begin
      automatic int aw_next = aw_open + int'(aw_hs) - int'(b_hs);
      automatic int w_next = w_open + int'(w_hs && wlast) - int'(b_hs);
      awready <= $urandom_range(99) < ready_weight;
      wready <= $urandom_range(99) < ready_weight;
      err_block <= $urandom_range(99) < block_weight;
      if (!bvalid || bready) begin
        bvalid <= aw_next - int'(bvalid && !bready) > 0 && w_next > 0 && $urandom_range(99) < 50;
        bresp <= ($urandom_range(99) < 3) ? 2'(2 + $urandom_range(1)) : 2'(0 + $urandom_range(1));
      end
      aw_open <= aw_next;
      w_open <= w_next;
    end
  end

  // abort now and then, released once the unit and the client are idle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      abort <= 1'b0;
      abort_left <= 0;
    end else if (!abort) begin
      // an abort is raised most often while a buffered burst waits for its address or a request
      // waits at the port
      if ($urandom_range(1499) == 0 || (awvalid && !awready && $urandom_range(99) == 0) ||
          (req_valid && !req_ready && $urandom_range(9) == 0)) begin
        abort <= 1'b1;
        abort_left <= $urandom_range(40);
      end
    end else if (abort_left != 0) begin
      abort_left <= abort_left - 1;
    end else if (idle && beats_owed == 0 && !req_offer) begin
      abort <= 1'b0;
    end
  end

  // reference: bursts owed on the address channel, beats of taken requests without an address,
  // beats of issued bursts still at the client, beats taken for the data channel, burst lengths
  // owed on the data channel and requests owed a done pulse
  burst_t want_aw[$];
  int unissued;
  int to_take;
  int w_left;
  logic take_early;
  logic [71:0] beats_issued[$];
  int w_lens[$];
  int w_beat;
  request_t requests[$];
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      want_aw = {};
      unissued = 0;
      to_take = 0;
      w_left = 0;
      take_early = 1'b0;
      beats_issued = {};
      w_lens = {};
      w_beat = 0;
      requests = {};
    end else begin
      // a beat is taken at the earliest in the cycle its address appears, and under abort the
      // beats beyond those of issued bursts are dropped
      take_early = 1'b0;
      if (aw_new) begin
        to_take += int'(awlen) + 1;
        w_left += int'(awlen) + 1;
        unissued -= int'(awlen) + 1;
      end
      if (wd_hs) begin
        if (to_take != 0) begin
          beats_issued.push_back({wd_strb, wd_data});
          to_take--;
        end else begin
          take_early = !abort;
        end
      end
      if (aw_new) begin
        void'(want_aw.pop_front());
        w_lens.push_back(int'(awlen));
        foreach (requests[index]) begin
          if (requests[index].issued < requests[index].total) begin
            requests[index].issued++;
            break;
          end
        end
      end
      if (w_hs) begin
        void'(beats_issued.pop_front());
        w_left--;
        if (wlast) begin
          void'(w_lens.pop_front());
          w_beat = 0;
        end else begin
          w_beat++;
        end
      end
      if (b_hs) begin
        foreach (requests[index]) begin
          if (requests[index].answered < requests[index].issued) begin
            requests[index].answered++;
            break;
          end
        end
      end
      if (done) void'(requests.pop_front());
      while (requests.size() != 0 && requests[0].partial && requests[0].answered == requests[0].issued)
        void'(requests.pop_front());
      if (abort) begin
        want_aw = {};
        unissued = 0;
        foreach (requests[index]) begin
          if (requests[index].issued < requests[index].total) begin
            requests[index].partial = 1'b1;
            requests[index].total = requests[index].issued;
          end
        end
      end else begin
        if (req_take) begin
          automatic logic [9:0] last_beat = 10'(req_addr[11:3]) + 10'(req_len);
          unissued += int'(req_len) + 1;
          requests.push_back('{1 + int'(last_beat[9]), 0, 0, 1'b0});
          if (last_beat[9]) begin
            want_aw.push_back('{req_addr, 4'(9'd511 - req_addr[11:3])});
            want_aw.push_back('{{req_addr[31:12] + 20'd1, 12'd0}, last_beat[3:0]});
          end else begin
            want_aw.push_back('{req_addr, req_len});
          end
        end
      end
    end
  end

  // expectations as plain signals, refreshed after each edge
  logic aw_want;
  burst_t aw_want_burst;
  int unissued_cnt;
  int issued_cnt;
  logic taken_early;
  logic w_want;
  logic [71:0] w_want_beat;
  logic w_want_last;
  logic done_want;
  always @(posedge clk) begin
    #1;
    aw_want <= want_aw.size() != 0;
    if (want_aw.size() != 0) aw_want_burst <= want_aw[0];
    unissued_cnt <= unissued;
    issued_cnt <= w_left;
    taken_early <= take_early;
    w_want <= beats_issued.size() != 0 && w_lens.size() != 0;
    if (beats_issued.size() != 0) w_want_beat <= beats_issued[0];
    if (w_lens.size() != 0) w_want_last <= w_beat == w_lens[0];
    done_want <= requests.size() != 0 && !requests[0].partial &&
        requests[0].answered == requests[0].total;
  end

  // cycles a write error has been held back from the report port
  int err_run;
  always_ff @(posedge clk) begin
    if (!rst_n || !(err_valid && err_block && !err_first)) err_run <= 0;
    else err_run <= err_run + 1;
  end

  // cycles without an error held back since the oldest request had all its responses
  int done_wait;
  always_ff @(posedge clk) begin
    if (!rst_n || !done_want || done) done_wait <= 0;
    else if (!err_block) done_wait <= done_wait + 1;
  end

  initial begin
    req_weight = 50;
    ready_weight = 70;
    block_weight = 10;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      if (cycle % 1000 == 0) begin
        req_weight = $urandom_range(10, 100);
        ready_weight = $urandom_range(20, 100);
        // now and then read errors stream and hold a write error back for long
        block_weight = ($urandom_range(3) == 0) ? 97 : 10;
      end
      @(posedge clk);
    end
    report();
  end

  int fails[PROPS];
  int hits[PROPS];
  string names[PROPS] = '{"outstanding", "burst_shape", "aw_stable", "w_stable", "requested",
                          "w_no_wait", "w_last", "w_order", "aw_order", "done_order",
                          "abort_quiet", "idle_true", "done_soon", "take_issued", "err_wait",
                          "wd_clean"};

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  outstanding: assert property (aw_open <= OUT_MAX) else fails[0]++;
  burst_shape: assert property (awvalid |-> awlen <= 15 && 10'(awaddr[11:3]) + 10'(awlen) < 10'd512 &&
                                awaddr[2:0] == 0) else fails[1]++;
  aw_stable: assert property (awvalid && !awready |=> awvalid && $stable(awaddr) && $stable(awlen))
    else fails[2]++;
  w_stable: assert property (wvalid && !wready |=> wvalid && $stable(wdata) && $stable(wstrb) &&
                             $stable(wlast)) else fails[3]++;
  requested: assert property (aw_new |-> unissued_cnt >= int'(awlen) + 1) else fails[4]++;
  w_no_wait: assert property (issued_cnt != 0 |-> wvalid) else fails[5]++;
  w_last: assert property (wvalid |-> w_want && wlast == w_want_last) else fails[6]++;
  w_order: assert property (w_hs |-> {wstrb, wdata} == w_want_beat) else fails[7]++;
  aw_order: assert property (aw_new && !abort |-> aw_want && awaddr == aw_want_burst.addr &&
                             awlen[3:0] == aw_want_burst.len) else fails[8]++;
  done_order: assert property (done |-> done_want) else fails[9]++;
  abort_quiet: assert property (abort |=> !aw_new) else fails[10]++;
  idle_true: assert property (idle |-> aw_open == 0 && !awvalid && !wvalid && aw_want == 0)
    else fails[11]++;
  done_soon: assert property (done_wait <= DONE_MAX) else fails[12]++;
  take_issued: assert property (!taken_early) else fails[13]++;
  err_wait: assert property (err_run <= ERR_WAIT_MAX) else fails[14]++;
  wd_clean: assert property (!in_bad && !reg_bad) else fails[15]++;

  cover property (aw_open == OUT_MAX) hits[0]++;
  cover property (awvalid && 10'(awaddr[11:3]) + 10'(awlen) == 10'd511) hits[1]++;
  cover property (awvalid && !awready) hits[2]++;
  cover property (wvalid && !wready) hits[3]++;
  cover property (aw_new && awlen == 15) hits[4]++;
  cover property (issued_cnt != 0 && $past(wlast && w_hs)) hits[5]++;
  cover property (wvalid && wlast) hits[6]++;
  cover property (w_hs) hits[7]++;
  cover property (aw_new && !abort && awaddr[11:0] == 0) hits[8]++;
  cover property (done) hits[9]++;
  cover property (abort) hits[10]++;
  cover property (idle && $past(!idle)) hits[11]++;
  cover property (done_want && done_wait != 0) hits[12]++;
  cover property (wd_hs && !abort) hits[13]++;
  cover property (err_first) hits[14]++;
  cover property (w_hs && wlast) hits[15]++;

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
    $display("formal-sim dma_wr: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "formal-sim dma_wr failed");
    $finish;
  endtask

endmodule

module fv_dma_wr (
    input logic clk_i,
    input logic rst_ni,
    input logic abort_i,
    input logic req_valid_i,
    input logic [31:0] req_addr_i,
    input logic [3:0] req_len_i,
    input logic wd_valid_i,
    input logic [63:0] wd_data_i,
    input logic [7:0] wd_strb_i,
    input logic wd_last_i,
    input logic [8:0] wd_code_i,
    input logic axi_awready_i,
    input logic axi_wready_i,
    input logic [1:0] axi_bresp_i,
    input logic axi_bvalid_i,
    input logic err_block_i,
    input logic mark_req_i,
    input logic mark_beat_i
);

  localparam int N = 8;
  localparam int OUT_MAX = 8;
  localparam int PAGE_BEATS = 4096 / N;
  localparam int DONE_MAX = 3;
  // a short wait, so that a trace reaches it within the proof depth
  localparam int ERR_WAIT_MAX = 4;

  logic req_ready;
  logic wd_ready;
  logic done;
  logic [31:0] awaddr;
  logic [7:0] awlen;
  logic awvalid;
  logic [63:0] wdata;
  logic [7:0] wstrb;
  logic wlast;
  logic wvalid;
  logic bready;
  logic err_valid;
  logic err_first;
  logic err_decerr;
  logic [31:0] err_addr;
  logic idle;
  logic in_bad;
  logic reg_bad;

  wire check_fail;

  // the client forms the request parity where it checked the request
  wire req_par = ^{req_addr_i[31:3], req_len_i};

  mnt_dma_wr #(
      .N       (N),
      .ERR_WAIT(ERR_WAIT_MAX)
  ) dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .abort_i      (abort_i),
      .req_valid_i  (req_valid_i),
      .req_ready_o  (req_ready),
      .req_addr_i   (req_addr_i),
      .req_len_i    (req_len_i),
      .req_par_i    (req_par),
      .wd_valid_i   (wd_valid_i),
      .wd_ready_o   (wd_ready),
      .wd_data_i    (wd_data_i),
      .wd_strb_i    (wd_strb_i),
      .wd_last_i    (wd_last_i),
      .wd_code_i    (wd_code_i),
      .wd_in_bad_o  (in_bad),
      .wd_reg_bad_o (reg_bad),
      .done_o       (done),
      .axi_awaddr_o (awaddr),
      .axi_awlen_o  (awlen),
      .axi_awvalid_o(awvalid),
      .axi_awready_i(axi_awready_i),
      .axi_wdata_o  (wdata),
      .axi_wstrb_o  (wstrb),
      .axi_wlast_o  (wlast),
      .axi_wvalid_o (wvalid),
      .axi_wready_i (axi_wready_i),
      .axi_bresp_i  (axi_bresp_i),
      .axi_bvalid_i (axi_bvalid_i),
      .axi_bready_o (bready),
      .err_block_i  (err_block_i),
      .err_valid_o  (err_valid),
      .err_first_o  (err_first),
      .err_decerr_o (err_decerr),
      .err_addr_o   (err_addr),
      .check_fail_o (check_fail),
      .idle_o       (idle)
  );

  // reset in the first cycle only
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) init_q <= 1'b0;
  always_comb assume (rst_ni == !init_q);

  wire aw_hs = awvalid && axi_awready_i;
  wire w_hs = wvalid && axi_wready_i;
  wire b_hs = axi_bvalid_i && bready;
  wire req_hs = req_valid_i && req_ready;
  wire wd_hs = wd_valid_i && wd_ready;
  wire req_take = req_hs && !abort_i;
  wire wd_take = wd_hs && !abort_i;

  // history of the handshakes, held payloads and the abort level
  logic req_valid_q;
  logic req_hs_q;
  logic [31:0] req_addr_q;
  logic [3:0] req_len_q;
  logic wd_valid_q;
  logic wd_hs_q;
  logic [63:0] wd_data_q;
  logic [7:0] wd_strb_q;
  logic wd_last_q;
  logic [8:0] wd_code_q;
  logic in_bad_q;
  logic reg_bad_q;
  logic awvalid_q;
  logic awready_q;
  logic [31:0] awaddr_q;
  logic [7:0] awlen_q;
  logic wvalid_q;
  logic wready_q;
  logic [63:0] wdata_q;
  logic [7:0] wstrb_q;
  logic wlast_q;
  logic bvalid_q;
  logic bready_q;
  logic [1:0] bresp_q;
  logic abort_q;
  logic idle_q;
  always_ff @(posedge clk_i) begin
    req_valid_q <= req_valid_i;
    req_hs_q <= req_valid_i && req_ready;
    req_addr_q <= req_addr_i;
    req_len_q <= req_len_i;
    wd_valid_q <= wd_valid_i;
    wd_hs_q <= wd_valid_i && wd_ready;
    wd_data_q <= wd_data_i;
    wd_strb_q <= wd_strb_i;
    wd_last_q <= wd_last_i;
    wd_code_q <= wd_code_i;
    in_bad_q <= in_bad;
    reg_bad_q <= reg_bad;
    awvalid_q <= awvalid;
    awready_q <= axi_awready_i;
    awaddr_q <= awaddr;
    awlen_q <= awlen;
    wvalid_q <= wvalid;
    wready_q <= axi_wready_i;
    wdata_q <= wdata;
    wstrb_q <= wstrb;
    wlast_q <= wlast;
    bvalid_q <= axi_bvalid_i;
    bready_q <= bready;
    bresp_q <= axi_bresp_i;
    abort_q <= abort_i;
    idle_q <= idle;
  end
  wire aw_held = !init_q && awvalid_q && !awready_q;
  wire aw_new = awvalid && !aw_held;
  wire w_held = !init_q && wvalid_q && !wready_q;

  // beats the output stage owes for the requests it handed over, under abort too
  logic [7:0] client_owed_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      client_owed_q <= '0;
    end else begin
      client_owed_q <= client_owed_q + (req_hs ? 8'(req_len_i) + 8'd1 : 8'd0) - 8'(wd_hs);
    end
  end

  // output stage: requests and beats held until taken, a waiting request withdrawn or changed
  // at will once the abort is high, every owed beat offered and no other, abort falls only once
  // the unit and the client are idle
  always_comb begin
    assume (req_addr_i[2:0] == 3'b000);
    assume (wd_valid_i == (client_owed_q != 0));
    if (!init_q) begin
      if (!abort_i && req_valid_q && !req_hs_q) begin
        assume (req_valid_i && req_addr_i == req_addr_q && req_len_i == req_len_q);
      end
      if (wd_valid_q && !wd_hs_q) begin
        assume (wd_valid_i && wd_data_i == wd_data_q && wd_strb_i == wd_strb_q &&
                wd_last_i == wd_last_q && wd_code_i == wd_code_q);
      end
      if (abort_q && !abort_i) assume (idle_q && client_owed_q == 0);
    end
  end

  // slave: a response only for a burst whose address and last beat were taken
  logic [4:0] aw_open_q;
  logic [4:0] w_open_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_open_q <= '0;
      w_open_q <= '0;
    end else begin
      aw_open_q <= aw_open_q + 5'(aw_hs) - 5'(b_hs);
      w_open_q <= w_open_q + 5'(w_hs && wlast) - 5'(b_hs);
    end
  end
  always_comb begin
    if (axi_bvalid_i) assume (aw_open_q != 0 && w_open_q != 0);
    if (!init_q && bvalid_q && !bready_q) assume (axi_bvalid_i && axi_bresp_i == bresp_q);
  end

  // lengths of the bursts presented on the address channel, for the data channel
  logic [3:0] aw_len_fifo_q[16];
  logic [3:0] aw_fifo_wr_q;
  logic [3:0] aw_fifo_rd_q;
  logic [3:0] w_beat_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_fifo_wr_q <= '0;
      aw_fifo_rd_q <= '0;
      w_beat_q <= '0;
    end else begin
      if (aw_new) begin
        aw_len_fifo_q[aw_fifo_wr_q] <= awlen[3:0];
        aw_fifo_wr_q <= aw_fifo_wr_q + 1'b1;
      end
      if (w_hs) begin
        w_beat_q <= wlast ? 4'd0 : w_beat_q + 1'b1;
        if (wlast) aw_fifo_rd_q <= aw_fifo_rd_q + 1'b1;
      end
    end
  end

  // beats of taken requests without an address yet, and beats promised by presented addresses
  // but not sent
  wire [4:0] aw_new_beats = aw_new ? 5'(awlen[3:0]) + 5'd1 : 5'd0;
  logic [7:0] unissued_q;
  logic [7:0] w_owed_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unissued_q <= '0;
      w_owed_q <= '0;
    end else begin
      // requests without an address are dropped under abort
      unissued_q <= abort_i ? 8'd0 :
          unissued_q + (req_take ? 8'(req_len_i) + 8'd1 : 8'd0) - 8'(aw_new_beats);
      w_owed_q <= w_owed_q + 8'(aw_new_beats) - 8'(w_hs);
    end
  end

  // cycles a write error has been held back from the report port
  logic [5:0] err_run_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_run_q <= '0;
    end else begin
      err_run_q <= (err_valid && err_block_i && !err_first) ? err_run_q + 1'b1 : 6'd0;
    end
  end

  // requests, the bursts they still owe on the address and response channels, and done pulses
  wire [8:0] req_beat = req_addr_i[11:3];
  wire [9:0] req_end = {1'b0, req_beat} + 10'(req_len_i);
  wire req_cross = req_end[9];
  logic [5:0] aw_owed_q;
  logic [4:0] b_owed_q;
  logic [4:0] done_owed_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_owed_q <= '0;
      b_owed_q <= '0;
      done_owed_q <= '0;
    end else if (abort_i) begin
      aw_owed_q <= '0;
      if (idle) begin
        b_owed_q <= '0;
        done_owed_q <= '0;
      end else begin
        b_owed_q <= b_owed_q - 5'(b_hs);
      end
    end else begin
      aw_owed_q <= aw_owed_q + (req_take ? 6'(1 + req_cross) : 6'd0) - 6'(aw_new);
      b_owed_q <= b_owed_q + (req_take ? 5'(1 + req_cross) : 5'd0) - 5'(b_hs);
      done_owed_q <= done_owed_q + 5'(req_take) - 5'(done);
    end
  end

  // one tracked request
  logic track_q;
  logic [31:0] track_addr_q;
  logic [3:0] track_len_q;
  logic [5:0] track_aw_ahead_q;
  logic [1:0] track_bursts_q;
  logic [4:0] track_b_ahead_q;
  logic [4:0] track_done_ahead_q;
  logic [2:0] track_wait_q;

  wire [8:0] track_beat = track_addr_q[11:3];
  wire [9:0] track_end = {1'b0, track_beat} + 10'(track_len_q);
  wire track_cross = track_end[9];
  wire [3:0] track_first_len = track_cross ? 4'(9'd511 - track_beat) : track_len_q;
  wire [3:0] track_rest_len = track_end[3:0];
  wire [31:0] track_rest_addr = {track_addr_q[31:12] + 20'd1, 12'd0};
  wire track_issued = track_bursts_q == 2'(1 + track_cross);
  wire aw_track = track_q && aw_new && track_aw_ahead_q == 0 && !track_issued;
  wire track_answered = track_b_ahead_q == 0;
  wire done_track = track_q && done && track_done_ahead_q == 0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_q <= 1'b0;
      track_addr_q <= '0;
      track_len_q <= '0;
      track_aw_ahead_q <= '0;
      track_bursts_q <= '0;
      track_b_ahead_q <= '0;
      track_done_ahead_q <= '0;
      track_wait_q <= '0;
    end else if (track_q) begin
      if (abort_i || done_track) track_q <= 1'b0;
      if (aw_new) begin
        if (track_aw_ahead_q != 0) track_aw_ahead_q <= track_aw_ahead_q - 1'b1;
        else if (!track_issued) track_bursts_q <= track_bursts_q + 1'b1;
      end
      if (b_hs && track_b_ahead_q != 0) track_b_ahead_q <= track_b_ahead_q - 1'b1;
      if (done && track_done_ahead_q != 0) track_done_ahead_q <= track_done_ahead_q - 1'b1;
      if (track_answered && !err_block_i) track_wait_q <= track_wait_q + 1'b1;
    end else if (mark_req_i && req_take) begin
      track_q <= 1'b1;
      track_addr_q <= req_addr_i;
      track_len_q <= req_len_i;
      track_aw_ahead_q <= aw_owed_q - 6'(aw_new);
      track_bursts_q <= '0;
      track_b_ahead_q <= b_owed_q - 5'(b_hs) + 5'(1 + req_cross);
      track_done_ahead_q <= done_owed_q - 5'(done);
      track_wait_q <= '0;
    end
  end

  // the client's own requests, for the last flag that a beat's code must carry
  logic [3:0] client_len_q[32];
  logic [4:0] client_wr_q;
  logic [4:0] client_rd_q;
  logic [3:0] client_beat_q;
  wire client_last = client_beat_q == client_len_q[client_rd_q];
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      client_wr_q <= '0;
      client_rd_q <= '0;
      client_beat_q <= '0;
    end else begin
      if (req_hs) begin
        client_len_q[client_wr_q] <= req_len_i;
        client_wr_q <= client_wr_q + 1'b1;
      end
      if (wd_hs) begin
        client_beat_q <= client_last ? 4'd0 : client_beat_q + 1'b1;
        if (client_last) client_rd_q <= client_rd_q + 1'b1;
      end
    end
  end

  // the code of a beat: the parity of each byte with its strobe, and a copy of last that must
  // match the client's flag and the beat's place in its request
  logic [7:0] wd_parity;
  always_comb begin
    for (int b = 0; b < 8; b++) wd_parity[b] = ^{wd_data_i[8*b+:8], wd_strb_i[b]};
  end
  wire wd_bad_expect = wd_code_i[7:0] != wd_parity || wd_code_i[8] != wd_last_i ||
      wd_code_i[8] != client_last;

  // one tracked beat
  logic beat_q;
  logic [9:0] beat_ahead_q;
  logic [63:0] beat_data_q;
  logic [7:0] beat_strb_q;
  wire beat_out = beat_q && w_hs && beat_ahead_q == 0;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= 1'b0;
      beat_ahead_q <= '0;
      beat_data_q <= '0;
      beat_strb_q <= '0;
    end else if (beat_q) begin
      if (abort_i || beat_out) beat_q <= 1'b0;
      else if (w_hs) beat_ahead_q <= beat_ahead_q - 1'b1;
    end else if (mark_beat_i && wd_take) begin
      // a beat goes from the client straight into the data register, with no strobe when its
      // code fails
      beat_q <= 1'b1;
      beat_ahead_q <= 10'(wvalid) - 10'(w_hs);
      beat_data_q <= wd_data_i;
      beat_strb_q <= wd_bad_expect ? 8'h00 : wd_strb_i;
    end
  end

  always_comb begin
    if (!init_q) begin
      no_check_fail: assert (!check_fail);

      // write data checks: a flag only with a beat taken or a beat presented, once per beat, and
      // a beat that failed as it was taken writes no byte
      in_bad_taken: assert (!in_bad || wd_hs);
      reg_bad_valid: assert (!reg_bad || wvalid);
      if (in_bad_q) in_bad_strobes: assert (wvalid && wstrb == 8'h00);
      if (w_held && reg_bad_q) reg_bad_once: assert (!reg_bad);

      // at most eight writes outstanding
      outstanding: assert (aw_open_q <= OUT_MAX);

      // burst shape and held channels
      if (awvalid) begin
        burst_len: assert (awlen <= 8'd15);
        burst_page: assert (10'(awaddr[11:3]) + 10'(awlen) < 10'(PAGE_BEATS));
        burst_align: assert (awaddr[2:0] == 3'b000);
      end
      if (aw_held) aw_stable: assert (awvalid && awaddr == awaddr_q && awlen == awlen_q);
      if (w_held) begin
        w_stable: assert (wvalid && wdata == wdata_q && wstrb == wstrb_q && wlast == wlast_q);
      end

      // a held write error takes the report port in time, and only a held one
      err_wait: assert (err_run_q <= 6'(ERR_WAIT_MAX));
      if (err_first) err_first_held: assert (err_valid);

`ifdef BOUNDED
      // an address only for beats of a taken request, which the client holds, so the data
      // does not wait
      requested: assert (8'(aw_new_beats) <= unissued_q);
      w_no_wait: assert (w_owed_q == 0 || wvalid);
      w_not_early: assert (!wvalid || w_owed_q != 0);

      // last exactly on the final beat of each burst
      if (wvalid) w_last: assert (wlast == (w_beat_q == aw_len_fifo_q[aw_fifo_rd_q]));

`ifndef NO_TRACKING
      // beats leave in the order they were taken
      if (beat_out) w_order: assert (wdata == beat_data_q && wstrb == beat_strb_q);

      // the tracked request leaves in order, split only at 4 KiB
      if (aw_track) begin
        if (track_bursts_q == 0) begin
          track_first: assert (awaddr == track_addr_q && awlen[3:0] == track_first_len);
        end else begin
          track_second: assert (awaddr == track_rest_addr && awlen[3:0] == track_rest_len);
        end
      end

      // done once per request, in order, after its responses, soon after them
      if (done_track) done_after_resp: assert (track_answered && track_issued);
      done_soon: assert (!track_q || track_wait_q <= DONE_MAX);
`endif
      done_counted: assert (!done || done_owed_q != 0 || abort_q);

      // every beat taken outside abort is flagged exactly when its code fails
      if (wd_take) in_bad_code: assert (in_bad == wd_bad_expect);
`endif

      // no new address once the abort is seen
      abort_quiet: assert (!(aw_new && abort_q));

      // idle only when nothing is owed
      idle_true: assert (!idle || (aw_owed_q == 0 && aw_open_q == 0 && !wvalid && !awvalid));
    end
  end

`ifndef NO_HELPERS
  // induction helpers relating the bus counts to the unit's burst queue
  wire [4:0] queue_used = dut.queue_wr - dut.queue_resp;
  wire [4:0] queue_sent = dut.queue_send - dut.queue_resp;
  wire [4:0] queue_sending = dut.queue_issue - dut.queue_send;
  wire [4:0] queue_unissued = dut.queue_wr - dut.queue_issue;
  wire [4:0] queue_out = dut.queue_issue - dut.queue_resp;
  wire [1:0] resp_used = dut.resp_wr_q - dut.resp_rd_q;
  wire w_final = wvalid && wlast;

  always_comb begin
    if (!init_q) begin
      helper_order: assert (7'(queue_sent) + 7'(queue_sending) + 7'(queue_unissued) ==
                            7'(queue_used) && queue_used <= 5'd16);
      helper_out: assert (queue_out <= 5'(OUT_MAX) && resp_used <= 2'd2);
      helper_bounds: assert (5'(awvalid) + 5'(resp_used) <= queue_out &&
                             5'(w_final) + 5'(resp_used) <= queue_sent);
      helper_bursts: assert (aw_owed_q == 6'(queue_unissued) + 6'(aw_new) + 6'(dut.split_valid));
      helper_open: assert (aw_open_q == queue_out - 5'(awvalid) - 5'(resp_used));
      helper_w_open: assert (w_open_q == queue_sent - 5'(w_final) - 5'(resp_used));
      helper_send_cnt: assert (queue_sending != 0 ? dut.send_cnt <= dut.queue_len[dut.queue_send[3:0]] :
                               dut.send_cnt == 4'd0);
      helper_abort: assert (!abort_q || (queue_unissued == 0 && !dut.split_valid));
      helper_aw_par: assert (!dut.aw_valid || dut.aw_par_q == ^{dut.aw_addr_q, dut.aw_len});
      helper_split_par: assert (!dut.split_valid || dut.split_par_q == ^{dut.split_page_q, dut.split_len_q});
      helper_hide: assert (!dut.aw_hide && !dut.aw_failed_q);
      helper_copies: assert (!dut.queue_differ && !dut.w_differ);
      helper_err_wait: assert (dut.err_wait_q == err_run_q && (dut.resp_wr_q != dut.resp_rd_q ||
                               dut.err_wait_q == 0));
    end
  end

  for (genvar slot = 0; slot < 16; slot++) begin : g_helper
    wire live = 4'(slot - dut.queue_resp[3:0]) < queue_used[3:0] || queue_used == 5'd16;
    always_comb begin
      if (!init_q && live) begin
        helper_page: assert (dut.queue_addr_q[slot][2:0] == 3'b000 &&
                             10'(dut.queue_addr_q[slot][11:3]) + 10'(dut.queue_len[slot]) < 10'(PAGE_BEATS));
        helper_queue_par: assert (dut.queue_par_q[slot] == ^{dut.queue_addr_q[slot], dut.queue_len[slot]});
      end
    end
  end
`endif

endmodule

module fv_dma_rd (
    input logic clk_i,
    input logic rst_ni,
    input logic abort_i,
    input logic [3:0] req_valid_i,
    input logic [4*32-1:0] req_addr_i,
    input logic [4*4-1:0] req_len_i,
    input logic axi_arready_i,
    input logic [3:0] axi_rid_i,
    input logic [63:0] axi_rdata_i,
    input logic [1:0] axi_rresp_i,
    input logic axi_rlast_i,
    input logic axi_rvalid_i,
    input logic mark_i,
    input logic [1:0] mark_client_i
);

  localparam int N = 8;
  localparam int OUT_MAX = 8;
  localparam int PAGE_BEATS = 4096 / N;
  localparam int WAIT_MAX = 9;

  // bursts of the tracked request as the slave holds them
  localparam logic [1:0] MARK_NONE = 2'd0;
  localparam logic [1:0] MARK_FIRST = 2'd1;
  localparam logic [1:0] MARK_FINAL = 2'd2;

  logic [3:0] req_ready;
  logic [3:0] arid;
  logic [31:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic arvalid;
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

  wire check_fail;

  mnt_dma_rd #(
      .N(N)
  ) dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .abort_i      (abort_i),
      .req_valid_i  (req_valid_i),
      .req_ready_o  (req_ready),
      .req_addr_i   (req_addr_i),
      .req_len_i    (req_len_i),
      .axi_arid_o   (arid),
      .axi_araddr_o (araddr),
      .axi_arlen_o  (arlen),
      .axi_arsize_o (arsize),
      .axi_arburst_o(arburst),
      .axi_arvalid_o(arvalid),
      .axi_arready_i(axi_arready_i),
      .axi_rid_i    (axi_rid_i),
      .axi_rdata_i  (axi_rdata_i),
      .axi_rresp_i  (axi_rresp_i),
      .axi_rlast_i  (axi_rlast_i),
      .axi_rvalid_i (axi_rvalid_i),
      .axi_rready_o (rready),
      .rd_valid_o   (rd_valid),
      .rd_data_o    (rd_data),
      .rd_last_o    (rd_last),
      .rd_err_o     (rd_err),
      .err_valid_o  (err_valid),
      .err_decerr_o (err_decerr),
      .err_client_o (err_client),
      .err_addr_o   (err_addr),
      .check_fail_o (check_fail),
      .check_client_o(),
      .idle_o       (idle)
  );

  // reset in the first cycle only
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) init_q <= 1'b0;
  always_comb assume (rst_ni == !init_q);

  wire ar_hs = arvalid && axi_arready_i;
  wire r_hs = axi_rvalid_i && rready;
  wire r_done = r_hs && axi_rlast_i;
  wire [1:0] ar_client = arid[1:0];
  wire [1:0] r_client = axi_rid_i[1:0];

  // clients hold a request until it is taken, with a beat-aligned address, and may withdraw or
  // change a waiting request once the abort is high
  logic [3:0] req_valid_q;
  logic [4*32-1:0] req_addr_q;
  logic [4*4-1:0] req_len_q;
  logic [3:0] req_hs_q;
  always_ff @(posedge clk_i) begin
    req_valid_q <= req_valid_i;
    req_addr_q <= req_addr_i;
    req_len_q <= req_len_i;
    req_hs_q <= req_valid_i & req_ready;
  end

  for (genvar c = 0; c < 4; c++) begin : g_client_rules
    always_comb begin
      if (!init_q && !abort_i && req_valid_q[c] && !req_hs_q[c]) begin
        assume (req_valid_i[c]);
        assume (req_addr_i[c*32+:32] == req_addr_q[c*32+:32]);
        assume (req_len_i[c*4+:4] == req_len_q[c*4+:4]);
      end
      assume (req_addr_i[c*32+:3] == 3'b000);
    end
  end

  // the abort level falls only once the unit is idle
  logic abort_q;
  logic idle_q;
  always_ff @(posedge clk_i) begin
    abort_q <= abort_i;
    idle_q  <= idle;
  end
  always_comb if (!init_q && abort_q && !abort_i) assume (idle_q);

  // slave model, one queue of burst lengths per id
  logic [3:0] slave_len_q[4][OUT_MAX];
  logic [2:0] slave_wr_q[4];
  logic [2:0] slave_rd_q[4];
  logic [3:0] slave_cnt_q[4];
  logic [3:0] slave_beat_q[4];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int id = 0; id < 4; id++) begin
        slave_wr_q[id] <= '0;
        slave_rd_q[id] <= '0;
        slave_cnt_q[id] <= '0;
        slave_beat_q[id] <= '0;
      end
    end else begin
      if (ar_hs) begin
        slave_len_q[ar_client][slave_wr_q[ar_client]] <= arlen[3:0];
        slave_wr_q[ar_client] <= slave_wr_q[ar_client] + 1'b1;
      end
      if (r_hs) begin
        slave_beat_q[r_client] <= axi_rlast_i ? 4'd0 : slave_beat_q[r_client] + 1'b1;
        if (axi_rlast_i) slave_rd_q[r_client] <= slave_rd_q[r_client] + 1'b1;
      end
      for (int id = 0; id < 4; id++) begin
        slave_cnt_q[id] <= slave_cnt_q[id] + 4'(ar_hs && ar_client == id) -
            4'(r_done && r_client == id);
      end
    end
  end

  // read data only for an issued burst of its id, held until taken, last on the final beat
  logic rvalid_q;
  logic rready_q;
  logic [3:0] rid_q;
  logic [63:0] rdata_q;
  logic [1:0] rresp_q;
  logic rlast_q;
  always_ff @(posedge clk_i) begin
    rvalid_q <= axi_rvalid_i;
    rready_q <= rready;
    rid_q <= axi_rid_i;
    rdata_q <= axi_rdata_i;
    rresp_q <= axi_rresp_i;
    rlast_q <= axi_rlast_i;
  end
  always_comb begin
    if (axi_rvalid_i) begin
      assume (axi_rid_i[3:2] == 2'b00);
      assume (slave_cnt_q[r_client] != 0);
      assume (axi_rlast_i == (slave_beat_q[r_client] == slave_len_q[r_client][slave_rd_q[r_client]]));
    end
    if (!init_q && rvalid_q && !rready_q) begin
      assume (axi_rvalid_i && axi_rid_i == rid_q && axi_rdata_i == rdata_q);
      assume (axi_rresp_i == rresp_q && axi_rlast_i == rlast_q);
    end
  end

  // bursts outstanding on the bus
  logic [4:0] bus_out_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) bus_out_q <= '0;
    else bus_out_q <= bus_out_q + 5'(ar_hs) - 5'(r_done);
  end

  // address channel history
  logic arvalid_q;
  logic arready_q;
  logic [3:0] arid_q;
  logic [31:0] araddr_q;
  logic [7:0] arlen_q;
  always_ff @(posedge clk_i) begin
    arvalid_q <= arvalid;
    arready_q <= axi_arready_i;
    arid_q <= arid;
    araddr_q <= araddr;
    arlen_q <= arlen;
  end
  wire ar_held = !init_q && arvalid_q && !arready_q;
  wire ar_new = arvalid && !ar_held;

  // bursts each client is owed on the address channel, and usable cycles spent waiting for them
  wire [3:0] take = req_valid_i & req_ready & {4{!abort_i}};
  logic [3:0] bursts_owed_q[4];
  logic [4:0] wait_q[4];
  wire eligible = axi_arready_i && !abort_i && bus_out_q <= 5'd5;

  function automatic logic crosses(input logic [31:0] addr, input logic [3:0] len);
    logic [9:0] last_beat;
    last_beat = 10'(addr[11:3]) + 10'(len);
    return last_beat[9];
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < 4; c++) begin
        bursts_owed_q[c] <= '0;
        wait_q[c] <= '0;
      end
    end else begin
      for (int c = 0; c < 4; c++) begin
        if (abort_i) bursts_owed_q[c] <= '0;
        else
          bursts_owed_q[c] <= bursts_owed_q[c] +
              (take[c] ? 4'(1 + crosses(req_addr_i[c*32+:32], req_len_i[c*4+:4])) : 4'd0) -
              4'(ar_hs && ar_client == c);
        if (abort_i || (ar_hs && ar_client == c) || bursts_owed_q[c] == 0) wait_q[c] <= '0;
        else if (eligible) wait_q[c] <= wait_q[c] + 1'b1;
      end
    end
  end

  // one tracked request of one client
  logic track_q;
  logic [1:0] track_client_q;
  logic [31:0] track_addr_q;
  logic [3:0] track_len_q;
  logic [3:0] track_ar_ahead_q;
  logic [1:0] track_bursts_q;

  wire [1:0] mark_client = mark_client_i;
  wire [31:0] mark_addr = req_addr_i[mark_client*32+:32];
  wire [3:0] mark_len = req_len_i[mark_client*4+:4];

  // split of the tracked request at the 4 KiB boundary
  wire [8:0] track_beat = track_addr_q[11:3];
  wire [9:0] track_end = {1'b0, track_beat} + 10'(track_len_q);
  wire track_cross = track_end[9];
  wire [3:0] track_first_len = track_cross ? 4'(9'd511 - track_beat) : track_len_q;
  wire [3:0] track_rest_len = track_end[3:0];
  wire [31:0] track_rest_addr = {track_addr_q[31:12] + 20'd1, 12'd0};

  wire track_issued = track_bursts_q == 2'(1 + track_cross);
  wire ar_track = track_q && ar_hs && ar_client == track_client_q && track_ar_ahead_q == 0 &&
      !track_issued;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_q <= 1'b0;
      track_client_q <= '0;
      track_addr_q <= '0;
      track_len_q <= '0;
      track_ar_ahead_q <= '0;
      track_bursts_q <= '0;
    end else if (track_q) begin
      if (abort_i || track_issued) track_q <= 1'b0;
      if (ar_hs && ar_client == track_client_q) begin
        if (track_ar_ahead_q != 0) track_ar_ahead_q <= track_ar_ahead_q - 1'b1;
        else if (!track_issued) track_bursts_q <= track_bursts_q + 1'b1;
      end
    end else if (mark_i && take[mark_client]) begin
      track_q <= 1'b1;
      track_client_q <= mark_client;
      track_addr_q <= {mark_addr[31:3], 3'b000};
      track_len_q <= mark_len;
      track_ar_ahead_q <= bursts_owed_q[mark_client] - 4'(ar_hs && ar_client == mark_client);
      track_bursts_q <= '0;
    end
  end

  logic [1:0] slave_mark_q[4][OUT_MAX];
  always_ff @(posedge clk_i) begin
    if (ar_hs) begin
      slave_mark_q[ar_client][slave_wr_q[ar_client]] <= !ar_track ? MARK_NONE :
          (track_bursts_q == 2'(track_cross)) ? MARK_FINAL : MARK_FIRST;
    end
  end

  logic r_hs_q;
  logic [1:0] beat_mark_q;
  logic beat_last_q;
  always_ff @(posedge clk_i) begin
    r_hs_q <= r_hs;
    beat_mark_q <= r_hs ? slave_mark_q[r_client][slave_rd_q[r_client]] : MARK_NONE;
    beat_last_q <= axi_rlast_i;
  end
  wire [3:0] route = r_hs_q ? 4'(1) << rid_q[1:0] : 4'd0;

  always_comb begin
    if (!init_q) begin
      // at most eight reads outstanding
      outstanding: assert (bus_out_q <= OUT_MAX);

      // burst shape on the address channel
      if (arvalid) begin
        burst_len: assert (arlen <= 8'd15);
        burst_page: assert (10'(araddr[11:3]) + 10'(arlen) < 10'(PAGE_BEATS));
        burst_fields: assert (araddr[2:0] == 3'b000 && arsize == 3'd3 && arburst == 2'b01 &&
                              arid[3:2] == 2'b00);
      end
      no_check_fail: assert (!check_fail);
      if (ar_held) begin
        ar_stable: assert (arvalid && arid == arid_q && araddr == araddr_q && arlen == arlen_q);
      end

      // no new address once the abort is seen
      abort_quiet: assert (!(ar_new && abort_q));

      // every beat goes to the client named by its id, one cycle later, with its data
      routing: assert (rd_valid == route);
      routing_data: assert (!r_hs_q || (rd_data == rdata_q && rd_err == rresp_q[1]));
      routing_error: assert (err_valid == (r_hs_q && rresp_q[1]));

`ifndef NO_TRACKING
      // the tracked request leaves in client order, split only at 4 KiB
      if (ar_track) begin
        if (track_bursts_q == 0) begin
          track_first: assert (araddr == track_addr_q && arlen[3:0] == track_first_len);
        end else begin
          track_second: assert (araddr == track_rest_addr && arlen[3:0] == track_rest_len);
        end
      end

      // a beat of the tracked request carries last exactly when it ends the final burst
      if (rd_valid != 0 && beat_mark_q != MARK_NONE) begin
        track_last: assert (rd_last == (beat_last_q && beat_mark_q == MARK_FINAL));
      end
`endif

      // idle only when nothing is held or on the bus
      idle_true: assert (!idle || (bus_out_q == 0 && !arvalid && bursts_owed_q[0] == 0 &&
                                   bursts_owed_q[1] == 0 && bursts_owed_q[2] == 0 &&
                                   bursts_owed_q[3] == 0));
    end
  end

`ifndef NO_HELPERS
  // induction helpers relating the bus counts to the unit's own
  always_comb begin
    if (!init_q) begin
      helper_slave: assert (6'(bus_out_q) == 6'(slave_cnt_q[0]) + 6'(slave_cnt_q[1]) +
                            6'(slave_cnt_q[2]) + 6'(slave_cnt_q[3]));
      helper_slave_id: assert (slave_cnt_q[0] <= 8 && slave_cnt_q[1] <= 8 && slave_cnt_q[2] <= 8 &&
                               slave_cnt_q[3] <= 8);
      helper_count: assert (5'(dut.out_cnt_q) == bus_out_q + 5'(dut.r_done));
      helper_book: assert (5'(dut.out_cnt_q) + 5'(dut.ar_valid_q) + 5'(dut.skid_valid_q) <= 5'd8);
      helper_skid: assert (!dut.skid_valid_q || (dut.skid_addr_q[2:0] == 3'b000 &&
                           10'(dut.skid_addr_q[11:3]) + 10'(dut.skid_len_q) < 10'(PAGE_BEATS)));
      helper_ar_par: assert (!dut.ar_valid_q || dut.ar_par_q == ^{dut.ar_addr_q, dut.ar_len_q, dut.ar_client_q});
      helper_skid_par: assert (!dut.skid_valid_q ||
                               dut.skid_par_q == ^{dut.skid_addr_q, dut.skid_len_q, dut.skid_client_q});
      helper_split_par: assert (!dut.split_valid_q ||
                                dut.split_par_q == ^{dut.split_page_q, dut.split_len_q, dut.split_client_q});
      helper_hide: assert (!dut.ar_hide_q && !dut.ar_failed_q);
      helper_stage: assert (dut.rvalid_s1 == r_hs_q && (!r_hs_q || dut.rid_s1 == rid_q));
    end
  end

  for (genvar c = 0; c < 4; c++) begin : g_helper
    wire [9:0] hold_end = 10'(dut.hold_addr_q[c][8:0]) + 10'(dut.hold_len_q[c]);
    always_comb begin
      if (!init_q && dut.hold_valid_q[c])
        helper_hold_par: assert (dut.hold_par_q[c] == ^{dut.hold_addr_q[c], dut.hold_len_q[c], 2'(c)});
    end
    wire [3:0] held = dut.hold_valid_q[c] ? 4'(1 + hold_end[9]) : 4'd0;
    wire [3:0] staged = 4'(dut.split_valid_q && dut.split_client_q == c) +
        4'(dut.ar_valid_q && dut.ar_client_q == c) + 4'(dut.skid_valid_q && dut.skid_client_q == c);
    always_comb begin
      if (!init_q) helper_owed: assert (bursts_owed_q[c] == (abort_q ? 4'd0 : held + staged));
    end
  end
`endif

  // progress: a taken request reaches the address channel within WAIT_MAX usable cycles
  for (genvar c = 0; c < 4; c++) begin : g_progress
    always_comb if (!init_q) progress: assert (wait_q[c] <= WAIT_MAX);
  end

`ifndef NO_HELPERS
  // place of the tracked request's next burst among its client's staged bursts, oldest first:
  // address register, skid, split half, then the held request
  wire [1:0] tc = track_client_q;
  wire t_ar = dut.ar_valid_q && dut.ar_client_q == tc;
  wire t_skid = dut.skid_valid_q && dut.skid_client_q == tc;
  wire t_split = dut.split_valid_q && dut.split_client_q == tc;
  wire t_hold = dut.hold_valid_q[tc];
  wire [28:0] t_hold_addr = dut.hold_addr_q[tc];
  wire [3:0] t_hold_len = dut.hold_len_q[tc];
  wire [3:0] t_left = 4'(1 + track_cross) - 4'(track_bursts_q);
  wire [3:0] n_ar = 4'(t_ar);
  wire [3:0] n_skid = n_ar + 4'(t_skid);
  wire [3:0] n_split = n_skid + 4'(t_split);
  wire [3:0] t_at = track_ar_ahead_q;

  // one staged burst of the tracked request, number part (0 first, 1 second) at place where
  function automatic logic staged_ok(input logic [3:0] where, input logic part);
    logic [31:0] want_addr;
    logic [3:0] want_len;
    logic want_final;
    want_addr = part ? track_rest_addr : track_addr_q;
    want_len = part ? track_rest_len : track_first_len;
    want_final = part || !track_cross;
    if (where < n_ar) return dut.ar_addr_q == want_addr && dut.ar_len_q == want_len && dut.ar_final_q == want_final;
    if (where < n_skid) return dut.skid_addr_q == want_addr && dut.skid_len_q == want_len &&
        dut.skid_final_q == want_final;
    if (where < n_split) return part && dut.split_page_q == track_addr_q[31:12] + 20'd1 && dut.split_len_q == track_rest_len;
    return !part && where == n_split && t_hold && t_hold_addr == track_addr_q[31:3] && t_hold_len == track_len_q;
  endfunction

  always_comb begin
    if (!init_q && track_q && !track_issued && !abort_q) begin
      helper_track_count: assert (track_bursts_q <= 2'(track_cross) && t_at + t_left <= bursts_owed_q[tc] &&
                                  track_addr_q[2:0] == 3'b000);
      helper_track_next: assert (staged_ok(t_at, track_bursts_q[0]));
      if (t_left == 2 && t_at < n_split) helper_track_rest: assert (staged_ok(t_at + 4'd1, 1'b1));
    end
  end

  // the unit's burst order per client against the slave's queues
  for (genvar id = 0; id < 4; id++) begin : g_order
    wire pending = dut.r_done && dut.r_client == id;
    wire [3:0] order_used = dut.order_wr_q[id] - dut.order_rd_q[id];
    always_comb begin
      if (!init_q) begin
        helper_order_ptrs: assert (dut.order_wr_q[id][2:0] == slave_wr_q[id] &&
                                   dut.order_rd_q[id][2:0] == 3'(slave_rd_q[id] - 3'(pending)) &&
                                   order_used == slave_cnt_q[id] + 4'(pending));
      end
    end
    for (genvar slot = 0; slot < OUT_MAX; slot++) begin : g_slot
      wire live = 3'(slot - dut.order_rd_q[id][2:0]) < order_used[2:0] || order_used == 4'd8;
      wire [3:0] entry = dut.order_q[id*OUT_MAX+slot];
      always_comb begin
        if (!init_q && live && slave_mark_q[id][slot] != MARK_NONE) begin
          helper_order_final: assert (entry[3] == (slave_mark_q[id][slot] == MARK_FINAL));
        end
      end
    end
  end
  always_comb begin
    if (!init_q && r_hs_q) begin
      helper_beat: assert (dut.rlast_s1 == beat_last_q && (beat_mark_q == MARK_NONE ||
                           beat_mark_q == slave_mark_q[dut.r_client][3'(dut.order_rd_q[dut.r_client])]));
    end
  end

  // usable cycles still needed by each client's oldest owed burst: a burst in the address
  // register goes next, a stalled one and every push ahead of it cost one cycle each
  for (genvar c = 0; c < 4; c++) begin : g_potential
    wire in_ar = dut.ar_valid_q && dut.ar_client_q == c;
    wire in_skid = dut.skid_valid_q && dut.skid_client_q == c;
    wire in_split = dut.split_valid_q && dut.split_client_q == c;
    wire [1:0] ahead = 2'(c) - dut.rr_q;
    wire [4:0] potential = in_ar ? 5'd0 : in_skid ? 5'd1 :
        in_split ? 5'd1 + 5'(dut.skid_valid_q) :
        5'd1 + 5'(dut.skid_valid_q) + 5'(dut.split_valid_q) + 5'd2 * 5'(ahead);
    always_comb begin
      if (!init_q && bursts_owed_q[c] != 0 && !abort_q) begin
        helper_potential: assert (wait_q[c] + potential <= 5'(WAIT_MAX));
      end
    end
  end
`endif

endmodule

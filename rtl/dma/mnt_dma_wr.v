module mnt_dma_wr #(
    parameter integer N = 32,
    // cycles a write error waits for the report port, shortened by the proof harness
    parameter integer ERR_WAIT = 32
) (
    input wire clk_i,
    input wire rst_ni,
    input wire abort_i,

    input  wire        req_valid_i,
    output wire        req_ready_o,
    // addresses are beat aligned, their low bits are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [31:0] req_addr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [ 3:0] req_len_i,
    // parity of the beat address and length, formed by the client where it checked the request
    input  wire        req_par_i,

    input  wire           wd_valid_i,
    output wire           wd_ready_o,
    input  wire [8*N-1:0] wd_data_i,
    input  wire [  N-1:0] wd_strb_i,
    input  wire           wd_last_i,
    input  wire [    N:0] wd_code_i,
    output wire           wd_in_bad_o,
    output wire           wd_reg_bad_o,
    output wire           done_o,

    output wire [   31:0] axi_awaddr_o,
    output wire [    7:0] axi_awlen_o,
    output wire           axi_awvalid_o,
    input  wire           axi_awready_i,
    output wire [8*N-1:0] axi_wdata_o,
    output wire [  N-1:0] axi_wstrb_o,
    output wire           axi_wlast_o,
    output wire           axi_wvalid_o,
    input  wire           axi_wready_i,
    input  wire [    1:0] axi_bresp_i,
    input  wire           axi_bvalid_i,
    output wire           axi_bready_o,

    input  wire        err_block_i,
    output wire        err_valid_o,
    output wire        err_first_o,
    output wire        err_decerr_o,
    output wire [31:0] err_addr_o,
    output wire        check_fail_o,

    output wire idle_o
);

  `include "mnt_params.vh"

  localparam integer LEN_W = 4;
  localparam integer PAGE_SHIFT = 12;
  localparam integer PAGE_W = PAGE_SHIFT - BEAT_SHIFT;
  localparam integer PAGE_NUM_W = ADDR_W - PAGE_SHIFT;
  localparam integer QUEUE_DEPTH = 16;
  localparam integer QUEUE_IDX_W = 4;
  localparam integer QUEUE_PTR_W = QUEUE_IDX_W + 1;
  localparam integer RESP_DEPTH = 2;
  localparam integer RESP_IDX_W = 1;
  localparam integer ERR_WAIT_W = 6;
  localparam [ERR_WAIT_W-1:0] ERR_WAIT_MAX = ERR_WAIT[ERR_WAIT_W-1:0];
  localparam integer RESP_PTR_W = RESP_IDX_W + 1;

  integer i;

  // burst queue, entries pass from wr to issue to send to resp
  reg [ADDR_W-1:0] queue_addr_q[0:QUEUE_DEPTH-1];
  reg [QUEUE_DEPTH-1:0] queue_final_q;
  reg [QUEUE_DEPTH-1:0] queue_par_q;

  // second half of a request split at 4 KiB
  reg [PAGE_NUM_W-1:0] split_page_q;
  reg [LEN_W-1:0] split_len_q;
  reg split_par_q;

  // axi state
  reg [ADDR_W-1:0] aw_addr_q;
  reg aw_par_q;
  reg aw_failed_q;
  reg [WORD_W-1:0] w_data_q;
  reg [STRB_W-1:0] w_strb_q;
  reg [1:0] resp_q[0:RESP_DEPTH-1];
  reg [RESP_PTR_W-1:0] resp_wr_q;
  reg [RESP_PTR_W-1:0] resp_rd_q;
  reg bready_q;
  reg [ERR_WAIT_W-1:0] err_wait_q;
  reg done_q;

  // Every register that decides whether a burst or a beat is presented, where WLAST falls or how
  // long a burst is, is kept in three copies and read through their vote (mnt_dma_vote). One
  // upset there would add, drop or reshape a burst on the bus, which no later check could undo.
  wire [QUEUE_PTR_W-1:0] queue_wr;
  wire [QUEUE_PTR_W-1:0] queue_issue;
  wire [QUEUE_PTR_W-1:0] queue_send;
  wire [QUEUE_PTR_W-1:0] queue_resp;
  wire [LEN_W-1:0] queue_len[0:QUEUE_DEPTH-1];
  wire split_valid;
  wire aw_valid;
  wire aw_hide;
  wire [LEN_W-1:0] aw_len;
  wire w_valid;
  wire w_last;
  wire [LEN_W-1:0] send_cnt;

  // queue occupancy
  wire [QUEUE_PTR_W-1:0] queue_used = queue_wr - queue_resp;
  wire [QUEUE_PTR_W-1:0] queue_out = queue_issue - queue_resp;
  wire queue_full = queue_used[QUEUE_PTR_W-1];
  wire [QUEUE_IDX_W-1:0] wr_idx = queue_wr[QUEUE_IDX_W-1:0];
  wire [QUEUE_IDX_W-1:0] issue_idx = queue_issue[QUEUE_IDX_W-1:0];
  wire [QUEUE_IDX_W-1:0] send_idx = queue_send[QUEUE_IDX_W-1:0];
  wire [QUEUE_IDX_W-1:0] resp_idx = queue_resp[QUEUE_IDX_W-1:0];

  // request split at 4 KiB
  wire [PAGE_W-1:0] req_beat = req_addr_i[PAGE_SHIFT-1:BEAT_SHIFT];
  wire [PAGE_W:0] req_end = {1'b0, req_beat} + {{(PAGE_W + 1 - LEN_W) {1'b0}}, req_len_i};
  wire req_cross = req_end[PAGE_W];
  wire [LEN_W-1:0] req_first_len = req_cross ? ~req_beat[LEN_W-1:0] : req_len_i;
  wire [PAGE_NUM_W-1:0] req_next_page = req_addr_i[ADDR_W-1:PAGE_SHIFT] + 1'b1;

  // parity of each part
  wire req_first_par;
  wire req_rest_par;

  assign req_ready_o = abort_i || (!split_valid && !queue_full);
  wire req_take = req_valid_i && req_ready_o && !abort_i;
  wire split_go = split_valid && !queue_full && !abort_i;
  wire queue_push = req_take || split_go;
  wire [ADDR_W-1:0] push_addr = split_go ? {split_page_q, {PAGE_SHIFT{1'b0}}} :
      {req_addr_i[ADDR_W-1:BEAT_SHIFT], {BEAT_SHIFT{1'b0}}};
  wire [LEN_W-1:0] push_len = split_go ? split_len_q : req_first_len;
  wire push_final = split_go || !req_cross;
  wire push_par = split_go ? split_par_q : req_first_par;

  // request check
  wire issue_bad;
  wire aw_bad;

  // A burst that fails its check as it enters the address register is hidden there with its data
  // until abort. One that fails later is already on the bus and completes with all its beats,
  // because AXI does not allow a request to be withdrawn and the slave may hold W beats of it.
  wire aw_present = aw_valid && !aw_hide;
  wire aw_hs = aw_present && axi_awready_i;

  // address issue, the client holds every beat of a request it has handed over
  wire [ADDR_W-1:0] issue_addr = queue_addr_q[issue_idx];
  wire [LEN_W-1:0] issue_len = queue_len[issue_idx];
  wire issue_par = queue_par_q[issue_idx];

  mnt_dma_wr_par u_par (
      .issue_addr_i(issue_addr),
      .issue_len_i (issue_len),
      .issue_par_i (issue_par),
      .issue_bad_o (issue_bad),
      .aw_valid_i  (aw_valid),
      .aw_addr_i   (aw_addr_q),
      .aw_len_i    (aw_len),
      .aw_par_i    (aw_par_q),
      .aw_bad_o    (aw_bad)
  );

  mnt_dma_split_par #(
      .N(N)
  ) u_split_par (
      .par_i      (req_par_i),
      .addr_i     (req_addr_i[ADDR_W-1:BEAT_SHIFT]),
      .len_i      (req_len_i),
      .first_len_i(req_first_len),
      .next_page_i(req_next_page),
      .rest_len_i (req_end[LEN_W-1:0]),
      .first_par_o(req_first_par),
      .rest_par_o (req_rest_par)
  );

  wire aw_go = (!aw_valid || aw_hs) && (queue_issue != queue_wr) &&
      (queue_out < DMA_WR_OUT_MAX[QUEUE_PTR_W-1:0]) && !abort_i;

  // beats pulled from the client into the data register, for bursts whose address is presented
  wire [LEN_W-1:0] send_len = queue_len[send_idx];
  wire [QUEUE_PTR_W-1:0] queue_issued_last = queue_issue - 1'b1;
  wire send_held = aw_hide && (queue_send == queue_issued_last);
  wire send_clear = (queue_send == queue_issue) || send_held;
  wire send_free = !send_clear && (!w_valid || axi_wready_i);
  wire send_go = send_free && wd_valid_i;
  wire send_at_end = (send_cnt == send_len);
  wire send_end = send_go && send_at_end;
  wire send_final = queue_final_q[send_idx];

  // under abort, beats of bursts that were never issued are taken and dropped
  assign wd_ready_o = send_free || (abort_i && send_clear);

  // write responses
  wire b_take = axi_bvalid_i && bready_q;
  wire resp_avail = (resp_wr_q != resp_rd_q);
  wire [1:0] resp_head = resp_q[resp_rd_q[RESP_IDX_W-1:0]];
  wire err_held = resp_avail && resp_head[1];
  wire err_first = err_held && (err_wait_q == ERR_WAIT_MAX);
  wire resp_pop = resp_avail && !(resp_head[1] && err_block_i && !err_first);
  wire [RESP_PTR_W-1:0] resp_wr_next = resp_wr_q + {{RESP_IDX_W{1'b0}}, b_take};
  wire [RESP_PTR_W-1:0] resp_rd_next = resp_rd_q + {{RESP_IDX_W{1'b0}}, resp_pop};
  wire [RESP_PTR_W-1:0] resp_used_next = resp_wr_next - resp_rd_next;

  // next state of the voted registers
  reg [QUEUE_PTR_W-1:0] queue_wr_next;
  reg [QUEUE_PTR_W-1:0] queue_issue_next;
  reg split_valid_next;
  reg aw_valid_next;
  reg aw_hide_next;
  reg w_valid_next;

  // unissued bursts are dropped under abort, and so is a hidden one
  always @(*) begin
    queue_wr_next = queue_wr;
    split_valid_next = split_valid;
    if (abort_i) begin
      queue_wr_next = aw_hide ? queue_issued_last : queue_issue;
      split_valid_next = 1'b0;
    end else begin
      if (queue_push) begin
        queue_wr_next = queue_wr + 1'b1;
      end
      if (split_go) begin
        split_valid_next = 1'b0;
      end else if (req_take && req_cross) begin
        split_valid_next = 1'b1;
      end
    end

    queue_issue_next = queue_issue;
    if (aw_go) begin
      queue_issue_next = queue_issue + 1'b1;
    end else if (abort_i && aw_hide) begin
      queue_issue_next = queue_issued_last;
    end
  end

  always @(*) begin
    aw_valid_next = aw_valid;
    aw_hide_next  = aw_hide;
    if (aw_go) begin
      aw_valid_next = 1'b1;
      aw_hide_next  = issue_bad;
    end else begin
      if (aw_hs || (abort_i && aw_hide)) begin
        aw_valid_next = 1'b0;
      end
      if (abort_i) begin
        aw_hide_next = 1'b0;
      end
    end

    w_valid_next = w_valid;
    if (send_go) begin
      w_valid_next = 1'b1;
    end else if (axi_wready_i) begin
      w_valid_next = 1'b0;
    end
  end

  wire [QUEUE_PTR_W-1:0] queue_send_next = queue_send + {{QUEUE_IDX_W{1'b0}}, send_end};
  wire [QUEUE_PTR_W-1:0] queue_resp_next = queue_resp + {{QUEUE_IDX_W{1'b0}}, resp_pop};
  wire [LEN_W-1:0] aw_len_next = aw_go ? issue_len : aw_len;
  wire w_last_next = send_go ? send_end : w_last;
  wire [LEN_W-1:0] send_cnt_next = !send_go ? send_cnt :
      send_end ? {LEN_W{1'b0}} : send_cnt + 1'b1;

  // voted registers, a copy that differs from the other two is outvoted and rewritten
  wire queue_wr_differ;
  wire queue_issue_differ;
  wire queue_send_differ;
  wire queue_resp_differ;
  wire [QUEUE_DEPTH-1:0] queue_len_differ;
  wire split_valid_differ;
  wire aw_valid_differ;
  wire aw_hide_differ;
  wire aw_len_differ;
  wire w_valid_differ;
  wire w_last_differ;
  wire send_cnt_differ;

  mnt_dma_vote #(
      .WIDTH(QUEUE_PTR_W)
  ) u_queue_wr (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .d_i     (queue_wr_next),
      .q_o     (queue_wr),
      .differ_o(queue_wr_differ)
  );

  mnt_dma_vote #(
      .WIDTH(QUEUE_PTR_W)
  ) u_queue_issue (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .d_i     (queue_issue_next),
      .q_o     (queue_issue),
      .differ_o(queue_issue_differ)
  );

  mnt_dma_vote #(
      .WIDTH(QUEUE_PTR_W)
  ) u_queue_send (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .d_i     (queue_send_next),
      .q_o     (queue_send),
      .differ_o(queue_send_differ)
  );

  mnt_dma_vote #(
      .WIDTH(QUEUE_PTR_W)
  ) u_queue_resp (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .d_i     (queue_resp_next),
      .q_o     (queue_resp),
      .differ_o(queue_resp_differ)
  );

  genvar e;
  generate
    for (e = 0; e < QUEUE_DEPTH; e = e + 1) begin : g_len
      localparam [QUEUE_IDX_W-1:0] INDEX = e;
      wire take = queue_push && (wr_idx == INDEX);

      mnt_dma_vote #(
          .WIDTH(LEN_W)
      ) u_len (
          .clk_i   (clk_i),
          .rst_ni  (rst_ni),
          .d_i     (take ? push_len : queue_len[e]),
          .q_o     (queue_len[e]),
          .differ_o(queue_len_differ[e])
      );
    end
  endgenerate

  mnt_dma_vote #(
      .WIDTH(1)
  ) u_split_valid (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .d_i     (split_valid_next),
      .q_o     (split_valid),
      .differ_o(split_valid_differ)
  );

  mnt_dma_vote #(
      .WIDTH(1)
  ) u_aw_valid (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .d_i     (aw_valid_next),
      .q_o     (aw_valid),
      .differ_o(aw_valid_differ)
  );

  mnt_dma_vote #(
      .WIDTH(1)
  ) u_aw_hide (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .d_i     (aw_hide_next),
      .q_o     (aw_hide),
      .differ_o(aw_hide_differ)
  );

  mnt_dma_vote #(
      .WIDTH(LEN_W)
  ) u_aw_len (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .d_i     (aw_len_next),
      .q_o     (aw_len),
      .differ_o(aw_len_differ)
  );

  mnt_dma_vote #(
      .WIDTH(1)
  ) u_w_valid (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .d_i     (w_valid_next),
      .q_o     (w_valid),
      .differ_o(w_valid_differ)
  );

  mnt_dma_vote #(
      .WIDTH(1)
  ) u_w_last (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .d_i     (w_last_next),
      .q_o     (w_last),
      .differ_o(w_last_differ)
  );

  mnt_dma_vote #(
      .WIDTH(LEN_W)
  ) u_send_cnt (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .d_i     (send_cnt_next),
      .q_o     (send_cnt),
      .differ_o(send_cnt_differ)
  );

  // A copy outvoted on the address side or in the queue changes nothing on the bus and is
  // rewritten at the next edge, so it is not reported. The bound checker reads this flag.
  /* verilator lint_off UNUSEDSIGNAL */
  wire queue_differ = queue_wr_differ || queue_issue_differ || queue_send_differ ||
      queue_resp_differ || (|queue_len_differ) || split_valid_differ || aw_valid_differ ||
      aw_hide_differ || aw_len_differ;
  /* verilator lint_on UNUSEDSIGNAL */

  // a copy of the data channel's control outvoted while a beat is presented fails that beat
  wire w_differ = w_valid_differ || w_last_differ || send_cnt_differ;

  // burst queue entries and the split register
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_final_q <= {QUEUE_DEPTH{1'b0}};
      queue_par_q   <= {QUEUE_DEPTH{1'b0}};
      split_page_q  <= {PAGE_NUM_W{1'b0}};
      split_len_q   <= {LEN_W{1'b0}};
      split_par_q   <= 1'b0;
    end else begin
      if (queue_push) begin
        queue_final_q[wr_idx] <= push_final;
        queue_par_q[wr_idx]   <= push_par;
      end
      if (req_take && req_cross) begin
        split_page_q <= req_next_page;
        split_len_q  <= req_end[LEN_W-1:0];
        split_par_q  <= req_rest_par;
      end
    end
  end

  always @(posedge clk_i) begin
    if (queue_push) begin
      queue_addr_q[wr_idx] <= push_addr;
    end
  end

  // address register
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_addr_q   <= {ADDR_W{1'b0}};
      aw_par_q    <= 1'b0;
      aw_failed_q <= 1'b0;
    end else if (aw_go) begin
      aw_addr_q   <= issue_addr;
      aw_par_q    <= issue_par;
      aw_failed_q <= 1'b0;
    end else if (aw_bad) begin
      aw_failed_q <= 1'b1;
    end
  end

  // a beat whose code fails as it is taken writes no byte, but its burst needs it
  wire wd_bad;
  always @(posedge clk_i) begin
    if (send_go) begin
      w_data_q <= wd_data_i;
      w_strb_q <= wd_bad ? {STRB_W{1'b0}} : wd_strb_i;
    end
  end

  mnt_dma_wd_check #(
      .N(N)
  ) u_wd_check (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .take_i      (send_go),
      .take_end_i  (send_at_end),
      .take_final_i(send_final),
      .wd_data_i   (wd_data_i),
      .wd_strb_i   (wd_strb_i),
      .wd_last_i   (wd_last_i),
      .wd_code_i   (wd_code_i),
      .wd_bad_o    (wd_bad),
      .w_valid_i   (w_valid),
      .w_data_i    (w_data_q),
      .w_strb_i    (w_strb_q),
      .w_last_i    (w_last),
      .w_differ_i  (w_differ),
      .in_bad_o    (wd_in_bad_o),
      .reg_bad_o   (wd_reg_bad_o)
  );

  // response queue, bready falls only while a held error waits for the report port
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resp_wr_q <= {RESP_PTR_W{1'b0}};
      resp_rd_q <= {RESP_PTR_W{1'b0}};
      bready_q  <= 1'b0;
      done_q    <= 1'b0;
      err_wait_q <= {ERR_WAIT_W{1'b0}};
      for (i = 0; i < RESP_DEPTH; i = i + 1) begin
        resp_q[i] <= 2'b00;
      end
    end else begin
      if (b_take) begin
        resp_q[resp_wr_q[RESP_IDX_W-1:0]] <= axi_bresp_i;
      end
      resp_wr_q <= resp_wr_next;
      resp_rd_q <= resp_rd_next;
      bready_q  <= (resp_used_next != RESP_DEPTH[RESP_PTR_W-1:0]);
      done_q    <= resp_pop && queue_final_q[resp_idx];
      if (resp_pop) begin
        err_wait_q <= {ERR_WAIT_W{1'b0}};
      end else if (err_held) begin
        err_wait_q <= err_wait_q + 1'b1;
      end
    end
  end

  assign done_o = done_q;
  // a write error held this long takes the report port from a streaming read error, so that
  // bready is never low for long, and by then a read error has been reported first
  assign err_valid_o = err_held;
  assign err_first_o = err_first;
  assign err_decerr_o = resp_head[0];
  assign err_addr_o = queue_addr_q[resp_idx];
  assign check_fail_o = aw_bad && !aw_failed_q;

  assign axi_awaddr_o = aw_addr_q;
  assign axi_awlen_o = {4'b0000, aw_len};
  assign axi_awvalid_o = aw_present;
  assign axi_wdata_o = w_data_q;
  assign axi_wstrb_o = w_strb_q;
  assign axi_wlast_o = w_last;
  assign axi_wvalid_o = w_valid;
  assign axi_bready_o = bready_q;

  assign idle_o = (queue_wr == queue_resp) && !split_valid && !aw_valid && !w_valid &&
      !resp_avail && !done_q;

endmodule

module mnt_dma_chk #(
    parameter int N = 32
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [    3:0] axi_awid_o,
    input logic [   31:0] axi_awaddr_o,
    input logic [    7:0] axi_awlen_o,
    input logic [    2:0] axi_awsize_o,
    input logic [    1:0] axi_awburst_o,
    input logic           axi_awvalid_o,
    input logic           axi_awready_i,
    input logic [8*N-1:0] axi_wdata_o,
    input logic [  N-1:0] axi_wstrb_o,
    input logic           axi_wlast_o,
    input logic           axi_wvalid_o,
    input logic           axi_wready_i,
    input logic           axi_bvalid_i,
    input logic           axi_bready_o,
    input logic [    3:0] axi_arid_o,
    input logic [   31:0] axi_araddr_o,
    input logic [    7:0] axi_arlen_o,
    input logic [    2:0] axi_arsize_o,
    input logic [    1:0] axi_arburst_o,
    input logic           axi_arvalid_o,
    input logic           axi_arready_i,
    input logic [    3:0] axi_rid_i,
    input logic           axi_rlast_i,
    input logic           axi_rvalid_i,
    input logic           axi_rready_o,

    input logic cmd_abort_i,
    input logic dma_idle_o,

    input logic [3:0] rd_req_valid,
    input logic [3:0] rd_req_ready,
    input logic [4*32-1:0] rd_req_addr,
    input logic [4*4-1:0] rd_req_len,
    input logic [3:0] rd_valid,

    input logic           out_dma_wr_valid_i,
    input logic           dma_out_wr_ready_o,
    input logic [   31:0] out_dma_wr_addr_i,
    input logic [    3:0] out_dma_wr_len_i,
    input logic           out_dma_wd_valid_i,
    input logic           dma_out_wd_ready_o,
    input logic [8*N-1:0] out_dma_wd_data_i,
    input logic [  N-1:0] out_dma_wd_strb_i,
    input logic           out_dma_wd_last_i,
    input logic [    N:0] out_dma_wd_code_i,
    input logic           dma_out_wd_in_bad_o,
    input logic           dma_out_wd_reg_bad_o,

    input logic       dma_cmd_err_valid_o,
    input logic [3:0] dma_cmd_err_code_o,
    input logic [2:0] dma_cmd_err_client_o,
    input logic       dma_cmd_wd_reg_bad_o,

    input logic [3:0] rd_out_cnt_q,
    input logic [7:0] rd_tag_busy_q,
    input logic [4:0] wr_queue_wr_q,
    input logic [4:0] wr_queue_issue_q,
    input logic [4:0] wr_queue_send_q,
    input logic [4:0] wr_queue_resp_q,
    input logic       wr_queue_differ,
    input logic       wr_w_differ,
    input logic       wr_w_reported_q
);

  `include "mnt_params.vh"
  `include "mnt_regs.vh"

  localparam int PAGE_W = 12 - BEAT_SHIFT;
  localparam int QUEUE_DEPTH = 16;

  // transfers
  wire  ar_hs = axi_arvalid_o && axi_arready_i;
  wire  aw_hs = axi_awvalid_o && axi_awready_i;
  wire  w_hs = axi_wvalid_o && axi_wready_i;
  wire  r_hs = axi_rvalid_i && axi_rready_o;
  wire  b_hs = axi_bvalid_i && axi_bready_o;
  wire  wr_hs = out_dma_wr_valid_i && dma_out_wr_ready_o;
  wire  wd_hs = out_dma_wd_valid_i && dma_out_wd_ready_o;

  // a new address is one not held over from the previous cycle
  logic ar_held_q;
  logic aw_held_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_held_q <= 1'b0;
      aw_held_q <= 1'b0;
    end else begin
      ar_held_q <= axi_arvalid_o && !axi_arready_i;
      aw_held_q <= axi_awvalid_o && !axi_awready_i;
    end
  end
  wire aw_new = axi_awvalid_o && !aw_held_q;

  // outstanding bursts seen on the bus
  int  rd_out;
  int  wr_out;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_out <= 0;
      wr_out <= 0;
    end else begin
      rd_out <= rd_out + int'(ar_hs) - int'(r_hs && axi_rlast_i);
      wr_out <= wr_out + int'(aw_hs) - int'(b_hs);
    end
  end

  // reads outstanding per id
  int rd_out_id[4];
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int id = 0; id < 4; id++) rd_out_id[id] <= 0;
    end else begin
      for (int id = 0; id < 4; id++) begin
        rd_out_id[id] <= rd_out_id[id] + int'(ar_hs && int'(axi_arid_o) == id) -
            int'(r_hs && axi_rlast_i && int'(axi_rid_i) == id);
      end
    end
  end

  // the client's last flag against its request lengths, restarted by abort
  int wd_len_q[$];
  int wd_count;
  logic wd_expect_last;
  always_comb begin
    wd_expect_last = (wd_len_q.size() > 0) && (wd_count == wd_len_q[0]);
  end
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wd_len_q.delete();
      wd_count <= 0;
    end else if (cmd_abort_i) begin
      wd_len_q.delete();
      wd_count <= 0;
    end else begin
      if (wr_hs) wd_len_q.push_back(int'(out_dma_wr_len_i));
      if (wd_hs && wd_len_q.size() > 0) begin
        if (wd_expect_last) begin
          void'(wd_len_q.pop_front());
          wd_count <= 0;
        end else begin
          wd_count <= wd_count + 1;
        end
      end
    end
  end

  // beats the client owes for the requests it handed over, whether or not they are issued
  int wd_owed;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wd_owed <= 0;
    end else begin
      wd_owed <= wd_owed + (wr_hs ? int'(out_dma_wr_len_i) + 1 : 0) - int'(wd_hs);
    end
  end

  // write beats of taken requests, presented by address and sent
  longint unsigned in_beats;
  longint unsigned aw_beats;
  longint unsigned w_beats;
  longint unsigned aw_end_q[$];
  wire [63:0] aw_beats_now = aw_beats + (aw_new ? 64'(axi_awlen_o) + 64'd1 : 64'd0);
  logic w_expect_last;
  always_comb begin
    if (aw_end_q.size() > 0) w_expect_last = (w_beats + 1 == aw_end_q[0]);
    else w_expect_last = (w_beats + 1 == aw_beats_now);
  end
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_beats <= 0;
      aw_beats <= 0;
      w_beats  <= 0;
      aw_end_q.delete();
    end else begin
      aw_beats <= aw_beats_now;
      if (cmd_abort_i) begin
        in_beats <= aw_beats_now;
      end else if (wr_hs) begin
        in_beats <= in_beats + 64'(out_dma_wr_len_i) + 64'd1;
      end
      if (aw_new) begin
        aw_end_q.push_back(aw_beats_now);
      end
      if (w_hs) begin
        w_beats <= w_beats + 1;
        if (axi_wlast_o && aw_end_q.size() > 0) begin
          void'(aw_end_q.pop_front());
        end
      end
    end
  end

  // handshake stability on the bus
  a_ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_arvalid_o && !axi_arready_i |=>
      axi_arvalid_o && $stable(
      {axi_arid_o, axi_araddr_o, axi_arlen_o, axi_arsize_o, axi_arburst_o}
  ));
  a_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_awvalid_o && !axi_awready_i |=>
      axi_awvalid_o && $stable(
      {axi_awid_o, axi_awaddr_o, axi_awlen_o, axi_awsize_o, axi_awburst_o}
  ));
  a_w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_wvalid_o && !axi_wready_i |=>
      axi_wvalid_o && $stable(
      {axi_wdata_o, axi_wstrb_o, axi_wlast_o}
  ));

  // burst shape
  a_ar_shape :
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_arvalid_o |->
      int'(axi_arlen_o) < AXI_LEN_MAX && int'(axi_arsize_o) == BEAT_SHIFT &&
      axi_arburst_o == 2'b01 && axi_araddr_o[BEAT_SHIFT-1:0] == 0 && axi_arid_o < 4);
  a_aw_shape :
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_awvalid_o |->
      int'(axi_awlen_o) < AXI_LEN_MAX && int'(axi_awsize_o) == BEAT_SHIFT &&
      axi_awburst_o == 2'b01 && axi_awaddr_o[BEAT_SHIFT-1:0] == 0 && axi_awid_o == 0);
  a_ar_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_arvalid_o |->
      int'(axi_araddr_o[11:BEAT_SHIFT]) + int'(axi_arlen_o) < (1 << PAGE_W));
  a_aw_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_awvalid_o |->
      int'(axi_awaddr_o[11:BEAT_SHIFT]) + int'(axi_awlen_o) < (1 << PAGE_W));

  // outstanding limits
  a_rd_out_max :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_out <= DMA_RD_OUT_MAX);
  a_wr_out_max :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_out <= DMA_WR_OUT_MAX);

  // write data follows its address without a gap, as the client holds every beat it owes
  a_w_after_aw :
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_wvalid_o |-> w_beats < aw_beats_now);
  a_w_no_wait :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_beats < aw_beats |-> axi_wvalid_o);
  a_wlast :
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_wvalid_o |->
      axi_wlast_o == w_expect_last);
  a_aw_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_new |-> in_beats >= aw_beats_now);
  a_wd_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wd_owed > 0 |-> out_dma_wd_valid_i);
  a_wd_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_dma_wd_valid_i |-> wd_owed > 0);
  a_b_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_bvalid_i |-> wr_out > 0);

  // client handshakes, where a request that waits may be withdrawn once the abort is high,
  // because the dma then takes and drops every request. Beats of issued write bursts are still
  // pulled under abort and get no such exception.
  for (genvar c = 0; c < 4; c++) begin : g_client
    a_rd_req_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni) rd_req_valid[c] && !rd_req_ready[c]
        |=> cmd_abort_i || rd_req_valid[c] && $stable(
        {rd_req_addr[c*32+:32], rd_req_len[c*4+:4]}
    ));
    a_rd_req_aligned :
    assert property (@(posedge clk_i) disable iff (!rst_ni) rd_req_valid[c] |->
        rd_req_addr[c*32+:BEAT_SHIFT] == 0);
  end
  a_wr_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_dma_wr_valid_i && !dma_out_wr_ready_o
      |=> cmd_abort_i || out_dma_wr_valid_i && $stable(
      {out_dma_wr_addr_i, out_dma_wr_len_i}
  ));
  a_wr_req_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_dma_wr_valid_i |->
      out_dma_wr_addr_i[BEAT_SHIFT-1:0] == 0);
  a_wd_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_dma_wd_valid_i && !dma_out_wd_ready_o
      |=> out_dma_wd_valid_i && $stable(
      {out_dma_wd_data_i, out_dma_wd_strb_i, out_dma_wd_last_i}
  ));
  a_wd_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_dma_wd_valid_i && !cmd_abort_i &&
      wd_len_q.size() > 0 |-> out_dma_wd_last_i == wd_expect_last);
  // write data code: every beat offered carries the code of its bytes, strobes and last flag, a
  // beat is flagged as taken exactly when that code fails, and a flagged beat writes no byte
  logic [N:0] wd_code_expect;
  always_comb begin
    for (int b = 0; b < N; b++) begin
      wd_code_expect[b] = ^{out_dma_wd_data_i[8*b+:8], out_dma_wd_strb_i[b]};
    end
    wd_code_expect[N] = out_dma_wd_last_i;
  end
  wire wd_code_bad = out_dma_wd_code_i != wd_code_expect ||
      (wd_len_q.size() > 0 && out_dma_wd_code_i[N] != wd_expect_last);
  a_wd_code :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_dma_wd_valid_i |->
      out_dma_wd_code_i == wd_code_expect);
  a_wd_in_good :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !dma_out_wd_in_bad_o);
  a_wd_reg_good :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !dma_out_wd_reg_bad_o);
  a_wd_in_bad_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dma_out_wd_in_bad_o |-> wd_hs);
  a_wd_in_bad_code :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wd_hs && !cmd_abort_i |->
      dma_out_wd_in_bad_o == wd_code_bad);
  a_wd_in_bad_strobes :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dma_out_wd_in_bad_o |=>
      axi_wvalid_o && axi_wstrb_o == '0);
  a_wd_reg_bad_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dma_out_wd_reg_bad_o |-> axi_wvalid_o);
  a_wd_reg_bad_cmd :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dma_cmd_wd_reg_bad_o == dma_out_wd_reg_bad_o);

  // voted copies: equal in a fault-free run, and a disagreement of the data channel's control
  // fails the presented beat unless that beat is already reported
  a_wr_copies_agree :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !wr_queue_differ && !wr_w_differ);
  a_w_differ_reported :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_w_differ && axi_wvalid_o && !wr_w_reported_q |-> dma_out_wd_reg_bad_o);

  a_r_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_rvalid_i |->
      axi_rid_i < 4 && rd_out_id[axi_rid_i[1:0]] > 0);
  a_rd_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(rd_valid));

  // abort
  a_ar_abort :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      cmd_abort_i
  ) && axi_arvalid_o |-> ar_held_q);
  a_aw_abort :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      cmd_abort_i
  ) && axi_awvalid_o |-> aw_held_q);
  a_abort_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_abort_i |->
      (&rd_req_ready) && dma_out_wr_ready_o);
  a_abort_drop :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_abort_i && wr_queue_send_q == wr_queue_issue_q |-> dma_out_wd_ready_o);

  // idle
  a_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dma_idle_o |->
      rd_out == 0 && wr_out == 0 && !axi_arvalid_o && !axi_awvalid_o && !axi_wvalid_o &&
      rd_valid == 0 && !dma_cmd_err_valid_o);

  // error report
  a_err_code :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dma_cmd_err_valid_o |->
      ((dma_cmd_err_code_o == CODE_RD_SLVERR || dma_cmd_err_code_o == CODE_RD_DECERR) &&
       dma_cmd_err_client_o < 4) ||
      ((dma_cmd_err_code_o == CODE_WR_SLVERR || dma_cmd_err_code_o == CODE_WR_DECERR) &&
       int'(dma_cmd_err_client_o) == CLIENT_WRITE) ||
      (dma_cmd_err_code_o == CODE_REQ_CHECK &&
       (dma_cmd_err_client_o < 4 || int'(dma_cmd_err_client_o) == CLIENT_WRITE)));

  // quiet bus in reset; a flop that powers up set while the reset is already low is cleared only
  // by the first clock edge in simulation, so the check samples at the falling edge
  a_reset_quiet :
  assert property (@(negedge clk_i) !rst_ni |->
      !axi_arvalid_o && !axi_awvalid_o && !axi_wvalid_o && !axi_rready_o && !axi_bready_o);

  // read tags
  a_rd_tags :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(
      rd_tag_busy_q
  ) == int'(rd_out_cnt_q) && int'(rd_out_cnt_q) <= DMA_RD_OUT_MAX);
  a_rd_tags_cover_bus :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_out <= int'(rd_out_cnt_q));

  // write queue order
  wire [4:0] queue_send = wr_queue_send_q - wr_queue_resp_q;
  wire [4:0] queue_issue = wr_queue_issue_q - wr_queue_resp_q;
  wire [4:0] queue_used = wr_queue_wr_q - wr_queue_resp_q;
  a_wr_queue_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_send <= queue_issue &&
      queue_issue <= queue_used && int'(queue_used) <= QUEUE_DEPTH &&
      int'(queue_issue) <= DMA_WR_OUT_MAX);
  a_wr_out_cover_bus :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_out <= int'(queue_issue));

endmodule

bind mnt_dma mnt_dma_chk #(
    .N(N)
) u_mnt_dma_chk (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .axi_awid_o          (axi_awid_o),
    .axi_awaddr_o        (axi_awaddr_o),
    .axi_awlen_o         (axi_awlen_o),
    .axi_awsize_o        (axi_awsize_o),
    .axi_awburst_o       (axi_awburst_o),
    .axi_awvalid_o       (axi_awvalid_o),
    .axi_awready_i       (axi_awready_i),
    .axi_wdata_o         (axi_wdata_o),
    .axi_wstrb_o         (axi_wstrb_o),
    .axi_wlast_o         (axi_wlast_o),
    .axi_wvalid_o        (axi_wvalid_o),
    .axi_wready_i        (axi_wready_i),
    .axi_bvalid_i        (axi_bvalid_i),
    .axi_bready_o        (axi_bready_o),
    .axi_arid_o          (axi_arid_o),
    .axi_araddr_o        (axi_araddr_o),
    .axi_arlen_o         (axi_arlen_o),
    .axi_arsize_o        (axi_arsize_o),
    .axi_arburst_o       (axi_arburst_o),
    .axi_arvalid_o       (axi_arvalid_o),
    .axi_arready_i       (axi_arready_i),
    .axi_rid_i           (axi_rid_i),
    .axi_rlast_i         (axi_rlast_i),
    .axi_rvalid_i        (axi_rvalid_i),
    .axi_rready_o        (axi_rready_o),
    .cmd_abort_i         (cmd_abort_i),
    .dma_idle_o          (dma_idle_o),
    .rd_req_valid        (rd_req_valid),
    .rd_req_ready        (rd_req_ready),
    .rd_req_addr         (rd_req_addr),
    .rd_req_len          (rd_req_len),
    .rd_valid            (rd_valid),
    .out_dma_wr_valid_i  (out_dma_wr_valid_i),
    .dma_out_wr_ready_o  (dma_out_wr_ready_o),
    .out_dma_wr_addr_i   (out_dma_wr_addr_i),
    .out_dma_wr_len_i    (out_dma_wr_len_i),
    .out_dma_wd_valid_i  (out_dma_wd_valid_i),
    .dma_out_wd_ready_o  (dma_out_wd_ready_o),
    .out_dma_wd_data_i   (out_dma_wd_data_i),
    .out_dma_wd_strb_i   (out_dma_wd_strb_i),
    .out_dma_wd_last_i   (out_dma_wd_last_i),
    .out_dma_wd_code_i   (out_dma_wd_code_i),
    .dma_out_wd_in_bad_o (dma_out_wd_in_bad_o),
    .dma_out_wd_reg_bad_o(dma_out_wd_reg_bad_o),
    .dma_cmd_err_valid_o (dma_cmd_err_valid_o),
    .dma_cmd_err_code_o  (dma_cmd_err_code_o),
    .dma_cmd_err_client_o(dma_cmd_err_client_o),
    .dma_cmd_wd_reg_bad_o(dma_cmd_wd_reg_bad_o),
    .rd_out_cnt_q        (u_rd.out_cnt_q),
    .rd_tag_busy_q       (u_rd.tag_busy_q),
    .wr_queue_wr_q       (u_wr.queue_wr),
    .wr_queue_issue_q    (u_wr.queue_issue),
    .wr_queue_send_q     (u_wr.queue_send),
    .wr_queue_resp_q     (u_wr.queue_resp),
    .wr_queue_differ     (u_wr.queue_differ),
    .wr_w_differ         (u_wr.w_differ),
    .wr_w_reported_q     (u_wr.u_wd_check.w_reported_q)
);

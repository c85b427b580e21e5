module mnt_dma_rd #(
    parameter integer N = 32
) (
    input wire clk_i,
    input wire rst_ni,
    input wire abort_i,

    input  wire [   3:0] req_valid_i,
    output wire [   3:0] req_ready_o,
    // addresses are beat aligned, their low bits are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [4*32-1:0] req_addr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [ 4*4-1:0] req_len_i,

    output wire [    3:0] axi_arid_o,
    output wire [   31:0] axi_araddr_o,
    output wire [    7:0] axi_arlen_o,
    output wire [    2:0] axi_arsize_o,
    output wire [    1:0] axi_arburst_o,
    output wire           axi_arvalid_o,
    input  wire           axi_arready_i,
    input  wire [    3:0] axi_rid_i,
    input  wire [8*N-1:0] axi_rdata_i,
    input  wire [    1:0] axi_rresp_i,
    input  wire           axi_rlast_i,
    input  wire           axi_rvalid_i,
    output wire           axi_rready_o,

    output wire [    3:0] rd_valid_o,
    output wire [8*N-1:0] rd_data_o,
    output wire           rd_last_o,
    output wire           rd_err_o,

    output wire        err_valid_o,
    output wire        err_decerr_o,
    output wire [ 1:0] err_client_o,
    output wire [31:0] err_addr_o,
    output wire        check_fail_o,
    output wire [ 1:0] check_client_o,

    output wire idle_o
);

  `include "mnt_params.vh"

  localparam integer CLIENTS = 4;
  localparam integer CLIENT_IDX_W = 2;
  localparam integer LEN_W = 4;
  localparam integer PAGE_SHIFT = 12;
  localparam integer PAGE_W = PAGE_SHIFT - BEAT_SHIFT;
  localparam integer PAGE_NUM_W = ADDR_W - PAGE_SHIFT;
  localparam integer BEAT_ADDR_W = ADDR_W - BEAT_SHIFT;
  localparam integer TAGS = DMA_RD_OUT_MAX;
  localparam integer TAG_W = $clog2(TAGS);
  localparam integer CNT_W = $clog2(DMA_RD_OUT_MAX + 1);
  localparam integer FIFO_PTR_W = TAG_W + 1;
  localparam integer FIFO_ENTRY_W = TAG_W + 1;
  localparam [1:0] BURST_INCR = 2'b01;

  integer i;

  // client holding registers
  reg [CLIENTS-1:0] hold_valid_q;
  reg [BEAT_ADDR_W-1:0] hold_addr_q[0:CLIENTS-1];
  reg [LEN_W-1:0] hold_len_q[0:CLIENTS-1];
  reg [CLIENTS-1:0] hold_par_q;
  reg [CLIENT_IDX_W-1:0] rr_q;

  // second half of a request split at 4 KiB
  reg split_valid_q;
  reg [CLIENT_IDX_W-1:0] split_client_q;
  reg [PAGE_NUM_W-1:0] split_page_q;
  reg [LEN_W-1:0] split_len_q;
  reg split_par_q;

  // address channel register and skid
  reg ar_valid_q;
  reg [CLIENT_IDX_W-1:0] ar_client_q;
  reg [ADDR_W-1:0] ar_addr_q;
  reg [LEN_W-1:0] ar_len_q;
  reg ar_final_q;
  reg ar_par_q;
  reg ar_hide_q;
  reg ar_failed_q;
  reg skid_valid_q;
  reg [CLIENT_IDX_W-1:0] skid_client_q;
  reg [ADDR_W-1:0] skid_addr_q;
  reg [LEN_W-1:0] skid_len_q;
  reg skid_final_q;
  reg skid_par_q;

  // outstanding bursts
  reg [CNT_W-1:0] out_cnt_q;
  reg [TAGS-1:0] tag_busy_q;
  reg [ADDR_W-1:0] tag_addr_q[0:TAGS-1];

  // per-client burst order, entry is {final, tag}
  reg [FIFO_ENTRY_W-1:0] order_q[0:CLIENTS*TAGS-1];
  reg [FIFO_PTR_W-1:0] order_wr_q[0:CLIENTS-1];
  reg [FIFO_PTR_W-1:0] order_rd_q[0:CLIENTS-1];

  // read data stage
  reg rready_q;
  reg rvalid_s1;
  reg [AXI_ID_W-1:0] rid_s1;
  reg [WORD_W-1:0] rdata_s1;
  reg [1:0] rresp_s1;
  reg rlast_s1;

  // round-robin pick
  reg grant_any;
  reg [CLIENT_IDX_W-1:0] grant_idx;
  reg [CLIENT_IDX_W-1:0] rr_idx;
  always @(*) begin
    grant_any = 1'b0;
    grant_idx = rr_q;
    for (i = 0; i < CLIENTS; i = i + 1) begin
      rr_idx = rr_q + i[CLIENT_IDX_W-1:0];
      if (!grant_any && hold_valid_q[rr_idx]) begin
        grant_any = 1'b1;
        grant_idx = rr_idx;
      end
    end
  end

  // issue conditions, a burst in the address register counts as outstanding
  wire [CNT_W-1:0] booked = out_cnt_q + {{(CNT_W - 1) {1'b0}}, ar_valid_q};
  wire issue_ok = !skid_valid_q && (booked < DMA_RD_OUT_MAX[CNT_W-1:0]) && !abort_i;
  wire split_go = split_valid_q && issue_ok;
  wire grant_go = !split_valid_q && issue_ok && grant_any;

  reg [CLIENTS-1:0] grant_vec;
  always @(*) begin
    grant_vec = {CLIENTS{1'b0}};
    grant_vec[grant_idx] = grant_go;
  end

  // 4 KiB split of the picked request
  wire [BEAT_ADDR_W-1:0] pick_addr = hold_addr_q[grant_idx];
  wire [LEN_W-1:0] pick_len = hold_len_q[grant_idx];
  wire [PAGE_W-1:0] pick_beat = pick_addr[PAGE_W-1:0];
  wire [PAGE_W:0] pick_end = {1'b0, pick_beat} + {{(PAGE_W + 1 - LEN_W) {1'b0}}, pick_len};
  wire pick_cross = pick_end[PAGE_W];
  wire [LEN_W-1:0] pick_first_len = pick_cross ? ~pick_beat[LEN_W-1:0] : pick_len;
  wire [LEN_W-1:0] pick_rest_len = pick_end[LEN_W-1:0];
  wire [PAGE_NUM_W-1:0] pick_next_page = pick_addr[BEAT_ADDR_W-1:PAGE_W] + 1'b1;

  // the parity of the held request covers the client index that becomes ARID
  wire pick_par = hold_par_q[grant_idx];
  wire pick_first_par;
  wire pick_rest_par;

  mnt_dma_split_par #(
      .N(N)
  ) u_split_par (
      .par_i      (pick_par),
      .addr_i     (pick_addr),
      .len_i      (pick_len),
      .first_len_i(pick_first_len),
      .next_page_i(pick_next_page),
      .rest_len_i (pick_rest_len),
      .first_par_o(pick_first_par),
      .rest_par_o (pick_rest_par)
  );

  // burst entering the address stage
  wire push = split_go || grant_go;
  wire [CLIENT_IDX_W-1:0] push_client = split_go ? split_client_q : grant_idx;
  wire [ADDR_W-1:0] push_addr = split_go ? {split_page_q, {PAGE_SHIFT{1'b0}}} :
      {pick_addr, {BEAT_SHIFT{1'b0}}};
  wire [LEN_W-1:0] push_len = split_go ? split_len_q : pick_first_len;
  wire push_final = split_go || !pick_cross;
  wire push_par = split_go ? split_par_q : pick_first_par;

  // free tag, lowest first
  reg [TAG_W-1:0] free_tag;
  always @(*) begin
    free_tag = {TAG_W{1'b0}};
    for (i = TAGS - 1; i >= 0; i = i - 1) begin
      if (!tag_busy_q[i]) begin
        free_tag = i[TAG_W-1:0];
      end
    end
  end

  // request check
  wire [CLIENTS-1:0] req_par;
  wire skid_bad;
  wire push_bad;
  wire ar_bad;
  wire [CLIENTS*BEAT_ADDR_W-1:0] req_beat_addr;
  genvar r;
  generate
    for (r = 0; r < CLIENTS; r = r + 1) begin : g_req
      assign req_beat_addr[r*BEAT_ADDR_W+:BEAT_ADDR_W] = req_addr_i[r*ADDR_W+BEAT_SHIFT+:BEAT_ADDR_W];
    end
  endgenerate

  mnt_dma_rd_par #(
      .N(N)
  ) u_par (
      .req_addr_i   (req_beat_addr),
      .req_len_i    (req_len_i),
      .req_par_o    (req_par),
      .skid_addr_i  (skid_addr_q),
      .skid_len_i   (skid_len_q),
      .skid_client_i(skid_client_q),
      .skid_par_i   (skid_par_q),
      .skid_bad_o   (skid_bad),
      .push_addr_i  (push_addr),
      .push_len_i   (push_len),
      .push_client_i(push_client),
      .push_par_i   (push_par),
      .push_bad_o   (push_bad),
      .ar_valid_i   (ar_valid_q),
      .ar_addr_i    (ar_addr_q),
      .ar_len_i     (ar_len_q),
      .ar_client_i  (ar_client_q),
      .ar_par_i     (ar_par_q),
      .ar_bad_o     (ar_bad)
  );

  // A burst that fails its check as it enters the address register is hidden there until abort.
  // One that fails later is already on the bus and stays presented, because AXI does not allow a
  // request to be withdrawn. ARVALID comes from flops alone for the same reason.
  wire ar_present = ar_valid_q && !ar_hide_q;

  // bursts are booked when the address is taken
  wire ar_hs = ar_present && axi_arready_i;

  // returned beat lookup
  wire r_client_ok = (rid_s1[AXI_ID_W-1:CLIENT_IDX_W] == {(AXI_ID_W - CLIENT_IDX_W) {1'b0}});
  wire [CLIENT_IDX_W-1:0] r_client = rid_s1[CLIENT_IDX_W-1:0];
  wire [FIFO_PTR_W-1:0] r_order_rd = order_rd_q[r_client];
  wire [FIFO_ENTRY_W-1:0] r_head = order_q[{r_client, r_order_rd[TAG_W-1:0]}];
  wire r_head_final = r_head[TAG_W];
  wire [TAG_W-1:0] r_head_tag = r_head[TAG_W-1:0];
  wire r_beat = rvalid_s1 && r_client_ok;
  wire r_done = r_beat && rlast_s1;

  // client requests
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q <= {CLIENTS{1'b0}};
      rr_q <= {CLIENT_IDX_W{1'b0}};
      hold_par_q <= {CLIENTS{1'b0}};
      for (i = 0; i < CLIENTS; i = i + 1) begin
        hold_addr_q[i] <= {BEAT_ADDR_W{1'b0}};
        hold_len_q[i]  <= {LEN_W{1'b0}};
      end
    end else begin
      for (i = 0; i < CLIENTS; i = i + 1) begin
        if (abort_i) begin
          hold_valid_q[i] <= 1'b0;
        end else if (req_valid_i[i] && req_ready_o[i]) begin
          hold_valid_q[i] <= 1'b1;
          hold_addr_q[i]  <= req_addr_i[i*ADDR_W+BEAT_SHIFT+:BEAT_ADDR_W];
          hold_len_q[i]   <= req_len_i[i*LEN_W+:LEN_W];
          hold_par_q[i]   <= req_par[i];
        end else if (grant_vec[i]) begin
          hold_valid_q[i] <= 1'b0;
        end
      end
      if (grant_go) begin
        rr_q <= grant_idx + 1'b1;
      end
    end
  end

  // split state
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      split_valid_q  <= 1'b0;
      split_client_q <= {CLIENT_IDX_W{1'b0}};
      split_page_q   <= {PAGE_NUM_W{1'b0}};
      split_len_q    <= {LEN_W{1'b0}};
      split_par_q    <= 1'b0;
    end else if (abort_i || split_go) begin
      split_valid_q <= 1'b0;
    end else if (grant_go && pick_cross) begin
      split_valid_q  <= 1'b1;
      split_client_q <= grant_idx;
      split_page_q   <= pick_next_page;
      split_len_q    <= pick_rest_len;
      split_par_q    <= pick_rest_par;
    end
  end

  // address channel, a burst still in the skid under abort was never presented and is dropped, as
  // is a hidden burst in the address register
  wire ar_free = !ar_valid_q || ar_hs;
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q    <= 1'b0;
      ar_client_q   <= {CLIENT_IDX_W{1'b0}};
      ar_addr_q     <= {ADDR_W{1'b0}};
      ar_len_q      <= {LEN_W{1'b0}};
      ar_final_q    <= 1'b0;
      ar_par_q      <= 1'b0;
      ar_hide_q     <= 1'b0;
      ar_failed_q   <= 1'b0;
      skid_valid_q  <= 1'b0;
      skid_client_q <= {CLIENT_IDX_W{1'b0}};
      skid_addr_q   <= {ADDR_W{1'b0}};
      skid_len_q    <= {LEN_W{1'b0}};
      skid_final_q  <= 1'b0;
      skid_par_q    <= 1'b0;
    end else begin
      if (ar_free) begin
        if (skid_valid_q && !abort_i) begin
          ar_valid_q   <= 1'b1;
          ar_client_q  <= skid_client_q;
          ar_addr_q    <= skid_addr_q;
          ar_len_q     <= skid_len_q;
          ar_final_q   <= skid_final_q;
          ar_par_q     <= skid_par_q;
          ar_hide_q    <= skid_bad;
          ar_failed_q  <= 1'b0;
          skid_valid_q <= 1'b0;
        end else if (push) begin
          ar_valid_q  <= 1'b1;
          ar_client_q <= push_client;
          ar_addr_q   <= push_addr;
          ar_len_q    <= push_len;
          ar_final_q  <= push_final;
          ar_par_q    <= push_par;
          ar_hide_q   <= push_bad;
          ar_failed_q <= 1'b0;
        end else begin
          ar_valid_q <= 1'b0;
        end
      end else if (push) begin
        skid_valid_q  <= 1'b1;
        skid_client_q <= push_client;
        skid_addr_q   <= push_addr;
        skid_len_q    <= push_len;
        skid_final_q  <= push_final;
        skid_par_q    <= push_par;
      end
      if (ar_bad && !ar_free) begin
        ar_failed_q <= 1'b1;
      end
      if (abort_i) begin
        skid_valid_q <= 1'b0;
        if (ar_hide_q) begin
          ar_valid_q <= 1'b0;
          ar_hide_q  <= 1'b0;
        end
      end
    end
  end

  // tags and outstanding count
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_cnt_q  <= {CNT_W{1'b0}};
      tag_busy_q <= {TAGS{1'b0}};
    end else begin
      case ({
        ar_hs, r_done
      })
        2'b10:   out_cnt_q <= out_cnt_q + 1'b1;
        2'b01:   out_cnt_q <= out_cnt_q - 1'b1;
        default: out_cnt_q <= out_cnt_q;
      endcase
      for (i = 0; i < TAGS; i = i + 1) begin
        if (ar_hs && (free_tag == i[TAG_W-1:0])) begin
          tag_busy_q[i] <= 1'b1;
        end else if (r_done && (r_head_tag == i[TAG_W-1:0])) begin
          tag_busy_q[i] <= 1'b0;
        end
      end
    end
  end

  // burst start addresses, read only while their tag is busy
  always @(posedge clk_i) begin
    if (ar_hs) begin
      tag_addr_q[free_tag] <= ar_addr_q;
    end
  end

  // burst order per client
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (i = 0; i < CLIENTS; i = i + 1) begin
        order_wr_q[i] <= {FIFO_PTR_W{1'b0}};
        order_rd_q[i] <= {FIFO_PTR_W{1'b0}};
      end
      for (i = 0; i < CLIENTS * TAGS; i = i + 1) begin
        order_q[i] <= {FIFO_ENTRY_W{1'b0}};
      end
    end else begin
      if (ar_hs) begin
        order_q[{ar_client_q, order_wr_q[ar_client_q][TAG_W-1:0]}] <= {ar_final_q, free_tag};
        order_wr_q[ar_client_q] <= order_wr_q[ar_client_q] + 1'b1;
      end
      if (r_done) begin
        order_rd_q[r_client] <= r_order_rd + 1'b1;
      end
    end
  end

  // read data stage, rready rises once out of reset
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rready_q  <= 1'b0;
      rvalid_s1 <= 1'b0;
      rid_s1    <= {AXI_ID_W{1'b0}};
      rresp_s1  <= 2'b00;
      rlast_s1  <= 1'b0;
    end else begin
      rready_q  <= 1'b1;
      rvalid_s1 <= axi_rvalid_i && rready_q;
      if (axi_rvalid_i && rready_q) begin
        rid_s1   <= axi_rid_i;
        rresp_s1 <= axi_rresp_i;
        rlast_s1 <= axi_rlast_i;
      end
    end
  end

  always @(posedge clk_i) begin
    if (axi_rvalid_i && rready_q) begin
      rdata_s1 <= axi_rdata_i;
    end
  end

  // client ports
  genvar c;
  generate
    for (c = 0; c < CLIENTS; c = c + 1) begin : g_client
      assign req_ready_o[c] = abort_i || !hold_valid_q[c] || grant_vec[c];
      assign rd_valid_o[c]  = r_beat && (r_client == c);
    end
  endgenerate

  assign rd_data_o = rdata_s1;
  assign rd_last_o = rlast_s1 && r_head_final;
  assign rd_err_o = rresp_s1[1];

  assign err_valid_o = r_beat && rresp_s1[1];
  assign err_decerr_o = rresp_s1[0];
  assign err_client_o = r_client;
  assign err_addr_o = tag_addr_q[r_head_tag];
  assign check_fail_o = ar_bad && !ar_failed_q;
  assign check_client_o = ar_client_q;

  assign axi_arid_o = {{(AXI_ID_W - CLIENT_IDX_W) {1'b0}}, ar_client_q};
  assign axi_araddr_o = ar_addr_q;
  assign axi_arlen_o = {4'b0000, ar_len_q};
  assign axi_arsize_o = BEAT_SHIFT[2:0];
  assign axi_arburst_o = BURST_INCR;
  assign axi_arvalid_o = ar_present;
  assign axi_rready_o = rready_q;

  assign idle_o = !(|hold_valid_q) && !split_valid_q && !ar_valid_q && !skid_valid_q &&
      (out_cnt_q == {CNT_W{1'b0}}) && !rvalid_s1;

endmodule

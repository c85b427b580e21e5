module mnt_out_wr #(
    parameter integer N = 32,
    parameter integer BEAT_DEPTH = 32,
    parameter integer REQ_DEPTH = 16,
    parameter integer TILE_DEPTH = 4
) (
    input wire clk_i,
    input wire rst_ni,
    input wire cmd_layer_start_i,
    input wire cmd_abort_i,

    // requests and tile entries from the walk
    input  wire                           req_push_i,
    input  wire [                   31:0] req_addr_i,
    input  wire [                    3:0] req_len_i,
    output wire [$clog2(REQ_DEPTH+1)-1:0] req_count_o,
    input  wire                           tile_push_i,
    input  wire [                    8:0] tile_kgroup_i,

    // finished beats, the last beat of a pixel marked
    input  wire           beat_push_i,
    input  wire [8*N-1:0] beat_data_i,
    input  wire [  N-1:0] beat_strb_i,
    input  wire           beat_last_i,
    input  wire           beat_end_i,
    input  wire [    N:0] beat_code_i,
    input  wire           beat_bad_i,
    output wire           beat_pop_o,
    output wire           beat_drop_o,

    // re-check result of the pixel at the gate
    input  wire                   res_valid_i,
    input  wire                   res_bad_i,
    input  wire                   res_tile_last_i,
    input  wire [$clog2(8*N)-1:0] res_pixel_i,
    output wire                   res_pop_o,

    output wire        out_dma_wr_valid_o,
    input  wire        dma_out_wr_ready_i,
    output wire [31:0] out_dma_wr_addr_o,
    output wire [ 3:0] out_dma_wr_len_o,
    output wire        out_dma_wr_par_o,

    output wire           out_dma_wd_valid_o,
    input  wire           dma_out_wd_ready_i,
    output wire [8*N-1:0] out_dma_wd_data_o,
    output wire [  N-1:0] out_dma_wd_strb_o,
    output wire           out_dma_wd_last_o,
    output wire [    N:0] out_dma_wd_code_o,
    input  wire           dma_out_wd_in_bad_i,
    input  wire           dma_out_wd_reg_bad_i,

    input  wire                   dma_out_wr_done_i,
    output wire                   written_o,
    output wire [            8:0] written_kgroup_o,
    output wire                   fault_o,
    output wire [$clog2(8*N)-1:0] fault_pixel_o,
    output wire [            1:0] fault_src_o,

    output wire quiet_o,
    output wire idle_o
);

  // shared sizes, only some are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "mnt_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LEN_W = 4;
  localparam integer REQ_W = ADDR_W + LEN_W + 1;
  localparam integer CODE_W = N + 1;
  localparam integer BEAT_W = CODE_W + 1 + STRB_W + WORD_W;
  localparam integer SRC_W = 2;
  localparam integer BEAT_CNT_W = $clog2(BEAT_DEPTH + 1);
  localparam integer REQ_CNT_W = $clog2(REQ_DEPTH + 1);
  localparam integer TILE_CNT_W = $clog2(TILE_DEPTH + 1);
  localparam integer DONE_W = PIX_CNT_W + 1;
  localparam integer VRD_BEATS = 0;
  localparam integer VRD_PIXEL = VRD_BEATS + BEAT_CNT_W;
  localparam integer VRD_TILE_LAST = VRD_PIXEL + PIX_W;
  localparam integer VRD_DROP = VRD_TILE_LAST + 1;
  localparam integer VRD_SRC = VRD_DROP + 1;
  localparam integer VRD_ENTRY_W = VRD_SRC + SRC_W;
  localparam integer END_REQS = 0;
  localparam integer END_PIXEL = END_REQS + PIX_CNT_W;
  localparam integer END_FAILED = END_PIXEL + PIX_W;
  localparam integer END_SRC = END_FAILED + 1;
  localparam integer END_ENTRY_W = END_SRC + SRC_W;
  localparam integer TAG_W = 8;

  // request queue head
  wire req_head_valid;
  wire [REQ_W-1:0] req_head;
  wire [ADDR_W-1:0] req_head_addr = req_head[REQ_W-1-:ADDR_W];
  wire [LEN_W-1:0] req_head_len = req_head[LEN_W:1];
  wire req_head_par = req_head[0];

  // request verdict head, one verdict per request in request order
  wire vrd_head_valid;
  wire [VRD_ENTRY_W-1:0] vrd_head;
  wire [REQ_CNT_W-1:0] vrd_count;
  wire [SRC_W-1:0] vrd_head_src = vrd_head[VRD_SRC+:SRC_W];
  wire vrd_head_drop = vrd_head[VRD_DROP];
  wire vrd_head_tile_last = vrd_head[VRD_TILE_LAST];
  wire [PIX_W-1:0] vrd_head_pixel = vrd_head[VRD_PIXEL+:PIX_W];
  wire [BEAT_CNT_W-1:0] vrd_head_beats = vrd_head[VRD_BEATS+:BEAT_CNT_W];

  // tile queue heads, kgroup from the walk and the outcome from the request side
  wire tile_head_valid;
  wire [KG_W-1:0] tile_head_kgroup;
  wire [TILE_CNT_W-1:0] tile_count;
  wire end_head_valid;
  wire [END_ENTRY_W-1:0] end_head;
  wire [TILE_CNT_W-1:0] end_count;
  wire [SRC_W-1:0] end_head_src = end_head[END_SRC+:SRC_W];
  wire end_head_failed = end_head[END_FAILED];
  wire [PIX_W-1:0] end_head_pixel = end_head[END_PIXEL+:PIX_W];
  wire [PIX_CNT_W-1:0] end_head_reqs = end_head[END_REQS+:PIX_CNT_W];

  // beat buffer head
  wire beat_head_valid;
  wire [BEAT_W-1:0] beat_head;
  wire [BEAT_CNT_W-1:0] beat_count;

  // gate, the failure source has the re-check in bit 0 and an output check in bit 1
  reg fail_q;
  reg [PIX_W-1:0] fail_pixel_q;
  reg [SRC_W-1:0] fail_src_q;
  reg [BEAT_CNT_W-1:0] req_beats_q;

  // Presented request. The valid and the beats owed to taken requests or left by dropped ones
  // are kept in three copies and read through their vote, because one flip there would present a
  // stale request again or hand out beats for the wrong burst with passing codes.
  wire wr_valid;
  reg [ADDR_W-1:0] wr_addr_q;
  reg [LEN_W-1:0] wr_len_q;
  reg wr_par_q;
  wire [BEAT_CNT_W-1:0] owed;
  wire [BEAT_CNT_W-1:0] discard;
  reg [PIX_CNT_W-1:0] tile_reqs_q;

  // sequence tags of the beats pushed into and popped from the buffer
  reg [TAG_W-1:0] push_tag_q;
  reg [TAG_W-1:0] pop_tag_q;

  reg [DONE_W-1:0] done_cnt_q;
  reg written_q;
  reg [KG_W-1:0] written_kgroup_q;
  reg fault_q;
  reg [PIX_W-1:0] fault_pixel_q;
  reg [SRC_W-1:0] fault_src_q;

  wire queue_flush = cmd_abort_i || cmd_layer_start_i;

  // No beat of a pixel that failed its re-check or an output check, or of a later pixel of the
  // tile, is buffered, and a beat whose result is missing counts as failed. The sources of every
  // failure in the tile are kept, the pixel of the first.
  wire gate_in = beat_push_i && !cmd_abort_i;
  wire res_fail = res_bad_i || !res_valid_i;
  wire gate_fail = fail_q || res_fail || beat_bad_i;
  wire [SRC_W-1:0] gate_src = fail_src_q | {beat_bad_i, res_fail};
  wire beat_in = gate_in && !gate_fail;
  wire beat_drop = gate_in && gate_fail;
  wire pixel_end = gate_in && beat_end_i;
  wire tile_end = pixel_end && res_tile_last_i;
  wire [BEAT_CNT_W-1:0] req_beats_next = req_beats_q + {{(BEAT_CNT_W - 1) {1'b0}}, beat_in};
  wire vrd_push = gate_in && beat_last_i;
  wire [VRD_ENTRY_W-1:0] vrd_entry = {
    gate_src, gate_fail, res_tile_last_i, fail_q ? fail_pixel_q : res_pixel_i, req_beats_q
  };

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fail_q <= 1'b0;
      fail_pixel_q <= {PIX_W{1'b0}};
      fail_src_q <= {SRC_W{1'b0}};
      req_beats_q <= {BEAT_CNT_W{1'b0}};
    end else if (queue_flush) begin
      fail_q <= 1'b0;
      fail_src_q <= {SRC_W{1'b0}};
      req_beats_q <= {BEAT_CNT_W{1'b0}};
    end else begin
      if (gate_in) begin
        fail_q <= gate_fail && !tile_end;
        fail_src_q <= tile_end ? {SRC_W{1'b0}} : gate_src;
        if (!fail_q) begin
          fail_pixel_q <= res_pixel_i;
        end
      end
      if (vrd_push) begin
        req_beats_q <= {BEAT_CNT_W{1'b0}};
      end else begin
        req_beats_q <= req_beats_next;
      end
    end
  end

  // the head request goes to the DMA once its beats are all buffered, or is dropped with them
  wire head_ready = req_head_valid && vrd_head_valid && !cmd_abort_i;
  wire drop = head_ready && vrd_head_drop;
  wire present = head_ready && !vrd_head_drop && (discard == {BEAT_CNT_W{1'b0}}) &&
      (!wr_valid || dma_out_wr_ready_i);
  wire req_pop = present || drop;
  wire end_push = req_pop && vrd_head_tile_last;
  wire [PIX_CNT_W-1:0] tile_reqs_next = tile_reqs_q + {{(PIX_CNT_W - 1) {1'b0}}, present};
  wire wr_take = wr_valid && dma_out_wr_ready_i;
  wire [BEAT_CNT_W-1:0] wr_beats = {{(BEAT_CNT_W - LEN_W) {1'b0}}, wr_len_q} + 1'b1;
  wire [BEAT_CNT_W-1:0] present_beats = {{(BEAT_CNT_W - LEN_W) {1'b0}}, req_head_len} + 1'b1;

  // beats leave for taken requests, then discarded beats once nothing is owed ahead of them
  wire wd_valid = beat_head_valid && (owed != {BEAT_CNT_W{1'b0}});
  wire wd_take = wd_valid && dma_out_wd_ready_i;
  wire discard_pop = beat_head_valid && (discard != {BEAT_CNT_W{1'b0}}) &&
      (owed == {BEAT_CNT_W{1'b0}}) && !wr_valid;
  wire beat_pop = wd_take || discard_pop;

  // under abort the owed beats are sent, then the rest is dropped
  wire quiet = !wr_valid && (owed == {BEAT_CNT_W{1'b0}});
  wire beat_flush = (cmd_abort_i && quiet) || cmd_layer_start_i;

  // the head tile ends when every request it gave the DMA is done, dones beyond it are later tiles'
  wire [DONE_W-1:0] end_head_done = {{(DONE_W - PIX_CNT_W) {1'b0}}, end_head_reqs};
  wire tile_hit = tile_head_valid && end_head_valid && (done_cnt_q >= end_head_done) &&
      !cmd_abort_i;

  // The sequence tags count apart from the buffer pointers. The push tag is folded into the
  // parity bits of the code as a beat enters and the pop tag removed as it leaves, so a beat read
  // from the wrong slot reaches the DMA with a code that fails. A flush empties the buffer by
  // bringing the pop tag up to the push tag, not by clearing both, so beats left in the memory by
  // an earlier layer keep older tags.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_tag_q <= {TAG_W{1'b0}};
      pop_tag_q  <= {TAG_W{1'b0}};
    end else if (beat_flush) begin
      pop_tag_q <= push_tag_q;
    end else begin
      push_tag_q <= push_tag_q + {{(TAG_W - 1) {1'b0}}, beat_in};
      pop_tag_q  <= pop_tag_q + {{(TAG_W - 1) {1'b0}}, beat_pop};
    end
  end

  wire [CODE_W-1:0] push_code = beat_code_i ^ {{(CODE_W - TAG_W) {1'b0}}, push_tag_q};
  wire [CODE_W-1:0] pop_code = beat_head[BEAT_W-1-:CODE_W] ^
      {{(CODE_W - TAG_W) {1'b0}}, pop_tag_q};

  // The request parity is formed where the walk has just checked the request and travels with
  // it to the DMA, which checks it again before the address channel. The queue and the presented
  // registers are then covered, which a parity formed at the DMA port would not cover.
  wire req_par = ^{req_addr_i[ADDR_W-1:BEAT_SHIFT], req_len_i};

  mnt_out_fifo #(
      .WIDTH(REQ_W),
      .DEPTH(REQ_DEPTH)
  ) u_req_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (queue_flush),
      .push_i     (req_push_i),
      .push_data_i({req_addr_i, req_len_i, req_par}),
      .pop_valid_o(req_head_valid),
      .pop_i      (req_pop),
      .pop_data_o (req_head),
      .count_o    (req_count_o)
  );

  mnt_out_fifo #(
      .WIDTH(VRD_ENTRY_W),
      .DEPTH(REQ_DEPTH)
  ) u_vrd_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (queue_flush),
      .push_i     (vrd_push),
      .push_data_i(vrd_entry),
      .pop_valid_o(vrd_head_valid),
      .pop_i      (req_pop),
      .pop_data_o (vrd_head),
      .count_o    (vrd_count)
  );

  mnt_out_fifo #(
      .WIDTH(KG_W),
      .DEPTH(TILE_DEPTH)
  ) u_tile_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (queue_flush),
      .push_i     (tile_push_i),
      .push_data_i(tile_kgroup_i),
      .pop_valid_o(tile_head_valid),
      .pop_i      (tile_hit),
      .pop_data_o (tile_head_kgroup),
      .count_o    (tile_count)
  );

  mnt_out_fifo #(
      .WIDTH(END_ENTRY_W),
      .DEPTH(TILE_DEPTH)
  ) u_end_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (queue_flush),
      .push_i     (end_push),
      .push_data_i({vrd_head_src, vrd_head_drop, vrd_head_pixel, tile_reqs_next}),
      .pop_valid_o(end_head_valid),
      .pop_i      (tile_hit),
      .pop_data_o (end_head),
      .count_o    (end_count)
  );

  mnt_out_fifo #(
      .WIDTH(BEAT_W),
      .DEPTH(BEAT_DEPTH)
  ) u_beat_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (beat_flush),
      .push_i     (beat_in),
      .push_data_i({push_code, beat_last_i, beat_strb_i, beat_data_i}),
      .pop_valid_o(beat_head_valid),
      .pop_i      (beat_pop),
      .pop_data_o (beat_head),
      .count_o    (beat_count)
  );

  // request port
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_addr_q <= {ADDR_W{1'b0}};
      wr_len_q  <= {LEN_W{1'b0}};
      wr_par_q  <= 1'b0;
    end else if (present) begin
      wr_addr_q <= req_head_addr;
      wr_len_q  <= req_head_len;
      wr_par_q  <= req_head_par;
    end
  end

  // next state of the voted registers
  wire wr_valid_next = present || (wr_valid && !dma_out_wr_ready_i);
  wire [BEAT_CNT_W-1:0] owed_next = owed + (wr_take ? wr_beats : {BEAT_CNT_W{1'b0}}) -
      {{(BEAT_CNT_W - 1) {1'b0}}, wd_take};
  wire [BEAT_CNT_W-1:0] discard_next = beat_flush ? {BEAT_CNT_W{1'b0}} :
      discard + (drop ? vrd_head_beats : {BEAT_CNT_W{1'b0}}) -
      {{(BEAT_CNT_W - 1) {1'b0}}, discard_pop};

  // an outvoted copy is rewritten at the next edge and changes nothing at the ports
  /* verilator lint_off UNUSEDSIGNAL */
  wire wr_valid_differ;
  wire owed_differ;
  wire discard_differ;
  /* verilator lint_on UNUSEDSIGNAL */

  mnt_dma_vote #(
      .WIDTH(1)
  ) u_wr_valid (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .d_i     (wr_valid_next),
      .q_o     (wr_valid),
      .differ_o(wr_valid_differ)
  );

  mnt_dma_vote #(
      .WIDTH(BEAT_CNT_W)
  ) u_owed (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .d_i     (owed_next),
      .q_o     (owed),
      .differ_o(owed_differ)
  );

  mnt_dma_vote #(
      .WIDTH(BEAT_CNT_W)
  ) u_discard (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .d_i     (discard_next),
      .q_o     (discard),
      .differ_o(discard_differ)
  );

  // tile request count
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tile_reqs_q <= {PIX_CNT_W{1'b0}};
    end else if (queue_flush || end_push) begin
      tile_reqs_q <= {PIX_CNT_W{1'b0}};
    end else begin
      tile_reqs_q <= tile_reqs_next;
    end
  end

  // write data checks of the DMA against the tile of each beat
  wire wd_fail;

  mnt_out_wtrack #(
      .BEAT_DEPTH(BEAT_DEPTH),
      .TILE_DEPTH(TILE_DEPTH)
  ) u_wtrack (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (queue_flush),
      .present_i      (present),
      .present_beats_i(present_beats),
      .tile_end_i     (end_push),
      .take_i         (wd_take),
      .in_bad_i       (dma_out_wd_in_bad_i),
      .reg_bad_i      (dma_out_wd_reg_bad_i),
      .hit_i          (tile_hit),
      .hit_fail_o     (wd_fail)
  );

  // write responses against the head tile, a tile with a failed write data check fails with
  // pixel 0
  wire tile_failed = end_head_failed || wd_fail;
  wire [SRC_W-1:0] tile_src = end_head_src | {wd_fail, 1'b0};

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_cnt_q <= {DONE_W{1'b0}};
      written_q <= 1'b0;
      written_kgroup_q <= {KG_W{1'b0}};
      fault_q <= 1'b0;
      fault_pixel_q <= {PIX_W{1'b0}};
      fault_src_q <= {SRC_W{1'b0}};
    end else begin
      written_q <= tile_hit && !tile_failed;
      fault_q   <= tile_hit && tile_failed;
      if (tile_hit) begin
        written_kgroup_q <= tile_head_kgroup;
        fault_pixel_q <= end_head_failed ? end_head_pixel : {PIX_W{1'b0}};
        fault_src_q <= tile_src;
      end
      if (queue_flush) begin
        done_cnt_q <= {DONE_W{1'b0}};
      end else begin
        done_cnt_q <= done_cnt_q - (tile_hit ? end_head_done : {DONE_W{1'b0}}) +
            {{(DONE_W - 1) {1'b0}}, dma_out_wr_done_i};
      end
    end
  end

  assign beat_pop_o = beat_pop;
  assign beat_drop_o = beat_drop;
  assign res_pop_o = pixel_end;

  assign out_dma_wr_valid_o = wr_valid;
  assign out_dma_wr_addr_o = wr_addr_q;
  assign out_dma_wr_len_o = wr_len_q;
  assign out_dma_wr_par_o = wr_par_q;

  assign out_dma_wd_valid_o = wd_valid;
  assign out_dma_wd_code_o = pop_code;
  assign out_dma_wd_last_o = beat_head[STRB_W+WORD_W];
  assign out_dma_wd_strb_o = beat_head[WORD_W+:STRB_W];
  assign out_dma_wd_data_o = beat_head[WORD_W-1:0];

  assign written_o = written_q;
  assign written_kgroup_o = written_kgroup_q;
  assign fault_o = fault_q;
  assign fault_pixel_o = fault_pixel_q;
  assign fault_src_o = fault_src_q;

  assign quiet_o = quiet;
  assign idle_o = quiet && (cmd_abort_i || ((req_count_o == {REQ_CNT_W{1'b0}}) &&
      (vrd_count == {REQ_CNT_W{1'b0}}) && (tile_count == {TILE_CNT_W{1'b0}}) &&
      (end_count == {TILE_CNT_W{1'b0}}) && (beat_count == {BEAT_CNT_W{1'b0}}) &&
      (discard == {BEAT_CNT_W{1'b0}}) && !written_q && !fault_q));

endmodule

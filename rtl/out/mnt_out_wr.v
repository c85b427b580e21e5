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
    input  wire [          $clog2(8*N):0] tile_reqs_i,

    // finished beats
    input  wire           beat_push_i,
    input  wire [8*N-1:0] beat_data_i,
    input  wire [  N-1:0] beat_strb_i,
    input  wire           beat_last_i,
    output wire           beat_pop_o,

    output wire        out_dma_wr_valid_o,
    input  wire        dma_out_wr_ready_i,
    output wire [31:0] out_dma_wr_addr_o,
    output wire [ 3:0] out_dma_wr_len_o,

    output wire           out_dma_wd_valid_o,
    input  wire           dma_out_wd_ready_i,
    output wire [8*N-1:0] out_dma_wd_data_o,
    output wire [  N-1:0] out_dma_wd_strb_o,
    output wire           out_dma_wd_last_o,

    input  wire       dma_out_wr_done_i,
    output wire       written_o,
    output wire [8:0] written_kgroup_o,

    output wire quiet_o,
    output wire idle_o
);

  // shared sizes, only some are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "mnt_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LEN_W = 4;
  localparam integer REQ_W = ADDR_W + LEN_W;
  localparam integer TILE_W = KG_W + PIX_CNT_W;
  localparam integer BEAT_W = 1 + STRB_W + WORD_W;
  localparam integer BEAT_CNT_W = $clog2(BEAT_DEPTH + 1);
  localparam integer REQ_CNT_W = $clog2(REQ_DEPTH + 1);
  localparam integer TILE_CNT_W = $clog2(TILE_DEPTH + 1);

  // request queue head
  wire req_head_valid;
  wire [REQ_W-1:0] req_head;
  wire [ADDR_W-1:0] req_head_addr = req_head[REQ_W-1:LEN_W];
  wire [LEN_W-1:0] req_head_len = req_head[LEN_W-1:0];
  wire [BEAT_CNT_W-1:0] req_head_beats = {{(BEAT_CNT_W - LEN_W) {1'b0}}, req_head_len} + 1'b1;

  // tile queue head
  wire tile_head_valid;
  wire [TILE_W-1:0] tile_head;
  wire [KG_W-1:0] tile_head_kgroup = tile_head[TILE_W-1:PIX_CNT_W];
  wire [PIX_CNT_W-1:0] tile_head_reqs = tile_head[PIX_CNT_W-1:0];
  wire [TILE_CNT_W-1:0] tile_count;

  // beat buffer head
  wire beat_head_valid;
  wire [BEAT_W-1:0] beat_head;
  wire [BEAT_CNT_W-1:0] beat_count;

  // presented request
  reg wr_valid_q;
  reg [ADDR_W-1:0] wr_addr_q;
  reg [LEN_W-1:0] wr_len_q;

  // beats buffered and not yet claimed by a presented request
  reg [BEAT_CNT_W-1:0] unclaimed_q;
  // beats owed to requests the DMA has taken
  reg [BEAT_CNT_W-1:0] owed_q;

  reg [PIX_CNT_W-1:0] done_cnt_q;
  reg written_q;
  reg [KG_W-1:0] written_kgroup_q;

  // a request is presented once all its beats are buffered
  wire wr_take = wr_valid_q && dma_out_wr_ready_i;
  wire present = req_head_valid && (unclaimed_q >= req_head_beats) &&
      (!wr_valid_q || dma_out_wr_ready_i) && !cmd_abort_i;
  wire [BEAT_CNT_W-1:0] wr_beats = {{(BEAT_CNT_W - LEN_W) {1'b0}}, wr_len_q} + 1'b1;

  // beats leave only for taken requests
  wire wd_valid = beat_head_valid && (owed_q != {BEAT_CNT_W{1'b0}});
  wire wd_take = wd_valid && dma_out_wd_ready_i;
  wire beat_in = beat_push_i && !cmd_abort_i;

  // under abort the owed beats are sent, then the rest is dropped
  wire quiet = !wr_valid_q && (owed_q == {BEAT_CNT_W{1'b0}});
  wire queue_flush = cmd_abort_i || cmd_layer_start_i;
  wire beat_flush = (cmd_abort_i && quiet) || cmd_layer_start_i;

  // the head tile is written when its last request is done
  wire tile_hit = tile_head_valid && (done_cnt_q == tile_head_reqs) && !cmd_abort_i;

  mnt_out_fifo #(
      .WIDTH(REQ_W),
      .DEPTH(REQ_DEPTH)
  ) u_req_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (queue_flush),
      .push_i     (req_push_i),
      .push_data_i({req_addr_i, req_len_i}),
      .pop_valid_o(req_head_valid),
      .pop_i      (present),
      .pop_data_o (req_head),
      .count_o    (req_count_o)
  );

  mnt_out_fifo #(
      .WIDTH(TILE_W),
      .DEPTH(TILE_DEPTH)
  ) u_tile_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (queue_flush),
      .push_i     (tile_push_i),
      .push_data_i({tile_kgroup_i, tile_reqs_i}),
      .pop_valid_o(tile_head_valid),
      .pop_i      (tile_hit),
      .pop_data_o (tile_head),
      .count_o    (tile_count)
  );

  mnt_out_fifo #(
      .WIDTH(BEAT_W),
      .DEPTH(BEAT_DEPTH)
  ) u_beat_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (beat_flush),
      .push_i     (beat_in),
      .push_data_i({beat_last_i, beat_strb_i, beat_data_i}),
      .pop_valid_o(beat_head_valid),
      .pop_i      (wd_take),
      .pop_data_o (beat_head),
      .count_o    (beat_count)
  );

  // request port
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_valid_q <= 1'b0;
      wr_addr_q  <= {ADDR_W{1'b0}};
      wr_len_q   <= {LEN_W{1'b0}};
    end else if (present) begin
      wr_valid_q <= 1'b1;
      wr_addr_q  <= req_head_addr;
      wr_len_q   <= req_head_len;
    end else if (dma_out_wr_ready_i) begin
      wr_valid_q <= 1'b0;
    end
  end

  // beat accounting
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unclaimed_q <= {BEAT_CNT_W{1'b0}};
      owed_q <= {BEAT_CNT_W{1'b0}};
    end else begin
      if (beat_flush) begin
        unclaimed_q <= {BEAT_CNT_W{1'b0}};
      end else begin
        unclaimed_q <= unclaimed_q + {{(BEAT_CNT_W - 1) {1'b0}}, beat_in} -
            (present ? req_head_beats : {BEAT_CNT_W{1'b0}});
      end
      owed_q <= owed_q + (wr_take ? wr_beats : {BEAT_CNT_W{1'b0}}) -
          {{(BEAT_CNT_W - 1) {1'b0}}, wd_take};
    end
  end

  // write responses against the head tile
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_cnt_q <= {PIX_CNT_W{1'b0}};
      written_q <= 1'b0;
      written_kgroup_q <= {KG_W{1'b0}};
    end else begin
      written_q <= tile_hit;
      if (tile_hit) begin
        written_kgroup_q <= tile_head_kgroup;
      end
      if (queue_flush) begin
        done_cnt_q <= {PIX_CNT_W{1'b0}};
      end else begin
        done_cnt_q <= (tile_hit ? {PIX_CNT_W{1'b0}} : done_cnt_q) +
            {{(PIX_CNT_W - 1) {1'b0}}, dma_out_wr_done_i};
      end
    end
  end

  assign beat_pop_o = wd_take;

  assign out_dma_wr_valid_o = wr_valid_q;
  assign out_dma_wr_addr_o = wr_addr_q;
  assign out_dma_wr_len_o = wr_len_q;

  assign out_dma_wd_valid_o = wd_valid;
  assign out_dma_wd_last_o = beat_head[BEAT_W-1];
  assign out_dma_wd_strb_o = beat_head[BEAT_W-2:WORD_W];
  assign out_dma_wd_data_o = beat_head[WORD_W-1:0];

  assign written_o = written_q;
  assign written_kgroup_o = written_kgroup_q;

  assign quiet_o = quiet;
  assign idle_o = quiet && (cmd_abort_i || ((req_count_o == {REQ_CNT_W{1'b0}}) &&
      (tile_count == {TILE_CNT_W{1'b0}}) && (beat_count == {BEAT_CNT_W{1'b0}}) && !written_q));

endmodule

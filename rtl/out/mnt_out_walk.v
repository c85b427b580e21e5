module mnt_out_walk #(
    parameter integer N = 32,
    parameter integer BEAT_DEPTH = 32,
    parameter integer REQ_DEPTH = 16,
    parameter integer TILE_DEPTH = 4
) (
    input wire clk_i,
    input wire rst_ni,

    input wire        cmd_cfg_raw_i,
    input wire [12:0] cmd_cfg_k_i,
    input wire [ 9:0] cmd_cfg_w_out_i,
    input wire [31:0] cmd_cfg_out_base_i,
    input wire [31:0] cmd_cfg_out_plane_i,
    input wire [31:0] cmd_cfg_out_row_i,
    input wire        cmd_layer_start_i,
    input wire        cmd_abort_i,

    input  wire                 cmd_out_drain_valid_i,
    output wire                 out_cmd_drain_ready_o,
    input  wire                 cmd_out_drain_bank_i,
    input  wire [          8:0] cmd_out_drain_kgroup_i,
    input  wire [          9:0] cmd_out_drain_oy_i,
    input  wire [          9:0] cmd_out_drain_ox_i,
    input  wire [$clog2(8*N):0] cmd_out_drain_pixels_i,

    // bank read and its sideband
    output wire                   rd_en_o,
    output wire                   rd_bank_o,
    output wire [$clog2(8*N)-1:0] rd_pixel_o,
    output wire                   rd_req_last_o,
    output wire                   rd_tile_last_o,
    output wire                   rd_buf_o,
    output wire [          N-1:0] rd_live_o,
    output wire [            3:0] rd_live_par_o,
    output wire                   rd_flag_par_o,
    output wire [            1:0] rd_kgroup_o,
    output wire                   rd_bad_o,

    // write requests and tile entries
    output wire                           req_push_o,
    output wire [                   31:0] req_addr_o,
    output wire [                    3:0] req_len_o,
    input  wire [$clog2(REQ_DEPTH+1)-1:0] req_count_i,
    output wire                           tile_push_o,
    output wire [                    8:0] tile_kgroup_o,

    // beat credits and tile completion
    input wire beat_pop_i,
    input wire beat_drop_i,
    input wire credit_clear_i,
    input wire tile_done_i,

    output wire idle_o
);

  // shared sizes, only some are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "mnt_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LEN_W = 4;
  localparam integer REQ_PIX_W = 4;
  localparam integer CHUNK_W = 5;
  localparam integer REM_W = KG_W + LOG_N + 1;
  localparam integer SETUP_W = 3;
  localparam [SETUP_W-1:0] SETUP_CYCLES = 3'd4;
  localparam integer CREDIT_W = $clog2(BEAT_DEPTH + 1);
  localparam integer REQ_CNT_W = $clog2(REQ_DEPTH + 1);
  localparam integer TILE_CNT_W = $clog2(TILE_DEPTH + 1);
  localparam [CREDIT_W-1:0] BEATS_INT8 = 1;
  localparam [CREDIT_W-1:0] BEATS_RAW = 4;
  localparam [CREDIT_W-1:0] CREDIT_INT8 = BEAT_DEPTH[CREDIT_W-1:0] - BEATS_INT8;
  localparam [CREDIT_W-1:0] CREDIT_RAW = BEAT_DEPTH[CREDIT_W-1:0] - BEATS_RAW;
  localparam [REQ_CNT_W-1:0] REQ_ROOM = REQ_DEPTH[REQ_CNT_W-1:0] - 1'b1;
  localparam [TILE_CNT_W-1:0] TILE_ROOM = TILE_DEPTH[TILE_CNT_W-1:0] - 1'b1;

  // next job
  reg next_valid_q;
  reg [SETUP_W-1:0] next_wait_q;
  reg next_bank_q;
  reg [KG_W-1:0] next_kgroup_q;
  reg [DIM_W-1:0] next_oy_q;
  reg [DIM_W-1:0] next_ox_q;
  reg [PIX_CNT_W-1:0] next_pixels_q;

  // layer strides
  reg [ADDR_W-1:0] out_base_q;
  reg [ADDR_W-1:0] out_plane_q;
  reg [ADDR_W-1:0] out_row_q;

  // next job setup, settles SETUP_CYCLES after the job is taken
  reg [ADDR_W-1:0] plane_low_s1;
  reg [ADDR_W-1:0] plane_high_s1;
  reg [ADDR_W-1:0] row_low_s1;
  reg [ADDR_W-1:0] row_high_s1;
  reg [REM_W-1:0] remain_s1;
  reg [ADDR_W-1:0] plane_s2;
  reg [ADDR_W-1:0] row_s2;
  reg [ADDR_W-1:0] column_s2;
  reg [N-1:0] live_s2;
  reg [ADDR_W-1:0] base_s3;
  reg [ADDR_W-1:0] offset_s3;
  reg [ADDR_W-1:0] row_next_s3;
  reg [ADDR_W-1:0] addr_s4;
  reg [ADDR_W-1:0] row_next_s4;

  // active job
  reg act_valid_q;
  reg act_bank_q;
  reg [KG_W-1:0] act_kgroup_q;
  reg [N-1:0] act_live_q;
  reg [PIX_CNT_W-1:0] act_left_q;
  reg [PIX_W-1:0] act_pixel_q;
  reg [DIM_W-1:0] act_ox_q;
  reg [ADDR_W-1:0] act_addr_q;
  reg [ADDR_W-1:0] act_row_next_q;
  reg [1:0] gap_q;

  // open request
  reg [REQ_PIX_W-1:0] open_pix_q;
  reg [ADDR_W-1:0] open_addr_q;

  // outputs
  reg rd_en_q;
  reg rd_bank_q;
  reg [PIX_W-1:0] rd_pixel_q;
  reg rd_req_last_q;
  reg rd_tile_last_q;
  reg rd_buf_q;
  reg [N-1:0] rd_live_q;
  reg req_push_q;
  reg [ADDR_W-1:0] req_addr_q;
  reg [LEN_W-1:0] req_len_q;
  reg tile_push_q;
  reg [KG_W-1:0] tile_kgroup_q;

  // credits and tiles in flight
  reg [CREDIT_W-1:0] credit_used_q;
  reg [TILE_CNT_W-1:0] tiles_q;
  reg [DIM_W-1:0] w_last_q;

  // job intake
  wire take_room = !next_valid_q && (tiles_q <= TILE_ROOM);
  wire take = cmd_out_drain_valid_i && take_room && !cmd_abort_i;
  wire next_ready = next_valid_q && (next_wait_q == {SETUP_W{1'b0}});
  wire start = next_ready && !act_valid_q && !cmd_abort_i;

  // issue of one pixel
  wire credit_ok = credit_used_q <= (cmd_cfg_raw_i ? CREDIT_RAW : CREDIT_INT8);
  wire req_room = req_count_i <= REQ_ROOM;
  wire issue = act_valid_q && (gap_q == 2'd0) && credit_ok && req_room && !cmd_abort_i;
  wire row_end = (act_ox_q == w_last_q);
  wire tile_end = (act_left_q == {{(PIX_CNT_W - 1) {1'b0}}, 1'b1});
  wire open_full = cmd_cfg_raw_i ? (open_pix_q == 4'd3) : (open_pix_q == 4'd15);
  wire close = row_end || tile_end || open_full;
  wire open_first = (open_pix_q == {REQ_PIX_W{1'b0}});
  wire [ADDR_W-1:0] close_addr = open_first ? act_addr_q : open_addr_q;
  wire [LEN_W-1:0] close_len = cmd_cfg_raw_i ? {open_pix_q[1:0], 2'b11} : open_pix_q;
  wire [ADDR_W-1:0] pixel_bytes = cmd_cfg_raw_i ? (4 * N) : N;

  // channels g * N + k below K are live
  wire [REM_W-1:0] kgroup_first = {1'b0, next_kgroup_q, {LOG_N{1'b0}}};
  wire [REM_W-1:0] remain = {{(REM_W - CH_W) {1'b0}}, cmd_cfg_k_i} - kgroup_first;
  wire [ADDR_W-1:0] ox_ext = {{(ADDR_W - DIM_W) {1'b0}}, next_ox_q};

  // layer strides, registered so that the multiplies start at a flop
  always @(posedge clk_i) begin
    out_base_q  <= cmd_cfg_out_base_i;
    out_plane_q <= cmd_cfg_out_plane_i;
    out_row_q   <= cmd_cfg_out_row_i;
  end

  always @(posedge clk_i) begin
    plane_low_s1 <= next_kgroup_q[CHUNK_W-1:0] * out_plane_q;
    plane_high_s1 <= next_kgroup_q[KG_W-1:CHUNK_W] * out_plane_q;
    row_low_s1 <= next_oy_q[CHUNK_W-1:0] * out_row_q;
    row_high_s1 <= next_oy_q[DIM_W-1:CHUNK_W] * out_row_q;
    remain_s1 <= remain;
    plane_s2 <= plane_low_s1 + (plane_high_s1 << CHUNK_W);
    row_s2 <= row_low_s1 + (row_high_s1 << CHUNK_W);
    column_s2 <= cmd_cfg_raw_i ? (ox_ext << (LOG_N + 2)) : (ox_ext << LOG_N);
    base_s3 <= out_base_q + plane_s2;
    offset_s3 <= row_s2 + column_s2;
    row_next_s3 <= row_s2 + out_row_q;
    addr_s4 <= base_s3 + offset_s3;
    row_next_s4 <= base_s3 + row_next_s3;
  end

  genvar k;
  generate
    for (k = 0; k < N; k = k + 1) begin : g_live
      always @(posedge clk_i) begin
        live_s2[k] <= !remain_s1[REM_W-1] && (remain_s1[REM_W-2:0] > k);
      end
    end
  endgenerate

  // job slots
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_valid_q <= 1'b0;
      next_wait_q <= {SETUP_W{1'b0}};
      next_bank_q <= 1'b0;
      next_kgroup_q <= {KG_W{1'b0}};
      next_oy_q <= {DIM_W{1'b0}};
      next_ox_q <= {DIM_W{1'b0}};
      next_pixels_q <= {PIX_CNT_W{1'b0}};
      tiles_q <= {TILE_CNT_W{1'b0}};
      w_last_q <= {DIM_W{1'b0}};
    end else begin
      w_last_q <= cmd_cfg_w_out_i - 1'b1;
      if (cmd_abort_i || cmd_layer_start_i) begin
        next_valid_q <= 1'b0;
        tiles_q <= {TILE_CNT_W{1'b0}};
      end else begin
        if (take) begin
          next_valid_q <= 1'b1;
          next_wait_q <= SETUP_CYCLES;
          next_bank_q <= cmd_out_drain_bank_i;
          next_kgroup_q <= cmd_out_drain_kgroup_i;
          next_oy_q <= cmd_out_drain_oy_i;
          next_ox_q <= cmd_out_drain_ox_i;
          next_pixels_q <= cmd_out_drain_pixels_i;
        end else if (start) begin
          next_valid_q <= 1'b0;
        end else if (next_wait_q != {SETUP_W{1'b0}}) begin
          next_wait_q <= next_wait_q - 1'b1;
        end
        tiles_q <= tiles_q + {{(TILE_CNT_W - 1) {1'b0}}, take} -
            {{(TILE_CNT_W - 1) {1'b0}}, tile_done_i};
      end
    end
  end

  // pixel walk
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      act_valid_q <= 1'b0;
      act_bank_q <= 1'b0;
      act_kgroup_q <= {KG_W{1'b0}};
      act_live_q <= {N{1'b0}};
      act_left_q <= {PIX_CNT_W{1'b0}};
      act_pixel_q <= {PIX_W{1'b0}};
      act_ox_q <= {DIM_W{1'b0}};
      gap_q <= 2'd0;
      open_pix_q <= {REQ_PIX_W{1'b0}};
    end else if (cmd_abort_i || cmd_layer_start_i) begin
      act_valid_q <= 1'b0;
      gap_q <= 2'd0;
      open_pix_q <= {REQ_PIX_W{1'b0}};
    end else if (start) begin
      act_valid_q <= 1'b1;
      act_bank_q <= next_bank_q;
      act_kgroup_q <= next_kgroup_q;
      act_live_q <= live_s2;
      act_left_q <= next_pixels_q;
      act_pixel_q <= {PIX_W{1'b0}};
      act_ox_q <= next_ox_q;
      open_pix_q <= {REQ_PIX_W{1'b0}};
      if (gap_q != 2'd0) begin
        gap_q <= gap_q - 1'b1;
      end
    end else if (issue) begin
      act_valid_q <= !tile_end;
      act_left_q <= act_left_q - 1'b1;
      act_pixel_q <= act_pixel_q + 1'b1;
      act_ox_q <= row_end ? {DIM_W{1'b0}} : act_ox_q + 1'b1;
      gap_q <= cmd_cfg_raw_i ? 2'd3 : 2'd1;
      if (close) begin
        open_pix_q <= {REQ_PIX_W{1'b0}};
      end else begin
        open_pix_q <= open_pix_q + 1'b1;
      end
    end else if (gap_q != 2'd0) begin
      gap_q <= gap_q - 1'b1;
    end
  end

  // running addresses
  always @(posedge clk_i) begin
    if (start) begin
      act_addr_q <= addr_s4;
      act_row_next_q <= row_next_s4;
    end else if (issue) begin
      if (row_end) begin
        act_addr_q <= act_row_next_q;
        act_row_next_q <= act_row_next_q + out_row_q;
      end else begin
        act_addr_q <= act_addr_q + pixel_bytes;
      end
    end
    if (issue && open_first) begin
      open_addr_q <= act_addr_q;
    end
  end

  // read, request and tile outputs
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_en_q <= 1'b0;
      rd_bank_q <= 1'b0;
      rd_pixel_q <= {PIX_W{1'b0}};
      rd_req_last_q <= 1'b0;
      rd_tile_last_q <= 1'b0;
      rd_buf_q <= 1'b0;
      rd_live_q <= {N{1'b0}};
      req_push_q <= 1'b0;
      req_addr_q <= {ADDR_W{1'b0}};
      req_len_q <= {LEN_W{1'b0}};
      tile_push_q <= 1'b0;
      tile_kgroup_q <= {KG_W{1'b0}};
    end else begin
      rd_en_q <= issue;
      req_push_q <= issue && close;
      tile_push_q <= issue && tile_end;
      if (issue) begin
        rd_bank_q <= act_bank_q;
        rd_pixel_q <= act_pixel_q;
        rd_req_last_q <= close;
        rd_tile_last_q <= tile_end;
        rd_buf_q <= act_kgroup_q[0];
        rd_live_q <= act_live_q;
      end
      if (issue && close) begin
        req_addr_q <= close_addr;
        req_len_q  <= close_len;
      end
      if (issue && tile_end) begin
        tile_kgroup_q <= act_kgroup_q;
      end
    end
  end

  // codes of the read sideband, and the walk's own check
  mnt_out_walk_code #(
      .N(N)
  ) u_code (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_raw_i      (cmd_cfg_raw_i),
      .cfg_k_i        (cmd_cfg_k_i),
      .cfg_w_out_i    (cmd_cfg_w_out_i),
      .cfg_out_base_i (cmd_cfg_out_base_i),
      .cfg_out_plane_i(cmd_cfg_out_plane_i),
      .cfg_out_row_i  (cmd_cfg_out_row_i),
      .flush_i        (cmd_abort_i || cmd_layer_start_i),
      .take_i         (take),
      .job_bank_i     (cmd_out_drain_bank_i),
      .job_kgroup_i   (cmd_out_drain_kgroup_i),
      .job_oy_i       (cmd_out_drain_oy_i),
      .job_ox_i       (cmd_out_drain_ox_i),
      .job_pixels_i   (cmd_out_drain_pixels_i),
      .next_valid_i   (next_valid_q),
      .next_bank_i    (next_bank_q),
      .next_kgroup_i  (next_kgroup_q),
      .next_oy_i      (next_oy_q),
      .next_ox_i      (next_ox_q),
      .next_pixels_i  (next_pixels_q),
      .start_i        (start),
      .issue_i        (issue),
      .rd_en_i        (rd_en_q),
      .rd_bank_i      (rd_bank_q),
      .rd_pixel_i     (rd_pixel_q),
      .rd_req_last_i  (rd_req_last_q),
      .rd_tile_last_i (rd_tile_last_q),
      .rd_buf_i       (rd_buf_q),
      .req_push_i     (req_push_q),
      .req_addr_i     (req_addr_q),
      .req_len_i      (req_len_q),
      .tile_push_i    (tile_push_q),
      .tile_kgroup_i  (tile_kgroup_q),
      .rd_live_par_o  (rd_live_par_o),
      .rd_flag_par_o  (rd_flag_par_o),
      .rd_kgroup_o    (rd_kgroup_o),
      .rd_bad_o       (rd_bad_o)
  );

  // beats reserved in the pipeline and the beat buffer, a gated beat returns its credit
  // at the gate
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_used_q <= {CREDIT_W{1'b0}};
    end else if (credit_clear_i || cmd_layer_start_i) begin
      credit_used_q <= {CREDIT_W{1'b0}};
    end else begin
      credit_used_q <= credit_used_q +
          (issue ? (cmd_cfg_raw_i ? BEATS_RAW : BEATS_INT8) : {CREDIT_W{1'b0}}) -
          {{(CREDIT_W - 1) {1'b0}}, beat_pop_i} - {{(CREDIT_W - 1) {1'b0}}, beat_drop_i};
    end
  end

  assign out_cmd_drain_ready_o = take_room || cmd_abort_i;

  assign rd_en_o = rd_en_q;
  assign rd_bank_o = rd_bank_q;
  assign rd_pixel_o = rd_pixel_q;
  assign rd_req_last_o = rd_req_last_q;
  assign rd_tile_last_o = rd_tile_last_q;
  assign rd_buf_o = rd_buf_q;
  assign rd_live_o = rd_live_q;

  assign req_push_o = req_push_q;
  assign req_addr_o = req_addr_q;
  assign req_len_o = req_len_q;
  assign tile_push_o = tile_push_q;
  assign tile_kgroup_o = tile_kgroup_q;

  assign idle_o = !next_valid_q && !act_valid_q && !rd_en_q && !req_push_q && !tile_push_q;

endmodule

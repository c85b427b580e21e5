module mnt_out_chk #(
    parameter int N = 32,
    parameter int BEAT_DEPTH = 32,
    parameter int REQ_DEPTH = 16,
    parameter int TILE_DEPTH = 4,
    parameter int OUT_K = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input logic        cmd_cfg_raw_i,
    input logic [12:0] cmd_cfg_k_i,
    input logic [ 9:0] cmd_cfg_w_out_i,
    input logic [31:0] cmd_cfg_param_base_i,
    input logic [31:0] cmd_cfg_out_base_i,
    input logic [31:0] cmd_cfg_out_plane_i,
    input logic [31:0] cmd_cfg_out_row_i,
    input logic        cmd_layer_start_i,
    input logic        cmd_abort_i,
    input logic        out_idle_o,

    input logic       cmd_out_param_valid_i,
    input logic       out_cmd_param_ready_o,
    input logic [8:0] cmd_out_param_kgroup_i,
    input logic       out_cmd_param_done_o,

    input logic                 cmd_out_drain_valid_i,
    input logic                 out_cmd_drain_ready_o,
    input logic                 cmd_out_drain_bank_i,
    input logic [          8:0] cmd_out_drain_kgroup_i,
    input logic [          9:0] cmd_out_drain_oy_i,
    input logic [          9:0] cmd_out_drain_ox_i,
    input logic [$clog2(8*N):0] cmd_out_drain_pixels_i,

    input logic                   out_acc_rd_en_o,
    input logic                   out_acc_rd_bank_o,
    input logic [$clog2(8*N)-1:0] out_acc_rd_pixel_o,
    input logic [   (N+1)*32-1:0] acc_out_rd_data_i,

    input logic        out_dma_rd_valid_o,
    input logic        dma_out_rd_ready_i,
    input logic [31:0] out_dma_rd_addr_o,
    input logic [ 3:0] out_dma_rd_len_o,
    input logic        dma_out_rd_valid_i,

    input logic        out_dma_wr_valid_o,
    input logic        dma_out_wr_ready_i,
    input logic [31:0] out_dma_wr_addr_o,
    input logic [ 3:0] out_dma_wr_len_o,

    input logic           out_dma_wd_valid_o,
    input logic           dma_out_wd_ready_i,
    input logic [8*N-1:0] out_dma_wd_data_o,
    input logic [  N-1:0] out_dma_wd_strb_o,
    input logic           out_dma_wd_last_o,
    input logic           dma_out_wr_done_i,

    input logic                   out_cmd_bank_free_o,
    input logic                   out_cmd_bank_free_bank_o,
    input logic                   out_cmd_written_o,
    input logic [            8:0] out_cmd_written_kgroup_o,
    input logic                   out_cmd_drain_fault_o,
    input logic [$clog2(8*N)-1:0] out_cmd_drain_fault_pixel_o,

    input logic [$clog2(BEAT_DEPTH+1)-1:0] credit_used_q,
    input logic [$clog2(BEAT_DEPTH+1)-1:0] discard_q,
    input logic [$clog2(BEAT_DEPTH+1)-1:0] owed_q,
    input logic                            gate_in,
    input logic                            res_valid,
    input logic                            res_push,
    input logic                            res_pop,
    input logic [                     2:0] res_count,
    input logic                            req_push,
    input logic [ $clog2(REQ_DEPTH+1)-1:0] req_count,
    input logic                            tile_push,
    input logic [$clog2(TILE_DEPTH+1)-1:0] tile_count,
    input logic                            beat_push,
    input logic [$clog2(BEAT_DEPTH+1)-1:0] beat_count,

    input logic [N:0] out_dma_wd_code_o,
    input logic       dma_out_wd_in_bad_i,
    input logic       dma_out_wd_reg_bad_i,
    input logic [1:0] out_cmd_drain_fault_src_o,

    input logic                            wtrack_present,
    input logic                            wtrack_found,
    input logic                            wtrack_hit,
    input logic [$clog2(BEAT_DEPTH+1)-1:0] wtrack_hit_owed,
    input logic [    $clog2(TILE_DEPTH):0] wtrack_in_ptr,
    input logic [    $clog2(TILE_DEPTH):0] wtrack_hit_ptr,

    // output checks
    input logic                   cap_take,
    input logic [    N*OUT_K-1:0] cap_code,
    input logic                   emit_int,
    input logic [   (N/2)*32-1:0] emit_acc,
    input logic [   (N/2)*32-1:0] sel_bias,
    input logic [   (N/2)*32-1:0] sel_mult,
    input logic [    (N/2)*6-1:0] sel_shift,
    input logic [(N/2)*OUT_K-1:0] half_code,
    input logic [(N/2)*OUT_K-1:0] sel_bias_code,
    input logic [(N/2)*OUT_K-1:0] sel_mult_code,
    input logic [(N/2)*OUT_K-1:0] sel_shift_code,
    input logic [            1:0] code_kgroup,
    input logic [            1:0] code_sub,
    input logic                   int_out_valid,
    input logic [        N/2-1:0] lane_bad,
    input logic                   beat_out,
    input logic [        8*N-1:0] beat_out_data,
    input logic [          N-1:0] beat_out_strb,
    input logic                   beat_out_last,
    input logic [            N:0] beat_code,
    input logic                   beat_bad,
    input logic                   walk_bad,
    input logic                   param_stale,
    input logic                   param_final,
    input logic                   param_complete
);

  // shared sizes, only some are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "mnt_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  // entries of the re-check result queue
  localparam int RESULT_DEPTH = 6;

  // residues of the output checks
  localparam int OUT_M = (1 << OUT_K) - 1;

  typedef struct packed {
    logic [31:0] seq;
    logic [KG_W-1:0] kgroup;
    logic [DIM_W-1:0] oy;
    logic [DIM_W-1:0] ox;
    logic [PIX_CNT_W-1:0] pixels;
    logic bank;
  } drain_t;

  // transfers
  wire param_hs = cmd_out_param_valid_i && out_cmd_param_ready_o;
  wire drain_hs = cmd_out_drain_valid_i && out_cmd_drain_ready_o;
  wire rd_hs = out_dma_rd_valid_o && dma_out_rd_ready_i;
  wire wr_hs = out_dma_wr_valid_o && dma_out_wr_ready_i;
  wire wd_hs = out_dma_wd_valid_o && dma_out_wd_ready_i;
  wire live = !cmd_abort_i && !cmd_layer_start_i;

  // parameter load in flight
  logic param_busy_q;
  logic [KG_W-1:0] param_kgroup_q;
  int param_beats;
  wire [ADDR_W-1:0] param_addr = cmd_cfg_param_base_i + ADDR_W'(PARAM_BEATS * N * param_kgroup_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      param_busy_q <= 1'b0;
      param_kgroup_q <= '0;
      param_beats <= 0;
    end else if (!live) begin
      param_busy_q <= 1'b0;
      param_beats  <= 0;
    end else begin
      if (param_hs) begin
        param_busy_q <= 1'b1;
        param_kgroup_q <= cmd_out_param_kgroup_i;
        param_beats <= 0;
      end else if (out_cmd_param_done_o) begin
        param_busy_q <= 1'b0;
      end
      if (dma_out_rd_valid_i && param_busy_q) begin
        param_beats <= param_beats + 1;
      end
    end
  end

  // drains in order: taken, reads finished, written
  drain_t drain_q[$];
  drain_t walk_q[$];
  logic [1:0] own_q;
  int read_next[2];
  int read_total[2];
  int written_pending;
  int free_pending;

  // request walk model
  logic walk_open_q;
  int walk_ox;
  int walk_oy;
  int walk_left;

  // write beats owed to taken requests
  typedef struct {
    int beats;
    int kgroup;
    bit known;
    int seq;
    int pixel;
  } taken_t;
  taken_t beat_len_q[$];
  int beat_idx;
  int requests_out;

  // drain of every request waiting for its done
  logic [31:0] drain_seq_q;
  logic [31:0] walk_seq_q[$];
  logic [31:0] walked_q;

  // column identity of every pixel read, the first pixel that breaks it per drain, and the
  // lanes of every pixel for the raw beat check
  typedef struct packed {
    logic [31:0] seq;
    logic [PIX_CNT_W-1:0] pixels;
  } reading_t;
  reading_t read_q[$];
  logic [ACC_RD_LAT-1:0] tag_valid_q;
  logic [31:0] tag_seq_q[ACC_RD_LAT];
  logic [PIX_W-1:0] tag_pixel_q[ACC_RD_LAT];
  int fail_pixel[int];
  logic [N*ACC_W-1:0] lanes_seen[int][int];
  logic [ACC_W-1:0] identity;
  always_comb begin
    identity = -acc_out_rd_data_i[N*ACC_W+:ACC_W];
    for (int k = 0; k < N; k++) identity += acc_out_rd_data_i[k*ACC_W+:ACC_W];
  end
  wire read_back = tag_valid_q[ACC_RD_LAT-1];
  wire [31:0] read_seq = tag_seq_q[ACC_RD_LAT-1];
  wire [PIX_W-1:0] read_pixel = tag_pixel_q[ACC_RD_LAT-1];

  wire [PIX_CNT_W-1:0] wr_pixels = cmd_cfg_raw_i ? PIX_CNT_W'((int'(out_dma_wr_len_o) + 1) / 4) :
      PIX_CNT_W'(int'(out_dma_wr_len_o) + 1);
  // the bank is not needed by the request model
  /* verilator lint_off UNUSEDSIGNAL */
  drain_t walk_head;
  /* verilator lint_on UNUSEDSIGNAL */
  int walk_start_ox;
  int walk_start_oy;
  int walk_start_left;
  logic [ADDR_W-1:0] wr_expect_addr;
  always_comb begin
    walk_head = (walk_q.size() > 0) ? walk_q[0] : '0;
    walk_start_ox = walk_open_q ? walk_ox : int'(walk_head.ox);
    walk_start_oy = walk_open_q ? walk_oy : int'(walk_head.oy);
    walk_start_left = walk_open_q ? walk_left : int'(walk_head.pixels);
    wr_expect_addr = cmd_cfg_out_base_i + cmd_cfg_out_plane_i * ADDR_W'(walk_head.kgroup) +
        cmd_cfg_out_row_i * ADDR_W'(walk_start_oy) +
        ADDR_W'(walk_start_ox * N * (cmd_cfg_raw_i ? 4 : 1));
  end
  wire  wr_has_drain = walk_q.size() > 0;
  // a failed tile's requests end before the request holding its first failed pixel
  int   walk_done_pixels;
  int   walk_next_pixels;
  logic walk_skip;
  always_comb begin
    walk_done_pixels = int'(walk_head.pixels) - walk_start_left;
    walk_next_pixels = int'(cmd_cfg_w_out_i) - walk_start_ox;
    if (walk_start_left < walk_next_pixels) walk_next_pixels = walk_start_left;
    if ((cmd_cfg_raw_i ? 4 : 16) < walk_next_pixels) walk_next_pixels = cmd_cfg_raw_i ? 4 : 16;
    walk_skip = wr_has_drain && fail_pixel.exists(int'(walk_head.seq)) &&
        walk_done_pixels + walk_next_pixels > fail_pixel[int'(walk_head.seq)];
  end
  wire wr_in_row = walk_start_ox + int'(wr_pixels) <= int'(cmd_cfg_w_out_i);
  wire wr_in_tile = int'(wr_pixels) <= walk_start_left;
  // strobes of the live channels g * N + k < K
  logic wd_has_request;
  logic wd_expect_last;
  logic wd_strb_known;
  logic [N-1:0] wd_expect_strb;
  int wd_channel;
  logic wd_raw_known;
  logic [8*N-1:0] wd_expect_raw;
  always_comb begin
    wd_has_request = beat_len_q.size() > 0;
    wd_expect_last = 1'b0;
    wd_strb_known = 1'b0;
    wd_expect_strb = '0;
    wd_channel = 0;
    wd_raw_known = 1'b0;
    wd_expect_raw = '0;
    if (wd_has_request) begin
      wd_expect_last = (beat_idx == beat_len_q[0].beats - 1);
      wd_strb_known  = beat_len_q[0].known;
      if (cmd_cfg_raw_i && beat_len_q[0].known && lanes_seen.exists(
              beat_len_q[0].seq
          ) && lanes_seen[beat_len_q[0].seq].exists(
              beat_len_q[0].pixel + beat_idx / 4
          )) begin
        wd_raw_known = 1'b1;
        wd_expect_raw = lanes_seen[beat_len_q[0].seq][beat_len_q[0].pixel+beat_idx/4][(beat_idx%4)*8*N+:8*N];
      end
      for (int b = 0; b < N; b++) begin
        if (cmd_cfg_raw_i) begin
          wd_channel = (beat_idx % 4) * (N / 4) + b / 4;
        end else begin
          wd_channel = b;
        end
        wd_expect_strb[b] = (beat_len_q[0].kgroup * N + wd_channel < int'(cmd_cfg_k_i));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_q.delete();
      walk_q.delete();
      own_q <= 2'b00;
      read_next <= '{0, 0};
      read_total <= '{0, 0};
      written_pending <= 0;
      free_pending <= 0;
      walk_open_q <= 1'b0;
      walk_ox <= 0;
      walk_oy <= 0;
      walk_left <= 0;
      beat_len_q.delete();
      beat_idx <= 0;
      requests_out <= 0;
      drain_seq_q <= '0;
      walk_seq_q.delete();
      walked_q <= '0;
      read_q.delete();
      tag_valid_q <= '0;
    end else if (!live) begin
      walk_seq_q.delete();
      walked_q <= drain_seq_q;
      read_q.delete();
      tag_valid_q <= '0;
      drain_q.delete();
      walk_q.delete();
      own_q <= 2'b00;
      read_next <= '{0, 0};
      written_pending <= 0;
      free_pending <= 0;
      walk_open_q <= 1'b0;
      requests_out <= 0;
      // beats of requests taken before the abort are still sent
      if (wr_hs) begin
        beat_len_q.push_back('{int'(out_dma_wr_len_o) + 1, 0, 1'b0, 0, 0});
      end
      if (wd_hs && wd_has_request) begin
        if (beat_idx == beat_len_q[0].beats - 1) begin
          void'(beat_len_q.pop_front());
          beat_idx <= 0;
        end else begin
          beat_idx <= beat_idx + 1;
        end
      end
    end else begin
      if (drain_hs) begin
        drain_seq_q <= drain_seq_q + 1;
        drain_q.push_back('{drain_seq_q + 1, cmd_out_drain_kgroup_i, cmd_out_drain_oy_i,
                          cmd_out_drain_ox_i, cmd_out_drain_pixels_i, cmd_out_drain_bank_i});
        walk_q.push_back('{drain_seq_q + 1, cmd_out_drain_kgroup_i, cmd_out_drain_oy_i,
                         cmd_out_drain_ox_i, cmd_out_drain_pixels_i, cmd_out_drain_bank_i});
        own_q[cmd_out_drain_bank_i] <= 1'b1;
        read_next[cmd_out_drain_bank_i] <= 0;
        read_total[cmd_out_drain_bank_i] <= int'(cmd_out_drain_pixels_i);
        free_pending <= free_pending + 1;
        read_q.push_back('{drain_seq_q + 1, cmd_out_drain_pixels_i});
      end

      // bank reads belong to the oldest drain still reading
      tag_valid_q[0] <= out_acc_rd_en_o && read_q.size() > 0;
      if (out_acc_rd_en_o && read_q.size() > 0) begin
        tag_seq_q[0]   <= read_q[0].seq;
        tag_pixel_q[0] <= out_acc_rd_pixel_o;
        if (int'(out_acc_rd_pixel_o) == int'(read_q[0].pixels) - 1) void'(read_q.pop_front());
      end
      for (int d = 1; d < ACC_RD_LAT; d++) begin
        tag_valid_q[d] <= tag_valid_q[d-1];
        tag_seq_q[d]   <= tag_seq_q[d-1];
        tag_pixel_q[d] <= tag_pixel_q[d-1];
      end

      if (out_acc_rd_en_o) begin
        read_next[out_acc_rd_bank_o] <= read_next[out_acc_rd_bank_o] + 1;
      end
      if (out_cmd_bank_free_o) begin
        own_q[out_cmd_bank_free_bank_o] <= 1'b0;
        free_pending <= free_pending - 1 + int'(drain_hs);
        written_pending <= written_pending + 1 - int'(out_cmd_written_o || out_cmd_drain_fault_o);
      end else if (out_cmd_written_o || out_cmd_drain_fault_o) begin
        written_pending <= written_pending - 1;
      end
      if ((out_cmd_written_o || out_cmd_drain_fault_o) && drain_q.size() > 0) begin
        void'(drain_q.pop_front());
      end

      // advance the model over the request's pixels, past the dropped end of a failed tile
      if (walk_skip && !wr_hs) begin
        void'(walk_q.pop_front());
        walk_open_q <= 1'b0;
        walked_q <= walk_head.seq;
      end else if (wr_hs && wr_has_drain) begin
        walk_seq_q.push_back(walk_head.seq);
        if (walk_start_left == int'(wr_pixels)) begin
          void'(walk_q.pop_front());
          walk_open_q <= 1'b0;
          walked_q <= walk_head.seq;
        end else begin
          walk_open_q <= 1'b1;
          walk_left   <= walk_start_left - int'(wr_pixels);
          if (walk_start_ox + int'(wr_pixels) == int'(cmd_cfg_w_out_i)) begin
            walk_ox <= 0;
            walk_oy <= walk_start_oy + 1;
          end else begin
            walk_ox <= walk_start_ox + int'(wr_pixels);
            walk_oy <= walk_start_oy;
          end
        end
      end

      if (wr_hs) begin
        beat_len_q.push_back('{int'(out_dma_wr_len_o) + 1, int'(walk_head.kgroup), wr_has_drain,
                             int'(walk_head.seq), walk_done_pixels});
      end
      if (wd_hs && wd_has_request) begin
        if (beat_idx == beat_len_q[0].beats - 1) begin
          void'(beat_len_q.pop_front());
          beat_idx <= 0;
        end else begin
          beat_idx <= beat_idx + 1;
        end
      end
      if (dma_out_wr_done_i && walk_seq_q.size() > 0) begin
        void'(walk_seq_q.pop_front());
      end
      requests_out <= requests_out + int'(wr_hs) - int'(dma_out_wr_done_i);
    end
  end

  // per-pixel model, kept until its drain completes, in blocking writes because it is dynamic
  int complete_seq;
  /* verilator lint_off BLKSEQ */
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fail_pixel.delete();
      lanes_seen.delete();
      complete_seq = 1;
    end else if (!live) begin
      fail_pixel.delete();
      lanes_seen.delete();
      complete_seq = int'(drain_seq_q) + 1;
    end else begin
      if (read_back) begin
        lanes_seen[int'(read_seq)][int'(read_pixel)] = acc_out_rd_data_i[N*ACC_W-1:0];
        if (identity != 0 && !fail_pixel.exists(int'(read_seq))) begin
          fail_pixel[int'(read_seq)] = int'(read_pixel);
        end
      end
      if (out_cmd_written_o || out_cmd_drain_fault_o) begin
        fail_pixel.delete(complete_seq);
        lanes_seen.delete(complete_seq);
        complete_seq = complete_seq + 1;
      end
    end
  end
  /* verilator lint_on BLKSEQ */

  // a drain is written when all its requests are taken and done
  logic written_complete;
  logic written_match;
  logic fault_match;
  logic free_match;
  always_comb begin
    written_complete = 1'b0;
    written_match = 1'b0;
    fault_match = 1'b0;
    free_match = 1'b0;
    if (drain_q.size() > 0) begin
      written_complete = (walked_q >= drain_q[0].seq) &&
          (walk_seq_q.size() == 0 || walk_seq_q[0] > drain_q[0].seq);
      written_match = (drain_q[0].kgroup == out_cmd_written_kgroup_o) && (written_pending > 0) &&
          !fail_pixel.exists(int'(drain_q[0].seq));
      // an output check names no column identity, and its pixel may come first
      fault_match = (written_pending > 0) &&
          (out_cmd_drain_fault_src_o[1] ||
           (fail_pixel.exists(int'(drain_q[0].seq)) &&
            fail_pixel[int'(drain_q[0].seq)] == int'(out_cmd_drain_fault_pixel_o)));
    end
    if (drain_q.size() > written_pending) begin
      free_match = (drain_q[written_pending].bank == out_cmd_bank_free_bank_o);
    end
  end

  // Codes formed here with the modulo operator, apart from the design's folding: the codes of the
  // captured lanes, of the operands at every lane input and of every finished beat.
  function automatic int unsigned residue(longint unsigned value, longint unsigned tag);
    return int'((value % 64'(OUT_M) + tag % 64'(OUT_M)) % 64'(OUT_M));
  endfunction

  logic [N*OUT_K-1:0] cap_code_expected;
  always_comb begin
    for (int c = 0; c < N; c++) begin
      automatic int unsigned quarter = c / (N / 4);
      cap_code_expected[c*OUT_K+:OUT_K] =
          OUT_K'(residue(acc_out_rd_data_i[c*ACC_W+:ACC_W], 64'(quarter)));
    end
  end

  logic operand_codes_ok;
  always_comb begin
    operand_codes_ok = 1'b1;
    for (int j = 0; j < N / 2; j++) begin
      automatic int unsigned tag = 32'({code_kgroup, code_sub[0], j >= N / 4});
      automatic logic [OUT_K-1:0] acc = OUT_K'(residue(emit_acc[j*ACC_W+:ACC_W], 64'(tag % 4)));
      automatic logic [OUT_K-1:0] bias = OUT_K'(residue(sel_bias[j*ACC_W+:ACC_W], 64'(tag)));
      automatic logic [OUT_K-1:0] mult = OUT_K'(residue(sel_mult[j*ACC_W+:ACC_W], 64'(tag)));
      automatic logic [OUT_K-1:0] shift = OUT_K'(residue(sel_shift[j*6+:6], 64'(tag)));
      if (half_code[j*OUT_K+:OUT_K] != acc || sel_bias_code[j*OUT_K+:OUT_K] != bias ||
          sel_mult_code[j*OUT_K+:OUT_K] != mult || sel_shift_code[j*OUT_K+:OUT_K] != shift) begin
        operand_codes_ok = 1'b0;
      end
    end
  end

  logic [N:0] beat_code_expected;
  always_comb begin
    beat_code_expected[N] = beat_out_last;
    for (int b = 0; b < N; b++) begin
      beat_code_expected[b] = ^{beat_out_data[b*8+:8], beat_out_strb[b]};
    end
  end

  a_cap_code :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cap_take |=> cap_code == $past(
      cap_code_expected
  ));
  a_operand_codes :
  assert property (@(posedge clk_i) disable iff (!rst_ni) emit_int && live |-> operand_codes_ok);
  a_lanes_clean :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int_out_valid && live |-> lane_bad == '0);
  a_beat_code :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_out |->
      beat_code == beat_code_expected);
  a_beat_clean :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_out && live |-> !beat_bad);

  // the walk agrees with its own check, every emitted half reads parameters of the last load of
  // its buffer, and every beat of a load has its code written when the last beat arrives
  a_walk_clean :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_acc_rd_en_o && live |-> !walk_bad);
  a_param_fresh :
  assert property (@(posedge clk_i) disable iff (!rst_ni) emit_int && live |-> !param_stale);
  a_param_written :
  assert property (@(posedge clk_i) disable iff (!rst_ni) param_final && live |=> param_complete);

  // handshake stability. A load or drain that waits may be withdrawn once the abort is high,
  // because the stage then takes and drops both. Its own requests to the dma are held.
  a_param_cmd_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_out_param_valid_i && !out_cmd_param_ready_o |=>
      cmd_abort_i || cmd_out_param_valid_i && $stable(
      cmd_out_param_kgroup_i
  ));
  a_drain_cmd_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_out_drain_valid_i && !out_cmd_drain_ready_o |=>
      cmd_abort_i || cmd_out_drain_valid_i && $stable(
      {cmd_out_drain_bank_i, cmd_out_drain_kgroup_i, cmd_out_drain_oy_i, cmd_out_drain_ox_i,
       cmd_out_drain_pixels_i}
  ));
  a_rd_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_dma_rd_valid_o && !dma_out_rd_ready_i |=>
      out_dma_rd_valid_o && $stable(
      {out_dma_rd_addr_o, out_dma_rd_len_o}
  ));
  a_wr_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_dma_wr_valid_o && !dma_out_wr_ready_i |=>
      out_dma_wr_valid_o && $stable(
      {out_dma_wr_addr_o, out_dma_wr_len_o}
  ));
  a_wd_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_dma_wd_valid_o && !dma_out_wd_ready_i |=> out_dma_wd_valid_o && $stable(
      {out_dma_wd_data_o, out_dma_wd_strb_o, out_dma_wd_last_o}
  ));

  // parameter load
  a_param_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_hs && live |->
      param_busy_q && out_dma_rd_len_o == 4'(PARAM_BEATS - 1) && out_dma_rd_addr_o == param_addr);
  a_param_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_cmd_param_done_o && live |->
      param_busy_q && param_beats == PARAM_BEATS);
  a_param_beats :
  assert property (@(posedge clk_i) disable iff (!rst_ni) param_busy_q |->
      param_beats <= PARAM_BEATS);

  // drain jobs and bank reads
  a_drain_pixels :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drain_hs && live |->
      int'(cmd_out_drain_pixels_i) >= 1 && int'(cmd_out_drain_pixels_i) <= TILE_PIX);
  a_rd_owned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_acc_rd_en_o |->
      own_q[out_acc_rd_bank_o]);
  a_rd_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_acc_rd_en_o |->
      int'(out_acc_rd_pixel_o) == read_next[out_acc_rd_bank_o] &&
      read_next[out_acc_rd_bank_o] < read_total[out_acc_rd_bank_o]);
  a_rd_abort :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      cmd_abort_i
  ) && cmd_abort_i |-> !out_acc_rd_en_o);
  a_free_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_cmd_bank_free_o && live |->
      own_q[out_cmd_bank_free_bank_o] &&
      read_next[out_cmd_bank_free_bank_o] == read_total[out_cmd_bank_free_bank_o]);
  a_free_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_cmd_bank_free_o && live |->
      free_match);

  // written pulses in drain order, after the bank is free
  a_written_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_cmd_written_o && live |->
      written_match);
  a_written_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_cmd_written_o && live |->
      written_complete);

  // a tile that broke its column identity ends with a drain fault, in drain order, once the
  // requests the DMA took are done
  a_fault_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_cmd_drain_fault_o && live |->
      fault_match);
  a_fault_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_cmd_drain_fault_o && live |->
      written_complete);
  a_written_or_fault :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(out_cmd_written_o && out_cmd_drain_fault_o));

  // no request holds a failed pixel or a later pixel of its tile, and raw beats carry the
  // lanes that were read
  a_wr_checked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_hs && live |-> !walk_skip);
  a_wd_raw :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wd_hs && live && wd_raw_known |->
      out_dma_wd_data_o == wd_expect_raw);

  // every beat meets the result of its pixel at the gate
  a_result_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) gate_in |-> res_valid);
  a_result_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) res_push && !res_pop |->
      int'(res_count) < RESULT_DEPTH);

  // write request shape and place
  a_wr_shape :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_dma_wr_valid_o |->
      int'(out_dma_wr_len_o) < AXI_LEN_MAX && out_dma_wr_addr_o[BEAT_SHIFT-1:0] == 0 &&
      (!cmd_cfg_raw_i || out_dma_wr_len_o[1:0] == 2'b11));
  a_wr_model :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_hs && live |->
      wr_has_drain && out_dma_wr_addr_o == wr_expect_addr);
  a_wr_row :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_hs && live |-> wr_in_row);
  a_wr_tile :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_hs && live |-> wr_in_tile);
  a_wr_abort :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      cmd_abort_i
  ) && cmd_abort_i && out_dma_wr_valid_o |-> $past(
      out_dma_wr_valid_o && !dma_out_wr_ready_i
  ));
  a_rd_req_abort :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      cmd_abort_i
  ) && cmd_abort_i && out_dma_rd_valid_o |-> $past(
      out_dma_rd_valid_o && !dma_out_rd_ready_i
  ));

  // write beats, len + 1 per taken request and last on the final one
  a_wd_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_dma_wd_valid_o |-> wd_has_request);
  a_wd_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_dma_wd_valid_o |->
      out_dma_wd_last_o == wd_expect_last);
  a_wd_strobes :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_dma_wd_valid_o && wd_strb_known |->
      out_dma_wd_strb_o == wd_expect_strb);
  a_done_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dma_out_wr_done_i && live |->
      requests_out > 0);

  // idle
  a_idle_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_idle_o |->
      !out_dma_rd_valid_o && !out_dma_wr_valid_o && !out_dma_wd_valid_o && !out_acc_rd_en_o &&
      !wd_has_request);
  a_idle_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_idle_o && live |->
      requests_out == 0 && written_pending == 0 && free_pending == 0 && !param_busy_q);

  // buffers and credits
  a_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(credit_used_q) <= BEAT_DEPTH &&
      (beat_count <= credit_used_q || cmd_abort_i));
  a_beat_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_push |-> int'(beat_count) < BEAT_DEPTH);
  a_beat_claims :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      int'(discard_q) + int'(owed_q) <= int'(beat_count));

  // the DMA issues a burst without waiting for its beats, so a request is presented only with
  // all its beats buffered, and every beat owed to a taken request is offered
  a_wr_buffered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_dma_wr_valid_o |->
      int'(discard_q) + int'(owed_q) + int'(out_dma_wr_len_o) + 1 <= int'(beat_count));
  a_wd_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) owed_q != 0 |-> out_dma_wd_valid_o);
  a_req_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_push |-> int'(req_count) < REQ_DEPTH);
  a_tile_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tile_push |-> int'(tile_count) < TILE_DEPTH);

  // write data code of the buffer head, the failure source and the tile of each DMA beat
  logic [N:0] wd_code_expect;
  always_comb begin
    for (int b = 0; b < N; b++) begin
      wd_code_expect[b] = ^{out_dma_wd_data_o[8*b+:8], out_dma_wd_strb_o[b]};
    end
    wd_code_expect[N] = out_dma_wd_last_o;
  end
  a_wd_code :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_dma_wd_valid_o |->
      out_dma_wd_code_o == wd_code_expect);
  a_wd_checks_good :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !dma_out_wd_in_bad_i && !dma_out_wd_reg_bad_i);
  a_fault_src :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_cmd_drain_fault_o |->
      out_cmd_drain_fault_src_o != 2'b00);
  a_wtrack_take :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wd_hs && live |-> wtrack_found);
  wire [$clog2(TILE_DEPTH):0] wtrack_ended = wtrack_in_ptr - wtrack_hit_ptr;
  a_wtrack_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wtrack_present |->
      int'(wtrack_ended) < TILE_DEPTH);
  a_wtrack_hit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wtrack_hit |->
      wtrack_in_ptr != wtrack_hit_ptr && wtrack_hit_owed == 0);

endmodule

bind mnt_out mnt_out_chk #(
    .N    (N),
    .OUT_K(K)
) u_mnt_out_chk (
    .clk_i                      (clk_i),
    .rst_ni                     (rst_ni),
    .cmd_cfg_raw_i              (cmd_cfg_raw_i),
    .cmd_cfg_k_i                (cmd_cfg_k_i),
    .cmd_cfg_w_out_i            (cmd_cfg_w_out_i),
    .cmd_cfg_param_base_i       (cmd_cfg_param_base_i),
    .cmd_cfg_out_base_i         (cmd_cfg_out_base_i),
    .cmd_cfg_out_plane_i        (cmd_cfg_out_plane_i),
    .cmd_cfg_out_row_i          (cmd_cfg_out_row_i),
    .cmd_layer_start_i          (cmd_layer_start_i),
    .cmd_abort_i                (cmd_abort_i),
    .out_idle_o                 (out_idle_o),
    .cmd_out_param_valid_i      (cmd_out_param_valid_i),
    .out_cmd_param_ready_o      (out_cmd_param_ready_o),
    .cmd_out_param_kgroup_i     (cmd_out_param_kgroup_i),
    .out_cmd_param_done_o       (out_cmd_param_done_o),
    .cmd_out_drain_valid_i      (cmd_out_drain_valid_i),
    .out_cmd_drain_ready_o      (out_cmd_drain_ready_o),
    .cmd_out_drain_bank_i       (cmd_out_drain_bank_i),
    .cmd_out_drain_kgroup_i     (cmd_out_drain_kgroup_i),
    .cmd_out_drain_oy_i         (cmd_out_drain_oy_i),
    .cmd_out_drain_ox_i         (cmd_out_drain_ox_i),
    .cmd_out_drain_pixels_i     (cmd_out_drain_pixels_i),
    .out_acc_rd_en_o            (out_acc_rd_en_o),
    .out_acc_rd_bank_o          (out_acc_rd_bank_o),
    .out_acc_rd_pixel_o         (out_acc_rd_pixel_o),
    .acc_out_rd_data_i          (acc_out_rd_data_i),
    .out_dma_rd_valid_o         (out_dma_rd_valid_o),
    .dma_out_rd_ready_i         (dma_out_rd_ready_i),
    .out_dma_rd_addr_o          (out_dma_rd_addr_o),
    .out_dma_rd_len_o           (out_dma_rd_len_o),
    .dma_out_rd_valid_i         (dma_out_rd_valid_i),
    .out_dma_wr_valid_o         (out_dma_wr_valid_o),
    .dma_out_wr_ready_i         (dma_out_wr_ready_i),
    .out_dma_wr_addr_o          (out_dma_wr_addr_o),
    .out_dma_wr_len_o           (out_dma_wr_len_o),
    .out_dma_wd_valid_o         (out_dma_wd_valid_o),
    .dma_out_wd_ready_i         (dma_out_wd_ready_i),
    .out_dma_wd_data_o          (out_dma_wd_data_o),
    .out_dma_wd_strb_o          (out_dma_wd_strb_o),
    .out_dma_wd_last_o          (out_dma_wd_last_o),
    .dma_out_wr_done_i          (dma_out_wr_done_i),
    .out_cmd_bank_free_o        (out_cmd_bank_free_o),
    .out_cmd_bank_free_bank_o   (out_cmd_bank_free_bank_o),
    .out_cmd_written_o          (out_cmd_written_o),
    .out_cmd_written_kgroup_o   (out_cmd_written_kgroup_o),
    .out_cmd_drain_fault_o      (out_cmd_drain_fault_o),
    .out_cmd_drain_fault_pixel_o(out_cmd_drain_fault_pixel_o),
    .credit_used_q              (u_walk.credit_used_q),
    .discard_q                  (u_wr.discard),
    .gate_in                    (u_wr.gate_in),
    .res_valid                  (u_wr.res_valid_i),
    .res_push                   (u_recheck.res_push),
    .res_pop                    (u_recheck.pop),
    .res_count                  (u_recheck.count_q),
    .owed_q                     (u_wr.owed),
    .req_push                   (req_push),
    .req_count                  (req_count),
    .tile_push                  (tile_push),
    .tile_count                 (u_wr.tile_count),
    .beat_push                  (u_wr.beat_in),
    .beat_count                 (u_wr.beat_count),
    .out_dma_wd_code_o          (out_dma_wd_code_o),
    .dma_out_wd_in_bad_i        (dma_out_wd_in_bad_i),
    .dma_out_wd_reg_bad_i       (dma_out_wd_reg_bad_i),
    .out_cmd_drain_fault_src_o  (out_cmd_drain_fault_src_o),
    .wtrack_present             (u_wr.present),
    .wtrack_found               (u_wr.u_wtrack.take_found),
    .wtrack_hit                 (u_wr.tile_hit),
    .wtrack_hit_owed            (u_wr.u_wtrack.owed_q[u_wr.u_wtrack.hit_slot]),
    .wtrack_in_ptr              (u_wr.u_wtrack.in_ptr_q),
    .wtrack_hit_ptr             (u_wr.u_wtrack.hit_ptr_q),

    .cap_take                   (cap_take),
    .cap_code                   (u_cap_code.code_q),
    .emit_int                   (emit_int),
    .emit_acc                   (emit_acc),
    .sel_bias                   (sel_bias),
    .sel_mult                   (sel_mult),
    .sel_shift                  (sel_shift),
    .half_code                  (half_code),
    .sel_bias_code              (sel_bias_code),
    .sel_mult_code              (sel_mult_code),
    .sel_shift_code             (sel_shift_code),
    .code_kgroup                (code_kgroup),
    .code_sub                   (code_sub),
    .int_out_valid              (int_out_valid),
    .lane_bad                   (lane_bad),
    .beat_out                   (beat_push),
    .beat_out_data              (beat_data),
    .beat_out_strb              (beat_strb),
    .beat_out_last              (beat_last),
    .beat_code                  (beat_code),
    .beat_bad                   (beat_bad),
    .walk_bad                   (rd_bad),
    .param_stale                (param_stale),
    .param_final                (u_param.beat_final),
    .param_complete             (u_param.complete)
);

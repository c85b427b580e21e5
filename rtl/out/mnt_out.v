module mnt_out #(
    parameter integer N = 32
) (
    input wire clk_i,
    // the bound checker also reads the reset in its disable condition
    /* verilator lint_off SYNCASYNCNET */
    input wire rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input  wire        cmd_cfg_relu_i,
    input  wire        cmd_cfg_raw_i,
    input  wire [12:0] cmd_cfg_k_i,
    input  wire [ 9:0] cmd_cfg_w_out_i,
    input  wire [31:0] cmd_cfg_param_base_i,
    input  wire [31:0] cmd_cfg_out_base_i,
    input  wire [31:0] cmd_cfg_out_plane_i,
    input  wire [31:0] cmd_cfg_out_row_i,
    input  wire        cmd_layer_start_i,
    input  wire        cmd_abort_i,
    output wire        out_idle_o,

    input  wire       cmd_out_param_valid_i,
    output wire       out_cmd_param_ready_o,
    input  wire [8:0] cmd_out_param_kgroup_i,
    output wire       out_cmd_param_done_o,

    input  wire                 cmd_out_drain_valid_i,
    output wire                 out_cmd_drain_ready_o,
    input  wire                 cmd_out_drain_bank_i,
    input  wire [          8:0] cmd_out_drain_kgroup_i,
    input  wire [          9:0] cmd_out_drain_oy_i,
    input  wire [          9:0] cmd_out_drain_ox_i,
    input  wire [$clog2(8*N):0] cmd_out_drain_pixels_i,

    output wire                   out_acc_rd_en_o,
    output wire                   out_acc_rd_bank_o,
    output wire [$clog2(8*N)-1:0] out_acc_rd_pixel_o,
    input  wire [   (N+1)*32-1:0] acc_out_rd_data_i,

    output wire        out_dma_rd_valid_o,
    input  wire        dma_out_rd_ready_i,
    output wire [31:0] out_dma_rd_addr_o,
    output wire [ 3:0] out_dma_rd_len_o,

    input wire           dma_out_rd_valid_i,
    input wire [8*N-1:0] dma_rd_data_i,
    // the beat count is known, and a read error ends the layer through the command processor
    /* verilator lint_off UNUSEDSIGNAL */
    input wire           dma_rd_last_i,
    input wire           dma_rd_err_i,
    /* verilator lint_on UNUSEDSIGNAL */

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

    input wire dma_out_wr_done_i,

    output wire       out_cmd_bank_free_o,
    output wire       out_cmd_bank_free_bank_o,
    output wire       out_cmd_written_o,
    output wire [8:0] out_cmd_written_kgroup_o,

    output wire                   out_cmd_drain_fault_o,
    output wire [$clog2(8*N)-1:0] out_cmd_drain_fault_pixel_o,

    output wire [N:0] out_dma_wd_code_o,
    input  wire       dma_out_wd_in_bad_i,
    input  wire       dma_out_wd_reg_bad_i,
    output wire [1:0] out_cmd_drain_fault_src_o
);

  // shared sizes, only some are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "mnt_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer HALF = N / 2;
  localparam integer QUARTER = N / 4;
  localparam integer SHIFT_W = 6;
  localparam integer BEAT_DEPTH = 2 * AXI_LEN_MAX;
  localparam integer REQ_DEPTH = 16;
  localparam integer TILE_DEPTH = 4;
  localparam integer LANE_STAGES = 9;
  localparam integer RD_REQ_LAST = 0;
  localparam integer RD_TILE_LAST = 1;
  localparam integer RD_BANK = 2;
  localparam integer RD_BUF = 3;
  localparam integer RD_LIVE = 4;
  localparam integer RD_PIXEL = RD_LIVE + N;
  localparam integer RD_META_W = RD_PIXEL + PIX_W;
  localparam integer INT_HIGH = N;
  localparam integer INT_LAST = N + 1;
  localparam integer INT_TILE_LAST = N + 2;
  localparam integer INT_META_W = N + 3;
  localparam integer K = OUT_RES_K;
  localparam integer REQ_CNT_W = $clog2(REQ_DEPTH + 1);

  // walk outputs
  wire rd_en;
  wire rd_bank;
  wire [PIX_W-1:0] rd_pixel;
  wire rd_req_last;
  wire rd_tile_last;
  wire rd_buf;
  wire [N-1:0] rd_live;
  wire [3:0] rd_live_par;
  wire rd_flag_par;
  wire [1:0] rd_kgroup;
  wire rd_bad;
  wire req_push;
  wire [ADDR_W-1:0] req_addr;
  wire [3:0] req_len;
  wire [REQ_CNT_W-1:0] req_count;
  wire tile_push;
  wire [KG_W-1:0] tile_kgroup;
  wire walk_idle;

  // write side
  wire beat_push;
  wire [WORD_W-1:0] beat_data;
  wire [STRB_W-1:0] beat_strb;
  wire beat_last;
  wire beat_end;
  wire beat_pop;
  wire beat_drop;
  wire wr_quiet;
  wire wr_idle;
  wire written;
  wire drain_fault;

  // re-check results
  wire res_valid;
  wire res_bad;
  wire res_tile_last;
  wire [PIX_W-1:0] res_pixel;
  wire res_pop;
  wire recheck_idle;

  // parameters of the emitted half
  wire [HALF*ACC_W-1:0] sel_bias;
  wire [HALF*ACC_W-1:0] sel_mult;
  wire [HALF*SHIFT_W-1:0] sel_shift;
  wire [HALF*K-1:0] sel_bias_code;
  wire [HALF*K-1:0] sel_mult_code;
  wire [HALF*K-1:0] sel_shift_code;
  wire param_stale;
  wire param_idle;

  // codes of the captured pixel
  wire [HALF*K-1:0] half_code;
  wire [QUARTER*K-1:0] quarter_code;
  wire [1:0] code_sub;
  wire code_pixel;
  wire [1:0] code_kgroup;
  wire [3:0] code_live_par;
  wire code_flag_par;
  wire code_walk_bad;

  // read sideband until the data returns
  reg [ACC_RD_LAT-1:0] rd_valid_d_q;
  reg [RD_META_W-1:0] rd_meta_d_q[0:ACC_RD_LAT-1];

  // captured pixel
  reg [N*ACC_W-1:0] cap_data_q;
  reg cap_req_last_q;
  reg cap_tile_last_q;
  reg cap_buf_q;
  reg [N-1:0] cap_live_q;
  reg emit_valid_q;
  reg [1:0] emit_sub_q;
  reg bank_free_q;
  reg bank_free_bank_q;

  // raw beats
  reg raw_valid_s1;
  reg [WORD_W-1:0] raw_data_s1;
  reg [STRB_W-1:0] raw_strb_s1;
  reg raw_last_s1;
  reg raw_end_s1;
  reg raw_tile_last_s1;

  // int8 sideband beside the lane stages
  reg [LANE_STAGES:1] int_valid_q;
  reg [INT_META_W-1:0] int_meta_q[1:LANE_STAGES];
  reg [HALF*8-1:0] low_bytes_q;
  wire [HALF*8-1:0] lane_bytes;
  wire [HALF*2-1:0] lane_id;
  wire [HALF-1:0] lane_bad;

  // finished beat, one cycle after its check
  reg beat_push_q;
  reg [HALF*8-1:0] high_bytes_q;
  reg [STRB_W-1:0] beat_strb_q;
  reg beat_last_q;
  reg beat_end_q;

  mnt_out_param #(
      .N(N),
      .K(K)
  ) u_param (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .cmd_cfg_param_base_i  (cmd_cfg_param_base_i),
      .cmd_layer_start_i     (cmd_layer_start_i),
      .cmd_abort_i           (cmd_abort_i),
      .cmd_out_param_valid_i (cmd_out_param_valid_i),
      .out_cmd_param_ready_o (out_cmd_param_ready_o),
      .cmd_out_param_kgroup_i(cmd_out_param_kgroup_i),
      .out_cmd_param_done_o  (out_cmd_param_done_o),
      .out_dma_rd_valid_o    (out_dma_rd_valid_o),
      .dma_out_rd_ready_i    (dma_out_rd_ready_i),
      .out_dma_rd_addr_o     (out_dma_rd_addr_o),
      .out_dma_rd_len_o      (out_dma_rd_len_o),
      .dma_out_rd_valid_i    (dma_out_rd_valid_i),
      .dma_rd_data_i         (dma_rd_data_i),
      .sel_buf_i             (cap_buf_q),
      .sel_half_i            (emit_sub_q[0]),
      .bias_o                (sel_bias),
      .mult_o                (sel_mult),
      .shift_o               (sel_shift),
      .bias_code_o           (sel_bias_code),
      .mult_code_o           (sel_mult_code),
      .shift_code_o          (sel_shift_code),
      .lane_buf_i            (code_kgroup[0]),
      .stale_o               (param_stale),
      .idle_o                (param_idle)
  );

  mnt_out_walk #(
      .N         (N),
      .BEAT_DEPTH(BEAT_DEPTH),
      .REQ_DEPTH (REQ_DEPTH),
      .TILE_DEPTH(TILE_DEPTH)
  ) u_walk (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .cmd_cfg_raw_i         (cmd_cfg_raw_i),
      .cmd_cfg_k_i           (cmd_cfg_k_i),
      .cmd_cfg_w_out_i       (cmd_cfg_w_out_i),
      .cmd_cfg_out_base_i    (cmd_cfg_out_base_i),
      .cmd_cfg_out_plane_i   (cmd_cfg_out_plane_i),
      .cmd_cfg_out_row_i     (cmd_cfg_out_row_i),
      .cmd_layer_start_i     (cmd_layer_start_i),
      .cmd_abort_i           (cmd_abort_i),
      .cmd_out_drain_valid_i (cmd_out_drain_valid_i),
      .out_cmd_drain_ready_o (out_cmd_drain_ready_o),
      .cmd_out_drain_bank_i  (cmd_out_drain_bank_i),
      .cmd_out_drain_kgroup_i(cmd_out_drain_kgroup_i),
      .cmd_out_drain_oy_i    (cmd_out_drain_oy_i),
      .cmd_out_drain_ox_i    (cmd_out_drain_ox_i),
      .cmd_out_drain_pixels_i(cmd_out_drain_pixels_i),
      .rd_en_o               (rd_en),
      .rd_bank_o             (rd_bank),
      .rd_pixel_o            (rd_pixel),
      .rd_req_last_o         (rd_req_last),
      .rd_tile_last_o        (rd_tile_last),
      .rd_buf_o              (rd_buf),
      .rd_live_o             (rd_live),
      .rd_live_par_o         (rd_live_par),
      .rd_flag_par_o         (rd_flag_par),
      .rd_kgroup_o           (rd_kgroup),
      .rd_bad_o              (rd_bad),
      .req_push_o            (req_push),
      .req_addr_o            (req_addr),
      .req_len_o             (req_len),
      .req_count_i           (req_count),
      .tile_push_o           (tile_push),
      .tile_kgroup_o         (tile_kgroup),
      .beat_pop_i            (beat_pop),
      .beat_drop_i           (beat_drop),
      .credit_clear_i        (cmd_abort_i && wr_quiet),
      .tile_done_i           (written || drain_fault),
      .idle_o                (walk_idle)
  );

  // read sideband delay
  integer d;
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_d_q <= {ACC_RD_LAT{1'b0}};
      for (d = 0; d < ACC_RD_LAT; d = d + 1) begin
        rd_meta_d_q[d] <= {RD_META_W{1'b0}};
      end
    end else begin
      rd_valid_d_q[0] <= rd_en;
      rd_meta_d_q[0]  <= {rd_pixel, rd_live, rd_buf, rd_bank, rd_tile_last, rd_req_last};
      for (d = 1; d < ACC_RD_LAT; d = d + 1) begin
        rd_valid_d_q[d] <= rd_valid_d_q[d-1];
        rd_meta_d_q[d]  <= rd_meta_d_q[d-1];
      end
    end
  end

  // bank data returns ACC_RD_LAT after the read
  wire cap_take = rd_valid_d_q[ACC_RD_LAT-1];
  wire [RD_META_W-1:0] cap_meta = rd_meta_d_q[ACC_RD_LAT-1];
  wire [1:0] emit_last_sub = cmd_cfg_raw_i ? 2'd3 : 2'd1;

  always @(posedge clk_i) begin
    if (cap_take) begin
      cap_data_q <= acc_out_rd_data_i[N*ACC_W-1:0];
    end
  end

  // column identity of every drained pixel
  mnt_out_recheck #(
      .N(N)
  ) u_recheck (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .flush_i         (cmd_abort_i || cmd_layer_start_i),
      .valid_i         (cap_take),
      .tile_last_i     (cap_meta[RD_TILE_LAST]),
      .pixel_i         (cap_meta[RD_PIXEL+:PIX_W]),
      .data_i          (acc_out_rd_data_i),
      .head_valid_o    (res_valid),
      .head_bad_o      (res_bad),
      .head_tile_last_o(res_tile_last),
      .head_pixel_o    (res_pixel),
      .pop_i           (res_pop),
      .idle_o          (recheck_idle)
  );

  // residues of the same read data, and the read's codes, beside the captured pixel
  mnt_out_cap_code #(
      .N(N),
      .K(K)
  ) u_cap_code (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .rd_pixel_i    (rd_pixel[0]),
      .rd_kgroup_i   (rd_kgroup),
      .rd_live_par_i (rd_live_par),
      .rd_flag_par_i (rd_flag_par),
      .rd_bad_i      (rd_bad),
      .take_i        (cap_take),
      .data_i        (acc_out_rd_data_i[N*ACC_W-1:0]),
      .emit_valid_i  (emit_valid_q),
      .emit_sub_i    (emit_sub_q),
      .half_code_o   (half_code),
      .quarter_code_o(quarter_code),
      .sub_o         (code_sub),
      .pixel_o       (code_pixel),
      .kgroup_o      (code_kgroup),
      .live_par_o    (code_live_par),
      .flag_par_o    (code_flag_par),
      .bad_o         (code_walk_bad)
  );

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cap_req_last_q <= 1'b0;
      cap_tile_last_q <= 1'b0;
      cap_buf_q <= 1'b0;
      cap_live_q <= {N{1'b0}};
      emit_valid_q <= 1'b0;
      emit_sub_q <= 2'd0;
      bank_free_q <= 1'b0;
      bank_free_bank_q <= 1'b0;
    end else begin
      bank_free_q <= cap_take && cap_meta[RD_TILE_LAST] && !cmd_abort_i;
      if (cap_take) begin
        cap_req_last_q <= cap_meta[RD_REQ_LAST];
        cap_tile_last_q <= cap_meta[RD_TILE_LAST];
        bank_free_bank_q <= cap_meta[RD_BANK];
        cap_buf_q <= cap_meta[RD_BUF];
        cap_live_q <= cap_meta[RD_LIVE+:N];
        emit_valid_q <= 1'b1;
        emit_sub_q <= 2'd0;
      end else if (emit_valid_q) begin
        emit_valid_q <= (emit_sub_q != emit_last_sub);
        emit_sub_q   <= emit_sub_q + 1'b1;
      end
    end
  end

  // raw beat i holds lanes i * N/4 to i * N/4 + N/4 - 1
  reg [WORD_W-1:0] raw_data;
  reg [STRB_W-1:0] raw_strb;
  integer q;
  integer b;
  always @(*) begin
    raw_data = cap_data_q[WORD_W-1:0];
    raw_strb = {STRB_W{1'b0}};
    for (q = 0; q < 4; q = q + 1) begin
      if (emit_sub_q == q[1:0]) begin
        raw_data = cap_data_q[q*WORD_W+:WORD_W];
        for (b = 0; b < STRB_W; b = b + 1) begin
          raw_strb[b] = cap_live_q[q*QUARTER+(b>>2)];
        end
      end
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      raw_valid_s1 <= 1'b0;
      raw_strb_s1 <= {STRB_W{1'b0}};
      raw_last_s1 <= 1'b0;
      raw_end_s1 <= 1'b0;
      raw_tile_last_s1 <= 1'b0;
    end else begin
      raw_valid_s1 <= emit_valid_q && cmd_cfg_raw_i && !cmd_abort_i;
      if (emit_valid_q) begin
        raw_strb_s1 <= raw_strb;
        raw_last_s1 <= cap_req_last_q && (emit_sub_q == 2'd3);
        raw_end_s1 <= (emit_sub_q == 2'd3);
        raw_tile_last_s1 <= cap_tile_last_q && (emit_sub_q == 2'd3);
      end
    end
  end

  always @(posedge clk_i) begin
    if (emit_valid_q && cmd_cfg_raw_i) begin
      raw_data_s1 <= raw_data;
    end
  end

  // a raw beat meets the re-check result of its pixel at the gate, an INT8 beat comes later
  wire raw_out_valid = raw_valid_s1;

  // requantization, half h feeds lanes N/2 * h to N/2 * h + N/2 - 1
  wire emit_int = emit_valid_q && !cmd_cfg_raw_i;
  wire [HALF*ACC_W-1:0] emit_acc = emit_sub_q[0] ? cap_data_q[N*ACC_W-1:HALF*ACC_W] :
      cap_data_q[HALF*ACC_W-1:0];
  wire [LANE_STAGES-1:0] stage_en = {int_valid_q[LANE_STAGES-1:1], emit_int};

  // every lane is checked against its codes, tagged with the k-group, half and quarter it
  // expects; the half comes from the emission position counted apart from emit_sub_q
  genvar j;
  generate
    for (j = 0; j < HALF; j = j + 1) begin : g_lane
      localparam [0:0] QUARTER_HIGH = (j >= QUARTER);

      mnt_out_qlane #(
          .K(K)
      ) u_qlane (
          .clk_i       (clk_i),
          .stage_en_i  (stage_en),
          .relu_i      (cmd_cfg_relu_i),
          .acc_i       (emit_acc[j*ACC_W+:ACC_W]),
          .bias_i      (sel_bias[j*ACC_W+:ACC_W]),
          .mult_i      (sel_mult[j*ACC_W+:ACC_W]),
          .shift_i     (sel_shift[j*SHIFT_W+:SHIFT_W]),
          .acc_code_i  (half_code[j*K+:K]),
          .bias_code_i (sel_bias_code[j*K+:K]),
          .mult_code_i (sel_mult_code[j*K+:K]),
          .shift_code_i(sel_shift_code[j*K+:K]),
          .tag_i       ({code_kgroup, code_sub[0], QUARTER_HIGH}),
          .pixel_i     (code_pixel),
          .byte_o      (lane_bytes[j*8+:8]),
          .id_o        (lane_id[j*2+:2]),
          .bad_o       (lane_bad[j])
      );
    end
  endgenerate

  integer s;
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      int_valid_q <= {LANE_STAGES{1'b0}};
      for (s = 1; s <= LANE_STAGES; s = s + 1) begin
        int_meta_q[s] <= {INT_META_W{1'b0}};
      end
    end else begin
      int_valid_q <= {int_valid_q[LANE_STAGES-1:1], emit_int};
      if (emit_int) begin
        int_meta_q[1] <= {cap_tile_last_q, cap_req_last_q, emit_sub_q[0], cap_live_q};
      end
      for (s = 2; s <= LANE_STAGES; s = s + 1) begin
        if (int_valid_q[s-1]) begin
          int_meta_q[s] <= int_meta_q[s-1];
        end
      end
    end
  end

  // the low half waits for the high half of the same pixel
  wire [INT_META_W-1:0] int_out_meta = int_meta_q[LANE_STAGES];
  wire int_out_valid = int_valid_q[LANE_STAGES];
  wire int_out_high = int_out_meta[INT_HIGH];

  always @(posedge clk_i) begin
    if (raw_out_valid) begin
      low_bytes_q <= raw_data_s1[HALF*8-1:0];
    end else if (int_out_valid && !int_out_high) begin
      low_bytes_q <= lane_bytes;
    end
  end

  // the high half waits one cycle for the check, raw words take both halves
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_push_q <= 1'b0;
      beat_strb_q <= {STRB_W{1'b0}};
      beat_last_q <= 1'b0;
      beat_end_q  <= 1'b0;
    end else begin
      beat_push_q <= raw_out_valid || (int_out_valid && int_out_high);
      if (raw_out_valid) begin
        beat_strb_q <= raw_strb_s1;
        beat_last_q <= raw_last_s1;
        beat_end_q  <= raw_end_s1;
      end else if (int_out_valid && int_out_high) begin
        beat_strb_q <= int_out_meta[N-1:0];
        beat_last_q <= int_out_meta[INT_LAST];
        beat_end_q  <= 1'b1;
      end
    end
  end

  always @(posedge clk_i) begin
    if (raw_out_valid) begin
      high_bytes_q <= raw_data_s1[WORD_W-1:HALF*8];
    end else if (int_out_valid && int_out_high) begin
      high_bytes_q <= lane_bytes;
    end
  end

  // an INT8 pixel is one beat, a raw pixel four
  assign beat_push = beat_push_q;
  assign beat_data = {high_bytes_q, low_bytes_q};
  assign beat_strb = beat_strb_q;
  assign beat_last = beat_last_q;
  assign beat_end  = beat_end_q;

  // code and result of the beat, formed from the lane output and the raw word register
  wire [N:0] beat_code;
  wire beat_bad;

  mnt_out_beat_check #(
      .N(N),
      .K(K)
  ) u_beat_check (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (cmd_abort_i || cmd_layer_start_i),
      .stage_en_i     (stage_en),
      .emit_par_i     ((^code_live_par) ^ code_flag_par ^ code_sub[0]),
      .walk_bad_i     (code_walk_bad),
      .param_stale_i  (param_stale),
      .int_valid_i    (int_out_valid),
      .int_high_i     (int_out_high),
      .int_live_i     (int_out_meta[N-1:0]),
      .int_last_i     (int_out_meta[INT_LAST]),
      .int_tile_last_i(int_out_meta[INT_TILE_LAST]),
      .lane_bytes_i   (lane_bytes),
      .lane_id_i      (lane_id),
      .lane_bad_i     (lane_bad),
      .raw_load_i     (emit_valid_q && cmd_cfg_raw_i),
      .quarter_code_i (quarter_code),
      .sub_i          (code_sub),
      .pixel_i        (code_pixel),
      .live_par_i     (code_live_par),
      .flag_par_i     (code_flag_par),
      .raw_valid_i    (raw_out_valid),
      .raw_data_i     (raw_data_s1),
      .raw_strb_i     (raw_strb_s1),
      .raw_last_i     (raw_last_s1),
      .raw_end_i      (raw_end_s1),
      .raw_tile_last_i(raw_tile_last_s1),
      .code_o         (beat_code),
      .bad_o          (beat_bad)
  );

  mnt_out_wr #(
      .N         (N),
      .BEAT_DEPTH(BEAT_DEPTH),
      .REQ_DEPTH (REQ_DEPTH),
      .TILE_DEPTH(TILE_DEPTH)
  ) u_wr (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .cmd_layer_start_i   (cmd_layer_start_i),
      .cmd_abort_i         (cmd_abort_i),
      .req_push_i          (req_push),
      .req_addr_i          (req_addr),
      .req_len_i           (req_len),
      .req_count_o         (req_count),
      .tile_push_i         (tile_push),
      .tile_kgroup_i       (tile_kgroup),
      .beat_push_i         (beat_push),
      .beat_data_i         (beat_data),
      .beat_strb_i         (beat_strb),
      .beat_last_i         (beat_last),
      .beat_end_i          (beat_end),
      .beat_code_i         (beat_code),
      .beat_bad_i          (beat_bad),
      .beat_pop_o          (beat_pop),
      .beat_drop_o         (beat_drop),
      .res_valid_i         (res_valid),
      .res_bad_i           (res_bad),
      .res_tile_last_i     (res_tile_last),
      .res_pixel_i         (res_pixel),
      .res_pop_o           (res_pop),
      .out_dma_wr_valid_o  (out_dma_wr_valid_o),
      .dma_out_wr_ready_i  (dma_out_wr_ready_i),
      .out_dma_wr_addr_o   (out_dma_wr_addr_o),
      .out_dma_wr_len_o    (out_dma_wr_len_o),
      .out_dma_wr_par_o    (out_dma_wr_par_o),
      .out_dma_wd_valid_o  (out_dma_wd_valid_o),
      .dma_out_wd_ready_i  (dma_out_wd_ready_i),
      .out_dma_wd_data_o   (out_dma_wd_data_o),
      .out_dma_wd_strb_o   (out_dma_wd_strb_o),
      .out_dma_wd_last_o   (out_dma_wd_last_o),
      .out_dma_wd_code_o   (out_dma_wd_code_o),
      .dma_out_wd_in_bad_i (dma_out_wd_in_bad_i),
      .dma_out_wd_reg_bad_i(dma_out_wd_reg_bad_i),
      .dma_out_wr_done_i   (dma_out_wr_done_i),
      .written_o           (written),
      .written_kgroup_o    (out_cmd_written_kgroup_o),
      .fault_o             (drain_fault),
      .fault_pixel_o       (out_cmd_drain_fault_pixel_o),
      .fault_src_o         (out_cmd_drain_fault_src_o),
      .quiet_o             (wr_quiet),
      .idle_o              (wr_idle)
  );

  wire pipe_idle = !(|rd_valid_d_q) && !emit_valid_q && !raw_valid_s1 && !(|int_valid_q) &&
      !beat_push_q && !bank_free_q && recheck_idle;

  assign out_acc_rd_en_o = rd_en;
  assign out_acc_rd_bank_o = rd_bank;
  assign out_acc_rd_pixel_o = rd_pixel;

  assign out_cmd_bank_free_o = bank_free_q;
  assign out_cmd_bank_free_bank_o = bank_free_bank_q;
  assign out_cmd_written_o = written;
  assign out_cmd_drain_fault_o = drain_fault;

  assign out_idle_o = param_idle && walk_idle && pipe_idle && wr_idle;

endmodule

module mnt_cmd_desc (
    clk_i,
    rst_ni,
    start_i,
    start_addr_i,
    abort_req_i,
    abort_i,
    end_i,
    cmd_dma_rd_valid_o,
    dma_cmd_rd_ready_i,
    cmd_dma_rd_addr_o,
    cmd_dma_rd_len_o,
    dma_cmd_rd_valid_i,
    dma_rd_data_i,
    dma_rd_last_i,
    dma_rd_err_i,
    fetch_o,
    reject_o,
    layer_id_o,
    cmd_cfg_layer_o,
    cmd_cfg_r_o,
    cmd_cfg_stride2_o,
    cmd_cfg_pad_top_o,
    cmd_cfg_pad_left_o,
    cmd_cfg_relu_o,
    cmd_cfg_raw_o,
    cmd_cfg_c_o,
    cmd_cfg_k_o,
    cmd_cfg_cg_o,
    cmd_cfg_kg_o,
    cmd_cfg_passes_o,
    cmd_cfg_h_in_o,
    cmd_cfg_w_in_o,
    cmd_cfg_h_out_o,
    cmd_cfg_w_out_o,
    cmd_cfg_in_base_o,
    cmd_cfg_in_plane_o,
    cmd_cfg_in_row_o,
    cmd_cfg_wgt_base_o,
    cmd_cfg_param_base_o,
    cmd_cfg_out_base_o,
    cmd_cfg_out_plane_o,
    cmd_cfg_out_row_o,
    cmd_layer_start_o,
    slot_split_o,
    tiles_last_o,
    last_pixels_o,
    step_rows_o,
    step_cols_o,
    cfg_fault_o
);

  parameter integer N = 32;

  // shared sizes and codes, only some are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "mnt_params.vh"
  `include "mnt_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer DESC_ADDR_W = ADDR_W - 6;
  localparam integer WORDS_USED = DW_OUT_ROW + 1;
  localparam integer BEAT_WORDS = BEAT_BYTES / 4;
  localparam integer BEAT_CNT_W = (DESC_BEATS > 1) ? $clog2(DESC_BEATS) : 1;
  localparam integer CG_WIDE_W = CH_W + 1 - LOG_N;
  localparam integer AREA_W = 2 * DIM_W;
  localparam integer SP_NEED_W = 7 + AREA_W;
  localparam integer RR_W = 6;
  localparam integer P_WIDE_W = 7 + RR_W;
  localparam integer QUO_W = PIX_W + 1;
  localparam integer CHECK_CNT_W = 4;
  localparam integer CHECK_STEPS = PIX_W + 1;
  localparam [CHECK_CNT_W-1:0] CHECK_LAST = CHECK_STEPS[CHECK_CNT_W-1:0];
  localparam integer DESC_LEN_I = DESC_BEATS - 1;
  localparam [3:0] DESC_LEN = DESC_LEN_I[3:0];
  localparam [CH_W-1:0] C_LIMIT = CH_MAX[CH_W-1:0];
  localparam [DIM_W-1:0] DIM_LIMIT = DIM_MAX[DIM_W-1:0];
  localparam [CG_WIDE_W-1:0] CG_LIMIT = PASS_MAX[CG_WIDE_W-1:0];
  localparam [P_WIDE_W-1:0] P_LIMIT = PASS_MAX[P_WIDE_W-1:0];
  localparam integer HALF_SLOTS = SLOTS / 2;
  localparam [P_WIDE_W-1:0] P_SPLIT = HALF_SLOTS[P_WIDE_W-1:0];
  localparam [SP_NEED_W-1:0] SP_LIMIT = SP_WORDS[SP_NEED_W-1:0];
  localparam [PIX_CNT_W-1:0] FULL_PIXELS = TILE_PIX[PIX_CNT_W-1:0];

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_REQ = 3'd1;
  localparam [2:0] ST_DATA = 3'd2;
  localparam [2:0] ST_CHECK = 3'd3;
  localparam [2:0] ST_HOLD = 3'd4;

  input wire clk_i;
  input wire rst_ni;

  input wire start_i;
  input wire [DESC_ADDR_W-1:0] start_addr_i;
  input wire abort_req_i;
  input wire abort_i;
  input wire end_i;

  output wire cmd_dma_rd_valid_o;
  input wire dma_cmd_rd_ready_i;
  output wire [ADDR_W-1:0] cmd_dma_rd_addr_o;
  output wire [3:0] cmd_dma_rd_len_o;
  input wire dma_cmd_rd_valid_i;
  input wire [WORD_W-1:0] dma_rd_data_i;
  input wire dma_rd_last_i;
  input wire dma_rd_err_i;

  output wire fetch_o;
  output wire reject_o;
  output wire [DCFG_LAYER_W-1:0] layer_id_o;

  output reg [DCFG_LAYER_W-1:0] cmd_cfg_layer_o;
  output reg [2:0] cmd_cfg_r_o;
  output reg cmd_cfg_stride2_o;
  output reg [DCFG_PAD_W-1:0] cmd_cfg_pad_top_o;
  output reg [DCFG_PAD_W-1:0] cmd_cfg_pad_left_o;
  output reg cmd_cfg_relu_o;
  output reg cmd_cfg_raw_o;
  output reg [CH_W-1:0] cmd_cfg_c_o;
  output reg [CH_W-1:0] cmd_cfg_k_o;
  output reg [CG_W-1:0] cmd_cfg_cg_o;
  output reg [KG_W-1:0] cmd_cfg_kg_o;
  output reg [PASS_W-1:0] cmd_cfg_passes_o;
  output reg [DIM_W-1:0] cmd_cfg_h_in_o;
  output reg [DIM_W-1:0] cmd_cfg_w_in_o;
  output reg [DIM_W-1:0] cmd_cfg_h_out_o;
  output reg [DIM_W-1:0] cmd_cfg_w_out_o;
  output reg [ADDR_W-1:0] cmd_cfg_in_base_o;
  output reg [ADDR_W-1:0] cmd_cfg_in_plane_o;
  output reg [ADDR_W-1:0] cmd_cfg_in_row_o;
  output reg [ADDR_W-1:0] cmd_cfg_wgt_base_o;
  output reg [ADDR_W-1:0] cmd_cfg_param_base_o;
  output reg [ADDR_W-1:0] cmd_cfg_out_base_o;
  output reg [ADDR_W-1:0] cmd_cfg_out_plane_o;
  output reg [ADDR_W-1:0] cmd_cfg_out_row_o;
  output reg cmd_layer_start_o;

  output reg slot_split_o;
  output reg [TILE_IDX_W-1:0] tiles_last_o;
  output reg [PIX_CNT_W-1:0] last_pixels_o;
  output reg [QUO_W-1:0] step_rows_o;
  output reg [DIM_W-1:0] step_cols_o;
  output wire cfg_fault_o;

  integer i;

  reg [2:0] state_q;
  reg [DESC_ADDR_W-1:0] addr_q;
  reg req_valid_q;
  reg fetch_q;
  reg [BEAT_CNT_W-1:0] beat_q;
  reg err_seen_q;
  reg [31:0] word_q[0:WORDS_USED-1];
  reg [DCFG_LAYER_W-1:0] layer_id_q;
  reg [CHECK_CNT_W-1:0] check_cnt_q;

  // descriptor fields
  wire [DCFG_LAYER_W-1:0] f_layer = word_q[DW_CONFIG][DCFG_LAYER_LSB+:DCFG_LAYER_W];
  wire [1:0] f_ksize = word_q[DW_CONFIG][DCFG_KSIZE_LSB+:2];
  wire f_stride2 = word_q[DW_CONFIG][DCFG_STRIDE2];
  wire [DCFG_PAD_W-1:0] f_pad_top = word_q[DW_CONFIG][DCFG_PAD_TOP_LSB+:DCFG_PAD_W];
  wire [DCFG_PAD_W-1:0] f_pad_left = word_q[DW_CONFIG][DCFG_PAD_LEFT_LSB+:DCFG_PAD_W];
  wire f_relu = word_q[DW_CONFIG][DCFG_RELU];
  wire f_raw = word_q[DW_CONFIG][DCFG_RAW];
  wire [CH_W-1:0] f_c = word_q[DW_CHANNELS][DCH_C_LSB+:CH_W];
  wire [CH_W-1:0] f_k = word_q[DW_CHANNELS][DCH_K_LSB+:CH_W];
  wire [DIM_W-1:0] f_h_in = word_q[DW_IN_SIZE][DSZ_H_LSB+:DIM_W];
  wire [DIM_W-1:0] f_w_in = word_q[DW_IN_SIZE][DSZ_W_LSB+:DIM_W];
  wire [DIM_W-1:0] f_h_out = word_q[DW_OUT_SIZE][DSZ_H_LSB+:DIM_W];
  wire [DIM_W-1:0] f_w_out = word_q[DW_OUT_SIZE][DSZ_W_LSB+:DIM_W];
  wire [2:0] f_r = {f_ksize, 1'b1};

  // state machine
  wire beat = (state_q == ST_DATA) && dma_cmd_rd_valid_i;
  wire beat_last = beat && dma_rd_last_i;
  wire check_done = (state_q == ST_CHECK) && (check_cnt_q == CHECK_LAST);
  wire desc_ok;
  // an abort raised in the last check cycle is taken in place of the start
  wire go = check_done && !abort_i && !abort_req_i && desc_ok;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ST_IDLE;
      addr_q <= {DESC_ADDR_W{1'b0}};
      req_valid_q <= 1'b0;
      fetch_q <= 1'b0;
      beat_q <= {BEAT_CNT_W{1'b0}};
      err_seen_q <= 1'b0;
      layer_id_q <= {DCFG_LAYER_W{1'b0}};
      check_cnt_q <= {CHECK_CNT_W{1'b0}};
    end else begin
      fetch_q <= 1'b0;
      if (end_i) begin
        state_q <= ST_IDLE;
        req_valid_q <= 1'b0;
      end else begin
        case (state_q)
          ST_IDLE: begin
            if (start_i) begin
              state_q <= ST_REQ;
              addr_q <= start_addr_i;
              req_valid_q <= 1'b1;
              fetch_q <= 1'b1;
              beat_q <= {BEAT_CNT_W{1'b0}};
              err_seen_q <= 1'b0;
              layer_id_q <= {DCFG_LAYER_W{1'b0}};
            end
          end
          ST_REQ: begin
            if (dma_cmd_rd_ready_i) begin
              state_q <= ST_DATA;
              req_valid_q <= 1'b0;
            end
          end
          ST_DATA: begin
            if (beat) begin
              beat_q <= beat_q + 1'b1;
              err_seen_q <= err_seen_q || dma_rd_err_i;
            end
            // a failed or aborted fetch waits for the clean abort to end the layer
            if (beat_last) begin
              check_cnt_q <= {CHECK_CNT_W{1'b0}};
              if (err_seen_q || dma_rd_err_i || abort_i) begin
                state_q <= ST_HOLD;
              end else begin
                state_q <= ST_CHECK;
              end
            end
          end
          ST_CHECK: begin
            check_cnt_q <= check_cnt_q + 1'b1;
            if (check_cnt_q == {CHECK_CNT_W{1'b0}}) begin
              layer_id_q <= f_layer;
            end
            if (check_done) begin
              state_q <= (go || abort_i || abort_req_i) ? ST_HOLD : ST_IDLE;
            end
          end
          default: begin
          end
        endcase
      end
    end
  end

  // descriptor words, little-endian across the beats
  genvar word;
  generate
    for (word = 0; word < WORDS_USED; word = word + 1) begin : g_word
      localparam integer WORD_BEAT = word / BEAT_WORDS;
      always @(posedge clk_i) begin
        if (beat && beat_q == WORD_BEAT[BEAT_CNT_W-1:0]) begin
          word_q[word] <= dma_rd_data_i[(word%BEAT_WORDS)*32+:32];
        end
      end
    end
  endgenerate

  // validation, first stage: limits, group counts and areas
  reg limits_ok_s1;
  reg [CG_WIDE_W-1:0] cg_s1;
  // upper bits of the group and tile counts are set only by descriptors that fail the limits
  /* verilator lint_off UNUSEDSIGNAL */
  reg [CG_WIDE_W-1:0] kg_s1;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [AREA_W-1:0] in_area_s1;
  reg [AREA_W-1:0] out_area_s1;
  reg [1:0] ksize_s1;

  wire [2:0] pad_max = {f_ksize, 1'b0};
  reg aligned;

  always @(*) begin
    aligned = 1'b1;
    for (i = DW_IN_BASE; i <= DW_OUT_ROW; i = i + 1) begin
      if (word_q[i][LOG_N-1:0] != {LOG_N{1'b0}}) begin
        aligned = 1'b0;
      end
    end
  end

  wire limits_ok = (f_c != {CH_W{1'b0}}) && (f_c <= C_LIMIT) &&
      (f_k != {CH_W{1'b0}}) && (f_k <= C_LIMIT) &&
      (f_h_in != {DIM_W{1'b0}}) && (f_h_in <= DIM_LIMIT) &&
      (f_w_in != {DIM_W{1'b0}}) && (f_w_in <= DIM_LIMIT) &&
      (f_h_out != {DIM_W{1'b0}}) && (f_h_out <= DIM_LIMIT) &&
      (f_w_out != {DIM_W{1'b0}}) && (f_w_out <= DIM_LIMIT) &&
      (f_pad_top <= pad_max) && (f_pad_left <= pad_max) && aligned;

  always @(posedge clk_i) begin
    if (state_q == ST_CHECK) begin
      limits_ok_s1 <= limits_ok;
      cg_s1 <= {1'b0, f_c[CH_W-1:LOG_N]} + |f_c[LOG_N-1:0];
      kg_s1 <= {1'b0, f_k[CH_W-1:LOG_N]} + |f_k[LOG_N-1:0];
      in_area_s1 <= f_h_in * f_w_in;
      out_area_s1 <= f_h_out * f_w_out;
      ksize_s1 <= f_ksize;
    end
  end

  // second stage: passes, scratchpad need and tiles
  reg limits_ok_s2;
  reg [P_WIDE_W-1:0] passes_s2;
  reg [SP_NEED_W-1:0] sp_need_s2;
  /* verilator lint_off UNUSEDSIGNAL */
  reg [AREA_W-PIX_W:0] tiles_s2;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [PIX_CNT_W-1:0] last_pixels_s2;

  wire [6:0] cg_small = cg_s1[6:0];
  wire [P_WIDE_W-1:0] cg_ext = {{(P_WIDE_W - 7) {1'b0}}, cg_small};
  reg [P_WIDE_W-1:0] passes;
  always @(*) begin
    case (ksize_s1)
      KSIZE_1: passes = cg_ext;
      KSIZE_3: passes = (cg_ext << 3) + cg_ext;
      KSIZE_5: passes = (cg_ext << 4) + (cg_ext << 3) + cg_ext;
      default: passes = (cg_ext << 5) + (cg_ext << 4) + cg_ext;
    endcase
  end

  wire [PIX_W-1:0] out_area_tail = out_area_s1[PIX_W-1:0];

  always @(posedge clk_i) begin
    if (state_q == ST_CHECK) begin
      limits_ok_s2 <= limits_ok_s1 && (cg_s1 <= CG_LIMIT);
      passes_s2 <= passes;
      sp_need_s2 <= cg_small * in_area_s1;
      tiles_s2 <= {1'b0, out_area_s1[AREA_W-1:PIX_W]} + |out_area_tail;
      last_pixels_s2 <= (out_area_tail == {PIX_W{1'b0}}) ? FULL_PIXELS : {1'b0, out_area_tail};
    end
  end

  assign desc_ok = limits_ok_s2 && (passes_s2 <= P_LIMIT) && (sp_need_s2 <= SP_LIMIT);

  // tile step: rows and columns of 8N pixels in W_out, restoring division
  reg [DIM_W-1:0] div_rem_q;
  reg [QUO_W-1:0] div_quo_q;
  wire [DIM_W:0] div_shift = {div_rem_q, check_cnt_q == {CHECK_CNT_W{1'b0}}};
  wire [DIM_W-1:0] div_sub = div_shift[DIM_W-1:0] - f_w_out;
  wire div_fit = div_shift >= {1'b0, f_w_out};

  always @(posedge clk_i) begin
    if (state_q != ST_CHECK) begin
      div_rem_q <= {DIM_W{1'b0}};
      div_quo_q <= {QUO_W{1'b0}};
    end else if (check_cnt_q < CHECK_LAST) begin
      div_rem_q <= div_fit ? div_sub : div_shift[DIM_W-1:0];
      div_quo_q <= {div_quo_q[QUO_W-2:0], div_fit};
    end
  end

  wire slot_split = passes_s2 <= P_SPLIT;
  wire [TILE_IDX_W-1:0] tiles_last = tiles_s2[TILE_IDX_W-1:0] - 1'b1;

  // layer configuration, stable from the start pulse to the next one
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_layer_start_o <= 1'b0;
      cmd_cfg_layer_o <= {DCFG_LAYER_W{1'b0}};
      cmd_cfg_r_o <= 3'd0;
      cmd_cfg_stride2_o <= 1'b0;
      cmd_cfg_pad_top_o <= {DCFG_PAD_W{1'b0}};
      cmd_cfg_pad_left_o <= {DCFG_PAD_W{1'b0}};
      cmd_cfg_relu_o <= 1'b0;
      cmd_cfg_raw_o <= 1'b0;
      cmd_cfg_c_o <= {CH_W{1'b0}};
      cmd_cfg_k_o <= {CH_W{1'b0}};
      cmd_cfg_cg_o <= {CG_W{1'b0}};
      cmd_cfg_kg_o <= {KG_W{1'b0}};
      cmd_cfg_passes_o <= {PASS_W{1'b0}};
      cmd_cfg_h_in_o <= {DIM_W{1'b0}};
      cmd_cfg_w_in_o <= {DIM_W{1'b0}};
      cmd_cfg_h_out_o <= {DIM_W{1'b0}};
      cmd_cfg_w_out_o <= {DIM_W{1'b0}};
      cmd_cfg_in_base_o <= {ADDR_W{1'b0}};
      cmd_cfg_in_plane_o <= {ADDR_W{1'b0}};
      cmd_cfg_in_row_o <= {ADDR_W{1'b0}};
      cmd_cfg_wgt_base_o <= {ADDR_W{1'b0}};
      cmd_cfg_param_base_o <= {ADDR_W{1'b0}};
      cmd_cfg_out_base_o <= {ADDR_W{1'b0}};
      cmd_cfg_out_plane_o <= {ADDR_W{1'b0}};
      cmd_cfg_out_row_o <= {ADDR_W{1'b0}};
      slot_split_o <= 1'b0;
      tiles_last_o <= {TILE_IDX_W{1'b0}};
      last_pixels_o <= {PIX_CNT_W{1'b0}};
      step_rows_o <= {QUO_W{1'b0}};
      step_cols_o <= {DIM_W{1'b0}};
    end else begin
      cmd_layer_start_o <= go;
      if (go) begin
        cmd_cfg_layer_o <= f_layer;
        cmd_cfg_r_o <= f_r;
        cmd_cfg_stride2_o <= f_stride2;
        cmd_cfg_pad_top_o <= f_pad_top;
        cmd_cfg_pad_left_o <= f_pad_left;
        cmd_cfg_relu_o <= f_relu;
        cmd_cfg_raw_o <= f_raw;
        cmd_cfg_c_o <= f_c;
        cmd_cfg_k_o <= f_k;
        cmd_cfg_cg_o <= cg_s1[CG_W-1:0];
        cmd_cfg_kg_o <= kg_s1[KG_W-1:0];
        cmd_cfg_passes_o <= passes_s2[PASS_W-1:0];
        cmd_cfg_h_in_o <= f_h_in;
        cmd_cfg_w_in_o <= f_w_in;
        cmd_cfg_h_out_o <= f_h_out;
        cmd_cfg_w_out_o <= f_w_out;
        cmd_cfg_in_base_o <= word_q[DW_IN_BASE];
        cmd_cfg_in_plane_o <= word_q[DW_IN_PLANE];
        cmd_cfg_in_row_o <= word_q[DW_IN_ROW];
        cmd_cfg_wgt_base_o <= word_q[DW_WGT_BASE];
        cmd_cfg_param_base_o <= word_q[DW_PARAM_BASE];
        cmd_cfg_out_base_o <= word_q[DW_OUT_BASE];
        cmd_cfg_out_plane_o <= word_q[DW_OUT_PLANE];
        cmd_cfg_out_row_o <= word_q[DW_OUT_ROW];
        slot_split_o <= slot_split;
        tiles_last_o <= tiles_last;
        last_pixels_o <= last_pixels_s2;
        step_rows_o <= div_quo_q;
        step_cols_o <= div_rem_q;
      end
    end
  end

  // configuration parity, one bit per group, written with the fields
  wire layer_id_good;

  mnt_cmd_cfg_par #(
      .N(N)
  ) u_par (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .start_i(start_i),
      .go_i(go),
      .end_i(end_i),
      .hold_i(state_q == ST_HOLD),
      .layer_next_i(f_layer),
      .mode_next_i({f_layer, f_r, f_stride2, f_pad_top, f_pad_left, f_relu, f_raw}),
      .chan_next_i({f_c, f_k, cg_s1[CG_W-1:0], kg_s1[KG_W-1:0], passes_s2[PASS_W-1:0]}),
      .size_next_i({f_h_in, f_w_in, f_h_out, f_w_out}),
      .loop_next_i({slot_split, tiles_last, last_pixels_s2, div_quo_q, div_rem_q}),
      .addr_next_i({
        word_q[DW_IN_BASE],
        word_q[DW_IN_PLANE],
        word_q[DW_IN_ROW],
        word_q[DW_WGT_BASE],
        word_q[DW_PARAM_BASE],
        word_q[DW_OUT_BASE],
        word_q[DW_OUT_PLANE],
        word_q[DW_OUT_ROW]
      }),
      .layer_i(layer_id_q),
      .mode_i({
        cmd_cfg_layer_o,
        cmd_cfg_r_o,
        cmd_cfg_stride2_o,
        cmd_cfg_pad_top_o,
        cmd_cfg_pad_left_o,
        cmd_cfg_relu_o,
        cmd_cfg_raw_o
      }),
      .chan_i({cmd_cfg_c_o, cmd_cfg_k_o, cmd_cfg_cg_o, cmd_cfg_kg_o, cmd_cfg_passes_o}),
      .size_i({cmd_cfg_h_in_o, cmd_cfg_w_in_o, cmd_cfg_h_out_o, cmd_cfg_w_out_o}),
      .loop_i({slot_split_o, tiles_last_o, last_pixels_o, step_rows_o, step_cols_o}),
      .addr_i({
        cmd_cfg_in_base_o,
        cmd_cfg_in_plane_o,
        cmd_cfg_in_row_o,
        cmd_cfg_wgt_base_o,
        cmd_cfg_param_base_o,
        cmd_cfg_out_base_o,
        cmd_cfg_out_plane_o,
        cmd_cfg_out_row_o
      }),
      .layer_good_o(layer_id_good),
      .fault_o(cfg_fault_o)
  );

  assign cmd_dma_rd_valid_o = req_valid_q;
  assign cmd_dma_rd_addr_o = {addr_q, 6'b0};
  assign cmd_dma_rd_len_o = DESC_LEN;
  assign fetch_o = fetch_q;
  assign reject_o = check_done && !abort_i && !desc_ok;
  // a layer number that fails its parity during the layer is taken from the configuration copy,
  // so the entry of the record check still names the layer
  assign layer_id_o = layer_id_good ? layer_id_q : cmd_cfg_layer_o;

endmodule

module mnt_act_job #(
    parameter integer N = 32
) (
    clk_i,
    rst_ni,
    cmd_layer_start_i,
    cmd_abort_i,
    cmd_cfg_stride2_i,
    cmd_cfg_pad_top_i,
    cmd_cfg_pad_left_i,
    cmd_cfg_h_in_i,
    cmd_cfg_w_out_i,
    cfg_ready_i,
    cfg_w_in_i,
    cfg_w_step_i,
    cfg_pad_rows_i,
    cfg_reach_i,
    cfg_w_out_m1_i,
    cmd_act_job_valid_i,
    act_cmd_job_ready_o,
    cmd_act_job_slot_i,
    cmd_act_job_oy_i,
    cmd_act_job_ox_i,
    cmd_act_job_pixels_i,
    cmd_act_job_bank_i,
    job_valid_o,
    seq_job_take_i,
    job_addr_o,
    job_dwrap_o,
    job_ix_o,
    job_iy_o,
    job_rem_o,
    job_wrap_o,
    job_pixm1_o,
    job_one_o,
    job_gap_o,
    job_long_o,
    job_need_o,
    job_slot_o,
    job_bank_o,
    job_busy_o
);

  /* verilator lint_off UNUSEDPARAM */
  // shared size list, not every entry is used here
  `include "mnt_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer A = SP_ADDR_W;
  localparam integer XY_W = (DIM_W + 2 > SP_ADDR_W) ? DIM_W + 2 : SP_ADDR_W;
  localparam integer DIV_W = DIM_W + 1;
  localparam integer CNT_W = $clog2(DIV_W + 1);
  localparam integer LAST_W = DIV_W + 2;
  localparam [PIX_CNT_W-1:0] PERIOD_PIX = PASS_MIN_PERIOD[PIX_CNT_W-1:0];
  localparam [PIX_CNT_W:0] OVERLAP_PIX = LAST_OVERLAP_MIN[PIX_CNT_W:0];
  localparam [CNT_W-1:0] DIV_STEPS = DIV_W[CNT_W-1:0];

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_RUN = 3'd1;
  localparam [2:0] ST_SUM = 3'd2;
  localparam [2:0] ST_FIN = 3'd3;
  localparam [2:0] ST_HOLD = 3'd4;

  input wire clk_i;
  input wire rst_ni;
  input wire cmd_layer_start_i;
  input wire cmd_abort_i;
  input wire cmd_cfg_stride2_i;
  input wire [2:0] cmd_cfg_pad_top_i;
  input wire [2:0] cmd_cfg_pad_left_i;
  input wire [DIM_W-1:0] cmd_cfg_h_in_i;
  input wire [DIM_W-1:0] cmd_cfg_w_out_i;
  input wire cfg_ready_i;
  input wire [A-1:0] cfg_w_in_i;
  input wire [A-1:0] cfg_w_step_i;
  input wire [A-1:0] cfg_pad_rows_i;
  input wire [2:0] cfg_reach_i;
  input wire [DIM_W-1:0] cfg_w_out_m1_i;
  input wire cmd_act_job_valid_i;
  output wire act_cmd_job_ready_o;
  input wire [SLOT_W-1:0] cmd_act_job_slot_i;
  input wire [DIM_W-1:0] cmd_act_job_oy_i;
  input wire [DIM_W-1:0] cmd_act_job_ox_i;
  input wire [PIX_CNT_W-1:0] cmd_act_job_pixels_i;
  input wire cmd_act_job_bank_i;
  output wire job_valid_o;
  input wire seq_job_take_i;
  output wire [A-1:0] job_addr_o;
  output wire [A-1:0] job_dwrap_o;
  output wire [XY_W-1:0] job_ix_o;
  output wire [XY_W-1:0] job_iy_o;
  output wire [DIM_W-1:0] job_rem_o;
  output wire job_wrap_o;
  output wire [PIX_W-1:0] job_pixm1_o;
  output wire job_one_o;
  output wire [PIX_CNT_W-1:0] job_gap_o;
  output wire job_long_o;
  output wire [DIM_W-1:0] job_need_o;
  output wire [SLOT_W-1:0] job_slot_o;
  output wire job_bank_o;
  output wire job_busy_o;

  reg [2:0] state_q;
  reg [DIM_W-1:0] oy_q;
  reg [DIM_W-1:0] ox_q;
  reg [PIX_CNT_W-1:0] pixels_q;
  reg [SLOT_W-1:0] slot_q;
  reg bank_q;

  wire accept = cmd_act_job_valid_i && (state_q == ST_IDLE) && cfg_ready_i &&
      !cmd_abort_i && !cmd_layer_start_i;

  // row offset of the origin, oy * W_in, multi-cycle
  wire mul_busy;
  wire [A-1:0] oy_w_in;

  mnt_act_mul #(
      .A_W(DIM_W),
      .P_W(A)
  ) u_row_mul (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .start_i  (accept),
      .a_i      (cmd_act_job_oy_i),
      .b_i      (cfg_w_in_i),
      .busy_o   (mul_busy),
      .product_o(oy_w_in)
  );

  // last output row of the tile, oy + (ox + pixels - 1) / W_out, restoring division
  reg [DIV_W-1:0] div_num_q;
  reg [DIM_W-1:0] div_rem_q;
  reg [DIV_W-1:0] div_quo_q;
  reg [CNT_W-1:0] div_cnt_q;
  wire [DIV_W-1:0] job_end = {1'b0, cmd_act_job_ox_i} +
      {{(DIV_W - PIX_CNT_W) {1'b0}}, cmd_act_job_pixels_i} - {{(DIV_W - 1) {1'b0}}, 1'b1};
  wire [DIM_W:0] div_shift = {div_rem_q, div_num_q[DIV_W-1]};
  wire div_ge = (div_shift >= {1'b0, cmd_cfg_w_out_i});
  wire [DIM_W-1:0] div_diff = div_shift[DIM_W-1:0] - cmd_cfg_w_out_i;

  // origin terms, all in the signed input coordinate width
  // Scratchpad addresses are kept modulo the scratchpad size. A row above the input gives a
  // wrapped address, which is correct again once the walk reaches a resident row.
  wire [XY_W-1:0] oy_x = {{(XY_W - DIM_W) {1'b0}}, oy_q};
  wire [XY_W-1:0] ox_x = {{(XY_W - DIM_W) {1'b0}}, ox_q};
  wire [XY_W-1:0] oy_s = cmd_cfg_stride2_i ? {oy_x[XY_W-2:0], 1'b0} : oy_x;
  wire [XY_W-1:0] ox_s = cmd_cfg_stride2_i ? {ox_x[XY_W-2:0], 1'b0} : ox_x;
  wire [XY_W-1:0] pad_top_x = {{(XY_W - 3) {1'b0}}, cmd_cfg_pad_top_i};
  wire [XY_W-1:0] pad_left_x = {{(XY_W - 3) {1'b0}}, cmd_cfg_pad_left_i};
  wire [A-1:0] oy_w_in_s = cmd_cfg_stride2_i ? {oy_w_in[A-2:0], 1'b0} : oy_w_in;

  reg [DIV_W:0] oy_last_q;
  reg [A-1:0] row_q;
  reg [XY_W-1:0] ix_q;
  reg [XY_W-1:0] iy_q;
  reg [A-1:0] dwrap_q;
  reg [DIM_W-1:0] rem_q;
  reg wrap_q;
  reg [PIX_W-1:0] pixm1_q;
  reg one_q;
  reg [PIX_CNT_W-1:0] gap_q;
  reg long_q;
  reg [A-1:0] addr_q;
  reg [DIM_W-1:0] need_q;

  wire [LAST_W-1:0] oy_last_s = cmd_cfg_stride2_i ? {oy_last_q, 1'b0} : {1'b0, oy_last_q};
  wire [LAST_W-1:0] reach_row = oy_last_s + {{(LAST_W - 3) {1'b0}}, cfg_reach_i};
  wire [LAST_W-1:0] h_in_m1 = {{(LAST_W - DIM_W) {1'b0}}, cmd_cfg_h_in_i} -
      {{(LAST_W - 1) {1'b0}}, 1'b1};

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= ST_IDLE;
      oy_q      <= {DIM_W{1'b0}};
      ox_q      <= {DIM_W{1'b0}};
      pixels_q  <= {PIX_CNT_W{1'b0}};
      slot_q    <= {SLOT_W{1'b0}};
      bank_q    <= 1'b0;
      div_num_q <= {DIV_W{1'b0}};
      div_rem_q <= {DIM_W{1'b0}};
      div_quo_q <= {DIV_W{1'b0}};
      div_cnt_q <= {CNT_W{1'b0}};
      oy_last_q <= {(DIV_W + 1) {1'b0}};
      row_q     <= {A{1'b0}};
      ix_q      <= {XY_W{1'b0}};
      iy_q      <= {XY_W{1'b0}};
      dwrap_q   <= {A{1'b0}};
      rem_q     <= {DIM_W{1'b0}};
      wrap_q    <= 1'b0;
      pixm1_q   <= {PIX_W{1'b0}};
      one_q     <= 1'b0;
      gap_q     <= {PIX_CNT_W{1'b0}};
      long_q    <= 1'b0;
      addr_q    <= {A{1'b0}};
      need_q    <= {DIM_W{1'b0}};
    end else if (cmd_layer_start_i || cmd_abort_i) begin
      state_q <= ST_IDLE;
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (accept) begin
            state_q   <= ST_RUN;
            oy_q      <= cmd_act_job_oy_i;
            ox_q      <= cmd_act_job_ox_i;
            pixels_q  <= cmd_act_job_pixels_i;
            slot_q    <= cmd_act_job_slot_i;
            bank_q    <= cmd_act_job_bank_i;
            div_num_q <= job_end;
            div_rem_q <= {DIM_W{1'b0}};
            div_quo_q <= {DIV_W{1'b0}};
            div_cnt_q <= DIV_STEPS;
          end
        end
        ST_RUN: begin
          if (div_cnt_q != {CNT_W{1'b0}}) begin
            div_num_q <= {div_num_q[DIV_W-2:0], 1'b0};
            div_rem_q <= div_ge ? div_diff : div_shift[DIM_W-1:0];
            div_quo_q <= {div_quo_q[DIV_W-2:0], div_ge};
            div_cnt_q <= div_cnt_q - {{(CNT_W - 1) {1'b0}}, 1'b1};
          end else if (!mul_busy) begin
            state_q <= ST_SUM;
          end
        end
        ST_SUM: begin
          state_q <= ST_FIN;
          oy_last_q <= {2'b00, oy_q} + {1'b0, div_quo_q};
          row_q <= oy_w_in_s - cfg_pad_rows_i;
          ix_q <= ox_s - pad_left_x;
          iy_q <= oy_s - pad_top_x;
          dwrap_q <= cfg_w_step_i - ox_s[A-1:0];
          rem_q <= cfg_w_out_m1_i - ox_q;
          wrap_q <= (ox_q == cfg_w_out_m1_i);
          pixm1_q <= pixels_q[PIX_W-1:0] - {{(PIX_W - 1) {1'b0}}, 1'b1};
          one_q <= (pixels_q == {{(PIX_CNT_W - 1) {1'b0}}, 1'b1});
          gap_q     <= ((pixels_q > PERIOD_PIX) ? pixels_q : PERIOD_PIX) -
              {{(PIX_CNT_W - 1) {1'b0}}, 1'b1};
          long_q <= ({1'b0, pixels_q} >= OVERLAP_PIX);
        end
        ST_FIN: begin
          state_q <= ST_HOLD;
          addr_q  <= row_q + ix_q[A-1:0];
          need_q  <= (reach_row > h_in_m1) ? h_in_m1[DIM_W-1:0] : reach_row[DIM_W-1:0];
        end
        ST_HOLD: begin
          if (seq_job_take_i) begin
            state_q <= ST_IDLE;
          end
        end
        default: begin
          state_q <= ST_IDLE;
        end
      endcase
    end
  end

  assign act_cmd_job_ready_o = cmd_abort_i ||
      ((state_q == ST_IDLE) && cfg_ready_i && !cmd_layer_start_i);
  assign job_valid_o = (state_q == ST_HOLD);
  assign job_addr_o = addr_q;
  assign job_dwrap_o = dwrap_q;
  assign job_ix_o = ix_q;
  assign job_iy_o = iy_q;
  assign job_rem_o = rem_q;
  assign job_wrap_o = wrap_q;
  assign job_pixm1_o = pixm1_q;
  assign job_one_o = one_q;
  assign job_gap_o = gap_q;
  assign job_long_o = long_q;
  assign job_need_o = need_q;
  assign job_slot_o = slot_q;
  assign job_bank_o = bank_q;
  assign job_busy_o = (state_q != ST_IDLE);

endmodule

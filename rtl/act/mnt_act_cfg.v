module mnt_act_cfg #(
    parameter integer N = 32
) (
    clk_i,
    rst_ni,
    cmd_layer_start_i,
    cmd_cfg_r_i,
    cmd_cfg_stride2_i,
    cmd_cfg_pad_top_i,
    cmd_cfg_c_low_i,
    cmd_cfg_h_in_i,
    cmd_cfg_w_in_i,
    cmd_cfg_w_out_i,
    cfg_ready_o,
    cfg_plane_o,
    cfg_w_in_o,
    cfg_w_step_o,
    cfg_pad_rows_o,
    cfg_reach_o,
    cfg_w_out_m1_o,
    cfg_w_out_one_o,
    cfg_keep_o
);

  /* verilator lint_off UNUSEDPARAM */
  // shared size list, not every entry is used here
  `include "mnt_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer A = SP_ADDR_W;

  input wire clk_i;
  input wire rst_ni;
  input wire cmd_layer_start_i;
  input wire [2:0] cmd_cfg_r_i;
  input wire cmd_cfg_stride2_i;
  input wire [2:0] cmd_cfg_pad_top_i;
  input wire [LOG_N-1:0] cmd_cfg_c_low_i;
  input wire [DIM_W-1:0] cmd_cfg_h_in_i;
  input wire [DIM_W-1:0] cmd_cfg_w_in_i;
  input wire [DIM_W-1:0] cmd_cfg_w_out_i;
  output wire cfg_ready_o;
  output wire [A-1:0] cfg_plane_o;
  output wire [A-1:0] cfg_w_in_o;
  output wire [A-1:0] cfg_w_step_o;
  output wire [A-1:0] cfg_pad_rows_o;
  output wire [2:0] cfg_reach_o;
  output wire [DIM_W-1:0] cfg_w_out_m1_o;
  output wire cfg_w_out_one_o;
  output wire [N-1:0] cfg_keep_o;

  // input width in address bits
  wire [A-1:0] w_in_a;

  generate
    if (A > DIM_W) begin : g_w_ext
      assign w_in_a = {{(A - DIM_W) {1'b0}}, cmd_cfg_w_in_i};
    end else begin : g_w_cut
      assign w_in_a = cmd_cfg_w_in_i[A-1:0];
    end
  endgenerate

  // plane size, multi-cycle
  wire mul_busy;
  wire [A-1:0] mul_product;
  reg wait_q;
  reg ready_q;

  mnt_act_mul #(
      .A_W(DIM_W),
      .P_W(A)
  ) u_plane_mul (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .start_i  (cmd_layer_start_i),
      .a_i      (cmd_cfg_h_in_i),
      .b_i      (w_in_a),
      .busy_o   (mul_busy),
      .product_o(mul_product)
  );

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q  <= 1'b0;
      ready_q <= 1'b0;
    end else if (cmd_layer_start_i) begin
      wait_q  <= 1'b1;
      ready_q <= 1'b0;
    end else if (wait_q && !mul_busy) begin
      wait_q  <= 1'b0;
      ready_q <= 1'b1;
    end
  end

  // constants from the stable configuration
  wire [  A-1:0] pad_term0 = cmd_cfg_pad_top_i[0] ? w_in_a : {A{1'b0}};
  wire [  A-1:0] pad_term1 = cmd_cfg_pad_top_i[1] ? {w_in_a[A-2:0], 1'b0} : {A{1'b0}};
  wire [  A-1:0] pad_term2 = cmd_cfg_pad_top_i[2] ? {w_in_a[A-3:0], 2'b00} : {A{1'b0}};
  wire [LOG_N:0] c_low_wide = {1'b0, cmd_cfg_c_low_i};
  wire [  N-1:0] keep;

  genvar byte_idx;
  generate
    for (byte_idx = 0; byte_idx < N; byte_idx = byte_idx + 1) begin : g_keep
      localparam [LOG_N:0] BYTE_POS = byte_idx[LOG_N:0];
      assign keep[byte_idx] = (cmd_cfg_c_low_i == {LOG_N{1'b0}}) || (BYTE_POS < c_low_wide);
    end
  endgenerate

  reg [A-1:0] w_step_q;
  reg [A-1:0] pad_rows_q;
  reg [2:0] reach_q;
  reg [DIM_W-1:0] w_out_m1_q;
  reg w_out_one_q;
  reg [N-1:0] keep_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_step_q    <= {A{1'b0}};
      pad_rows_q  <= {A{1'b0}};
      reach_q     <= 3'd0;
      w_out_m1_q  <= {DIM_W{1'b0}};
      w_out_one_q <= 1'b0;
      keep_q      <= {N{1'b0}};
    end else begin
      w_step_q    <= cmd_cfg_stride2_i ? {w_in_a[A-2:0], 1'b0} : w_in_a;
      pad_rows_q  <= pad_term0 + pad_term1 + pad_term2;
      reach_q     <= cmd_cfg_r_i - 3'd1 - cmd_cfg_pad_top_i;
      w_out_m1_q  <= cmd_cfg_w_out_i - {{(DIM_W - 1) {1'b0}}, 1'b1};
      w_out_one_q <= (cmd_cfg_w_out_i == {{(DIM_W - 1) {1'b0}}, 1'b1});
      keep_q      <= keep;
    end
  end

  assign cfg_ready_o     = ready_q;
  assign cfg_plane_o     = mul_product;
  assign cfg_w_in_o      = w_in_a;
  assign cfg_w_step_o    = w_step_q;
  assign cfg_pad_rows_o  = pad_rows_q;
  assign cfg_reach_o     = reach_q;
  assign cfg_w_out_m1_o  = w_out_m1_q;
  assign cfg_w_out_one_o = w_out_one_q;
  assign cfg_keep_o      = keep_q;

endmodule

module mnt_array_cell #(
    parameter integer SUM_IN_W = 16,
    parameter integer SUM_W = 16,
    parameter integer TOP = 0
) (
    input wire clk_i,
    input wire rst_ni,

    input wire [7:0] act_i,
    input wire       first_i,

    input wire       sh_we_i,
    input wire [7:0] sh_wgt_i,

    input  wire [SUM_IN_W-1:0] sum_i,
    output wire [         7:0] act_o,
    output wire                first_o,
    output wire [   SUM_W-1:0] sum_o
);

  localparam integer PROD_W = 16;

  reg first_q;
  reg [7:0] act_q;
  reg [7:0] wgt_shadow_q;
  reg [7:0] wgt_active_q;
  reg [PROD_W-1:0] prod_s1;
  reg [SUM_W-1:0] sum_s2;

  wire signed [PROD_W-1:0] prod = $signed(act_q) * $signed(wgt_active_q);
  wire [SUM_W-1:0] prod_ext = {{(SUM_W - PROD_W + 1) {prod_s1[PROD_W-1]}}, prod_s1[PROD_W-2:0]};
  wire [SUM_W-1:0] sum_ext = {{(SUM_W - SUM_IN_W + 1) {sum_i[SUM_IN_W-1]}}, sum_i[SUM_IN_W-2:0]};

  // the pass-first flag travels with the activation and swaps the weight
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q <= 1'b0;
    end else begin
      first_q <= first_i;
    end
  end

  always @(posedge clk_i) begin
    act_q <= act_i;
    if (sh_we_i) begin
      wgt_shadow_q <= sh_wgt_i;
    end
    if (first_i) begin
      wgt_active_q <= wgt_shadow_q;
    end
    prod_s1 <= prod;
    sum_s2  <= (TOP != 0) ? prod_ext : prod_ext + sum_ext;
  end

  assign act_o   = act_q;
  assign first_o = first_q;
  assign sum_o   = sum_s2;

endmodule

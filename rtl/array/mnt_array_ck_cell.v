module mnt_array_ck_cell #(
    parameter integer FILT_W = 13,
    parameter integer SUM_IN_W = 21,
    parameter integer SUM_W = 21,
    parameter integer TOP = 0
) (
    input wire clk_i,
    input wire rst_ni,

    input wire [7:0] act_i,
    input wire       first_i,

    input wire              sh_we_i,
    input wire [FILT_W-1:0] sh_wgt_i,
    input wire [       1:0] sh_tag_i,

    input  wire [SUM_IN_W-1:0] sum_i,
    output wire [         7:0] act_o,
    output wire [         1:0] tag_o,
    output wire [   SUM_W-1:0] sum_o
);

  localparam integer PROD_W = 8 + FILT_W;

  reg [7:0] act_q;
  reg [FILT_W-1:0] wgt_shadow_q;
  reg [FILT_W-1:0] wgt_active_q;
  reg [1:0] tag_shadow_q;
  reg [1:0] tag_active_q;
  reg [PROD_W-1:0] prod_s1;
  reg [SUM_W-1:0] sum_s2;

  wire signed [PROD_W-1:0] prod = $signed(act_q) * $signed(wgt_active_q);
  wire [SUM_W-1:0] prod_ext = {{(SUM_W - PROD_W + 1) {prod_s1[PROD_W-1]}}, prod_s1[PROD_W-2:0]};
  wire [SUM_W-1:0] sum_ext = {{(SUM_W - SUM_IN_W + 1) {sum_i[SUM_IN_W-1]}}, sum_i[SUM_IN_W-2:0]};

  // pass tags of the shadow and active filter entry, reset to the tag before pass 0 so that
  // a first pass whose shadow row was never written still mismatches
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_shadow_q <= 2'd3;
      tag_active_q <= 2'd3;
    end else begin
      if (sh_we_i) begin
        tag_shadow_q <= sh_tag_i;
      end
      if (first_i) begin
        tag_active_q <= tag_shadow_q;
      end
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

  assign act_o = act_q;
  assign tag_o = tag_active_q;
  assign sum_o = sum_s2;

endmodule

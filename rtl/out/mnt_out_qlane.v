module mnt_out_qlane #(
    parameter integer K = 4
) (
    input wire clk_i,

    // bit s - 1 loads stage s
    input wire [8:0] stage_en_i,
    input wire       relu_i,

    input wire [31:0] acc_i,
    input wire [31:0] bias_i,
    input wire [31:0] mult_i,
    input wire [ 5:0] shift_i,

    // codes of the operands, their tag {k-group[1:0], half, quarter} and the pixel's lowest bit
    input wire [K-1:0] acc_code_i,
    input wire [K-1:0] bias_code_i,
    input wire [K-1:0] mult_code_i,
    input wire [K-1:0] shift_code_i,
    input wire [  3:0] tag_i,
    input wire         pixel_i,

    output wire [7:0] byte_o,
    output wire [1:0] id_o,
    output wire       bad_o
);

  wire [32:0] sum;
  wire [31:0] mult;
  wire [ 5:0] shift;
  wire [63:0] product;
  wire [ 2:0] amount;
  wire [64:0] fine;

  mnt_out_lane u_lane (
      .clk_i     (clk_i),
      .stage_en_i(stage_en_i),
      .relu_i    (relu_i),
      .acc_i     (acc_i),
      .bias_i    (bias_i),
      .mult_i    (mult_i),
      .shift_i   (shift_i),
      .sum_o     (sum),
      .mult_o    (mult),
      .shift_o   (shift),
      .product_o (product),
      .amount_o  (amount),
      .fine_o    (fine),
      .byte_o    (byte_o)
  );

  mnt_out_lane_check #(
      .K(K)
  ) u_check (
      .clk_i       (clk_i),
      .stage_en_i  (stage_en_i),
      .relu_i      (relu_i),
      .acc_code_i  (acc_code_i),
      .bias_code_i (bias_code_i),
      .mult_code_i (mult_code_i),
      .shift_code_i(shift_code_i),
      .tag_i       (tag_i),
      .pixel_i     (pixel_i),
      .sum_i       (sum),
      .mult_i      (mult),
      .shift_i     (shift),
      .product_i   (product),
      .amount_i    (amount),
      .fine_i      (fine),
      .byte_i      (byte_o),
      .id_o        (id_o),
      .bad_o       (bad_o)
  );

endmodule

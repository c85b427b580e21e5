module mnt_out_lane (
    input wire clk_i,

    // bit s - 1 loads stage s
    input wire [8:0] stage_en_i,
    input wire       relu_i,

    input wire [31:0] acc_i,
    input wire [31:0] bias_i,
    input wire [31:0] mult_i,
    input wire [ 5:0] shift_i,

    // registers the lane check reads
    output wire [32:0] sum_o,
    output wire [31:0] mult_o,
    output wire [ 5:0] shift_o,
    output wire [63:0] product_o,
    output wire [ 2:0] amount_o,
    output wire [64:0] fine_o,
    output wire [ 7:0] byte_o
);

  localparam integer WORD_W = 32;
  localparam integer HALF_W = 16;
  localparam integer CROSS_W = HALF_W + 17;
  localparam integer MID_W = CROSS_W + 1;
  localparam integer PROD_W = 2 * WORD_W;
  localparam integer EXT_W = PROD_W + 1;
  localparam integer SHIFT_W = 6;
  localparam integer FINE_W = 3;
  localparam integer OUT_W = 8;

  // operands
  reg [WORD_W-1:0] acc_s1;
  reg [WORD_W-1:0] bias_s1;
  reg [WORD_W-1:0] mult_s1;
  reg [SHIFT_W-1:0] shift_s1;

  // biased accumulator, the carry out is kept for the check
  reg [WORD_W:0] sum_s2;
  reg [WORD_W-1:0] mult_s2;
  reg [SHIFT_W-1:0] shift_s2;

  // partial products
  reg [WORD_W-1:0] low_low_s3;
  reg signed [CROSS_W-1:0] low_high_s3;
  reg signed [CROSS_W-1:0] high_low_s3;
  reg signed [WORD_W-1:0] high_high_s3;
  reg [SHIFT_W-1:0] shift_s3;

  // cross terms added
  reg [WORD_W-1:0] low_low_s4;
  reg signed [MID_W-1:0] mid_s4;
  reg signed [WORD_W-1:0] high_high_s4;
  reg [SHIFT_W-1:0] shift_s4;

  // product halves
  reg [WORD_W:0] prod_low_s5;
  reg [WORD_W-1:0] prod_high_s5;
  reg [SHIFT_W-1:0] shift_s5;

  // product
  reg [PROD_W-1:0] prod_s6;
  reg [SHIFT_W-1:0] shift_s6;

  // coarse and fine shift
  reg [EXT_W-1:0] coarse_s7;
  reg [FINE_W-1:0] fine_s7;
  reg [EXT_W-1:0] fine_s8;

  // saturated byte
  reg [OUT_W-1:0] byte_s9;

  wire [WORD_W:0] sum = {1'b0, acc_s1} + {1'b0, bias_s1};

  // signed 16 x 16 slices, the low halves are unsigned
  wire signed [HALF_W:0] sum_low = {1'b0, sum_s2[HALF_W-1:0]};
  wire signed [HALF_W-1:0] sum_high = sum_s2[WORD_W-1:HALF_W];
  wire signed [HALF_W:0] mult_low = {1'b0, mult_s2[HALF_W-1:0]};
  wire signed [HALF_W-1:0] mult_high = mult_s2[WORD_W-1:HALF_W];
  wire [WORD_W-1:0] low_low = sum_s2[HALF_W-1:0] * mult_s2[HALF_W-1:0];
  wire signed [CROSS_W-1:0] low_high = sum_low * mult_high;
  wire signed [CROSS_W-1:0] high_low = sum_high * mult_low;
  wire signed [WORD_W-1:0] high_high = sum_high * mult_high;

  // u = high_high * 2^32 + mid * 2^16 + low_low
  wire [WORD_W:0] prod_low = {1'b0, low_low_s4} + {1'b0, mid_s4[HALF_W-1:0], {HALF_W{1'b0}}};
  wire [WORD_W-1:0] mid_high = {
    {(WORD_W - (MID_W - HALF_W)) {mid_s4[MID_W-1]}}, mid_s4[MID_W-1:HALF_W]
  };

  wire [PROD_W-1:0] product = {
    prod_high_s5 + {{(WORD_W - 1) {1'b0}}, prod_low_s5[WORD_W]}, prod_low_s5[WORD_W-1:0]
  };

  // (u + 2^(sh-1)) >> sh is (2u >> sh) >> 1 plus the bit shifted out last
  wire signed [EXT_W-1:0] prod_twice = {prod_s6, 1'b0};
  wire [SHIFT_W-1:0] coarse_amount = {shift_s6[SHIFT_W-1:FINE_W], {FINE_W{1'b0}}};
  wire signed [EXT_W-1:0] coarse = prod_twice >>> coarse_amount;
  wire signed [EXT_W-1:0] fine = $signed(coarse_s7) >>> fine_s7;

  // saturation, the floor quotient sits above the round bit
  wire [PROD_W-1:0] quotient = fine_s8[EXT_W-1:1];
  wire round_bit = fine_s8[0];
  wire upper_zero = ~|quotient[PROD_W-1:OUT_W-1];
  wire upper_ones = &quotient[PROD_W-1:OUT_W-1];
  wire [OUT_W:0] rounded = {quotient[OUT_W-1], quotient[OUT_W-1:0]} + {{OUT_W{1'b0}}, round_bit};
  wire round_over = (rounded == 9'h080);
  reg [OUT_W-1:0] clipped;
  always @(*) begin
    if (upper_zero || upper_ones) begin
      clipped = round_over ? 8'h7f : rounded[OUT_W-1:0];
    end else begin
      clipped = quotient[PROD_W-1] ? 8'h80 : 8'h7f;
    end
    if (relu_i && clipped[OUT_W-1]) begin
      clipped = 8'h00;
    end
  end

  always @(posedge clk_i) begin
    if (stage_en_i[0]) begin
      acc_s1   <= acc_i;
      bias_s1  <= bias_i;
      mult_s1  <= mult_i;
      shift_s1 <= shift_i;
    end
    if (stage_en_i[1]) begin
      sum_s2   <= sum;
      mult_s2  <= mult_s1;
      shift_s2 <= shift_s1;
    end
    if (stage_en_i[2]) begin
      low_low_s3   <= low_low;
      low_high_s3  <= low_high;
      high_low_s3  <= high_low;
      high_high_s3 <= high_high;
      shift_s3     <= shift_s2;
    end
    if (stage_en_i[3]) begin
      low_low_s4   <= low_low_s3;
      mid_s4       <= low_high_s3 + high_low_s3;
      high_high_s4 <= high_high_s3;
      shift_s4     <= shift_s3;
    end
    if (stage_en_i[4]) begin
      prod_low_s5  <= prod_low;
      prod_high_s5 <= high_high_s4 + mid_high;
      shift_s5     <= shift_s4;
    end
    if (stage_en_i[5]) begin
      prod_s6  <= product;
      shift_s6 <= shift_s5;
    end
    if (stage_en_i[6]) begin
      coarse_s7 <= coarse;
      fine_s7   <= shift_s6[FINE_W-1:0];
    end
    if (stage_en_i[7]) begin
      fine_s8 <= fine;
    end
    if (stage_en_i[8]) begin
      byte_s9 <= clipped;
    end
  end

  assign sum_o = sum_s2;
  assign mult_o = mult_s2;
  assign shift_o = shift_s6;
  assign product_o = prod_s6;
  assign amount_o = fine_s7;
  assign fine_o = fine_s8;
  assign byte_o = byte_s9;

endmodule

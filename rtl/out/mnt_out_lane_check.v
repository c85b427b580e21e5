module mnt_out_lane_check #(
    parameter integer K = 4
) (
    input wire clk_i,

    // bit s - 1 loads stage s, as in the lane
    input wire [8:0] stage_en_i,
    input wire       relu_i,

    // operand codes, the tag {k-group[1:0], half, quarter} they were formed with, and the
    // lowest bit of the pixel index
    input wire [K-1:0] acc_code_i,
    input wire [K-1:0] bias_code_i,
    input wire [K-1:0] mult_code_i,
    input wire [K-1:0] shift_code_i,
    input wire [  3:0] tag_i,
    input wire         pixel_i,

    // lane registers
    input wire [32:0] sum_i,
    input wire [31:0] mult_i,
    input wire [ 5:0] shift_i,
    input wire [63:0] product_i,
    input wire [ 2:0] amount_i,
    input wire [64:0] fine_i,
    input wire [ 7:0] byte_i,

    // {pixel, half} of the value at the lane output and whether any of its checks failed
    output wire [1:0] id_o,
    output wire       bad_o
);

  localparam integer WORD_W = 32;
  localparam integer PROD_W = 64;
  localparam integer SHIFT_W = 6;
  localparam integer OUT_W = 8;
  localparam integer FINE_W = 3;
  localparam integer ROT_W = (K > 4) ? 3 : ((K > 2) ? 2 : 1);

  `include "mnt_mod_add.vh"

  // the complement is the negative
  function [K-1:0] mod_sub;
    input [K-1:0] a;
    input [K-1:0] b;
    begin
      mod_sub = mod_add(a, ~b);
    end
  endfunction

  // a minus a sign or carry bit, whose weight 2^32 or 2^64 is 1
  function [K-1:0] mod_drop;
    input [K-1:0] a;
    input bit_value;
    begin
      mod_drop = mod_sub(a, {{(K - 1) {1'b0}}, bit_value});
    end
  endfunction

  function [K-1:0] mod_mul;
    input [K-1:0] a;
    input [K-1:0] b;
    reg [2*K-1:0] full;
    begin
      full = a * b;
      mod_mul = mod_add(full[K-1:0], full[2*K-1:K]);
    end
  endfunction

  // times 2^-amount is a rotation to the right
  function [K-1:0] mod_unrot;
    input [K-1:0] a;
    input [ROT_W-1:0] amount;
    integer i;
    begin
      for (i = 0; i < K; i = i + 1) begin
        mod_unrot[i] = a[(i+{{(32-ROT_W) {1'b0}}, amount})&(K-1)];
      end
    end
  endfunction

  // operand residues
  reg [K-1:0] acc_res_s1;
  reg [K-1:0] bias_res_s1;
  reg [K-1:0] mult_res_s1;
  reg [K-1:0] shift_res_s1;
  reg [1:0] id_s1;

  // expected biased accumulator
  reg [K-1:0] sum_res_s2;
  reg [K-1:0] mult_res_s2;
  reg [K-1:0] shift_res_s2;
  reg [1:0] id_s2;

  // expected product, carried to the product register and on to the remainder subtraction
  reg [K-1:0] prod_res_q[3:7];
  reg [K-1:0] shift_res_q[3:6];
  reg [1:0] id_q[3:9];
  reg bad_q[3:9];

  // remainder and round bit of the shift, and the fine shift amount
  reg [K-1:0] rem_res_s7;
  reg round_q[7:8];
  reg [FINE_W-1:0] amount_q[7:8];

  // expected residue of q * 2^sh, the product less the remainder
  reg [K-1:0] part_res_s8;

  // coarse shift amount and sign of u, for the sign run of the quotient
  reg [SHIFT_W-FINE_W-1:0] coarse_q[7:8];
  reg sign_q[7:8];

  // parity of the whole shift amount, taken from the checked shift and carried beside it
  reg shift_par_q[7:8];

  // expected byte
  reg [OUT_W-1:0] byte_s9;

  // tags
  wire [K-1:0] param_tag;
  wire [K-1:0] acc_tag;

  mnt_out_residue #(
      .WIDTH(4),
      .K    (K)
  ) u_param_tag (
      .value_i  (tag_i),
      .residue_o(param_tag)
  );

  mnt_out_residue #(
      .WIDTH(2),
      .K    (K)
  ) u_acc_tag (
      .value_i  (tag_i[1:0]),
      .residue_o(acc_tag)
  );

  // biased accumulator and multiplier
  wire [K-1:0] sum_res;
  wire [K-1:0] mult_res;

  mnt_out_residue #(
      .WIDTH(WORD_W),
      .K    (K)
  ) u_sum (
      .value_i  (sum_i[WORD_W-1:0]),
      .residue_o(sum_res)
  );

  mnt_out_residue #(
      .WIDTH(WORD_W),
      .K    (K)
  ) u_mult (
      .value_i  (mult_i),
      .residue_o(mult_res)
  );

  wire sum_bad = (mod_add(
      sum_res, {{(K - 1) {1'b0}}, sum_i[WORD_W]}
  ) != sum_res_s2) || (mult_res != mult_res_s2);

  // signed t and m from the checked carry and sign bits
  wire [K-1:0] t_res = mod_drop(mod_drop(sum_res_s2, sum_i[WORD_W]), sum_i[WORD_W-1]);
  wire [K-1:0] m_res = mod_drop(mult_res_s2, mult_i[WORD_W-1]);

  // product and shift amount
  wire [K-1:0] product_res;
  wire [K-1:0] shift_res;

  mnt_out_residue #(
      .WIDTH(PROD_W),
      .K    (K)
  ) u_product (
      .value_i  (product_i),
      .residue_o(product_res)
  );

  mnt_out_residue #(
      .WIDTH(SHIFT_W),
      .K    (K)
  ) u_shift (
      .value_i  (shift_i),
      .residue_o(shift_res)
  );

  wire product_bad = (mod_drop(
      product_res, product_i[PROD_W-1]
  ) != prod_res_q[6]) || (shift_res != shift_res_q[6]);

  // u = q * 2^sh + rem with rem the low sh bits of u, the round bit is bit sh - 1
  wire [PROD_W-1:0] low_mask;
  genvar i;
  generate
    for (i = 0; i < PROD_W; i = i + 1) begin : g_mask
      assign low_mask[i] = (shift_i > i);
    end
  endgenerate

  wire [K-1:0] rem_res;

  mnt_out_residue #(
      .WIDTH(PROD_W),
      .K    (K)
  ) u_rem (
      .value_i  (product_i & low_mask),
      .residue_o(rem_res)
  );

  wire round_bit = |(product_i & (low_mask ^{1'b0, low_mask[PROD_W-1:1]}));

  // a fine amount off by a multiple of K would keep the residue, so it is compared as it is
  wire amount_bad = (amount_i != amount_q[7]);

  // quotient
  wire [PROD_W-1:0] quotient = fine_i[PROD_W:1];
  wire [K-1:0] quotient_res;

  mnt_out_residue #(
      .WIDTH(PROD_W),
      .K    (K)
  ) u_quotient (
      .value_i  (quotient),
      .residue_o(quotient_res)
  );

  // r(q) * 2^sh + r(rem) = r(u) is checked as r(q) = (r(u) - r(rem)) * 2^-sh, whose right side
  // comes from registers. The difference is formed one stage earlier, and an all-ones product
  // residue, which no fault-free value has, is kept as all ones so that it still fails here.
  wire [K-1:0] part_res = (prod_res_q[7] == {K{1'b1}}) ? {K{1'b1}} : mod_sub(
      prod_res_q[7], rem_res_s7
  );
  wire [K-1:0] quotient_expected = mod_unrot(part_res_s8, amount_q[8][ROT_W-1:0]);
  wire quotient_bad = (mod_drop(
      quotient_res, quotient[PROD_W-1]
  ) != quotient_expected) || (fine_i[0] != round_q[8]);

  // q[63-sh] and every bit above it are copies of the sign of u. A stuck select or sign fill in
  // the shifter sets or clears a whole run of these bits, an error of (2^j - 1) * 2^i that the
  // residue cannot see, so the run is compared with the sign through a mask of its own.
  wire [SHIFT_W-1:0] shift_q8 = {coarse_q[8], amount_q[8]};
  wire [PROD_W-1:0] sign_mask;
  assign sign_mask[PROD_W-1] = 1'b1;
  generate
    for (i = 0; i < PROD_W - 1; i = i + 1) begin : g_sign_mask
      localparam integer BELOW = PROD_W - 2 - i;
      assign sign_mask[i] = (shift_q8 > BELOW[SHIFT_W-1:0]);
    end
  endgenerate

  wire sign_bad = |((quotient ^ {PROD_W{sign_q[8]}}) & sign_mask);

  // The rotation sees a wrong fine amount only where the residue is not rotation invariant (0
  // always is) and never sees the amount bits from ROT_W up, and the sign-run mask sees neither a
  // shorter run nor a longer one over bits of q that are copies of the sign. The shift amount
  // that these checks use is therefore also compared whole with its parity from stage 7, so that
  // a flip of coarse_q, amount_q or the parity is seen at every value.
  wire shift_par_bad = (^shift_q8) != shift_par_q[8];

  // saturation decided again from the whole quotient
  wire above = ($signed(quotient) > 64'sd127) || ((quotient == 64'd127) && fine_i[0]);
  wire below = $signed(quotient) < -64'sd128;
  wire [OUT_W-1:0] rounded = quotient[OUT_W-1:0] + {{(OUT_W - 1) {1'b0}}, fine_i[0]};
  reg [OUT_W-1:0] byte_expected;
  always @(*) begin
    if (below) begin
      byte_expected = 8'h80;
    end else if (above) begin
      byte_expected = 8'h7f;
    end else begin
      byte_expected = rounded;
    end
    if (relu_i && byte_expected[OUT_W-1]) begin
      byte_expected = 8'h00;
    end
  end

  wire byte_bad = (byte_i != byte_s9);

  integer s;
  always @(posedge clk_i) begin
    if (stage_en_i[0]) begin
      acc_res_s1   <= mod_sub(acc_code_i, acc_tag);
      bias_res_s1  <= mod_sub(bias_code_i, param_tag);
      mult_res_s1  <= mod_sub(mult_code_i, param_tag);
      shift_res_s1 <= mod_sub(shift_code_i, param_tag);
      id_s1        <= {pixel_i, tag_i[1]};
    end
    if (stage_en_i[1]) begin
      sum_res_s2   <= mod_add(acc_res_s1, bias_res_s1);
      mult_res_s2  <= mult_res_s1;
      shift_res_s2 <= shift_res_s1;
      id_s2        <= id_s1;
    end
    if (stage_en_i[2]) begin
      prod_res_q[3]  <= mod_mul(t_res, m_res);
      shift_res_q[3] <= shift_res_s2;
      id_q[3]        <= id_s2;
      bad_q[3]       <= sum_bad;
    end
    for (s = 4; s <= 6; s = s + 1) begin
      if (stage_en_i[s-1]) begin
        prod_res_q[s]  <= prod_res_q[s-1];
        shift_res_q[s] <= shift_res_q[s-1];
        id_q[s]        <= id_q[s-1];
        bad_q[s]       <= bad_q[s-1];
      end
    end
    if (stage_en_i[6]) begin
      prod_res_q[7]  <= prod_res_q[6];
      rem_res_s7     <= rem_res;
      round_q[7]     <= round_bit;
      amount_q[7]    <= shift_i[FINE_W-1:0];
      coarse_q[7]    <= shift_i[SHIFT_W-1:FINE_W];
      sign_q[7]      <= product_i[PROD_W-1];
      shift_par_q[7] <= ^shift_i;
      id_q[7]        <= id_q[6];
      bad_q[7]       <= bad_q[6] || product_bad;
    end
    if (stage_en_i[7]) begin
      part_res_s8    <= part_res;
      round_q[8]     <= round_q[7];
      amount_q[8]    <= amount_q[7];
      coarse_q[8]    <= coarse_q[7];
      sign_q[8]      <= sign_q[7];
      shift_par_q[8] <= shift_par_q[7];
      id_q[8]        <= id_q[7];
      bad_q[8]       <= bad_q[7] || amount_bad;
    end
    if (stage_en_i[8]) begin
      byte_s9  <= byte_expected;
      id_q[9]  <= id_q[8];
      bad_q[9] <= bad_q[8] || quotient_bad || sign_bad || shift_par_bad;
    end
  end

  assign id_o  = id_q[9];
  assign bad_o = bad_q[9] || byte_bad;

endmodule

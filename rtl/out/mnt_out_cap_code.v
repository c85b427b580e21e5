module mnt_out_cap_code #(
    parameter integer N = 32,
    parameter integer K = 4
) (
    input wire clk_i,
    input wire rst_ni,

    // codes of a bank read from the walk, ACC_RD_LAT cycles ahead of its data
    input wire       rd_pixel_i,
    input wire [1:0] rd_kgroup_i,
    input wire [3:0] rd_live_par_i,
    input wire       rd_flag_par_i,
    input wire       rd_bad_i,

    // capture of the read data the drain re-check sees
    input wire            take_i,
    input wire [N*32-1:0] data_i,

    // emission, with the datapath's select of the half or the raw quarter
    input wire       emit_valid_i,
    input wire [1:0] emit_sub_i,

    output wire [(N/2)*K-1:0] half_code_o,
    output wire [(N/4)*K-1:0] quarter_code_o,
    output wire [        1:0] sub_o,
    output wire               pixel_o,
    output wire [        1:0] kgroup_o,
    output wire [        3:0] live_par_o,
    output wire               flag_par_o,
    output wire               bad_o
);

  // shared sizes, only some are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "mnt_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer HALF = N / 2;
  localparam integer QUARTER = N / 4;
  localparam integer META_W = 9;

  `include "mnt_mod_add.vh"

  // read codes until the data returns
  reg [META_W-1:0] meta_d_q[0:ACC_RD_LAT-1];
  integer d;
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (d = 0; d < ACC_RD_LAT; d = d + 1) begin
        meta_d_q[d] <= {META_W{1'b0}};
      end
    end else begin
      meta_d_q[0] <= {rd_bad_i, rd_flag_par_i, rd_live_par_i, rd_kgroup_i, rd_pixel_i};
      for (d = 1; d < ACC_RD_LAT; d = d + 1) begin
        meta_d_q[d] <= meta_d_q[d-1];
      end
    end
  end

  // residue of every lane plus the index of its quarter
  wire [N*K-1:0] codes;
  genvar c;
  generate
    for (c = 0; c < N; c = c + 1) begin : g_lane
      localparam integer INDEX = c / QUARTER;
      wire [K-1:0] value_res;

      mnt_out_residue #(
          .WIDTH(ACC_W),
          .K    (K)
      ) u_value (
          .value_i  (data_i[c*ACC_W+:ACC_W]),
          .residue_o(value_res)
      );

      assign codes[c*K+:K] = mod_add(value_res, INDEX[K-1:0]);
    end
  endgenerate

  reg [N*K-1:0] code_q;
  always @(posedge clk_i) begin
    if (take_i) begin
      code_q <= codes;
    end
  end

  // codes of the captured pixel, and the emission position counted apart from the datapath's
  reg [META_W-1:0] meta_q;
  reg [1:0] sub_q;
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_q <= {META_W{1'b0}};
      sub_q  <= 2'd0;
    end else if (take_i) begin
      meta_q <= meta_d_q[ACC_RD_LAT-1];
      sub_q  <= 2'd0;
    end else if (emit_valid_i) begin
      sub_q <= sub_q + 1'b1;
    end
  end

  reg [QUARTER*K-1:0] quarter_code;
  integer q;
  always @(*) begin
    quarter_code = code_q[QUARTER*K-1:0];
    for (q = 1; q < 4; q = q + 1) begin
      if (emit_sub_i == q[1:0]) begin
        quarter_code = code_q[q*QUARTER*K+:QUARTER*K];
      end
    end
  end

  assign half_code_o = emit_sub_i[0] ? code_q[N*K-1:HALF*K] : code_q[HALF*K-1:0];
  assign quarter_code_o = quarter_code;
  assign sub_o = sub_q;
  assign {bad_o, flag_par_o, live_par_o, kgroup_o, pixel_o} = meta_q;

endmodule

module mnt_dma_wd_check #(
    parameter integer N = 32
) (
    input wire clk_i,
    input wire rst_ni,

    // beat at the client port, taken into the data register by take_i, the last of its burst by
    // take_end_i, in a burst that is the final part of its request by take_final_i
    input  wire           take_i,
    input  wire           take_end_i,
    input  wire           take_final_i,
    input  wire [8*N-1:0] wd_data_i,
    input  wire [  N-1:0] wd_strb_i,
    input  wire           wd_last_i,
    input  wire [    N:0] wd_code_i,
    output wire           wd_bad_o,

    // data register
    input wire           w_valid_i,
    input wire [8*N-1:0] w_data_i,
    input wire [  N-1:0] w_strb_i,
    input wire           w_last_i,
    // copies of the data channel's control disagree
    input wire           w_differ_i,

    output wire in_bad_o,
    output wire reg_bad_o
);

  reg [N:0] w_code_q;
  reg w_final_q;
  reg w_reported_q;

  // even parity of each byte with its strobe
  reg [N-1:0] in_parity;
  reg [N-1:0] reg_parity;
  integer b;
  always @(*) begin
    for (b = 0; b < N; b = b + 1) begin
      in_parity[b]  = ^{wd_data_i[8*b+:8], wd_strb_i[b]};
      reg_parity[b] = ^{w_data_i[8*b+:8], w_strb_i[b]};
    end
  end

  // The copy of last in the code must match the client's flag and the beat's place, the last beat
  // of the request's final part. WLAST also ends the first part of a request split at 4 KiB.
  wire take_last = take_end_i && take_final_i;
  wire wd_bad = (in_parity != wd_code_i[N-1:0]) || (wd_code_i[N] != wd_last_i) ||
      (wd_code_i[N] != take_last);
  wire reg_bad = w_valid_i && !w_reported_q && (w_differ_i ||
      (reg_parity != w_code_q[N-1:0]) || (w_code_q[N] != (w_last_i && w_final_q)));

  always @(posedge clk_i) begin
    if (take_i) begin
      w_code_q  <= wd_code_i;
      w_final_q <= take_final_i;
    end
  end

  // A beat is reported once. One that failed as it was taken has no strobe and its tile has
  // failed already, so its register is not checked again.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_reported_q <= 1'b0;
    end else if (take_i) begin
      w_reported_q <= wd_bad;
    end else if (reg_bad) begin
      w_reported_q <= 1'b1;
    end
  end

  assign wd_bad_o  = wd_bad;
  assign in_bad_o  = take_i && wd_bad;
  assign reg_bad_o = reg_bad;

endmodule

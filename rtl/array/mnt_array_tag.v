module mnt_array_tag #(
    parameter integer N = 32
) (
    input wire clk_i,
    input wire rst_ni,

    input wire [  N-1:0] valid_i,
    input wire [  N-1:0] bank_i,
    input wire [2*N-1:0] tag_i,
    input wire [2*N-1:0] cell_tag_i,

    output wire [1:0] err_o
);

  reg [N-1:0] err0_s1;
  reg [N-1:0] err1_s1;
  reg [1:0] err_s2;

  integer r;

  // data tag against the active filter tag of the row
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err0_s1 <= {N{1'b0}};
      err1_s1 <= {N{1'b0}};
      err_s2  <= 2'b00;
    end else begin
      for (r = 0; r < N; r = r + 1) begin
        err0_s1[r] <= valid_i[r] && !bank_i[r] && (tag_i[2*r+:2] != cell_tag_i[2*r+:2]);
        err1_s1[r] <= valid_i[r] && bank_i[r] && (tag_i[2*r+:2] != cell_tag_i[2*r+:2]);
      end
      err_s2[0] <= |err0_s1;
      err_s2[1] <= |err1_s1;
    end
  end

  assign err_o = err_s2;

endmodule

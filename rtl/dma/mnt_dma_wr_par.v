module mnt_dma_wr_par #(
    parameter integer N = 32
) (
    input  wire [31-$clog2(N):0] req_addr_i,
    input  wire [           3:0] req_len_i,
    output wire                  req_par_o,

    input  wire [31:0] issue_addr_i,
    input  wire [ 3:0] issue_len_i,
    input  wire        issue_par_i,
    output wire        issue_bad_o,

    input  wire        aw_valid_i,
    input  wire [31:0] aw_addr_i,
    input  wire [ 3:0] aw_len_i,
    input  wire        aw_par_i,
    output wire        aw_bad_o
);

  assign req_par_o = ^{req_addr_i, req_len_i};
  assign issue_bad_o = issue_par_i != ^{issue_addr_i, issue_len_i};
  assign aw_bad_o = aw_valid_i && (aw_par_i != ^{aw_addr_i, aw_len_i});

endmodule

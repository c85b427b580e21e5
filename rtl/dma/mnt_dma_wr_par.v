module mnt_dma_wr_par (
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

  assign issue_bad_o = issue_par_i != ^{issue_addr_i, issue_len_i};
  assign aw_bad_o = aw_valid_i && (aw_par_i != ^{aw_addr_i, aw_len_i});

endmodule

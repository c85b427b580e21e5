module mnt_dma_split_par #(
    parameter integer N = 32
) (
    // parity of the request over its beat address and length
    input wire par_i,

    input wire [31-$clog2(N):0] addr_i,
    input wire [           3:0] len_i,
    input wire [           3:0] first_len_i,
    input wire [          19:0] next_page_i,
    input wire [           3:0] rest_len_i,

    output wire first_par_o,
    output wire rest_par_o
);

  // each part's parity follows from the parity of the request, never from its fields alone
  assign first_par_o = par_i ^ (^len_i) ^ (^first_len_i);
  assign rest_par_o  = par_i ^ (^addr_i) ^ (^len_i) ^ (^next_page_i) ^ (^rest_len_i);

endmodule

module mnt_dma_rd_par #(
    parameter integer N = 32
) (
    // beat address and length of each client's request, the client index included in its parity
    input  wire [4*(32-$clog2(N))-1:0] req_addr_i,
    input  wire [             4*4-1:0] req_len_i,
    output wire [                 3:0] req_par_o,

    input  wire [31:0] skid_addr_i,
    input  wire [ 3:0] skid_len_i,
    input  wire [ 1:0] skid_client_i,
    input  wire        skid_par_i,
    output wire        skid_bad_o,

    input  wire [31:0] push_addr_i,
    input  wire [ 3:0] push_len_i,
    input  wire [ 1:0] push_client_i,
    input  wire        push_par_i,
    output wire        push_bad_o,

    input  wire        ar_valid_i,
    input  wire [31:0] ar_addr_i,
    input  wire [ 3:0] ar_len_i,
    input  wire [ 1:0] ar_client_i,
    input  wire        ar_par_i,
    output wire        ar_bad_o
);

  localparam integer BEAT_ADDR_W = 32 - $clog2(N);

  genvar client;
  generate
    for (client = 0; client < 4; client = client + 1) begin : g_client
      wire [1:0] index = client;
      assign req_par_o[client] = ^{
        req_addr_i[client*BEAT_ADDR_W+:BEAT_ADDR_W], req_len_i[client*4+:4], index
      };
    end
  endgenerate

  assign skid_bad_o = skid_par_i != ^{skid_addr_i, skid_len_i, skid_client_i};
  assign push_bad_o = push_par_i != ^{push_addr_i, push_len_i, push_client_i};
  assign ar_bad_o   = ar_valid_i && (ar_par_i != ^{ar_addr_i, ar_len_i, ar_client_i});

endmodule

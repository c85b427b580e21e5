module mnt_gls_ram_sp #(
    parameter integer WIDTH = 32,
    parameter integer DEPTH = 256
) (
    input  wire                     clk_i,
    input  wire                     ce_i,
    input  wire                     we_i,
    input  wire [$clog2(DEPTH)-1:0] addr_i,
    input  wire [        WIDTH-1:0] wdata_i,
    output reg  [        WIDTH-1:0] rdata_o
);

  reg [WIDTH-1:0] mem[0:DEPTH-1];

  // a write leaves the read port holding its last word
  always @(posedge clk_i) begin
    if (ce_i) begin
      if (we_i) begin
        mem[addr_i] <= wdata_i;
      end else begin
        rdata_o <= mem[addr_i];
      end
    end
  end

endmodule

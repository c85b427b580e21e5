module mnt_gls_regfile #(
    parameter integer WIDTH = 64,
    parameter integer DEPTH = 128
) (
    input  wire                     rclk_i,
    input  wire                     wclk_i,
    input  wire                     re_i,
    input  wire [$clog2(DEPTH)-1:0] raddr_i,
    output reg  [        WIDTH-1:0] rdata_o,
    input  wire                     we_i,
    input  wire [$clog2(DEPTH)-1:0] waddr_i,
    input  wire [        WIDTH-1:0] wdata_i,
    input  wire [        WIDTH-1:0] wmask_i
);

  reg [WIDTH-1:0] mem[0:DEPTH-1];

  always @(posedge wclk_i) begin
    if (we_i) begin
      mem[waddr_i] <= (mem[waddr_i] & ~wmask_i) | (wdata_i & wmask_i);
    end
  end

  // a read of the row written at the same edge returns the old row
  always @(posedge rclk_i) begin
    if (re_i) begin
      rdata_o <= mem[raddr_i];
    end
  end

endmodule

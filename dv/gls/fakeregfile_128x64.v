module fakeregfile_128x64 (
    input  wire        rclk,
    input  wire        wclk,
    input  wire        ren_in,
    input  wire [ 6:0] raddr_in,
    output wire [63:0] rdata_out,
    input  wire        wen_in,
    input  wire [ 6:0] waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in
);

  mnt_gls_regfile #(
      .WIDTH(64),
      .DEPTH(128)
  ) u_regfile (
      .rclk_i (rclk),
      .wclk_i (wclk),
      .re_i   (ren_in),
      .raddr_i(raddr_in),
      .rdata_o(rdata_out),
      .we_i   (wen_in),
      .waddr_i(waddr_in),
      .wdata_i(wdata_in),
      .wmask_i(wmask_in)
  );

endmodule

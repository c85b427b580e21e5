module fakeregfile_32x46 (
    input  wire        rclk,
    input  wire        wclk,
    input  wire        ren_in,
    input  wire [ 4:0] raddr_in,
    output wire [45:0] rdata_out,
    input  wire        wen_in,
    input  wire [ 4:0] waddr_in,
    input  wire [45:0] wdata_in,
    input  wire [45:0] wmask_in
);

  mnt_gls_regfile #(
      .WIDTH(46),
      .DEPTH(32)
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

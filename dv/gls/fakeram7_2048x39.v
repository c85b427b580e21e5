module fakeram7_2048x39 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [10:0] addr_in,
    input  wire [38:0] wd_in,
    output wire [38:0] rd_out
);

  mnt_gls_ram_sp #(
      .WIDTH(39),
      .DEPTH(2048)
  ) u_ram (
      .clk_i  (clk),
      .ce_i   (ce_in),
      .we_i   (we_in),
      .addr_i (addr_in),
      .wdata_i(wd_in),
      .rdata_o(rd_out)
  );

endmodule

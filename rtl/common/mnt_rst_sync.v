module mnt_rst_sync (
    input  wire clk_i,
    input  wire rst_ni,
    output wire rst_no
);

  // the flops take the asynchronous reset and shift a one in, which is the synchronizer
  /* verilator lint_off SYNCASYNCNET */
  reg [1:0] sync_q;
  /* verilator lint_on SYNCASYNCNET */

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= 2'b00;
    end else begin
      sync_q <= {sync_q[0], 1'b1};
    end
  end

  assign rst_no = sync_q[1];

endmodule

module mnt_act_mul #(
    parameter integer A_W = 11,
    parameter integer P_W = 13
) (
    input  wire           clk_i,
    input  wire           rst_ni,
    input  wire           start_i,
    input  wire [A_W-1:0] a_i,
    input  wire [P_W-1:0] b_i,
    output wire           busy_o,
    output wire [P_W-1:0] product_o
);

  // shift-add over the bits of a, product kept modulo 2^P_W
  reg           run_q;
  reg [A_W-1:0] mplier_q;
  reg [P_W-1:0] mcand_q;
  reg [P_W-1:0] acc_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q    <= 1'b0;
      mplier_q <= {A_W{1'b0}};
      mcand_q  <= {P_W{1'b0}};
      acc_q    <= {P_W{1'b0}};
    end else if (start_i) begin
      run_q    <= 1'b1;
      mplier_q <= a_i;
      mcand_q  <= b_i;
      acc_q    <= {P_W{1'b0}};
    end else if (run_q) begin
      if (mplier_q[0]) begin
        acc_q <= acc_q + mcand_q;
      end
      mcand_q  <= {mcand_q[P_W-2:0], 1'b0};
      mplier_q <= {1'b0, mplier_q[A_W-1:1]};
      run_q    <= (mplier_q[A_W-1:1] != {(A_W - 1) {1'b0}});
    end
  end

  assign busy_o    = run_q;
  assign product_o = acc_q;

endmodule

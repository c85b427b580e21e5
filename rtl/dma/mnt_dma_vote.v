module mnt_dma_vote #(
    parameter integer WIDTH = 1
) (
    input wire clk_i,
    input wire rst_ni,

    input  wire [WIDTH-1:0] d_i,
    output wire [WIDTH-1:0] q_o,
    output wire             differ_o
);

  localparam integer COPIES = 3;

  integer c;

  reg [WIDTH-1:0] copy_q[0:COPIES-1];

  // Every copy takes the next value, which the owner forms from the vote, so a copy that has
  // flipped is rewritten at the next edge and upsets of one register in different cycles never
  // add up.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (c = 0; c < COPIES; c = c + 1) begin
        copy_q[c] <= {WIDTH{1'b0}};
      end
    end else begin
      for (c = 0; c < COPIES; c = c + 1) begin
        copy_q[c] <= d_i;
      end
    end
  end

  assign q_o = (copy_q[0] & copy_q[1]) | (copy_q[0] & copy_q[2]) | (copy_q[1] & copy_q[2]);
  assign differ_o = (copy_q[0] != copy_q[1]) || (copy_q[0] != copy_q[2]);

endmodule

module mnt_act_skew #(
    parameter integer N = 32
) (
    clk_i,
    rst_ni,
    sp_word_i,
    act_arr_data_o
);

  /* verilator lint_off UNUSEDPARAM */
  // shared size list, not every entry is used here
  `include "mnt_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk_i;
  input wire rst_ni;
  input wire [WORD_W-1:0] sp_word_i;
  output wire [WORD_W-1:0] act_arr_data_o;

  // row r is delayed by r cycles
  assign act_arr_data_o[7:0] = sp_word_i[7:0];

  genvar row;
  generate
    for (row = 1; row < N; row = row + 1) begin : g_row
      reg [8*row-1:0] delay_q;
      if (row == 1) begin : g_one
        always @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            delay_q <= 8'd0;
          end else begin
            delay_q <= sp_word_i[15:8];
          end
        end
      end else begin : g_chain
        always @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            delay_q <= {(8 * row) {1'b0}};
          end else begin
            delay_q <= {delay_q[8*row-9:0], sp_word_i[8*row+:8]};
          end
        end
      end
      assign act_arr_data_o[8*row+:8] = delay_q[8*row-1-:8];
    end
  endgenerate

endmodule

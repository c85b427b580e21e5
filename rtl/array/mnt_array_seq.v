module mnt_array_seq #(
    parameter integer N = 32
) (
    input wire clk_i,
    input wire rst_ni,

    input wire       layer_start_i,
    input wire [6:0] passes_i,
    input wire [1:0] feed_i,

    input wire in_valid_i,
    input wire in_first_i,
    input wire in_tile_first_i,
    input wire in_bank_i,

    input  wire [2:0] side_rec_i,
    output wire [2:0] rec_o,
    output wire [1:0] split_o
);

  // shared sizes, only some are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "mnt_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  reg left_open_q;
  reg left_bank_q;
  reg left_reject_q;
  reg [PASS_W-1:0] left_count_q;
  reg [1:0] left_unfed_q;
  reg [1:0] left_used_q;
  reg [1:0] split_s1;

  // the pass start is formed again here, so that no gate of the first copy's start is shared
  wire pass_start = in_first_i && in_valid_i;

  wire left_first = !left_open_q;
  wire [PASS_W-1:0] left_base = left_first ? passes_i : left_count_q;
  wire [PASS_W-1:0] left_count = left_base - 1'b1;
  wire left_last = left_count == {PASS_W{1'b0}};
  wire left_bank = left_first ? in_bank_i : left_bank_q;
  wire left_owned = !left_unfed_q[in_bank_i] && !left_used_q[in_bank_i];
  wire left_reject = left_first ? !left_owned : left_reject_q;
  wire left_stray = left_first && !in_tile_first_i;
  wire left_close = left_last && !left_stray;
  wire [2:0] left_rec = {left_bank, left_first, left_close && !left_reject};

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      left_open_q   <= 1'b0;
      left_bank_q   <= 1'b0;
      left_reject_q <= 1'b0;
      left_count_q  <= {PASS_W{1'b0}};
      left_unfed_q  <= 2'b11;
      left_used_q   <= 2'b00;
      split_s1      <= 2'b00;
    end else begin
      left_unfed_q <= ~feed_i;
      left_used_q  <= left_used_q & ~left_unfed_q;
      // a split is charged to the pass's own bank, where its dropped pixels are charged as well.
      // Charged to both banks, it would fail the tile in the other bank or a retry fed there.
      split_s1     <= (pass_start && (left_rec != side_rec_i)) ? (2'b01 << in_bank_i) : 2'b00;
      if (layer_start_i) begin
        left_open_q   <= 1'b0;
        left_bank_q   <= 1'b0;
        left_reject_q <= 1'b0;
        left_count_q  <= {PASS_W{1'b0}};
      end else if (pass_start) begin
        // a pass on which the copies differ closes this copy, so an upset of its count fails the
        // open tile alone and the copy opens again at the next first pass
        left_open_q   <= !left_close && !left_stray && (left_rec == side_rec_i);
        left_bank_q   <= left_bank;
        left_reject_q <= left_reject;
        left_count_q  <= left_count;
        if (left_first && !left_stray) begin
          left_used_q[in_bank_i] <= 1'b1;
        end
      end
    end
  end

  assign rec_o   = left_rec;
  assign split_o = split_s1;

endmodule

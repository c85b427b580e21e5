module mnt_array_side #(
    parameter integer N = 32
) (
    input wire clk_i,
    input wire rst_ni,

    input wire       in_valid_i,
    input wire       in_first_i,
    input wire       in_tile_first_i,
    input wire       in_tile_last_i,
    input wire       in_bank_i,
    input wire [1:0] in_tag_i,

    input  wire head_valid_i,
    input  wire head_first_i,
    input  wire head_bank_i,
    output wire head_ok_o,

    input wire                   chk_valid_i,
    input wire                   chk_first_i,
    input wire                   chk_tile_first_i,
    input wire                   chk_tile_last_i,
    input wire                   chk_bank_i,
    input wire [$clog2(8*N)-1:0] chk_pixel_i,
    input wire [            1:0] chk_tag_i,

    output wire [2*N+1:0] exp_valid_o,
    output wire [2*N+1:0] exp_first_o,

    output wire       end_valid_o,
    output wire       end_bank_o,
    output wire [1:0] err_o
);

  // shared sizes, only some are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "mnt_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  // the check sits behind the checksum cell of the last row, the head at the array output
  localparam integer DELAY = ARR_OUT_LAT + N;
  localparam integer HEAD = ARR_OUT_LAT;
  // records live from the first pixel in to the last pixel checked
  localparam integer DEPTH = 1 << $clog2((DELAY - 1) / PASS_MIN_PERIOD + 2);
  localparam integer IDX_W = $clog2(DEPTH);
  localparam integer PTR_W = IDX_W + 1;
  localparam integer REC_W = 5;
  localparam integer REC_BANK = 4;
  localparam integer REC_TILE_LAST = 2;

  reg [DELAY-1:0] exp_valid_q;
  reg [DELAY-1:0] exp_first_q;
  reg [REC_W-1:0] rec_q[0:DEPTH-1];
  reg [PTR_W-1:0] wr_ptr_q;
  reg [PTR_W-1:0] head_ptr_q;
  reg [PTR_W-1:0] rd_ptr_q;
  reg [PIX_W-1:0] pixel_q;
  reg end_valid_s1;
  reg end_bank_s1;
  reg [1:0] err_s1;

  wire pass_start = in_valid_i && in_first_i;
  wire full = (wr_ptr_q[IDX_W] != rd_ptr_q[IDX_W]) && (wr_ptr_q[IDX_W-1:0] == rd_ptr_q[IDX_W-1:0]);
  wire present = (wr_ptr_q != rd_ptr_q);

  // expected sideband at the head
  wire head_valid = exp_valid_q[HEAD-1];
  wire head_first = exp_first_q[HEAD-1];
  wire head_last = head_valid && (!exp_valid_q[HEAD-2] || exp_first_q[HEAD-2]);
  wire head_present = (wr_ptr_q != head_ptr_q);
  wire [REC_W-1:0] head_rec = rec_q[head_ptr_q[IDX_W-1:0]];
  wire head_empty = !(|exp_valid_q[HEAD-1:0]);

  // a pixel reaches the accumulator only with the pass boundary and bank of its record
  wire head_ok = head_valid && head_present && (head_first_i == head_first) &&
      (head_bank_i == head_rec[REC_BANK]);
  wire head_drop = head_valid_i && !head_ok;
  wire head_bank = (head_valid && head_present) ? head_rec[REC_BANK] : head_bank_i;

  assign head_ok_o = head_ok;

  // expected sideband at the check point
  wire exp_valid = exp_valid_q[DELAY-1];
  wire exp_first = exp_first_q[DELAY-1];
  wire exp_last = exp_valid && (!exp_valid_q[DELAY-2] || exp_first_q[DELAY-2]);
  wire [PIX_W-1:0] exp_pixel = exp_first ? {PIX_W{1'b0}} : pixel_q;
  wire [REC_W-1:0] rec = rec_q[rd_ptr_q[IDX_W-1:0]];
  wire rec_bank = rec[REC_BANK];
  wire [REC_W-1:0] chk_rec = {chk_bank_i, chk_tile_first_i, chk_tile_last_i, chk_tag_i};

  wire mismatch = (chk_valid_i != exp_valid) ||
                  (exp_valid && (!present ||
                                 (chk_first_i != exp_first) ||
                                 (chk_pixel_i != exp_pixel) ||
                                 (chk_rec != rec)));
  wire err_bank = (exp_valid && present) ? rec_bank : chk_bank_i;

  // with nothing in flight the queue restarts, which recovers from an upset of its control
  wire empty = !(|exp_valid_q);

  // pass records, written at the first pixel in
  always @(posedge clk_i) begin
    if (pass_start && !full) begin
      rec_q[wr_ptr_q[IDX_W-1:0]] <= {in_bank_i, in_tile_first_i, in_tile_last_i, in_tag_i};
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      exp_valid_q <= {DELAY{1'b0}};
      exp_first_q <= {DELAY{1'b0}};
      wr_ptr_q <= {PTR_W{1'b0}};
      head_ptr_q <= {PTR_W{1'b0}};
      rd_ptr_q <= {PTR_W{1'b0}};
      pixel_q <= {PIX_W{1'b0}};
      end_valid_s1 <= 1'b0;
      end_bank_s1 <= 1'b0;
      err_s1 <= 2'b00;
    end else begin
      exp_valid_q <= {exp_valid_q[DELAY-2:0], in_valid_i};
      exp_first_q <= {exp_first_q[DELAY-2:0], in_valid_i && in_first_i};
      if (pass_start && !full) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (head_empty) begin
        head_ptr_q <= wr_ptr_q;
      end else if (head_last && head_present) begin
        head_ptr_q <= head_ptr_q + 1'b1;
      end
      if (empty) begin
        rd_ptr_q <= wr_ptr_q;
      end else if (exp_last && present) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      if (exp_valid) begin
        pixel_q <= exp_pixel + 1'b1;
      end
      end_valid_s1 <= exp_last && present && rec[REC_TILE_LAST];
      end_bank_s1 <= rec_bank;
      err_s1[0] <= (mismatch && !err_bank) || (head_drop && !head_bank);
      err_s1[1] <= (mismatch && err_bank) || (head_drop && head_bank);
    end
  end

  assign exp_valid_o = exp_valid_q;
  assign exp_first_o = exp_first_q;
  assign end_valid_o = end_valid_s1;
  assign end_bank_o = end_bank_s1;
  assign err_o = err_s1;

endmodule

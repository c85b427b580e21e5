module mnt_array_side #(
    parameter integer N = 32
) (
    input wire clk_i,
    input wire rst_ni,

    input wire       layer_start_i,
    input wire [6:0] passes_i,
    input wire [1:0] feed_i,

    input wire       in_valid_i,
    input wire       in_first_i,
    input wire       in_tile_first_i,
    input wire       in_tile_last_i,
    input wire       in_bank_i,
    input wire [1:0] in_tag_i,

    input  wire [2:0] copy_rec_i,
    input  wire [1:0] copy_split_i,
    output wire [2:0] seq_rec_o,

    input  wire head_valid_i,
    input  wire head_first_i,
    input  wire head_tile_first_i,
    input  wire head_tile_last_i,
    input  wire head_bank_i,
    output wire head_ok_o,

    input  wire exit_valid_i,
    input  wire exit_first_i,
    input  wire exit_next_valid_i,
    input  wire exit_next_first_i,
    output wire exit_valid_o,
    output wire exit_first_o,
    output wire exit_next_valid_o,
    output wire exit_next_first_o,

    input  wire                   chk_valid_i,
    input  wire                   chk_first_i,
    input  wire                   chk_tile_first_i,
    input  wire                   chk_tile_last_i,
    input  wire                   chk_bank_i,
    input  wire [$clog2(8*N)-1:0] chk_pixel_i,
    input  wire [            1:0] chk_tag_i,
    input  wire                   chk_next_valid_i,
    input  wire                   chk_next_first_i,
    output wire                   chk_first_o,
    output wire                   chk_bank_o,

    output wire       end_valid_o,
    output wire       end_bank_o,
    output wire       idle_o,
    output wire [1:0] err_o
);

  // shared sizes, only some are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "mnt_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  // the check sits behind the checksum cell of the last row, the head at the array output
  localparam integer DELAY = ARR_OUT_LAT + N;
  localparam integer HEAD = ARR_OUT_LAT;
  localparam integer EXIT = DELAY - 2;
  // records live from the first pixel in to the last pixel checked
  localparam integer DEPTH = 1 << $clog2((DELAY - 1) / PASS_MIN_PERIOD + 2);
  localparam integer IDX_W = $clog2(DEPTH);
  localparam integer REC_STAMP = 10;
  localparam integer REC_W = REC_STAMP + IDX_W + 1;
  localparam integer REC_PAR = 6;
  localparam integer REC_BAD = 5;
  localparam integer REC_BANK = 4;
  localparam integer REC_TILE_FIRST = 3;
  localparam integer REC_TILE_LAST = 2;
  localparam integer REC_COPY = 7;

  genvar i;

  // every pixel in flight carries its pass flags and record index under one parity bit
  reg [DELAY-1:0] exp_valid_q;
  reg [DELAY-1:0] exp_first_q;
  reg [DELAY*IDX_W-1:0] exp_idx_q;
  reg [DELAY-1:0] exp_lap_q;
  reg [DELAY-1:0] exp_par_q;
  reg [REC_W-1:0] rec_q[0:DEPTH-1];
  reg [IDX_W-1:0] wr_ptr_q;
  reg wr_lap_q;
  reg wr_par_q;
  reg [PIX_W-1:0] pixel_q;
  reg end_valid_s1;
  reg end_bank_s1;
  reg [1:0] err_s1;

  wire [DELAY-1:0] line_ok;

  generate
    for (i = 0; i < DELAY; i = i + 1) begin : g_line
      assign line_ok[i] = !(^{exp_par_q[i], exp_valid_q[i], exp_first_q[i], exp_lap_q[i],
                              exp_idx_q[i*IDX_W+:IDX_W]});
    end
  endgenerate

  // pass sequence of the feeder, checked against the array's own count of the open tile
  reg seq_open_q;
  reg seq_bank_q;
  reg seq_reject_q;
  reg [PASS_W-1:0] seq_count_q;
  reg seq_par_q;
  reg [1:0] feed_q;
  reg [1:0] used_q;
  reg seq_bad_s1;

  wire pass_start = in_valid_i && in_first_i;
  wire seq_ok = (^{seq_open_q, seq_bank_q, seq_reject_q, seq_count_q}) == seq_par_q;
  wire seq_first = !seq_open_q || !seq_ok;
  wire [PASS_W-1:0] seq_count = seq_first ? {{(PASS_W - 1) {1'b0}}, 1'b1} : seq_count_q + 1'b1;
  wire seq_last = seq_count == passes_i;
  wire seq_bank = seq_first ? in_bank_i : seq_bank_q;

  // a tile starts only in a bank the command processor has given the feeder and no tile has used
  wire owned = feed_q[in_bank_i] && !used_q[in_bank_i];
  wire reject = seq_first ? !owned : seq_reject_q;

  // a pass that breaks the sequence is dropped, and one that should start a tile but does not
  // claim to leaves the count closed, so it realigns at the next first pass
  wire seq_bad = !seq_ok || reject || (in_tile_first_i != seq_first) ||
      (in_tile_last_i != seq_last) || (in_bank_i != seq_bank);
  wire seq_stray = seq_first && !in_tile_first_i;
  wire seq_close = seq_last && !seq_stray;

  wire [2:0] seq_rec = {seq_bank, seq_first, seq_close && !reject};

  assign seq_rec_o = seq_rec;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_open_q <= 1'b0;
      seq_bank_q <= 1'b0;
      seq_reject_q <= 1'b0;
      seq_count_q <= {PASS_W{1'b0}};
      seq_par_q <= 1'b0;
      feed_q <= 2'b00;
      used_q <= 2'b00;
      seq_bad_s1 <= 1'b0;
    end else begin
      feed_q <= feed_i;
      used_q <= used_q & feed_q;
      seq_bad_s1 <= pass_start && seq_bad;
      if (layer_start_i) begin
        seq_open_q <= 1'b0;
        seq_bank_q <= 1'b0;
        seq_reject_q <= 1'b0;
        seq_count_q <= {PASS_W{1'b0}};
        seq_par_q <= 1'b0;
      end else if (pass_start) begin
        seq_open_q <= !seq_close && !seq_stray;
        seq_bank_q <= seq_bank;
        seq_reject_q <= reject;
        seq_count_q <= seq_count;
        seq_par_q <= ^{!seq_close && !seq_stray, seq_bank, reject, seq_count};
        if (seq_first && !seq_stray) begin
          used_q <= (used_q & feed_q) | (2'b01 << in_bank_i);
        end
      end
    end
  end

  // pass records, written at the first pixel in with the flags the pass should carry
  wire [IDX_W-1:0] next_ptr = wr_ptr_q + 1'b1;
  wire [IDX_W-1:0] in_idx = pass_start ? next_ptr : wr_ptr_q;
  wire next_lap = wr_lap_q ^ (&wr_ptr_q);
  wire in_lap = pass_start ? next_lap : wr_lap_q;
  // a tile whose first pass named a bank it may not use has no end, because its bank is unknown
  wire [REC_PAR-1:0] in_rec = {seq_bad, seq_rec, in_tag_i};
  wire wr_ok = (^{wr_lap_q, wr_ptr_q}) == wr_par_q;

  // entries reset with copies that differ, so an entry that was never written is not trusted.
  // An entry also keeps the index and lap it was written for, because the pass tag repeats after
  // as many passes as there are entries and cannot tell a lost or misplaced write.
  for (i = 0; i < DEPTH; i = i + 1) begin : g_rec
    always @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rec_q[i] <= {{(REC_W - REC_STAMP) {1'b0}}, 3'b001, {REC_COPY{1'b0}}};
      end else if (pass_start && next_ptr == i) begin
        rec_q[i] <= {next_lap, next_ptr, copy_rec_i, ^in_rec, in_rec};
      end
    end
  end

  // head, a pixel reaches the accumulator only with the pass boundary, tile flags and bank of its
  // record. A tile flag that is wrong here would start the row snapshot or clear the sums in every
  // data lane, and the snapshot may still be owed to the tile in the other bank.
  wire head_valid = exp_valid_q[HEAD-1];
  wire head_first = exp_first_q[HEAD-1];
  wire [REC_W-1:0] head_rec = rec_q[exp_idx_q[(HEAD-1)*IDX_W+:IDX_W]];
  wire head_rec_ok = !(^head_rec[REC_PAR:0]) &&
      (head_rec[REC_STAMP-1:REC_COPY] == head_rec[REC_BANK:REC_TILE_LAST]) &&
      (head_rec[REC_W-1:REC_STAMP] == {exp_lap_q[HEAD-1], exp_idx_q[(HEAD-1)*IDX_W+:IDX_W]});
  wire head_flags_ok = (head_tile_first_i == head_rec[REC_TILE_FIRST]) &&
      (head_tile_last_i == head_rec[REC_TILE_LAST]);
  wire head_ok = head_valid && line_ok[HEAD-1] && head_rec_ok && (head_first_i == head_first) &&
      head_flags_ok && (head_bank_i == head_rec[REC_BANK]) && !head_rec[REC_BAD] &&
      feed_q[head_bank_i];
  wire head_drop = head_valid_i && !head_ok;
  wire head_rec_bank = head_rec[REC_BANK];

  assign head_ok_o = head_ok;

  // exit total taps, the travelling flags stand in where the line fails its parity
  wire exit_ok = line_ok[EXIT] && line_ok[EXIT-1];

  assign exit_valid_o = exit_ok ? exp_valid_q[EXIT] : exit_valid_i;
  assign exit_first_o = exit_ok ? exp_first_q[EXIT] : exit_first_i;
  assign exit_next_valid_o = exit_ok ? exp_valid_q[EXIT-1] : exit_next_valid_i;
  assign exit_next_first_o = exit_ok ? exp_first_q[EXIT-1] : exit_next_first_i;

  // check point behind the checksum cell of the last row
  wire exp_valid = exp_valid_q[DELAY-1];
  wire exp_first = exp_first_q[DELAY-1];
  wire exp_last = exp_valid && (!exp_valid_q[DELAY-2] || exp_first_q[DELAY-2]);
  wire [PIX_W-1:0] exp_pixel = exp_first ? {PIX_W{1'b0}} : pixel_q;
  wire [REC_W-1:0] rec = rec_q[exp_idx_q[(DELAY-1)*IDX_W+:IDX_W]];
  wire rec_ok = !(^rec[REC_PAR:0]) && (rec[REC_STAMP-1:REC_COPY] == rec[REC_BANK:REC_TILE_LAST]) &&
      (rec[REC_W-1:REC_STAMP] == {exp_lap_q[DELAY-1], exp_idx_q[(DELAY-1)*IDX_W+:IDX_W]});
  wire rec_bank = rec[REC_BANK];
  wire [REC_BANK:0] chk_rec = {chk_bank_i, chk_tile_first_i, chk_tile_last_i, chk_tag_i};
  wire sound = line_ok[DELAY-1] && (!exp_valid || rec_ok);
  // a record read through a wrong index holds another tag, and the end then follows the
  // travelling flags
  wire trusted = sound && line_ok[DELAY-2] && (!exp_valid || chk_tag_i == rec[1:0]);

  wire mismatch = !sound || (chk_valid_i != exp_valid) ||
                  (exp_valid && ((chk_first_i != exp_first) ||
                                 (chk_pixel_i != exp_pixel) ||
                                 (chk_rec != rec[REC_BANK:0])));

  // the end of a tile comes from the record, and from the travelling flags while the record
  // fails its parity, because one upset cannot corrupt both
  wire chk_last = chk_valid_i && (!chk_next_valid_i || chk_next_first_i);
  wire end_now = trusted ? (exp_last && rec[REC_TILE_LAST]) : (chk_last && chk_tile_last_i);
  wire end_bank = trusted ? rec_bank : chk_bank_i;

  // faults and the checksum lane's word go to a sound record's bank, else to the travelling bank
  wire head_trusted = line_ok[HEAD-1] && (!head_valid || head_rec_ok);
  wire head_bank = (head_trusted && head_valid) ? head_rec_bank : head_bank_i;
  wire chk_sound = sound && exp_valid;
  wire chk_bank = chk_sound ? rec_bank : chk_bank_i;

  // checksum lane pass-first
  wire chk_first = chk_sound ? exp_first : chk_first_i;

  assign chk_first_o = chk_first;
  assign chk_bank_o = chk_bank;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      exp_valid_q <= {DELAY{1'b0}};
      exp_first_q <= {DELAY{1'b0}};
      exp_idx_q <= {(DELAY * IDX_W) {1'b0}};
      exp_lap_q <= {DELAY{1'b0}};
      exp_par_q <= {DELAY{1'b0}};
      wr_ptr_q <= {IDX_W{1'b0}};
      wr_lap_q <= 1'b0;
      wr_par_q <= 1'b0;
      pixel_q <= {PIX_W{1'b0}};
      end_valid_s1 <= 1'b0;
      end_bank_s1 <= 1'b0;
      err_s1 <= 2'b00;
    end else begin
      exp_valid_q <= {exp_valid_q[DELAY-2:0], in_valid_i};
      exp_first_q <= {exp_first_q[DELAY-2:0], in_valid_i && in_first_i};
      exp_idx_q   <= {exp_idx_q[(DELAY-1)*IDX_W-1:0], in_idx};
      exp_lap_q   <= {exp_lap_q[DELAY-2:0], in_lap};
      exp_par_q   <= {exp_par_q[DELAY-2:0], ^{in_valid_i, pass_start, in_lap, in_idx}};
      // with no pixel in flight any pointer value serves, so a failed parity is taken back and
      // the report does not keep the array busy under abort
      if (pass_start) begin
        wr_ptr_q <= next_ptr;
        wr_lap_q <= next_lap;
        wr_par_q <= ^{next_lap, next_ptr};
      end else if (!(|exp_valid_q)) begin
        wr_par_q <= ^{wr_lap_q, wr_ptr_q};
      end
      if (exp_valid) begin
        pixel_q <= exp_pixel + 1'b1;
      end
      end_valid_s1 <= end_now;
      end_bank_s1 <= end_bank;
      err_s1[0] <= (mismatch && !chk_bank) || (head_drop && !head_bank) || !wr_ok || seq_bad_s1 ||
          copy_split_i[0];
      err_s1[1] <= (mismatch && chk_bank) || (head_drop && head_bank) || !wr_ok || seq_bad_s1 ||
          copy_split_i[1];
    end
  end

  assign end_valid_o = end_valid_s1;
  assign end_bank_o = end_bank_s1;
  assign idle_o = !(|exp_valid_q);
  assign err_o = err_s1;

endmodule

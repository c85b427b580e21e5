module mnt_act_isum #(
    parameter integer N = 32
) (
    clk_i,
    rst_ni,
    cmd_abort_i,
    sp_word_i,
    act_arr_data_i,
    walk_valid_i,
    walk_pass_first_i,
    walk_pass_last_i,
    walk_buf_i,
    walk_slot_i,
    walk_bank_i,
    walk_tile_first_i,
    walk_tile_last_i,
    act_arr_isum_valid_o,
    act_arr_isum_o,
    act_rck_valid_o,
    rck_act_ready_i,
    act_rck_sums_o,
    act_rck_slot_o,
    act_rck_bank_o,
    act_rck_first_o,
    act_rck_last_o,
    isum_free_o
);

  /* verilator lint_off UNUSEDPARAM */
  // shared size list, not every entry is used here
  `include "mnt_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer META_W = SLOT_W + 3;
  localparam integer COL_W = 8 + LOG_N;

  input wire clk_i;
  input wire rst_ni;
  input wire cmd_abort_i;
  input wire [WORD_W-1:0] sp_word_i;
  input wire [WORD_W-1:0] act_arr_data_i;
  input wire walk_valid_i;
  input wire walk_pass_first_i;
  input wire walk_pass_last_i;
  input wire walk_buf_i;
  input wire [SLOT_W-1:0] walk_slot_i;
  input wire walk_bank_i;
  input wire walk_tile_first_i;
  input wire walk_tile_last_i;
  output wire act_arr_isum_valid_o;
  output wire [ISUM_TOTAL_W-1:0] act_arr_isum_o;
  output wire act_rck_valid_o;
  input wire rck_act_ready_i;
  output wire [N*ISUM_W-1:0] act_rck_sums_o;
  output wire [SLOT_W-1:0] act_rck_slot_o;
  output wire act_rck_bank_o;
  output wire act_rck_first_o;
  output wire act_rck_last_o;
  output wire isum_free_o;

  // pixel control, delayed one cycle per row to follow the skew
  reg  [N-1:1] valid_q;
  reg  [N-1:1] first_q;
  reg  [N-1:1] last_q;
  reg  [N-1:1] buf_q;
  wire [N-1:0] row_valid = {valid_q, walk_valid_i};
  wire [N-1:0] row_first = {first_q, walk_pass_first_i};
  wire [N-1:0] row_last = {last_q, walk_pass_last_i};
  wire [N-1:0] row_buf = {buf_q, walk_buf_i};

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= {(N - 1) {1'b0}};
      first_q <= {(N - 1) {1'b0}};
      last_q  <= {(N - 1) {1'b0}};
      buf_q   <= {(N - 1) {1'b0}};
    end else begin
      valid_q <= row_valid[N-2:0];
      first_q <= row_first[N-2:0];
      last_q  <= row_last[N-2:0];
      buf_q   <= row_buf[N-2:0];
    end
  end

  // two sum buffers, picked by the parity of the pass tag, which runs on across layers
  wire [N*ISUM_W-1:0] sums0;
  wire [N*ISUM_W-1:0] sums1;

  genvar row;
  generate
    for (row = 0; row < N; row = row + 1) begin : g_row
      wire [7:0] row_byte = act_arr_data_i[8*row+:8];
      wire [ISUM_W-1:0] row_ext = {{(ISUM_W - 8) {row_byte[7]}}, row_byte};
      reg [ISUM_W-1:0] sum0_q;
      reg [ISUM_W-1:0] sum1_q;

      always @(posedge clk_i) begin
        if (row_valid[row] && !row_buf[row]) begin
          sum0_q <= row_first[row] ? row_ext : sum0_q + row_ext;
        end
        if (row_valid[row] && row_buf[row]) begin
          sum1_q <= row_first[row] ? row_ext : sum1_q + row_ext;
        end
      end

      assign sums0[ISUM_W*row+:ISUM_W] = sum0_q;
      assign sums1[ISUM_W*row+:ISUM_W] = sum1_q;
    end
  endgenerate

  // pass totals for the exit check, from the word before the skew
  reg [COL_W-1:0] col_s1;
  reg valid_s1;
  reg first_s1;
  reg buf_s1;
  reg [ISUM_TOTAL_W-1:0] total0_q;
  reg [ISUM_TOTAL_W-1:0] total1_q;

  integer byte_index;
  reg [COL_W-1:0] col;

  always @(*) begin
    col = {COL_W{1'b0}};
    for (byte_index = 0; byte_index < N; byte_index = byte_index + 1) begin
      col = col + {{(COL_W - 8) {sp_word_i[8*byte_index+7]}}, sp_word_i[8*byte_index+:8]};
    end
  end

  wire [ISUM_TOTAL_W-1:0] col_ext = {{(ISUM_TOTAL_W - COL_W) {col_s1[COL_W-1]}}, col_s1};

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s1 <= 1'b0;
      first_s1 <= 1'b0;
      buf_s1   <= 1'b0;
    end else begin
      valid_s1 <= walk_valid_i;
      first_s1 <= walk_pass_first_i;
      buf_s1   <= walk_buf_i;
    end
  end

  always @(posedge clk_i) begin
    col_s1 <= col;
    if (valid_s1 && !buf_s1) begin
      total0_q <= first_s1 ? col_ext : total0_q + col_ext;
    end
    if (valid_s1 && buf_s1) begin
      total1_q <= first_s1 ? col_ext : total1_q + col_ext;
    end
  end

  // pass metadata, taken with pixel 0
  reg [META_W-1:0] meta0_q;
  reg [META_W-1:0] meta1_q;

  always @(posedge clk_i) begin
    if (walk_valid_i && walk_pass_first_i && !walk_buf_i) begin
      meta0_q <= {walk_slot_i, walk_bank_i, walk_tile_first_i, walk_tile_last_i};
    end
    if (walk_valid_i && walk_pass_first_i && walk_buf_i) begin
      meta1_q <= {walk_slot_i, walk_bank_i, walk_tile_first_i, walk_tile_last_i};
    end
  end

  // a buffer is complete when the last row has taken the last pixel
  reg done_q;
  reg done_buf_q;
  reg [1:0] full_q;
  reg head_q;
  wire head_full = head_q ? full_q[1] : full_q[0];
  // under abort the sums are dropped, which frees the buffer for passes still in flight
  wire release_head = head_full && (rck_act_ready_i || cmd_abort_i);
  wire done_now = row_valid[N-1] && row_last[N-1];

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q     <= 1'b0;
      done_buf_q <= 1'b0;
      full_q     <= 2'b00;
      head_q     <= 1'b0;
    end else begin
      done_q     <= done_now;
      done_buf_q <= row_buf[N-1];
      if (release_head) begin
        head_q <= !head_q;
      end
      full_q[0] <= (full_q[0] && !(release_head && !head_q)) || (done_q && !done_buf_q);
      full_q[1] <= (full_q[1] && !(release_head && head_q)) || (done_q && done_buf_q);
    end
  end

  wire [META_W-1:0] head_meta = head_q ? meta1_q : meta0_q;

  assign act_arr_isum_valid_o = done_q;
  assign act_arr_isum_o       = done_buf_q ? total1_q : total0_q;
  assign act_rck_valid_o      = head_full && !cmd_abort_i;
  assign act_rck_sums_o       = head_q ? sums1 : sums0;
  assign act_rck_slot_o       = head_meta[META_W-1:3];
  assign act_rck_bank_o       = head_meta[2];
  assign act_rck_first_o      = head_meta[1];
  assign act_rck_last_o       = head_meta[0];
  assign isum_free_o          = release_head;

endmodule

module mnt_array #(
    parameter integer N = 32
) (
    input wire clk_i,
    input wire rst_ni,

    input wire       cmd_layer_start_i,
    input wire [6:0] cmd_cfg_passes_i,
    input wire [1:0] cmd_arr_bank_feed_i,

    input wire [                    8*N-1:0] act_arr_data_i,
    input wire                               act_arr_valid_i,
    input wire                               act_arr_pass_first_i,
    input wire                               act_arr_tile_first_i,
    input wire                               act_arr_tile_last_i,
    input wire                               act_arr_bank_i,
    input wire [            $clog2(8*N)-1:0] act_arr_pixel_i,
    input wire [                        1:0] act_arr_tag_i,
    input wire                               act_arr_isum_valid_i,
    input wire [8+$clog2(8*N)+$clog2(N)-1:0] act_arr_isum_i,

    input wire                   wgt_arr_sh_valid_i,
    input wire [  $clog2(N)-1:0] wgt_arr_sh_row_i,
    input wire [        8*N-1:0] wgt_arr_sh_data_i,
    input wire [8+$clog2(N)-1:0] wgt_arr_sh_filt_i,
    input wire [            1:0] wgt_arr_sh_tag_i,

    output wire [N*(16+$clog2(N))-1:0] arr_acc_psum_o,
    output wire [  16+2*$clog2(N)-1:0] arr_acc_csum_o,
    output wire                        arr_acc_valid_o,
    output wire                        arr_acc_pass_first_o,
    output wire                        arr_acc_tile_first_o,
    output wire                        arr_acc_tile_last_o,
    output wire                        arr_acc_bank_o,
    output wire [     $clog2(8*N)-1:0] arr_acc_pixel_o,
    output wire                        arr_acc_end_valid_o,
    output wire                        arr_acc_end_bank_o,

    output wire                   arr_acc_ck_valid_o,
    output wire                   arr_acc_ck_pass_first_o,
    output wire                   arr_acc_ck_tile_first_o,
    output wire                   arr_acc_ck_tile_last_o,
    output wire                   arr_acc_ck_bank_o,
    output wire [$clog2(8*N)-1:0] arr_acc_ck_pixel_o,

    output wire       arr_acc_fault_valid_o,
    output wire       arr_acc_fault_bank_o,
    output wire [3:0] arr_acc_fault_src_o,

    output wire arr_idle_o
);

  // shared sizes and codes, only some are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "mnt_params.vh"
  `include "mnt_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // row r meets the sideband of stage r, its checksum cell that of stage r + N + 1
  localparam integer CK_STAGE = N + 1;
  localparam integer SIDE_DEPTH = ARR_OUT_LAT + N;
  // shadow fan-out: one data copy per group of rows, one write enable per group of columns
  localparam integer FAN_ROWS = 8;
  localparam integer FAN_COLS = 4;
  localparam integer ROW_GROUPS = (N + FAN_ROWS - 1) / FAN_ROWS;
  localparam integer COL_GROUPS = (N + FAN_COLS - 1) / FAN_COLS;
  localparam integer FAN_W = WORD_W + FILT_W + 2;

  genvar s;
  genvar g;
  genvar r;
  genvar k;

  // sideband delay line, stage 0 is the input port
  wire [SIDE_DEPTH:0] side_valid;
  wire [SIDE_DEPTH:0] side_first;
  wire [SIDE_DEPTH:0] side_tile_first;
  wire [SIDE_DEPTH:0] side_tile_last;
  wire [SIDE_DEPTH:0] side_bank;
  wire [(SIDE_DEPTH+1)*PIX_W-1:0] side_pixel;
  wire [(SIDE_DEPTH+1)*2-1:0] side_tag;

  assign side_valid[0] = act_arr_valid_i;
  assign side_first[0] = act_arr_pass_first_i;
  assign side_tile_first[0] = act_arr_tile_first_i;
  assign side_tile_last[0] = act_arr_tile_last_i;
  assign side_bank[0] = act_arr_bank_i;
  assign side_pixel[PIX_W-1:0] = act_arr_pixel_i;
  assign side_tag[1:0] = act_arr_tag_i;

  generate
    for (s = 1; s <= SIDE_DEPTH; s = s + 1) begin : g_side
      reg valid_q;
      reg first_q;
      reg tile_first_q;
      reg tile_last_q;
      reg bank_q;
      reg [PIX_W-1:0] pixel_q;
      reg [1:0] tag_q;

      always @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          valid_q <= 1'b0;
          first_q <= 1'b0;
          tile_first_q <= 1'b0;
          tile_last_q <= 1'b0;
          bank_q <= 1'b0;
          pixel_q <= {PIX_W{1'b0}};
          tag_q <= 2'd0;
        end else begin
          valid_q <= side_valid[s-1];
          first_q <= side_first[s-1];
          tile_first_q <= side_tile_first[s-1];
          tile_last_q <= side_tile_last[s-1];
          bank_q <= side_bank[s-1];
          pixel_q <= side_pixel[(s-1)*PIX_W+:PIX_W];
          tag_q <= side_tag[(s-1)*2+:2];
        end
      end

      assign side_valid[s] = valid_q;
      assign side_first[s] = first_q;
      assign side_tile_first[s] = tile_first_q;
      assign side_tile_last[s] = tile_last_q;
      assign side_bank[s] = bank_q;
      assign side_pixel[s*PIX_W+:PIX_W] = pixel_q;
      assign side_tag[s*2+:2] = tag_q;
    end
  endgenerate

  // shadow rows, port register
  reg [WORD_W-1:0] sh_data_s1;
  reg [FILT_W-1:0] sh_filt_s1;
  reg [1:0] sh_tag_s1;
  wire [N-1:0] sh_rows_s1;
  wire [ROW_GROUPS*FAN_W-1:0] fan_data;

  always @(posedge clk_i) begin
    sh_data_s1 <= wgt_arr_sh_data_i;
    sh_filt_s1 <= wgt_arr_sh_filt_i;
    sh_tag_s1  <= wgt_arr_sh_tag_i;
  end

  // shadow rows, fan-out register per row group
  generate
    for (g = 0; g < ROW_GROUPS; g = g + 1) begin : g_fan
      localparam integer FIRST_ROW = g * FAN_ROWS;
      localparam integer ROWS = (N - FIRST_ROW < FAN_ROWS) ? N - FIRST_ROW : FAN_ROWS;

      reg [FAN_W-1:0] sh_data_s2;

      // the copy loads only for its own rows, which also keeps synthesis from merging the copies
      always @(posedge clk_i) begin
        if (|sh_rows_s1[FIRST_ROW+:ROWS]) begin
          sh_data_s2 <= {sh_tag_s1, sh_filt_s1, sh_data_s1};
        end
      end

      assign fan_data[g*FAN_W+:FAN_W] = sh_data_s2;
    end
  endgenerate

  // cell grid
  generate
    for (r = 0; r < N; r = r + 1) begin : g_row
      localparam integer SUM_W = 16 + $clog2(r + 1);
      localparam integer SUM_IN_W = (r == 0) ? 16 : 16 + $clog2(r);
      localparam integer CK_SUM_W = 8 + FILT_W + $clog2(r + 1);
      localparam integer CK_SUM_IN_W = (r == 0) ? 8 + FILT_W : 8 + FILT_W + $clog2(r);
      localparam integer GROUP = r / FAN_ROWS;
      localparam [LOG_N-1:0] ROW = r;

      reg sh_row_s1;
      reg [COL_GROUPS-1:0] sh_we_s2;
      reg sh_ck_we_s2;

      wire [FAN_W-1:0] row_fan = fan_data[GROUP*FAN_W+:FAN_W];
      wire [8*(N+1)-1:0] act_row;
      wire [N:0] first_row;
      wire [N*SUM_W-1:0] sum_row;
      wire [CK_SUM_W-1:0] ck_sum;
      wire [7:0] ck_act;
      wire [1:0] ck_tag;

      // row write enables, decoded at the port and fanned out per column group
      always @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          sh_row_s1 <= 1'b0;
          sh_we_s2 <= {COL_GROUPS{1'b0}};
          sh_ck_we_s2 <= 1'b0;
        end else begin
          sh_row_s1 <= wgt_arr_sh_valid_i && (wgt_arr_sh_row_i == ROW);
          sh_we_s2 <= {COL_GROUPS{sh_row_s1}};
          sh_ck_we_s2 <= sh_row_s1;
        end
      end

      assign sh_rows_s1[r] = sh_row_s1;
      assign act_row[7:0]  = act_arr_data_i[8*r+:8];
      assign first_row[0]  = side_first[r];

      for (k = 0; k < N; k = k + 1) begin : g_col
        wire [SUM_IN_W-1:0] sum_in;

        if (r == 0) begin : g_top
          assign sum_in = {SUM_IN_W{1'b0}};
        end else begin : g_chain
          assign sum_in = g_row[r-1].sum_row[k*SUM_IN_W+:SUM_IN_W];
        end

        mnt_array_cell #(
            .SUM_IN_W(SUM_IN_W),
            .SUM_W   (SUM_W),
            .TOP     ((r == 0) ? 1 : 0)
        ) u_cell (
            .clk_i   (clk_i),
            .rst_ni  (rst_ni),
            .act_i   (act_row[8*k+:8]),
            .first_i (first_row[k]),
            .sh_we_i (sh_we_s2[k/FAN_COLS]),
            .sh_wgt_i(row_fan[8*k+:8]),
            .sum_i   (sum_in),
            .act_o   (act_row[8*(k+1)+:8]),
            .first_o (first_row[k+1]),
            .sum_o   (sum_row[k*SUM_W+:SUM_W])
        );
      end

      wire [CK_SUM_IN_W-1:0] ck_sum_in;

      if (r == 0) begin : g_ck_top
        assign ck_sum_in = {CK_SUM_IN_W{1'b0}};
      end else begin : g_ck_chain
        assign ck_sum_in = g_row[r-1].ck_sum;
      end

      mnt_array_ck_cell #(
          .FILT_W  (FILT_W),
          .SUM_IN_W(CK_SUM_IN_W),
          .SUM_W   (CK_SUM_W),
          .TOP     ((r == 0) ? 1 : 0)
      ) u_ck (
          .clk_i   (clk_i),
          .rst_ni  (rst_ni),
          .act_i   (act_row[8*N+:8]),
          .first_i (first_row[N]),
          .sh_we_i (sh_ck_we_s2),
          .sh_wgt_i(row_fan[WORD_W+:FILT_W]),
          .sh_tag_i(row_fan[WORD_W+FILT_W+:2]),
          .sum_i   (ck_sum_in),
          .act_o   (ck_act),
          .tag_o   (ck_tag),
          .sum_o   (ck_sum)
      );
    end
  endgenerate

  // outputs of the last row, sideband in lane 0 timing
  wire head_ok;
  wire head_take = side_valid[ARR_OUT_LAT] && head_ok;

  assign arr_acc_psum_o = g_row[N-1].sum_row;
  assign arr_acc_csum_o = g_row[N-1].ck_sum;
  assign arr_acc_valid_o = head_take;
  assign arr_acc_pass_first_o = head_take && side_first[ARR_OUT_LAT];
  assign arr_acc_tile_first_o = side_tile_first[ARR_OUT_LAT];
  assign arr_acc_tile_last_o = side_tile_last[ARR_OUT_LAT];
  assign arr_acc_bank_o = side_bank[ARR_OUT_LAT];
  assign arr_acc_pixel_o = side_pixel[ARR_OUT_LAT*PIX_W+:PIX_W];

  // The checksum lane takes its sideband from the check point, not from the accumulator's lane
  // chain, so a wrong pixel or bank in the data lanes leaves the checksum word where it belongs
  // and the drain re-check fails. The head decision travels in a line of its own, so the checksum
  // lane's valid never passes through the data lanes. Its bank is taken from the pass record while
  // the record is sound, because a bank bit that flips in the line behind the head would send the
  // checksum word into the other bank, whose tile may be draining. Its pass-first comes from the
  // check point's line in the same way, because the lane ends a tile where the next pixel starts
  // a pass, and a pass-first lost behind the head would hide the end of the tile before it.
  reg [N-1:0] head_keep_q;
  wire chk_first;
  wire chk_bank;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_keep_q <= {N{1'b0}};
    end else begin
      head_keep_q <= {head_keep_q[N-2:0], head_ok};
    end
  end

  assign arr_acc_ck_valid_o = side_valid[SIDE_DEPTH] && head_keep_q[N-1];
  assign arr_acc_ck_pass_first_o = chk_first;
  assign arr_acc_ck_tile_first_o = side_tile_first[SIDE_DEPTH];
  assign arr_acc_ck_tile_last_o = side_tile_last[SIDE_DEPTH];
  assign arr_acc_ck_bank_o = chk_bank;
  assign arr_acc_ck_pixel_o = side_pixel[SIDE_DEPTH*PIX_W+:PIX_W];

  // taps behind each row's checksum cell
  wire [WORD_W-1:0] exit_act;
  wire [N-1:0] tap_valid;
  wire [N-1:0] tap_bank;
  wire [2*N-1:0] tap_tag;
  wire [2*N-1:0] cell_tag;

  generate
    for (r = 0; r < N; r = r + 1) begin : g_tap
      assign exit_act[8*r+:8] = g_row[r].ck_act;
      assign cell_tag[2*r+:2] = g_row[r].ck_tag;
      assign tap_valid[r] = side_valid[r+CK_STAGE];
      assign tap_bank[r] = side_bank[r+CK_STAGE];
      assign tap_tag[2*r+:2] = side_tag[(r+CK_STAGE)*2+:2];
    end
  endgenerate

  // checks
  wire [1:0] exit_err;
  wire [1:0] side_err;
  wire [1:0] tag_err;
  wire exit_valid;
  wire exit_first;
  wire exit_next_valid;
  wire exit_next_first;
  wire exit_idle;
  wire side_idle;
  wire [2:0] seq_rec;
  wire [2:0] copy_rec;
  wire [1:0] copy_split;

  // second copy of the pass-sequence check, kept in its own module so that synthesis cannot
  // share its input gates with the first copy
  mnt_array_seq #(
      .N(N)
  ) u_seq (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .layer_start_i  (cmd_layer_start_i),
      .passes_i       (cmd_cfg_passes_i),
      .feed_i         (cmd_arr_bank_feed_i),
      .in_valid_i     (act_arr_valid_i),
      .in_first_i     (act_arr_pass_first_i),
      .in_tile_first_i(act_arr_tile_first_i),
      .in_bank_i      (act_arr_bank_i),
      .side_rec_i     (seq_rec),
      .rec_o          (copy_rec),
      .split_o        (copy_split)
  );

  // the exit total of a pixel leaves the column adder one cycle behind the last row
  mnt_array_side #(
      .N(N)
  ) u_side (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .layer_start_i    (cmd_layer_start_i),
      .passes_i         (cmd_cfg_passes_i),
      .feed_i           (cmd_arr_bank_feed_i),
      .in_valid_i       (act_arr_valid_i),
      .in_first_i       (act_arr_pass_first_i),
      .in_tile_first_i  (act_arr_tile_first_i),
      .in_tile_last_i   (act_arr_tile_last_i),
      .in_bank_i        (act_arr_bank_i),
      .in_tag_i         (act_arr_tag_i),
      .copy_rec_i       (copy_rec),
      .copy_split_i     (copy_split),
      .seq_rec_o        (seq_rec),
      .head_valid_i     (side_valid[ARR_OUT_LAT]),
      .head_first_i     (side_first[ARR_OUT_LAT]),
      .head_tile_first_i(side_tile_first[ARR_OUT_LAT]),
      .head_tile_last_i (side_tile_last[ARR_OUT_LAT]),
      .head_bank_i      (side_bank[ARR_OUT_LAT]),
      .head_ok_o        (head_ok),
      .exit_valid_i     (side_valid[SIDE_DEPTH-1]),
      .exit_first_i     (side_first[SIDE_DEPTH-1]),
      .exit_next_valid_i(side_valid[SIDE_DEPTH-2]),
      .exit_next_first_i(side_first[SIDE_DEPTH-2]),
      .exit_valid_o     (exit_valid),
      .exit_first_o     (exit_first),
      .exit_next_valid_o(exit_next_valid),
      .exit_next_first_o(exit_next_first),
      .chk_valid_i      (side_valid[SIDE_DEPTH]),
      .chk_first_i      (side_first[SIDE_DEPTH]),
      .chk_tile_first_i (side_tile_first[SIDE_DEPTH]),
      .chk_tile_last_i  (side_tile_last[SIDE_DEPTH]),
      .chk_bank_i       (side_bank[SIDE_DEPTH]),
      .chk_pixel_i      (side_pixel[SIDE_DEPTH*PIX_W+:PIX_W]),
      .chk_tag_i        (side_tag[SIDE_DEPTH*2+:2]),
      .chk_next_valid_i (side_valid[SIDE_DEPTH-1]),
      .chk_next_first_i (side_first[SIDE_DEPTH-1]),
      .chk_first_o      (chk_first),
      .chk_bank_o       (chk_bank),
      .end_valid_o      (arr_acc_end_valid_o),
      .end_bank_o       (arr_acc_end_bank_o),
      .idle_o           (side_idle),
      .err_o            (side_err)
  );

  mnt_array_exit #(
      .N(N)
  ) u_exit (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .in_valid_i  (act_arr_valid_i),
      .in_first_i  (act_arr_pass_first_i),
      .in_bank_i   (act_arr_bank_i),
      .act_i       (exit_act),
      .valid_i     (exit_valid),
      .first_i     (exit_first),
      .next_valid_i(exit_next_valid),
      .next_first_i(exit_next_first),
      .bank_i      (chk_bank),
      .isum_valid_i(act_arr_isum_valid_i),
      .isum_i      (act_arr_isum_i),
      .idle_o      (exit_idle),
      .err_o       (exit_err)
  );

  mnt_array_tag #(
      .N(N)
  ) u_tag (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (tap_valid),
      .bank_i    (tap_bank),
      .tag_i     (tap_tag),
      .cell_tag_i(cell_tag),
      .err_o     (tag_err)
  );

  // fault report, one bank per pulse, the other bank waits a cycle
  reg [1:0] pend_exit_q;
  reg [1:0] pend_side_q;
  reg fault_valid_q;
  reg fault_bank_q;
  reg [CHK_SRC_W-1:0] fault_src_q;

  wire [1:0] flag_exit = pend_exit_q | exit_err;
  wire [1:0] flag_side = pend_side_q | side_err | tag_err;
  wire [1:0] flag_bank = flag_exit | flag_side;
  wire pick_bank = flag_bank[1] && (!flag_bank[0] || !fault_bank_q);
  wire [1:0] pick_hot = (|flag_bank) ? {pick_bank, !pick_bank} : 2'b00;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_exit_q   <= 2'b00;
      pend_side_q   <= 2'b00;
      fault_valid_q <= 1'b0;
      fault_bank_q  <= 1'b0;
      fault_src_q   <= {CHK_SRC_W{1'b0}};
    end else begin
      pend_exit_q   <= flag_exit & ~pick_hot;
      pend_side_q   <= flag_side & ~pick_hot;
      fault_valid_q <= |flag_bank;
      if (|flag_bank) begin
        fault_bank_q <= pick_bank;
      end
      fault_src_q <= {CHK_SRC_W{1'b0}};
      fault_src_q[CHK_SRC_EXIT] <= flag_exit[pick_bank];
      fault_src_q[CHK_SRC_SIDEBAND] <= flag_side[pick_bank];
    end
  end

  assign arr_acc_fault_valid_o = fault_valid_q;
  assign arr_acc_fault_bank_o = fault_bank_q;
  assign arr_acc_fault_src_o = fault_src_q;

  // idle once no pixel, pass record or fault report is left in flight
  assign arr_idle_o = !(|side_valid[SIDE_DEPTH:1]) && side_idle && exit_idle &&
      !(|pend_exit_q) && !(|pend_side_q) && !fault_valid_q;

endmodule

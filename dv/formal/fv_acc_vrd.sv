module fv_acc_vrd #(
    parameter int N = 8
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,
    input logic col_valid_i,
    input logic col_last_i,
    input logic col_bank_i,
    input logic [31:0] col_syn_i,
    input logic col_diff_i,
    input logic ref_valid_i,
    input logic ref_bank_i,
    input logic [N*32-1:0] row_syn_next_i,
    input logic row_diff_valid_i,
    input logic row_diff_i,
    input logic arr_fault_valid_i,
    input logic arr_fault_bank_i,
    input logic [3:0] arr_fault_src_i,
    input logic wgt_fault_valid_i,
    input logic wgt_fault_bank_i,
    input logic fix_done_i,
    input logic vrd_ready_i
);

  localparam int PIX_W = $clog2(8 * N);
  localparam int LANE_W = $clog2(N);
  localparam int GROUP = (N >= 8) ? N / 8 : 1;
  localparam int ROUNDS = N / GROUP;
  localparam int ROUND_W = $clog2(ROUNDS);
  localparam int LAST_PIX = 8 * N - 1;
  localparam int LATENCY_MAX = 6;

  localparam logic [2:0] CLEAN = 3'd0;
  localparam logic [2:0] CORRECTED = 3'd1;
  localparam logic [2:0] ROW_CHECK = 3'd2;
  localparam logic [2:0] COL_CHECK = 3'd3;
  localparam logic [2:0] UNCORR = 3'd4;
  localparam logic [2:0] CHECKER = 3'd5;

  logic ref_ready;
  logic row_start;
  logic fix_valid;
  logic fix_bank;
  logic [LANE_W-1:0] fix_lane;
  logic [PIX_W-1:0] fix_pixel;
  logic [31:0] fix_value;
  logic vrd_valid;
  logic vrd_bank;
  logic [2:0] vrd_kind;
  logic [LANE_W-1:0] vrd_lane;
  logic [PIX_W-1:0] vrd_pixel;
  logic [31:0] vrd_syndrome;
  logic vrd_held;
  logic vrd_repair;
  logic busy;

  // the stream inputs the harness shapes
  logic col_first;
  logic [PIX_W-1:0] col_pixel;
  logic col_diff_valid_q;
  logic col_diff_bank_q;
  logic read_q;
  logic [ROUND_W-1:0] round_q;
  logic row_last;
  logic [GROUP*32-1:0] row_group;
  logic [N*32-1:0] row_syn_q;

  mnt_acc_vrd #(
      .N(N),
      .PIX_W(PIX_W)
  ) dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .clear_i          (clear_i),
      .col_valid_i      (col_valid_i),
      .col_first_i      (col_first),
      .col_last_i       (col_last_i),
      .col_bank_i       (col_bank_i),
      .col_pixel_i      (col_pixel),
      .col_syn_i        (col_syn_i),
      .col_diff_valid_i (col_diff_valid_q),
      .col_diff_bank_i  (col_diff_bank_q),
      .col_diff_i       (col_diff_i),
      .ref_valid_i      (ref_valid_i),
      .ref_bank_i       (ref_bank_i),
      .ref_ready_o      (ref_ready),
      .row_start_o      (row_start),
      .row_valid_i      (read_q),
      .row_last_i       (row_last),
      .row_syn_i        (row_group),
      .row_diff_valid_i (row_diff_valid_i),
      .row_diff_i       (row_diff_i),
      .arr_fault_valid_i(arr_fault_valid_i),
      .arr_fault_bank_i (arr_fault_bank_i),
      .arr_fault_src_i  (arr_fault_src_i),
      .wgt_fault_valid_i(wgt_fault_valid_i),
      .wgt_fault_bank_i (wgt_fault_bank_i),
      .fix_valid_o      (fix_valid),
      .fix_bank_o       (fix_bank),
      .fix_lane_o       (fix_lane),
      .fix_pixel_o      (fix_pixel),
      .fix_value_o      (fix_value),
      .fix_done_i       (fix_done_i),
      .vrd_valid_o      (vrd_valid),
      .vrd_ready_i      (vrd_ready_i),
      .vrd_bank_o       (vrd_bank),
      .vrd_kind_o       (vrd_kind),
      .vrd_lane_o       (vrd_lane),
      .vrd_pixel_o      (vrd_pixel),
      .vrd_syndrome_o   (vrd_syndrome),
      .vrd_held_o       (vrd_held),
      .vrd_repair_o     (vrd_repair),
      .busy_o           (busy)
  );

  // reset in the first cycle only
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) init_q <= 1'b0;
  always_comb assume (rst_ni == !init_q);

  wire ref_take = ref_valid_i && ref_ready;
  wire vrd_take = vrd_valid && vrd_ready_i;

  // column streams per bank: pixels in order from 0, closed from the last pixel to the verdict
  logic [1:0] stream_q;
  logic [1:0] closed_q;
  logic [PIX_W-1:0] next_pixel_q[2];
  assign col_first = !stream_q[col_bank_i];
  assign col_pixel = col_first ? '0 : next_pixel_q[col_bank_i];

  // reference syndromes of each bank's tile
  logic [1:0] col_count_q[2];
  logic [PIX_W-1:0] col_low_q[2];
  logic [31:0] col_value_q[2];
  logic [1:0] col_differ_q;
  logic [3:0] flags_q[2];

  // the tile under evaluation
  logic eval_q;
  logic eval_bank_q;
  logic row_diff_seen_q;
  logic row_differ_q;
  logic fix_seen_q;
  logic [2:0] wait_q;

  wire [1:0] take_bank = {vrd_take && vrd_bank, vrd_take && !vrd_bank};
  wire [3:0] wgt_flags = 4'b0010;
  logic [3:0] flag_set[2];
  always_comb begin
    for (int b = 0; b < 2; b++) begin
      flag_set[b] = ((arr_fault_valid_i && arr_fault_bank_i == b) ? arr_fault_src_i : 4'd0) |
          ((wgt_fault_valid_i && wgt_fault_bank_i == b) ? wgt_flags : 4'd0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_q <= '0;
      closed_q <= '0;
      col_differ_q <= '0;
      col_diff_valid_q <= 1'b0;
      col_diff_bank_q <= 1'b0;
      eval_q <= 1'b0;
      eval_bank_q <= 1'b0;
      row_diff_seen_q <= 1'b0;
      row_differ_q <= 1'b0;
      fix_seen_q <= 1'b0;
      read_q <= 1'b0;
      round_q <= '0;
      wait_q <= '0;
      for (int b = 0; b < 2; b++) begin
        next_pixel_q[b] <= '0;
        col_count_q[b] <= '0;
        col_low_q[b] <= '0;
        col_value_q[b] <= '0;
        flags_q[b] <= '0;
      end
    end else begin
      col_diff_valid_q <= col_valid_i;
      col_diff_bank_q <= col_bank_i;
      if (clear_i) begin
        stream_q <= '0;
        closed_q <= '0;
        col_differ_q <= '0;
        eval_q <= 1'b0;
        row_diff_seen_q <= 1'b0;
        fix_seen_q <= 1'b0;
        read_q <= 1'b0;
        round_q <= '0;
        wait_q <= '0;
        for (int b = 0; b < 2; b++) begin
          col_count_q[b] <= '0;
          flags_q[b] <= '0;
        end
      end else begin
        for (int b = 0; b < 2; b++) begin
          if (take_bank[b]) begin
            closed_q[b] <= 1'b0;
            col_count_q[b] <= '0;
            col_low_q[b] <= '0;
            col_value_q[b] <= '0;
            col_differ_q[b] <= 1'b0;
          end
          if (col_valid_i && col_bank_i == b) begin
            stream_q[b] <= !col_last_i;
            closed_q[b] <= col_last_i;
            next_pixel_q[b] <= col_pixel + 1'b1;
            if (col_syn_i != 0) begin
              if (col_first || col_count_q[b] == 0) begin
                col_count_q[b] <= 2'd1;
                col_low_q[b] <= col_pixel;
                col_value_q[b] <= col_syn_i;
              end else begin
                col_count_q[b] <= 2'd2;
              end
            end else if (col_first) begin
              col_count_q[b] <= 2'd0;
              col_low_q[b] <= '0;
              col_value_q[b] <= '0;
            end
          end
          if (col_diff_valid_q && col_diff_bank_q == b && col_diff_i) col_differ_q[b] <= 1'b1;
          flags_q[b] <= take_bank[b] ? 4'd0 : (flags_q[b] | flag_set[b]);
        end
        if (row_start) begin
          eval_q <= 1'b1;
          eval_bank_q <= ref_bank_i;
          row_diff_seen_q <= 1'b0;
          row_differ_q <= 1'b0;
          fix_seen_q <= 1'b0;
          read_q <= 1'b1;
          round_q <= '0;
        end else begin
          if (vrd_take) eval_q <= 1'b0;
          if (read_q) begin
            read_q <= !row_last;
            round_q <= round_q + 1'b1;
          end
        end
        if (row_diff_valid_i) begin
          row_diff_seen_q <= 1'b1;
          row_differ_q <= row_diff_i;
        end
        if (fix_valid && fix_done_i) fix_seen_q <= 1'b1;
        if (eval_q && !read_q && row_diff_seen_q && !vrd_held && !fix_valid) wait_q <= wait_q + 1'b1;
        else wait_q <= '0;
      end
    end
  end

  // row syndromes of the tile, one group of lanes a cycle from the cycle after the start
  assign row_last = read_q && round_q == ROUND_W'(ROUNDS - 1);
  assign row_group = row_syn_q[round_q*GROUP*32+:GROUP*32];
  always_ff @(posedge clk_i) begin
    if (init_q || row_start) row_syn_q <= row_syn_next_i;
  end

  // input rules
  always_comb begin
    if (col_valid_i) begin
      assume (!closed_q[col_bank_i] && !(eval_q && eval_bank_q == col_bank_i));
      if (col_pixel == PIX_W'(LAST_PIX)) assume (col_last_i);
    end
    if (ref_valid_i) assume (!(eval_q && eval_bank_q == ref_bank_i) || read_q);
    if (row_diff_valid_i) assume (eval_q && !row_diff_seen_q && !row_start);
    // checker faults may come in any cycle
    if (arr_fault_valid_i) assume (arr_fault_src_i[1:0] == 2'b00 && arr_fault_src_i != 4'd0);
    if (fix_done_i) assume (fix_valid);
  end

  // reference held reference, valid until taken
  logic ref_valid_q;
  logic ref_bank_q;
  logic ref_hs_q;
  logic clear_q;
  always_ff @(posedge clk_i) begin
    ref_valid_q <= ref_valid_i;
    ref_bank_q <= ref_bank_i;
    ref_hs_q <= ref_take;
    clear_q <= clear_i;
  end
  always_comb begin
    if (!init_q && !clear_q && ref_valid_q && !ref_hs_q) assume (ref_valid_i && ref_bank_i == ref_bank_q);
  end

  // verdict rules of the interface specification, over the lanes below a limit
  function automatic logic [LANE_W+33:0] row_scan(logic [N*32-1:0] rows, int limit);
    logic [1:0] count;
    logic [LANE_W-1:0] low;
    logic [31:0] value;
    count = 2'd0;
    low = '0;
    value = '0;
    for (int lane = N - 1; lane >= 0; lane--) begin
      if (lane < limit && rows[lane*32+:32] != 0) begin
        low = LANE_W'(lane);
        value = rows[lane*32+:32];
      end
    end
    for (int lane = 0; lane < N; lane++) begin
      if (lane < limit && rows[lane*32+:32] != 0) count = (count == 0) ? 2'd1 : 2'd2;
    end
    return {count, low, value};
  endfunction

  logic [1:0] row_count;
  logic [LANE_W-1:0] row_low;
  logic [31:0] row_value;
  logic [1:0] part_count;
  logic [LANE_W-1:0] part_low;
  logic [31:0] part_value;
  assign {row_count, row_low, row_value} = row_scan(row_syn_q, N);
  assign {part_count, part_low, part_value} = row_scan(row_syn_q, read_q ? int'(round_q) * GROUP : N);

  wire [1:0] col_count = col_count_q[eval_bank_q];
  wire [PIX_W-1:0] col_low = col_low_q[eval_bank_q];
  wire [31:0] col_value = col_value_q[eval_bank_q];
  wire copies = col_differ_q[eval_bank_q] || row_differ_q;

  // the verdict as decided on the syndromes alone, and as presented with every flag up to the take
  logic [2:0] data_kind;
  logic [LANE_W-1:0] data_lane;
  logic [PIX_W-1:0] data_pixel;
  logic [31:0] data_syndrome;
  always_comb begin
    if (copies) begin
      data_kind = CHECKER;
      data_lane = '0;
      data_pixel = '0;
      data_syndrome = 32'd1;
    end else if (row_count == 0 && col_count == 0) begin
      data_kind = CLEAN;
      data_lane = '0;
      data_pixel = '0;
      data_syndrome = '0;
    end else if (row_count == 1 && col_count == 1 && row_value == col_value) begin
      data_kind = CORRECTED;
      data_lane = row_low;
      data_pixel = col_low;
      data_syndrome = col_value;
    end else if (row_count == 1 && col_count == 0) begin
      data_kind = ROW_CHECK;
      data_lane = row_low;
      data_pixel = '0;
      data_syndrome = row_value;
    end else if (row_count == 0 && col_count == 1) begin
      data_kind = COL_CHECK;
      data_lane = '0;
      data_pixel = col_low;
      data_syndrome = col_value;
    end else begin
      data_kind = UNCORR;
      data_lane = row_low;
      data_pixel = col_low;
      data_syndrome = (col_count != 0) ? col_value : row_value;
    end
  end

  wire [3:0] sources = flags_q[eval_bank_q] | flag_set[eval_bank_q] | {3'b000, copies};
  wire [2:0] exp_kind = (sources != 0) ? CHECKER : data_kind;
  wire [LANE_W-1:0] exp_lane = (sources != 0) ? '0 : data_lane;
  wire [PIX_W-1:0] exp_pixel = (sources != 0) ? '0 : data_pixel;
  wire [31:0] exp_syndrome = (sources != 0) ? 32'(sources) : data_syndrome;

  always_comb begin
    if (!init_q) begin
      // the verdict of the tile under evaluation, by the rules, goes out only when taken
      if (vrd_valid) begin
        verdict_tile: assert (eval_q && row_diff_seen_q && !read_q && vrd_bank == eval_bank_q &&
                              vrd_held && vrd_ready_i);
        verdict_kind: assert (vrd_kind == exp_kind);
        verdict_fields: assert (vrd_lane == exp_lane && vrd_pixel == exp_pixel &&
                                vrd_syndrome == exp_syndrome);
        verdict_fixed: assert (vrd_kind != CORRECTED || fix_seen_q);
      end

      // a single error is corrected in place before the verdict
      if (fix_valid) begin
        fix_request: assert (eval_q && data_kind == CORRECTED && fix_bank == eval_bank_q &&
                             fix_lane == data_lane && fix_pixel == data_pixel &&
                             fix_value == data_syndrome && !fix_seen_q);
      end

      // one reference at a time, held until the last group is read, and the verdict follows the
      // row compare within LATENCY_MAX cycles
      ref_single: assert (!(row_start && eval_q) && (!ref_ready || row_last));
      verdict_soon: assert (wait_q <= LATENCY_MAX);
    end
  end

`ifndef NO_HELPERS
  // induction helpers relating the reference state to the unit's own
  always_comb begin
    if (!init_q) begin
      helper_eval: assert (dut.eval_busy_q == eval_q && (!eval_q || dut.eval_bank_q == eval_bank_q));
      helper_read: assert (dut.read_q == read_q && (!read_q || (eval_q && dut.scan_round_q == round_q)));
      helper_row: assert (!(read_q || dut.row_done_q) || (dut.row_count_q == part_count &&
                          dut.row_lane_q == part_low && dut.row_value_q == part_value));
      helper_row_done: assert (!dut.row_done_q || (eval_q && !read_q && !vrd_held && !fix_valid));
      helper_row_seen: assert (!dut.row_diff_seen_q || (row_diff_seen_q && dut.row_diff_q == row_differ_q));
      helper_alive: assert (!eval_q || (closed_q[eval_bank_q] && (read_q || dut.row_done_q || vrd_held ||
                            fix_valid)));
      helper_fix: assert (!fix_seen_q || !eval_q || (vrd_held && !fix_valid && dut.vrd_kind_q == CORRECTED));
      helper_fixed: assert (!(vrd_held && dut.vrd_kind_q == CORRECTED) || fix_seen_q);
      helper_fix_kind: assert (!fix_valid || (dut.vrd_kind_q == CORRECTED && !vrd_held));
      helper_results: assert (!(vrd_held || fix_valid) || (!dut.row_done_q && !read_q && eval_q &&
                              row_diff_seen_q && dut.vrd_bank_q == eval_bank_q && dut.copies_q == copies &&
                              (dut.vrd_kind_q == CHECKER ? (flags_q[eval_bank_q] != 0 || copies) :
                              (dut.vrd_kind_q == data_kind && dut.vrd_lane_q == data_lane &&
                              dut.vrd_pixel_q == data_pixel && dut.vrd_syndrome_q == data_syndrome))));
      helper_seen: assert (!(eval_q && !vrd_held && !fix_valid) || dut.row_diff_seen_q == row_diff_seen_q);
      helper_wait: assert (wait_q <= 3'd1);
      helper_idle: assert (eval_q || !(vrd_held || fix_valid || dut.row_done_q || read_q));
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_helper
    always_comb begin
      if (!init_q) begin
        helper_col: assert (dut.col_count_q[b] == col_count_q[b] && dut.col_done_q[b] == closed_q[b] &&
                            dut.col_diff_q[b] == col_differ_q[b] && dut.flag_q[b] == flags_q[b]);
        helper_col_low: assert (!(stream_q[b] || closed_q[b]) ||
                                (dut.col_pixel_q[b] == col_low_q[b] && dut.col_value_q[b] == col_value_q[b]));
        helper_stream: assert (!(stream_q[b] && closed_q[b]));
        helper_closed: assert (!(eval_q && eval_bank_q == b) || closed_q[b]);
      end
    end
  end
`endif

endmodule

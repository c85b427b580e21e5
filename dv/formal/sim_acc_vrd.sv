module sim_acc_vrd;

  `include "mnt_regs.vh"

  localparam int N = 8;
  localparam int TILES = 3000;
  localparam int PIX = 8 * N;
  localparam int PIX_W = $clog2(PIX);
  localparam int LANE_W = $clog2(N);
  localparam int LATENCY_MAX = 6;
  localparam int PROPS = 8;
  localparam int RULE_LANES = N;
  localparam int RULE_PIXELS = PIX;

  `include "acc_verdict_rule.svh"


  typedef struct {
    int pixels;
    logic [31:0] col[PIX];
    logic [31:0] row[N];
    logic col_differ;
    logic row_differ;
    logic [3:0] flags;
  } tile_t;

  typedef struct {
    logic [2:0] kind;
    logic [LANE_W-1:0] lane;
    logic [PIX_W-1:0] pixel;
    logic [31:0] syndrome;
  } verdict_t;

  int fails[PROPS];
  int hits[PROPS];
  string names[PROPS] = '{"verdict_kind", "verdict_fields", "verdict_bank", "fix_request",
                          "verdict_fixed", "ref_single", "verdict_soon", "verdict_take"};

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  logic col_valid = 1'b0;
  logic col_first = 1'b0;
  logic col_last = 1'b0;
  logic col_bank = 1'b0;
  logic [PIX_W-1:0] col_pixel = '0;
  logic [31:0] col_syn = '0;
  logic col_diff_valid = 1'b0;
  logic col_diff_bank = 1'b0;
  logic col_diff = 1'b0;
  logic ref_valid = 1'b0;
  logic ref_bank = 1'b0;
  logic ref_ready;
  logic row_start;
  logic row_valid = 1'b0;
  logic row_last = 1'b0;
  logic [31:0] row_syn = '0;
  logic row_diff_valid = 1'b0;
  logic row_diff = 1'b0;
  logic arr_fault_valid = 1'b0;
  logic arr_fault_bank = 1'b0;
  logic [3:0] arr_fault_src = '0;
  logic wgt_fault_valid = 1'b0;
  logic wgt_fault_bank = 1'b0;
  logic fix_valid;
  logic fix_bank;
  logic [LANE_W-1:0] fix_lane;
  logic [PIX_W-1:0] fix_pixel;
  logic [31:0] fix_value;
  logic fix_done = 1'b0;
  logic vrd_valid;
  logic vrd_ready = 1'b0;
  logic vrd_bank;
  logic [2:0] vrd_kind;
  logic [LANE_W-1:0] vrd_lane;
  logic [PIX_W-1:0] vrd_pixel;
  logic [31:0] vrd_syndrome;
  logic vrd_held;
  logic vrd_repair;
  logic busy;

  mnt_acc_vrd #(
      .N(N),
      .PIX_W(PIX_W)
  ) dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .clear_i          (1'b0),
      .col_valid_i      (col_valid),
      .col_first_i      (col_first),
      .col_last_i       (col_last),
      .col_bank_i       (col_bank),
      .col_pixel_i      (col_pixel),
      .col_syn_i        (col_syn),
      .col_diff_valid_i (col_diff_valid),
      .col_diff_bank_i  (col_diff_bank),
      .col_diff_i       (col_diff),
      .ref_valid_i      (ref_valid),
      .ref_bank_i       (ref_bank),
      .ref_ready_o      (ref_ready),
      .row_start_o      (row_start),
      .row_valid_i      (row_valid),
      .row_last_i       (row_last),
      .row_syn_i        (row_syn),
      .row_diff_valid_i (row_diff_valid),
      .row_diff_i       (row_diff),
      .arr_fault_valid_i(arr_fault_valid),
      .arr_fault_bank_i (arr_fault_bank),
      .arr_fault_src_i  (arr_fault_src),
      .wgt_fault_valid_i(wgt_fault_valid),
      .wgt_fault_bank_i (wgt_fault_bank),
      .fix_valid_o      (fix_valid),
      .fix_bank_o       (fix_bank),
      .fix_lane_o       (fix_lane),
      .fix_pixel_o      (fix_pixel),
      .fix_value_o      (fix_value),
      .fix_done_i       (fix_done),
      .vrd_valid_o      (vrd_valid),
      .vrd_ready_i      (vrd_ready),
      .vrd_bank_o       (vrd_bank),
      .vrd_kind_o       (vrd_kind),
      .vrd_lane_o       (vrd_lane),
      .vrd_pixel_o      (vrd_pixel),
      .vrd_syndrome_o   (vrd_syndrome),
      .vrd_held_o       (vrd_held),
      .vrd_repair_o     (vrd_repair),
      .busy_o           (busy)
  );

  function automatic verdict_t rule(tile_t tile);
    rule_verdict_t result;
    logic [3:0] sources = tile.flags | {3'b000, tile.col_differ || tile.row_differ};
    result = verdict_rule(tile.row, tile.col, tile.pixels, sources);
    return '{kind: result.kind, lane: LANE_W'(result.lane), pixel: PIX_W'(result.pixel),
             syndrome: result.syndrome};
  endfunction

  // syndrome patterns: clean, one error seen both ways, one way only, several, checker faults
  function automatic logic [31:0] error_value();
    case ($urandom_range(3))
      0: return 32'd1 << $urandom_range(31);
      1: return -(32'd1 << $urandom_range(31));
      default: return $urandom | 32'd1;
    endcase
  endfunction

  function automatic tile_t make_tile();
    tile_t tile;
    logic [31:0] value = error_value();
    int lane = $urandom_range(N - 1);
    tile.pixels = ($urandom_range(3) == 0) ? $urandom_range(1, PIX) : PIX;
    for (int pixel = 0; pixel < PIX; pixel++) tile.col[pixel] = '0;
    for (int row = 0; row < N; row++) tile.row[row] = '0;
    tile.col_differ = 1'b0;
    tile.row_differ = 1'b0;
    tile.flags = '0;
    case ($urandom_range(9))
      0, 1: ;
      2, 3: begin
        tile.row[lane] = value;
        tile.col[$urandom_range(tile.pixels - 1)] = value;
      end
      4: tile.row[lane] = value;
      5: tile.col[$urandom_range(tile.pixels - 1)] = value;
      6: begin
        tile.row[lane] = value;
        tile.col[$urandom_range(tile.pixels - 1)] = value + 32'd1;
      end
      7: begin
        repeat ($urandom_range(1, 4)) tile.row[$urandom_range(N - 1)] = error_value();
        repeat ($urandom_range(0, 4)) tile.col[$urandom_range(tile.pixels - 1)] = error_value();
      end
      default: begin
        tile.row[lane] = value;
        tile.col[$urandom_range(tile.pixels - 1)] = value;
        tile.col_differ = $urandom_range(3) == 0;
        tile.row_differ = $urandom_range(3) == 0;
        tile.flags = 4'($urandom_range(15)) & 4'b1110;
      end
    endcase
    return tile;
  endfunction

  // tiles in order, banks alternate, a bank is streamed again only after its verdict is taken
  tile_t tiles[TILES];
  verdict_t expected[TILES];
  int streamed = 0;
  int referenced = 0;
  int taken = 0;
  int evaluating = -1;

  wire vrd_take = vrd_valid && vrd_ready;
  always_ff @(posedge clk) begin
    if (vrd_take) taken <= taken + 1;
  end

  task automatic stream_tiles();
    for (int index = 0; index < TILES; index++) begin
      tiles[index] = make_tile();
      expected[index] = rule(tiles[index]);
      while (index >= taken + 2) @(posedge clk);
      for (int pixel = 0; pixel < tiles[index].pixels; pixel++) begin
        col_valid <= 1'b1;
        col_first <= pixel == 0;
        col_last <= pixel == tiles[index].pixels - 1;
        col_bank <= 1'(index);
        col_pixel <= PIX_W'(pixel);
        col_syn <= tiles[index].col[pixel];
        col_diff_valid <= pixel != 0;
        col_diff_bank <= 1'(index);
        col_diff <= tiles[index].col_differ && pixel == 1;
        arr_fault_valid <= tiles[index].flags[3:2] != 0 && pixel == 0;
        arr_fault_bank <= 1'(index);
        arr_fault_src <= {tiles[index].flags[3:2], 2'b00};
        wgt_fault_valid <= tiles[index].flags[1] && pixel == 0;
        wgt_fault_bank <= 1'(index);
        @(posedge clk);
        col_valid <= 1'b0;
        arr_fault_valid <= 1'b0;
        wgt_fault_valid <= 1'b0;
        col_diff_valid <= 1'b0;
        if ($urandom_range(7) == 0) repeat ($urandom_range(1, 3)) @(posedge clk);
      end
      col_diff_valid <= 1'b1;
      col_diff_bank <= 1'(index);
      col_diff <= tiles[index].col_differ && tiles[index].pixels == 1;
      @(posedge clk);
      col_diff_valid <= 1'b0;
      col_diff <= 1'b0;
      streamed = index + 1;
    end
  endtask

  // row reference of each tile once its column stream has begun, then the row syndromes one lane
  // a cycle and the row copy compare, with the timing of the syndrome unit
  task automatic reference_tiles();
    for (int index = 0; index < TILES; index++) begin
      while (streamed < index || (streamed == index && !col_valid)) @(posedge clk);
      repeat ($urandom_range(0, 3)) @(posedge clk);
      ref_valid <= 1'b1;
      ref_bank <= 1'(index);
      do @(posedge clk); while (!$sampled(row_start));
      evaluating = index;
      @(posedge clk);
      for (int lane = 0; lane < N; lane++) begin
        row_valid <= 1'b1;
        row_last <= lane == N - 1;
        row_syn <= tiles[index].row[lane];
        @(posedge clk);
      end
      row_valid <= 1'b0;
      row_last <= 1'b0;
      ref_valid <= 1'b0;
      row_diff_valid <= 1'b1;
      row_diff <= tiles[index].row_differ;
      @(posedge clk);
      row_diff_valid <= 1'b0;
      row_diff <= 1'b0;
      while (taken <= index) @(posedge clk);
    end
  endtask

  // correction done and verdict taken after random delays
  always_ff @(posedge clk) begin
    fix_done <= fix_valid && !fix_done && $urandom_range(3) == 0;
    vrd_ready <= $urandom_range(2) == 0;
  end

  // a unit that stops giving verdicts ends the run instead of hanging it
  localparam int CYCLE_LIMIT = TILES * 300;
  int cycles = 0;
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles == CYCLE_LIMIT) begin
      $display("no progress: %0d of %0d verdicts taken after %0d cycles", taken, TILES, cycles);
      fails[6]++;
      report();
    end
  end

  initial begin
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    fork
      stream_tiles();
      reference_tiles();
    join
    repeat (10) @(posedge clk);
    report();
  end

  // expectation of the tile under evaluation, as plain signals
  verdict_t want;
  logic want_bank;
  logic fix_seen;
  int since_row;
  always @(posedge clk) begin
    #1;
    if (evaluating >= 0) begin
      want <= expected[evaluating];
      want_bank <= 1'(evaluating);
    end
  end
  always_ff @(posedge clk) begin
    if (row_start) fix_seen <= 1'b0;
    else if (fix_valid && fix_done) fix_seen <= 1'b1;
    since_row <= (row_valid && row_last) ? 0 : since_row + 1;
  end


  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  verdict_kind: assert property (vrd_valid |-> vrd_kind == want.kind) else fails[0]++;
  verdict_fields: assert property (vrd_valid |-> vrd_lane == want.lane && vrd_pixel == want.pixel &&
                                   vrd_syndrome == want.syndrome) else fails[1]++;
  verdict_bank: assert property (vrd_valid |-> vrd_bank == want_bank) else fails[2]++;
  fix_request: assert property (fix_valid |-> want.kind == VRD_CORRECTED && fix_bank == want_bank &&
                                fix_lane == want.lane && fix_pixel == want.pixel &&
                                fix_value == want.syndrome) else fails[3]++;
  verdict_fixed: assert property ($rose(vrd_held) && vrd_kind == VRD_CORRECTED |-> $past(fix_valid && fix_done))
    else fails[4]++;
  ref_single: assert property (row_start |-> !busy && !ref_ready) else fails[5]++;
  verdict_soon: assert property (row_valid && row_last |-> ##[1:LATENCY_MAX] (vrd_held || fix_valid))
    else fails[6]++;
  verdict_take: assert property (vrd_valid |-> vrd_ready && vrd_held) else fails[7]++;

  cover property (vrd_valid && vrd_kind == VRD_UNCORR) hits[0]++;
  cover property (vrd_valid && vrd_kind == VRD_COL_CHECK) hits[1]++;
  cover property (vrd_valid && vrd_bank) hits[2]++;
  cover property (fix_valid) hits[3]++;
  cover property ($rose(vrd_held) && vrd_kind == VRD_CORRECTED) hits[4]++;
  cover property (row_start) hits[5]++;
  cover property (row_valid && row_last) hits[6]++;
  cover property (vrd_valid) hits[7]++;

  task automatic report();
    int passed = 0;
    int failed = 0;
    if (taken != TILES) begin
      $display("only %0d of %0d verdicts taken", taken, TILES);
      fails[6]++;
    end
    for (int prop = 0; prop < PROPS; prop++) begin
      if (fails[prop] == 0 && hits[prop] != 0) begin
        passed++;
      end else begin
        failed++;
        $display("%s: %0d failures, %0d cycles exercised", names[prop], fails[prop], hits[prop]);
      end
    end
    $display("formal-sim acc_vrd: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "formal-sim acc_vrd failed");
    $finish;
  endtask

endmodule

module tb_mnt_acc_verdict;

  `include "mnt_regs.vh"

  localparam int LANES = 4;
  localparam int PIXELS = 4;
  localparam int RULE_LANES = LANES;
  localparam int RULE_PIXELS = PIXELS;

  `include "acc_verdict_rule.svh"

  localparam int PIX_W = 2;
  localparam int LANE_W = 2;
  localparam int TIMEOUT = 200;

  // nonzero syndromes are drawn from these, sign bit and wrap-around included
  localparam int VALUES = 9;
  localparam bit [31:0] VALUE_SET[VALUES] = '{
      32'h0000_0001,
      32'h0000_0002,
      32'h0001_0000,
      32'h7fff_ffff,
      32'h8000_0000,
      32'h8000_0001,
      32'hffff_fffe,
      32'hffff_ffff,
      32'h1234_5678
  };

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic clear = 1'b0;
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
  wire ref_ready;
  wire row_start;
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
  wire fix_valid;
  wire fix_bank;
  wire [LANE_W-1:0] fix_lane;
  wire [PIX_W-1:0] fix_pixel;
  wire [31:0] fix_value;
  logic fix_done = 1'b0;
  wire vrd_valid;
  logic vrd_ready = 1'b0;
  wire vrd_bank;
  wire [2:0] vrd_kind;
  wire [LANE_W-1:0] vrd_lane;
  wire [PIX_W-1:0] vrd_pixel;
  wire [31:0] vrd_syndrome;
  wire vrd_held;
  wire vrd_repair;
  wire busy;

  mnt_acc_vrd #(
      .N    (LANES),
      .PIX_W(PIX_W)
  ) dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .clear_i          (clear),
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

  // one tile as the verdict logic sees it
  typedef struct {
    int bank;
    int pixels;
    logic [31:0] rows[LANES];
    logic [31:0] cols[PIXELS];
    int col_diff_pixel;
    bit row_diff;
    bit [3:0] arr_src;
    bit wgt_flag;
    int flag_cycle;
    int late_wait;
  } tile_t;

  typedef struct {
    int kind;
    int lane;
    int pixel;
    bit [31:0] syndrome;
  } verdict_t;

  int passed = 0;
  int failed = 0;
  int case_errors = 0;
  int kind_seen[8];

  function automatic void fail(string text);
    case_errors++;
    $error("%s", text);
  endfunction

  function automatic verdict_t model(tile_t tile);
    rule_verdict_t rule;
    bit [3:0] sources = tile.arr_src;
    if (tile.wgt_flag) sources[CHK_SRC_WEIGHT] = 1'b1;
    if (tile.col_diff_pixel >= 0 || tile.row_diff) sources[CHK_SRC_COPIES] = 1'b1;
    rule = verdict_rule(tile.rows, tile.cols, tile.pixels, sources);
    return '{kind: int'(rule.kind), lane: rule.lane, pixel: rule.pixel, syndrome: rule.syndrome};
  endfunction

  function automatic bit [31:0] pick();
    return VALUE_SET[$urandom_range(0, VALUES-1)];
  endfunction

  // build a tile from a zero pattern and a way of choosing the nonzero values
  function automatic tile_t make_tile(int bank, int pixels, int row_mask, int col_mask, int scheme);
    tile_t tile;
    bit [31:0] shared;
    tile.bank = bank;
    tile.pixels = pixels;
    tile.col_diff_pixel = -1;
    tile.row_diff = 1'b0;
    tile.arr_src = '0;
    tile.wgt_flag = 1'b0;
    tile.flag_cycle = 0;
    tile.late_wait = -1;
    shared = (scheme < VALUES) ? VALUE_SET[scheme] : pick();
    for (int lane = 0; lane < LANES; lane++) begin
      bit [31:0] value;
      case (scheme - VALUES)
        0: value = pick();
        1: value = $urandom() | 32'h1;
        default: value = shared;
      endcase
      tile.rows[lane] = row_mask[lane] ? value : 32'h0;
    end
    for (int pixel = 0; pixel < PIXELS; pixel++) begin
      bit [31:0] value;
      case (scheme - VALUES)
        0: value = pick();
        1: value = $urandom() | 32'h1;
        2: value = shared ^ 32'h8000_0000;
        3: value = -shared;
        4: value = shared + 32'h1;
        default: value = shared;
      endcase
      if (value == 0) value = 32'h8000_0000;
      tile.cols[pixel] = (col_mask[pixel] && pixel < pixels) ? value : 32'h0;
    end
    return tile;
  endfunction

  // drive one cycle
  task automatic step();
    @(negedge clk);
    col_valid = 1'b0;
    col_first = 1'b0;
    col_last = 1'b0;
    col_diff_valid = 1'b0;
    col_diff = 1'b0;
    row_valid = 1'b0;
    row_last = 1'b0;
    row_diff_valid = 1'b0;
    arr_fault_valid = 1'b0;
    wgt_fault_valid = 1'b0;
    fix_done = 1'b0;
  endtask

  task automatic drive_flags(tile_t tile, int cycle, bit late = 1'b0);
    if (late || (cycle == tile.flag_cycle && tile.late_wait < 0)) begin
      if (tile.arr_src != 0) begin
        arr_fault_valid = 1'b1;
        arr_fault_bank  = tile.bank[0];
        arr_fault_src   = tile.arr_src;
      end
      if (tile.wgt_flag) begin
        wgt_fault_valid = 1'b1;
        wgt_fault_bank  = tile.bank[0];
      end
    end
  endtask

  // column syndromes leave in pixel order, the copy compare follows a cycle later
  task automatic stream_columns(tile_t tile);
    int cycle = 0;
    for (int pixel = 0; pixel <= tile.pixels; pixel++) begin
      step();
      if (pixel < tile.pixels) begin
        col_valid = 1'b1;
        col_first = (pixel == 0);
        col_last  = (pixel == tile.pixels - 1);
        col_bank  = tile.bank[0];
        col_pixel = PIX_W'(pixel);
        col_syn   = tile.cols[pixel];
      end
      if (pixel > 0) begin
        col_diff_valid = 1'b1;
        col_diff_bank = tile.bank[0];
        col_diff = (tile.col_diff_pixel == pixel - 1);
      end
      drive_flags(tile, cycle);
      cycle++;
    end
    while (cycle <= tile.flag_cycle) begin
      step();
      drive_flags(tile, cycle);
      cycle++;
    end
  endtask

  // row reference, rows, correction and verdict of the tile
  task automatic evaluate(tile_t tile, bit overlap, tile_t next, output bit next_streamed);
    verdict_t expected = model(tile);
    verdict_t decided = expected;
    int waited;
    next_streamed = 1'b0;
    if (tile.late_wait >= 0) begin
      tile_t early = tile;
      early.arr_src  = '0;
      early.wgt_flag = 1'b0;
      decided = model(early);
    end

    step();
    ref_valid = 1'b1;
    ref_bank  = tile.bank[0];
    #1;
    waited = 0;
    while (!row_start) begin
      step();
      #1;
      if (++waited > TIMEOUT) begin
        fail("row reference never read");
        ref_valid = 1'b0;
        return;
      end
    end

    // one lane per cycle, the reference is taken with the last
    for (int lane = 0; lane < LANES; lane++) begin
      step();
      row_valid = 1'b1;
      row_last  = (lane == LANES - 1);
      row_syn   = tile.rows[lane];
      #1;
      if (row_start) fail("second read of the reference");
      if (ref_ready != row_last) fail($sformatf("reference ready %0d with lane %0d", ref_ready, lane));
    end
    step();
    ref_valid = 1'b0;
    repeat ($urandom_range(0, 3)) step();
    row_diff_valid = 1'b1;
    row_diff = tile.row_diff;

    // a correction comes first and holds the verdict back
    waited = 0;
    while (!fix_valid && !vrd_held) begin
      step();
      #1;
      if (++waited > TIMEOUT) begin
        fail("no verdict");
        return;
      end
    end
    if (fix_valid) begin
      if (decided.kind != VRD_CORRECTED)
        fail($sformatf("correction for a kind %0d tile", decided.kind));
      if (fix_bank != tile.bank[0] || fix_lane != LANE_W'(decided.lane) ||
          fix_pixel != PIX_W'(decided.pixel) || fix_value != decided.syndrome) begin
        fail($sformatf(
             "correction bank %0d lane %0d pixel %0d value %h, expected %0d %0d %0d %h",
             fix_bank,
             fix_lane,
             fix_pixel,
             fix_value,
             tile.bank,
             decided.lane,
             decided.pixel,
             decided.syndrome
             ));
      end
      repeat ($urandom_range(
          0, 5
      )) begin
        step();
        #1;
        if (vrd_held) fail("verdict before the correction was written");
        if (!fix_valid) fail("correction request dropped");
      end
      step();
      fix_done = 1'b1;
      step();
      #1;
      if (fix_valid) fail("correction request held after done");
      if (!vrd_held) fail("no verdict after the correction");
    end else if (decided.kind == VRD_CORRECTED) begin
      fail("verdict without correction");
    end

    // the next tile may stream its columns while this verdict waits
    if (overlap) begin
      stream_columns(next);
      next_streamed = 1'b1;
      step();
      ref_valid = 1'b1;
      ref_bank  = next.bank[0];
      repeat (3) begin
        #1;
        if (ref_ready) fail("second reference taken while a verdict waits");
        step();
        ref_valid = 1'b1;
      end
      ref_valid = 1'b0;
      #1;
      if (!vrd_held) fail("verdict dropped while the next tile streamed");
    end

    // a late flag comes while the verdict waits, or in the cycle of the take
    waited = 0;
    forever begin
      vrd_ready = (waited >= tile.late_wait) && ($urandom_range(0, 2) != 0);
      if (waited == tile.late_wait) drive_flags(tile, 0, 1'b1);
      #1;
      if (vrd_valid != (vrd_held && vrd_ready)) fail("verdict presented without ready");
      if (vrd_valid) break;
      step();
      if (++waited > TIMEOUT) begin
        fail("verdict never taken");
        return;
      end
    end
    kind_seen[vrd_kind]++;
    if (vrd_bank != tile.bank[0] || vrd_kind != expected.kind[2:0] || vrd_lane != LANE_W'(expected.lane) ||
        vrd_pixel != PIX_W'(expected.pixel) || vrd_syndrome != expected.syndrome) begin
      fail($sformatf(
           "verdict bank %0d kind %0d lane %0d pixel %0d syndrome %h, expected %0d %0d %0d %0d %h",
           vrd_bank,
           vrd_kind,
           vrd_lane,
           vrd_pixel,
           vrd_syndrome,
           tile.bank,
           expected.kind,
           expected.lane,
           expected.pixel,
           expected.syndrome
           ));
    end
    step();
    vrd_ready = 1'b0;
    #1;
    if (vrd_held) fail("verdict held after the take");
  endtask

  task automatic finish_case(string name);
    if (case_errors == 0) begin
      passed++;
    end else begin
      failed++;
      $display("  in case %s", name);
    end
    case_errors = 0;
  endtask

  // run a list of tiles, some with the next tile's columns under the waiting verdict
  tile_t tiles[$];
  string names[$];

  task automatic run_tiles();
    bit streamed = 1'b0;
    for (int index = 0; index < tiles.size(); index++) begin
      bit overlap = (index + 1 < tiles.size()) && (tiles[index+1].bank != tiles[index].bank) &&
          ($urandom_range(
          0, 2
      ) == 0);
      bit next_streamed;
      if (!streamed) stream_columns(tiles[index]);
      evaluate(tiles[index], overlap, (index + 1 < tiles.size()) ? tiles[index+1] : tiles[index],
               next_streamed);
      streamed = next_streamed;
      finish_case(names[index]);
    end
    tiles.delete();
    names.delete();
  endtask

  int bank_next = 0;

  task automatic add(tile_t tile, string name);
    tile.bank = bank_next;
    bank_next = 1 - bank_next;
    tiles.push_back(tile);
    names.push_back(name);
  endtask

  initial begin
    tile_t tile;
    repeat (3) step();
    rst_n = 1'b1;
    repeat (2) step();

    // every zero pattern of rows and columns, with each way of choosing the values
    for (int scheme = 0; scheme < VALUES + 5; scheme++) begin
      for (int row_mask = 0; row_mask < (1 << LANES); row_mask++) begin
        for (int col_mask = 0; col_mask < (1 << PIXELS); col_mask++) begin
          tile = make_tile(0, PIXELS, row_mask, col_mask, scheme);
          add(tile, $sformatf(
              "rows %b cols %b scheme %0d", row_mask[LANES-1:0], col_mask[PIXELS-1:0], scheme));
        end
      end
      run_tiles();
    end

    // copy mismatches and checker flags on every pattern
    for (int variant = 0; variant < 6; variant++) begin
      for (int row_mask = 0; row_mask < (1 << LANES); row_mask++) begin
        for (int col_mask = 0; col_mask < (1 << PIXELS); col_mask++) begin
          tile = make_tile(0, PIXELS, row_mask, col_mask, $urandom_range(0, VALUES + 4));
          tile.flag_cycle = $urandom_range(0, PIXELS + 4);
          case (variant)
            0: tile.col_diff_pixel = $urandom_range(0, PIXELS - 1);
            1: tile.row_diff = 1'b1;
            2: tile.arr_src = 4'($urandom_range(1, 15));
            3: tile.wgt_flag = 1'b1;
            5: begin
              tile.arr_src = 4'($urandom_range(0, 15));
              tile.wgt_flag = (tile.arr_src == 0) || ($urandom_range(0, 1) == 1);
              tile.late_wait = $urandom_range(0, 3);
            end
            default: begin
              tile.arr_src = 4'($urandom_range(0, 15));
              tile.wgt_flag = $urandom_range(0, 1);
              tile.row_diff = $urandom_range(0, 1);
              tile.col_diff_pixel = $urandom_range(0, 1) ? $urandom_range(0, PIXELS - 1) : -1;
            end
          endcase
          add(tile, $sformatf(
              "rows %b cols %b variant %0d", row_mask[LANES-1:0], col_mask[PIXELS-1:0], variant));
        end
      end
      run_tiles();
    end

    // short tiles, the missing pixels have no column syndrome
    for (int count = 0; count < 300; count++) begin
      tile = make_tile(
          0,
          $urandom_range(
              1, PIXELS - 1
          ),
          $urandom_range(
              0, 15
          ),
          $urandom_range(
              0, 15
          ),
          $urandom_range(
              0, VALUES + 4)
      );
      add(tile, $sformatf("short tile %0d of %0d pixels", count, tile.pixels));
    end
    run_tiles();

    // clear drops the waiting tile and its flags
    for (int count = 0; count < 40; count++) begin
      tile_t again;
      bit unused;
      tile = make_tile(
          bank_next,
          PIXELS,
          $urandom_range(
              0, 15
          ),
          $urandom_range(
              0, 15
          ),
          $urandom_range(
              0, VALUES + 4)
      );
      tile.arr_src = 4'($urandom_range(1, 15));
      tile.wgt_flag = $urandom_range(0, 1);
      stream_columns(tile);
      if (count % 2 == 1) begin
        step();
        ref_valid = 1'b1;
        ref_bank  = tile.bank[0];
        #1;
        if (!row_start) fail("reference not read after the columns");
        for (int lane = $urandom_range(0, LANES - 1); lane > 0; lane--) begin
          step();
          row_valid = 1'b1;
          row_syn   = tile.rows[lane];
        end
      end
      step();
      clear = 1'b1;
      repeat ($urandom_range(1, 3)) step();
      clear = 1'b0;
      ref_valid = 1'b0;
      step();
      #1;
      if (vrd_held || fix_valid || busy) fail("work left after clear");
      ref_valid = 1'b1;
      ref_bank  = tile.bank[0];
      #1;
      if (row_start || ref_ready) fail("reference read for a cleared tile");
      step();
      ref_valid = 1'b0;
      again = tile;
      again.arr_src = '0;
      again.wgt_flag = 1'b0;
      stream_columns(again);
      evaluate(again, 1'b0, again, unused);
      finish_case($sformatf("clear %0d", count));
      bank_next = 1 - bank_next;
    end

    $display("kinds seen: clean %0d corrected %0d row %0d col %0d uncorr %0d checker %0d",
             kind_seen[0], kind_seen[1], kind_seen[2], kind_seen[3], kind_seen[4], kind_seen[5]);
    $display("acc_verdict: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule

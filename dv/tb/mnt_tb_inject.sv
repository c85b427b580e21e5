// hierarchical reads and deposits into the design for the fault classes
module mnt_tb_inject #(
    parameter integer N = 8
) ();
  import mnt_tb_pkg::*;

  `include "mnt_params.vh"

  // One bit of a field flipped in place. A field wider than 128 bits reports the 128-bit window
  // that holds the flipped bit. A build that refuses testbench writes into registers with an
  // asynchronous reset flips nothing.
`ifdef VERILATOR
  `define MNT_FLIP(target) \
    begin \
      bits = $bits(target); \
    end
`else
  `define MNT_FLIP(target) \
    begin \
      bits = $bits(target); \
      if (bit_index >= 0 && bit_index < bits) begin \
        wide = 1024'(target); \
        old = 128'(wide >> (bit_index / 128 * 128)); \
        wide[bit_index] = ~wide[bit_index]; \
        target = wide[$bits(target)-1:0]; \
        now = 128'(wide >> (bit_index / 128 * 128)); \
        ok = 1'b1; \
      end \
    end
`endif

  `define MNT_TOUCH(target) \
    begin \
      seen = 32'(target); \
      width = $bits(target); \
      if (write) target = value; \
      found = 1'b1; \
    end

  // request, filled by touch()
  int site;
  int row;
  int col;
  int addr;
  bit write;
  logic [31:0] value;
  logic [31:0] seen;
  int width;
  bit found;
  event fire;

  task automatic touch(input int s, input int r, input int c, input int a, input bit wr,
                       input logic [31:0] v, output logic [31:0] old, output int bits,
                       output bit ok);
    site  = s;
    row   = r;
    col   = c;
    addr  = a;
    write = wr;
    value = v;
    found = 1'b0;
    width = 0;
    seen  = '0;
    ->fire;
    fork
      wait (found);
      #1;
    join_any
    disable fork;
    old  = seen;
    bits = width;
    ok   = found;
  endtask

  // the bank memory has no deposit site, so a stored word is corrupted on the bank's read port
  // as the output stage reads it. The force covers exactly one capture edge.
  logic [(N+1)*32-1:0] rd_word;

  task automatic corrupt_read(int lane, int bit_index, output logic [31:0] old,
                              output logic [31:0] now);
    rd_word = tb.dut.acc_out_rd_data;
    old = rd_word[32*lane+:32];
    rd_word[32*lane+bit_index] = ~rd_word[32*lane+bit_index];
    now = rd_word[32*lane+:32];
    force tb.dut.acc_out_rd_data = rd_word;
    @(negedge tb.clk);
    release tb.dut.acc_out_rd_data;
  endtask

  // the bound checkers of the array and the accumulator, whose unit contract an injection into
  // the sideband, the pass-first flag or the shadow load breaks on purpose
  task automatic array_checks(bit on);
    if (on) begin
      $asserton(0, tb.dut.u_array);
      $asserton(0, tb.dut.u_acc);
    end else begin
      $assertoff(0, tb.dut.u_array);
      $assertoff(0, tb.dut.u_acc);
    end
  endtask

  // data cells
  for (genvar r = 0; r < N; r++) begin : g_row
    for (genvar k = 0; k < N; k++) begin : g_col
      always @(fire)
        if (row == r && col == k)
          case (site)
            SITE_CELL_ACT: `MNT_TOUCH(tb.dut.u_array.g_row[r].g_col[k].u_cell.act_q)
            SITE_CELL_PROD: `MNT_TOUCH(tb.dut.u_array.g_row[r].g_col[k].u_cell.prod_s1)
            SITE_CELL_SUM: `MNT_TOUCH(tb.dut.u_array.g_row[r].g_col[k].u_cell.sum_s2)
            SITE_CELL_WACT: `MNT_TOUCH(tb.dut.u_array.g_row[r].g_col[k].u_cell.wgt_active_q)
            SITE_CELL_WSH: `MNT_TOUCH(tb.dut.u_array.g_row[r].g_col[k].u_cell.wgt_shadow_q)
            SITE_CELL_FIRST: `MNT_TOUCH(tb.dut.u_array.g_row[r].g_col[k].u_cell.first_q)
            default: ;
          endcase
    end

    // checksum column
    always @(fire)
      if (row == r)
        case (site)
          SITE_CK_ACT: `MNT_TOUCH(tb.dut.u_array.g_row[r].u_ck.act_q)
          SITE_CK_PROD: `MNT_TOUCH(tb.dut.u_array.g_row[r].u_ck.prod_s1)
          SITE_CK_SUM: `MNT_TOUCH(tb.dut.u_array.g_row[r].u_ck.sum_s2)
          SITE_CK_WACT: `MNT_TOUCH(tb.dut.u_array.g_row[r].u_ck.wgt_active_q)
          SITE_CK_WSH: `MNT_TOUCH(tb.dut.u_array.g_row[r].u_ck.wgt_shadow_q)
          SITE_CK_TAG_SH: `MNT_TOUCH(tb.dut.u_array.g_row[r].u_ck.tag_shadow_q)
          SITE_CK_TAG_ACT: `MNT_TOUCH(tb.dut.u_array.g_row[r].u_ck.tag_active_q)
          default: ;
        endcase
  end

  // sideband line, stage s
  for (genvar s = 1; s <= 2 * N + 2; s++) begin : g_side
    always @(fire)
      if (row == s)
        case (site)
          SITE_SIDE_VALID: `MNT_TOUCH(tb.dut.u_array.g_side[s].valid_q)
          SITE_SIDE_FIRST: `MNT_TOUCH(tb.dut.u_array.g_side[s].first_q)
          SITE_SIDE_TILE_FIRST: `MNT_TOUCH(tb.dut.u_array.g_side[s].tile_first_q)
          SITE_SIDE_TILE_LAST: `MNT_TOUCH(tb.dut.u_array.g_side[s].tile_last_q)
          SITE_SIDE_BANK: `MNT_TOUCH(tb.dut.u_array.g_side[s].bank_q)
          SITE_SIDE_PIXEL: `MNT_TOUCH(tb.dut.u_array.g_side[s].pixel_q)
          SITE_SIDE_TAG: `MNT_TOUCH(tb.dut.u_array.g_side[s].tag_q)
          default: ;
        endcase
  end

  // accumulator lanes, the checksum lane last
  for (genvar k = 0; k <= N; k++) begin : g_lane
    always @(fire)
      if (col == k && site == SITE_ACC_SUM)
        `MNT_TOUCH(tb.dut.u_acc.g_lane[k].u_lane.sum_s2)
  end

  // syndrome copies a (row 0) and b (row 1), and the row checker, lane k's syndrome is formed
  // in slot k mod ROW_GROUP of its copy's group register
  localparam integer ROW_GROUP = (N >= 8) ? N / 8 : 1;

  for (genvar k = 0; k < N; k++) begin : g_syn
    always @(fire)
      if (col == k)
        case ({
          site, row[0]
        })
          {SITE_SYN_COL_SUM, 1'b0} : `MNT_TOUCH(tb.dut.u_acc.u_syn_a.g_col[k].col_sum_q)
          {SITE_SYN_COL_SUM, 1'b1} : `MNT_TOUCH(tb.dut.u_acc.u_syn_b.g_col[k].col_sum_q)
          {SITE_SYN_ROW_SUM, 1'b0} : `MNT_TOUCH(tb.dut.u_acc.u_syn_a.g_row[k].row_sum_q)
          {SITE_SYN_ROW_SUM, 1'b1} : `MNT_TOUCH(tb.dut.u_acc.u_syn_b.g_row[k].row_sum_q)
          {SITE_SYN_ROW_SNAP, 1'b0} : `MNT_TOUCH(tb.dut.u_acc.u_syn_a.g_row[k].row_snap_q)
          {SITE_SYN_ROW_SNAP, 1'b1} : `MNT_TOUCH(tb.dut.u_acc.u_syn_b.g_row[k].row_snap_q)
          {SITE_SYN_ROW_SYN, 1'b0} : `MNT_TOUCH(tb.dut.u_acc.u_syn_a.row_syn_q[(k%ROW_GROUP)*32+:32])
          {SITE_SYN_ROW_SYN, 1'b1} : `MNT_TOUCH(tb.dut.u_acc.u_syn_b.row_syn_q[(k%ROW_GROUP)*32+:32])
          {SITE_RCK_LANE, 1'b0} :
          `MNT_TOUCH({tb.dut.u_rck.g_lane[k].high_q, tb.dut.u_rck.g_lane[k].low_q})
          // the lanes hold a tile's reference until the accumulator takes it
          {SITE_RCK_REF, 1'b0} :
          `MNT_TOUCH({tb.dut.u_rck.g_lane[k].high_q, tb.dut.u_rck.g_lane[k].low_q})
          default: ;
        endcase
  end

  // single registers and the weight and filter stores
  always @(fire)
    case (site)
      SITE_SYN_COL_SYN:
      if (row == 0) `MNT_TOUCH(tb.dut.u_acc.u_syn_a.col_syn_q)
      else `MNT_TOUCH(tb.dut.u_acc.u_syn_b.col_syn_q)
      SITE_SYN_COL_PIX:
      if (row == 0) `MNT_TOUCH(tb.dut.u_acc.u_syn_a.col_pixel_q)
      else `MNT_TOUCH(tb.dut.u_acc.u_syn_b.col_pixel_q)
      SITE_FILT_TREE: `MNT_TOUCH(tb.dut.u_wgt.u_filt_tree.sum_q)
      SITE_FILT_CHAIN: `MNT_TOUCH(tb.dut.u_wgt.u_filt_chain.sum_q)
      SITE_WGT_STORE:
      if (row == 0) `MNT_TOUCH(tb.dut.u_wgt.u_store_even.mem[addr][8*col+:8])
      else `MNT_TOUCH(tb.dut.u_wgt.u_store_odd.mem[addr][8*col+:8])
      SITE_FILT_STORE: `MNT_TOUCH(tb.dut.u_wgt.u_filt_store.mem[addr][FILT_W*col+:FILT_W])
      default: ;
    endcase

  `undef MNT_TOUCH

  // a checker-fault flag of one bank for one cycle, on the wires into the accumulator. Called
  // after a falling edge, so the flag is captured at exactly one rising edge.
  // a force takes its value from module variables, because Verilator cannot force from a
  // task's own arguments
  logic flag_bank;
  logic [CHK_SRC_W-1:0] flag_source;

  task automatic checker_flag(bit from_array, bit bank);
    flag_bank = bank;
    flag_source = '0;
    flag_source[CHK_SRC_SIDEBAND] = 1'b1;
    // the array's own checkers see the forced flag on its output port, so they are off for it
    if (from_array) begin
      $assertoff(0, tb.dut.u_array);
      force tb.dut.arr_acc_fault_valid = 1'b1;
      force tb.dut.arr_acc_fault_bank = flag_bank;
      force tb.dut.arr_acc_fault_src = flag_source;
    end else begin
      force tb.dut.wgt_acc_fault_valid = 1'b1;
      force tb.dut.wgt_acc_fault_bank = flag_bank;
    end
    @(negedge tb.clk);
    if (from_array) begin
      release tb.dut.arr_acc_fault_valid;
      release tb.dut.arr_acc_fault_bank;
      release tb.dut.arr_acc_fault_src;
      @(negedge tb.clk);
      $asserton(0, tb.dut.u_array);
    end else begin
      release tb.dut.wgt_acc_fault_valid;
      release tb.dut.wgt_acc_fault_bank;
    end
  endtask

  // the tile end from the array's record, held low
  task automatic hold_tile_end(bit on);
    if (on) force tb.dut.arr_acc_end_valid = 1'b0;
    else release tb.dut.arr_acc_end_valid;
  endtask

  // shadow ready of the weight loader, held low
  task automatic hold_shadow_ready(bit on);
    if (on) force tb.dut.wgt_act_shadow_ready = 1'b0;
    else release tb.dut.wgt_act_shadow_ready;
  endtask

  // a stuck pixel bit of the first accumulator lane, which every data lane passes on, and a
  // stuck drain bank select of the data lanes; a Verilator build refuses to force these registers
  // and holds nothing
  task automatic hold_lane_pixel(bit on);
`ifndef VERILATOR
    if (on) force tb.dut.u_acc.g_lane[0].u_lane.pixel_s1[0] = 1'b0;
    else release tb.dut.u_acc.g_lane[0].u_lane.pixel_s1[0];
`endif
  endtask

  task automatic hold_drain_bank(bit on);
`ifndef VERILATOR
    if (on) force tb.dut.u_acc.rd_bank_q = 1'b0;
    else release tb.dut.u_acc.rd_bank_q;
`endif
  endtask

  // The feeder's pass flags on their way to the array. The walk's output stage alone changes one
  // pixel, and every stage together with the walk register changes the rest of the pass, as an
  // upset of the walk register before the pass's first pixel left it would.
  localparam int FEED_BANK = 0;
  localparam int FEED_PASS_FIRST = 1;
  localparam int FEED_TILE_FIRST = 2;
  localparam int FEED_TILE_LAST = 3;

  `define MNT_FEED(name) \
    begin \
      old = {tb.dut.u_act.u_walk.wk_``name``_q, tb.dut.u_act.u_walk.``name``_s1, \
             tb.dut.u_act.u_walk.``name``_s2, tb.dut.u_act.u_walk.``name``_s3, \
             tb.dut.u_act.u_walk.``name``_s4}; \
      tb.dut.u_act.u_walk.``name``_s4 = ~tb.dut.u_act.u_walk.``name``_s4; \
      if (whole) begin \
        tb.dut.u_act.u_walk.``name``_s3 = ~tb.dut.u_act.u_walk.``name``_s3; \
        tb.dut.u_act.u_walk.``name``_s2 = ~tb.dut.u_act.u_walk.``name``_s2; \
        tb.dut.u_act.u_walk.``name``_s1 = ~tb.dut.u_act.u_walk.``name``_s1; \
        tb.dut.u_act.u_walk.wk_``name``_q = ~tb.dut.u_act.u_walk.wk_``name``_q; \
      end \
      now = {tb.dut.u_act.u_walk.wk_``name``_q, tb.dut.u_act.u_walk.``name``_s1, \
             tb.dut.u_act.u_walk.``name``_s2, tb.dut.u_act.u_walk.``name``_s3, \
             tb.dut.u_act.u_walk.``name``_s4}; \
    end

  // old and now list the walk register first and the output stage last
  // these writes into registers with an asynchronous reset are refused by Verilator, so there the
  // task flips nothing and returns old equal to now
  task automatic feed_flip(int field, bit whole, output logic [4:0] old, output logic [4:0] now);
    old = '0;
    now = '0;
`ifndef VERILATOR
    case (field)
      FEED_BANK: `MNT_FEED(bank)
      FEED_TILE_FIRST: `MNT_FEED(tile_first)
      FEED_TILE_LAST: `MNT_FEED(tile_last)
      FEED_PASS_FIRST: begin
        // the pass-first flag of a later pixel comes from the walk's own first flag
        old = {tb.dut.u_act.u_walk.wk_first_q, 3'b000, tb.dut.u_act.u_walk.pass_first_s4};
        if (whole) tb.dut.u_act.u_walk.wk_first_q = ~tb.dut.u_act.u_walk.wk_first_q;
        else tb.dut.u_act.u_walk.pass_first_s4 = ~tb.dut.u_act.u_walk.pass_first_s4;
        now = {tb.dut.u_act.u_walk.wk_first_q, 3'b000, tb.dut.u_act.u_walk.pass_first_s4};
      end
      default: ;
    endcase
`endif
  endtask

  `undef MNT_FEED

  // the checkers of every unit that sees the feeder's flags, the pass start to the weight loader
  // included
  task automatic feed_checks(bit on);
    array_checks(on);
    if (on) begin
      $asserton(0, tb.dut.u_act);
      $asserton(0, tb.dut.u_rck);
      $asserton(0, tb.dut.u_wgt);
    end else begin
      $assertoff(0, tb.dut.u_act);
      $assertoff(0, tb.dut.u_rck);
      $assertoff(0, tb.dut.u_wgt);
    end
  endtask

  // owner of a bank in the command processor, 2 and 3 while it is drained
  function automatic int bank_owner(int bank);
    return int'(tb.dut.u_cmd.u_bank.bank_state_q[bank]);
  endfunction

  // The array's own record of the passes in flight. Every name of it is in this block, so that
  // a change of the record's structure is made here alone. Entries are {parity, dropped, bank,
  // tile first, tile last, tag[1:0]}, and every pixel in the delay lines carries the index of its
  // entry and a parity bit.
  localparam int RECORD_VALID = 0;
  localparam int RECORD_FIRST = 1;
  localparam int RECORD_ENTRY = 2;
  localparam int RECORD_WR_PTR = 3;
  localparam int RECORD_INDEX = 4;
  localparam int RECORD_PARITY = 5;
  localparam int RECORD_PIXEL = 6;
  localparam int RECORD_FIELDS = 7;
  localparam int RECORD_ENTRY_BANK = 4;
  localparam int RECORD_ENTRY_TILE_FIRST = 3;
  localparam int RECORD_ENTRY_TILE_LAST = 2;

  function automatic int record_depth();
    return $size(tb.dut.u_array.u_side.rec_q);
  endfunction

  function automatic int record_width(int field);
    case (field)
      RECORD_VALID: return $bits(tb.dut.u_array.u_side.exp_valid_q);
      RECORD_FIRST: return $bits(tb.dut.u_array.u_side.exp_first_q);
      RECORD_ENTRY: return $bits(tb.dut.u_array.u_side.rec_q[0]);
      RECORD_WR_PTR: return $bits(tb.dut.u_array.u_side.wr_ptr_q);
      RECORD_INDEX: return $bits(tb.dut.u_array.u_side.exp_idx_q);
      RECORD_PARITY: return $bits(tb.dut.u_array.u_side.exp_par_q);
      RECORD_PIXEL: return $bits(tb.dut.u_array.u_side.pixel_q);
      default: return 0;
    endcase
  endfunction

  // the write pointer, and the entries of the pixels at the array output and at the check point
  function automatic int record_pointer(int field);
    int index_w;
    int delay;
    logic [1023:0] index_line;
    delay = $bits(tb.dut.u_array.u_side.exp_valid_q);
    index_w = $bits(tb.dut.u_array.u_side.exp_idx_q) / delay;
    index_line = 1024'(tb.dut.u_array.u_side.exp_idx_q);
    case (field)
      RECORD_WR_PTR: return int'(tb.dut.u_array.u_side.wr_ptr_q);
      RECORD_INDEX: return int'((index_line >> ((ARR_OUT_LAT - 1) * index_w)) & ((1 << index_w) - 1));
      RECORD_PARITY: return int'((index_line >> ((delay - 1) * index_w)) & ((1 << index_w) - 1));
      default: return 0;
    endcase
  endfunction

  // one bit flip, deposited, of a record field. The entry index is taken modulo the depth.
  task automatic record_flip(int field, int index, int bit_index, output logic [127:0] old,
                             output logic [127:0] now, output int bits, output bit ok);
    int entry;
    logic [1023:0] wide;
    ok = 1'b0;
    old = '0;
    now = '0;
    bits = 0;
    entry = index % record_depth();
    case (field)
      RECORD_VALID: `MNT_FLIP(tb.dut.u_array.u_side.exp_valid_q)
      RECORD_FIRST: `MNT_FLIP(tb.dut.u_array.u_side.exp_first_q)
      RECORD_ENTRY: `MNT_FLIP(tb.dut.u_array.u_side.rec_q[entry])
      RECORD_WR_PTR: `MNT_FLIP(tb.dut.u_array.u_side.wr_ptr_q)
      RECORD_INDEX: `MNT_FLIP(tb.dut.u_array.u_side.exp_idx_q)
      RECORD_PARITY: `MNT_FLIP(tb.dut.u_array.u_side.exp_par_q)
      RECORD_PIXEL: `MNT_FLIP(tb.dut.u_array.u_side.pixel_q)
      default: ;
    endcase
  endtask

  // one bit of the second sequence copy's count of passes left, deposited while its tile is open
  task automatic seq2_count_flip(int bit_index, output logic [15:0] old, output logic [15:0] now,
                                 output bit ok);
    logic [15:0] flipped;
    ok  = 1'b0;
    old = 16'(tb.dut.u_array.u_seq.left_count_q);
    now = old;
    if (tb.dut.u_array.u_seq.left_open_q !== 1'b1) return;
    if (bit_index < 0 || bit_index >= PASS_W) return;
    flipped = old ^ (16'h1 << bit_index);
`ifndef VERILATOR
    tb.dut.u_array.u_seq.left_count_q = flipped[PASS_W-1:0];
`endif
    now = 16'(tb.dut.u_array.u_seq.left_count_q);
    ok  = now != old;
  endtask

  // The sideband line between the head check and the check point. A pixel in stage s has passed
  // the head, which looks at stage ARR_OUT_LAT, and reaches the check point at stage
  // ARR_OUT_LAT + N. The stage nearest the head that holds a valid pixel is taken.
  int side_stage;
  logic side_old;
  logic side_now;
  bit side_done;
  event side_fire;

  for (genvar s = ARR_OUT_LAT + 1; s <= ARR_OUT_LAT + N; s++) begin : g_side_mid
    always @(side_fire)
      if (side_stage == s) begin
        side_old = tb.dut.u_array.g_side[s].bank_q;
`ifndef VERILATOR
        tb.dut.u_array.g_side[s].bank_q = !side_old;
`endif
        side_now  = tb.dut.u_array.g_side[s].bank_q;
        side_done = 1'b1;
      end
  end

  function automatic int side_mid_stage();
    for (int s = ARR_OUT_LAT + 1; s <= ARR_OUT_LAT + N; s++)
      if (tb.dut.u_array.side_valid[s] === 1'b1) return s;
    return -1;
  endfunction

  // bank of the pixel that side_bank_mid_flip would flip now, or -1
  function automatic int side_mid_bank();
    int stage;
    stage = side_mid_stage();
    if (stage < 0) return -1;
    return int'(tb.dut.u_array.side_bank[stage]);
  endfunction

  // tile pixel index of that pixel, or -1
  function automatic int side_mid_pixel();
    int stage;
    stage = side_mid_stage();
    if (stage < 0) return -1;
    return int'(tb.dut.u_array.side_pixel[stage*PIX_W+:PIX_W]);
  endfunction

  // called after a falling edge, so the pixel keeps the flipped bank up to the check point
  task automatic side_bank_mid_flip(output bit ok);
    ok = 1'b0;
    side_stage = side_mid_stage();
    if (side_stage < 0) return;
    side_done = 1'b0;
    side_old  = 1'b0;
    side_now  = 1'b0;
    ->side_fire;
    fork
      wait (side_done);
      #1;
    join_any
    disable fork;
    ok = side_done && side_now !== side_old;
  endtask

  // from the output stage's take of a drain job of this bank to its last read of the bank
  function automatic bit acc_bank_draining(int bank);
    return (tb.dut.u_out.u_walk.next_valid_q === 1'b1 &&
            tb.dut.u_out.u_walk.next_bank_q === 1'(bank)) ||
        (tb.dut.u_out.u_walk.act_valid_q === 1'b1 &&
         tb.dut.u_out.u_walk.act_bank_q === 1'(bank)) ||
        (tb.dut.u_out.u_walk.rd_en_q === 1'b1 && tb.dut.u_out.u_walk.rd_bank_q === 1'(bank));
  endfunction

  // next pixel that the output stage reads from this bank, or -1 while it walks no tile of it
  function automatic int acc_drain_pixel(int bank);
    if (tb.dut.u_out.u_walk.act_valid_q !== 1'b1 || tb.dut.u_out.u_walk.act_bank_q !== 1'(bank))
      return -1;
    return int'(tb.dut.u_out.u_walk.act_pixel_q);
  endfunction


  // The weight loader's load state: commit position, landing pointers, request and command
  // registers. Every name of it is in this block.
  localparam int LOAD_COMMIT_SLOT = 0;
  localparam int LOAD_COMMIT_ROW = 1;
  localparam int LOAD_COMMIT_LEFT = 2;
  localparam int LOAD_LAND_WR = 3;
  localparam int LOAD_LAND_FEED = 4;
  localparam int LOAD_LAND_COMMIT = 5;
  localparam int LOAD_REQ_ADDR = 6;
  localparam int LOAD_REQ_LEFT = 7;
  localparam int LOAD_KGROUP = 8;
  localparam int LOAD_OFFSET = 9;

  function automatic int load_width(int field);
    case (field)
      LOAD_COMMIT_SLOT: return $bits(tb.dut.u_wgt.commit_slot_q);
      LOAD_COMMIT_ROW: return $bits(tb.dut.u_wgt.commit_row_q);
      LOAD_COMMIT_LEFT: return $bits(tb.dut.u_wgt.commit_left_q);
      LOAD_LAND_WR: return $bits(tb.dut.u_wgt.land_wr_q);
      LOAD_LAND_FEED: return $bits(tb.dut.u_wgt.feed_ptr_q);
      LOAD_LAND_COMMIT: return $bits(tb.dut.u_wgt.commit_ptr_q);
      LOAD_REQ_ADDR: return $bits(tb.dut.u_wgt.req_addr_q);
      LOAD_REQ_LEFT: return $bits(tb.dut.u_wgt.req_left_q);
      LOAD_KGROUP: return $bits(tb.dut.u_wgt.load_kgroup_q);
      LOAD_OFFSET: return $bits(tb.dut.u_wgt.load_offset_q);
      default: return 0;
    endcase
  endfunction

  // state of the load, a store write and its slot, sampled in the middle of a cycle
  function automatic int load_phase();
    return int'(tb.dut.u_wgt.load_state_q);
  endfunction

  function automatic bit load_commit();
    return tb.dut.u_wgt.commit;
  endfunction

  function automatic bit store_write(output int slot);
    slot = 0;
    if (tb.dut.u_wgt.u_store_even.en_i && tb.dut.u_wgt.u_store_even.we_i) begin
      slot = int'(tb.dut.u_wgt.u_store_even.addr_i) >> (LOG_N - 1);
      return 1'b1;
    end
    if (tb.dut.u_wgt.u_store_odd.en_i && tb.dut.u_wgt.u_store_odd.we_i) begin
      slot = int'(tb.dut.u_wgt.u_store_odd.addr_i) >> (LOG_N - 1);
      return 1'b1;
    end
    if (tb.dut.u_wgt.u_filt_store.en_i && tb.dut.u_wgt.u_filt_store.we_i) begin
      slot = int'(tb.dut.u_wgt.u_filt_store.addr_i) >> LOG_N;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // one bit flip, deposited, of a load state register
  task automatic load_flip(int field, int bit_index, output logic [63:0] old,
                           output logic [63:0] now, output int bits, output bit ok);
    logic [1023:0] wide;
    ok = 1'b0;
    old = '0;
    now = '0;
    bits = 0;
    case (field)
      LOAD_COMMIT_SLOT: `MNT_FLIP(tb.dut.u_wgt.commit_slot_q)
      LOAD_COMMIT_ROW: `MNT_FLIP(tb.dut.u_wgt.commit_row_q)
      LOAD_COMMIT_LEFT: `MNT_FLIP(tb.dut.u_wgt.commit_left_q)
      LOAD_LAND_WR: `MNT_FLIP(tb.dut.u_wgt.land_wr_q)
      LOAD_LAND_FEED: `MNT_FLIP(tb.dut.u_wgt.feed_ptr_q)
      LOAD_LAND_COMMIT: `MNT_FLIP(tb.dut.u_wgt.commit_ptr_q)
      LOAD_REQ_ADDR: `MNT_FLIP(tb.dut.u_wgt.req_addr_q)
      LOAD_REQ_LEFT: `MNT_FLIP(tb.dut.u_wgt.req_left_q)
      LOAD_KGROUP: `MNT_FLIP(tb.dut.u_wgt.load_kgroup_q)
      LOAD_OFFSET: `MNT_FLIP(tb.dut.u_wgt.load_offset_q)
      default: ;
    endcase
  endtask


  // the weight loader's bound checker, whose position assertion an upset of its load state
  // breaks on purpose
  task automatic wgt_checks(bit on);
    if (on) $asserton(0, tb.dut.u_wgt);
    else $assertoff(0, tb.dut.u_wgt);
  endtask

  // Upsets of the command processor's own records, written only outside Verilator, which refuses
  // them. The verdict's bank is inverted on the port for the one cycle of a verdict, so the
  // accumulator and the command processor see the same wrong bank.
  logic verdict_bank_forced;

  task automatic verdict_bank_flip(output logic old);
    @(negedge tb.clk iff tb.dut.acc_cmd_vrd_valid === 1'b1);
    old = tb.dut.acc_cmd_vrd_bank;
    verdict_bank_forced = !old;
    force tb.dut.acc_cmd_vrd_bank = verdict_bank_forced;
    @(negedge tb.clk);
    release tb.dut.acc_cmd_vrd_bank;
  endtask

  // one bit of a bank's owner in the command processor's bank table, deposited
  task automatic bank_state_flip(bit bank, int bit_index, output logic [1:0] old,
                                 output logic [1:0] now);
    old = tb.dut.u_cmd.u_bank.bank_state_q[bank];
    now = old ^ (2'b01 << bit_index);
`ifndef VERILATOR
    tb.dut.u_cmd.u_bank.bank_state_q[bank] = now;
`endif
  endtask

  // one bit of the origin column in the tile record of a bank that is being fed
  task automatic bank_origin_flip(int bit_index, output int bank, output logic [31:0] old,
                                  output logic [31:0] now);
    bank = tb.dut.u_cmd.u_bank.bank_state_q[0] == 2'd1 ? 0 : 1;
    old = 32'(tb.dut.u_cmd.u_bank.bank_ox_q[bank]);
    now = old ^ (32'h1 << bit_index);
`ifndef VERILATOR
    tb.dut.u_cmd.u_bank.bank_ox_q[bank] = now[$bits(tb.dut.u_cmd.u_bank.bank_ox_q[0])-1:0];
`endif
  endtask

  // a bank being fed whose second-attempt flag has the given value, or -1
  function automatic int bank_fed(bit second);
    for (int bank = 0; bank < 2; bank++)
    if (tb.dut.u_cmd.u_bank.bank_state_q[bank] == 2'd1 &&
        tb.dut.u_cmd.u_bank.bank_retry_q[bank] == second)
      return bank;
    return -1;
  endfunction

  // the bank whose kept verdict waits for the drain register in this cycle, or -1
  function automatic int bank_drain_waiting();
    if (tb.dut.u_cmd.u_bank.drain_wait_q !== 1'b1) return -1;
    return int'(tb.dut.u_cmd.u_bank.drain_wait_bank_q);
  endfunction

  // the second-attempt or the non-clean flag of a bank's tile record, deposited
  task automatic bank_flag_flip(int bank, bit noclean, output logic old, output logic now);
    old = noclean ? tb.dut.u_cmd.u_bank.bank_noclean_q[bank] :
        tb.dut.u_cmd.u_bank.bank_retry_q[bank];
    now = !old;
`ifndef VERILATOR
    if (noclean) tb.dut.u_cmd.u_bank.bank_noclean_q[bank] = now;
    else tb.dut.u_cmd.u_bank.bank_retry_q[bank] = now;
`endif
  endtask

  // k-groups released so far in the layer
  function automatic int groups_released();
    return int'(tb.dut.u_cmd.u_sched.released_q);
  endfunction

  // one bit of the loop nest's tile index, deposited into the copy that issues the jobs
  function automatic int nest_tile_width();
    return $bits(tb.dut.u_cmd.u_sched.u_nest.tile_o);
  endfunction

  task automatic nest_tile_flip(int bit_index, output logic [31:0] old, output logic [31:0] now);
    old = 32'(tb.dut.u_cmd.u_sched.u_nest.tile_o);
    now = old ^ (32'h1 << bit_index);
`ifndef VERILATOR
    tb.dut.u_cmd.u_sched.u_nest.tile_o = now[$bits(tb.dut.u_cmd.u_sched.u_nest.tile_o)-1:0];
`endif
  endtask

  // overlap of a last pass with an awaited verdict: {lane 0 snapshot written, lane 0 snapshot
  // read, verdict held, last pass started, feeder's count of awaited verdicts[1:0]}
  function automatic logic [5:0] overlap_state();
    return {
      tb.dut.u_acc.fin_valid[0] && tb.dut.u_acc.fin_last[0],
      tb.dut.u_acc.u_syn_a.read_q && (tb.dut.u_acc.u_syn_a.round_q == 0),
      tb.dut.u_acc.vrd_held,
      tb.dut.u_act.u_seq.go && tb.dut.u_act.u_seq.pass_last_q,
      tb.dut.u_act.u_seq.await_q
    };
  endfunction

  // skew registers of the feeder, row r delayed by r cycles, position 0 the newest byte
  int skew_row;
  int skew_position;
  int skew_bit;
  logic [7:0] skew_old;
  logic [7:0] skew_now;
  bit skew_done;
  event skew_fire;

  for (genvar r = 1; r < N; r++) begin : g_skew
    always @(skew_fire)
      if (skew_row == r) begin
        skew_old = tb.dut.u_act.u_skew.g_row[r].delay_q[8*skew_position+:8];
        skew_now = skew_old ^ (8'h01 << skew_bit);
`ifndef VERILATOR
        tb.dut.u_act.u_skew.g_row[r].delay_q[8*skew_position+:8] = skew_now;
`endif
        skew_done = 1'b1;
      end
  end

  // one bit of one byte, deposited, so that the byte reaches array row r after r - 1 - position
  // more edges
  task automatic skew_flip(int row, int position, int bit_index, output logic [7:0] old,
                           output logic [7:0] now);
    skew_row = row;
    skew_position = position;
    skew_bit = bit_index;
    skew_done = 1'b0;
    skew_old = '0;
    skew_now = '0;
    ->skew_fire;
    fork
      wait (skew_done);
      #1;
    join_any
    disable fork;
    old = skew_old;
    now = skew_now;
  endtask

  // the weight loader's done register and the counts of its load
  function automatic bit load_open();
    return tb.dut.u_wgt.load_open_q;
  endfunction

  function automatic bit load_done_bit();
    return tb.dut.u_wgt.load_done_q;
  endfunction

  function automatic int load_left();
    return int'(tb.dut.u_wgt.req_left_q);
  endfunction

  task automatic load_done_flip(output logic old, output logic now);
    old = tb.dut.u_wgt.load_done_q;
    now = !old;
`ifndef VERILATOR
    tb.dut.u_wgt.load_done_q = now;
`endif
  endtask

  // causes that end a layer, as the command processor sees them in the current cycle
  function automatic bit cause_fail();
    return tb.dut.u_cmd.u_csr.sched_fail_i;
  endfunction

  function automatic bit cause_abort();
    return tb.dut.u_cmd.u_csr.ctrl_abort;
  endfunction

  function automatic bit cause_bus();
    return tb.dut.u_cmd.u_csr.dma_cmd_err_valid_i;
  endfunction

  function automatic bit cmd_busy();
    return tb.dut.u_cmd.u_csr.busy_q;
  endfunction

  // The command processor's retry and drain records. Every name of them is in this block. A slot
  // flip hits the entry that the read pointer names, the next one to leave.
  localparam int RETRY_WR_PTR = 0;
  localparam int RETRY_RD_PTR = 1;
  localparam int RETRY_STORED = 2;
  localparam int RETRY_PARITY = 3;
  localparam int RETRY_SLOT = 4;
  localparam int RETRY_HEAD = 5;
  localparam int RETRY_HEAD_COPY = 6;
  localparam int RETRY_HEAD_ENTRY = 7;
  localparam int DRAIN_WR_PTR = 8;
  localparam int DRAIN_RD_PTR = 9;
  localparam int DRAIN_LEVEL = 10;
  localparam int DRAIN_PARITY = 11;
  localparam int DRAIN_SLOT = 12;
  localparam int DRAIN_OUT = 13;

  function automatic int retry_width(int field);
    case (field)
      RETRY_WR_PTR: return $bits(tb.dut.u_cmd.u_bank.u_retry.u_retry_queue.wr_q);
      RETRY_RD_PTR: return $bits(tb.dut.u_cmd.u_bank.u_retry.u_retry_queue.rd_q);
      RETRY_STORED: return $bits(tb.dut.u_cmd.u_bank.u_retry.u_retry_queue.level_q);
      RETRY_PARITY: return $bits(tb.dut.u_cmd.u_bank.u_retry.u_retry_queue.u_par.parity_q);
      RETRY_SLOT: return $bits(tb.dut.u_cmd.u_bank.u_retry.u_retry_queue.u_ram.mem[0]);
      RETRY_HEAD: return $bits(tb.dut.u_cmd.u_bank.u_retry.u_retry_queue.held_q);
      RETRY_HEAD_COPY: return $bits(tb.dut.u_cmd.u_bank.u_retry.u_retry_queue.u_par.g_copy.copy_q);
      RETRY_HEAD_ENTRY: return $bits(tb.dut.u_cmd.u_bank.u_retry.u_retry_queue.u_ram.rdata_q);
      DRAIN_WR_PTR: return $bits(tb.dut.u_cmd.u_bank.u_retry.u_drain_queue.wr_q);
      DRAIN_RD_PTR: return $bits(tb.dut.u_cmd.u_bank.u_retry.u_drain_queue.rd_q);
      DRAIN_LEVEL: return $bits(tb.dut.u_cmd.u_bank.u_retry.u_drain_queue.level_q);
      DRAIN_PARITY: return $bits(tb.dut.u_cmd.u_bank.u_retry.u_drain_queue.u_par.parity_q);
      DRAIN_SLOT: return $bits(tb.dut.u_cmd.u_bank.u_retry.u_drain_queue.u_ram.mem[0]);
      DRAIN_OUT: return $bits(tb.dut.u_cmd.u_bank.u_retry.u_drain_queue.u_ram.rdata_q);
      default: return 0;
    endcase
  endfunction

  // stored retries, the head flag, drained tiles not yet reported and a drain record just read,
  // sampled in the middle of a cycle
  function automatic int retry_stored();
    return int'(tb.dut.u_cmd.u_bank.u_retry.u_retry_queue.level_q);
  endfunction

  function automatic bit retry_head();
    return tb.dut.u_cmd.u_bank.u_retry.u_retry_queue.held_q;
  endfunction

  function automatic int drain_level();
    return int'(tb.dut.u_cmd.u_bank.u_retry.u_drain_queue.level_q);
  endfunction

  function automatic bit drain_read();
    return tb.dut.u_cmd.u_bank.u_retry.u_drain_queue.held_q;
  endfunction

  // the drain record just read belongs to a failed drain re-check, and its retry is pushed now
  function automatic bit drain_fault_read();
    return tb.dut.u_cmd.u_bank.u_retry.u_drain_queue.held_q && tb.dut.u_cmd.u_bank.complete_fault_s2;
  endfunction

  // one bit flip, deposited, of a retry or drain record field
  task automatic retry_flip(int field, int bit_index, output logic [127:0] old,
                            output logic [127:0] now, output int bits, output bit ok);
    logic [1023:0] wide;
    int slot;
    ok = 1'b0;
    old = '0;
    now = '0;
    bits = 0;
    case (field)
      RETRY_WR_PTR: `MNT_FLIP(tb.dut.u_cmd.u_bank.u_retry.u_retry_queue.wr_q)
      RETRY_RD_PTR: `MNT_FLIP(tb.dut.u_cmd.u_bank.u_retry.u_retry_queue.rd_q)
      RETRY_STORED: `MNT_FLIP(tb.dut.u_cmd.u_bank.u_retry.u_retry_queue.level_q)
      RETRY_PARITY: `MNT_FLIP(tb.dut.u_cmd.u_bank.u_retry.u_retry_queue.u_par.parity_q)
      RETRY_SLOT: begin
        slot = int'(tb.dut.u_cmd.u_bank.u_retry.u_retry_queue.rd_q);
        `MNT_FLIP(tb.dut.u_cmd.u_bank.u_retry.u_retry_queue.u_ram.mem[slot])
      end
      RETRY_HEAD: `MNT_FLIP(tb.dut.u_cmd.u_bank.u_retry.u_retry_queue.held_q)
      RETRY_HEAD_COPY: `MNT_FLIP(tb.dut.u_cmd.u_bank.u_retry.u_retry_queue.u_par.g_copy.copy_q)
      RETRY_HEAD_ENTRY: `MNT_FLIP(tb.dut.u_cmd.u_bank.u_retry.u_retry_queue.u_ram.rdata_q)
      DRAIN_WR_PTR: `MNT_FLIP(tb.dut.u_cmd.u_bank.u_retry.u_drain_queue.wr_q)
      DRAIN_RD_PTR: `MNT_FLIP(tb.dut.u_cmd.u_bank.u_retry.u_drain_queue.rd_q)
      DRAIN_LEVEL: `MNT_FLIP(tb.dut.u_cmd.u_bank.u_retry.u_drain_queue.level_q)
      DRAIN_PARITY: `MNT_FLIP(tb.dut.u_cmd.u_bank.u_retry.u_drain_queue.u_par.parity_q)
      DRAIN_SLOT: begin
        slot = int'(tb.dut.u_cmd.u_bank.u_retry.u_drain_queue.rd_q);
        `MNT_FLIP(tb.dut.u_cmd.u_bank.u_retry.u_drain_queue.u_ram.mem[slot])
      end
      DRAIN_OUT: `MNT_FLIP(tb.dut.u_cmd.u_bank.u_retry.u_drain_queue.u_ram.rdata_q)
      default: ;
    endcase
  endtask

  // the validated layer configuration in the descriptor unit, numbered in port order, then its
  // parity and the layer number that LAYER_STATUS and the error log report
  localparam int CFG_FIELDS = 31;

  function automatic int cfg_width(int field);
    case (field)
      0: return $bits(tb.dut.u_cmd.u_desc.cmd_cfg_layer_o);
      1: return $bits(tb.dut.u_cmd.u_desc.cmd_cfg_r_o);
      2: return $bits(tb.dut.u_cmd.u_desc.cmd_cfg_stride2_o);
      3: return $bits(tb.dut.u_cmd.u_desc.cmd_cfg_pad_top_o);
      4: return $bits(tb.dut.u_cmd.u_desc.cmd_cfg_pad_left_o);
      5: return $bits(tb.dut.u_cmd.u_desc.cmd_cfg_relu_o);
      6: return $bits(tb.dut.u_cmd.u_desc.cmd_cfg_raw_o);
      7: return $bits(tb.dut.u_cmd.u_desc.cmd_cfg_c_o);
      8: return $bits(tb.dut.u_cmd.u_desc.cmd_cfg_k_o);
      9: return $bits(tb.dut.u_cmd.u_desc.cmd_cfg_cg_o);
      10: return $bits(tb.dut.u_cmd.u_desc.cmd_cfg_kg_o);
      11: return $bits(tb.dut.u_cmd.u_desc.cmd_cfg_passes_o);
      12: return $bits(tb.dut.u_cmd.u_desc.cmd_cfg_h_in_o);
      13: return $bits(tb.dut.u_cmd.u_desc.cmd_cfg_w_in_o);
      14: return $bits(tb.dut.u_cmd.u_desc.cmd_cfg_h_out_o);
      15: return $bits(tb.dut.u_cmd.u_desc.cmd_cfg_w_out_o);
      16: return $bits(tb.dut.u_cmd.u_desc.cmd_cfg_in_base_o);
      17: return $bits(tb.dut.u_cmd.u_desc.cmd_cfg_in_plane_o);
      18: return $bits(tb.dut.u_cmd.u_desc.cmd_cfg_in_row_o);
      19: return $bits(tb.dut.u_cmd.u_desc.cmd_cfg_wgt_base_o);
      20: return $bits(tb.dut.u_cmd.u_desc.cmd_cfg_param_base_o);
      21: return $bits(tb.dut.u_cmd.u_desc.cmd_cfg_out_base_o);
      22: return $bits(tb.dut.u_cmd.u_desc.cmd_cfg_out_plane_o);
      23: return $bits(tb.dut.u_cmd.u_desc.cmd_cfg_out_row_o);
      24: return $bits(tb.dut.u_cmd.u_desc.slot_split_o);
      25: return $bits(tb.dut.u_cmd.u_desc.tiles_last_o);
      26: return $bits(tb.dut.u_cmd.u_desc.last_pixels_o);
      27: return $bits(tb.dut.u_cmd.u_desc.step_rows_o);
      28: return $bits(tb.dut.u_cmd.u_desc.step_cols_o);
      29: return $bits(tb.dut.u_cmd.u_desc.u_par.parity_q);
      30: return $bits(tb.dut.u_cmd.u_desc.layer_id_q);
      default: return 0;
    endcase
  endfunction

  // the layer's configuration is live from its start pulse to its end
  function automatic bit cfg_live();
    return |tb.dut.u_cmd.u_desc.u_par.live_q;
  endfunction

  // one bit flip, deposited, of a configuration field
  task automatic cfg_flip(int field, int bit_index, output logic [63:0] old,
                          output logic [63:0] now, output int bits, output bit ok);
    logic [1023:0] wide;
    ok = 1'b0;
    old = '0;
    now = '0;
    bits = 0;
    case (field)
      0: `MNT_FLIP(tb.dut.u_cmd.u_desc.cmd_cfg_layer_o)
      1: `MNT_FLIP(tb.dut.u_cmd.u_desc.cmd_cfg_r_o)
      2: `MNT_FLIP(tb.dut.u_cmd.u_desc.cmd_cfg_stride2_o)
      3: `MNT_FLIP(tb.dut.u_cmd.u_desc.cmd_cfg_pad_top_o)
      4: `MNT_FLIP(tb.dut.u_cmd.u_desc.cmd_cfg_pad_left_o)
      5: `MNT_FLIP(tb.dut.u_cmd.u_desc.cmd_cfg_relu_o)
      6: `MNT_FLIP(tb.dut.u_cmd.u_desc.cmd_cfg_raw_o)
      7: `MNT_FLIP(tb.dut.u_cmd.u_desc.cmd_cfg_c_o)
      8: `MNT_FLIP(tb.dut.u_cmd.u_desc.cmd_cfg_k_o)
      9: `MNT_FLIP(tb.dut.u_cmd.u_desc.cmd_cfg_cg_o)
      10: `MNT_FLIP(tb.dut.u_cmd.u_desc.cmd_cfg_kg_o)
      11: `MNT_FLIP(tb.dut.u_cmd.u_desc.cmd_cfg_passes_o)
      12: `MNT_FLIP(tb.dut.u_cmd.u_desc.cmd_cfg_h_in_o)
      13: `MNT_FLIP(tb.dut.u_cmd.u_desc.cmd_cfg_w_in_o)
      14: `MNT_FLIP(tb.dut.u_cmd.u_desc.cmd_cfg_h_out_o)
      15: `MNT_FLIP(tb.dut.u_cmd.u_desc.cmd_cfg_w_out_o)
      16: `MNT_FLIP(tb.dut.u_cmd.u_desc.cmd_cfg_in_base_o)
      17: `MNT_FLIP(tb.dut.u_cmd.u_desc.cmd_cfg_in_plane_o)
      18: `MNT_FLIP(tb.dut.u_cmd.u_desc.cmd_cfg_in_row_o)
      19: `MNT_FLIP(tb.dut.u_cmd.u_desc.cmd_cfg_wgt_base_o)
      20: `MNT_FLIP(tb.dut.u_cmd.u_desc.cmd_cfg_param_base_o)
      21: `MNT_FLIP(tb.dut.u_cmd.u_desc.cmd_cfg_out_base_o)
      22: `MNT_FLIP(tb.dut.u_cmd.u_desc.cmd_cfg_out_plane_o)
      23: `MNT_FLIP(tb.dut.u_cmd.u_desc.cmd_cfg_out_row_o)
      24: `MNT_FLIP(tb.dut.u_cmd.u_desc.slot_split_o)
      25: `MNT_FLIP(tb.dut.u_cmd.u_desc.tiles_last_o)
      26: `MNT_FLIP(tb.dut.u_cmd.u_desc.last_pixels_o)
      27: `MNT_FLIP(tb.dut.u_cmd.u_desc.step_rows_o)
      28: `MNT_FLIP(tb.dut.u_cmd.u_desc.step_cols_o)
      29: `MNT_FLIP(tb.dut.u_cmd.u_desc.u_par.parity_q)
      30: `MNT_FLIP(tb.dut.u_cmd.u_desc.layer_id_q)
      default: ;
    endcase
  endtask


  // one bit of a request in the dma, deposited once the request is there: a read client's held
  // address or length, the second address of a read split, an unissued write address, or the read
  // or write address register once its burst is on the bus
  task automatic dma_flip(int field, int bit_index, output logic [31:0] addr, output logic [3:0] len);
    int client;
    int slot;
    addr = '0;
    len  = '0;
    case (field)
      0, 2: begin
        @(negedge tb.clk iff (tb.dut.u_dma.u_rd.hold_valid_q[CLIENT_WGT] === 1'b1 ||
                              tb.dut.u_dma.u_rd.hold_valid_q[CLIENT_ACT] === 1'b1));
        client = tb.dut.u_dma.u_rd.hold_valid_q[CLIENT_WGT] ? CLIENT_WGT : CLIENT_ACT;
        addr = {tb.dut.u_dma.u_rd.hold_addr_q[client], {LOG_N{1'b0}}};
        len = tb.dut.u_dma.u_rd.hold_len_q[client];
        if (field == 0) addr = addr ^ (32'h1 << bit_index);
        else len = len ^ (4'h1 << bit_index);
`ifndef VERILATOR
        tb.dut.u_dma.u_rd.hold_addr_q[client] = addr[31:LOG_N];
        tb.dut.u_dma.u_rd.hold_len_q[client] = len;
`endif
      end
      1: begin
        @(negedge tb.clk iff tb.dut.u_dma.u_rd.split_valid_q === 1'b1);
        addr = {tb.dut.u_dma.u_rd.split_page_q, 12'h000} ^ (32'h1 << bit_index);
        len = tb.dut.u_dma.u_rd.split_len_q;
`ifndef VERILATOR
        tb.dut.u_dma.u_rd.split_page_q = addr[31:12];
`endif
      end
      3: begin
        @(negedge tb.clk iff tb.dut.u_dma.u_wr.queue_wr !== tb.dut.u_dma.u_wr.queue_issue);
        slot = int'(tb.dut.u_dma.u_wr.queue_issue[3:0]);
        addr = tb.dut.u_dma.u_wr.queue_addr_q[slot] ^ (32'h1 << bit_index);
        len = tb.dut.u_dma.u_wr.queue_len[slot];
        tb.dut.u_dma.u_wr.queue_addr_q[slot] = addr;
      end
      4: begin
        dma_first_taken(0);
        addr = tb.dut.u_dma.u_rd.ar_addr_q ^ (32'h1 << bit_index);
        len = tb.dut.u_dma.u_rd.ar_len_q;
`ifndef VERILATOR
        tb.dut.u_dma.u_rd.ar_addr_q = addr;
`endif
      end
      default: begin
        dma_first_taken(1);
        addr = tb.dut.u_dma.u_wr.aw_addr_q ^ (32'h1 << bit_index);
        len = tb.dut.u_dma.u_wr.aw_len;
`ifndef VERILATOR
        tb.dut.u_dma.u_wr.aw_addr_q = addr;
`endif
      end
    endcase
  endtask

  // Waits for the negative edge in the first cycle of a burst that the slave takes at the next
  // edge. A flip there is the only one the slave sees, so the bus stays legal.
  task automatic dma_first_taken(bit write);
    logic held;
    logic valid;
    logic ready;
    held = 1'b1;
    forever begin
      @(negedge tb.clk);
      valid = write ? tb.dut.u_dma.axi_awvalid_o : tb.dut.u_dma.axi_arvalid_o;
      ready = write ? tb.dut.u_dma.axi_awready_i : tb.dut.u_dma.axi_arready_i;
      if (valid === 1'b1 && ready === 1'b1 && !held) break;
      held = valid && !ready;
    end
  endtask

  // Output stage: the stored parameters, the requantization lanes, the raw word register and the
  // beat sideband. Each flip waits for a negative edge at which its register holds a valid value,
  // so the value is used at the next rising edge. Verilator refuses these writes and forces, so
  // there a flip or force does nothing and returns ok = 0 (old equal to now for a parameter).
  localparam int OUT_HALF = N / 2;
  localparam int OUT_QUARTER = N / 4;
  localparam int OUT_WAIT_MAX = 20_000;

  // beats that left the lanes with a failed output check, counted from the start of the run
  int out_bad_beats = 0;
  always @(posedge tb.clk)
    if (tb.dut.u_out.beat_push === 1'b1 && tb.dut.u_out.beat_bad === 1'b1) out_bad_beats++;

  // the output stage's bound checker, whose fault-free properties an injection breaks on purpose
  task automatic out_checks(bit on);
    if (on) $asserton(0, tb.dut.u_out);
    else $assertoff(0, tb.dut.u_out);
  endtask

  // waits for a negative edge at which bit `stage` of the int8 valid line, or the raw word
  // register (stage 0), holds a value; returns 0 after OUT_WAIT_MAX cycles without one
  task automatic out_wait_valid(int stage, output bit found);
    found = 1'b0;
    for (int cycle = 0; cycle < OUT_WAIT_MAX && !found; cycle++) begin
      @(negedge tb.clk);
      if (stage == 0) found = (tb.dut.u_out.raw_valid_s1 === 1'b1);
      else found = (tb.dut.u_out.int_valid_q[stage] === 1'b1);
    end
  endtask

  // one bit of a field, the stage's registers counted in declaration order, flipped in place
  int out_index;
  int out_bits;
  bit out_ok;
  bit out_done;
  logic [127:0] out_old;
  logic [127:0] out_now;

`ifdef VERILATOR
  `define MNT_OUT_FLIP(target) \
    begin \
      out_bits = out_bits + $bits(target); \
    end
  `define MNT_OUT_FLIP_BIT(target) \
    begin \
      out_bits = out_bits + 1; \
    end
`else
  `define MNT_OUT_FLIP_BIT(target) \
    begin \
      if (!out_ok && out_index == 0) begin \
        out_old = 128'(target); \
        target = ~target; \
        out_now = 128'(target); \
        out_ok = 1'b1; \
      end else if (!out_ok) begin \
        out_index = out_index - 1; \
      end \
      out_bits = out_bits + 1; \
    end
  `define MNT_OUT_FLIP(target) \
    begin \
      if (!out_ok && out_index >= 0 && out_index < $bits(target)) begin \
        out_old = 128'(target); \
        target[out_index] = ~target[out_index]; \
        out_now = 128'(target); \
        out_ok = 1'b1; \
      end else if (!out_ok) begin \
        out_index = out_index - $bits(target); \
      end \
      out_bits = out_bits + $bits(target); \
    end
`endif

  // lane flips: stage 1 to 9 the datapath registers of that stage, 11 to 19 the lane check's
  // registers that travel with the value of stage 1 to 9
  int out_lane_req;
  int out_stage_req;
  event out_lane_fire;

  // lane forces: 0 the adder's sum, 1 the product into its register, 2 the shifter's output
  int out_unit_req;
  logic [32:0] out_sum_force;
  logic [63:0] out_product_force;
  logic [64:0] out_fine_force;
  logic [63:0] out_mask;
  event out_force_on;
  event out_force_off;

  for (genvar j = 0; j < OUT_HALF; j++) begin : g_out_lane
    always @(out_lane_fire)
      if (out_lane_req == j) begin
        case (out_stage_req)
          1: begin
            `MNT_OUT_FLIP(tb.dut.u_out.g_lane[j].u_qlane.u_lane.acc_s1)
            `MNT_OUT_FLIP(tb.dut.u_out.g_lane[j].u_qlane.u_lane.bias_s1)
            `MNT_OUT_FLIP(tb.dut.u_out.g_lane[j].u_qlane.u_lane.mult_s1)
            `MNT_OUT_FLIP(tb.dut.u_out.g_lane[j].u_qlane.u_lane.shift_s1)
          end
          2: begin
            `MNT_OUT_FLIP(tb.dut.u_out.g_lane[j].u_qlane.u_lane.sum_s2)
            `MNT_OUT_FLIP(tb.dut.u_out.g_lane[j].u_qlane.u_lane.mult_s2)
            `MNT_OUT_FLIP(tb.dut.u_out.g_lane[j].u_qlane.u_lane.shift_s2)
          end
          3: begin
            `MNT_OUT_FLIP(tb.dut.u_out.g_lane[j].u_qlane.u_lane.low_low_s3)
            `MNT_OUT_FLIP(tb.dut.u_out.g_lane[j].u_qlane.u_lane.low_high_s3)
            `MNT_OUT_FLIP(tb.dut.u_out.g_lane[j].u_qlane.u_lane.high_low_s3)
            `MNT_OUT_FLIP(tb.dut.u_out.g_lane[j].u_qlane.u_lane.high_high_s3)
            `MNT_OUT_FLIP(tb.dut.u_out.g_lane[j].u_qlane.u_lane.shift_s3)
          end
          4: begin
            `MNT_OUT_FLIP(tb.dut.u_out.g_lane[j].u_qlane.u_lane.low_low_s4)
            `MNT_OUT_FLIP(tb.dut.u_out.g_lane[j].u_qlane.u_lane.mid_s4)
            `MNT_OUT_FLIP(tb.dut.u_out.g_lane[j].u_qlane.u_lane.high_high_s4)
            `MNT_OUT_FLIP(tb.dut.u_out.g_lane[j].u_qlane.u_lane.shift_s4)
          end
          5: begin
            `MNT_OUT_FLIP(tb.dut.u_out.g_lane[j].u_qlane.u_lane.prod_low_s5)
            `MNT_OUT_FLIP(tb.dut.u_out.g_lane[j].u_qlane.u_lane.prod_high_s5)
            `MNT_OUT_FLIP(tb.dut.u_out.g_lane[j].u_qlane.u_lane.shift_s5)
          end
          6: begin
            `MNT_OUT_FLIP(tb.dut.u_out.g_lane[j].u_qlane.u_lane.prod_s6)
            `MNT_OUT_FLIP(tb.dut.u_out.g_lane[j].u_qlane.u_lane.shift_s6)
          end
          7: begin
            `MNT_OUT_FLIP(tb.dut.u_out.g_lane[j].u_qlane.u_lane.coarse_s7)
            `MNT_OUT_FLIP(tb.dut.u_out.g_lane[j].u_qlane.u_lane.fine_s7)
          end
          8: `MNT_OUT_FLIP(tb.dut.u_out.g_lane[j].u_qlane.u_lane.fine_s8)
          9: `MNT_OUT_FLIP(tb.dut.u_out.g_lane[j].u_qlane.u_lane.byte_s9)
          11: begin
            `MNT_OUT_FLIP(tb.dut.u_out.g_lane[j].u_qlane.u_check.acc_res_s1)
            `MNT_OUT_FLIP(tb.dut.u_out.g_lane[j].u_qlane.u_check.bias_res_s1)
            `MNT_OUT_FLIP(tb.dut.u_out.g_lane[j].u_qlane.u_check.mult_res_s1)
            `MNT_OUT_FLIP(tb.dut.u_out.g_lane[j].u_qlane.u_check.shift_res_s1)
            `MNT_OUT_FLIP(tb.dut.u_out.g_lane[j].u_qlane.u_check.id_s1)
          end
          12: begin
            `MNT_OUT_FLIP(tb.dut.u_out.g_lane[j].u_qlane.u_check.sum_res_s2)
            `MNT_OUT_FLIP(tb.dut.u_out.g_lane[j].u_qlane.u_check.mult_res_s2)
            `MNT_OUT_FLIP(tb.dut.u_out.g_lane[j].u_qlane.u_check.shift_res_s2)
            `MNT_OUT_FLIP(tb.dut.u_out.g_lane[j].u_qlane.u_check.id_s2)
          end
          13, 14, 15, 16: begin
            `MNT_OUT_FLIP(tb.dut.u_out.g_lane[j].u_qlane.u_check.prod_res_q[out_stage_req-10])
            `MNT_OUT_FLIP(tb.dut.u_out.g_lane[j].u_qlane.u_check.shift_res_q[out_stage_req-10])
            `MNT_OUT_FLIP(tb.dut.u_out.g_lane[j].u_qlane.u_check.id_q[out_stage_req-10])
            `MNT_OUT_FLIP_BIT(tb.dut.u_out.g_lane[j].u_qlane.u_check.bad_q[out_stage_req-10])
          end
          17: begin
            `MNT_OUT_FLIP(tb.dut.u_out.g_lane[j].u_qlane.u_check.prod_res_q[7])
            `MNT_OUT_FLIP(tb.dut.u_out.g_lane[j].u_qlane.u_check.rem_res_s7)
            `MNT_OUT_FLIP_BIT(tb.dut.u_out.g_lane[j].u_qlane.u_check.round_q[7])
            `MNT_OUT_FLIP(tb.dut.u_out.g_lane[j].u_qlane.u_check.amount_q[7])
            `MNT_OUT_FLIP(tb.dut.u_out.g_lane[j].u_qlane.u_check.coarse_q[7])
            `MNT_OUT_FLIP_BIT(tb.dut.u_out.g_lane[j].u_qlane.u_check.sign_q[7])
            `MNT_OUT_FLIP_BIT(tb.dut.u_out.g_lane[j].u_qlane.u_check.shift_par_q[7])
            `MNT_OUT_FLIP(tb.dut.u_out.g_lane[j].u_qlane.u_check.id_q[7])
            `MNT_OUT_FLIP_BIT(tb.dut.u_out.g_lane[j].u_qlane.u_check.bad_q[7])
          end
          18: begin
            `MNT_OUT_FLIP(tb.dut.u_out.g_lane[j].u_qlane.u_check.part_res_s8)
            `MNT_OUT_FLIP_BIT(tb.dut.u_out.g_lane[j].u_qlane.u_check.round_q[8])
            `MNT_OUT_FLIP(tb.dut.u_out.g_lane[j].u_qlane.u_check.amount_q[8])
            `MNT_OUT_FLIP(tb.dut.u_out.g_lane[j].u_qlane.u_check.coarse_q[8])
            `MNT_OUT_FLIP_BIT(tb.dut.u_out.g_lane[j].u_qlane.u_check.sign_q[8])
            `MNT_OUT_FLIP_BIT(tb.dut.u_out.g_lane[j].u_qlane.u_check.shift_par_q[8])
            `MNT_OUT_FLIP(tb.dut.u_out.g_lane[j].u_qlane.u_check.id_q[8])
            `MNT_OUT_FLIP_BIT(tb.dut.u_out.g_lane[j].u_qlane.u_check.bad_q[8])
          end
          19: begin
            `MNT_OUT_FLIP(tb.dut.u_out.g_lane[j].u_qlane.u_check.byte_s9)
            `MNT_OUT_FLIP(tb.dut.u_out.g_lane[j].u_qlane.u_check.id_q[9])
            `MNT_OUT_FLIP_BIT(tb.dut.u_out.g_lane[j].u_qlane.u_check.bad_q[9])
          end
          default: ;
        endcase
        out_done = 1'b1;
      end

`ifndef VERILATOR
    always @(out_force_on)
      if (out_lane_req == j) begin
        case (out_unit_req)
          0: begin
            out_sum_force = tb.dut.u_out.g_lane[j].u_qlane.u_lane.sum ^ out_mask[32:0];
            force tb.dut.u_out.g_lane[j].u_qlane.u_lane.sum = out_sum_force;
          end
          1: begin
            out_product_force = tb.dut.u_out.g_lane[j].u_qlane.u_lane.product ^ out_mask;
            force tb.dut.u_out.g_lane[j].u_qlane.u_lane.product = out_product_force;
          end
          2: begin
            out_fine_force = tb.dut.u_out.g_lane[j].u_qlane.u_lane.fine ^ {1'b0, out_mask};
            force tb.dut.u_out.g_lane[j].u_qlane.u_lane.fine = out_fine_force;
          end
          default: ;
        endcase
        out_done = 1'b1;
      end

    always @(out_force_off)
      if (out_lane_req == j) begin
        release tb.dut.u_out.g_lane[j].u_qlane.u_lane.sum;
        release tb.dut.u_out.g_lane[j].u_qlane.u_lane.product;
        release tb.dut.u_out.g_lane[j].u_qlane.u_lane.fine;
      end
`endif
  end

  // one bit of a register of stage `stage` (1 to 9, or 11 to 19 for the lane check) of lane
  // `lane`, flipped while the stage holds a valid value; bits is the width of the stage's
  // registers together, old and now give the 128-bit window of the register that holds the bit
  task automatic out_lane_flip(int lane, int stage, int bit_index, output logic [127:0] old,
                               output logic [127:0] now, output int bits, output bit ok);
    bit found;
    out_wait_valid(stage > 10 ? stage - 10 : stage, found);
    out_lane_req = lane;
    out_stage_req = found ? stage : 0;
    out_index = bit_index;
    out_bits = 0;
    out_ok = 1'b0;
    out_done = 1'b0;
    out_old = '0;
    out_now = '0;
    ->out_lane_fire;
    fork
      wait (out_done);
      #1;
    join_any
    disable fork;
    old = out_old;
    now = out_now;
    bits = out_bits;
    ok = out_ok;
  endtask

  // The output of a lane's adder (unit 0, 33 bits), multiplier product into its register (unit 1,
  // 64 bits) or shifter (unit 2, 65 bits) XOR mask for `cycles` evaluations, each one taken by
  // the next stage. ok is 0 when no valid value came or the lane does not exist.
  task automatic out_lane_force(int lane, int unit, logic [63:0] xor_mask, int cycles,
                                output bit ok);
    bit found;
    ok = 1'b0;
`ifndef VERILATOR
    if (lane < 0 || lane >= OUT_HALF || unit < 0 || unit > 2) return;
    for (int done = 0; done < cycles; done++) begin
      out_wait_valid(unit == 0 ? 1 : (unit == 1 ? 5 : 7), found);
      if (!found) return;
      out_lane_req = lane;
      out_unit_req = unit;
      out_mask = xor_mask;
      out_done = 1'b0;
      ->out_force_on;
      wait (out_done);
      @(posedge tb.clk);
      #1;
      ->out_force_off;
      ok = 1'b1;
    end
`endif
  endtask

  // one bit of the raw word register while it holds a raw beat
  task automatic out_raw_flip(int bit_index, output logic [127:0] old, output logic [127:0] now,
                              output int bits, output bit ok);
    bit found;
    out_index = bit_index;
    out_bits = 0;
    out_ok = 1'b0;
    out_old = '0;
    out_now = '0;
    out_wait_valid(0, found);
    if (found) `MNT_OUT_FLIP(tb.dut.u_out.raw_data_s1)
    old = out_old;
    now = out_now;
    bits = out_bits;
    ok = out_ok;
  endtask

  // One bit of the beat sideband while it holds a valid value: field 0 a strobe (bit_index is the
  // channel, or the byte of a raw beat), 1 the request-last flag, 2 the half flag (the end-of-pixel
  // flag of a raw beat), 3 the tile-last flag. An int8 value is flipped in the first stage of the
  // lane sideband, a raw beat in the raw beat registers.
  task automatic out_meta_flip(int field, int bit_index, output logic [127:0] old,
                               output logic [127:0] now, output int bits, output bit ok);
    bit found;
    bit raw;
    raw = (tb.dut.u_out.cmd_cfg_raw_i === 1'b1);
    out_bits = 0;
    out_ok = 1'b0;
    out_old = '0;
    out_now = '0;
    out_wait_valid(raw ? 0 : 1, found);
    if (found && raw) begin
      out_index = bit_index;
      case (field)
        0: `MNT_OUT_FLIP(tb.dut.u_out.raw_strb_s1)
        1: `MNT_OUT_FLIP_BIT(tb.dut.u_out.raw_last_s1)
        2: `MNT_OUT_FLIP_BIT(tb.dut.u_out.raw_end_s1)
        3: `MNT_OUT_FLIP_BIT(tb.dut.u_out.raw_tile_last_s1)
        default: ;
      endcase
    end else if (found) begin
      case (field)
        0: out_index = bit_index;
        1: out_index = N + 1;
        2: out_index = N;
        3: out_index = N + 2;
        default: out_index = -1;
      endcase
      `MNT_OUT_FLIP(tb.dut.u_out.int_meta_q[1])
    end
    old = out_old;
    now = out_now;
    bits = out_bits;
    ok = out_ok;
  endtask

  // One bit of a stored parameter of output channel `channel` (0 bias, 1 multiplier, 2 shift),
  // flipped at once and without its code. Channel c of any k-group g = c / N sits in buffer g mod
  // 2 at position c mod N. old and now are the 32-bit value, or the 6-bit shift.
  task automatic out_param_flip(int field, int channel, int bit_index, output logic [127:0] old,
                                output logic [127:0] now);
    int position;
    int slot;
    int buffer;
    buffer = (channel / N) % 2;
    position = channel % N;
    slot = buffer * 4 + position / OUT_QUARTER;
    old = '0;
    now = '0;
    case (field)
      0: begin
        old = 128'(tb.dut.u_out.u_param.bias_q[slot][(position%OUT_QUARTER)*32+:32]);
        now = old ^ (128'(1) << bit_index);
`ifndef VERILATOR
        tb.dut.u_out.u_param.bias_q[slot][(position%OUT_QUARTER)*32+:32] = now[31:0];
`endif
      end
      1: begin
        old = 128'(tb.dut.u_out.u_param.mult_q[slot][(position%OUT_QUARTER)*32+:32]);
        now = old ^ (128'(1) << bit_index);
`ifndef VERILATOR
        tb.dut.u_out.u_param.mult_q[slot][(position%OUT_QUARTER)*32+:32] = now[31:0];
`endif
      end
      2: begin
        old = 128'(tb.dut.u_out.u_param.shift_q[buffer][position*6+:6]);
        now = old ^ (128'(1) << bit_index);
`ifndef VERILATOR
        tb.dut.u_out.u_param.shift_q[buffer][position*6+:6] = now[5:0];
`endif
      end
      default: ;
    endcase
`ifdef VERILATOR
    now = old;
`endif
  endtask

  // width of each register that out_walk_flip walks through, in its order
  function automatic int out_walk_width(int part);
    case (part)
      0: return $bits(tb.dut.u_out.u_walk.act_pixel_q);
      1: return $bits(tb.dut.u_out.u_walk.act_left_q);
      2: return $bits(tb.dut.u_out.u_walk.act_addr_q);
      3: return $bits(tb.dut.u_out.u_walk.act_row_next_q);
      4: return $bits(tb.dut.u_out.u_walk.open_addr_q);
      5: return $bits(tb.dut.u_out.u_walk.act_kgroup_q);
      default: return $bits(tb.dut.u_out.u_walk.next_kgroup_q);
    endcase
  endfunction

  // One bit of the output walk's registers, flipped at the first negative edge from the call on at
  // which the register holds a job: field 0 the pixel count (the pixel index act_pixel_q, then the
  // pixels left act_left_q), 1 the address (act_addr_q, act_row_next_q, open_addr_q), 2 the
  // k-group (act_kgroup_q of the walked job, then next_kgroup_q of the waiting one). ok is 0 when
  // the bit does not exist or no job came within OUT_WAIT_MAX cycles.
  task automatic out_walk_flip(int field, int bit_index, output logic [127:0] old,
                               output logic [127:0] now, output bit ok);
    bit waiting;
    bit found;
    int bits;
    case (field)
      0: bits = $bits(tb.dut.u_out.u_walk.act_pixel_q) + $bits(tb.dut.u_out.u_walk.act_left_q);
      1:
      bits = $bits(tb.dut.u_out.u_walk.act_addr_q) + $bits(tb.dut.u_out.u_walk.act_row_next_q) +
          $bits(tb.dut.u_out.u_walk.open_addr_q);
      2: bits = $bits(tb.dut.u_out.u_walk.act_kgroup_q) + $bits(tb.dut.u_out.u_walk.next_kgroup_q);
      default: bits = 0;
    endcase
    old = '0;
    now = '0;
    ok = 1'b0;
    if (bit_index < 0 || bit_index >= bits) return;
    waiting = field == 2 && bit_index >= $bits(tb.dut.u_out.u_walk.act_kgroup_q);
    found = 1'b0;
    for (int cycle = 0; cycle < OUT_WAIT_MAX && !found; cycle++) begin
      @(negedge tb.clk);
      if (waiting) found = (tb.dut.u_out.u_walk.next_valid_q === 1'b1);
      else found = (tb.dut.u_out.u_walk.act_valid_q === 1'b1);
    end
    if (!found) return;
    out_index = bit_index;
    out_bits = 0;
    out_ok = 1'b0;
    out_old = '0;
    out_now = '0;
    case (field)
      0: begin
        `MNT_OUT_FLIP(tb.dut.u_out.u_walk.act_pixel_q)
        `MNT_OUT_FLIP(tb.dut.u_out.u_walk.act_left_q)
      end
      1: begin
        `MNT_OUT_FLIP(tb.dut.u_out.u_walk.act_addr_q)
        `MNT_OUT_FLIP(tb.dut.u_out.u_walk.act_row_next_q)
        `MNT_OUT_FLIP(tb.dut.u_out.u_walk.open_addr_q)
      end
      2: begin
        `MNT_OUT_FLIP(tb.dut.u_out.u_walk.act_kgroup_q)
        `MNT_OUT_FLIP(tb.dut.u_out.u_walk.next_kgroup_q)
      end
      default: ;
    endcase
    old = out_old;
    now = out_now;
    ok  = out_ok;
  endtask

  // The write of parameter beat `beat` (0 to 3 bias, 4 to 7 multiplier, 8 shift) of the next load
  // that starts after the call is suppressed for both the value and its code, as a lost write
  // enable would. Verilator refuses the force, so there nothing is suppressed.
  task automatic out_param_write_drop(int beat);
    bit found;
    found = 1'b0;
    for (int cycle = 0; cycle < OUT_WAIT_MAX * 10 && !found; cycle++) begin
      @(negedge tb.clk);
      found = (tb.dut.u_out.u_param.accept === 1'b1);
    end
    if (!found) return;
    found = 1'b0;
    for (int cycle = 0; cycle < OUT_WAIT_MAX && !found; cycle++) begin
      @(negedge tb.clk);
      found = (tb.dut.u_out.u_param.beat === 1'b1 && int'(tb.dut.u_out.u_param.beat_q) == beat);
    end
    if (!found) return;
`ifndef VERILATOR
    if (beat < 4) force tb.dut.u_out.u_param.bias_write = 1'b0;
    else if (beat < 8) force tb.dut.u_out.u_param.mult_write = 1'b0;
    else force tb.dut.u_out.u_param.shift_write = 1'b0;
    @(posedge tb.clk);
    #1;
    release tb.dut.u_out.u_param.bias_write;
    release tb.dut.u_out.u_param.mult_write;
    release tb.dut.u_out.u_param.shift_write;
`endif
  endtask

  `undef MNT_OUT_FLIP
  `undef MNT_OUT_FLIP_BIT


  // The feeder's tile-last report as the command processor sees it, changed for one report.
  // tile_fed_drop(1) holds the next report low and counts it in tile_fed_dropped once done, and
  // tile_fed_drop(0) withdraws a drop that has not been made.
  bit fed_drop_armed;
  int tile_fed_dropped;
  logic fed_bank_forced;

  task automatic tile_fed_drop(bit on);
    fed_drop_armed = on;
  endtask

  always @(negedge tb.clk) begin
    if (fed_drop_armed && tb.dut.act_cmd_tile_fed === 1'b1) begin
      fed_drop_armed = 1'b0;
      force tb.dut.act_cmd_tile_fed = 1'b0;
      @(negedge tb.clk);
      release tb.dut.act_cmd_tile_fed;
      tile_fed_dropped++;
    end
  end

  // the bank of the next report, inverted for its one cycle
  task automatic tile_fed_bank_flip();
    @(negedge tb.clk iff tb.dut.act_cmd_tile_fed === 1'b1);
    fed_bank_forced = !tb.dut.act_cmd_tile_fed_bank;
    force tb.dut.act_cmd_tile_fed_bank = fed_bank_forced;
    @(negedge tb.clk);
    release tb.dut.act_cmd_tile_fed_bank;
  endtask

  // the first copy of the configuration check's enable, deposited; Verilator refuses the write,
  // so there the task flips nothing and returns old equal to now
  task automatic cfg_live_flip(output logic old, output logic now);
    old = tb.dut.u_cmd.u_desc.u_par.live_q[0];
    now = old;
`ifndef VERILATOR
    now = !old;
    tb.dut.u_cmd.u_desc.u_par.live_q[0] = now;
`endif
  endtask

  `undef MNT_FLIP

  // Write buffer and the DMA's write data register. A Verilator build refuses testbench writes
  // into registers that the design assigns, so there a flip is made only in the buffer memory and
  // at the write data port, and ok is 0 otherwise.

  localparam int BUF_DATA = 0;
  localparam int BUF_STROBE = 1;
  localparam int BUF_LAST = 2;
  localparam int BUF_CODE = 3;
  localparam int BEAT_W = 8 * N + N + 1 + N + 1;
  localparam int BUF_DEPTH = 2 * AXI_LEN_MAX;

  // field of a buffered beat as {lsb, width}
  function automatic int buf_field_lsb(int field);
    case (field)
      BUF_DATA: return 0;
      BUF_STROBE: return 8 * N;
      BUF_LAST: return 9 * N;
      default: return 9 * N + 1;
    endcase
  endfunction

  function automatic int buf_field_width(int field);
    case (field)
      BUF_DATA: return 8 * N;
      BUF_STROBE: return N;
      BUF_LAST: return 1;
      BUF_CODE: return N + 1;
      default: return 0;
    endcase
  endfunction

  // One bit of a beat that waits in the write buffer, at the negative edge of the call. The beat
  // is the oldest one still in the buffer memory, or the first head register when the memory
  // holds none that is not already read. ok is 0 when the buffer holds no beat.
  task automatic out_buf_flip(int field, int bit_index, output logic [127:0] old,
                              output logic [127:0] now, output bit ok);
    logic [BEAT_W-1:0] beat;
    logic [1023:0] wide;
    int lsb;
    int width;
    int slot;
    bit in_memory;
    ok = 1'b0;
    old = '0;
    now = '0;
    lsb = buf_field_lsb(field);
    width = buf_field_width(field);
    if (bit_index < 0 || bit_index >= width) return;
    in_memory = tb.dut.u_out.u_wr.u_beat_fifo.wr_ptr != tb.dut.u_out.u_wr.u_beat_fifo.rd_ptr;
    if (in_memory) begin
      slot = int'(tb.dut.u_out.u_wr.u_beat_fifo.rd_ptr) % BUF_DEPTH;
      beat = tb.dut.u_out.u_wr.u_beat_fifo.u_ram.mem[slot];
    end else begin
`ifdef VERILATOR
      return;
`else
      if (tb.dut.u_out.u_wr.u_beat_fifo.head_cnt == 0) return;
      beat = tb.dut.u_out.u_wr.u_beat_fifo.head0_q;
`endif
    end
    wide = 1024'(beat >> lsb) & ((1024'(1) << width) - 1);
    old = 128'(wide >> (bit_index / 128 * 128));
    beat[lsb+bit_index] = !beat[lsb+bit_index];
    wide = 1024'(beat >> lsb) & ((1024'(1) << width) - 1);
    now = 128'(wide >> (bit_index / 128 * 128));
    if (in_memory) tb.dut.u_out.u_wr.u_beat_fifo.u_ram.mem[slot] = beat;
`ifndef VERILATOR
    else tb.dut.u_out.u_wr.u_beat_fifo.head0_q = beat;
`endif
    ok = 1'b1;
  endtask

  localparam int WREG_DATA = 0;
  localparam int WREG_STROBE = 1;
  localparam int WREG_TAKE_MAX = 100000;

  // the beat at the DMA's client port, forced for the one edge that takes it
  logic [8*N-1:0] wd_data_forced;
  logic [  N-1:0] wd_strb_forced;

  // One bit of the DMA's write data register. With while_presented set, the register is flipped
  // at the negative edge of the call while its beat waits for WREADY, and ok is 0 when no beat
  // waits. Otherwise the bit is flipped at the register's input, at the first negative edge after
  // the call that is followed by a take, within WREG_TAKE_MAX cycles.
  task automatic dma_wreg_flip(int field, int bit_index, bit while_presented,
                               output logic [127:0] old, output logic [127:0] now, output bit ok);
    int width;
    int n;
    ok = 1'b0;
    old = '0;
    now = '0;
    width = (field == WREG_DATA) ? 8 * N : (field == WREG_STROBE) ? N : 0;
    if (bit_index < 0 || bit_index >= width) return;
    if (while_presented) begin
`ifndef VERILATOR
      if (tb.dut.u_dma.u_wr.w_valid !== 1'b1 || tb.dut.axi_wready_i !== 1'b0) return;
      if (field == WREG_DATA) begin
        old = 128'(tb.dut.u_dma.u_wr.w_data_q >> (bit_index / 128 * 128));
        tb.dut.u_dma.u_wr.w_data_q[bit_index] = !tb.dut.u_dma.u_wr.w_data_q[bit_index];
        now = 128'(tb.dut.u_dma.u_wr.w_data_q >> (bit_index / 128 * 128));
      end else begin
        old = 128'(tb.dut.u_dma.u_wr.w_strb_q);
        tb.dut.u_dma.u_wr.w_strb_q[bit_index] = !tb.dut.u_dma.u_wr.w_strb_q[bit_index];
        now = 128'(tb.dut.u_dma.u_wr.w_strb_q);
      end
      ok = 1'b1;
`endif
      return;
    end
    n = 0;
    do begin
      @(negedge tb.clk);
      n++;
    end while (tb.dut.u_dma.u_wr.send_go !== 1'b1 && n < WREG_TAKE_MAX);
    if (tb.dut.u_dma.u_wr.send_go !== 1'b1) return;
    wd_data_forced = tb.dut.out_dma_wd_data;
    wd_strb_forced = tb.dut.out_dma_wd_strb;
    if (field == WREG_DATA) begin
      old = 128'(wd_data_forced >> (bit_index / 128 * 128));
      wd_data_forced[bit_index] = !wd_data_forced[bit_index];
      now = 128'(wd_data_forced >> (bit_index / 128 * 128));
    end else begin
      old = 128'(wd_strb_forced);
      wd_strb_forced[bit_index] = !wd_strb_forced[bit_index];
      now = 128'(wd_strb_forced);
    end
    force tb.dut.out_dma_wd_data = wd_data_forced;
    force tb.dut.out_dma_wd_strb = wd_strb_forced;
    @(negedge tb.clk);
    release tb.dut.out_dma_wd_data;
    release tb.dut.out_dma_wd_strb;
    ok = 1'b1;
  endtask

  localparam int WCTL_VALID = 0;
  localparam int WCTL_LAST = 1;
  localparam int WCTL_COUNT = 2;
  localparam int WCTL_AW_VALID = 3;
  localparam int WCTL_AW_LEN = 4;
  localparam int WCTL_SEND_PTR = 5;
  localparam int WCTL_SEND_LEN = 6;

`ifndef VERILATOR
  `define MNT_VOTE_FLIP(target) \
    begin \
      if (bit_index < $bits(target.copy_q[0])) begin \
        target.copy_q[copy][bit_index] = !target.copy_q[copy][bit_index]; \
        ok = 1'b1; \
      end \
    end
`endif

  // One bit of one of the three copies of a voted register of the DMA's write side, flipped at
  // the time of the call: WVALID, WLAST, the send count, AWVALID, the AW length, the send pointer
  // or the length of the burst whose beats are being sent. The other two copies outvote it. In
  // a Verilator build the write is refused and ok is 0.
  task automatic dma_wctl_flip(int field, int copy, int bit_index, output bit ok);
`ifndef VERILATOR
    int slot;
`endif
    ok = 1'b0;
    if (copy < 0 || copy > 2 || bit_index < 0) return;
`ifndef VERILATOR
    slot = int'(tb.dut.u_dma.u_wr.queue_send[3:0]);
    case (field)
      WCTL_VALID: `MNT_VOTE_FLIP(tb.dut.u_dma.u_wr.u_w_valid)
      WCTL_LAST: `MNT_VOTE_FLIP(tb.dut.u_dma.u_wr.u_w_last)
      WCTL_COUNT: `MNT_VOTE_FLIP(tb.dut.u_dma.u_wr.u_send_cnt)
      WCTL_AW_VALID: `MNT_VOTE_FLIP(tb.dut.u_dma.u_wr.u_aw_valid)
      WCTL_AW_LEN: `MNT_VOTE_FLIP(tb.dut.u_dma.u_wr.u_aw_len)
      WCTL_SEND_PTR: `MNT_VOTE_FLIP(tb.dut.u_dma.u_wr.u_queue_send)
      WCTL_SEND_LEN:
      case (slot)
        0: `MNT_VOTE_FLIP(tb.dut.u_dma.u_wr.g_len[0].u_len)
        1: `MNT_VOTE_FLIP(tb.dut.u_dma.u_wr.g_len[1].u_len)
        2: `MNT_VOTE_FLIP(tb.dut.u_dma.u_wr.g_len[2].u_len)
        3: `MNT_VOTE_FLIP(tb.dut.u_dma.u_wr.g_len[3].u_len)
        4: `MNT_VOTE_FLIP(tb.dut.u_dma.u_wr.g_len[4].u_len)
        5: `MNT_VOTE_FLIP(tb.dut.u_dma.u_wr.g_len[5].u_len)
        6: `MNT_VOTE_FLIP(tb.dut.u_dma.u_wr.g_len[6].u_len)
        7: `MNT_VOTE_FLIP(tb.dut.u_dma.u_wr.g_len[7].u_len)
        8: `MNT_VOTE_FLIP(tb.dut.u_dma.u_wr.g_len[8].u_len)
        9: `MNT_VOTE_FLIP(tb.dut.u_dma.u_wr.g_len[9].u_len)
        10: `MNT_VOTE_FLIP(tb.dut.u_dma.u_wr.g_len[10].u_len)
        11: `MNT_VOTE_FLIP(tb.dut.u_dma.u_wr.g_len[11].u_len)
        12: `MNT_VOTE_FLIP(tb.dut.u_dma.u_wr.g_len[12].u_len)
        13: `MNT_VOTE_FLIP(tb.dut.u_dma.u_wr.g_len[13].u_len)
        14: `MNT_VOTE_FLIP(tb.dut.u_dma.u_wr.g_len[14].u_len)
        default: `MNT_VOTE_FLIP(tb.dut.u_dma.u_wr.g_len[15].u_len)
      endcase
      default: ;
    endcase
`endif
  endtask

  localparam int WREQ_VALID = 0;
  localparam int WREQ_FIFO_WR = 1;
  localparam int WREQ_FIFO_RD = 2;
  localparam int WREQ_OWED = 3;

  // One bit of the first of the three copies of a voted register of the output stage's request
  // path, flipped at the time of the call: the presented request's valid, the write or read
  // pointer of the request queue, or the count of beats owed to taken requests. The other two
  // copies outvote it. In a Verilator build the write is refused and ok is 0.
  task automatic out_wreq_flip(int field, int bit_index, output bit ok);
`ifndef VERILATOR
    int ptr_w;
    int copy;
    copy = 0;
    ptr_w = $bits(tb.dut.u_out.u_wr.u_req_fifo.wr_ptr);
`endif
    ok = 1'b0;
    if (bit_index < 0) return;
`ifndef VERILATOR
    case (field)
      WREQ_VALID: `MNT_VOTE_FLIP(tb.dut.u_out.u_wr.u_wr_valid)
      WREQ_FIFO_WR, WREQ_FIFO_RD:
      if (bit_index < ptr_w) begin
        bit_index = bit_index + (field == WREQ_FIFO_RD ? ptr_w : 0);
        `MNT_VOTE_FLIP(tb.dut.u_out.u_wr.u_req_fifo.u_ctl)
      end
      WREQ_OWED: `MNT_VOTE_FLIP(tb.dut.u_out.u_wr.u_owed)
      default: ;
    endcase
`endif
  endtask

  // One bit of the first copy of the write buffer's voted write or read pointer, flipped at the
  // time of the call. In a Verilator build the write is refused and ok is 0.
  task automatic out_buf_ptr_flip(bit read_side, int bit_index, output bit ok);
`ifndef VERILATOR
    int ptr_w;
    int copy;
    copy = 0;
    ptr_w = $bits(tb.dut.u_out.u_wr.u_beat_fifo.wr_ptr);
`endif
    ok = 1'b0;
    if (bit_index < 0) return;
`ifndef VERILATOR
    if (bit_index < ptr_w) begin
      bit_index = bit_index + (read_side ? ptr_w : 0);
      `MNT_VOTE_FLIP(tb.dut.u_out.u_wr.u_beat_fifo.u_ctl)
    end
`endif
  endtask

`ifndef VERILATOR
  `undef MNT_VOTE_FLIP
`endif

  // the bound checkers of the output stage and the DMA, whose beat code and write data
  // assertions a flip above breaks on purpose
  task automatic wbuf_checks(bit on);
    if (on) begin
      $asserton(0, tb.dut.u_out);
      $asserton(0, tb.dut.u_dma);
    end else begin
      $assertoff(0, tb.dut.u_out);
      $assertoff(0, tb.dut.u_dma);
    end
  endtask

endmodule

// hierarchical reads and deposits into the design for the fault classes
module mnt_tb_inject #(
    parameter integer N = 8
) ();
  import mnt_tb_pkg::*;

  `include "mnt_params.vh"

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

  // syndrome copies a (row 0) and b (row 1), and the row checker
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
          {SITE_SYN_ROW_SYN, 1'b0} : `MNT_TOUCH(tb.dut.u_acc.u_syn_a.g_row[k].row_syn_q)
          {SITE_SYN_ROW_SYN, 1'b1} : `MNT_TOUCH(tb.dut.u_acc.u_syn_b.g_row[k].row_syn_q)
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
endmodule

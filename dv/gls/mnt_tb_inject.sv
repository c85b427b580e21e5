// injection into the netlist is refused, because its registers carry no names from the RTL
module mnt_tb_inject #(
    parameter integer N = 8
) ();

  task automatic touch(input int s, input int r, input int c, input int a, input bit wr,
                       input logic [31:0] v, output logic [31:0] old, output int bits,
                       output bit ok);
    $error("gate level: no injection site for site %0d", s);
    old  = '0;
    bits = 0;
    ok   = 1'b0;
  endtask

  task automatic corrupt_read(int lane, int bit_index, output logic [31:0] old,
                              output logic [31:0] now);
    $error("gate level: no injection on the bank read port");
    old = '0;
    now = '0;
  endtask

  // the netlist has no bound checkers to switch
  task automatic array_checks(bit on);
  endtask

  task automatic feed_checks(bit on);
  endtask

  task automatic wgt_checks(bit on);
  endtask

  // forces and deposits of the fault and upset tests
  task automatic checker_flag(bit from_array, bit bank);
    $error("gate level: no checker-fault flag to force");
  endtask

  task automatic hold_tile_end(bit on);
    $error("gate level: no tile end to hold");
  endtask

  task automatic hold_shadow_ready(bit on);
    $error("gate level: no shadow ready to hold");
  endtask

  task automatic hold_lane_pixel(bit on);
    $error("gate level: no lane pixel to hold");
  endtask

  task automatic hold_drain_bank(bit on);
    $error("gate level: no drain bank select to hold");
  endtask

  task automatic feed_flip(int field, bit whole, output logic [4:0] old, output logic [4:0] now);
    $error("gate level: no feeder flag to flip");
    old = '0;
    now = '0;
  endtask

  function automatic int bank_owner(int bank);
    $error("gate level: no bank table to read");
    return 0;
  endfunction

  function automatic int record_depth();
    $error("gate level: no pass record to read");
    return 1;
  endfunction

  function automatic int record_width(int field);
    $error("gate level: no pass record to read");
    return 0;
  endfunction

  function automatic int record_pointer(int field);
    $error("gate level: no pass record to read");
    return 0;
  endfunction

  task automatic record_flip(int field, int index, int bit_index, output logic [127:0] old,
                             output logic [127:0] now, output int bits, output bit ok);
    $error("gate level: no pass record to flip");
    old  = '0;
    now  = '0;
    bits = 0;
    ok   = 1'b0;
  endtask

  function automatic int load_width(int field);
    $error("gate level: no load state to read");
    return 0;
  endfunction

  function automatic int load_phase();
    $error("gate level: no load state to read");
    return 0;
  endfunction

  function automatic bit load_commit();
    $error("gate level: no load state to read");
    return 1'b0;
  endfunction

  function automatic bit store_write(output int slot);
    $error("gate level: no weight store port to read");
    slot = 0;
    return 1'b0;
  endfunction

  task automatic load_flip(int field, int bit_index, output logic [63:0] old,
                           output logic [63:0] now, output int bits, output bit ok);
    $error("gate level: no load state to flip");
    old  = '0;
    now  = '0;
    bits = 0;
    ok   = 1'b0;
  endtask

  task automatic verdict_bank_flip(output logic old);
    $error("gate level: no verdict bank to flip");
    old = 1'b0;
  endtask

  task automatic bank_state_flip(bit bank, int bit_index, output logic [1:0] old,
                                 output logic [1:0] now);
    $error("gate level: no bank table to flip");
    old = '0;
    now = '0;
  endtask

  task automatic bank_origin_flip(int bit_index, output int bank, output logic [31:0] old,
                                  output logic [31:0] now);
    $error("gate level: no bank record to flip");
    bank = 0;
    old  = '0;
    now  = '0;
  endtask

  function automatic int bank_fed(bit second);
    $error("gate level: no bank table to read");
    return -1;
  endfunction

  function automatic int bank_drain_waiting();
    $error("gate level: no bank table to read");
    return -1;
  endfunction

  task automatic bank_flag_flip(int bank, bit noclean, output logic old, output logic now);
    $error("gate level: no bank record to flip");
    old = 1'b0;
    now = 1'b0;
  endtask

  function automatic int groups_released();
    $error("gate level: no scheduler state to read");
    return 0;
  endfunction

  function automatic int nest_tile_width();
    $error("gate level: no loop nest to read");
    return 0;
  endfunction

  task automatic nest_tile_flip(int bit_index, output logic [31:0] old, output logic [31:0] now);
    $error("gate level: no loop nest to flip");
    old = '0;
    now = '0;
  endtask

  function automatic logic [5:0] overlap_state();
    $error("gate level: no accumulator or feeder state to read");
    return '0;
  endfunction

  task automatic seq2_count_flip(int bit_index, output logic [15:0] old, output logic [15:0] now,
                                 output bit ok);
    $error("gate level: no sequence count to flip");
    old = '0;
    now = '0;
    ok  = 1'b0;
  endtask

  function automatic int side_mid_bank();
    $error("gate level: no sideband line to read");
    return -1;
  endfunction

  task automatic side_bank_mid_flip(output bit ok);
    $error("gate level: no sideband bank to flip");
    ok = 1'b0;
  endtask

  function automatic bit acc_bank_draining(int bank);
    $error("gate level: no drain state to read");
    return 1'b0;
  endfunction

  task automatic skew_flip(int row, int position, int bit_index, output logic [7:0] old,
                           output logic [7:0] now);
    $error("gate level: no skew register to flip");
    old = '0;
    now = '0;
  endtask

  function automatic bit load_open();
    $error("gate level: no load state to read");
    return 1'b0;
  endfunction

  function automatic bit load_done_bit();
    $error("gate level: no load state to read");
    return 1'b0;
  endfunction

  function automatic int load_left();
    $error("gate level: no load state to read");
    return 0;
  endfunction

  task automatic load_done_flip(output logic old, output logic now);
    $error("gate level: no done register to flip");
    old = 1'b0;
    now = 1'b0;
  endtask

  function automatic bit cause_fail();
    $error("gate level: no command processor wire to read");
    return 1'b0;
  endfunction

  function automatic bit cause_abort();
    $error("gate level: no command processor wire to read");
    return 1'b0;
  endfunction

  function automatic bit cause_bus();
    $error("gate level: no command processor wire to read");
    return 1'b0;
  endfunction

  function automatic bit cmd_busy();
    $error("gate level: no command processor register to read");
    return 1'b0;
  endfunction

  function automatic int retry_width(int field);
    $error("gate level: no retry records to read");
    return 0;
  endfunction

  function automatic int retry_stored();
    $error("gate level: no retry records to read");
    return 0;
  endfunction

  function automatic bit retry_head();
    $error("gate level: no retry records to read");
    return 1'b0;
  endfunction

  function automatic int drain_level();
    $error("gate level: no drain records to read");
    return 0;
  endfunction

  function automatic bit drain_read();
    $error("gate level: no drain records to read");
    return 1'b0;
  endfunction

  function automatic bit drain_fault_read();
    $error("gate level: no drain records to read");
    return 1'b0;
  endfunction

  task automatic retry_flip(int field, int bit_index, output logic [127:0] old,
                            output logic [127:0] now, output int bits, output bit ok);
    $error("gate level: no retry or drain record to flip");
    old  = '0;
    now  = '0;
    bits = 0;
    ok   = 1'b0;
  endtask

  function automatic int cfg_width(int field);
    $error("gate level: no layer configuration to read");
    return 0;
  endfunction

  function automatic bit cfg_live();
    $error("gate level: no layer configuration to read");
    return 1'b0;
  endfunction

  task automatic cfg_flip(int field, int bit_index, output logic [63:0] old,
                          output logic [63:0] now, output int bits, output bit ok);
    $error("gate level: no layer configuration to flip");
    old  = '0;
    now  = '0;
    bits = 0;
    ok   = 1'b0;
  endtask

  task automatic dma_flip(int field, int bit_index, output logic [31:0] addr, output logic [3:0] len);
    $error("gate level: no dma request to flip");
    addr = '0;
    len  = '0;
  endtask

  task automatic out_buf_flip(int field, int bit_index, output logic [127:0] old,
                              output logic [127:0] now, output bit ok);
    $error("gate level: no write buffer beat to flip");
    old = '0;
    now = '0;
    ok  = 1'b0;
  endtask

  task automatic dma_wreg_flip(int field, int bit_index, bit while_presented,
                               output logic [127:0] old, output logic [127:0] now, output bit ok);
    $error("gate level: no write data register to flip");
    old = '0;
    now = '0;
    ok  = 1'b0;
  endtask

  task automatic dma_wctl_flip(int field, int copy, int bit_index, output bit ok);
    $error("gate level: no voted register copy to flip");
    ok = 1'b0;
  endtask

  task automatic out_wreq_flip(int field, int bit_index, output bit ok);
    $error("gate level: no voted request register copy to flip");
    ok = 1'b0;
  endtask

  task automatic out_buf_ptr_flip(bit read_side, int bit_index, output bit ok);
    $error("gate level: no write buffer pointer copy to flip");
    ok = 1'b0;
  endtask

  task automatic wbuf_checks(bit on);
  endtask

  task automatic out_checks(bit on);
  endtask

  task automatic out_param_flip(int field, int channel, int bit_index, output logic [127:0] old,
                                output logic [127:0] now);
    $error("gate level: no output parameter to flip");
    old = '0;
    now = '0;
  endtask

  task automatic out_lane_flip(int lane, int stage, int bit_index, output logic [127:0] old,
                               output logic [127:0] now, output int bits, output bit ok);
    $error("gate level: no lane register to flip");
    old  = '0;
    now  = '0;
    bits = 0;
    ok   = 1'b0;
  endtask

  task automatic out_lane_force(int lane, int unit, logic [63:0] xor_mask, int cycles,
                                output bit ok);
    $error("gate level: no lane unit to force");
    ok = 1'b0;
  endtask

  task automatic out_raw_flip(int bit_index, output logic [127:0] old, output logic [127:0] now,
                              output int bits, output bit ok);
    $error("gate level: no raw word register to flip");
    old  = '0;
    now  = '0;
    bits = 0;
    ok   = 1'b0;
  endtask

  task automatic out_meta_flip(int field, int bit_index, output logic [127:0] old,
                               output logic [127:0] now, output int bits, output bit ok);
    $error("gate level: no beat sideband to flip");
    old  = '0;
    now  = '0;
    bits = 0;
    ok   = 1'b0;
  endtask

  int tile_fed_dropped;

  task automatic tile_fed_drop(bit on);
    if (on) $error("gate level: no tile report to drop");
  endtask

  task automatic tile_fed_bank_flip();
    $error("gate level: no tile report to flip");
  endtask

  task automatic cfg_live_flip(output logic old, output logic now);
    $error("gate level: no layer configuration to flip");
    old = 1'b0;
    now = 1'b0;
  endtask

  function automatic int out_walk_width(int part);
    return 0;
  endfunction

  task automatic out_walk_flip(int field, int bit_index, output logic [127:0] old,
                               output logic [127:0] now, output bit ok);
    $error("gate level: no output walk register to flip");
    old = '0;
    now = '0;
    ok  = 1'b0;
  endtask

  task automatic out_param_write_drop(int beat);
    $error("gate level: no parameter write to drop");
  endtask

endmodule

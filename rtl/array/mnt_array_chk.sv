module mnt_array_chk #(
    parameter int N = 32
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [        8*N-1:0] act_arr_data_i,
    input logic                   act_arr_valid_i,
    input logic                   act_arr_pass_first_i,
    input logic                   act_arr_tile_first_i,
    input logic                   act_arr_tile_last_i,
    input logic                   act_arr_bank_i,
    input logic [$clog2(8*N)-1:0] act_arr_pixel_i,
    input logic [            1:0] act_arr_tag_i,
    input logic                   act_arr_isum_valid_i,

    input logic                 wgt_arr_sh_valid_i,
    input logic [$clog2(N)-1:0] wgt_arr_sh_row_i,
    input logic [          1:0] wgt_arr_sh_tag_i,

    input logic [16+$clog2(N)-1:0] arr_acc_lane0_psum,
    input logic                    arr_acc_valid_o,
    input logic                    arr_acc_pass_first_o,
    input logic                    arr_acc_tile_first_o,
    input logic                    arr_acc_tile_last_o,
    input logic                    arr_acc_bank_o,
    input logic [ $clog2(8*N)-1:0] arr_acc_pixel_o,
    input logic                    arr_acc_end_valid_o,
    input logic                    arr_acc_end_bank_o,

    input logic       arr_acc_fault_valid_o,
    input logic       arr_acc_fault_bank_o,
    input logic [3:0] arr_acc_fault_src_o,

    input logic exit_isum_take,
    input logic exit_lost,
    input logic exit_full,
    input logic arr_idle_o,
    input logic seq_bad,
    input logic head_unowned,
    input logic record_ok,
    input logic record_write,
    input logic [$clog2((2*N+1)/16+2)-1:0] record_index,
    input logic [2*N+1:0] record_valid,
    input logic [(2*N+2)*$clog2((2*N+1)/16+2)-1:0] record_line
);

  // shared sizes and codes, only some are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "mnt_params.vh"
  `include "mnt_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int AGE_MAX = 1 << 16;
  localparam int SIDE_DEPTH = ARR_OUT_LAT + N;
  localparam int IDLE_LAT = 2 * N + 8;
  localparam int REC_IDX_W = $clog2((2 * N + 1) / 16 + 2);

  // cycles since the last input pixel, and whether a pixel in flight names the record written
  int   quiet;
  logic record_named;

  always_comb begin
    record_named = 1'b0;
    for (int i = 0; i < SIDE_DEPTH; i++) begin
      if (record_valid[i] && record_line[i*REC_IDX_W+:REC_IDX_W] == record_index) begin
        record_named = 1'b1;
      end
    end
  end

  // sideband of the previous cycle
  logic valid_q;
  logic tile_first_q;
  logic tile_last_q;
  logic bank_q;
  logic [PIX_W-1:0] pixel_q;
  logic [1:0] tag_q;
  logic sh_valid_q;
  logic [LOG_N-1:0] sh_row_q;
  logic [1:0] sh_tag_q;

  // ages of the last pass start and the last shadow load, and the delayed valid per row
  int pass_age;
  int load_age;
  logic loaded_q;
  logic [1:0] load_tag_q;
  logic [ARR_OUT_LAT-1:0] valid_hist_q;
  logic [SIDE_DEPTH-1:0] end_hist_q;
  logic [SIDE_DEPTH-1:0] end_bank_hist_q;
  int warm;

  // assertions run from the cycle after reset. The synchronized reset can power up low without
  // an edge, and then every flop keeps its power-up value until the first clock edge, whose
  // sampled values only the reset level masks.
  logic live_q;
  wire live = live_q && rst_ni;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      tile_first_q <= 1'b0;
      tile_last_q <= 1'b0;
      bank_q <= 1'b0;
      pixel_q <= '0;
      tag_q <= '0;
      sh_valid_q <= 1'b0;
      sh_row_q <= '0;
      sh_tag_q <= '0;
      pass_age <= AGE_MAX;
      load_age <= AGE_MAX;
      loaded_q <= 1'b0;
      load_tag_q <= '0;
      valid_hist_q <= '0;
      end_hist_q <= '0;
      end_bank_hist_q <= '0;
      warm <= 0;
      quiet <= 0;
      live_q <= 1'b0;
    end else begin
      valid_q <= act_arr_valid_i;
      tile_first_q <= act_arr_tile_first_i;
      tile_last_q <= act_arr_tile_last_i;
      bank_q <= act_arr_bank_i;
      pixel_q <= act_arr_pixel_i;
      tag_q <= act_arr_tag_i;
      sh_valid_q <= wgt_arr_sh_valid_i;
      sh_row_q <= wgt_arr_sh_row_i;
      sh_tag_q <= wgt_arr_sh_tag_i;
      pass_age <= act_arr_pass_first_i ? 1 : (pass_age < AGE_MAX ? pass_age + 1 : pass_age);
      load_age <= (wgt_arr_sh_valid_i && wgt_arr_sh_row_i == 0) ? 1 :
          (load_age < AGE_MAX ? load_age + 1 : load_age);
      if (wgt_arr_sh_valid_i && wgt_arr_sh_row_i == 0) begin
        loaded_q   <= 1'b1;
        load_tag_q <= wgt_arr_sh_tag_i;
      end else if (act_arr_pass_first_i) begin
        loaded_q <= 1'b0;
      end
      valid_hist_q <= {valid_hist_q[ARR_OUT_LAT-2:0], act_arr_valid_i};
      // a tile ends at the port with the last pixel of its last pass
      end_hist_q <= {
        end_hist_q[SIDE_DEPTH-2:0],
        valid_q && tile_last_q && (!act_arr_valid_i || act_arr_pass_first_i)
      };
      end_bank_hist_q <= {end_bank_hist_q[SIDE_DEPTH-2:0], bank_q};
      warm <= (warm < ARR_OUT_LAT + 1) ? warm + 1 : warm;
      quiet <= act_arr_valid_i ? 0 : (quiet < AGE_MAX ? quiet + 1 : quiet);
      live_q <= 1'b1;
    end
  end

  // bytes of rows without a valid pixel are zero
  logic [N-1:0] byte_ok;
  always_comb begin
    for (int r = 0; r < N; r++) begin
      byte_ok[r] = ((r == 0) ? act_arr_valid_i : valid_hist_q[r-1]) ||
          (act_arr_data_i[8*r+:8] == 8'd0);
    end
  end

  // activations
  a_first_valid :
  assert property (@(posedge clk_i) disable iff (!live) act_arr_pass_first_i |-> act_arr_valid_i);
  a_first_pixel :
  assert property (@(posedge clk_i) disable iff (!live) act_arr_pass_first_i |->
      act_arr_pixel_i == 0);
  a_pass_period :
  assert property (@(posedge clk_i) disable iff (!live) act_arr_pass_first_i |->
      pass_age >= PASS_MIN_PERIOD);
  a_pass_contiguous :
  assert property (@(posedge clk_i) disable iff (!live)
      act_arr_valid_i && !act_arr_pass_first_i |-> valid_q);
  a_pixel_step :
  assert property (@(posedge clk_i) disable iff (!live) act_arr_valid_i && !act_arr_pass_first_i
      |-> act_arr_pixel_i == pixel_q + 1'b1);
  a_pass_fields :
  assert property (@(posedge clk_i) disable iff (!live) act_arr_valid_i && !act_arr_pass_first_i
      |-> {act_arr_tile_first_i, act_arr_tile_last_i, act_arr_bank_i, act_arr_tag_i} ==
      {tile_first_q, tile_last_q, bank_q, tag_q});
  a_sideband_known :
  assert property (@(posedge clk_i) disable iff (!live) !$isunknown(
      {act_arr_valid_i, act_arr_pass_first_i, act_arr_isum_valid_i}
  ));
  a_idle_bytes :
  assert property (@(posedge clk_i) disable iff (!live) &byte_ok);

  // shadow rows
  a_sh_known :
  assert property (@(posedge clk_i) disable iff (!live) !$isunknown(
      wgt_arr_sh_valid_i
  ) && (wgt_arr_sh_valid_i -> !$isunknown(
      {wgt_arr_sh_row_i, wgt_arr_sh_tag_i}
  )));
  a_sh_first_row :
  assert property (@(posedge clk_i) disable iff (!live) wgt_arr_sh_valid_i && !sh_valid_q
      |-> wgt_arr_sh_row_i == 0);
  a_sh_row_step :
  assert property (@(posedge clk_i) disable iff (!live)
      sh_valid_q && sh_row_q != LOG_N'(N - 1) && wgt_arr_sh_valid_i
      |-> wgt_arr_sh_row_i == sh_row_q + 1'b1 && wgt_arr_sh_tag_i == sh_tag_q);
  a_sh_row_last :
  assert property (@(posedge clk_i) disable iff (!live) sh_valid_q && sh_row_q == LOG_N'(N - 1)
      |-> !wgt_arr_sh_valid_i);
  // a load that stops early or that no pass takes is dropped by an abort, which the array
  // cannot see
  a_sh_guard :
  assert property (@(posedge clk_i) disable iff (!live)
      wgt_arr_sh_valid_i && wgt_arr_sh_row_i == 0 |-> pass_age >= ARR_SWAP_GUARD);
  a_pass_loaded :
  assert property (@(posedge clk_i) disable iff (!live) act_arr_pass_first_i |->
      loaded_q && load_age >= ARR_SH_LAT + 1 && act_arr_tag_i == load_tag_q);

  // input sums and queues inside the checks
  a_isum_owed :
  assert property (@(posedge clk_i) disable iff (!live) act_arr_isum_valid_i |-> exit_isum_take);
  a_isum_in_time :
  assert property (@(posedge clk_i) disable iff (!live) !exit_lost);
  a_isum_room :
  assert property (@(posedge clk_i) disable iff (!live) exit_full |-> !act_arr_isum_valid_i);
  // a record is rewritten only once no pixel in flight names it
  a_record_room :
  assert property (@(posedge clk_i) disable iff (!live) record_write |-> !record_named);
  a_record_ok :
  assert property (@(posedge clk_i) disable iff (!live) record_ok);
  // every pass follows the tile sequence in both copies, and values reach only a bank the feeder
  // owns
  a_pass_sequence :
  assert property (@(posedge clk_i) disable iff (!live) !seq_bad);
  a_head_owned :
  assert property (@(posedge clk_i) disable iff (!live) !head_unowned);
  // whatever the records hold, the array is idle a fixed time after its last input pixel
  a_idle_quiet :
  assert property (@(posedge clk_i) disable iff (!live) quiet >= IDLE_LAT |-> arr_idle_o);
  a_idle_empty :
  assert property (@(posedge clk_i) disable iff (!live) arr_idle_o |-> !arr_acc_valid_o &&
      !arr_acc_end_valid_o && !arr_acc_fault_valid_o);

  // outputs
  a_out_valid :
  assert property (@(posedge clk_i) disable iff (!live) warm > ARR_OUT_LAT |->
      arr_acc_valid_o == valid_hist_q[ARR_OUT_LAT-1]);
  a_out_known :
  assert property (@(posedge clk_i) disable iff (!live) arr_acc_valid_o |-> !$isunknown(
      {
        arr_acc_pass_first_o,
        arr_acc_tile_first_o,
        arr_acc_tile_last_o,
        arr_acc_bank_o,
        arr_acc_pixel_o,
        arr_acc_lane0_psum
      }
  ));
  a_out_first_valid :
  assert property (@(posedge clk_i) disable iff (!live) arr_acc_pass_first_o |-> arr_acc_valid_o);
  a_out_end :
  assert property (@(posedge clk_i) disable iff (!live)
      arr_acc_end_valid_o == end_hist_q[SIDE_DEPTH-1] &&
      (arr_acc_end_valid_o -> arr_acc_end_bank_o == end_bank_hist_q[SIDE_DEPTH-1]));

  // fault report
  a_fault_known :
  assert property (@(posedge clk_i) disable iff (!live) !$isunknown(
      arr_acc_fault_valid_o
  ) && (arr_acc_fault_valid_o -> !$isunknown(
      {arr_acc_fault_bank_o, arr_acc_fault_src_o}
  )));
  a_fault_src :
  assert property (@(posedge clk_i) disable iff (!live) arr_acc_fault_valid_o |->
      arr_acc_fault_src_o != 0 &&
      (arr_acc_fault_src_o & ~(CHK_SRC_W'(1 << CHK_SRC_EXIT) | CHK_SRC_W'(1 << CHK_SRC_SIDEBAND)))
      == 0);
  a_fault_idle :
  assert property (@(posedge clk_i) disable iff (!live) !arr_acc_fault_valid_o |->
      arr_acc_fault_src_o == 0);

endmodule

bind mnt_array mnt_array_chk #(
    .N(N)
) u_mnt_array_chk (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .act_arr_data_i       (act_arr_data_i),
    .act_arr_valid_i      (act_arr_valid_i),
    .act_arr_pass_first_i (act_arr_pass_first_i),
    .act_arr_tile_first_i (act_arr_tile_first_i),
    .act_arr_tile_last_i  (act_arr_tile_last_i),
    .act_arr_bank_i       (act_arr_bank_i),
    .act_arr_pixel_i      (act_arr_pixel_i),
    .act_arr_tag_i        (act_arr_tag_i),
    .act_arr_isum_valid_i (act_arr_isum_valid_i),
    .wgt_arr_sh_valid_i   (wgt_arr_sh_valid_i),
    .wgt_arr_sh_row_i     (wgt_arr_sh_row_i),
    .wgt_arr_sh_tag_i     (wgt_arr_sh_tag_i),
    .arr_acc_lane0_psum   (arr_acc_psum_o[PSUM_W-1:0]),
    .arr_acc_valid_o      (arr_acc_valid_o),
    .arr_acc_pass_first_o (arr_acc_pass_first_o),
    .arr_acc_tile_first_o (arr_acc_tile_first_o),
    .arr_acc_tile_last_o  (arr_acc_tile_last_o),
    .arr_acc_bank_o       (arr_acc_bank_o),
    .arr_acc_pixel_o      (arr_acc_pixel_o),
    .arr_acc_end_valid_o  (arr_acc_end_valid_o),
    .arr_acc_end_bank_o   (arr_acc_end_bank_o),
    .arr_acc_fault_valid_o(arr_acc_fault_valid_o),
    .arr_acc_fault_bank_o (arr_acc_fault_bank_o),
    .arr_acc_fault_src_o  (arr_acc_fault_src_o),
    .exit_isum_take       (u_exit.isum_take),
    .exit_lost            (u_exit.lost),
    .exit_full            (u_exit.full),
    .arr_idle_o           (arr_idle_o),
    .seq_bad              ((u_side.pass_start && u_side.seq_bad) ||
                           (u_seq.pass_start && u_seq.left_rec != u_seq.side_rec_i)),
    .head_unowned         (u_side.head_valid_i && !u_side.feed_q[u_side.head_bank_i]),
    .record_ok            (&u_side.line_ok && u_side.wr_ok),
    .record_write         (u_side.pass_start),
    .record_index         (u_side.next_ptr),
    .record_valid         (u_side.exp_valid_q),
    .record_line          (u_side.exp_idx_q)
);

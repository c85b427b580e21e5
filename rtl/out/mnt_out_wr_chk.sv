module mnt_out_wr_chk #(
    parameter int BEAT_DEPTH = 32,
    parameter int TAG_W = 8
) (
    input logic clk_i,
    input logic rst_ni,

    input logic present,
    input logic wr_valid,
    input logic dma_out_wr_ready_i,
    input logic wr_valid_differ,
    input logic owed_differ,
    input logic discard_differ,
    input logic req_ctl_differ,
    input logic vrd_ctl_differ,
    input logic tile_ctl_differ,
    input logic end_ctl_differ,
    input logic beat_ctl_differ,

    input logic [               TAG_W-1:0] push_tag_q,
    input logic [               TAG_W-1:0] pop_tag_q,
    input logic [$clog2(BEAT_DEPTH+1)-1:0] beat_count
);

  // the copies of every voted register agree without an upset
  a_votes_agree :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !wr_valid_differ && !owed_differ && !discard_differ && !req_ctl_differ && !vrd_ctl_differ &&
      !tile_ctl_differ && !end_ctl_differ && !beat_ctl_differ);

  // a request is presented once, from the cycle after it leaves the queue until it is taken
  a_wr_rise :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(wr_valid) |-> $past(present));
  a_wr_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_valid && !$past(present) |->
      $past(wr_valid && !dma_out_wr_ready_i));

  // the tags differ by exactly the beats in the buffer
  a_tag_distance :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      TAG_W'(push_tag_q - pop_tag_q) == TAG_W'(beat_count));

endmodule

bind mnt_out_wr mnt_out_wr_chk #(
    .BEAT_DEPTH(BEAT_DEPTH),
    .TAG_W     (TAG_W)
) u_mnt_out_wr_chk (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .present           (present),
    .wr_valid          (wr_valid),
    .dma_out_wr_ready_i(dma_out_wr_ready_i),
    .wr_valid_differ   (wr_valid_differ),
    .owed_differ       (owed_differ),
    .discard_differ    (discard_differ),
    .req_ctl_differ    (u_req_fifo.ctl_differ),
    .vrd_ctl_differ    (u_vrd_fifo.ctl_differ),
    .tile_ctl_differ   (u_tile_fifo.ctl_differ),
    .end_ctl_differ    (u_end_fifo.ctl_differ),
    .beat_ctl_differ   (u_beat_fifo.ctl_differ),
    .push_tag_q        (push_tag_q),
    .pop_tag_q         (pop_tag_q),
    .beat_count        (beat_count)
);

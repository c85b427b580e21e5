module fv_cmd_queue (
    input logic clk_i,
    input logic rst_ni,
    input logic push_i,
    input logic [25:0] push_addr_i,
    input logic pop_i,
    input logic flush_i,
    input logic mark_i
);

  localparam int DEPTH = 16;

  logic [25:0] head_addr;
  logic [4:0] level;
  logic full;
  logic empty;

  mnt_cmd_queue #(
      .N(8)
  ) dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (push_i),
      .push_addr_i(push_addr_i),
      .pop_i      (pop_i),
      .flush_i    (flush_i),
      .head_addr_o(head_addr),
      .level_o    (level),
      .full_o     (full),
      .empty_o    (empty)
  );

  // reset in the first cycle only
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) init_q <= 1'b0;
  always_comb assume (rst_ni == !init_q);

  // reference level, a flush wins over a push in the same cycle
  logic [4:0] model_level_q;
  wire model_full = model_level_q == DEPTH;
  wire model_empty = model_level_q == 0;
  wire take_push = push_i && !model_full && !flush_i;
  wire take_pop = pop_i && !model_empty;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) model_level_q <= '0;
    else if (flush_i) model_level_q <= '0;
    else model_level_q <= model_level_q + 5'(take_push) - 5'(take_pop);
  end

  // one tracked address, counted down to the head by pops
  logic track_q;
  logic [25:0] track_addr_q;
  logic [4:0] track_ahead_q;
  logic check_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_q <= 1'b0;
      track_addr_q <= '0;
      track_ahead_q <= '0;
      check_q <= 1'b0;
    end else begin
      check_q <= track_q && take_pop && track_ahead_q == 0;
      if (track_q) begin
        if (flush_i || (take_pop && track_ahead_q == 0)) track_q <= 1'b0;
        else if (take_pop) track_ahead_q <= track_ahead_q - 1'b1;
      end else if (mark_i && take_push) begin
        track_q <= 1'b1;
        track_addr_q <= push_addr_i;
        track_ahead_q <= model_level_q - 5'(take_pop);
      end
    end
  end

  always_comb begin
    if (!init_q) begin
      level_bound: assert (level <= DEPTH);
      level_model: assert (level == model_level_q);
      full_flag: assert (full == (level == DEPTH));
      empty_flag: assert (empty == (level == 0));
      order: assert (!check_q || head_addr == track_addr_q);
    end
  end

`ifndef NO_HELPERS
  // induction helpers on the pointers and the stored word
  always_comb begin
    if (!init_q) begin
      helper_track: assert (!track_q || track_ahead_q < model_level_q);
      helper_pointers: assert (4'(dut.wr_ptr_q - dut.rd_ptr_q) == model_level_q[3:0]);
      helper_stored: assert (!track_q || dut.u_ram.mem[4'(dut.rd_ptr_q + track_ahead_q[3:0])] == track_addr_q);
    end
  end
`endif

endmodule

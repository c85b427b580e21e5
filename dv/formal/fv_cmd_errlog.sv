module fv_cmd_errlog (
    input logic clk_i,
    input logic rst_ni,
    input logic push_i,
    input logic [15:0] push_layer_i,
    input logic [12:0] push_channel_i,
    input logic [19:0] push_tile_i,
    input logic push_retry_i,
    input logic [2:0] push_kind_i,
    input logic [17:0] push_pixel_i,
    input logic [31:0] push_syndrome_i,
    input logic pop_i,
    input logic mark_i
);

  localparam int DEPTH = 16;
  localparam int ENTRY_W = 16 + 13 + 20 + 1 + 3 + 18 + 32;

  logic [4:0] level;
  logic drop;
  logic [15:0] head_layer;
  logic [12:0] head_channel;
  logic [19:0] head_tile;
  logic head_retry;
  logic [2:0] head_kind;
  logic [17:0] head_pixel;
  logic [31:0] head_syndrome;

  mnt_cmd_errlog #(
      .N(8)
  ) dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .push_i         (push_i),
      .push_layer_i   (push_layer_i),
      .push_channel_i (push_channel_i),
      .push_tile_i    (push_tile_i),
      .push_retry_i   (push_retry_i),
      .push_kind_i    (push_kind_i),
      .push_pixel_i   (push_pixel_i),
      .push_syndrome_i(push_syndrome_i),
      .pop_i          (pop_i),
      .level_o        (level),
      .drop_o         (drop),
      .head_layer_o   (head_layer),
      .head_channel_o (head_channel),
      .head_tile_o    (head_tile),
      .head_retry_o   (head_retry),
      .head_kind_o    (head_kind),
      .head_pixel_o   (head_pixel),
      .head_syndrome_o(head_syndrome)
  );

  wire [ENTRY_W-1:0] push_entry = {
    push_layer_i, push_channel_i, push_tile_i, push_retry_i, push_kind_i, push_pixel_i, push_syndrome_i
  };
  wire [ENTRY_W-1:0] head_entry = {
    head_layer, head_channel, head_tile, head_retry, head_kind, head_pixel, head_syndrome
  };

  // reset in the first cycle only
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) init_q <= 1'b0;
  always_comb assume (rst_ni == !init_q);

  // reference level, a full log drops the entry even when a pop frees a place
  logic [4:0] model_level_q;
  wire model_full = model_level_q == DEPTH;
  wire model_empty = model_level_q == 0;
  wire take_push = push_i && !model_full;
  wire take_pop = pop_i && !model_empty;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) model_level_q <= '0;
    else model_level_q <= model_level_q + 5'(take_push) - 5'(take_pop);
  end

  // one tracked entry, counted down to the head by pops
  logic track_q;
  logic [ENTRY_W-1:0] track_entry_q;
  logic [4:0] track_ahead_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_q <= 1'b0;
      track_entry_q <= '0;
      track_ahead_q <= '0;
    end else if (track_q) begin
      if (take_pop && track_ahead_q == 0) track_q <= 1'b0;
      else if (take_pop) track_ahead_q <= track_ahead_q - 1'b1;
    end else if (mark_i && take_push) begin
      track_q <= 1'b1;
      track_entry_q <= push_entry;
      track_ahead_q <= model_level_q - 5'(take_pop);
    end
  end

  always_comb begin
    if (!init_q) begin
      level_bound: assert (level <= DEPTH);
      level_model: assert (level == model_level_q);
      drop_flag: assert (drop == (push_i && model_full));
      empty_head: assert (!model_empty || head_entry == '0);
      order: assert (!(track_q && track_ahead_q == 0) || head_entry == track_entry_q);
    end
  end

`ifndef NO_HELPERS
  // induction helpers on the pointers, the stored entry and the head copy
  wire [3:0] track_slot = 4'(dut.rd_ptr_q + track_ahead_q[3:0]);
  always_comb begin
    if (!init_q) begin
      helper_track: assert (!track_q || track_ahead_q < model_level_q);
      helper_pointers: assert (4'(dut.wr_ptr_q - dut.rd_ptr_q) == model_level_q[3:0]);
      helper_stored: assert (!track_q || dut.u_ram.mem[track_slot] == track_entry_q);
      helper_head_ram: assert (!dut.head_from_ram_q || model_empty ||
                               dut.u_ram.rdata_q == dut.u_ram.mem[dut.rd_ptr_q]);
      helper_head_copy: assert (dut.head_from_ram_q || model_empty ||
                                dut.head_q == dut.u_ram.mem[dut.rd_ptr_q]);
    end
  end
`endif

endmodule

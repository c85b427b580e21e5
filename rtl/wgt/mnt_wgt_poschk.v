module mnt_wgt_poschk #(
    parameter integer N = 32
) (
    input wire clk_i,
    input wire rst_ni,

    input wire        start_i,
    input wire [ 8:0] kgroup_i,
    input wire [ 5:0] first_slot_i,
    input wire [ 6:0] passes_i,
    input wire        addr_load_i,
    input wire [31:0] base_i,

    input wire                   req_run_i,
    input wire                   req_want_i,
    input wire [           31:0] req_addr_i,
    input wire [7+$clog2(N)-1:0] req_left_i,
    input wire [            4:0] req_beats_i,

    input wire                 commit_i,
    input wire [          5:0] commit_slot_i,
    input wire [$clog2(N)-1:0] commit_row_i,
    input wire [$clog2(N)+5:0] commit_left_i,

    input wire [5:0] land_resv_i,
    input wire [5:0] land_pend_i,
    input wire [5:0] land_wr_i,
    input wire [5:0] land_feed_i,
    input wire [5:0] land_commit_i,
    input wire [2:0] pipe_valid_i,
    input wire       feed_odd_i,

    output wire req_ok_o,
    output wire commit_ok_o,
    output wire fault_o
);

  `include "mnt_params.vh"

  localparam integer BEATS_W = PASS_W + LOG_N;
  localparam integer OFFSET_W = KG_W + PASS_W;
  localparam integer SLOT_END_W = OFFSET_W + 1;
  localparam integer BURST_W = $clog2(AXI_LEN_MAX) + 1;

  reg [SLOT_W-1:0] first_slot_q;
  reg [SLOT_W-1:0] end_slot_q;
  reg [KG_W-1:0] kgroup_q;
  reg mul_q;
  reg [OFFSET_W-1:0] offset_q;
  reg [ADDR_W-1:0] start_addr_q;
  reg [ADDR_W:0] end_addr_q;
  reg fault_q;

  // own copy of the k-group and its offset, so that an upset of the loader's copy moves the
  // request address away from the end address instead of moving both
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mul_q <= 1'b0;
    end else begin
      mul_q <= start_i;
    end
  end

  always @(posedge clk_i) begin
    if (start_i) begin
      kgroup_q <= kgroup_i;
    end
    if (mul_q) begin
      offset_q <= {{PASS_W{1'b0}}, kgroup_q} * {{KG_W{1'b0}}, passes_i};
    end
  end

  // one past the last slot and one past the last byte of the load, from the command. The end
  // address is one bit wider because a weight blob may end exactly at 2^32.
  wire [SLOT_END_W-1:0] end_offset = {1'b0, offset_q} + {{(SLOT_END_W - PASS_W) {1'b0}}, passes_i};

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_slot_q <= {SLOT_W{1'b0}};
      end_slot_q   <= {SLOT_W{1'b0}};
      start_addr_q <= {ADDR_W{1'b0}};
      end_addr_q   <= {(ADDR_W + 1) {1'b0}};
    end else begin
      if (start_i) begin
        first_slot_q <= first_slot_i;
        end_slot_q   <= first_slot_i + passes_i[SLOT_W-1:0];
      end
      if (addr_load_i) begin
        start_addr_q <= base_i + {{(ADDR_W - OFFSET_W - 2 * LOG_N) {1'b0}}, offset_q,
                                  {(2 * LOG_N) {1'b0}}};
        end_addr_q <= {1'b0, base_i} + {{(ADDR_W + 1 - SLOT_END_W - 2 * LOG_N) {1'b0}}, end_offset,
                                         {(2 * LOG_N) {1'b0}}};
      end
    end
  end

  // a request is offered only inside the load's own part of the weight blob, on a beat and with
  // its last beat before the end address, so an upset address or count never reads other memory
  wire req_in_range = (req_addr_i >= start_addr_q) && ({1'b0, req_addr_i} < end_addr_q) &&
      (req_addr_i[BEAT_SHIFT-1:0] == {BEAT_SHIFT{1'b0}});

  // the low bits suffice, because a load is shorter than 2^BEATS_W beats and the difference is
  // used only while the address is in range
  wire [BEATS_W-1:0] room_beats = end_addr_q[BEAT_SHIFT+:BEATS_W] - req_addr_i[BEAT_SHIFT+:BEATS_W];
  wire req_fits = {{(BEATS_W - BURST_W) {1'b0}}, req_beats_i} <= room_beats;

  // the request address and the commit position both follow from the beats still to go
  wire [ADDR_W-1:0] req_end = req_addr_i + {{(ADDR_W - BEATS_W - BEAT_SHIFT) {1'b0}}, req_left_i,
                                            {BEAT_SHIFT{1'b0}}};
  wire [LOG_N-1:0] row_end = commit_row_i + commit_left_i[LOG_N-1:0];
  wire [SLOT_W-1:0] slot_end = commit_slot_i + commit_left_i[LOG_N+:SLOT_W] +
      {{(SLOT_W - 1) {1'b0}}, (commit_row_i != {LOG_N{1'b0}})};

  // the request end is compared in every cycle of the run state, so that a count flipped to zero,
  // which stops the requests, is caught too. It is compared in 32 bits, because the address after
  // the last request of a blob that ends at 2^32 reads 0.
  wire req_bad = (req_run_i && (req_end != end_addr_q[ADDR_W-1:0])) || (req_want_i && !req_ok_o);
  wire commit_bad = commit_i && ((row_end != {LOG_N{1'b0}}) || (slot_end != end_slot_q));

  // a commit outside the load's own slots would overwrite weights that a running tile reads, so
  // its write is blocked in the same cycle and the load fails
  wire [SLOT_W-1:0] commit_index = commit_slot_i - first_slot_q;
  wire commit_in_range = {1'b0, commit_index} < passes_i;
  wire range_bad = commit_i && !commit_in_range;

  // beats landed and not committed, counted twice, and beats in the builders, counted twice
  wire [5:0] landed_by_resv = land_resv_i - land_pend_i;
  wire [5:0] landed_by_ptr = land_wr_i - land_commit_i;
  wire [5:0] fed_by_ptr = land_feed_i - land_commit_i;
  wire [5:0] fed_by_stage = {5'd0, pipe_valid_i[0]} + {5'd0, pipe_valid_i[1]} +
      {5'd0, pipe_valid_i[2]};
  wire land_bad = (landed_by_resv != landed_by_ptr) || (fed_by_ptr != fed_by_stage);

  // the beat in the first builder stage is the one before the feed pointer
  wire half_bad = pipe_valid_i[0] && (feed_odd_i == land_feed_i[0]);

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_q <= 1'b0;
    end else begin
      fault_q <= req_bad || commit_bad || range_bad || land_bad || half_bad;
    end
  end

  assign req_ok_o = req_in_range && req_fits;
  assign commit_ok_o = commit_in_range;
  assign fault_o = fault_q;

endmodule

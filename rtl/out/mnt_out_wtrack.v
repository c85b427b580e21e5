module mnt_out_wtrack #(
    parameter integer BEAT_DEPTH = 32,
    parameter integer TILE_DEPTH = 4
) (
    input wire clk_i,
    input wire rst_ni,
    input wire flush_i,

    // requests presented to the DMA with their beat count, and tile ends in request order
    input wire                            present_i,
    input wire [$clog2(BEAT_DEPTH+1)-1:0] present_beats_i,
    input wire                            tile_end_i,

    // beats taken by the DMA and the results of its write data checks
    input wire take_i,
    input wire in_bad_i,
    input wire reg_bad_i,

    // the oldest ended tile is reported
    input  wire hit_i,
    output wire hit_fail_o
);

  localparam integer CNT_W = $clog2(BEAT_DEPTH + 1);
  localparam integer SLOT_W = $clog2(TILE_DEPTH);
  localparam integer PTR_W = SLOT_W + 1;

  integer s;
  integer k;

  // One slot per tile from its first presented request to its report, in the order of the tile
  // queue. The slot of the tile still being presented follows the ended ones.
  reg [PTR_W-1:0] in_ptr_q;
  reg [PTR_W-1:0] hit_ptr_q;
  reg [CNT_W-1:0] owed_q[0:TILE_DEPTH-1];
  reg [TILE_DEPTH-1:0] fail_q;
  reg [SLOT_W-1:0] last_slot_q;
  reg last_valid_q;

  wire [SLOT_W-1:0] in_slot = in_ptr_q[SLOT_W-1:0];
  wire [SLOT_W-1:0] hit_slot = hit_ptr_q[SLOT_W-1:0];

  // The DMA takes beats in the order they are offered, and the beats of a tile's requests are
  // offered together, so a taken beat belongs to the oldest tile that still owes beats.
  reg take_found;
  reg [SLOT_W-1:0] take_slot;
  reg [SLOT_W-1:0] probe;
  always @(*) begin
    take_found = 1'b0;
    take_slot = hit_slot;
    probe = hit_slot;
    for (k = 0; k < TILE_DEPTH; k = k + 1) begin
      probe = hit_slot + k[SLOT_W-1:0];
      if (!take_found && (owed_q[probe] != {CNT_W{1'b0}})) begin
        take_found = 1'b1;
        take_slot  = probe;
      end
    end
  end

  // in_bad names the beat taken now, reg_bad the beat in the data register, the last one taken
  wire take = take_i && take_found;
  reg [TILE_DEPTH-1:0] fail_set;
  always @(*) begin
    for (s = 0; s < TILE_DEPTH; s = s + 1) begin
      fail_set[s] = (take && in_bad_i && (take_slot == s[SLOT_W-1:0])) ||
          (reg_bad_i && last_valid_q && (last_slot_q == s[SLOT_W-1:0]));
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_ptr_q <= {PTR_W{1'b0}};
      hit_ptr_q <= {PTR_W{1'b0}};
      fail_q <= {TILE_DEPTH{1'b0}};
      last_slot_q <= {SLOT_W{1'b0}};
      last_valid_q <= 1'b0;
      for (s = 0; s < TILE_DEPTH; s = s + 1) begin
        owed_q[s] <= {CNT_W{1'b0}};
      end
    end else if (flush_i) begin
      in_ptr_q <= {PTR_W{1'b0}};
      hit_ptr_q <= {PTR_W{1'b0}};
      fail_q <= {TILE_DEPTH{1'b0}};
      last_valid_q <= 1'b0;
      for (s = 0; s < TILE_DEPTH; s = s + 1) begin
        owed_q[s] <= {CNT_W{1'b0}};
      end
    end else begin
      in_ptr_q  <= in_ptr_q + {{SLOT_W{1'b0}}, tile_end_i};
      hit_ptr_q <= hit_ptr_q + {{SLOT_W{1'b0}}, hit_i};
      for (s = 0; s < TILE_DEPTH; s = s + 1) begin
        owed_q[s] <= owed_q[s] +
            ((present_i && (in_slot == s[SLOT_W-1:0])) ? present_beats_i : {CNT_W{1'b0}}) -
            {{(CNT_W - 1) {1'b0}}, take && (take_slot == s[SLOT_W-1:0])};
        if (hit_i && (hit_slot == s[SLOT_W-1:0])) begin
          fail_q[s] <= 1'b0;
        end else if (fail_set[s]) begin
          fail_q[s] <= 1'b1;
        end
      end
      if (take) begin
        last_slot_q  <= take_slot;
        last_valid_q <= 1'b1;
      end
    end
  end

  assign hit_fail_o = fail_q[hit_slot] || fail_set[hit_slot];

endmodule

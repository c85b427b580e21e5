module mnt_cmd_pq (
    clk_i,
    rst_ni,
    clear_i,
    push_i,
    entry_i,
    pop_i,
    level_o,
    entry_o,
    held_o,
    head_good_o,
    pending_o,
    word_bad_o,
    check_fault_o
);

  // AHEAD = 0 reads an entry at its pop and holds it for one cycle, AHEAD = 1 keeps the next entry
  // read ahead in the output register until it is popped
  parameter integer WIDTH = 8;
  parameter integer AHEAD = 0;

  localparam integer DEPTH = 8;
  localparam integer PTR_W = 3;
  localparam integer CNT_W = 4;
  localparam [CNT_W-1:0] CNT_ZERO = {CNT_W{1'b0}};

  input wire clk_i;
  input wire rst_ni;
  input wire clear_i;

  input wire push_i;
  input wire [WIDTH-1:0] entry_i;
  input wire pop_i;

  output wire [CNT_W-1:0] level_o;
  output wire [WIDTH-1:0] entry_o;
  output wire held_o;
  output wire head_good_o;
  output wire pending_o;
  output wire word_bad_o;
  output wire check_fault_o;

  // pointers and the entries in the memory, the one in the output register not included
  reg [PTR_W-1:0] wr_q;
  reg [PTR_W-1:0] rd_q;
  reg [CNT_W-1:0] level_q;
  reg held_q;

  wire held_copy;
  wire read = (AHEAD != 0) ? ((level_q != CNT_ZERO) && (!held_q || pop_i)) : pop_i;
  wire held_next = (AHEAD != 0) ? (read || (held_q && !pop_i)) : read;

  wire [PTR_W-1:0] wr_next = wr_q + {{(PTR_W - 1) {1'b0}}, push_i};
  wire [PTR_W-1:0] rd_next = rd_q + {{(PTR_W - 1) {1'b0}}, read};
  wire [CNT_W-1:0] level_next = level_q + {{(CNT_W - 1) {1'b0}}, push_i} -
      {{(CNT_W - 1) {1'b0}}, read};

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_q <= {PTR_W{1'b0}};
      rd_q <= {PTR_W{1'b0}};
      level_q <= CNT_ZERO;
      held_q <= 1'b0;
    end else if (clear_i) begin
      wr_q <= {PTR_W{1'b0}};
      rd_q <= {PTR_W{1'b0}};
      level_q <= CNT_ZERO;
      held_q <= 1'b0;
    end else begin
      wr_q <= wr_next;
      rd_q <= rd_next;
      level_q <= level_next;
      held_q <= held_next;
    end
  end

  wire entry_parity;
  wire [WIDTH:0] word;

  mnt_ram_1r1w #(
      .WIDTH(WIDTH + 1),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (push_i),
      .waddr_i(wr_q),
      .wdata_i({entry_parity, entry_i}),
      .re_i   (read),
      .raddr_i(rd_q),
      .rdata_o(word)
  );

  mnt_cmd_pq_par #(
      .WIDTH(WIDTH),
      .AHEAD(AHEAD)
  ) u_par (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (clear_i),
      .entry_i       (entry_i),
      .entry_parity_o(entry_parity),
      .wr_next_i     (wr_next),
      .rd_next_i     (rd_next),
      .level_next_i  (level_next),
      .held_next_i   (held_next),
      .wr_i          (wr_q),
      .rd_i          (rd_q),
      .level_i       (level_q),
      .held_i        (held_q),
      .word_i        (word),
      .copy_o        (held_copy),
      .head_good_o   (head_good_o),
      .word_bad_o    (word_bad_o),
      .check_fault_o (check_fault_o)
  );

  assign level_o = level_q;
  assign entry_o = word[WIDTH-1:0];
  assign held_o = held_q;
  assign pending_o = held_q || held_copy || (level_q != CNT_ZERO);

endmodule

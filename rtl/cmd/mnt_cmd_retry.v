module mnt_cmd_retry (
    clk_i,
    rst_ni,
    clear_i,
    drain_push_i,
    drain_entry_i,
    drain_full_o,
    drain_empty_o,
    drain_pop_i,
    drain_entry_o,
    drain_bad_o,
    retry_push_i,
    retry_entry_i,
    retry_pop_i,
    retry_valid_o,
    retry_entry_o,
    retry_pending_o,
    check_fault_o
);

  parameter integer N = 32;

  // shared sizes and codes, only some are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "mnt_params.vh"
  `include "mnt_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer TILE_LOW_W = LAYER_PIX_W - PIX_W;
  localparam integer TILE_W = KG_W + TILE_LOW_W + LAYER_TILE_W + 2 * DIM_W + PIX_CNT_W;
  localparam integer DRAIN_W = TILE_W + 2;
  localparam integer DEPTH = 8;
  localparam integer PTR_W = 3;
  localparam integer CNT_W = 4;

  input wire clk_i;
  input wire rst_ni;
  input wire clear_i;

  input wire drain_push_i;
  input wire [DRAIN_W-1:0] drain_entry_i;
  output wire drain_full_o;
  output wire drain_empty_o;
  input wire drain_pop_i;
  output wire [DRAIN_W-1:0] drain_entry_o;
  output wire drain_bad_o;

  input wire retry_push_i;
  input wire [TILE_W-1:0] retry_entry_i;
  input wire retry_pop_i;
  output wire retry_valid_o;
  output wire [TILE_W-1:0] retry_entry_o;
  output wire retry_pending_o;

  output wire check_fault_o;

  // entries are stored with their parity and every pointer and count has a parity bit, because a
  // stale entry read through an upset pointer still has good parity

  // drained tiles in drain order, the entry follows its pop by one cycle
  reg [PTR_W-1:0] drain_wr_q;
  reg [PTR_W-1:0] drain_rd_q;
  reg [CNT_W-1:0] drain_level_q;
  reg [2:0] drain_parity_q;
  reg drain_read_q;

  wire [PTR_W-1:0] drain_wr_next = drain_wr_q + {{(PTR_W - 1) {1'b0}}, drain_push_i};
  wire [PTR_W-1:0] drain_rd_next = drain_rd_q + {{(PTR_W - 1) {1'b0}}, drain_pop_i};
  wire [CNT_W-1:0] drain_level_next = drain_level_q + {{(CNT_W - 1) {1'b0}}, drain_push_i} -
      {{(CNT_W - 1) {1'b0}}, drain_pop_i};

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_wr_q <= {PTR_W{1'b0}};
      drain_rd_q <= {PTR_W{1'b0}};
      drain_level_q <= {CNT_W{1'b0}};
      drain_parity_q <= 3'b000;
      drain_read_q <= 1'b0;
    end else if (clear_i) begin
      drain_wr_q <= {PTR_W{1'b0}};
      drain_rd_q <= {PTR_W{1'b0}};
      drain_level_q <= {CNT_W{1'b0}};
      drain_parity_q <= 3'b000;
      drain_read_q <= 1'b0;
    end else begin
      drain_wr_q <= drain_wr_next;
      drain_rd_q <= drain_rd_next;
      drain_level_q <= drain_level_next;
      drain_parity_q <= {^drain_level_next, ^drain_rd_next, ^drain_wr_next};
      drain_read_q <= drain_pop_i;
    end
  end

  wire [DRAIN_W:0] drain_word;

  mnt_ram_1r1w #(
      .WIDTH(DRAIN_W + 1),
      .DEPTH(DEPTH)
  ) u_drain_ram (
      .clk_i  (clk_i),
      .we_i   (drain_push_i),
      .waddr_i(drain_wr_q),
      .wdata_i({^drain_entry_i, drain_entry_i}),
      .re_i   (drain_pop_i),
      .raddr_i(drain_rd_q),
      .rdata_o(drain_word)
  );

  wire drain_ptr_bad = drain_parity_q != {^drain_level_q, ^drain_rd_q, ^drain_wr_q};
  wire drain_word_bad = drain_read_q && ^drain_word;

  // retries waiting for a bank, the head is read ahead into the memory's output register
  reg [PTR_W-1:0] retry_wr_q;
  reg [PTR_W-1:0] retry_rd_q;
  reg [CNT_W-1:0] retry_stored_q;
  reg [2:0] retry_parity_q;
  reg retry_head_q;
  reg retry_head_copy_q;

  // the head flag is kept twice, because a head set by an upset would issue the stale entry
  // in the output register, whose parity is still good
  wire retry_head_bad = retry_head_q != retry_head_copy_q;
  wire retry_read = (retry_stored_q != {CNT_W{1'b0}}) && (!retry_head_q || retry_pop_i);
  wire retry_head_next = retry_read || (retry_head_q && !retry_pop_i);

  wire [PTR_W-1:0] retry_wr_next = retry_wr_q + {{(PTR_W - 1) {1'b0}}, retry_push_i};
  wire [PTR_W-1:0] retry_rd_next = retry_rd_q + {{(PTR_W - 1) {1'b0}}, retry_read};
  wire [CNT_W-1:0] retry_stored_next = retry_stored_q + {{(CNT_W - 1) {1'b0}}, retry_push_i} -
      {{(CNT_W - 1) {1'b0}}, retry_read};

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retry_wr_q <= {PTR_W{1'b0}};
      retry_rd_q <= {PTR_W{1'b0}};
      retry_stored_q <= {CNT_W{1'b0}};
      retry_parity_q <= 3'b000;
      retry_head_q <= 1'b0;
      retry_head_copy_q <= 1'b0;
    end else if (clear_i) begin
      retry_wr_q <= {PTR_W{1'b0}};
      retry_rd_q <= {PTR_W{1'b0}};
      retry_stored_q <= {CNT_W{1'b0}};
      retry_parity_q <= 3'b000;
      retry_head_q <= 1'b0;
      retry_head_copy_q <= 1'b0;
    end else begin
      retry_wr_q <= retry_wr_next;
      retry_rd_q <= retry_rd_next;
      retry_stored_q <= retry_stored_next;
      retry_parity_q <= {^retry_stored_next, ^retry_rd_next, ^retry_wr_next};
      retry_head_q <= retry_head_next;
      retry_head_copy_q <= retry_head_next;
    end
  end

  wire [TILE_W:0] retry_word;

  mnt_ram_1r1w #(
      .WIDTH(TILE_W + 1),
      .DEPTH(DEPTH)
  ) u_retry_ram (
      .clk_i  (clk_i),
      .we_i   (retry_push_i),
      .waddr_i(retry_wr_q),
      .wdata_i({^retry_entry_i, retry_entry_i}),
      .re_i   (retry_read),
      .raddr_i(retry_rd_q),
      .rdata_o(retry_word)
  );

  wire retry_ptr_bad = retry_parity_q != {^retry_stored_q, ^retry_rd_q, ^retry_wr_q};
  wire retry_word_bad = retry_head_q && ^retry_word;

  // a head that fails a check is never offered for issue
  wire retry_head_good = retry_head_q && retry_head_copy_q && !(^retry_word);

  assign drain_full_o = drain_level_q == DEPTH[CNT_W-1:0];
  assign drain_empty_o = drain_level_q == {CNT_W{1'b0}};
  assign drain_entry_o = drain_word[DRAIN_W-1:0];
  assign drain_bad_o = drain_word_bad;
  assign retry_valid_o = retry_head_good;
  assign retry_entry_o = retry_word[TILE_W-1:0];
  assign retry_pending_o = retry_head_q || retry_head_copy_q || (retry_stored_q != {CNT_W{1'b0}});
  assign check_fault_o = drain_ptr_bad || drain_word_bad || retry_ptr_bad || retry_head_bad ||
      retry_word_bad;

endmodule

module mnt_cmd_queue (
    clk_i,
    rst_ni,
    push_i,
    push_addr_i,
    pop_i,
    flush_i,
    head_addr_o,
    level_o,
    full_o,
    empty_o
);

  parameter integer N = 32;

  // shared sizes and codes, only some are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "mnt_params.vh"
  `include "mnt_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer DEPTH = 16;
  localparam integer PTR_W = 4;
  localparam integer DESC_ADDR_W = ADDR_W - 6;

  input wire clk_i;
  input wire rst_ni;

  input wire push_i;
  input wire [DESC_ADDR_W-1:0] push_addr_i;
  input wire pop_i;
  input wire flush_i;

  output wire [DESC_ADDR_W-1:0] head_addr_o;
  output wire [STATUS_QLEVEL_W-1:0] level_o;
  output wire full_o;
  output wire empty_o;

  reg [PTR_W-1:0] wr_ptr_q;
  reg [PTR_W-1:0] rd_ptr_q;
  reg [STATUS_QLEVEL_W-1:0] level_q;

  // the register file refuses a push into a full queue
  wire full = level_q == DEPTH[STATUS_QLEVEL_W-1:0];
  wire empty = level_q == {STATUS_QLEVEL_W{1'b0}};
  wire do_push = push_i && !full;
  wire do_pop = pop_i && !empty;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= {PTR_W{1'b0}};
      rd_ptr_q <= {PTR_W{1'b0}};
      level_q  <= {STATUS_QLEVEL_W{1'b0}};
    end else if (flush_i) begin
      // a pop in the flush cycle still delivers its head
      rd_ptr_q <= wr_ptr_q;
      level_q  <= {STATUS_QLEVEL_W{1'b0}};
    end else begin
      if (do_push) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (do_pop) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      if (do_push && !do_pop) begin
        level_q <= level_q + 1'b1;
      end else if (do_pop && !do_push) begin
        level_q <= level_q - 1'b1;
      end
    end
  end

  // head address follows the pop by one cycle
  mnt_ram_1r1w #(
      .WIDTH(DESC_ADDR_W),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (do_push),
      .waddr_i(wr_ptr_q),
      .wdata_i(push_addr_i),
      .re_i   (do_pop),
      .raddr_i(rd_ptr_q),
      .rdata_o(head_addr_o)
  );

  assign level_o = level_q;
  assign full_o  = full;
  assign empty_o = empty;

endmodule

module mnt_out_fifo #(
    parameter integer WIDTH = 32,
    parameter integer DEPTH = 16
) (
    input wire clk_i,
    input wire rst_ni,
    input wire flush_i,

    input wire             push_i,
    input wire [WIDTH-1:0] push_data_i,

    output wire             pop_valid_o,
    input  wire             pop_i,
    output wire [WIDTH-1:0] pop_data_o,

    output wire [$clog2(DEPTH+1)-1:0] count_o
);

  localparam integer IDX_W = $clog2(DEPTH);
  localparam integer PTR_W = IDX_W + 1;
  localparam integer CNT_W = $clog2(DEPTH + 1);
  localparam integer HEAD_W = 2;

  localparam integer CTL_W = 2 * PTR_W + 1 + HEAD_W + CNT_W;

  // Pointers and counts are kept in three copies and read through their vote (mnt_dma_vote). A
  // single flip there would hand out a stale entry again or skip one, with nothing to catch it.
  wire [PTR_W-1:0] wr_ptr;
  wire [PTR_W-1:0] rd_ptr;
  wire rd_pend;
  wire [HEAD_W-1:0] head_cnt;
  wire [CNT_W-1:0] count;

  reg [WIDTH-1:0] head0_q;
  reg [WIDTH-1:0] head1_q;

  wire [WIDTH-1:0] ram_rdata;

  wire pop = pop_i && (head_cnt != {HEAD_W{1'b0}});
  wire push = push_i && !flush_i;
  wire [PTR_W-1:0] ram_used = wr_ptr - rd_ptr;

  // room for the word a read started now returns next cycle
  wire [HEAD_W-1:0] head_after = head_cnt + {{(HEAD_W - 1) {1'b0}}, rd_pend} -
      {{(HEAD_W - 1) {1'b0}}, pop};
  wire rd_go = (ram_used != {PTR_W{1'b0}}) && (head_after < 2'd2) && !flush_i;
  wire [HEAD_W-1:0] arrive_idx = head_cnt - {{(HEAD_W - 1) {1'b0}}, pop};

  // next state of the voted registers
  wire [PTR_W-1:0] wr_ptr_next = wr_ptr + {{(PTR_W - 1) {1'b0}}, push};
  wire [PTR_W-1:0] rd_ptr_next = rd_ptr + {{(PTR_W - 1) {1'b0}}, rd_go};
  wire [CNT_W-1:0] count_next = count + {{(CNT_W - 1) {1'b0}}, push} -
      {{(CNT_W - 1) {1'b0}}, pop};
  wire [CTL_W-1:0] ctl_next = flush_i ? {CTL_W{1'b0}} :
      {count_next, head_after, rd_go, rd_ptr_next, wr_ptr_next};

  // an outvoted copy is rewritten at the next edge and changes nothing at the ports
  /* verilator lint_off UNUSEDSIGNAL */
  wire ctl_differ;
  /* verilator lint_on UNUSEDSIGNAL */

  mnt_dma_vote #(
      .WIDTH(CTL_W)
  ) u_ctl (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .d_i     (ctl_next),
      .q_o     ({count, head_cnt, rd_pend, rd_ptr, wr_ptr}),
      .differ_o(ctl_differ)
  );

  // head registers shift on a pop, the arriving word fills the first free one
  always @(posedge clk_i) begin
    if (rd_pend && (arrive_idx == {HEAD_W{1'b0}})) begin
      head0_q <= ram_rdata;
    end else if (pop) begin
      head0_q <= head1_q;
    end
    if (rd_pend && (arrive_idx == 2'd1)) begin
      head1_q <= ram_rdata;
    end
  end

  // the wrapper maps a wide buffer to register-file macros and slices a narrow one into flops
  mnt_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (push),
      .waddr_i(wr_ptr[IDX_W-1:0]),
      .wdata_i(push_data_i),
      .re_i   (rd_go),
      .raddr_i(rd_ptr[IDX_W-1:0]),
      .rdata_o(ram_rdata)
  );

  assign pop_valid_o = (head_cnt != {HEAD_W{1'b0}});
  assign pop_data_o = head0_q;
  assign count_o = count;

endmodule

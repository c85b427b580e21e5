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

  // memory pointers
  reg [PTR_W-1:0] wr_ptr_q;
  reg [PTR_W-1:0] rd_ptr_q;
  reg rd_pend_q;

  // two head registers in front of the memory read latency
  reg [HEAD_W-1:0] head_cnt_q;
  reg [WIDTH-1:0] head0_q;
  reg [WIDTH-1:0] head1_q;
  reg [CNT_W-1:0] count_q;

  wire [WIDTH-1:0] ram_rdata;

  wire pop = pop_i && (head_cnt_q != {HEAD_W{1'b0}});
  wire push = push_i && !flush_i;
  wire [PTR_W-1:0] ram_used = wr_ptr_q - rd_ptr_q;

  // room for the word a read started now returns next cycle
  wire [HEAD_W-1:0] head_after = head_cnt_q + {{(HEAD_W - 1) {1'b0}}, rd_pend_q} -
      {{(HEAD_W - 1) {1'b0}}, pop};
  wire rd_go = (ram_used != {PTR_W{1'b0}}) && (head_after < 2'd2) && !flush_i;
  wire [HEAD_W-1:0] arrive_idx = head_cnt_q - {{(HEAD_W - 1) {1'b0}}, pop};

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= {PTR_W{1'b0}};
      rd_ptr_q <= {PTR_W{1'b0}};
      rd_pend_q <= 1'b0;
      head_cnt_q <= {HEAD_W{1'b0}};
      count_q <= {CNT_W{1'b0}};
    end else if (flush_i) begin
      wr_ptr_q <= {PTR_W{1'b0}};
      rd_ptr_q <= {PTR_W{1'b0}};
      rd_pend_q <= 1'b0;
      head_cnt_q <= {HEAD_W{1'b0}};
      count_q <= {CNT_W{1'b0}};
    end else begin
      if (push) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (rd_go) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      rd_pend_q <= rd_go;
      head_cnt_q <= head_after;
      count_q <= count_q + {{(CNT_W - 1) {1'b0}}, push} - {{(CNT_W - 1) {1'b0}}, pop};
    end
  end

  // head registers shift on a pop, the arriving word fills the first free one
  always @(posedge clk_i) begin
    if (rd_pend_q && (arrive_idx == {HEAD_W{1'b0}})) begin
      head0_q <= ram_rdata;
    end else if (pop) begin
      head0_q <= head1_q;
    end
    if (rd_pend_q && (arrive_idx == 2'd1)) begin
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
      .waddr_i(wr_ptr_q[IDX_W-1:0]),
      .wdata_i(push_data_i),
      .re_i   (rd_go),
      .raddr_i(rd_ptr_q[IDX_W-1:0]),
      .rdata_o(ram_rdata)
  );

  assign pop_valid_o = (head_cnt_q != {HEAD_W{1'b0}});
  assign pop_data_o = head0_q;
  assign count_o = count_q;

endmodule

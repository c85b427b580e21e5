module mnt_ram_1r1w #(
    parameter integer WIDTH = 32,
    parameter integer DEPTH = 256
) (
    input  wire                     clk_i,
    input  wire                     we_i,
    input  wire [$clog2(DEPTH)-1:0] waddr_i,
    input  wire [        WIDTH-1:0] wdata_i,
    input  wire                     re_i,
    input  wire [$clog2(DEPTH)-1:0] raddr_i,
    output wire [        WIDTH-1:0] rdata_o
);

`ifdef MNT_MACROS
  localparam integer ADDR_W = $clog2(DEPTH);
  localparam integer FLOP_BITS_MAX = 4096;
  localparam integer REGFILE_W = 46;
  localparam integer REGFILE_COLUMNS = (WIDTH + REGFILE_W - 1) / REGFILE_W;
  localparam integer REGFILE_PAD = REGFILE_COLUMNS * REGFILE_W - WIDTH;

  generate
    if (WIDTH == 32 && DEPTH == 256) begin : g_macro_128x64
      // two words share a macro row, the write mask picks the half
      wire [63:0] macro_rdata;
      reg half_q;
      fakeregfile_128x64 u_macro (
          .rclk     (clk_i),
          .wclk     (clk_i),
          .ren_in   (re_i),
          .raddr_in (raddr_i[ADDR_W-1:1]),
          .rdata_out(macro_rdata),
          .wen_in   (we_i),
          .waddr_in (waddr_i[ADDR_W-1:1]),
          .wdata_in ({wdata_i, wdata_i}),
          .wmask_in (waddr_i[0] ? {{32{1'b1}}, 32'b0} : {32'b0, {32{1'b1}}})
      );
      always @(posedge clk_i) begin
        if (re_i) begin
          half_q <= raddr_i[0];
        end
      end
      assign rdata_o = half_q ? macro_rdata[63:32] : macro_rdata[31:0];
    end else if (DEPTH == 32 && WIDTH * DEPTH > FLOP_BITS_MAX) begin : g_macro_32x46
      // columns of 46 bits side by side, the pad bits of the last column are written as zero
      wire [REGFILE_COLUMNS*REGFILE_W-1:0] macro_wdata;
      wire [REGFILE_COLUMNS*REGFILE_W-1:0] macro_rdata;
      genvar column;
      assign macro_wdata[WIDTH-1:0] = wdata_i;
      if (REGFILE_PAD > 0) begin : g_pad
        assign macro_wdata[REGFILE_COLUMNS*REGFILE_W-1:WIDTH] = {REGFILE_PAD{1'b0}};
      end
      for (column = 0; column < REGFILE_COLUMNS; column = column + 1) begin : g_column
        fakeregfile_32x46 u_macro (
            .rclk     (clk_i),
            .wclk     (clk_i),
            .ren_in   (re_i),
            .raddr_in (raddr_i),
            .rdata_out(macro_rdata[column*REGFILE_W+:REGFILE_W]),
            .wen_in   (we_i),
            .waddr_in (waddr_i),
            .wdata_in (macro_wdata[column*REGFILE_W+:REGFILE_W]),
            .wmask_in ({REGFILE_W{1'b1}})
        );
      end
      assign rdata_o = macro_rdata[WIDTH-1:0];
    end else begin : g_flops
      // column slices keep every flop array within the synthesis memory limit
      localparam integer SLICE_W = (FLOP_BITS_MAX / DEPTH < WIDTH) ? FLOP_BITS_MAX / DEPTH : WIDTH;
      localparam integer SLICES = (WIDTH + SLICE_W - 1) / SLICE_W;
      genvar slice;
      for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_slice
        localparam integer LOW = slice * SLICE_W;
        localparam integer BITS = (WIDTH - LOW < SLICE_W) ? WIDTH - LOW : SLICE_W;
        reg [BITS-1:0] mem[0:DEPTH-1];
        reg [BITS-1:0] rdata_q;
        always @(posedge clk_i) begin
          if (we_i) begin
            mem[waddr_i] <= wdata_i[LOW+:BITS];
          end
          if (re_i) begin
            rdata_q <= mem[raddr_i];
          end
        end
        assign rdata_o[LOW+:BITS] = rdata_q;
      end
    end
  endgenerate
`else
  // behavioural model, a read of the address written in the same cycle returns the old word
  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [WIDTH-1:0] rdata_q;

  always @(posedge clk_i) begin
    if (we_i) begin
      mem[waddr_i] <= wdata_i;
    end
    if (re_i) begin
      rdata_q <= mem[raddr_i];
    end
  end

  assign rdata_o = rdata_q;
`endif

endmodule

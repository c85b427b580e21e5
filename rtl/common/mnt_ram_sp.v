module mnt_ram_sp #(
    parameter integer WIDTH = 256,
    parameter integer DEPTH = 1024
) (
    input  wire                     clk_i,
    input  wire                     en_i,
    input  wire                     we_i,
    input  wire [$clog2(DEPTH)-1:0] addr_i,
    input  wire [        WIDTH-1:0] wdata_i,
    output wire [        WIDTH-1:0] rdata_o
);

`ifdef MNT_MACROS
  // macro shape: rows and width of one macro, chosen from the platform's single-port set
  localparam integer ADDR_W = $clog2(DEPTH);
  localparam integer FLOP_BITS_MAX = 4096;
  localparam integer MACRO_KIND = (WIDTH == 256 && DEPTH % 256 == 0) ? 1 :
      (WIDTH == 64 && DEPTH % 128 == 0) ? 2 : (WIDTH <= 39 && DEPTH == 2048) ? 3 :
      (WIDTH <= 32 && DEPTH % 256 == 0) ? 4 : 0;
  localparam integer MACRO_ROWS = (MACRO_KIND == 1) ? 256 : (MACRO_KIND == 2) ? 128 :
      (MACRO_KIND == 3) ? 2048 : 256;
  localparam integer MACRO_W = (MACRO_KIND == 1) ? 256 : (MACRO_KIND == 2) ? 64 :
      (MACRO_KIND == 3) ? 39 : 32;
  localparam integer ROW_W = $clog2(MACRO_ROWS);
  localparam integer PARTS = DEPTH / MACRO_ROWS;
  localparam integer SEL_W = (PARTS > 1) ? $clog2(PARTS) : 1;

  generate
    if (MACRO_KIND != 0) begin : g_macros
      wire [MACRO_W-1:0] part_rdata[0:PARTS-1];
      wire [MACRO_W-1:0] macro_wdata = {{(MACRO_W - WIDTH) {1'b0}}, wdata_i};
      wire [SEL_W-1:0] part_sel;
      reg [SEL_W-1:0] sel_q;
      genvar part;

      if (PARTS > 1) begin : g_sel
        assign part_sel = addr_i[ADDR_W-1:ROW_W];
      end else begin : g_one
        assign part_sel = {SEL_W{1'b0}};
      end

      for (part = 0; part < PARTS; part = part + 1) begin : g_part
        wire part_en = en_i && (part_sel == part);
        if (MACRO_KIND == 1) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk_i),
              .ce_in  (part_en),
              .we_in  (we_i),
              .addr_in(addr_i[ROW_W-1:0]),
              .wd_in  (macro_wdata),
              .rd_out (part_rdata[part])
          );
        end else if (MACRO_KIND == 2) begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk_i),
              .ce_in  (part_en),
              .we_in  (we_i),
              .addr_in(addr_i[ROW_W-1:0]),
              .wd_in  (macro_wdata),
              .rd_out (part_rdata[part])
          );
        end else if (MACRO_KIND == 3) begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk_i),
              .ce_in  (part_en),
              .we_in  (we_i),
              .addr_in(addr_i[ROW_W-1:0]),
              .wd_in  (macro_wdata),
              .rd_out (part_rdata[part])
          );
        end else begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk_i),
              .ce_in  (part_en),
              .we_in  (we_i),
              .addr_in(addr_i[ROW_W-1:0]),
              .wd_in  (macro_wdata),
              .rd_out (part_rdata[part])
          );
        end
      end

      always @(posedge clk_i) begin
        if (en_i) begin
          sel_q <= part_sel;
        end
      end

      if (PARTS > 1) begin : g_mux
        assign rdata_o = part_rdata[sel_q][WIDTH-1:0];
      end else begin : g_direct
        assign rdata_o = part_rdata[0][WIDTH-1:0];
      end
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
          if (en_i) begin
            if (we_i) begin
              mem[addr_i] <= wdata_i[LOW+:BITS];
            end else begin
              rdata_q <= mem[addr_i];
            end
          end
        end
        assign rdata_o[LOW+:BITS] = rdata_q;
      end
    end
  endgenerate
`else
  // behavioural model, read data holds until the next read
  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [WIDTH-1:0] rdata_q;

  always @(posedge clk_i) begin
    if (en_i) begin
      if (we_i) begin
        mem[addr_i] <= wdata_i;
      end else begin
        rdata_q <= mem[addr_i];
      end
    end
  end

  assign rdata_o = rdata_q;
`endif

endmodule

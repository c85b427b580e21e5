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
  localparam integer ADDR_W = $clog2(DEPTH);

  generate
    if (WIDTH == 256 && DEPTH % 256 == 0) begin : g_macro_256x256
      localparam integer PARTS = DEPTH / 256;
      localparam integer SEL_W = (PARTS > 1) ? $clog2(PARTS) : 1;
      wire [WIDTH-1:0] part_rdata[0:PARTS-1];
      reg [SEL_W-1:0] sel_q;
      genvar part;
      for (part = 0; part < PARTS; part = part + 1) begin : g_part
        wire part_en = en_i && ((PARTS == 1) || (addr_i[ADDR_W-1:8] == part));
        fakeram7_256x256 u_macro (
            .clk    (clk_i),
            .ce_in  (part_en),
            .we_in  (we_i),
            .addr_in(addr_i[7:0]),
            .wd_in  (wdata_i),
            .rd_out (part_rdata[part])
        );
      end
      if (PARTS > 1) begin : g_sel
        always @(posedge clk_i) begin
          if (en_i) begin
            sel_q <= addr_i[ADDR_W-1:8];
          end
        end
        assign rdata_o = part_rdata[sel_q];
      end else begin : g_one
        assign rdata_o = part_rdata[0];
      end
    end else if (WIDTH <= 39 && DEPTH == 2048) begin : g_macro_2048x39
      wire [38:0] macro_rdata;
      fakeram7_2048x39 u_macro (
          .clk    (clk_i),
          .ce_in  (en_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  ({{(39 - WIDTH) {1'b0}}, wdata_i}),
          .rd_out (macro_rdata)
      );
      assign rdata_o = macro_rdata[WIDTH-1:0];
    end else begin : g_flops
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

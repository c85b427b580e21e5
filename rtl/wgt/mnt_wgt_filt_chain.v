module mnt_wgt_filt_chain #(
    parameter integer N = 32
) (
    input  wire                   clk_i,
    input  wire                   en_i,
    input  wire [        8*N-1:0] data_i,
    output wire [8+$clog2(N)-1:0] sum_o
);

  `include "mnt_params.vh"

  // two chains of half a row each in the first cycle, their sum in the second
  localparam integer HALF = N / 2;
  localparam integer HALF_W = 8 + $clog2(HALF);

  reg [HALF_W-1:0] lower_q;
  reg [HALF_W-1:0] upper_q;
  reg [FILT_W-1:0] sum_q;

  genvar part;
  genvar index;
  generate
    for (part = 0; part < 2; part = part + 1) begin : g_part
      for (index = 0; index < HALF; index = index + 1) begin : g_link
        localparam integer LINK_W = 8 + $clog2(index + 1);
        wire [7:0] value = data_i[8*(part*HALF+index)+:8];
        wire [LINK_W-1:0] running;

        if (index == 0) begin : g_head
          assign running = value;
        end else begin : g_body
          localparam integer PREV_W = 8 + $clog2(index);
          wire [PREV_W-1:0] previous = g_link[index-1].running;
          assign running = {{(LINK_W - PREV_W) {previous[PREV_W-1]}}, previous} +
              {{(LINK_W - 8) {value[7]}}, value};
        end
      end
    end
  endgenerate

  always @(posedge clk_i) begin
    if (en_i) begin
      lower_q <= g_part[0].g_link[HALF-1].running;
      upper_q <= g_part[1].g_link[HALF-1].running;
      sum_q   <= {lower_q[HALF_W-1], lower_q} + {upper_q[HALF_W-1], upper_q};
    end
  end

  assign sum_o = sum_q;

endmodule

module mnt_wgt_filt_chain #(
    parameter integer N = 32
) (
    input  wire                   clk_i,
    input  wire                   en_i,
    input  wire [        8*N-1:0] data_i,
    output wire [8+$clog2(N)-1:0] sum_o
);

  `include "mnt_params.vh"

  // the chain is cut in half, the upper bytes wait one cycle
  localparam integer HALF = N / 2;

  reg [FILT_W-1:0] half_q;
  reg [8*HALF-1:0] upper_q;
  reg [FILT_W-1:0] sum_q;

  genvar index;
  generate
    for (index = 0; index < N; index = index + 1) begin : g_link
      wire [7:0] value;
      wire [FILT_W-1:0] extended = {{(FILT_W - 8) {value[7]}}, value};
      wire [FILT_W-1:0] running;

      if (index < HALF) begin : g_lower
        assign value = data_i[8*index+:8];
      end else begin : g_upper
        assign value = upper_q[8*(index-HALF)+:8];
      end

      if (index == 0) begin : g_head
        assign running = extended;
      end else if (index == HALF) begin : g_resume
        assign running = half_q + extended;
      end else begin : g_body
        assign running = g_link[index-1].running + extended;
      end
    end
  endgenerate

  always @(posedge clk_i) begin
    if (en_i) begin
      half_q  <= g_link[HALF-1].running;
      upper_q <= data_i[8*N-1:8*HALF];
      sum_q   <= g_link[N-1].running;
    end
  end

  assign sum_o = sum_q;

endmodule

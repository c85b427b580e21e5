module mnt_wgt_rowchk #(
    parameter integer N = 32
) (
    input  wire                   clk_i,
    input  wire                   rst_ni,
    input  wire                   valid_i,
    input  wire [        8*N-1:0] data_i,
    input  wire [8+$clog2(N)-1:0] filt_a_i,
    input  wire [8+$clog2(N)-1:0] filt_b_i,
    input  wire                   bank_i,
    output wire                   fault_valid_o,
    output wire                   fault_bank_o,
    output wire                   busy_o
);

  `include "mnt_params.vh"

  // four quarter sums in the first cycle, total and compare in the second
  localparam integer QUARTERS = 4;
  localparam integer QUARTER_BYTES = N / QUARTERS;
  localparam integer QUARTER_W = 8 + $clog2(QUARTER_BYTES);

  reg [QUARTERS*QUARTER_W-1:0] quarters_s1;
  reg [FILT_W-1:0] filt_a_s1;
  reg [FILT_W-1:0] filt_b_s1;
  reg valid_s1;
  reg bank_s1;
  reg fault_q;
  reg fault_bank_q;

  // quarter sums
  genvar quarter;
  genvar index;
  generate
    for (quarter = 0; quarter < QUARTERS; quarter = quarter + 1) begin : g_quarter
      for (index = 0; index < QUARTER_BYTES; index = index + 1) begin : g_byte
        localparam integer PART_W = 8 + $clog2(index + 1);
        wire [7:0] value = data_i[8*(quarter*QUARTER_BYTES+index)+:8];
        wire [PART_W-1:0] running;

        if (index == 0) begin : g_head
          assign running = value;
        end else begin : g_body
          localparam integer PREV_W = 8 + $clog2(index);
          wire [PREV_W-1:0] previous = g_byte[index-1].running;
          assign running = {{(PART_W - PREV_W) {previous[PREV_W-1]}}, previous} +
              {{(PART_W - 8) {value[7]}}, value};
        end
      end

      always @(posedge clk_i) begin
        if (valid_i) begin
          quarters_s1[quarter*QUARTER_W+:QUARTER_W] <= g_byte[QUARTER_BYTES-1].running;
        end
      end
    end
  endgenerate

  always @(posedge clk_i) begin
    if (valid_i) begin
      filt_a_s1 <= filt_a_i;
      filt_b_s1 <= filt_b_i;
      bank_s1   <= bank_i;
    end
  end

  // total and compare
  wire [QUARTER_W-1:0] quarter0 = quarters_s1[0*QUARTER_W+:QUARTER_W];
  wire [QUARTER_W-1:0] quarter1 = quarters_s1[1*QUARTER_W+:QUARTER_W];
  wire [QUARTER_W-1:0] quarter2 = quarters_s1[2*QUARTER_W+:QUARTER_W];
  wire [QUARTER_W-1:0] quarter3 = quarters_s1[3*QUARTER_W+:QUARTER_W];
  wire [QUARTER_W:0] lower = {quarter0[QUARTER_W-1], quarter0} + {quarter1[QUARTER_W-1], quarter1};
  wire [QUARTER_W:0] upper = {quarter2[QUARTER_W-1], quarter2} + {quarter3[QUARTER_W-1], quarter3};
  wire [FILT_W-1:0] total = {lower[QUARTER_W], lower} + {upper[QUARTER_W], upper};
  wire mismatch = (total != filt_a_s1) || (total != filt_b_s1);

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s1 <= 1'b0;
      fault_q <= 1'b0;
      fault_bank_q <= 1'b0;
    end else begin
      valid_s1 <= valid_i;
      fault_q <= valid_s1 && mismatch;
      fault_bank_q <= bank_s1;
    end
  end

  assign fault_valid_o = fault_q;
  assign fault_bank_o = fault_bank_q;
  assign busy_o = valid_s1 || fault_q;

endmodule

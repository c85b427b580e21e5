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
  localparam integer QUARTER_W = FILT_W - 2;

  reg [QUARTER_W-1:0] quarter_sum[0:QUARTERS-1];
  reg [QUARTERS*QUARTER_W-1:0] quarters_s1;
  reg [FILT_W-1:0] filt_a_s1;
  reg [FILT_W-1:0] filt_b_s1;
  reg valid_s1;
  reg bank_s1;
  reg fault_q;
  reg fault_bank_q;

  integer quarter;
  integer index;

  // quarter sums
  always @* begin
    for (quarter = 0; quarter < QUARTERS; quarter = quarter + 1) begin
      quarter_sum[quarter] = {QUARTER_W{1'b0}};
      for (index = 0; index < QUARTER_BYTES; index = index + 1) begin
        quarter_sum[quarter] = quarter_sum[quarter] + {
          {(QUARTER_W - 8) {data_i[8*(quarter*QUARTER_BYTES+index)+7]}},
          data_i[8*(quarter*QUARTER_BYTES+index)+:8]
        };
      end
    end
  end

  always @(posedge clk_i) begin
    if (valid_i) begin
      quarters_s1 <= {quarter_sum[3], quarter_sum[2], quarter_sum[1], quarter_sum[0]};
      filt_a_s1   <= filt_a_i;
      filt_b_s1   <= filt_b_i;
      bank_s1     <= bank_i;
    end
  end

  // total and compare
  wire [QUARTER_W-1:0] quarter0 = quarters_s1[0*QUARTER_W+:QUARTER_W];
  wire [QUARTER_W-1:0] quarter1 = quarters_s1[1*QUARTER_W+:QUARTER_W];
  wire [QUARTER_W-1:0] quarter2 = quarters_s1[2*QUARTER_W+:QUARTER_W];
  wire [QUARTER_W-1:0] quarter3 = quarters_s1[3*QUARTER_W+:QUARTER_W];
  wire [FILT_W-1:0] total = {{2{quarter0[QUARTER_W-1]}}, quarter0} +
      {{2{quarter1[QUARTER_W-1]}}, quarter1} + {{2{quarter2[QUARTER_W-1]}}, quarter2} +
      {{2{quarter3[QUARTER_W-1]}}, quarter3};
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

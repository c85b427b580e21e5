module mnt_out_walk_code #(
    parameter integer N = 32
) (
    input wire clk_i,
    input wire rst_ni,

    // a job starts with its live channels and k-group
    input wire         start_i,
    input wire [N-1:0] live_i,
    input wire [  1:0] kgroup_i,

    // a pixel is issued with its flags
    input wire issue_i,
    input wire close_i,
    input wire tile_end_i,

    // parity of each quarter of the live mask, parity of the request-last and tile-last flags,
    // and the low k-group bits, beside the bank read
    output wire [3:0] rd_live_par_o,
    output wire       rd_flag_par_o,
    output wire [1:0] rd_kgroup_o
);

  localparam integer QUARTER = N / 4;

  reg [3:0] act_live_par_q;
  reg [1:0] act_kgroup_q;
  reg [3:0] rd_live_par_q;
  reg rd_flag_par_q;
  reg [1:0] rd_kgroup_q;

  wire [3:0] live_par;
  genvar q;
  generate
    for (q = 0; q < 4; q = q + 1) begin : g_quarter
      assign live_par[q] = ^live_i[q*QUARTER+:QUARTER];
    end
  endgenerate

  // formed where the walk takes the job, so an upset of its own registers is seen
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      act_live_par_q <= 4'd0;
      act_kgroup_q <= 2'd0;
      rd_live_par_q <= 4'd0;
      rd_flag_par_q <= 1'b0;
      rd_kgroup_q <= 2'd0;
    end else begin
      if (start_i) begin
        act_live_par_q <= live_par;
        act_kgroup_q   <= kgroup_i;
      end
      if (issue_i) begin
        rd_live_par_q <= act_live_par_q;
        rd_flag_par_q <= close_i ^ tile_end_i;
        rd_kgroup_q   <= act_kgroup_q;
      end
    end
  end

  assign rd_live_par_o = rd_live_par_q;
  assign rd_flag_par_o = rd_flag_par_q;
  assign rd_kgroup_o   = rd_kgroup_q;

endmodule

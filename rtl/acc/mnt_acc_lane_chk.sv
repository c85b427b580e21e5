module mnt_acc_lane_chk #(
    parameter int N = 32
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                   sb_valid_i,
    input logic [$clog2(8*N)-1:0] sb_pixel_i,
    input logic                   valid_s2,
    input logic [$clog2(8*N)-1:0] pixel_s2,

    input logic [1:0] rmw_rd,
    input logic [1:0] rmw_wr,
    input logic [1:0] fix_rd,
    input logic [1:0] fix_wr,
    input logic [1:0] drain_rd
);

  // shared sizes, only some are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "mnt_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  // nothing is checked before the first reset
  logic reset_seen;
  always @(posedge clk_i or negedge rst_ni) begin
    if (rst_ni === 1'b0) begin
      reset_seen <= 1'b1;
    end
  end
  wire checking = (reset_seen === 1'b1) && (rst_ni === 1'b1);

  // one source per memory port and cycle
  property p_read_port;
    @(posedge clk_i) disable iff (!checking)
    (rmw_rd & fix_rd) == 0 && (rmw_rd & drain_rd) == 0 && (fix_rd & drain_rd) == 0;
  endproperty
  a_read_port :
  assert property (p_read_port);

  property p_write_port;
    @(posedge clk_i) disable iff (!checking) (rmw_wr & fix_wr) == 0;
  endproperty
  a_write_port :
  assert property (p_write_port);

  // no write into a bank the output stage reads
  property p_write_drain;
    @(posedge clk_i) disable iff (!checking) ((rmw_wr | fix_wr) & drain_rd) == 0;
  endproperty
  a_write_drain :
  assert property (p_write_drain);

  // the sum is written two cycles after its word was read
  property p_rmw_latency;
    @(posedge clk_i) disable iff (!checking) sb_valid_i |-> ##2 valid_s2 && pixel_s2 == $past(
        sb_pixel_i, 2
    );
  endproperty
  a_rmw_latency :
  assert property (p_rmw_latency);

  localparam int RMW_LAT = 2;
  if (RMW_LAT > ACC_RMW_MAX || RMW_LAT >= PASS_MIN_PERIOD) begin : g_rmw_budget
    $error("read-modify-write takes longer than the contract allows");
  end

endmodule

bind mnt_acc_lane mnt_acc_lane_chk #(
    .N(N)
) u_chk (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .sb_valid_i(sb_valid_i),
    .sb_pixel_i(sb_pixel_i),
    .valid_s2  (valid_s2),
    .pixel_s2  (pixel_s2),
    .rmw_rd    ({g_bank[1].rmw_rd, g_bank[0].rmw_rd}),
    .rmw_wr    ({g_bank[1].rmw_wr, g_bank[0].rmw_wr}),
    .fix_rd    ({g_bank[1].fix_rd, g_bank[0].fix_rd}),
    .fix_wr    ({g_bank[1].fix_wr, g_bank[0].fix_wr}),
    .drain_rd  ({g_bank[1].drain_rd, g_bank[0].drain_rd})
);

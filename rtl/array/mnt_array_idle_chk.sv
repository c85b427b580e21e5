module mnt_array_idle_chk #(
    parameter int N = 32
) (
    input logic clk_i,
    input logic rst_ni,
    input logic cmd_abort,
    input logic dma_idle,
    input logic act_idle,
    input logic act_arr_valid,
    input logic arr_idle
);

  // shared sizes, only some are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "mnt_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int IDLE_LAT = 2 * N + 8;

  // cycles since the later of the abort's rise and dma_idle, and since the last pixel in
  int   settled;
  int   quiet;
  logic abort_q;
  logic live_q;

  wire  live = live_q && rst_ni;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settled <= 0;
      quiet   <= 0;
      abort_q <= 1'b0;
      live_q  <= 1'b0;
    end else begin
      settled <= (cmd_abort && abort_q && dma_idle) ? settled + 1 : 0;
      quiet   <= act_arr_valid ? 0 : (quiet < IDLE_LAT ? quiet + 1 : quiet);
      abort_q <= cmd_abort;
      live_q  <= 1'b1;
    end
  end

  // these stay on while faults are injected into the array, whose records may then be wrong
  a_abort_idle_quiet :
  assert property (@(posedge clk_i) disable iff (!live)
      cmd_abort && quiet >= IDLE_LAT |-> arr_idle);
  a_abort_idle_bound :
  assert property (@(posedge clk_i) disable iff (!live)
      cmd_abort && settled >= ABORT_IDLE_MAX && act_idle |-> arr_idle);

endmodule

bind mnt_top mnt_array_idle_chk #(
    .N(N)
) u_mnt_array_idle_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_n),
    .cmd_abort    (cmd_abort),
    .dma_idle     (dma_idle),
    .act_idle     (act_idle),
    .act_arr_valid(act_arr_valid),
    .arr_idle     (arr_idle)
);

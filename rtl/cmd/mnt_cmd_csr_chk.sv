module mnt_cmd_csr_chk (
    input logic clk_i,
    input logic rst_ni,

    input logic fault_o,
    input logic dma_cmd_wd_reg_bad_i,
    input logic dma_idle_i,
    input logic reject_i,

    input logic        busy_q,
    input logic        abort_q,
    input logic        pop,
    input logic        layer_end,
    input logic [ 3:0] end_code,
    input logic        wd_reg_bad_q,
    input logic [ 3:0] layer_code_q,
    input logic [ 2:0] layer_client_q,
    input logic [31:0] err_addr_q
);

  `include "mnt_regs.vh"

  wire abort_end = layer_end && abort_q && !reject_i;

  // a W register failure comes only from a beat of the running layer
  a_wd_reg_bad_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dma_cmd_wd_reg_bad_i |->
      busy_q && !dma_idle_i);

  // the flag keeps every failure until the next layer starts
  a_wd_flag_set :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dma_cmd_wd_reg_bad_i |=> wd_reg_bad_q);
  a_wd_flag_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wd_reg_bad_q && !pop |=> wd_reg_bad_q);
  a_wd_flag_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop |=> !wd_reg_bad_q);

  // an abort after a failure ends UNCORRECTABLE with fault_o, and no bus error is recorded
  a_wd_abort_code :
  assert property (@(posedge clk_i) disable iff (!rst_ni) abort_end && wd_reg_bad_q |->
      end_code == CODE_UNCORRECTABLE);
  a_wd_abort_status :
  assert property (@(posedge clk_i) disable iff (!rst_ni) abort_end && wd_reg_bad_q |=>
      fault_o && layer_code_q == CODE_UNCORRECTABLE && layer_client_q == 3'd0 &&
      $stable(err_addr_q));

  c_wd_abort_end :
  cover property (@(posedge clk_i) disable iff (!rst_ni) abort_end && wd_reg_bad_q);

endmodule

bind mnt_cmd_csr mnt_cmd_csr_chk u_mnt_cmd_csr_chk (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .fault_o             (fault_o),
    .dma_cmd_wd_reg_bad_i(dma_cmd_wd_reg_bad_i),
    .dma_idle_i          (dma_idle_i),
    .reject_i            (reject_i),
    .busy_q              (busy_q),
    .abort_q             (abort_q),
    .pop                 (pop),
    .layer_end           (layer_end),
    .end_code            (end_code),
    .wd_reg_bad_q        (wd_reg_bad_q),
    .layer_code_q        (layer_code_q),
    .layer_client_q      (layer_client_q),
    .err_addr_q          (err_addr_q)
);

module mnt_rck_chk #(
    parameter int N = 32
) (
    input logic clk_i,
    input logic rst_ni,

    input logic cmd_abort_i,
    input logic rck_idle_o,

    input logic                         act_rck_valid_i,
    input logic                         rck_act_ready_o,
    input logic [N*(8+$clog2(8*N))-1:0] act_rck_sums_i,
    input logic [                  5:0] act_rck_slot_i,
    input logic                         act_rck_bank_i,
    input logic                         act_rck_first_i,
    input logic                         act_rck_last_i,

    input logic                 rck_wgt_rd_valid_o,
    input logic                 wgt_rck_rd_ready_i,
    input logic [          5:0] rck_wgt_rd_slot_o,
    input logic [$clog2(N)-1:0] rck_wgt_rd_row_o,
    input logic                 wgt_rck_rd_data_valid_i,

    input logic            rck_acc_valid_o,
    input logic            acc_rck_ready_i,
    input logic [32*N-1:0] rck_acc_ref_o,
    input logic            rck_acc_bank_o,

    input logic ent_valid_q,
    input logic out_valid_q
);

  `include "mnt_params.vh"

  wire sums_hs = act_rck_valid_i && rck_act_ready_o;
  wire rd_hs = rck_wgt_rd_valid_o && wgt_rck_rd_ready_i;
  wire [N*ISUM_W+8:0] sums_payload = {
    act_rck_sums_i, act_rck_slot_i, act_rck_bank_i, act_rck_first_i, act_rck_last_i
  };
  wire [5+LOG_N:0] rd_payload = {rck_wgt_rd_slot_o, rck_wgt_rd_row_o};
  wire [32*N:0] ref_payload = {rck_acc_ref_o, rck_acc_bank_o};

  // payloads of the previous cycle
  logic [N*ISUM_W+8:0] sums_payload_q;
  logic [5+LOG_N:0] rd_payload_q;
  logic [32*N:0] ref_payload_q;
  always_ff @(posedge clk_i) begin
    sums_payload_q <= sums_payload;
    rd_payload_q   <= rd_payload;
    ref_payload_q  <= ref_payload;
  end

  // passes held, reads issued and owed, rows expected next
  int passes;
  int owed;
  int issued_rows;
  int returned_rows;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      passes <= 0;
      owed <= 0;
      issued_rows <= 0;
      returned_rows <= 0;
    end else begin
      owed <= owed + int'(rd_hs) - int'(wgt_rck_rd_data_valid_i);
      if (cmd_abort_i) begin
        passes <= 0;
        issued_rows <= 0;
        returned_rows <= 0;
      end else begin
        passes <= passes + int'(sums_hs) -
            int'(wgt_rck_rd_data_valid_i && returned_rows % N == N - 1);
        issued_rows <= issued_rows + int'(rd_hs);
        returned_rows <= returned_rows + int'(wgt_rck_rd_data_valid_i);
      end
    end
  end

  // checks run from the cycle after reset and stay off while the reset is low
  logic live_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!live_q || !rst_ni || cmd_abort_i);

  // handshake stability
  a_sums_stable :
  assert property (act_rck_valid_i && !rck_act_ready_o |=>
      act_rck_valid_i && sums_payload == sums_payload_q);
  a_rd_stable :
  assert property (rck_wgt_rd_valid_o && !wgt_rck_rd_ready_i |=>
      rck_wgt_rd_valid_o && rd_payload == rd_payload_q);
  a_ref_stable :
  assert property (rck_acc_valid_o && !acc_rck_ready_i |=>
      rck_acc_valid_o && ref_payload == ref_payload_q);

  // pass entry
  a_one_pass :
  assert property (passes <= 1 && passes == int'(ent_valid_q));

  // rows are read in order, a pass's rows only while it is held
  a_row_order :
  assert property (rd_hs |-> int'(rck_wgt_rd_row_o) == issued_rows % N);
  a_rd_held :
  assert property (rd_hs |-> issued_rows < returned_rows - returned_rows % N + N * passes);
  a_data_owed :
  assert property (wgt_rck_rd_data_valid_i |-> owed > 0);

  // a last pass taken by an idle checker meets the latency bound, the loader never holds a
  // read for more than one cycle of each shadow load
  a_ref_latency :
  assert property (sums_hs && act_rck_last_i && !ent_valid_q && !out_valid_q |->
      ##[1:RCK_MAX_LAT] rck_acc_valid_o);

  // the lanes hold a result until it is taken
  a_rd_after_result :
  assert property (rd_hs |-> !out_valid_q);
  a_result_kept :
  assert property (out_valid_q |-> !wgt_rck_rd_data_valid_i);

  // idle means nothing owed
  a_idle :
  assert property (rck_idle_o |-> owed == 0 && passes == 0 && !rck_acc_valid_o);

  // under abort the checker is idle within the bound whatever its state, and stays idle
  int abort_cycles;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_cycles <= 0;
    end else if (!cmd_abort_i) begin
      abort_cycles <= 0;
    end else if (abort_cycles < ABORT_IDLE_MAX) begin
      abort_cycles <= abort_cycles + 1;
    end
  end

  a_abort_idle :
  assert property (disable iff (!live_q || !rst_ni) abort_cycles >= ABORT_IDLE_MAX |-> rck_idle_o);
  a_abort_stays_idle :
  assert property (disable iff (!live_q || !rst_ni) cmd_abort_i && rck_idle_o |=>
      rck_idle_o || !cmd_abort_i);

endmodule

bind mnt_rck mnt_rck_chk #(
    .N(N)
) u_mnt_rck_chk (
    .clk_i                  (clk_i),
    .rst_ni                 (rst_ni),
    .cmd_abort_i            (cmd_abort_i),
    .rck_idle_o             (rck_idle_o),
    .act_rck_valid_i        (act_rck_valid_i),
    .rck_act_ready_o        (rck_act_ready_o),
    .act_rck_sums_i         (act_rck_sums_i),
    .act_rck_slot_i         (act_rck_slot_i),
    .act_rck_bank_i         (act_rck_bank_i),
    .act_rck_first_i        (act_rck_first_i),
    .act_rck_last_i         (act_rck_last_i),
    .rck_wgt_rd_valid_o     (rck_wgt_rd_valid_o),
    .wgt_rck_rd_ready_i     (wgt_rck_rd_ready_i),
    .rck_wgt_rd_slot_o      (rck_wgt_rd_slot_o),
    .rck_wgt_rd_row_o       (rck_wgt_rd_row_o),
    .wgt_rck_rd_data_valid_i(wgt_rck_rd_data_valid_i),
    .rck_acc_valid_o        (rck_acc_valid_o),
    .acc_rck_ready_i        (acc_rck_ready_i),
    .rck_acc_ref_o          (rck_acc_ref_o),
    .rck_acc_bank_o         (rck_acc_bank_o),
    .ent_valid_q            (ent_valid_q),
    .out_valid_q            (out_valid_q)
);

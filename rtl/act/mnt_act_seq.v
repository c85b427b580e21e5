module mnt_act_seq #(
    parameter integer N = 32
) (
    clk_i,
    rst_ni,
    cmd_layer_start_i,
    cmd_abort_i,
    cmd_cfg_r_i,
    cmd_cfg_pad_left_i,
    cmd_cfg_cg_i,
    cmd_cfg_passes_i,
    cfg_plane_i,
    cfg_w_in_i,
    load_rows_i,
    job_valid_i,
    seq_job_take_o,
    job_addr_i,
    job_dwrap_i,
    job_ix_i,
    job_iy_i,
    job_rem_i,
    job_wrap_i,
    job_pixm1_i,
    job_one_i,
    job_gap_i,
    job_long_i,
    job_need_i,
    job_slot_i,
    job_bank_i,
    act_wgt_req_valid_o,
    wgt_act_req_ready_i,
    act_wgt_req_slot_o,
    act_wgt_req_bank_o,
    act_wgt_req_tag_o,
    wgt_act_shadow_ready_i,
    walk_pass_start_i,
    acc_act_syn_done_i,
    isum_free_i,
    seq_go_o,
    seq_addr_o,
    seq_dwrap_o,
    seq_ix_o,
    seq_iy_o,
    seq_ixw_o,
    seq_rem_o,
    seq_wrap_o,
    seq_pixm1_o,
    seq_one_o,
    seq_tile_first_o,
    seq_tile_last_o,
    seq_cg_last_o,
    seq_slot_o,
    seq_bank_o,
    seq_tag_o,
    seq_busy_o
);

  /* verilator lint_off UNUSEDPARAM */
  // shared size list, not every entry is used here
  `include "mnt_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer A = SP_ADDR_W;
  localparam integer XY_W = (DIM_W + 2 > SP_ADDR_W) ? DIM_W + 2 : SP_ADDR_W;

  input wire clk_i;
  input wire rst_ni;
  input wire cmd_layer_start_i;
  input wire cmd_abort_i;
  input wire [2:0] cmd_cfg_r_i;
  input wire [2:0] cmd_cfg_pad_left_i;
  input wire [CG_W-1:0] cmd_cfg_cg_i;
  input wire [PASS_W-1:0] cmd_cfg_passes_i;
  input wire [A-1:0] cfg_plane_i;
  input wire [A-1:0] cfg_w_in_i;
  input wire [DIM_W-1:0] load_rows_i;
  input wire job_valid_i;
  output wire seq_job_take_o;
  input wire [A-1:0] job_addr_i;
  input wire [A-1:0] job_dwrap_i;
  input wire [XY_W-1:0] job_ix_i;
  input wire [XY_W-1:0] job_iy_i;
  input wire [DIM_W-1:0] job_rem_i;
  input wire job_wrap_i;
  input wire [PIX_W-1:0] job_pixm1_i;
  input wire job_one_i;
  input wire [PIX_CNT_W-1:0] job_gap_i;
  input wire job_long_i;
  input wire [DIM_W-1:0] job_need_i;
  input wire [SLOT_W-1:0] job_slot_i;
  input wire job_bank_i;
  output wire act_wgt_req_valid_o;
  input wire wgt_act_req_ready_i;
  output wire [SLOT_W-1:0] act_wgt_req_slot_o;
  output wire act_wgt_req_bank_o;
  output wire [1:0] act_wgt_req_tag_o;
  input wire wgt_act_shadow_ready_i;
  input wire walk_pass_start_i;
  input wire acc_act_syn_done_i;
  input wire isum_free_i;
  output wire seq_go_o;
  output wire [A-1:0] seq_addr_o;
  output wire [A-1:0] seq_dwrap_o;
  output wire [XY_W-1:0] seq_ix_o;
  output wire [XY_W-1:0] seq_iy_o;
  output wire [XY_W-1:0] seq_ixw_o;
  output wire [DIM_W-1:0] seq_rem_o;
  output wire seq_wrap_o;
  output wire [PIX_W-1:0] seq_pixm1_o;
  output wire seq_one_o;
  output wire seq_tile_first_o;
  output wire seq_tile_last_o;
  output wire seq_cg_last_o;
  output wire [SLOT_W-1:0] seq_slot_o;
  output wire seq_bank_o;
  output wire [1:0] seq_tag_o;
  output wire seq_busy_o;

  // current job
  reg job_on_q;
  reg [A-1:0] job_dwrap_q;
  reg [XY_W-1:0] job_ix_q;
  reg [DIM_W-1:0] job_rem_q;
  reg job_wrap_q;
  reg [PIX_W-1:0] job_pixm1_q;
  reg job_one_q;
  reg [PIX_CNT_W-1:0] job_gap_q;
  reg job_long_q;
  reg [DIM_W-1:0] job_need_q;
  reg job_bank_q;

  // next pass, taps in the order ky, kx, channel group
  reg [PASS_W-1:0] pass_left_q;
  reg [CG_W-1:0] cg_left_q;
  reg [2:0] kx_left_q;
  reg pass_first_q;
  reg pass_last_q;
  reg cg_last_q;
  reg kx_last_q;
  reg [SLOT_W-1:0] slot_q;
  reg [A-1:0] addr_q;
  reg [A-1:0] tap_q;
  reg [A-1:0] ky_row_q;
  reg [XY_W-1:0] ix_q;
  reg [XY_W-1:0] ixw_q;
  reg [XY_W-1:0] iy_q;

  // pass start state
  reg req_valid_q;
  reg req_done_q;
  reg wait_pulse_q;
  reg [1:0] tag_q;
  reg [1:0] await_q;
  reg [1:0] bufs_q;
  reg [PIX_CNT_W-1:0] gap_q;

  wire [CG_W-1:0] cg_m1 = cmd_cfg_cg_i - {{(CG_W - 1) {1'b0}}, 1'b1};
  wire [2:0] r_m1 = cmd_cfg_r_i - 3'd1;
  wire [PASS_W-1:0] passes_m1 = cmd_cfg_passes_i - {{(PASS_W - 1) {1'b0}}, 1'b1};
  wire [XY_W-1:0] ixw_start = {XY_W{1'b0}} - {{(XY_W - 3) {1'b0}}, cmd_cfg_pad_left_i};
  wire [A-1:0] ky_row_next = ky_row_q + cfg_w_in_i;
  wire [A-1:0] tap_next = tap_q + {{(A - 1) {1'b0}}, 1'b1};
  wire [XY_W-1:0] xy_one = {{(XY_W - 1) {1'b0}}, 1'b1};

  // start gates
  wire rows_ok = (load_rows_i > job_need_q);
  wire buf_ok = (bufs_q != 2'd2);
  wire gap_ok = (gap_q == {PIX_CNT_W{1'b0}});
  wire last_ok = !pass_last_q || (await_q == 2'd0) || ((await_q == 2'd1) && job_long_q);
  wire go = job_on_q && req_done_q && wgt_act_shadow_ready_i && rows_ok && buf_ok &&
      gap_ok && last_ok && !cmd_abort_i && !cmd_layer_start_i;
  wire take = !job_on_q && job_valid_i && !cmd_abort_i && !cmd_layer_start_i;
  wire req_fire = req_valid_q && wgt_act_req_ready_i;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_on_q     <= 1'b0;
      job_dwrap_q  <= {A{1'b0}};
      job_ix_q     <= {XY_W{1'b0}};
      job_rem_q    <= {DIM_W{1'b0}};
      job_wrap_q   <= 1'b0;
      job_pixm1_q  <= {PIX_W{1'b0}};
      job_one_q    <= 1'b0;
      job_gap_q    <= {PIX_CNT_W{1'b0}};
      job_long_q   <= 1'b0;
      job_need_q   <= {DIM_W{1'b0}};
      job_bank_q   <= 1'b0;
      pass_left_q  <= {PASS_W{1'b0}};
      cg_left_q    <= {CG_W{1'b0}};
      kx_left_q    <= 3'd0;
      pass_first_q <= 1'b0;
      pass_last_q  <= 1'b0;
      cg_last_q    <= 1'b0;
      kx_last_q    <= 1'b0;
      slot_q       <= {SLOT_W{1'b0}};
      addr_q       <= {A{1'b0}};
      tap_q        <= {A{1'b0}};
      ky_row_q     <= {A{1'b0}};
      ix_q         <= {XY_W{1'b0}};
      ixw_q        <= {XY_W{1'b0}};
      iy_q         <= {XY_W{1'b0}};
    end else if (cmd_layer_start_i || cmd_abort_i) begin
      job_on_q <= 1'b0;
    end else if (take) begin
      job_on_q     <= 1'b1;
      job_dwrap_q  <= job_dwrap_i;
      job_ix_q     <= job_ix_i;
      job_rem_q    <= job_rem_i;
      job_wrap_q   <= job_wrap_i;
      job_pixm1_q  <= job_pixm1_i;
      job_one_q    <= job_one_i;
      job_gap_q    <= job_gap_i;
      job_long_q   <= job_long_i;
      job_need_q   <= job_need_i;
      job_bank_q   <= job_bank_i;
      pass_left_q  <= passes_m1;
      cg_left_q    <= cg_m1;
      kx_left_q    <= r_m1;
      pass_first_q <= 1'b1;
      pass_last_q  <= (passes_m1 == {PASS_W{1'b0}});
      cg_last_q    <= (cg_m1 == {CG_W{1'b0}});
      kx_last_q    <= (r_m1 == 3'd0);
      slot_q       <= job_slot_i;
      addr_q       <= job_addr_i;
      tap_q        <= job_addr_i;
      ky_row_q     <= job_addr_i;
      ix_q         <= job_ix_i;
      ixw_q        <= ixw_start;
      iy_q         <= job_iy_i;
    end else if (go) begin
      if (pass_last_q) begin
        job_on_q <= 1'b0;
      end
      pass_left_q  <= pass_left_q - {{(PASS_W - 1) {1'b0}}, 1'b1};
      pass_last_q  <= (pass_left_q == {{(PASS_W - 1) {1'b0}}, 1'b1});
      pass_first_q <= 1'b0;
      slot_q       <= slot_q + {{(SLOT_W - 1) {1'b0}}, 1'b1};
      if (!cg_last_q) begin
        cg_left_q <= cg_left_q - {{(CG_W - 1) {1'b0}}, 1'b1};
        cg_last_q <= (cg_left_q == {{(CG_W - 1) {1'b0}}, 1'b1});
        addr_q    <= addr_q + cfg_plane_i;
      end else begin
        cg_left_q <= cg_m1;
        cg_last_q <= (cg_m1 == {CG_W{1'b0}});
        if (!kx_last_q) begin
          kx_left_q <= kx_left_q - 3'd1;
          kx_last_q <= (kx_left_q == 3'd1);
          tap_q     <= tap_next;
          addr_q    <= tap_next;
          ix_q      <= ix_q + xy_one;
          ixw_q     <= ixw_q + xy_one;
        end else begin
          kx_left_q <= r_m1;
          kx_last_q <= (r_m1 == 3'd0);
          ky_row_q  <= ky_row_next;
          tap_q     <= ky_row_next;
          addr_q    <= ky_row_next;
          ix_q      <= job_ix_q;
          ixw_q     <= ixw_start;
          iy_q      <= iy_q + xy_one;
        end
      end
    end
  end

  // weight request for the next pass, raised once the previous start has been presented
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q  <= 1'b0;
      req_done_q   <= 1'b0;
      wait_pulse_q <= 1'b0;
      tag_q        <= 2'd0;
      await_q      <= 2'd0;
      bufs_q       <= 2'd0;
      gap_q        <= {PIX_CNT_W{1'b0}};
    end else if (cmd_layer_start_i) begin
      // the pass tag and the sum buffers run on from the previous layer
      req_valid_q  <= 1'b0;
      req_done_q   <= 1'b0;
      wait_pulse_q <= 1'b0;
      await_q      <= 2'd0;
      gap_q        <= {PIX_CNT_W{1'b0}};
    end else begin
      if (cmd_abort_i || req_fire) begin
        req_valid_q <= 1'b0;
      end else if (job_on_q && !req_done_q && (!wait_pulse_q || walk_pass_start_i)) begin
        req_valid_q <= 1'b1;
      end

      if (cmd_abort_i || go) begin
        req_done_q <= 1'b0;
      end else if (req_fire) begin
        req_done_q <= 1'b1;
      end

      // an upset of the walk's pass-first flag loses the start pulse, so an abort also clears it
      if (go) begin
        wait_pulse_q <= 1'b1;
      end else if (walk_pass_start_i || cmd_abort_i) begin
        wait_pulse_q <= 1'b0;
      end

      if (go) begin
        tag_q <= tag_q + 2'd1;
      end

      // a verdict of an earlier layer does not count
      await_q <= await_q + {1'b0, go && pass_last_q} -
          {1'b0, acc_act_syn_done_i && (await_q != 2'd0)};
      bufs_q <= bufs_q + {1'b0, go} - {1'b0, isum_free_i};

      if (go) begin
        gap_q <= job_gap_q;
      end else if (!gap_ok) begin
        gap_q <= gap_q - {{(PIX_CNT_W - 1) {1'b0}}, 1'b1};
      end
    end
  end

  assign seq_job_take_o      = take;
  assign act_wgt_req_valid_o = req_valid_q;
  assign act_wgt_req_slot_o  = slot_q;
  assign act_wgt_req_bank_o  = job_bank_q;
  assign act_wgt_req_tag_o   = tag_q;
  assign seq_go_o            = go;
  assign seq_addr_o          = addr_q;
  assign seq_dwrap_o         = job_dwrap_q;
  assign seq_ix_o            = ix_q;
  assign seq_iy_o            = iy_q;
  assign seq_ixw_o           = ixw_q;
  assign seq_rem_o           = job_rem_q;
  assign seq_wrap_o          = job_wrap_q;
  assign seq_pixm1_o         = job_pixm1_q;
  assign seq_one_o           = job_one_q;
  assign seq_tile_first_o    = pass_first_q;
  assign seq_tile_last_o     = pass_last_q;
  assign seq_cg_last_o       = cg_last_q;
  assign seq_slot_o          = slot_q;
  assign seq_bank_o          = job_bank_q;
  assign seq_tag_o           = tag_q;
  assign seq_busy_o          = job_on_q || req_valid_q || wait_pulse_q || (bufs_q != 2'd0);

endmodule

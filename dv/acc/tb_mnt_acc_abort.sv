module tb_mnt_acc_abort;

  parameter int N = 8;

  localparam int PIX_W = $clog2(8 * N);
  localparam int LOG_N = $clog2(N);
  localparam int IDLE_MAX = N + 9;
  localparam int SITES = 34;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic layer_start = 1'b0;
  logic abort = 1'b0;
  wire idle;

  wire rck_ready;
  wire vrd_valid;
  wire vrd_bank;
  wire [2:0] vrd_kind;
  wire [LOG_N-1:0] vrd_lane;
  wire [PIX_W-1:0] vrd_pixel;
  wire [31:0] vrd_syndrome;
  wire syn_done;
  wire [(N+1)*32-1:0] rd_data;

  // the array sends nothing, as after its last value under abort
  mnt_acc #(
      .N(N)
  ) dut (
      .clk_i                  (clk),
      .rst_ni                 (rst_n),
      .cmd_layer_start_i      (layer_start),
      .cmd_abort_i            (abort),
      .acc_idle_o             (idle),
      .arr_acc_psum_i         ('0),
      .arr_acc_csum_i         ('0),
      .arr_acc_valid_i        (1'b0),
      .arr_acc_pass_first_i   (1'b0),
      .arr_acc_tile_first_i   (1'b0),
      .arr_acc_tile_last_i    (1'b0),
      .arr_acc_bank_i         (1'b0),
      .arr_acc_pixel_i        ('0),
      .arr_acc_end_valid_i    (1'b0),
      .arr_acc_end_bank_i     (1'b0),
      .arr_acc_ck_valid_i     (1'b0),
      .arr_acc_ck_pass_first_i(1'b0),
      .arr_acc_ck_tile_first_i(1'b0),
      .arr_acc_ck_tile_last_i (1'b0),
      .arr_acc_ck_bank_i      (1'b0),
      .arr_acc_ck_pixel_i     ('0),
      .arr_acc_fault_valid_i  (1'b0),
      .arr_acc_fault_bank_i   (1'b0),
      .arr_acc_fault_src_i    ('0),
      .wgt_acc_fault_valid_i  (1'b0),
      .wgt_acc_fault_bank_i   (1'b0),
      .rck_acc_valid_i        (1'b0),
      .acc_rck_ready_o        (rck_ready),
      .rck_acc_ref_i          ('0),
      .rck_acc_bank_i         (1'b0),
      .acc_cmd_vrd_valid_o    (vrd_valid),
      .cmd_acc_vrd_ready_i    (abort),
      .acc_cmd_vrd_bank_o     (vrd_bank),
      .acc_cmd_vrd_kind_o     (vrd_kind),
      .acc_cmd_vrd_lane_o     (vrd_lane),
      .acc_cmd_vrd_pixel_o    (vrd_pixel),
      .acc_cmd_vrd_syndrome_o (vrd_syndrome),
      .acc_act_syn_done_o     (syn_done),
      .out_acc_rd_en_i        (1'b0),
      .out_acc_rd_bank_i      (1'b0),
      .out_acc_rd_pixel_i     ('0),
      .acc_out_rd_data_o      (rd_data)
  );

  // one upset of a control register, set to ones
  task automatic upset(int site, output string name);
    case (site)
      0: begin dut.busy_q[0] = 1'b1; name = "busy_q[0]"; end
      1: begin dut.busy_q[1] = 1'b1; name = "busy_q[1]"; end
      2: begin dut.last_q[0] = 1'b1; name = "last_q[0]"; end
      3: begin dut.last_q[1] = 1'b1; name = "last_q[1]"; end
      4: begin dut.ended_q[0] = 1'b1; name = "ended_q[0]"; end
      5: begin dut.ended_q[1] = 1'b1; name = "ended_q[1]"; end
      6: begin dut.done_count_q = '1; name = "done_count_q"; end
      7: begin dut.end_flag_q = '1; name = "end_flag_q"; end
      8: begin dut.repaired_q = 1'b1; name = "repaired_q"; end
      9: begin dut.rec_end_s1 = 1'b1; name = "rec_end_s1"; end
      10: begin dut.rec_end_s2 = 1'b1; name = "rec_end_s2"; end
      11: begin dut.rd_en_q = 1'b1; name = "rd_en_q"; end
      12: begin dut.g_lane[0].u_lane.valid_s1 = 1'b1; name = "lane 0 valid_s1"; end
      13: begin dut.g_lane[0].u_lane.valid_s2 = 1'b1; name = "lane 0 valid_s2"; end
      14: begin dut.g_lane[N].u_lane.valid_s1 = 1'b1; name = "checksum lane valid_s1"; end
      15: begin dut.g_lane[N/2].u_lane.tile_last_s1 = 1'b1; name = "lane N/2 tile_last_s1"; end
      16: begin dut.u_syn_a.read_q = 1'b1; name = "copy A read_q"; end
      17: begin dut.u_syn_b.round_q = '1; name = "copy B round_q"; end
      18: begin dut.u_syn_a.row_valid_q = 1'b1; name = "copy A row_valid_q"; end
      19: begin dut.u_syn_b.col_valid_q = 1'b1; name = "copy B col_valid_q"; end
      20: begin dut.u_vrd.eval_busy_q = 1'b1; name = "verdict eval_busy_q"; end
      21: begin dut.u_vrd.read_q = 1'b1; name = "verdict read_q"; end
      22: begin dut.u_vrd.held_q = 1'b1; name = "verdict held_q"; end
      23: begin dut.u_vrd.fix_valid_q = 1'b1; name = "verdict fix_valid_q"; end
      24: begin dut.u_vrd.row_done_q = 1'b1; name = "verdict row_done_q"; end
      25: begin dut.u_vrd.row_diff_seen_q = 1'b1; name = "verdict row_diff_seen_q"; end
      26: begin dut.u_vrd.col_done_q = '1; name = "verdict col_done_q"; end
      27: begin dut.u_vrd.flag_q[0] = '1; name = "verdict flag_q[0]"; end
      28: begin dut.u_vrd.col_count_q[1] = '1; name = "verdict col_count_q[1]"; end
      29: begin dut.u_fix.busy_q = 1'b1; name = "correction busy_q"; end
      30: begin dut.u_fix.rd_s1 = 1'b1; name = "correction rd_s1"; end
      31: begin dut.u_fix.wr_s4 = 1'b1; name = "correction wr_s4"; end
      32: begin dut.u_cmp.row_diff_valid_q = 1'b1; name = "compare row_diff_valid_q"; end
      default: begin dut.idle_q = 1'b0; name = "idle_q"; end
    endcase
  endtask

  int passed = 0;
  int failed = 0;

  // upset before or after the abort rises, then idle within the bound and idle after
  task automatic run_case(int site, int offset);
    string name;
    int waited;
    bit ok = 1'b1;
    @(negedge clk);
    abort = (offset >= 0);
    repeat ((offset >= 0) ? offset : -offset) @(negedge clk);
    upset(site, name);
    @(negedge clk);
    abort = 1'b1;
    waited = 0;
    while (!idle && waited <= IDLE_MAX) begin
      @(negedge clk);
      waited++;
    end
    if (!idle) begin
      ok = 1'b0;
      $error("upset of %s at offset %0d: not idle %0d cycles after it", name, offset, IDLE_MAX);
    end
    repeat (4) begin
      @(negedge clk);
      if (!idle) begin
        ok = 1'b0;
        $error("upset of %s at offset %0d: idle fell again under abort", name, offset);
      end
    end
    abort = 1'b0;
    layer_start = 1'b1;
    @(negedge clk);
    layer_start = 1'b0;
    repeat (4) @(negedge clk);
    if (ok) passed++;
    else failed++;
  endtask

  initial begin
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);
    for (int site = 0; site < SITES; site++) begin
      for (int offset = -3; offset <= 3; offset++) run_case(site, offset);
    end
    $display("acc_abort: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule

module fv_cmd_sched_units #(
    parameter int N = 8,
    parameter int TILE_LIMIT = 0,
    parameter int STALL_LIMIT = 0
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   layer_start_i,
    input  logic                   abort_i,
    input  logic                   end_i,
    input  logic [           15:0] cfg_layer_i,
    input  logic                   cfg_raw_i,
    input  logic [            8:0] cfg_kg_i,
    input  logic [            9:0] cfg_w_out_i,
    input  logic                   slot_split_i,
    input  logic [           12:0] tiles_last_i,
    input  logic [$clog2(8*N):0]   last_pixels_i,
    input  logic [$clog2(8*N):0]   step_rows_i,
    input  logic [            9:0] step_cols_i,
    output logic                   cmd_wgt_load_valid_o,
    input  logic                   wgt_cmd_load_ready_i,
    output logic [            8:0] cmd_wgt_load_kgroup_o,
    output logic [            5:0] cmd_wgt_load_slot_o,
    input  logic                   wgt_cmd_load_done_i,
    output logic                   cmd_out_param_valid_o,
    input  logic                   out_cmd_param_ready_i,
    output logic [            8:0] cmd_out_param_kgroup_o,
    input  logic                   out_cmd_param_done_i,
    output logic                   cmd_act_job_valid_o,
    input  logic                   act_cmd_job_ready_i,
    output logic [            8:0] cmd_act_job_kgroup_o,
    output logic [            5:0] cmd_act_job_slot_o,
    output logic [            9:0] cmd_act_job_oy_o,
    output logic [            9:0] cmd_act_job_ox_o,
    output logic [$clog2(8*N):0]   cmd_act_job_pixels_o,
    output logic                   cmd_act_job_bank_o,
    output logic                   cmd_act_job_retry_o,
    input  logic                   act_cmd_tile_fed_i,
    input  logic                   act_cmd_tile_fed_bank_i,
    input  logic                   arr_acc_end_valid_i,
    input  logic                   arr_acc_end_bank_i,
    input  logic                   pass_start_i,
    input  logic                   bus_busy_i,
    input  logic                   acc_cmd_vrd_valid_i,
    output logic                   cmd_acc_vrd_ready_o,
    input  logic                   acc_cmd_vrd_bank_i,
    input  logic [            2:0] acc_cmd_vrd_kind_i,
    input  logic [$clog2(N)-1:0]   acc_cmd_vrd_lane_i,
    input  logic [$clog2(8*N)-1:0] acc_cmd_vrd_pixel_i,
    input  logic [           31:0] acc_cmd_vrd_syndrome_i,
    output logic                   cmd_out_drain_valid_o,
    input  logic                   out_cmd_drain_ready_i,
    output logic                   cmd_out_drain_bank_o,
    output logic [            8:0] cmd_out_drain_kgroup_o,
    output logic [            9:0] cmd_out_drain_oy_o,
    output logic [            9:0] cmd_out_drain_ox_o,
    output logic [$clog2(8*N):0]   cmd_out_drain_pixels_o,
    input  logic                   out_cmd_bank_free_i,
    input  logic                   out_cmd_bank_free_bank_i,
    input  logic                   out_cmd_written_i,
    input  logic [            8:0] out_cmd_written_kgroup_i,
    input  logic                   out_cmd_drain_fault_i,
    input  logic [$clog2(8*N)-1:0] out_cmd_drain_fault_pixel_i,
    output logic                   done_o,
    output logic                   quiet_o,
    output logic                   fail_o,
    output logic                   corrected_o,
    output logic                   retried_o,
    output logic                   log_push_o,
    output logic [           15:0] log_layer_o,
    output logic [           12:0] log_channel_o,
    output logic [           19:0] log_tile_o,
    output logic                   log_retry_o,
    output logic [            2:0] log_kind_o,
    output logic [           17:0] log_pixel_o,
    output logic [           31:0] log_syndrome_o
);

  // the scheduler's three units, wired as the command processor wires them
  localparam int TILE_W = 9 + 18 - $clog2(8 * N) + 20 + 2 * 10 + $clog2(8 * N) + 1;

  wire sched_run;
  wire issue;
  wire issue_bank;
  wire issue_retry;
  wire [TILE_W-1:0] issue_entry;
  wire [1:0] bank_free;
  wire [1:0] bank_feed;
  wire bank_idle;
  wire issue_done;
  wire retry_valid;
  wire retry_pending;
  wire retry_push;
  wire [TILE_W-1:0] retry_entry;
  wire [1:0] tile_armed;
  wire last_issue;
  wire [1:0] tile_pass;
  wire stall_pass;
  wire check_fault;
  wire vrd_take = acc_cmd_vrd_valid_i && cmd_acc_vrd_ready_o;

  mnt_cmd_sched #(
      .N(N)
  ) u_sched (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .layer_start_i           (layer_start_i),
      .abort_i                 (abort_i),
      .end_i                   (end_i),
      .cfg_raw_i               (cfg_raw_i),
      .cfg_kg_i                (cfg_kg_i),
      .cfg_w_out_i             (cfg_w_out_i),
      .slot_split_i            (slot_split_i),
      .tiles_last_i            (tiles_last_i),
      .last_pixels_i           (last_pixels_i),
      .step_rows_i             (step_rows_i),
      .step_cols_i             (step_cols_i),
      .cmd_wgt_load_valid_o    (cmd_wgt_load_valid_o),
      .wgt_cmd_load_ready_i    (wgt_cmd_load_ready_i),
      .cmd_wgt_load_kgroup_o   (cmd_wgt_load_kgroup_o),
      .cmd_wgt_load_slot_o     (cmd_wgt_load_slot_o),
      .wgt_cmd_load_done_i     (wgt_cmd_load_done_i),
      .cmd_out_param_valid_o   (cmd_out_param_valid_o),
      .out_cmd_param_ready_i   (out_cmd_param_ready_i),
      .cmd_out_param_kgroup_o  (cmd_out_param_kgroup_o),
      .out_cmd_param_done_i    (out_cmd_param_done_i),
      .cmd_act_job_valid_o     (cmd_act_job_valid_o),
      .act_cmd_job_ready_i     (act_cmd_job_ready_i),
      .cmd_act_job_kgroup_o    (cmd_act_job_kgroup_o),
      .cmd_act_job_slot_o      (cmd_act_job_slot_o),
      .cmd_act_job_oy_o        (cmd_act_job_oy_o),
      .cmd_act_job_ox_o        (cmd_act_job_ox_o),
      .cmd_act_job_pixels_o    (cmd_act_job_pixels_o),
      .cmd_act_job_bank_o      (cmd_act_job_bank_o),
      .cmd_act_job_retry_o     (cmd_act_job_retry_o),
      .out_cmd_written_i       (out_cmd_written_i),
      .out_cmd_written_kgroup_i(out_cmd_written_kgroup_i),
      .bank_free_i             (bank_free),
      .retry_valid_i           (retry_valid),
      .retry_pending_i         (retry_pending),
      .retry_push_i            (retry_push),
      .retry_entry_i           (retry_entry),
      .run_o                   (sched_run),
      .issue_o                 (issue),
      .issue_bank_o            (issue_bank),
      .issue_retry_o           (issue_retry),
      .issue_entry_o           (issue_entry),
      .done_o                  (issue_done),
      .retried_o               (retried_o),
      .check_fault_o           (check_fault)
  );

  mnt_cmd_bank #(
      .N(N)
  ) u_bank (
      .clk_i                      (clk_i),
      .rst_ni                     (rst_ni),
      .layer_start_i              (layer_start_i),
      .abort_i                    (abort_i),
      .end_i                      (end_i),
      .run_i                      (sched_run),
      .cfg_layer_i                (cfg_layer_i),
      .issue_i                    (issue),
      .issue_bank_i               (issue_bank),
      .issue_retry_i              (issue_retry),
      .issue_entry_i              (issue_entry),
      .acc_cmd_vrd_valid_i        (acc_cmd_vrd_valid_i),
      .cmd_acc_vrd_ready_o        (cmd_acc_vrd_ready_o),
      .acc_cmd_vrd_bank_i         (acc_cmd_vrd_bank_i),
      .acc_cmd_vrd_kind_i         (acc_cmd_vrd_kind_i),
      .acc_cmd_vrd_lane_i         (acc_cmd_vrd_lane_i),
      .acc_cmd_vrd_pixel_i        (acc_cmd_vrd_pixel_i),
      .acc_cmd_vrd_syndrome_i     (acc_cmd_vrd_syndrome_i),
      .cmd_out_drain_valid_o      (cmd_out_drain_valid_o),
      .out_cmd_drain_ready_i      (out_cmd_drain_ready_i),
      .cmd_out_drain_bank_o       (cmd_out_drain_bank_o),
      .cmd_out_drain_kgroup_o     (cmd_out_drain_kgroup_o),
      .cmd_out_drain_oy_o         (cmd_out_drain_oy_o),
      .cmd_out_drain_ox_o         (cmd_out_drain_ox_o),
      .cmd_out_drain_pixels_o     (cmd_out_drain_pixels_o),
      .out_cmd_bank_free_i        (out_cmd_bank_free_i),
      .out_cmd_bank_free_bank_i   (out_cmd_bank_free_bank_i),
      .out_cmd_written_i          (out_cmd_written_i),
      .out_cmd_drain_fault_i      (out_cmd_drain_fault_i),
      .out_cmd_drain_fault_pixel_i(out_cmd_drain_fault_pixel_i),
      .out_cmd_drain_fault_src_i  (2'b01),
      .tile_armed_i               (tile_armed),
      .tile_pass_i                (tile_pass),
      .stall_pass_i               (stall_pass),
      .check_fault_i              (check_fault),
      .bank_free_o                (bank_free),
      .bank_feed_o                (bank_feed),
      .last_issue_o               (last_issue),
      .retry_valid_o              (retry_valid),
      .retry_pending_o            (retry_pending),
      .retry_push_o               (retry_push),
      .retry_entry_o              (retry_entry),
      .idle_o                     (bank_idle),
      .quiet_o                    (quiet_o),
      .fail_o                     (fail_o),
      .corrected_o                (corrected_o),
      .log_push_o                 (log_push_o),
      .log_layer_o                (log_layer_o),
      .log_channel_o              (log_channel_o),
      .log_tile_o                 (log_tile_o),
      .log_retry_o                (log_retry_o),
      .log_kind_o                 (log_kind_o),
      .log_pixel_o                (log_pixel_o),
      .log_syndrome_o             (log_syndrome_o)
  );

  assign done_o = issue_done && bank_idle;

  mnt_cmd_bound #(
      .N          (N),
      .TILE_LIMIT (TILE_LIMIT),
      .STALL_LIMIT(STALL_LIMIT)
  ) u_bound (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .busy_start_i           (layer_start_i),
      .layer_start_i          (layer_start_i),
      .end_i                  (end_i),
      .abort_i                (abort_i),
      .act_cmd_tile_fed_i     (act_cmd_tile_fed_i),
      .act_cmd_tile_fed_bank_i(act_cmd_tile_fed_bank_i),
      .arr_acc_end_valid_i    (arr_acc_end_valid_i),
      .arr_acc_end_bank_i     (arr_acc_end_bank_i),
      .bank_feed_i            (bank_feed),
      .last_issue_i           (last_issue),
      .vrd_take_i             (vrd_take),
      .vrd_bank_i             (acc_cmd_vrd_bank_i),
      .pass_start_i           (pass_start_i),
      .bus_busy_i             (bus_busy_i),
      .tile_armed_o           (tile_armed),
      .tile_pass_o            (tile_pass),
      .stall_pass_o           (stall_pass)
  );

endmodule

module mnt_cmd_csr (
    clk_i,
    rst_ni,
    apb_psel_i,
    apb_penable_i,
    apb_pwrite_i,
    apb_paddr_i,
    apb_pwdata_i,
    apb_prdata_o,
    apb_pready_o,
    apb_pslverr_o,
    irq_o,
    fault_o,
    queue_push_o,
    queue_push_addr_o,
    queue_pop_o,
    queue_flush_o,
    queue_level_i,
    queue_full_i,
    queue_empty_i,
    fetch_start_o,
    fetch_i,
    reject_i,
    layer_id_i,
    sched_done_i,
    sched_quiet_i,
    sched_fail_i,
    sched_corrected_i,
    sched_retried_i,
    log_pop_o,
    log_level_i,
    log_drop_i,
    log_layer_i,
    log_channel_i,
    log_tile_i,
    log_retry_i,
    log_kind_i,
    log_pixel_i,
    log_syndrome_i,
    dma_idle_i,
    act_idle_i,
    wgt_idle_i,
    rck_idle_i,
    acc_idle_i,
    out_idle_i,
    dma_cmd_err_valid_i,
    dma_cmd_err_code_i,
    dma_cmd_err_client_i,
    dma_cmd_err_addr_i,
    dma_cmd_wd_reg_bad_i,
    abort_req_o,
    abort_o,
    end_o
);

  parameter integer N = 32;

  // shared sizes and codes, only some are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "mnt_params.vh"
  `include "mnt_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer DESC_ADDR_W = ADDR_W - 6;
  localparam integer REG_W = 32;
  localparam integer WORD_ADDR_W = 10;
  localparam [7:0] ID_N = N[7:0];

  input wire clk_i;
  input wire rst_ni;

  input wire apb_psel_i;
  input wire apb_penable_i;
  input wire apb_pwrite_i;
  // byte lanes of the address are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [11:0] apb_paddr_i;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [REG_W-1:0] apb_pwdata_i;
  output reg [REG_W-1:0] apb_prdata_o;
  output wire apb_pready_o;
  output wire apb_pslverr_o;

  output wire irq_o;
  output wire fault_o;

  output wire queue_push_o;
  output wire [DESC_ADDR_W-1:0] queue_push_addr_o;
  output wire queue_pop_o;
  output wire queue_flush_o;
  input wire [STATUS_QLEVEL_W-1:0] queue_level_i;
  input wire queue_full_i;
  input wire queue_empty_i;

  output wire fetch_start_o;
  input wire fetch_i;
  input wire reject_i;
  input wire [DCFG_LAYER_W-1:0] layer_id_i;

  input wire sched_done_i;
  input wire sched_quiet_i;
  input wire sched_fail_i;
  input wire sched_corrected_i;
  input wire sched_retried_i;

  output wire log_pop_o;
  input wire [LOG_LEVEL_W-1:0] log_level_i;
  input wire log_drop_i;
  input wire [DCFG_LAYER_W-1:0] log_layer_i;
  input wire [CH_W-1:0] log_channel_i;
  input wire [LAYER_TILE_W-1:0] log_tile_i;
  input wire log_retry_i;
  input wire [VRD_W-1:0] log_kind_i;
  input wire [LAYER_PIX_W-1:0] log_pixel_i;
  input wire [ACC_W-1:0] log_syndrome_i;

  input wire dma_idle_i;
  input wire act_idle_i;
  input wire wgt_idle_i;
  input wire rck_idle_i;
  input wire acc_idle_i;
  input wire out_idle_i;

  input wire dma_cmd_err_valid_i;
  input wire [LSTAT_CODE_W-1:0] dma_cmd_err_code_i;
  input wire [CLIENT_W-1:0] dma_cmd_err_client_i;
  input wire [ADDR_W-1:0] dma_cmd_err_addr_i;
  input wire dma_cmd_wd_reg_bad_i;

  output wire abort_req_o;
  output wire abort_o;
  output wire end_o;

  // layer state
  reg busy_q;
  reg halted_q;
  reg abort_q;
  reg fault_q;
  reg wd_reg_bad_q;
  reg start_q;
  reg [LSTAT_CODE_W-1:0] abort_code_q;
  reg [CLIENT_W-1:0] err_client_q;
  reg [ADDR_W-1:0] err_addr_next_q;
  reg [REG_W-1:0] cycles_q;

  // registers
  reg [IRQ_W-1:0] irq_status_q;
  reg [IRQ_W-1:0] irq_enable_q;
  reg irq_q;
  reg [LSTAT_CODE_W-1:0] layer_code_q;
  reg [CLIENT_W-1:0] layer_client_q;
  reg [DCFG_LAYER_W-1:0] layer_id_q;
  reg [ADDR_W-1:0] err_addr_q;
  reg [REG_W-1:0] layer_cycles_q;
  reg [REG_W-1:0] cnt_layers_q;
  reg [REG_W-1:0] cnt_corrected_q;
  reg [REG_W-1:0] cnt_retries_q;
  reg [REG_W-1:0] cnt_uncorr_q;
  reg [REG_W-1:0] cnt_log_dropped_q;

  // apb decode, no wait states once out of reset
  wire access = apb_psel_i && apb_penable_i;
  wire write = access && apb_pwrite_i;
  wire read = access && !apb_pwrite_i;
  wire [WORD_ADDR_W-1:0] word = apb_paddr_i[11:2];

  wire write_ctrl = write && (word == REG_CTRL[11:2]);
  wire write_push = write && (word == REG_QUEUE_PUSH[11:2]);
  wire write_irq_status = write && (word == REG_IRQ_STATUS[11:2]);
  wire write_irq_enable = write && (word == REG_IRQ_ENABLE[11:2]);
  wire write_log_pop = write && (word == REG_LOG_POP[11:2]);

  wire ctrl_resume = write_ctrl && apb_pwdata_i[CTRL_RESUME];
  wire ctrl_abort = write_ctrl && apb_pwdata_i[CTRL_ABORT];
  wire ctrl_flush = write_ctrl && apb_pwdata_i[CTRL_FLUSH];
  wire ctrl_fault_clr = write_ctrl && apb_pwdata_i[CTRL_FAULT_CLR];

  // queue push, refused when full or not 64-byte aligned
  wire push_bad = queue_full_i || (apb_pwdata_i[5:0] != 6'd0);

  // the transfer of an access started in reset completes after the release
  assign apb_pready_o = access && rst_ni;
  assign apb_pslverr_o = write_push && push_bad && rst_ni;
  assign queue_push_o = write_push && !push_bad;
  assign queue_push_addr_o = apb_pwdata_i[ADDR_W-1:6];
  assign queue_flush_o = ctrl_flush;
  assign log_pop_o = write_log_pop;

  // next layer leaves the queue
  wire pop = !busy_q && !halted_q && !queue_empty_i;
  assign queue_pop_o = pop;

  // layer end
  wire units_idle = dma_idle_i && act_idle_i && wgt_idle_i && rck_idle_i && acc_idle_i && out_idle_i;
  wire settle = units_idle && sched_quiet_i;
  wire layer_end = busy_q && (reject_i || (settle && (abort_q || sched_done_i)));
  reg [LSTAT_CODE_W-1:0] end_code;
  always @(*) begin
    if (reject_i) begin
      end_code = CODE_REJECTED;
    end else if (abort_q) begin
      end_code = wd_reg_bad_q ? CODE_UNCORRECTABLE : abort_code_q;
    end else begin
      end_code = CODE_OK;
    end
  end
  wire end_ok = end_code == CODE_OK;
  wire end_bus = (end_code == CODE_RD_SLVERR) || (end_code == CODE_RD_DECERR) ||
      (end_code == CODE_WR_SLVERR) || (end_code == CODE_WR_DECERR);
  wire end_uncorr = end_code == CODE_UNCORRECTABLE;

  // abort sources, an uncorrectable tile ahead of a bus error ahead of software
  wire abort_open = busy_q && !abort_q && !layer_end;
  wire abort_fail = abort_open && sched_fail_i;
  wire abort_bus = abort_open && !sched_fail_i && dma_cmd_err_valid_i;
  wire abort_soft = abort_open && !sched_fail_i && !dma_cmd_err_valid_i && ctrl_abort;

  // A source raised in the last check cycle of a descriptor holds back its start pulse, so that
  // no unit sees a start together with the abort. The sources are taken ahead of abort_open to
  // keep the layer end off the path into the configuration enables.
  assign abort_req_o = sched_fail_i || dma_cmd_err_valid_i || ctrl_abort;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      halted_q <= 1'b0;
      abort_q <= 1'b0;
      start_q <= 1'b0;
      abort_code_q <= CODE_OK;
      err_client_q <= {CLIENT_W{1'b0}};
      err_addr_next_q <= {ADDR_W{1'b0}};
    end else begin
      start_q <= pop;
      if (pop) begin
        busy_q <= 1'b1;
      end else if (layer_end) begin
        busy_q <= 1'b0;
      end

      // a halt from this end outlives a resume in the same cycle
      if (layer_end && !end_ok) begin
        halted_q <= 1'b1;
      end else if (ctrl_resume) begin
        halted_q <= 1'b0;
      end

      if (layer_end) begin
        abort_q <= 1'b0;
      end else if (abort_fail || abort_bus || abort_soft) begin
        abort_q <= 1'b1;
      end

      if (abort_fail) begin
        abort_code_q <= CODE_UNCORRECTABLE;
      end else if (abort_bus) begin
        abort_code_q <= dma_cmd_err_code_i;
        err_client_q <= dma_cmd_err_client_i;
        err_addr_next_q <= dma_cmd_err_addr_i;
      end else if (abort_soft) begin
        abort_code_q <= CODE_ABORTED;
      end
    end
  end

  // A beat that failed in the W register may have written wrong bytes, which only the retry of
  // its tile writes again. A layer that ends through the clean abort after such a failure may
  // have dropped that retry, so it ends UNCORRECTABLE.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wd_reg_bad_q <= 1'b0;
    end else if (pop) begin
      wd_reg_bad_q <= 1'b0;
    end else if (dma_cmd_wd_reg_bad_i) begin
      wd_reg_bad_q <= 1'b1;
    end
  end

  // fault rises with the failing verdict and again at the layer end, where it beats FAULT_CLR
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_q <= 1'b0;
    end else if (abort_fail || (layer_end && end_uncorr)) begin
      fault_q <= 1'b1;
    end else if (ctrl_fault_clr) begin
      fault_q <= 1'b0;
    end
  end

  // layer cycles, from the descriptor request up to and including the end cycle
  wire [REG_W-1:0] cycles_next = fetch_i ? {{(REG_W - 1) {1'b0}}, 1'b1} : cycles_q + 1'b1;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycles_q <= {REG_W{1'b0}};
    end else if (busy_q) begin
      cycles_q <= cycles_next;
    end
  end

  // end-of-layer registers and counters
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      layer_code_q <= CODE_OK;
      layer_client_q <= {CLIENT_W{1'b0}};
      layer_id_q <= {DCFG_LAYER_W{1'b0}};
      err_addr_q <= {ADDR_W{1'b0}};
      layer_cycles_q <= {REG_W{1'b0}};
      cnt_layers_q <= {REG_W{1'b0}};
      cnt_uncorr_q <= {REG_W{1'b0}};
    end else if (layer_end) begin
      layer_code_q <= end_code;
      layer_client_q <= end_bus ? err_client_q : {CLIENT_W{1'b0}};
      layer_id_q <= layer_id_i;
      if (end_bus) begin
        err_addr_q <= err_addr_next_q;
      end
      layer_cycles_q <= cycles_next;
      if (end_ok) begin
        cnt_layers_q <= cnt_layers_q + 1'b1;
      end
      if (end_uncorr) begin
        cnt_uncorr_q <= cnt_uncorr_q + 1'b1;
      end
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_corrected_q <= {REG_W{1'b0}};
      cnt_retries_q <= {REG_W{1'b0}};
      cnt_log_dropped_q <= {REG_W{1'b0}};
    end else begin
      if (sched_corrected_i) begin
        cnt_corrected_q <= cnt_corrected_q + 1'b1;
      end
      if (sched_retried_i) begin
        cnt_retries_q <= cnt_retries_q + 1'b1;
      end
      if (log_drop_i) begin
        cnt_log_dropped_q <= cnt_log_dropped_q + 1'b1;
      end
    end
  end

  // interrupt, an event beats a clear in the same cycle
  reg [IRQ_W-1:0] irq_set;
  always @(*) begin
    irq_set = {IRQ_W{1'b0}};
    irq_set[IRQ_LAYER_DONE] = layer_end && end_ok;
    irq_set[IRQ_LAYER_ERROR] = layer_end && !end_ok;
    irq_set[IRQ_CORRECTED] = sched_corrected_i;
    irq_set[IRQ_LOG_OVERFLOW] = log_drop_i;
  end
  wire [IRQ_W-1:0] irq_clear = write_irq_status ? apb_pwdata_i[IRQ_W-1:0] : {IRQ_W{1'b0}};

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= {IRQ_W{1'b0}};
      irq_enable_q <= {IRQ_W{1'b0}};
      irq_q <= 1'b0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
      if (write_irq_enable) begin
        irq_enable_q <= apb_pwdata_i[IRQ_W-1:0];
      end
      irq_q <= |(irq_status_q & irq_enable_q);
    end
  end

  // read data
  wire [REG_W-1:0] reg_id = {ID_MAGIC, ID_VERSION, ID_N};
  reg  [REG_W-1:0] reg_status;
  reg  [REG_W-1:0] reg_layer_status;
  reg  [REG_W-1:0] reg_log_entry0;
  reg  [REG_W-1:0] reg_log_entry1;
  always @(*) begin
    reg_status = {REG_W{1'b0}};
    reg_status[STATUS_BUSY] = busy_q;
    reg_status[STATUS_HALTED] = halted_q;
    reg_status[STATUS_FAULT] = fault_q;
    reg_status[STATUS_ABORTING] = abort_q;
    reg_status[STATUS_QLEVEL_LSB+:STATUS_QLEVEL_W] = queue_level_i;

    reg_layer_status = {REG_W{1'b0}};
    reg_layer_status[LSTAT_CODE_LSB+:LSTAT_CODE_W] = layer_code_q;
    reg_layer_status[LSTAT_CLIENT_LSB+:LSTAT_CLIENT_W] = layer_client_q;
    reg_layer_status[LSTAT_LAYER_LSB+:DCFG_LAYER_W] = layer_id_q;

    reg_log_entry0 = {REG_W{1'b0}};
    reg_log_entry0[DCFG_LAYER_W-1:0] = log_layer_i;
    reg_log_entry0[LOG_CHANNEL_LSB+:CH_W] = log_channel_i;

    reg_log_entry1 = {REG_W{1'b0}};
    reg_log_entry1[LAYER_TILE_W-1:0] = log_tile_i;
    reg_log_entry1[LOG_RETRY_BIT] = log_retry_i;
    reg_log_entry1[LOG_KIND_LSB+:VRD_W] = log_kind_i;
  end

  always @(*) begin
    apb_prdata_o = {REG_W{1'b0}};
    if (read) begin
      case (word)
        REG_ID[11:2]: apb_prdata_o = reg_id;
        REG_STATUS[11:2]: apb_prdata_o = reg_status;
        REG_IRQ_STATUS[11:2]: apb_prdata_o[IRQ_W-1:0] = irq_status_q;
        REG_IRQ_ENABLE[11:2]: apb_prdata_o[IRQ_W-1:0] = irq_enable_q;
        REG_LAYER_STATUS[11:2]: apb_prdata_o = reg_layer_status;
        REG_ERR_ADDR[11:2]: apb_prdata_o = err_addr_q;
        REG_LAYER_CYCLES[11:2]: apb_prdata_o = layer_cycles_q;
        REG_CNT_LAYERS[11:2]: apb_prdata_o = cnt_layers_q;
        REG_CNT_CORRECTED[11:2]: apb_prdata_o = cnt_corrected_q;
        REG_CNT_RETRIES[11:2]: apb_prdata_o = cnt_retries_q;
        REG_CNT_UNCORR[11:2]: apb_prdata_o = cnt_uncorr_q;
        REG_CNT_LOG_DROPPED[11:2]: apb_prdata_o = cnt_log_dropped_q;
        REG_LOG_STATUS[11:2]: apb_prdata_o[LOG_LEVEL_W-1:0] = log_level_i;
        REG_LOG_ENTRY0[11:2]: apb_prdata_o = reg_log_entry0;
        REG_LOG_ENTRY1[11:2]: apb_prdata_o = reg_log_entry1;
        REG_LOG_ENTRY2[11:2]: apb_prdata_o[LAYER_PIX_W-1:0] = log_pixel_i;
        REG_LOG_ENTRY3[11:2]: apb_prdata_o = log_syndrome_i;
        default: apb_prdata_o = {REG_W{1'b0}};
      endcase
    end
  end

  assign irq_o = irq_q;
  assign fault_o = fault_q;
  assign fetch_start_o = start_q;
  assign abort_o = abort_q;
  assign end_o = layer_end;

endmodule

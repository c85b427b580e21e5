module mnt_act_load #(
    parameter integer N = 32,
    parameter integer LAND_DEPTH = 64
) (
    clk_i,
    rst_ni,
    cmd_layer_start_i,
    cmd_abort_i,
    cmd_cfg_cg_i,
    cmd_cfg_h_in_i,
    cmd_cfg_w_in_i,
    cmd_cfg_in_base_i,
    cmd_cfg_in_plane_i,
    cmd_cfg_in_row_i,
    cfg_ready_i,
    cfg_plane_i,
    cfg_w_in_i,
    act_dma_rd_valid_o,
    dma_act_rd_ready_i,
    act_dma_rd_addr_o,
    act_dma_rd_len_o,
    dma_act_rd_valid_i,
    dma_rd_data_i,
    load_wr_valid_o,
    load_wr_addr_o,
    load_wr_data_o,
    sp_wr_go_i,
    load_rows_o,
    load_busy_o
);

  /* verilator lint_off UNUSEDPARAM */
  // shared size list, not every entry is used here
  `include "mnt_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer A = SP_ADDR_W;
  localparam integer LAND_PTR_W = $clog2(LAND_DEPTH);
  localparam integer CREDIT_W = LAND_PTR_W + 1;
  localparam integer BEATS_W = $clog2(AXI_LEN_MAX) + 1;
  localparam [CREDIT_W-1:0] CREDIT_FULL = LAND_DEPTH[CREDIT_W-1:0];
  localparam [DIM_W-1:0] BURST_D = AXI_LEN_MAX[DIM_W-1:0];

  input wire clk_i;
  input wire rst_ni;
  input wire cmd_layer_start_i;
  input wire cmd_abort_i;
  input wire [CG_W-1:0] cmd_cfg_cg_i;
  input wire [DIM_W-1:0] cmd_cfg_h_in_i;
  input wire [DIM_W-1:0] cmd_cfg_w_in_i;
  input wire [ADDR_W-1:0] cmd_cfg_in_base_i;
  input wire [ADDR_W-1:0] cmd_cfg_in_plane_i;
  input wire [ADDR_W-1:0] cmd_cfg_in_row_i;
  input wire cfg_ready_i;
  input wire [A-1:0] cfg_plane_i;
  input wire [A-1:0] cfg_w_in_i;
  output wire act_dma_rd_valid_o;
  input wire dma_act_rd_ready_i;
  output wire [ADDR_W-1:0] act_dma_rd_addr_o;
  output wire [3:0] act_dma_rd_len_o;
  input wire dma_act_rd_valid_i;
  input wire [WORD_W-1:0] dma_rd_data_i;
  output wire load_wr_valid_o;
  output wire [A-1:0] load_wr_addr_o;
  output wire [WORD_W-1:0] load_wr_data_o;
  input wire sp_wr_go_i;
  output wire [DIM_W-1:0] load_rows_o;
  output wire load_busy_o;

  wire [  CG_W-1:0] cg_m1 = cmd_cfg_cg_i - {{(CG_W - 1) {1'b0}}, 1'b1};
  wire [ DIM_W-1:0] h_in_m1 = cmd_cfg_h_in_i - {{(DIM_W - 1) {1'b0}}, 1'b1};
  wire [ DIM_W-1:0] w_in_m1 = cmd_cfg_w_in_i - {{(DIM_W - 1) {1'b0}}, 1'b1};

  // address strides, registered so that their adds start at a flop
  reg  [ADDR_W-1:0] in_base_q;
  reg  [ADDR_W-1:0] in_plane_q;
  reg  [ADDR_W-1:0] in_row_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_base_q  <= {ADDR_W{1'b0}};
      in_plane_q <= {ADDR_W{1'b0}};
      in_row_q   <= {ADDR_W{1'b0}};
    end else begin
      in_base_q  <= cmd_cfg_in_base_i;
      in_plane_q <= cmd_cfg_in_plane_i;
      in_row_q   <= cmd_cfg_in_row_i;
    end
  end

  reg arm_q;
  reg land_on_q;
  reg [DIM_W-1:0] rows_q;
  wire load_init = arm_q && cfg_ready_i;
  wire start = load_init && !cmd_abort_i;

  // request walk: rows, then planes, then bursts of one row segment
  reg req_on_q;
  reg req_valid_q;
  reg [ADDR_W-1:0] req_addr_q;
  reg [ADDR_W-1:0] req_row_q;
  reg [ADDR_W-1:0] req_seg_q;
  reg [DIM_W-1:0] req_left_q;
  reg [DIM_W-1:0] req_y_q;
  reg [CG_W-1:0] req_cg_q;
  reg [CREDIT_W-1:0] credit_q;

  wire req_seg_end = (req_left_q <= BURST_D);
  wire [BEATS_W-1:0] req_beats = req_seg_end ? req_left_q[BEATS_W-1:0] : AXI_LEN_MAX[BEATS_W-1:0];
  wire [3:0] req_len = req_beats[3:0] - 4'd1;
  wire [CREDIT_W-1:0] req_need = {{(CREDIT_W - BEATS_W) {1'b0}}, req_beats};
  wire [ADDR_W-1:0] req_bytes = {
    {(ADDR_W - BEATS_W - BEAT_SHIFT) {1'b0}}, req_beats, {BEAT_SHIFT{1'b0}}
  };
  wire req_fire = req_valid_q && dma_act_rd_ready_i;
  wire req_row_end = req_seg_end && (req_cg_q == cg_m1);
  wire [ADDR_W-1:0] req_next_row = req_row_q + in_row_q;
  wire [ADDR_W-1:0] req_next_seg = req_seg_q + in_plane_q;
  wire sp_wr_go = sp_wr_go_i;

  // the abort acts on the two control flops only, the walk registers need no gating
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_on_q    <= 1'b0;
      req_valid_q <= 1'b0;
    end else if (cmd_layer_start_i || cmd_abort_i) begin
      req_on_q    <= 1'b0;
      req_valid_q <= 1'b0;
    end else if (start) begin
      req_on_q    <= 1'b1;
      req_valid_q <= 1'b0;
    end else if (req_fire) begin
      req_valid_q <= 1'b0;
      if (req_row_end && (req_y_q == h_in_m1)) begin
        req_on_q <= 1'b0;
      end
    end else if (req_on_q && !req_valid_q && (credit_q >= req_need)) begin
      req_valid_q <= 1'b1;
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_addr_q <= {ADDR_W{1'b0}};
      req_row_q  <= {ADDR_W{1'b0}};
      req_seg_q  <= {ADDR_W{1'b0}};
      req_left_q <= {DIM_W{1'b0}};
      req_y_q    <= {DIM_W{1'b0}};
      req_cg_q   <= {CG_W{1'b0}};
      credit_q   <= {CREDIT_W{1'b0}};
    end else if (load_init) begin
      req_addr_q <= in_base_q;
      req_row_q  <= in_base_q;
      req_seg_q  <= in_base_q;
      req_left_q <= cmd_cfg_w_in_i;
      req_y_q    <= {DIM_W{1'b0}};
      req_cg_q   <= {CG_W{1'b0}};
      credit_q   <= CREDIT_FULL;
    end else begin
      // a beat holds its credit until it is written to the scratchpad
      credit_q <= credit_q - (req_fire ? req_need : {CREDIT_W{1'b0}}) +
          {{(CREDIT_W - 1) {1'b0}}, sp_wr_go};
      if (req_fire) begin
        if (!req_seg_end) begin
          req_left_q <= req_left_q - {{(DIM_W - BEATS_W) {1'b0}}, req_beats};
          req_addr_q <= req_addr_q + req_bytes;
        end else if (req_row_end) begin
          req_left_q <= cmd_cfg_w_in_i;
          req_cg_q   <= {CG_W{1'b0}};
          req_y_q    <= req_y_q + {{(DIM_W - 1) {1'b0}}, 1'b1};
          req_row_q  <= req_next_row;
          req_seg_q  <= req_next_row;
          req_addr_q <= req_next_row;
        end else begin
          req_left_q <= cmd_cfg_w_in_i;
          req_cg_q   <= req_cg_q + {{(CG_W - 1) {1'b0}}, 1'b1};
          req_seg_q  <= req_next_seg;
          req_addr_q <= req_next_seg;
        end
      end
    end
  end

  assign act_dma_rd_valid_o = req_valid_q;
  assign act_dma_rd_addr_o  = req_addr_q;
  assign act_dma_rd_len_o   = req_len;

  // landing buffer
  // Under abort the DMA may drop requests it has not issued, so beats still owed are not
  // waited for. They are discarded if they arrive, and the DMA stays busy until they have.
  reg in_valid_s1;
  reg [WORD_W-1:0] in_data_s1;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_s1 <= 1'b0;
    end else begin
      in_valid_s1 <= dma_act_rd_valid_i && land_on_q && !cmd_abort_i && !cmd_layer_start_i;
    end
  end

  always @(posedge clk_i) begin
    if (dma_act_rd_valid_i) begin
      in_data_s1 <= dma_rd_data_i;
    end
  end

  // Two single-port banks take the entries in turn. An arriving beat is written at once,
  // and a read of the bank being written waits one cycle, after which reads and writes
  // alternate between the banks.
  reg [LAND_PTR_W:0] wr_ptr_q;
  reg [LAND_PTR_W:0] rd_ptr_q;
  reg rd_pend_q;
  reg rd_bank_q;
  reg [1:0] out_count_q;
  reg out_head_q;
  reg [WORD_W-1:0] out0_q;
  reg [WORD_W-1:0] out1_q;
  wire [WORD_W-1:0] bank_rdata[0:1];

  wire out_pop = sp_wr_go;
  wire [1:0] out_next = out_count_q + {1'b0, rd_pend_q} - {1'b0, out_pop};
  wire land_has = (wr_ptr_q != rd_ptr_q);
  wire land_rd = land_has && !(in_valid_s1 && (wr_ptr_q[0] == rd_ptr_q[0])) && (out_next != 2'd2);
  wire push_slot = out_head_q ^ out_count_q[0];

  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_land
      wire bank_wr = in_valid_s1 && (wr_ptr_q[0] == bank[0]);
      wire bank_rd = land_rd && (rd_ptr_q[0] == bank[0]);

      mnt_ram_sp #(
          .WIDTH(WORD_W),
          .DEPTH(LAND_DEPTH / 2)
      ) u_ram (
          .clk_i  (clk_i),
          .en_i   (bank_wr || bank_rd),
          .we_i   (bank_wr),
          .addr_i (bank_wr ? wr_ptr_q[LAND_PTR_W-1:1] : rd_ptr_q[LAND_PTR_W-1:1]),
          .wdata_i(in_data_s1),
          .rdata_o(bank_rdata[bank])
      );
    end
  endgenerate

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q    <= {(LAND_PTR_W + 1) {1'b0}};
      rd_ptr_q    <= {(LAND_PTR_W + 1) {1'b0}};
      rd_pend_q   <= 1'b0;
      rd_bank_q   <= 1'b0;
      out_count_q <= 2'd0;
      out_head_q  <= 1'b0;
    end else if (cmd_layer_start_i || cmd_abort_i) begin
      wr_ptr_q    <= {(LAND_PTR_W + 1) {1'b0}};
      rd_ptr_q    <= {(LAND_PTR_W + 1) {1'b0}};
      rd_pend_q   <= 1'b0;
      out_count_q <= 2'd0;
      out_head_q  <= 1'b0;
    end else begin
      if (in_valid_s1) begin
        wr_ptr_q <= wr_ptr_q + {{LAND_PTR_W{1'b0}}, 1'b1};
      end
      if (land_rd) begin
        rd_ptr_q <= rd_ptr_q + {{LAND_PTR_W{1'b0}}, 1'b1};
      end
      rd_pend_q   <= land_rd;
      rd_bank_q   <= rd_ptr_q[0];
      out_count_q <= out_next;
      if (out_pop) begin
        out_head_q <= !out_head_q;
      end
    end
  end

  // read data is held in two registers, because a macro output need not hold across a write
  always @(posedge clk_i) begin
    if (rd_pend_q && !push_slot) begin
      out0_q <= bank_rdata[rd_bank_q];
    end
    if (rd_pend_q && push_slot) begin
      out1_q <= bank_rdata[rd_bank_q];
    end
  end

  wire head_valid = (out_count_q != 2'd0);
  wire [WORD_W-1:0] land_rdata = out_head_q ? out1_q : out0_q;

  // scratchpad address of the head word, (cg*H_in + y)*W_in + x
  reg [A-1:0] dr_addr_q;
  reg [A-1:0] dr_seg_q;
  reg [A-1:0] dr_row_q;
  reg [DIM_W-1:0] dr_left_q;
  reg [CG_W-1:0] dr_cg_q;
  wire [A-1:0] dr_next_row = dr_row_q + cfg_w_in_i;
  wire [A-1:0] dr_next_seg = dr_seg_q + cfg_plane_i;
  wire dr_seg_end = (dr_left_q == {DIM_W{1'b0}});
  wire dr_row_end = dr_seg_end && (dr_cg_q == cg_m1);

  wire last_word = sp_wr_go && dr_row_end && (rows_q == h_in_m1);

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arm_q     <= 1'b0;
      land_on_q <= 1'b0;
    end else if (cmd_layer_start_i) begin
      arm_q     <= 1'b1;
      land_on_q <= 1'b0;
    end else if (cmd_abort_i) begin
      arm_q     <= 1'b0;
      land_on_q <= 1'b0;
    end else if (start) begin
      arm_q     <= 1'b0;
      land_on_q <= 1'b1;
    end else if (last_word) begin
      land_on_q <= 1'b0;
    end
  end

  // no word is written under abort, the buffer is emptied
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rows_q    <= {DIM_W{1'b0}};
      dr_addr_q <= {A{1'b0}};
      dr_seg_q  <= {A{1'b0}};
      dr_row_q  <= {A{1'b0}};
      dr_left_q <= {DIM_W{1'b0}};
      dr_cg_q   <= {CG_W{1'b0}};
    end else if (cmd_layer_start_i) begin
      rows_q <= {DIM_W{1'b0}};
    end else if (load_init) begin
      dr_addr_q <= {A{1'b0}};
      dr_seg_q  <= {A{1'b0}};
      dr_row_q  <= {A{1'b0}};
      dr_left_q <= w_in_m1;
      dr_cg_q   <= {CG_W{1'b0}};
    end else if (sp_wr_go) begin
      if (!dr_seg_end) begin
        dr_addr_q <= dr_addr_q + {{(A - 1) {1'b0}}, 1'b1};
        dr_left_q <= dr_left_q - {{(DIM_W - 1) {1'b0}}, 1'b1};
      end else if (dr_row_end) begin
        dr_left_q <= w_in_m1;
        dr_cg_q   <= {CG_W{1'b0}};
        dr_row_q  <= dr_next_row;
        dr_seg_q  <= dr_next_row;
        dr_addr_q <= dr_next_row;
        rows_q    <= rows_q + {{(DIM_W - 1) {1'b0}}, 1'b1};
      end else begin
        dr_left_q <= w_in_m1;
        dr_cg_q   <= dr_cg_q + {{(CG_W - 1) {1'b0}}, 1'b1};
        dr_seg_q  <= dr_next_seg;
        dr_addr_q <= dr_next_seg;
      end
    end
  end

  assign load_wr_valid_o = head_valid;
  assign load_wr_addr_o  = dr_addr_q;
  assign load_wr_data_o  = land_rdata;
  assign load_rows_o     = rows_q;
  assign load_busy_o     = arm_q || land_on_q;

endmodule

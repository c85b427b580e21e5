module mnt_act_sp #(
    parameter integer N = 32
) (
    clk_i,
    rst_ni,
    walk_rd_en_i,
    walk_rd_addr_i,
    walk_cg_last_i,
    cfg_keep_i,
    load_wr_valid_i,
    load_wr_addr_i,
    load_wr_data_i,
    sp_wr_go_o,
    sp_word_o
);

  /* verilator lint_off UNUSEDPARAM */
  // shared size list, not every entry is used here
  `include "mnt_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer A = SP_ADDR_W;
  localparam integer BANK_W = SP_ADDR_W - 3;
  localparam integer BANK_WORDS = SP_WORDS / SP_BANKS;

  input wire clk_i;
  input wire rst_ni;
  input wire [SP_BANKS-1:0] walk_rd_en_i;
  input wire [BANK_W-1:0] walk_rd_addr_i;
  input wire walk_cg_last_i;
  input wire [N-1:0] cfg_keep_i;
  input wire load_wr_valid_i;
  input wire [A-1:0] load_wr_addr_i;
  input wire [WORD_W-1:0] load_wr_data_i;
  output wire sp_wr_go_o;
  output wire [WORD_W-1:0] sp_word_o;

  // reads win, a write to a bank being read waits
  wire [2:0] wr_bank = load_wr_addr_i[2:0];
  wire wr_go = load_wr_valid_i && !walk_rd_en_i[wr_bank];

  wire [WORD_W-1:0] bank_rdata[0:SP_BANKS-1];

  genvar bank;
  generate
    for (bank = 0; bank < SP_BANKS; bank = bank + 1) begin : g_bank
      wire bank_wr = wr_go && (wr_bank == bank[2:0]);
      wire bank_rd = walk_rd_en_i[bank];

      mnt_ram_sp #(
          .WIDTH(WORD_W),
          .DEPTH(BANK_WORDS)
      ) u_ram (
          .clk_i  (clk_i),
          .en_i   (bank_rd || bank_wr),
          .we_i   (bank_wr),
          .addr_i (bank_rd ? walk_rd_addr_i : load_wr_addr_i[A-1:3]),
          .wdata_i(load_wr_data_i),
          .rdata_o(bank_rdata[bank])
      );
    end
  endgenerate

  // bank select in two levels, four banks each, then channel keep
  localparam integer HALF = SP_BANKS / 2;

  reg [SP_BANKS-1:0] sel_s2;
  reg cg_last_s2;
  reg cg_last_s3;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_s2     <= {SP_BANKS{1'b0}};
      cg_last_s2 <= 1'b0;
      cg_last_s3 <= 1'b0;
    end else begin
      sel_s2     <= walk_rd_en_i;
      cg_last_s2 <= walk_cg_last_i;
      cg_last_s3 <= cg_last_s2;
    end
  end

  reg [WORD_W-1:0] picked_low;
  reg [WORD_W-1:0] picked_high;
  integer sel_idx;

  always @(*) begin
    picked_low  = {WORD_W{1'b0}};
    picked_high = {WORD_W{1'b0}};
    for (sel_idx = 0; sel_idx < HALF; sel_idx = sel_idx + 1) begin
      picked_low  = picked_low | (bank_rdata[sel_idx] & {WORD_W{sel_s2[sel_idx]}});
      picked_high = picked_high | (bank_rdata[HALF+sel_idx] & {WORD_W{sel_s2[HALF+sel_idx]}});
    end
  end

  // the select is one-hot and unselected halves are zero, so the second level is an or
  reg [WORD_W-1:0] low_s3;
  reg [WORD_W-1:0] high_s3;

  always @(posedge clk_i) begin
    low_s3  <= picked_low;
    high_s3 <= picked_high;
  end

  wire [WORD_W-1:0] keep_bits;

  genvar byte_idx;
  generate
    for (byte_idx = 0; byte_idx < N; byte_idx = byte_idx + 1) begin : g_keep
      assign keep_bits[8*byte_idx+:8] = {8{cfg_keep_i[byte_idx] || !cg_last_s3}};
    end
  endgenerate

  reg [WORD_W-1:0] word_s4;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_s4 <= {WORD_W{1'b0}};
    end else begin
      word_s4 <= (low_s3 | high_s3) & keep_bits;
    end
  end

  assign sp_wr_go_o = wr_go;
  assign sp_word_o  = word_s4;

endmodule

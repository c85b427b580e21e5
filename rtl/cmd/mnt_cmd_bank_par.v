module mnt_cmd_bank_par (
    clk_i,
    rst_ni,
    clear_i,
    state_write_i,
    state_next_i,
    state_i,
    issue_i,
    issue_bank_i,
    issue_retry_i,
    issue_entry_i,
    keep_i,
    keep_bank_i,
    keep_noclean_i,
    noclean_i,
    record_i,
    state_good_o,
    record_good_o
);

  parameter integer N = 32;

  // shared sizes and codes, only some are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "mnt_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer BANKS = 2;
  localparam integer TILE_LOW_W = LAYER_PIX_W - PIX_W;
  localparam integer TILE_W = KG_W + TILE_LOW_W + LAYER_TILE_W + 2 * DIM_W + PIX_CNT_W;
  localparam integer DRAIN_W = TILE_W + 2;

  input wire clk_i;
  input wire rst_ni;
  input wire clear_i;

  input wire [BANKS-1:0] state_write_i;
  input wire [2*BANKS-1:0] state_next_i;
  input wire [2*BANKS-1:0] state_i;

  input wire issue_i;
  input wire issue_bank_i;
  input wire issue_retry_i;
  input wire [TILE_W-1:0] issue_entry_i;
  input wire keep_i;
  input wire keep_bank_i;
  input wire keep_noclean_i;
  input wire [BANKS-1:0] noclean_i;
  input wire [BANKS*DRAIN_W-1:0] record_i;

  output wire [BANKS-1:0] state_good_o;
  output wire [BANKS-1:0] record_good_o;

  integer i;

  // bank states, the parity is written with the state
  reg [BANKS-1:0] state_parity_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_parity_q <= {BANKS{1'b0}};
    end else if (clear_i) begin
      state_parity_q <= {BANKS{1'b0}};
    end else begin
      for (i = 0; i < BANKS; i = i + 1) begin
        if (state_write_i[i]) begin
          state_parity_q[i] <= ^state_next_i[2*i+:2];
        end
      end
    end
  end

  // Tile records, set at the issue. The parity follows a change of the non-clean flag and is
  // never taken from the record, so an upset of the record stays visible.
  reg [BANKS-1:0] record_parity_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_parity_q <= {BANKS{1'b0}};
    end else begin
      if (issue_i) begin
        record_parity_q[issue_bank_i] <= issue_retry_i ^ (^issue_entry_i);
      end
      if (keep_i) begin
        record_parity_q[keep_bank_i] <= record_parity_q[keep_bank_i] ^ noclean_i[keep_bank_i] ^
            keep_noclean_i;
      end
    end
  end

  genvar b;
  generate
    for (b = 0; b < BANKS; b = b + 1) begin : g_bank
      assign state_good_o[b]  = state_parity_q[b] == ^state_i[2*b+:2];
      assign record_good_o[b] = record_parity_q[b] == ^record_i[b*DRAIN_W+:DRAIN_W];
    end
  endgenerate

endmodule

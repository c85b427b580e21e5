module mnt_cmd_pq_par (
    clk_i,
    rst_ni,
    clear_i,
    entry_i,
    entry_parity_o,
    wr_next_i,
    rd_next_i,
    level_next_i,
    held_next_i,
    wr_i,
    rd_i,
    level_i,
    held_i,
    word_i,
    copy_o,
    head_good_o,
    word_bad_o,
    check_fault_o
);

  parameter integer WIDTH = 8;
  parameter integer AHEAD = 0;

  localparam integer PTR_W = 3;
  localparam integer CNT_W = 4;

  input wire clk_i;
  input wire rst_ni;
  input wire clear_i;

  input wire [WIDTH-1:0] entry_i;
  output wire entry_parity_o;

  input wire [PTR_W-1:0] wr_next_i;
  input wire [PTR_W-1:0] rd_next_i;
  input wire [CNT_W-1:0] level_next_i;
  input wire held_next_i;
  input wire [PTR_W-1:0] wr_i;
  input wire [PTR_W-1:0] rd_i;
  input wire [CNT_W-1:0] level_i;
  input wire held_i;
  input wire [WIDTH:0] word_i;

  output wire copy_o;
  output wire head_good_o;
  output wire word_bad_o;
  output wire check_fault_o;

  // pointer and level parity
  reg [2:0] parity_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parity_q <= 3'b000;
    end else if (clear_i) begin
      parity_q <= 3'b000;
    end else begin
      parity_q <= {^level_next_i, ^rd_next_i, ^wr_next_i};
    end
  end

  wire ptr_bad = parity_q != {^level_i, ^rd_i, ^wr_i};

  // A read-ahead head flag is kept twice, because a head set by an upset would offer the stale
  // entry in the output register, whose parity is still good.
  wire copy;
  generate
    if (AHEAD != 0) begin : g_copy
      reg copy_q;
      always @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          copy_q <= 1'b0;
        end else if (clear_i) begin
          copy_q <= 1'b0;
        end else begin
          copy_q <= held_next_i;
        end
      end
      assign copy = copy_q;
    end else begin : g_single
      // the flag is only the read of the previous cycle
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused = held_next_i;
      /* verilator lint_on UNUSEDSIGNAL */
      assign copy = held_i;
    end
  endgenerate

  // entry parity
  wire word_odd = ^word_i;
  wire word_bad = held_i && word_odd;

  assign entry_parity_o = ^entry_i;
  assign copy_o = copy;
  assign head_good_o = held_i && copy && !word_odd;
  assign word_bad_o = word_bad;
  assign check_fault_o = ptr_bad || word_bad || (held_i != copy);

endmodule

module mnt_acc_fix #(
    parameter integer N = 32
) (
    input wire clk_i,
    input wire rst_ni,
    input wire clear_i,

    input  wire                   req_valid_i,
    input  wire                   req_bank_i,
    input  wire [  $clog2(N)-1:0] req_lane_i,
    input  wire                   req_check_i,
    input  wire [$clog2(8*N)-1:0] req_pixel_i,
    input  wire [           31:0] req_value_i,
    output wire                   done_o,

    output wire                   rd_en_o,
    output wire                   wr_en_o,
    output wire                   bank_o,
    output wire [  $clog2(N)-1:0] lane_o,
    output wire                   check_o,
    output wire [$clog2(8*N)-1:0] pixel_o,
    output wire [           31:0] wdata_o,
    input  wire [ (N+1)*2*32-1:0] rdata_i
);

  // shared sizes, only some are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "mnt_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  // read, add or subtract, write, the request is held until done
  reg busy_q;
  reg rd_s1;
  reg rsp_s2;
  reg sub_s3;
  reg wr_s4;
  reg [ACC_W-1:0] old_s3;
  reg [ACC_W-1:0] new_s4;

  wire start = req_valid_i && !busy_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      rd_s1  <= 1'b0;
      rsp_s2 <= 1'b0;
      sub_s3 <= 1'b0;
      wr_s4  <= 1'b0;
    end else if (clear_i) begin
      busy_q <= 1'b0;
      rd_s1  <= 1'b0;
      rsp_s2 <= 1'b0;
      sub_s3 <= 1'b0;
      wr_s4  <= 1'b0;
    end else begin
      busy_q <= (busy_q && !wr_s4) || start;
      rd_s1  <= start;
      rsp_s2 <= rd_s1;
      sub_s3 <= rsp_s2;
      wr_s4  <= sub_s3;
    end
  end

  // a data lane loses the error, the checksum lane gains its column syndrome
  wire [ACC_W-1:0] data_word = rdata_i[{req_lane_i, req_bank_i}*ACC_W+:ACC_W];
  wire [ACC_W-1:0] check_word = rdata_i[(2*N+req_bank_i)*ACC_W+:ACC_W];
  wire [ACC_W-1:0] rdata_sel = req_check_i ? check_word : data_word;

  always @(posedge clk_i) begin
    if (rsp_s2) begin
      old_s3 <= rdata_sel;
    end
    if (sub_s3) begin
      if (req_check_i) begin
        new_s4 <= old_s3 + req_value_i;
      end else begin
        new_s4 <= old_s3 - req_value_i;
      end
    end
  end

  assign done_o  = wr_s4;
  assign rd_en_o = rd_s1;
  assign wr_en_o = wr_s4;
  assign bank_o  = req_bank_i;
  assign lane_o  = req_lane_i;
  assign check_o = req_check_i;
  assign pixel_o = req_pixel_i;
  assign wdata_o = new_s4;

endmodule

module mnt_out_walk_code #(
    parameter integer N = 32
) (
    input wire clk_i,
    input wire rst_ni,

    input wire        cfg_raw_i,
    input wire [12:0] cfg_k_i,
    input wire [ 9:0] cfg_w_out_i,
    input wire [31:0] cfg_out_base_i,
    input wire [31:0] cfg_out_plane_i,
    input wire [31:0] cfg_out_row_i,
    input wire        flush_i,

    // a drain job as the walk takes it from the command port
    input wire                 take_i,
    input wire                 job_bank_i,
    input wire [          8:0] job_kgroup_i,
    input wire [          9:0] job_oy_i,
    input wire [          9:0] job_ox_i,
    input wire [$clog2(8*N):0] job_pixels_i,

    // the walk's copy of the waiting job
    input wire                 next_valid_i,
    input wire                 next_bank_i,
    input wire [          8:0] next_kgroup_i,
    input wire [          9:0] next_oy_i,
    input wire [          9:0] next_ox_i,
    input wire [$clog2(8*N):0] next_pixels_i,

    // a job starts, a pixel is issued
    input wire start_i,
    input wire issue_i,

    // bank read, write request and tile entry as the walk presents them
    input wire                   rd_en_i,
    input wire                   rd_bank_i,
    input wire [$clog2(8*N)-1:0] rd_pixel_i,
    input wire                   rd_req_last_i,
    input wire                   rd_tile_last_i,
    input wire                   rd_buf_i,
    input wire                   req_push_i,
    input wire [           31:0] req_addr_i,
    input wire [            3:0] req_len_i,
    input wire                   tile_push_i,
    input wire [            8:0] tile_kgroup_i,

    // parity of each quarter of the live mask, parity of the request-last and tile-last flags,
    // the low k-group bits, and a failed walk check, beside the bank read
    output wire [3:0] rd_live_par_o,
    output wire       rd_flag_par_o,
    output wire [1:0] rd_kgroup_o,
    output wire       rd_bad_o
);

  // shared sizes, only some are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "mnt_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer QUARTER = N / 4;
  localparam integer LEN_W = 4;
  localparam integer REQ_PIX_W = 4;
  localparam integer CHUNK_W = 5;
  localparam integer REM_W = KG_W + LOG_N + 1;

  // The walk again, from the job on the command port: its own job slots, counters and address
  // steps, stepped by the walk's start and issue. Every bank read, request and tile entry the walk
  // presents is compared with it, and a difference fails the pixel read in that cycle or the next
  // one read.

  // waiting job
  reg next_valid_q;
  reg next_bad_q;
  reg next_bank_q;
  reg [KG_W-1:0] next_kgroup_q;
  reg [DIM_W-1:0] next_oy_q;
  reg [DIM_W-1:0] next_ox_q;
  reg [PIX_CNT_W-1:0] next_pixels_q;

  // layer strides
  reg [ADDR_W-1:0] out_base_q;
  reg [ADDR_W-1:0] out_plane_q;
  reg [ADDR_W-1:0] out_row_q;
  reg [DIM_W-1:0] w_last_q;

  // first address, row address and live parity of the waiting job
  reg [ADDR_W-1:0] plane_low_s1;
  reg [ADDR_W-1:0] plane_high_s1;
  reg [ADDR_W-1:0] row_low_s1;
  reg [ADDR_W-1:0] row_high_s1;
  reg [ADDR_W-1:0] column_s1;
  reg [REM_W-1:0] remain_s1;
  reg [ADDR_W-1:0] origin_s2;
  reg [ADDR_W-1:0] offset_s2;
  reg [ADDR_W-1:0] column_s2;
  reg [3:0] live_par_s2;
  reg [ADDR_W-1:0] addr_s3;
  reg [ADDR_W-1:0] row_next_s3;

  // active job
  reg act_valid_q;
  reg act_bad_q;
  reg act_bank_q;
  reg [KG_W-1:0] act_kgroup_q;
  reg [3:0] act_live_par_q;
  reg [PIX_W-1:0] act_index_q;
  reg [PIX_W-1:0] act_last_q;
  reg [DIM_W-1:0] act_ox_q;
  reg [REQ_PIX_W-1:0] open_pix_q;
  reg [ADDR_W-1:0] act_addr_q;
  reg [ADDR_W-1:0] act_row_next_q;
  reg [ADDR_W-1:0] open_addr_q;

  // what the walk must present one cycle after an issue
  reg exp_rd_q;
  reg exp_bad_q;
  reg exp_bank_q;
  reg exp_buf_q;
  reg [PIX_W-1:0] exp_pixel_q;
  reg exp_req_last_q;
  reg exp_tile_last_q;
  reg exp_req_q;
  reg [ADDR_W-1:0] exp_addr_q;
  reg [LEN_W-1:0] exp_len_q;
  reg exp_tile_q;
  reg [KG_W-1:0] exp_kgroup_q;

  // codes beside the read, a failure not yet given to a read, and a request or tile entry pushed
  // apart from the read flag that ends it
  reg [3:0] rd_live_par_q;
  reg rd_flag_par_q;
  reg [1:0] rd_kgroup_q;
  reg pending_q;
  reg broken_q;

  // pixel steps
  wire row_end = (act_ox_q == w_last_q);
  wire tile_end = (act_index_q == act_last_q);
  wire open_full = cfg_raw_i ? (open_pix_q == 4'd3) : (open_pix_q == 4'd15);
  wire close = row_end || tile_end || open_full;
  wire open_first = (open_pix_q == {REQ_PIX_W{1'b0}});
  wire [ADDR_W-1:0] pixel_bytes = cfg_raw_i ? (4 * N) : N;

  // the waiting job must match the walk's copy while it waits, and a take must find the slot
  // free, because the walk only takes into a free slot
  wire next_differs = next_valid_i && (!next_valid_q || (next_bank_i != next_bank_q) ||
      (next_kgroup_i != next_kgroup_q) || (next_oy_i != next_oy_q) || (next_ox_i != next_ox_q) ||
      (next_pixels_i != next_pixels_q));

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_valid_q <= 1'b0;
      next_bad_q <= 1'b0;
      next_bank_q <= 1'b0;
      next_kgroup_q <= {KG_W{1'b0}};
      next_oy_q <= {DIM_W{1'b0}};
      next_ox_q <= {DIM_W{1'b0}};
      next_pixels_q <= {PIX_CNT_W{1'b0}};
    end else if (flush_i) begin
      next_valid_q <= 1'b0;
      next_bad_q   <= 1'b0;
    end else if (take_i) begin
      next_valid_q <= 1'b1;
      next_bad_q <= next_valid_q;
      next_bank_q <= job_bank_i;
      next_kgroup_q <= job_kgroup_i;
      next_oy_q <= job_oy_i;
      next_ox_q <= job_ox_i;
      next_pixels_q <= job_pixels_i;
    end else if (start_i) begin
      next_valid_q <= 1'b0;
      next_bad_q   <= 1'b0;
    end else begin
      next_bad_q <= next_bad_q || next_differs;
    end
  end

  // strides registered so that the multiplies start at a flop
  always @(posedge clk_i) begin
    out_base_q  <= cfg_out_base_i;
    out_plane_q <= cfg_out_plane_i;
    out_row_q   <= cfg_out_row_i;
    w_last_q    <= cfg_w_out_i - 1'b1;
  end

  // channels g * N + k below K are live, so a quarter's parity is that of its live count, odd
  // only in a partly live quarter with an odd remainder
  wire [REM_W-1:0] kgroup_first = {1'b0, next_kgroup_q, {LOG_N{1'b0}}};
  wire [REM_W-1:0] remain = {{(REM_W - CH_W) {1'b0}}, cfg_k_i} - kgroup_first;
  wire [ADDR_W-1:0] ox_ext = {{(ADDR_W - DIM_W) {1'b0}}, next_ox_q};

  wire [3:0] live_par;
  genvar q;
  generate
    for (q = 0; q < 4; q = q + 1) begin : g_quarter
      localparam integer FIRST_INDEX = q * QUARTER;
      localparam integer AFTER_INDEX = (q + 1) * QUARTER;
      localparam [REM_W-2:0] FIRST = FIRST_INDEX[REM_W-2:0];
      localparam [REM_W-2:0] AFTER = AFTER_INDEX[REM_W-2:0];
      assign live_par[q] = !remain_s1[REM_W-1] && remain_s1[0] &&
          (remain_s1[REM_W-2:0] > FIRST) && (remain_s1[REM_W-2:0] < AFTER);
    end
  endgenerate

  always @(posedge clk_i) begin
    plane_low_s1 <= next_kgroup_q[CHUNK_W-1:0] * out_plane_q;
    plane_high_s1 <= next_kgroup_q[KG_W-1:CHUNK_W] * out_plane_q;
    row_low_s1 <= next_oy_q[CHUNK_W-1:0] * out_row_q;
    row_high_s1 <= next_oy_q[DIM_W-1:CHUNK_W] * out_row_q;
    column_s1 <= cfg_raw_i ? (ox_ext << (LOG_N + 2)) : (ox_ext << LOG_N);
    remain_s1 <= remain;
    origin_s2 <= out_base_q + plane_low_s1 + (plane_high_s1 << CHUNK_W);
    offset_s2 <= row_low_s1 + (row_high_s1 << CHUNK_W);
    column_s2 <= column_s1;
    live_par_s2 <= live_par;
    addr_s3 <= origin_s2 + offset_s2 + column_s2;
    row_next_s3 <= origin_s2 + offset_s2 + out_row_q;
  end

  // pixel walk
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      act_valid_q <= 1'b0;
      act_bad_q <= 1'b0;
      act_bank_q <= 1'b0;
      act_kgroup_q <= {KG_W{1'b0}};
      act_live_par_q <= 4'd0;
      act_index_q <= {PIX_W{1'b0}};
      act_last_q <= {PIX_W{1'b0}};
      act_ox_q <= {DIM_W{1'b0}};
      open_pix_q <= {REQ_PIX_W{1'b0}};
    end else if (flush_i) begin
      act_valid_q <= 1'b0;
      act_bad_q   <= 1'b0;
      open_pix_q  <= {REQ_PIX_W{1'b0}};
    end else if (start_i) begin
      act_valid_q <= 1'b1;
      act_bad_q <= next_bad_q || next_differs || !next_valid_q;
      act_bank_q <= next_bank_q;
      act_kgroup_q <= next_kgroup_q;
      act_live_par_q <= live_par_s2;
      act_index_q <= {PIX_W{1'b0}};
      act_last_q <= next_pixels_q[PIX_W-1:0] - 1'b1;
      act_ox_q <= next_ox_q;
      open_pix_q <= {REQ_PIX_W{1'b0}};
    end else if (issue_i) begin
      act_valid_q <= act_valid_q && !tile_end;
      act_index_q <= act_index_q + 1'b1;
      act_ox_q <= row_end ? {DIM_W{1'b0}} : act_ox_q + 1'b1;
      if (close) begin
        open_pix_q <= {REQ_PIX_W{1'b0}};
      end else begin
        open_pix_q <= open_pix_q + 1'b1;
      end
    end
  end

  // running addresses
  always @(posedge clk_i) begin
    if (start_i) begin
      act_addr_q <= addr_s3;
      act_row_next_q <= row_next_s3;
    end else if (issue_i) begin
      if (row_end) begin
        act_addr_q <= act_row_next_q;
        act_row_next_q <= act_row_next_q + out_row_q;
      end else begin
        act_addr_q <= act_addr_q + pixel_bytes;
      end
    end
    if (issue_i && open_first) begin
      open_addr_q <= act_addr_q;
    end
  end

  // expected outputs and the codes of the read
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      exp_rd_q <= 1'b0;
      exp_bad_q <= 1'b0;
      exp_bank_q <= 1'b0;
      exp_buf_q <= 1'b0;
      exp_pixel_q <= {PIX_W{1'b0}};
      exp_req_last_q <= 1'b0;
      exp_tile_last_q <= 1'b0;
      exp_req_q <= 1'b0;
      exp_addr_q <= {ADDR_W{1'b0}};
      exp_len_q <= {LEN_W{1'b0}};
      exp_tile_q <= 1'b0;
      exp_kgroup_q <= {KG_W{1'b0}};
      rd_live_par_q <= 4'd0;
      rd_flag_par_q <= 1'b0;
      rd_kgroup_q <= 2'd0;
    end else begin
      exp_rd_q   <= issue_i;
      exp_req_q  <= issue_i && close;
      exp_tile_q <= issue_i && tile_end;
      if (issue_i) begin
        exp_bad_q <= act_bad_q || !act_valid_q;
        exp_bank_q <= act_bank_q;
        exp_buf_q <= act_kgroup_q[0];
        exp_pixel_q <= act_index_q;
        exp_req_last_q <= close;
        exp_tile_last_q <= tile_end;
        rd_live_par_q <= act_live_par_q;
        rd_flag_par_q <= close ^ tile_end;
        rd_kgroup_q <= act_kgroup_q[1:0];
      end
      if (issue_i && close) begin
        exp_addr_q <= open_first ? act_addr_q : open_addr_q;
        exp_len_q  <= cfg_raw_i ? {open_pix_q[1:0], 2'b11} : open_pix_q;
      end
      if (issue_i && tile_end) begin
        exp_kgroup_q <= act_kgroup_q;
      end
    end
  end

  // compares with what the walk presents
  wire read_bad = rd_en_i && (!exp_rd_q || exp_bad_q || (rd_bank_i != exp_bank_q) ||
      (rd_buf_i != exp_buf_q) || (rd_pixel_i != exp_pixel_q) ||
      (rd_req_last_i != exp_req_last_q) || (rd_tile_last_i != exp_tile_last_q));
  wire read_lost = exp_rd_q && !rd_en_i;
  wire req_bad = (req_push_i != exp_req_q) ||
      (req_push_i && ((req_addr_i != exp_addr_q) || (req_len_i != exp_len_q)));
  wire tile_bad = (tile_push_i != exp_tile_q) || (tile_push_i && (tile_kgroup_i != exp_kgroup_q));
  wire fail = read_bad || read_lost || req_bad || tile_bad;

  // The write buffer pairs requests with the verdicts of their last beats, and tile entries with
  // tile ends, by order alone. A push without its flag, or a flag without its push, shifts every
  // later pair, so every later pixel of the layer fails until the abort clears the queues.
  wire queue_bad = (req_push_i != (rd_en_i && rd_req_last_i)) ||
      (tile_push_i != (rd_en_i && rd_tile_last_i));

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
      broken_q  <= 1'b0;
    end else if (flush_i) begin
      pending_q <= 1'b0;
      broken_q  <= 1'b0;
    end else begin
      pending_q <= (pending_q || fail) && !rd_en_i;
      broken_q  <= broken_q || queue_bad;
    end
  end

  assign rd_live_par_o = rd_live_par_q;
  assign rd_flag_par_o = rd_flag_par_q;
  assign rd_kgroup_o = rd_kgroup_q;
  assign rd_bad_o = rd_en_i && (pending_q || broken_q || fail || queue_bad);

endmodule

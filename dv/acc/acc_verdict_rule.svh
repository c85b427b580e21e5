// verdict rules of the interface specification, for the testbenches of mnt_acc_vrd
// the includer defines RULE_LANES and RULE_PIXELS and includes mnt_regs.vh first

typedef struct {
  logic [2:0] kind;
  int lane;
  int pixel;
  logic [31:0] syndrome;
} rule_verdict_t;

// pixels at and above the tile's pixel count carry no column syndrome
function automatic rule_verdict_t verdict_rule(logic [31:0] rows[RULE_LANES],
                                               logic [31:0] cols[RULE_PIXELS], int pixels,
                                               logic [CHK_SRC_W-1:0] sources);
  rule_verdict_t result;
  int row_count = 0;
  int col_count = 0;
  int row_low = 0;
  int col_low = 0;

  for (int lane = RULE_LANES - 1; lane >= 0; lane--) if (rows[lane] != 0) row_low = lane;
  for (int lane = 0; lane < RULE_LANES; lane++) if (rows[lane] != 0) row_count++;
  for (int pixel = pixels - 1; pixel >= 0; pixel--) if (cols[pixel] != 0) col_low = pixel;
  for (int pixel = 0; pixel < pixels; pixel++) if (cols[pixel] != 0) col_count++;

  if (sources != 0) begin
    result = '{kind: VRD_CHECKER, lane: 0, pixel: 0, syndrome: 32'(sources)};
  end else if (row_count == 0 && col_count == 0) begin
    result = '{kind: VRD_CLEAN, lane: 0, pixel: 0, syndrome: 0};
  end else if (row_count == 1 && col_count == 1 && rows[row_low] == cols[col_low]) begin
    result = '{kind: VRD_CORRECTED, lane: row_low, pixel: col_low, syndrome: cols[col_low]};
  end else if (row_count == 1 && col_count == 0) begin
    result = '{kind: VRD_ROW_CHECK, lane: row_low, pixel: 0, syndrome: rows[row_low]};
  end else if (row_count == 0 && col_count == 1) begin
    result = '{kind: VRD_COL_CHECK, lane: 0, pixel: col_low, syndrome: cols[col_low]};
  end else begin
    result = '{kind: VRD_UNCORR, lane: row_low, pixel: col_low,
               syndrome: (col_count != 0) ? cols[col_low] : rows[row_low]};
  end
  return result;
endfunction

package mnt_tb_pkg;

  `include "mnt_regs.vh"

  // only the N-independent constants of the parameter file are used here
  class mnt_const #(
      int N = 8
  );
    `include "mnt_params.vh"
  endclass

  typedef mnt_const#(8) prm;

  // two-state time, so that every stamp starts at zero
  typedef longint unsigned tb_time;

  localparam int MAX_N = 32;
  localparam int QUEUE_DEPTH = 16;
  localparam bit [1:0] RESP_OKAY = 2'b00;
  localparam bit [1:0] RESP_EXOKAY = 2'b01;
  localparam bit [1:0] RESP_SLVERR = 2'b10;
  localparam bit [1:0] RESP_DECERR = 2'b11;
  localparam bit [1:0] BURST_INCR = 2'b01;

  function automatic string code_name(bit [3:0] code);
    case (code)
      CODE_OK: return "OK";
      CODE_REJECTED: return "REJECTED";
      CODE_RD_SLVERR: return "RD_SLVERR";
      CODE_RD_DECERR: return "RD_DECERR";
      CODE_WR_SLVERR: return "WR_SLVERR";
      CODE_WR_DECERR: return "WR_DECERR";
      CODE_ABORTED: return "ABORTED";
      CODE_UNCORRECTABLE: return "UNCORRECTABLE";
      default: return $sformatf("code %0d", code);
    endcase
  endfunction

  function automatic string kind_name(bit [2:0] kind);
    case (kind)
      VRD_CLEAN: return "CLEAN";
      VRD_CORRECTED: return "CORRECTED";
      VRD_ROW_CHECK: return "ROW_CHECK";
      VRD_COL_CHECK: return "COL_CHECK";
      VRD_UNCORR: return "UNCORR";
      VRD_CHECKER: return "CHECKER";
      VRD_TIMEOUT: return "TIMEOUT";
      default: return $sformatf("kind %0d", kind);
    endcase
  endfunction

  // pass and fail tally, one final line
  class mnt_report;
    static string test_name = "none";
    static int passed = 0;
    static int failed = 0;
    static int max_errors = 40;
    static bit finished = 0;

    static function void check(bit ok, string what);
      if (ok) passed++;
      else error(what);
    endfunction

    static function void error(string what);
      failed++;
      $error("[%0t] %s", $time, what);
      if (failed >= max_errors) begin
        $display("[%0t] stopping after %0d errors", $time, failed);
        finish();
      end
    endfunction

    static function void note(string what);
      $display("[%0t] %s", $time, what);
    endfunction

    static function void finish();
      if (finished) return;
      finished = 1;
      $display("top %s: %0d passed, %0d failed", test_name, passed, failed);
      $finish;
    endfunction
  endclass

  // splitmix64, identical streams in every simulator
  class mnt_rng;
    bit [63:0] state;

    function new(bit [63:0] seed);
      state = seed;
    endfunction

    static function bit [63:0] mix(bit [63:0] x);
      bit [63:0] z;
      z = x;
      z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
      z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
      return z ^ (z >> 31);
    endfunction

    function bit [63:0] next();
      state = state + 64'h9E37_79B9_7F4A_7C15;
      return mix(state);
    endfunction

    function int unsigned below(int unsigned bound);
      bit [63:0] x;
      if (bound == 0) return 0;
      x = next();
      return int'(x % bound);
    endfunction

    function int range(int lo, int hi);
      return lo + int'(below(hi - lo + 1));
    endfunction

    function bit percent(int p);
      return below(100) < p;
    endfunction

    function bit [31:0] word();
      bit [63:0] x;
      x = next();
      return x[31:0];
    endfunction

    function bit [7:0] byte8();
      bit [63:0] x;
      x = next();
      return x[7:0];
    endfunction
  endclass

  // sparse byte memory whose unwritten bytes read as stale hash values
  class mnt_mem;
    bit [ 7:0] bytes[bit   [31:0]];
    bit [63:0] stale_seed;

    function new(bit [63:0] seed);
      stale_seed = seed;
    endfunction

    function bit [7:0] stale(bit [31:0] addr);
      bit [63:0] h;
      h = mnt_rng::mix({32'h0, addr} ^ stale_seed);
      return h[7:0];
    endfunction

    function bit [7:0] rd8(bit [31:0] addr);
      if (bytes.exists(addr)) return bytes[addr];
      return stale(addr);
    endfunction

    function void wr8(bit [31:0] addr, bit [7:0] data);
      bytes[addr] = data;
    endfunction

    function bit [31:0] rd32(bit [31:0] addr);
      return {rd8(addr + 3), rd8(addr + 2), rd8(addr + 1), rd8(addr)};
    endfunction

    function void wr32(bit [31:0] addr, bit [31:0] data);
      for (int i = 0; i < 4; i++) wr8(addr + i, data[8*i+:8]);
    endfunction

    function void clear();
      bytes.delete();
    endfunction
  endclass

  // address ranges with a random gap so regions start anywhere in a 4 KiB page
  class mnt_alloc;
    bit [31:0] next;

    function new(bit [31:0] start);
      next = start;
    endfunction

    function bit [31:0] take(int unsigned size, int unsigned align, mnt_rng rng,
                             int max_gap = 4096);
      bit [31:0] base;
      base = next + rng.below(max_gap);
      base = (base + align - 1) / align * align;
      next = base + size;
      return base;
    endfunction
  endclass

  // descriptor scalars, placement and descriptor words of one layer
  class mnt_layer_cfg;
    int n = 8;
    int sp_words = 2048;

    // descriptor scalars
    rand int ksize;
    rand bit stride2;
    rand int pad_top;
    rand int pad_left;
    rand bit relu;
    rand bit raw;
    rand int c;
    rand int k;
    rand int h_in;
    rand int w_in;
    int h_out;
    int w_out;
    bit [15:0] layer_id;

    // randomization helpers
    rand int cg_pick;
    rand int kg_pick;
    rand bit c_full;
    rand bit k_full;
    rand bit big_input;
    rand int h_extra;
    rand int w_extra;

    // limits of a random layer
    int max_cg = 4;
    int max_kg = 3;
    int max_dim = 20;
    int max_in_words = 1200;
    int max_passes = 64;
    int raw_weight = 1;

    // placement
    bit [31:0] desc_addr;
    bit [31:0] in_base;
    bit [31:0] in_plane;
    bit [31:0] in_row;
    bit [31:0] wgt_base;
    bit [31:0] param_base;
    bit [31:0] out_base;
    bit [31:0] out_plane;
    bit [31:0] out_row;
    bit [31:0] reserved[4];
    bit noise = 0;

    constraint c_groups {
      cg_pick inside {[1 : max_cg]};
      kg_pick inside {[1 : max_kg]};
      c_full dist {
        1 := 1,
        0 := 3
      };
      k_full dist {
        1 := 1,
        0 := 3
      };
      c_full -> c == cg_pick * n;
      !c_full -> c > (cg_pick - 1) * n && c < cg_pick * n;
      k_full -> k == kg_pick * n;
      !k_full -> k > (kg_pick - 1) * n && k < kg_pick * n;
    }

    constraint c_kernel {
      ksize inside {[0 : 3]};
      pad_top inside {[0 : 6]};
      pad_left inside {[0 : 6]};
      pad_top <= 2 * ksize;
      pad_left <= 2 * ksize;
      cg_pick * (2 * ksize + 1) * (2 * ksize + 1) <= max_passes;
    }

    constraint c_size {
      h_in inside {[1 : max_dim]};
      w_in inside {[1 : max_dim]};
      cg_pick * h_in * w_in <= max_in_words;
      big_input -> h_in >= max_dim / 2 && w_in >= max_dim / 2;
      h_extra inside {[-1 : 1]};
      w_extra inside {[-1 : 1]};
    }

    constraint c_mode {
      raw dist {
        0 := 3,
        1 := raw_weight
      };
    }

    function new(int n, int sp_words);
      this.n = n;
      this.sp_words = sp_words;
    endfunction

    function int r();
      return 2 * ksize + 1;
    endfunction

    function int s();
      return stride2 ? 2 : 1;
    endfunction

    function int cg();
      return (c + n - 1) / n;
    endfunction

    function int kg();
      return (k + n - 1) / n;
    endfunction

    function int passes();
      return cg() * r() * r();
    endfunction

    function int npix();
      return h_out * w_out;
    endfunction

    function int tiles();
      return (npix() + 8 * n - 1) / (8 * n);
    endfunction

    function int pix_bytes();
      return raw ? 4 * n : n;
    endfunction

    // output size covered by the input with the same padding on both sides, plus a random step
    function int natural(int in, int pad);
      int span;
      span = in + 2 * pad - r();
      return span < 0 ? 1 : span / s() + 1;
    endfunction

    function void derive_out();
      h_out = natural(h_in, pad_top) + h_extra;
      w_out = natural(w_in, pad_left) + w_extra;
      if (h_out < 1) h_out = 1;
      if (w_out < 1) w_out = 1;
    endfunction

    function void set_conv(int c, int k, int r, int s, int pad, int h, int w);
      this.c = c;
      this.k = k;
      ksize = (r - 1) / 2;
      stride2 = s == 2;
      pad_top = pad;
      pad_left = pad;
      h_in = h;
      w_in = w;
      h_extra = 0;
      w_extra = 0;
      relu = 0;
      raw = 0;
      derive_out();
    endfunction

    function int in_extent();
      return (cg() - 1) * in_plane + (h_in - 1) * in_row + w_in * n;
    endfunction

    function int out_extent();
      return (kg() - 1) * out_plane + (h_out - 1) * out_row + w_out * pix_bytes();
    endfunction

    function int wgt_bytes();
      return kg() * passes() * n * n;
    endfunction

    function int param_bytes();
      return kg() * prm::PARAM_BEATS * n;
    endfunction

    // strides are minimal or padded, planes either stacked or interleaved by row
    function void place(mnt_alloc alloc, mnt_rng rng);
      int row_words;
      if (rng.percent(30)) begin
        in_plane = (w_in + rng.range(0, 2)) * n;
        in_row   = cg() * in_plane + rng.range(0, 2) * n;
      end else begin
        in_row   = (w_in + (rng.percent(50) ? 0 : rng.range(1, 3))) * n;
        in_plane = h_in * in_row + (rng.percent(50) ? 0 : rng.range(1, 5)) * n;
      end
      row_words = w_out * pix_bytes() / n;
      if (rng.percent(30)) begin
        out_plane = (row_words + rng.range(0, 2)) * n;
        out_row   = kg() * out_plane + rng.range(0, 2) * n;
      end else begin
        out_row   = (row_words + (rng.percent(50) ? 0 : rng.range(1, 3))) * n;
        out_plane = h_out * out_row + (rng.percent(50) ? 0 : rng.range(1, 5)) * n;
      end
      desc_addr  = alloc.take(prm::DESC_BYTES, prm::DESC_BYTES, rng);
      in_base    = alloc.take(in_extent(), n, rng);
      wgt_base   = alloc.take(wgt_bytes(), n, rng);
      param_base = alloc.take(param_bytes(), n, rng);
      out_base   = alloc.take(out_extent(), n, rng);
      for (int i = 0; i < 4; i++) reserved[i] = noise ? rng.word() : 32'h0;
    endfunction

    function bit [31:0] field(int value, int lsb, int width);
      bit [31:0] v;
      v = value;
      v = v & ((32'h1 << width) - 1);
      return v << lsb;
    endfunction

    // descriptor words, with noise in the reserved bits when requested
    function void pack(ref bit [31:0] words[DESC_WORDS], input mnt_rng rng);
      bit [31:0] used[4];
      words[DW_CONFIG] = field(layer_id, DCFG_LAYER_LSB, DCFG_LAYER_W) |
          field(ksize, DCFG_KSIZE_LSB, 2) | field(stride2, DCFG_STRIDE2, 1) | field(
          pad_top, DCFG_PAD_TOP_LSB, DCFG_PAD_W) | field(pad_left, DCFG_PAD_LEFT_LSB, DCFG_PAD_W) |
          field(relu, DCFG_RELU, 1) | field(raw, DCFG_RAW, 1);
      words[DW_CHANNELS] = field(c, DCH_C_LSB, prm::CH_W) | field(k, DCH_K_LSB, prm::CH_W);
      words[DW_IN_SIZE] = field(h_in, DSZ_H_LSB, prm::DIM_W) | field(w_in, DSZ_W_LSB, prm::DIM_W);
      words[DW_OUT_SIZE] = field(h_out, DSZ_H_LSB, prm::DIM_W) |
          field(w_out, DSZ_W_LSB, prm::DIM_W);
      words[DW_IN_BASE] = in_base;
      words[DW_IN_PLANE] = in_plane;
      words[DW_IN_ROW] = in_row;
      words[DW_WGT_BASE] = wgt_base;
      words[DW_PARAM_BASE] = param_base;
      words[DW_OUT_BASE] = out_base;
      words[DW_OUT_PLANE] = out_plane;
      words[DW_OUT_ROW] = out_row;
      for (int i = 12; i < DESC_WORDS; i++) words[i] = reserved[i-12];
      if (noise) begin
        used[0] = field(-1, DCFG_LAYER_LSB, DCFG_LAYER_W) | field(-1, DCFG_KSIZE_LSB, 2) |
            field(-1, DCFG_STRIDE2, 1) | field(-1, DCFG_PAD_TOP_LSB, DCFG_PAD_W) | field(
            -1, DCFG_PAD_LEFT_LSB, DCFG_PAD_W) | field(-1, DCFG_RELU, 1) | field(-1, DCFG_RAW, 1);
        used[1] = field(-1, DCH_C_LSB, prm::CH_W) | field(-1, DCH_K_LSB, prm::CH_W);
        used[2] = field(-1, DSZ_H_LSB, prm::DIM_W) | field(-1, DSZ_W_LSB, prm::DIM_W);
        used[3] = used[2];
        for (int i = 0; i < 4; i++) words[i] = words[i] | (rng.word() & ~used[i]);
      end
    endfunction

    function string str();
      string mode;
      mode = "INT8";
      if (raw) mode = "RAW";
      if (relu) mode = {mode, " RELU"};
      return $sformatf(
          "layer %0d: C=%0d K=%0d R=%0d s=%0d pad=%0d/%0d in=%0dx%0d out=%0dx%0d %s desc=%h in=%h/%h/%h wgt=%h par=%h out=%h/%h/%h",
          layer_id,
          c,
          k,
          r(),
          s(),
          pad_top,
          pad_left,
          h_in,
          w_in,
          h_out,
          w_out,
          mode,
          desc_addr,
          in_base,
          in_plane,
          in_row,
          wgt_base,
          param_base,
          out_base,
          out_plane,
          out_row
      );
    endfunction
  endclass

  // validation of a descriptor as the engine sees it
  function automatic bit desc_valid(bit [31:0] words[DESC_WORDS], int n, int sp_words);
    int r, c, k, cg, h_in, w_in, h_out, w_out, pad_top, pad_left;
    bit [31:0] word;
    word = words[DW_CONFIG];
    r = 2 * ((word >> DCFG_KSIZE_LSB) & 3) + 1;
    pad_top = (word >> DCFG_PAD_TOP_LSB) & ((1 << DCFG_PAD_W) - 1);
    pad_left = (word >> DCFG_PAD_LEFT_LSB) & ((1 << DCFG_PAD_W) - 1);
    c = (words[DW_CHANNELS] >> DCH_C_LSB) & ((1 << prm::CH_W) - 1);
    k = (words[DW_CHANNELS] >> DCH_K_LSB) & ((1 << prm::CH_W) - 1);
    h_in = (words[DW_IN_SIZE] >> DSZ_H_LSB) & ((1 << prm::DIM_W) - 1);
    w_in = (words[DW_IN_SIZE] >> DSZ_W_LSB) & ((1 << prm::DIM_W) - 1);
    h_out = (words[DW_OUT_SIZE] >> DSZ_H_LSB) & ((1 << prm::DIM_W) - 1);
    w_out = (words[DW_OUT_SIZE] >> DSZ_W_LSB) & ((1 << prm::DIM_W) - 1);
    cg = (c + n - 1) / n;
    if (c < 1 || c > prm::CH_MAX || k < 1 || k > prm::CH_MAX) return 0;
    if (cg * r * r > prm::PASS_MAX) return 0;
    if (h_in < 1 || h_in > prm::DIM_MAX || w_in < 1 || w_in > prm::DIM_MAX) return 0;
    if (h_out < 1 || h_out > prm::DIM_MAX || w_out < 1 || w_out > prm::DIM_MAX) return 0;
    if (cg * h_in * w_in > sp_words) return 0;
    if (pad_top > r - 1 || pad_left > r - 1) return 0;
    for (int i = DW_IN_BASE; i <= DW_OUT_ROW; i++) if (words[i] % n != 0) return 0;
    return 1;
  endfunction

  // an additive corruption of one accumulator, for fault prediction
  class mnt_acc_fault;
    int lane;
    int pixel;
    int delta;

    function new(int lane, int pixel, int delta);
      this.lane  = lane;
      this.pixel = pixel;
      this.delta = delta;
    endfunction
  endclass

  function automatic mnt_acc_fault fault_at(int lane, int pixel, int delta);
    mnt_acc_fault f;
    f = new(lane, pixel, delta);
    return f;
  endfunction

  class mnt_verdict;
    bit [2:0] kind;
    int lane;
    int pixel;
    bit [31:0] syndrome;
    int corrected;

    function string str();
      return $sformatf("%s lane %0d pixel %0d syndrome %h", kind_name(kind), lane, pixel, syndrome);
    endfunction

    function bit same(mnt_verdict other);
      return kind == other.kind && lane == other.lane && pixel == other.pixel &&
          syndrome == other.syndrome;
    endfunction
  endclass

  // transaction-level reference model of one layer
  class mnt_model;
    mnt_layer_cfg cfg;
    int n;
    int r;
    int s;
    int cg;
    int kg;
    int passes;
    int npix;
    int tiles;
    int tile_pix;

    // tensors read back through the memory layouts
    byte inp[];
    byte wgt[];
    int bias[];
    int mult[];
    int shift[];

    // accumulators of the live channels, [k * npix + pixel]
    int acc[];

    // expected output image
    bit [7:0] exp_byte[bit [31:0]];
    bit [31:0] beat_strb[bit [31:0]];
    int beat_tile[bit [31:0]];
    int beat_pix[bit [31:0]];
    bit in_word[bit [31:0]];
    int saturated;

    function new(mnt_layer_cfg cfg);
      this.cfg = cfg;
      n = cfg.n;
      r = cfg.r();
      s = cfg.s();
      cg = cfg.cg();
      kg = cfg.kg();
      passes = cfg.passes();
      npix = cfg.npix();
      tiles = cfg.tiles();
      tile_pix = 8 * n;
    endfunction

    function bit [31:0] in_addr(int c, int y, int x);
      return cfg.in_base + (c / n) * cfg.in_plane + y * cfg.in_row + x * n + (c % n);
    endfunction

    function bit [31:0] wgt_addr(int ky, int kx, int c, int k);
      int g, j;
      g = k / n;
      j = (ky * r + kx) * cg + c / n;
      return cfg.wgt_base + ((g * passes + j) * n + (c % n)) * n + (k % n);
    endfunction

    function bit [31:0] bias_addr(int k);
      return cfg.param_base + 9 * n * (k / n) + 4 * (k % n);
    endfunction

    function bit [31:0] mult_addr(int k);
      return cfg.param_base + 9 * n * (k / n) + 4 * n + 4 * (k % n);
    endfunction

    function bit [31:0] shift_addr(int k);
      return cfg.param_base + 9 * n * (k / n) + 8 * n + (k % n);
    endfunction

    function bit [31:0] out_addr(int k, int oy, int ox);
      if (cfg.raw)
        return cfg.out_base + (k / n) * cfg.out_plane + oy * cfg.out_row + ox * 4 * n + 4 * (k % n);
      return cfg.out_base + (k / n) * cfg.out_plane + oy * cfg.out_row + ox * n + (k % n);
    endfunction

    function int widx(int ky, int kx, int c, int k);
      return ((ky * r + kx) * (cg * n) + c) * (kg * n) + k;
    endfunction

    // every weight row and lane is kept, including the ones that may hold any value
    function void load(mnt_mem mem);
      inp = new[cfg.c * cfg.h_in * cfg.w_in];
      for (int c = 0; c < cfg.c; c++)
      for (int y = 0; y < cfg.h_in; y++)
      for (int x = 0; x < cfg.w_in; x++) inp[(c*cfg.h_in+y)*cfg.w_in+x] = mem.rd8(in_addr(c, y, x));
      wgt = new[r * r * cg * n * kg * n];
      for (int ky = 0; ky < r; ky++)
      for (int kx = 0; kx < r; kx++)
      for (int c = 0; c < cg * n; c++)
      for (int k = 0; k < kg * n; k++) wgt[widx(ky, kx, c, k)] = mem.rd8(wgt_addr(ky, kx, c, k));
      bias  = new[kg * n];
      mult  = new[kg * n];
      shift = new[kg * n];
      for (int k = 0; k < kg * n; k++) begin
        bias[k]  = mem.rd32(bias_addr(k));
        mult[k]  = mem.rd32(mult_addr(k));
        shift[k] = mem.rd8(shift_addr(k)) & 8'h3f;
      end
    endfunction

    // activation of array row r in pass (ky, kx, group) for one output pixel, zero outside
    function int act(int ky, int kx, int c, int pix);
      int oy, ox, y, x;
      if (c >= cfg.c) return 0;
      oy = pix / cfg.w_out;
      ox = pix % cfg.w_out;
      y  = oy * s + ky - cfg.pad_top;
      x  = ox * s + kx - cfg.pad_left;
      if (y < 0 || y >= cfg.h_in || x < 0 || x >= cfg.w_in) return 0;
      return inp[(c*cfg.h_in+y)*cfg.w_in+x];
    endfunction

    function int conv(int k, int pix);
      int sum;
      sum = 0;
      for (int ky = 0; ky < r; ky++)
      for (int kx = 0; kx < r; kx++)
      for (int c = 0; c < cfg.c; c++) sum += act(ky, kx, c, pix) * int'(wgt[widx(ky, kx, c, k)]);
      return sum;
    endfunction

    // t = A + b wraps, u = t * m in 64 bits, the rounding add needs 65
    static function bit [7:0] requant(int a, int b, int m, int sh, bit relu);
      int t;
      longint u;
      logic signed [65:0] v;
      t = a + b;
      u = longint'(t) * longint'(m);
      v = u;
      if (sh != 0) v = (v + (66'sd1 <<< (sh - 1))) >>> sh;
      if (relu && v < 0) v = 0;
      if (v > 127) return 8'h7f;
      if (v < -128) return 8'h80;
      return v[7:0];
    endfunction

    function void compute();
      acc = new[cfg.k * npix];
      for (int k = 0; k < cfg.k; k++) for (int p = 0; p < npix; p++) acc[k*npix+p] = conv(k, p);
    endfunction

    function int tile_of(int pix);
      return pix / tile_pix;
    endfunction

    function int tile_index(int g, int t);
      return g * tiles + t;
    endfunction

    function int tile_count(int t);
      int left;
      left = npix - t * tile_pix;
      return left < tile_pix ? left : tile_pix;
    endfunction

    function void build_image();
      int oy, ox, k, lanes_per_beat;
      bit [31:0] beat;
      bit [31:0] a;
      bit [31:0] value;
      exp_byte.delete();
      beat_strb.delete();
      beat_tile.delete();
      beat_pix.delete();
      saturated = 0;
      for (int g = 0; g < kg; g++)
      for (int p = 0; p < npix; p++) begin
        oy = p / cfg.w_out;
        ox = p % cfg.w_out;
        if (cfg.raw) begin
          lanes_per_beat = n / 4;
          for (int b = 0; b < 4; b++) begin
            beat = out_addr(g * n, oy, ox) + b * n;
            beat_tile[beat] = tile_index(g, tile_of(p));
            beat_pix[beat] = g * npix + p;
            beat_strb[beat] = 0;
            for (int l = b * lanes_per_beat; l < (b + 1) * lanes_per_beat; l++) begin
              k = g * n + l;
              if (k >= cfg.k) continue;
              value = acc[k*npix+p];
              a = out_addr(k, oy, ox);
              for (int i = 0; i < 4; i++) begin
                exp_byte[a+i] = value[8*i+:8];
                beat_strb[beat][(a+i)-beat] = 1'b1;
              end
            end
          end
        end else begin
          beat = out_addr(g * n, oy, ox);
          beat_tile[beat] = tile_index(g, tile_of(p));
          beat_pix[beat] = g * npix + p;
          beat_strb[beat] = 0;
          for (int l = 0; l < n; l++) begin
            k = g * n + l;
            if (k >= cfg.k) continue;
            a = out_addr(k, oy, ox);
            exp_byte[a] = requant(acc[k*npix+p], bias[k], mult[k], shift[k], cfg.relu);
            if (exp_byte[a] == 8'h7f || exp_byte[a] == 8'h80) saturated++;
            beat_strb[beat][l] = 1'b1;
          end
        end
      end
      in_word.delete();
      for (int c = 0; c < cg * n; c += n)
      for (int y = 0; y < cfg.h_in; y++)
      for (int x = 0; x < cfg.w_in; x++) in_word[in_addr(c, y, x)] = 1;
    endfunction

    function void build(mnt_mem mem);
      load(mem);
      compute();
      build_image();
    endfunction

    // accumulator of lane l of k-group g, live or not, with faults applied
    function int tile_acc(int g, int l, int p, mnt_acc_fault faults[$]);
      int value;
      value = (g * n + l < cfg.k) ? acc[(g*n+l)*npix+p] : conv(g * n + l, p);
      foreach (faults[i]) if (faults[i].lane == l && faults[i].pixel == p) value += faults[i].delta;
      return value;
    endfunction

    // syndromes by their definition, with the row reference from weights and input sums and
    // the column reference from the checksum weights, pixels numbered within the tile
    function void syndromes_full(int g, int t, mnt_acc_fault faults[$], ref int row[],
                                 ref int col[]);
      int p0, count, ky, kx, grp, sum, wsum;
      int a[];
      p0 = t * tile_pix;
      count = tile_count(t);
      row = new[n];
      col = new[count];
      foreach (row[l]) row[l] = 0;
      foreach (col[p]) col[p] = 0;
      for (int l = 0; l < n; l++)
      for (int p = 0; p < count; p++) row[l] += tile_acc(g, l, p0 + p, faults);
      for (int p = 0; p < count; p++)
      for (int l = 0; l < n; l++) col[p] += tile_acc(g, l, p0 + p, faults);
      a = new[count];
      for (int j = 0; j < passes; j++) begin
        grp = j % cg;
        kx  = (j / cg) % r;
        ky  = j / (cg * r);
        for (int rr = 0; rr < n; rr++) begin
          sum = 0;
          for (int p = 0; p < count; p++) begin
            a[p] = act(ky, kx, grp * n + rr, p0 + p);
            sum += a[p];
          end
          wsum = 0;
          for (int l = 0; l < n; l++) begin
            row[l] -= int'(wgt[widx(ky, kx, grp*n+rr, g*n+l)]) * sum;
            wsum += int'(wgt[widx(ky, kx, grp*n+rr, g*n+l)]);
          end
          for (int p = 0; p < count; p++) col[p] -= wsum * a[p];
        end
      end
    endfunction

    // the same syndromes through the checksum identity, zero for a fault-free tile
    function void syndromes_fast(int t, mnt_acc_fault faults[$], ref int row[], ref int col[]);
      row = new[n];
      col = new[tile_count(t)];
      foreach (row[l]) row[l] = 0;
      foreach (col[p]) col[p] = 0;
      foreach (faults[i]) begin
        row[faults[i].lane] += faults[i].delta;
        col[faults[i].pixel-t*tile_pix] += faults[i].delta;
      end
    endfunction

    static function mnt_verdict decide(int row[], int col[], bit [3:0] check_bits);
      mnt_verdict v;
      int rows, cols, lane, pixel;
      v = new();
      v.lane = 0;
      v.pixel = 0;
      v.syndrome = 0;
      v.kind = VRD_CLEAN;
      if (check_bits != 0) begin
        v.kind = VRD_CHECKER;
        v.syndrome = check_bits;
        return v;
      end
      rows  = 0;
      cols  = 0;
      lane  = -1;
      pixel = -1;
      foreach (row[l])
      if (row[l] != 0) begin
        rows++;
        if (lane < 0) lane = l;
      end
      foreach (col[p])
      if (col[p] != 0) begin
        cols++;
        if (pixel < 0) pixel = p;
      end
      if (rows == 0 && cols == 0) return v;
      if (rows == 1 && cols == 1 && row[lane] == col[pixel]) begin
        v.kind = VRD_CORRECTED;
        v.lane = lane;
        v.pixel = pixel;
        v.syndrome = row[lane];
      end else if (rows == 1 && cols == 0) begin
        v.kind = VRD_ROW_CHECK;
        v.lane = lane;
        v.syndrome = row[lane];
      end else if (rows == 0 && cols == 1) begin
        v.kind = VRD_COL_CHECK;
        v.pixel = pixel;
        v.syndrome = col[pixel];
      end else begin
        v.kind = VRD_UNCORR;
        v.lane = lane < 0 ? 0 : lane;
        v.pixel = pixel < 0 ? 0 : pixel;
        v.syndrome = pixel >= 0 ? col[pixel] : row[lane];
      end
      return v;
    endfunction

    // verdict of tile t of k-group g, full recomputes both references
    virtual function mnt_verdict predict(int g, int t, mnt_acc_fault faults[$], bit [3:0] check_bits,
                                 bit full = 0);
      int row[];
      int col[];
      mnt_verdict v;
      if (full) syndromes_full(g, t, faults, row, col);
      else syndromes_fast(t, faults, row, col);
      v = decide(row, col, check_bits);
      if (v.kind == VRD_CORRECTED)
        v.corrected = tile_acc(g, v.lane, t * tile_pix + v.pixel, faults) - int'(v.syndrome);
      return v;
    endfunction

    function void log_entry(mnt_verdict v, int g, int t, bit second, ref bit [31:0] entry[4]);
      entry[0] = {16'h0, cfg.layer_id};
      entry[0][LOG_CHANNEL_LSB+:prm::CH_W] = g * n + v.lane;
      entry[1] = 0;
      entry[1][prm::LAYER_TILE_W-1:0] = tile_index(g, t);
      entry[1][LOG_RETRY_BIT] = second;
      entry[1][LOG_KIND_LSB+:VRD_W] = v.kind;
      entry[2] = 0;
      entry[2][prm::LAYER_PIX_W-1:0] = t * tile_pix + v.pixel;
      entry[3] = v.syndrome;
    endfunction
  endclass

  // configuration, model, expectation and observations of a layer under test
  class mnt_layer;
    mnt_layer_cfg cfg;
    mnt_model model;
    bit [31:0] desc[DESC_WORDS];
    bit valid;
    string name;

    // LAYER_STATUS gives layer ID 0 because the layer ended before its descriptor was read,
    // set by a test once the layer has ended
    bit no_id;

    // seen on the bus
    bit started;
    tb_time t_desc_valid;
    tb_time t_desc_accept;
    tb_time t_last;
    int errors;
    int beats;
    bit written[bit [31:0]];
    int reads[4];
    tb_time t_last_ar;
    bit ended;
    bit err_seen;
    tb_time t_err;
    bit [3:0] err_code;
    bit [2:0] err_client;
    bit [31:0] err_addr;

    // seen at the verdict port
    int verdicts;
    tb_time vrd_time[int];
    bit [2:0] vrd_kind[int];
    mnt_acc_fault faults[int][$];

    function new(mnt_layer_cfg cfg);
      this.cfg = cfg;
      name = $sformatf("layer %0d", cfg.layer_id);
    endfunction

    function void fail(string what);
      errors++;
      mnt_report::error({name, ": ", what});
    endfunction

    // generous end-of-layer bound in cycles
    function int cycle_bound(int slow);
      int loads, compute, writes;
      if (!valid) return 2000 * slow;
      loads   = cfg.cg() * cfg.h_in * cfg.w_in + cfg.kg() * (cfg.passes() * cfg.n + 9) + 4;
      compute = cfg.kg() * cfg.tiles() * (cfg.passes() * (8 * cfg.n + 64) + 400);
      writes  = cfg.kg() * cfg.npix() * (cfg.raw ? 4 : 1);
      return 20000 + 4 * compute + slow * 4 * (loads + writes);
    endfunction
  endclass

  class mnt_axi_burst;
    bit write;
    bit [3:0] id;
    bit [31:0] addr;
    int len;
    tb_time t_valid;
    tb_time t_accept;
    longint ready_cycle;
    int beats;
    bit [1:0] resp;
    bit accepted;
    mnt_layer owner;
  endclass

  class mnt_axi_beat;
    bit write;
    bit [3:0] id;
    bit [31:0] addr;
    bit [255:0] data;
    bit [31:0] strb;
    bit last;
    bit [1:0] resp;
    tb_time t;
    mnt_axi_burst burst;
  endclass

  // latency in cycles, readiness in percent per cycle
  class mnt_axi_timing;
    int arready_pct = 100;
    int awready_pct = 100;
    int wready_pct = 100;
    int rvalid_pct = 100;
    int bvalid_pct = 100;
    int rlat_min = 4;
    int rlat_max = 4;
    int blat_min = 2;
    int blat_max = 2;
    bit interleave = 0;
    int exokay_pct = 0;

    // every channel held off for block_len cycles out of every block_period
    int block_period = 0;
    int block_len = 0;

    function void busy(mnt_rng rng);
      arready_pct = rng.range(25, 90);
      awready_pct = rng.range(25, 90);
      wready_pct = rng.range(25, 90);
      rvalid_pct = rng.range(40, 95);
      bvalid_pct = rng.range(25, 90);
      rlat_min = rng.range(1, 8);
      rlat_max = rlat_min + rng.range(0, 40);
      blat_min = rng.range(1, 8);
      blat_max = blat_min + rng.range(0, 30);
      interleave = 1;
      exokay_pct = 10;
    endfunction

    function int slow();
      int worst;
      worst = arready_pct;
      if (awready_pct < worst) worst = awready_pct;
      if (wready_pct < worst) worst = wready_pct;
      if (rvalid_pct < worst) worst = rvalid_pct;
      if (bvalid_pct < worst) worst = bvalid_pct;
      return 1 + 100 / worst + (rlat_max + blat_max) / 4 + (block_period > 0 ? block_len : 0);
    endfunction

    function string str();
      return $sformatf(
          "ready ar %0d aw %0d w %0d, valid r %0d b %0d, latency r %0d-%0d b %0d-%0d, interleave %0d",
          arready_pct,
          awready_pct,
          wready_pct,
          rvalid_pct,
          bvalid_pct,
          rlat_min,
          rlat_max,
          blat_min,
          blat_max,
          interleave
      );
    endfunction
  endclass

  class mnt_err_range;
    bit [31:0] lo;
    bit [31:0] hi;
    bit write;
    bit [1:0] resp;

    function new(bit [31:0] lo, bit [31:0] hi, bit write, bit [1:0] resp);
      this.lo = lo;
      this.hi = hi;
      this.write = write;
      this.resp = resp;
    endfunction
  endclass

  virtual class mnt_axi_observer;
    virtual function void on_ar(mnt_axi_burst b);
    endfunction
    virtual function void on_aw(mnt_axi_burst b);
    endfunction
    virtual function void on_w(mnt_axi_beat beat);
    endfunction
    virtual function void on_r(mnt_axi_beat beat);
    endfunction
    virtual function void on_b(mnt_axi_burst b);
    endfunction
    virtual function void on_reset();
    endfunction
  endclass

  // idle watchdog, kicked by every AXI handshake and APB transfer
  class mnt_watchdog;
    virtual mnt_sys_if sys;
    int bound = 200000;
    int idle;
    bit armed;

    function new(virtual mnt_sys_if sys);
      this.sys = sys;
    endfunction

    function void kick();
      idle = 0;
    endfunction

    task run();
      forever begin
        @(posedge sys.clk);
        if (!armed) idle = 0;
        else idle++;
        if (idle > bound) begin
          mnt_report::error($sformatf("watchdog: no AXI or APB progress for %0d cycles", bound));
          mnt_report::finish();
        end
      end
    endtask
  endclass

  // AXI4 slave memory with random readiness and latency, ID interleaving, error ranges and
  // protocol checks of the master
  class mnt_axi_mem;
    virtual mnt_axi_if vif;
    mnt_mem mem;
    mnt_axi_timing timing;
    mnt_rng rng;
    mnt_watchdog wd;
    mnt_axi_observer observers[$];
    mnt_err_range err_ranges[$];
    int n;
    int log_n;

    mnt_axi_burst rd_q[$];
    mnt_axi_burst wr_q[$];
    mnt_axi_burst aw_early;
    mnt_axi_burst b_q[$];
    int rd_out;
    int wr_out;
    longint cycle;
    tb_time ar_since;
    tb_time aw_since;
    bit cur_arready;
    bit cur_awready;
    bit cur_wready;
    bit cur_rvalid;
    bit cur_bvalid;
    mnt_axi_beat cur_r;
    mnt_axi_burst cur_b;
    int r_stall;
    int b_stall;
    int ar_count;
    int aw_count;
    int w_count;
    bit in_reset;
    int stall_bound = 64;
    bit trace;

    // write responses held back, and the next one released answered with SLVERR
    bit b_hold;
    bit b_error_next;

    function new(virtual mnt_axi_if vif, mnt_mem mem, int n, mnt_rng rng, mnt_watchdog wd);
      this.vif = vif;
      this.mem = mem;
      this.n = n;
      this.rng = rng;
      this.wd = wd;
      log_n = $clog2(n);
      timing = new();
    endfunction

    function void error(string what);
      mnt_report::error({"axi: ", what});
    endfunction

    function bit [1:0] ok_resp();
      return rng.percent(timing.exokay_pct) ? RESP_EXOKAY : RESP_OKAY;
    endfunction

    function bit [1:0] range_resp(bit write, bit [31:0] addr);
      foreach (err_ranges[i])
      if (err_ranges[i].write == write && addr >= err_ranges[i].lo && addr < err_ranges[i].hi)
        return err_ranges[i].resp;
      return RESP_OKAY;
    endfunction

    function string pending();
      string text;
      text = $sformatf("%0d reads and %0d writes outstanding on the bus", rd_out, wr_out);
      foreach (rd_q[i])
      text = {
        text,
        $sformatf(
            ", read ID %0d %h %0d of %0d beats",
            rd_q[i].id,
            rd_q[i].addr,
            rd_q[i].beats,
            rd_q[i].len + 1
        )
      };
      foreach (wr_q[i])
      text = {
        text, $sformatf(", write %h %0d of %0d beats", wr_q[i].addr, wr_q[i].beats, wr_q[i].len + 1)
      };
      if (b_q.size() != 0 || cur_bvalid) text = {text, ", write responses pending"};
      return text;
    endfunction

    function void reset_state();
      rd_q.delete();
      wr_q.delete();
      b_q.delete();
      aw_early = null;
      rd_out = 0;
      wr_out = 0;
      ar_since = 0;
      aw_since = 0;
      cur_arready = 0;
      cur_awready = 0;
      cur_wready = 0;
      cur_rvalid = 0;
      cur_bvalid = 0;
      r_stall = 0;
      b_stall = 0;
      drive();
      foreach (observers[i]) observers[i].on_reset();
    endfunction

    function void check_addr(string ch, bit [3:0] id, bit [31:0] addr, bit [7:0] len,
                             bit [2:0] size, bit [1:0] burst, int max_id);
      if (len > prm::AXI_LEN_MAX - 1) error($sformatf("%s %h: len %0d above 15", ch, addr, len));
      if (size != log_n) error($sformatf("%s %h: size %0d, beat is %0d bytes", ch, addr, size, n));
      if (burst != BURST_INCR)
        error($sformatf("%s %h: burst type %0d is not INCR", ch, addr, burst));
      if (addr % n != 0) error($sformatf("%s %h: not aligned to the beat", ch, addr));
      if ((addr % 4096) + (len + 1) * n > 4096)
        error($sformatf("%s %h len %0d crosses a 4 KiB boundary", ch, addr, len));
      if (id > max_id) error($sformatf("%s %h: ID %0d", ch, addr, id));
    endfunction

    function void accept_ar();
      mnt_axi_burst b;
      check_addr("AR", vif.arid, vif.araddr, vif.arlen, vif.arsize, vif.arburst, prm::CLIENT_ACT);
      if (rd_out >= prm::DMA_RD_OUT_MAX)
        error($sformatf("AR %h: more than %0d reads outstanding", vif.araddr, prm::DMA_RD_OUT_MAX));
      b = new();
      b.id = vif.arid;
      b.addr = vif.araddr;
      b.len = vif.arlen;
      b.t_valid = ar_since;
      b.t_accept = $time;
      b.ready_cycle = cycle + rng.range(timing.rlat_min, timing.rlat_max);
      b.accepted = 1;
      rd_q.push_back(b);
      rd_out++;
      ar_count++;
      ar_since = 0;
      wd.kick();
      if (trace) mnt_report::note($sformatf("AR id %0d addr %h len %0d", b.id, b.addr, b.len));
      foreach (observers[i]) observers[i].on_ar(b);
    endfunction

    function mnt_axi_burst presented_aw();
      mnt_axi_burst b;
      b = new();
      b.write = 1;
      b.id = vif.awid;
      b.addr = vif.awaddr;
      b.len = vif.awlen;
      b.resp = RESP_OKAY;
      for (int i = 0; i <= b.len; i++)
      if (range_resp(1, b.addr + i * n) != RESP_OKAY) b.resp = range_resp(1, b.addr + i * n);
      return b;
    endfunction

    function void schedule_b(mnt_axi_burst b);
      b.ready_cycle = cycle + rng.range(timing.blat_min, timing.blat_max);
      b_q.push_back(b);
    endfunction

    function void accept_aw();
      mnt_axi_burst b;
      check_addr("AW", vif.awid, vif.awaddr, vif.awlen, vif.awsize, vif.awburst, 0);
      if (wr_out >= prm::DMA_WR_OUT_MAX)
        error($sformatf("AW %h: more than %0d writes outstanding", vif.awaddr, prm::DMA_WR_OUT_MAX
              ));
      b = aw_early != null ? aw_early : presented_aw();
      aw_early = null;
      b.t_valid = aw_since;
      b.t_accept = $time;
      b.accepted = 1;
      wr_out++;
      aw_count++;
      aw_since = 0;
      wd.kick();
      if (trace) mnt_report::note($sformatf("AW addr %h len %0d", b.addr, b.len));
      foreach (observers[i]) observers[i].on_aw(b);
      if (b.beats == b.len + 1) schedule_b(b);
      else wr_q.push_back(b);
    endfunction

    // the next W beat goes to the oldest accepted burst, else to the one being presented
    function mnt_axi_burst w_target();
      if (wr_q.size() > 0) return wr_q[0];
      if (!vif.awvalid) return null;
      if (aw_early == null) aw_early = presented_aw();
      if (aw_early.beats > aw_early.len) return null;
      return aw_early;
    endfunction

    function void accept_w();
      mnt_axi_burst b;
      mnt_axi_beat  beat;
      b = w_target();
      if (b == null) begin
        error("W beat while no issued write address waits for data");
        return;
      end
      beat = new();
      beat.write = 1;
      beat.id = b.id;
      beat.addr = b.addr + b.beats * n;
      beat.data = vif.wdata;
      beat.strb = vif.wstrb & ((33'h1 << n) - 1);
      beat.last = vif.wlast;
      beat.t = $time;
      beat.burst = b;
      if (vif.wlast != (b.beats == b.len))
        error($sformatf(
              "W beat %0d of burst %h len %0d: WLAST %0d", b.beats, b.addr, b.len, vif.wlast));
      if (b.resp == RESP_OKAY)
        for (int i = 0; i < n; i++) if (beat.strb[i]) mem.wr8(beat.addr + i, beat.data[8*i+:8]);
      b.beats++;
      w_count++;
      wd.kick();
      if (trace)
        mnt_report::note($sformatf("W addr %h strb %h last %0d", beat.addr, beat.strb, beat.last));
      foreach (observers[i]) observers[i].on_w(beat);
      if (b.accepted && b.beats == b.len + 1) begin
        void'(wr_q.pop_front());
        schedule_b(b);
      end
    endfunction

    function void complete_r();
      mnt_axi_burst b;
      b = cur_r.burst;
      b.beats++;
      cur_rvalid = 0;
      if (cur_r.last) begin
        foreach (rd_q[i])
        if (rd_q[i] == b) begin
          rd_q.delete(i);
          break;
        end
        rd_out--;
      end
      wd.kick();
      if (trace)
        mnt_report::note(
            $sformatf(
            "R id %0d addr %h resp %0d last %0d", cur_r.id, cur_r.addr, cur_r.resp, cur_r.last));
      foreach (observers[i]) observers[i].on_r(cur_r);
    endfunction

    function void complete_b();
      cur_bvalid = 0;
      wr_out--;
      wd.kick();
      if (trace) mnt_report::note($sformatf("B addr %h resp %0d", cur_b.addr, cur_b.resp));
      foreach (observers[i]) observers[i].on_b(cur_b);
    endfunction

    // next read beat from the head burst of a ready ID
    function void next_r();
      mnt_axi_burst cand[$];
      mnt_axi_burst pick;
      bit [15:0] seen;
      if (rd_q.size() == 0 || !rng.percent(timing.rvalid_pct)) return;
      seen = 0;
      foreach (rd_q[i]) begin
        if (seen[rd_q[i].id]) continue;
        seen[rd_q[i].id] = 1;
        if (rd_q[i].ready_cycle <= cycle) cand.push_back(rd_q[i]);
      end
      if (cand.size() == 0) return;
      pick = null;
      if (timing.interleave) pick = cand[rng.below(cand.size())];
      else begin
        foreach (cand[i]) if (cand[i].beats > 0) pick = cand[i];
        if (pick == null) pick = cand[0];
      end
      cur_r = new();
      cur_r.id = pick.id;
      cur_r.addr = pick.addr + pick.beats * n;
      cur_r.burst = pick;
      cur_r.last = pick.beats == pick.len;
      cur_r.resp = range_resp(0, cur_r.addr);
      if (cur_r.resp == RESP_OKAY) begin
        cur_r.resp = ok_resp();
        for (int i = 0; i < n; i++) cur_r.data[8*i+:8] = mem.rd8(cur_r.addr + i);
      end else begin
        for (int i = 0; i < n; i += 4) cur_r.data[8*i+:32] = rng.word();
      end
      cur_r.t = $time;
      cur_rvalid = 1;
    endfunction

    function void next_b();
      if (b_hold) return;
      if (b_q.size() == 0 || b_q[0].ready_cycle > cycle || !rng.percent(timing.bvalid_pct)) return;
      cur_b = b_q.pop_front();
      if (b_error_next) begin
        cur_b.resp = RESP_SLVERR;
        b_error_next = 0;
      end
      if (cur_b.resp == RESP_OKAY) cur_b.resp = ok_resp();
      cur_bvalid = 1;
    endfunction

    // payloads without valid carry noise
    function void drive();
      bit [255:0] noise;
      for (int i = 0; i < 8; i++) noise[32*i+:32] = rng.word();
      vif.arready <= cur_arready;
      vif.awready <= cur_awready;
      vif.wready <= cur_wready;
      vif.rvalid <= cur_rvalid;
      vif.rid <= cur_rvalid ? cur_r.id : noise[3:0];
      vif.rdata <= cur_rvalid ? cur_r.data : noise;
      vif.rresp <= cur_rvalid ? cur_r.resp : noise[5:4];
      vif.rlast <= cur_rvalid ? cur_r.last : noise[6];
      vif.bvalid <= cur_bvalid;
      vif.bid <= cur_bvalid ? cur_b.id : noise[11:8];
      vif.bresp <= cur_bvalid ? cur_b.resp : noise[13:12];
    endfunction

    function void step();
      cycle++;
      if (vif.arvalid && ar_since == 0) ar_since = $time;
      if (vif.awvalid && aw_since == 0) aw_since = $time;
      if (vif.arvalid && cur_arready) accept_ar();
      if (vif.awvalid && cur_awready) accept_aw();
      if (vif.wvalid && cur_wready) accept_w();
      else if (vif.wvalid && wr_q.size() == 0 && !vif.awvalid)
        error("WVALID while no issued write address waits for data");
      if (cur_rvalid && vif.rready) complete_r();
      if (cur_bvalid && vif.bready) complete_b();

      // ready starvation
      r_stall = (cur_rvalid && !vif.rready) ? r_stall + 1 : 0;
      b_stall = (cur_bvalid && !vif.bready) ? b_stall + 1 : 0;
      if (r_stall == stall_bound)
        error($sformatf("RREADY low for %0d cycles with RVALID high", stall_bound));
      if (b_stall == stall_bound)
        error($sformatf("BREADY low for %0d cycles with BVALID high", stall_bound));

      cur_arready = rng.percent(timing.arready_pct);
      cur_awready = rng.percent(timing.awready_pct);
      cur_wready  = rng.percent(timing.wready_pct);
      if (timing.block_period > 0 && cycle % timing.block_period < timing.block_len) begin
        cur_arready = 0;
        cur_awready = 0;
        cur_wready  = 0;
      end else begin
        if (!cur_rvalid) next_r();
        if (!cur_bvalid) next_b();
      end
      drive();
    endfunction

    // nothing on the bus means anything before the first reset
    task run();
      in_reset = 1;
      reset_state();
      @(negedge vif.rst_n);
      forever begin
        @(posedge vif.clk or negedge vif.rst_n);
        if (!vif.rst_n) begin
          if (!in_reset) reset_state();
          in_reset = 1;
        end else if (vif.clk) begin
          in_reset = 0;
          step();
        end
      end
    endtask
  endclass

  // APB master that samples PREADY at the edge ending each access cycle
  class mnt_apb_drv;
    virtual mnt_apb_if vif;
    mnt_watchdog wd;
    semaphore lock;
    int waits;
    bit allow_wait;
    int wait_bound = 1000;

    function new(virtual mnt_apb_if vif, mnt_watchdog wd);
      this.vif = vif;
      this.wd = wd;
      lock = new(1);
    endfunction

    function void idle();
      vif.psel <= 0;
      vif.penable <= 0;
      vif.pwrite <= 0;
      vif.paddr <= 0;
      vif.pwdata <= 0;
    endfunction

    // at_once starts the setup phase now rather than at the next clock edge
    task access (bit write, bit [11:0] addr, bit [31:0] wdata, output bit [31:0] rdata,
                 output bit err, input bit at_once = 0);
      lock.get(1);
      if (!at_once) @(posedge vif.clk);
      vif.psel <= 1;
      vif.penable <= 0;
      vif.pwrite <= write;
      vif.paddr <= addr;
      vif.pwdata <= wdata;
      @(posedge vif.clk);
      vif.penable <= 1;
      waits = 0;
      forever begin
        @(posedge vif.clk);
        if (vif.pready === 1'b1) break;
        waits++;
        if (waits == wait_bound) begin
          mnt_report::error($sformatf("APB access to %h: no PREADY in %0d cycles", addr, wait_bound
                            ));
          break;
        end
      end
      rdata = vif.prdata;
      err   = vif.pslverr === 1'b1;
      vif.psel <= 0;
      vif.penable <= 0;
      if (waits != 0 && !allow_wait)
        mnt_report::error($sformatf("APB access to %h took %0d wait states", addr, waits));
      wd.kick();
      lock.put(1);
    endtask
  endclass

  // byte-exact check of every write beat, address checks of every read, end-of-layer image
  class mnt_scoreboard extends mnt_axi_observer;
    int n;
    mnt_mem mem;
    mnt_axi_mem axi;
    mnt_layer layers[$];
    mnt_layer by_desc[bit [31:0]];
    mnt_layer out_owner[bit [31:0]];
    mnt_layer cur;
    mnt_axi_burst wr_open[$];
    tb_time period = 10;
    int abort_slack = 8;

    // a burst whose address an upset test flipped on the bus, which no layer owns
    bit upset_armed;
    bit [31:0] upset_addr;
    int upset_bursts;

    // Output-check upsets. A failed beat may be sent with every strobe low, and the first beat
    // taken after mark_from is kept in mark_beat. When mark_loose is set that beat may carry
    // wrong bytes and strobes, because its write data register was flipped on the bus.
    bit zero_ok;
    mnt_axi_beat zero_beats[$];
    bit mark_armed;
    bit mark_loose;
    tb_time mark_from;
    mnt_axi_beat mark_beat;
    int mark_wrong;
    bit [31:0] mark_stray[$];
    tb_time beat_last[bit [31:0]];

    function new(int n, mnt_mem mem, mnt_axi_mem axi);
      this.n   = n;
      this.mem = mem;
      this.axi = axi;
    endfunction

    function void register(mnt_layer l);
      layers.push_back(l);
      by_desc[l.cfg.desc_addr] = l;
      if (!l.valid) return;
      foreach (l.model.beat_strb[a]) begin
        if (out_owner.exists(a))
          mnt_report::error($sformatf("test setup: output beat %h of two layers", a));
        out_owner[a] = l;
      end
    endfunction

    function bit is_err(bit [1:0] resp);
      return resp == RESP_SLVERR || resp == RESP_DECERR;
    endfunction

    // which region of which layer holds an address, for messages
    function string describe(bit [31:0] a);
      mnt_layer_cfg c;
      foreach (layers[i]) begin
        c = layers[i].cfg;
        if (!layers[i].valid) continue;
        if (a >= c.param_base && a < c.param_base + 2 * c.param_bytes())
          return $sformatf(
              " (%s parameter table, k-group %0d)", layers[i].name, (a - c.param_base) / (9 * n)
          );
        if (a >= c.wgt_base && a < c.wgt_base + 2 * c.wgt_bytes())
          return $sformatf(
              " (%s weights, k-group %0d)", layers[i].name, (a - c.wgt_base) / (c.passes() * n * n)
          );
        if (layers[i].model.in_word.exists(a)) return $sformatf(" (%s input)", layers[i].name);
      end
      return "";
    endfunction

    function bit upset_burst(mnt_axi_burst b);
      if (!upset_armed || b.addr != upset_addr) return 0;
      upset_bursts++;
      mnt_report::note($sformatf("burst at the flipped address %h len %0d", b.addr, b.len));
      return 1;
    endfunction

    function void on_ar(mnt_axi_burst b);
      mnt_layer l;
      bit [31:0] a;
      int last;
      if (upset_burst(b)) return;
      if (b.id == prm::CLIENT_DESC) begin
        a = b.addr & ~32'(prm::DESC_BYTES - 1);
        if (!by_desc.exists(a)) begin
          mnt_report::error($sformatf(
                            "descriptor read at %h, where no descriptor was pushed", b.addr));
          return;
        end
        l = by_desc[a];
        b.owner = l;
        if (b.addr + (b.len + 1) * n > a + prm::DESC_BYTES)
          l.fail($sformatf("descriptor read %h len %0d runs past the descriptor", b.addr, b.len));
        if (b.addr != a) return;
        if (axi.rd_out != 1 || axi.wr_out != 0)
          l.fail($sformatf(
                 "descriptor read with %0d reads and %0d writes still outstanding",
                 axi.rd_out - 1,
                 axi.wr_out
                 ));
        if (l.started) l.fail("descriptor read a second time");
        l.started = 1;
        l.t_desc_valid = b.t_valid;
        l.t_desc_accept = b.t_accept;
        l.t_last = b.t_accept;
        cur = l;
        return;
      end
      if (cur == null) begin
        mnt_report::error($sformatf("read %h ID %0d before any descriptor", b.addr, b.id));
        return;
      end
      l = cur;
      b.owner = l;
      if (b.id < 4) l.reads[b.id]++;
      l.t_last = b.t_accept;
      l.t_last_ar = b.t_valid;
      if (l.ended)
        l.fail($sformatf("read %h ID %0d after the layer ended%s", b.addr, b.id, describe(b.addr)));
      if (!l.valid) begin
        l.fail($sformatf(
               "read %h ID %0d after a descriptor that fails validation%s",
               b.addr,
               b.id,
               describe(
                   b.addr
               )
               ));
        return;
      end
      if (l.err_seen && b.t_valid > l.t_err + abort_slack * period)
        l.fail($sformatf(
               "read %h ID %0d issued %0d cycles after the bus error",
               b.addr,
               b.id,
               (b.t_valid - l.t_err) / period
               ));
      foreach (wr_open[i])
      if (wr_open[i].owner != l) begin
        l.fail(
            $sformatf(
            "read %h ID %0d while a write of the previous layer awaits its response", b.addr, b.id
            ));
        break;
      end
      for (int i = 0; i <= b.len; i++) begin
        a = b.addr + i * n;
        if (b.id == prm::CLIENT_PARAM) begin
          if (l.cfg.raw) begin
            l.fail($sformatf("parameter read %h in a RAW layer", b.addr));
            break;
          end
          if (a < l.cfg.param_base || a >= l.cfg.param_base + l.cfg.param_bytes()) begin
            l.fail($sformatf(
                   "parameter read %h len %0d outside the table%s", b.addr, b.len, describe(a)));
            break;
          end
        end else if (b.id == prm::CLIENT_WGT) begin
          if (a < l.cfg.wgt_base || a >= l.cfg.wgt_base + l.cfg.wgt_bytes()) begin
            l.fail($sformatf(
                   "weight read %h len %0d outside the weight blob%s", b.addr, b.len, describe(a)));
            break;
          end
        end else if (b.id == prm::CLIENT_ACT) begin
          if (!l.model.in_word.exists(a)) begin
            l.fail($sformatf(
                   "activation read %h len %0d: beat %h is no word of the input%s",
                   b.addr,
                   b.len,
                   a,
                   describe(
                       a
                   )
                   ));
            break;
          end
        end else begin
          l.fail($sformatf("read %h with ID %0d, which is no read client", b.addr, b.id));
          break;
        end
      end
    endfunction

    function void on_aw(mnt_axi_burst b);
      bit [31:0] a;
      if (upset_burst(b)) return;
      b.owner = cur;
      for (int i = 0; i <= b.len; i++) begin
        a = b.addr + i * n;
        if (!out_owner.exists(a)) begin
          mnt_report::error(
              $sformatf("write burst %h len %0d: beat %h is outside every output", b.addr, b.len, a
              ));
          break;
        end
        if (out_owner[a] != cur) begin
          out_owner[a].fail(
              $sformatf("write burst %h to this layer's output while another layer runs", b.addr));
          break;
        end
      end
      if (cur != null && cur.err_seen && b.t_valid > cur.t_err + abort_slack * period)
        cur.fail($sformatf(
                 "write address %h issued %0d cycles after the bus error",
                 b.addr,
                 (b.t_valid - cur.t_err) / period
                 ));
      wr_open.push_back(b);
    endfunction

    function string where(mnt_layer l, bit [31:0] beat);
      int p;
      p = l.model.beat_pix[beat];
      return $sformatf(
          "k-group %0d pixel %0d (oy %0d, ox %0d) tile %0d",
          p / l.model.npix,
          p % l.model.npix,
          (p % l.model.npix) / l.cfg.w_out,
          (p % l.model.npix) % l.cfg.w_out,
          l.model.beat_tile[beat]
      );
    endfunction

    function void on_w(mnt_axi_beat beat);
      mnt_layer l;
      bit [31:0] a;
      bit [31:0] want;
      string diff;
      int wrong;
      bit loose;
      a = beat.addr;
      if (upset_armed && beat.burst.addr == upset_addr) return;
      if (!out_owner.exists(a)) begin
        if (beat.strb != 0)
          mnt_report::error($sformatf(
                            "write beat %h strobe %h is outside every output", a, beat.strb));
        return;
      end
      l = out_owner[a];
      l.beats++;
      l.t_last = beat.t;
      want = l.model.beat_strb[a];
      loose = 0;
      if (mark_armed && mark_beat == null && beat.t >= mark_from) begin
        mark_beat = beat;
        loose = mark_loose;
      end
      if (beat.strb == 0 && want != 0 && zero_ok) begin
        zero_beats.push_back(beat);
        return;
      end
      if (beat.strb != want && !loose)
        l.fail($sformatf("beat %h (%s): strobe %h, expected %h", a, where(l, a), beat.strb, want));
      if (!is_err(beat.burst.resp)) beat_last[a] = beat.t;
      wrong = 0;
      diff  = "";
      for (int i = 0; i < n; i++) begin
        if (!beat.strb[i]) continue;
        if (!l.model.exp_byte.exists(a + i)) begin
          if (loose) mark_stray.push_back(a + i);
          continue;
        end
        if (beat.data[8*i+:8] != l.model.exp_byte[a+i] && loose) mark_wrong++;
        else if (beat.data[8*i+:8] != l.model.exp_byte[a+i]) begin
          wrong++;
          if (wrong <= 4)
            diff = {
              diff,
              $sformatf(" byte %0d: %h, expected %h;", i, beat.data[8*i+:8], l.model.exp_byte[a+i])
            };
        end else if (!is_err(beat.burst.resp)) l.written[a+i] = 1;
      end
      if (wrong != 0)
        l.fail($sformatf("beat %h (%s): %0d wrong bytes:%s", a, where(l, a), wrong, diff));
    endfunction

    function void on_r(mnt_axi_beat beat);
      mnt_layer l;
      l = beat.burst.owner;
      if (l == null) return;
      l.t_last = beat.t;
      if (is_err(beat.resp) && !l.err_seen) begin
        l.err_seen = 1;
        l.t_err = beat.t;
        l.err_code = beat.resp == RESP_SLVERR ? CODE_RD_SLVERR : CODE_RD_DECERR;
        l.err_client = beat.id;
        l.err_addr = beat.burst.addr;
      end
    endfunction

    function void on_b(mnt_axi_burst b);
      foreach (wr_open[i])
      if (wr_open[i] == b) begin
        wr_open.delete(i);
        break;
      end
      if (b.owner == null) return;
      b.owner.t_last = $time;
      if (is_err(b.resp) && !b.owner.err_seen) begin
        b.owner.err_seen = 1;
        b.owner.t_err = $time;
        b.owner.err_code = b.resp == RESP_SLVERR ? CODE_WR_SLVERR : CODE_WR_DECERR;
        b.owner.err_client = prm::CLIENT_WRITE;
        b.owner.err_addr = b.addr;
      end
    endfunction

    function void on_reset();
      cur = null;
      wr_open.delete();
    endfunction

    // a complete layer has every live byte written, otherwise what was written must be right
    function void check_image(mnt_layer l, bit complete);
      int missing, wrong, total;
      missing = 0;
      wrong   = 0;
      total   = 0;
      foreach (l.model.exp_byte[a]) begin
        total++;
        if (l.written.exists(a)) begin
          if (mem.rd8(a) != l.model.exp_byte[a]) wrong++;
        end else if (complete) missing++;
      end
      mnt_report::check(missing == 0 && wrong == 0, $sformatf(
                        "%s: output image has %0d of %0d bytes unwritten and %0d wrong",
                        l.name,
                        missing,
                        total,
                        wrong
                        ));
    endfunction
  endclass

  // tile jobs and verdicts, and no output of a tile on the write channel before its verdict
  class mnt_tile_monitor extends mnt_axi_observer;
    virtual mnt_probe_if vif;
    virtual mnt_axi_if axi;
    mnt_scoreboard sb;
    int n;
    bit full_syndromes;
    mnt_layer active;
    mnt_layer bank_layer[2];
    int bank_tile[2];
    bit bank_busy[2];
    bit bank_retry[2];
    int abort_age;
    bit ar_held;
    bit aw_held;
    int abort_slack = 4;
    bit trace;
    bit aborted;
    bit wload_held;
    bit pload_held;
    bit job_held;
    int prev_abort_age;

    // verdict kinds seen, first attempts and retries
    int kinds_first[8];
    int kinds_retry[8];

    // protocol events at the verdict port that an upset of the array's record can cause, counted
    // instead of failed while set
    bit upset_mode;
    int upset_events;

    function new(virtual mnt_probe_if vif, virtual mnt_axi_if axi, mnt_scoreboard sb, int n);
      this.vif = vif;
      this.axi = axi;
      this.sb  = sb;
      this.n   = n;
    endfunction

    function void clear();
      active = null;
      aborted = 0;
      bank_busy[0] = 0;
      bank_busy[1] = 0;
      abort_age = 0;
      prev_abort_age = 0;
      ar_held = 0;
      aw_held = 0;
      wload_held = 0;
      pload_held = 0;
      job_held = 0;
    endfunction

    function void cfg_check(mnt_layer l, string name, int seen, int want);
      if (seen != want)
        l.fail($sformatf("cmd_cfg_%s is %0d, descriptor gives %0d", name, seen, want));
    endfunction

    function void start_layer();
      mnt_layer l;
      l = sb.cur;
      if (l == null || !l.valid) begin
        mnt_report::error("layer start without a valid descriptor read");
        active = null;
        return;
      end
      // an aborted layer may leave a job without a verdict
      if ((bank_busy[0] || bank_busy[1]) && !aborted)
        l.fail("layer starts while a bank waits for a verdict");
      bank_busy[0] = 0;
      bank_busy[1] = 0;
      aborted = 0;
      active = l;
      cfg_check(l, "r", vif.cfg_r, l.cfg.r());
      cfg_check(l, "stride2", vif.cfg_stride2, l.cfg.stride2);
      cfg_check(l, "pad_top", vif.cfg_pad_top, l.cfg.pad_top);
      cfg_check(l, "pad_left", vif.cfg_pad_left, l.cfg.pad_left);
      cfg_check(l, "relu", vif.cfg_relu, l.cfg.relu);
      cfg_check(l, "raw", vif.cfg_raw, l.cfg.raw);
      cfg_check(l, "c", vif.cfg_c, l.cfg.c);
      cfg_check(l, "k", vif.cfg_k, l.cfg.k);
      cfg_check(l, "cg", vif.cfg_cg, l.cfg.cg());
      cfg_check(l, "passes", vif.cfg_passes, l.cfg.passes());
      cfg_check(l, "h_in", vif.cfg_h_in, l.cfg.h_in);
      cfg_check(l, "w_in", vif.cfg_w_in, l.cfg.w_in);
      cfg_check(l, "h_out", vif.cfg_h_out, l.cfg.h_out);
      cfg_check(l, "w_out", vif.cfg_w_out, l.cfg.w_out);
    endfunction

    // a request counts as new when its valid was not already held from the previous cycle
    function void load(string what, int g, bit raw_ok, bit held);
      if (trace) mnt_report::note($sformatf("%s load of k-group %0d", what, g));
      if (active == null) begin
        mnt_report::error($sformatf("%s load of k-group %0d outside a layer", what, g));
        return;
      end
      if (active.ended)
        active.fail($sformatf("%s load of k-group %0d after the layer ended", what, g));
      if (!held && prev_abort_age > 0)
        active.fail(
            $sformatf(
            "%s load of k-group %0d raised %0d cycles into the clean abort", what, g, prev_abort_age
            ));
      if (g >= active.cfg.kg())
        active.fail($sformatf("%s load of k-group %0d, the layer has %0d", what, g, active.cfg.kg()
                    ));
      if (!raw_ok && active.cfg.raw) active.fail($sformatf("%s load in a RAW layer", what));
    endfunction

    function void job();
      mnt_layer l;
      int pix, t, g, bank;
      l = active;
      if (l == null) begin
        mnt_report::error("tile job outside a layer");
        return;
      end
      g = vif.job_kgroup;
      if (l.ended) l.fail($sformatf("tile job of k-group %0d after the layer ended", g));
      if (!job_held && prev_abort_age > 0)
        l.fail($sformatf(
               "tile job of k-group %0d raised %0d cycles into the clean abort", g, prev_abort_age
               ));
      pix = vif.job_oy * l.cfg.w_out + vif.job_ox;
      t = pix / l.model.tile_pix;
      bank = vif.job_bank;
      if (g >= l.cfg.kg() || vif.job_oy >= l.cfg.h_out || vif.job_ox >= l.cfg.w_out ||
          pix % l.model.tile_pix != 0) begin
        l.fail($sformatf(
               "tile job k-group %0d origin (%0d, %0d) is no tile start", g, vif.job_oy, vif.job_ox
               ));
        return;
      end
      if (vif.job_pixels != l.model.tile_count(t))
        l.fail($sformatf(
               "tile job %0d: %0d pixels, expected %0d",
               l.model.tile_index(
                   g, t
               ),
               vif.job_pixels,
               l.model.tile_count(
                   t
               )
               ));
      if (bank_busy[bank] && !aborted)
        upset_event(l, $sformatf("tile job into bank %0d, which waits for a verdict", bank));
      if (vif.job_retry && !l.vrd_kind.exists(l.model.tile_index(g, t)))
        l.fail($sformatf("retry job for tile %0d, which has no verdict", l.model.tile_index(g, t)));
      if (trace)
        mnt_report::note($sformatf(
                         "job k-group %0d tile %0d bank %0d retry %0d", g, t, bank, vif.job_retry));
      bank_busy[bank]  = 1;
      bank_layer[bank] = l;
      bank_tile[bank]  = l.model.tile_index(g, t);
      bank_retry[bank] = vif.job_retry;
    endfunction

    function void verdict();
      mnt_layer l;
      mnt_verdict want;
      mnt_verdict seen;
      mnt_acc_fault none[$];
      int tile, g, t, bank;
      bank = vif.vrd_bank;
      if (!bank_busy[bank]) begin
        upset_event(null, $sformatf(
                    "verdict %s for bank %0d, which holds no tile", kind_name(vif.vrd_kind), bank));
        return;
      end
      l = bank_layer[bank];
      tile = bank_tile[bank];
      g = tile / l.model.tiles;
      t = tile % l.model.tiles;
      bank_busy[bank] = 0;
      if (l.faults.exists(tile)) want = l.model.predict(g, t, l.faults[tile], 0, full_syndromes);
      else want = l.model.predict(g, t, none, 0, full_syndromes);
      if (trace)
        mnt_report::note($sformatf("verdict tile %0d bank %0d kind %0d", tile, bank, vif.vrd_kind));
      seen = new();
      seen.kind = vif.vrd_kind;
      seen.lane = vif.vrd_lane;
      seen.pixel = vif.vrd_pixel;
      seen.syndrome = vif.vrd_syndrome;
      if (!seen.same(want))
        l.fail($sformatf(
               "tile %0d (k-group %0d, tile %0d) verdict %s, expected %s",
               tile,
               g,
               t,
               seen.str(),
               want.str()
               ));
      if (l.vrd_kind.exists(tile) && !bank_retry[bank])
        upset_event(l, $sformatf("tile %0d has a second verdict without a retry", tile));
      if (bank_retry[bank]) kinds_retry[seen.kind]++;
      else kinds_first[seen.kind]++;
      l.vrd_time[tile] = $time;
      l.vrd_kind[tile] = seen.kind;
      l.verdicts++;
    endfunction

    function void upset_event(mnt_layer l, string what);
      if (upset_mode) begin
        upset_events++;
        mnt_report::note({"after a record upset: ", what});
      end else if (l != null) l.fail(what);
      else mnt_report::error(what);
    endfunction

    function void report();
      string first, retry;
      first = "";
      retry = "";
      for (int k = 0; k < 8; k++) begin
        if (kinds_first[k] != 0) first = {first, $sformatf(" %s %0d", kind_name(k), kinds_first[k])};
        if (kinds_retry[k] != 0) retry = {retry, $sformatf(" %s %0d", kind_name(k), kinds_retry[k])};
      end
      mnt_report::note({"verdicts of first attempts:", first == "" ? " none" : first});
      mnt_report::note({"verdicts of retries:", retry == "" ? " none" : retry});
    endfunction

    // a new address is one whose valid was not already held from the previous cycle
    function void abort_check();
      if (vif.cmd_abort === 1'b1) aborted = 1;
      abort_age = vif.cmd_abort ? abort_age + 1 : 0;
      if (abort_age > abort_slack) begin
        if (axi.arvalid && !ar_held)
          mnt_report::error(
              $sformatf("new read address %h %0d cycles into the clean abort", axi.araddr, abort_age
              ));
        if (axi.awvalid && !aw_held)
          mnt_report::error(
              $sformatf(
              "new write address %h %0d cycles into the clean abort", axi.awaddr, abort_age));
      end
      ar_held = axi.arvalid && !axi.arready;
      aw_held = axi.awvalid && !axi.awready;
    endfunction

    task run();
      clear();
      @(negedge vif.rst_n);
      forever begin
        @(posedge vif.clk);
        if (!vif.rst_n) clear();
        else begin
          if (vif.layer_start === 1'b1) start_layer();
          if (vif.wload_valid === 1'b1 && vif.wload_ready === 1'b1)
            load("weight", vif.wload_kgroup, 1, wload_held);
          if (vif.pload_valid === 1'b1 && vif.pload_ready === 1'b1)
            load("parameter", vif.pload_kgroup, 0, pload_held);
          if (vif.job_valid === 1'b1 && vif.job_ready === 1'b1) job();
          if (vif.vrd_valid === 1'b1 && vif.vrd_ready === 1'b1) verdict();
          wload_held = vif.wload_valid && !vif.wload_ready;
          pload_held = vif.pload_valid && !vif.pload_ready;
          job_held = vif.job_valid && !vif.job_ready;
          prev_abort_age = abort_age;
          abort_check();
        end
      end
    endtask

    function void tile_written(mnt_layer l, bit [31:0] a, time t, string what);
      int tile;
      if (!l.model.beat_tile.exists(a)) return;
      tile = l.model.beat_tile[a];
      if (!l.vrd_time.exists(tile) || l.vrd_time[tile] >= t)
        l.fail($sformatf("%s %h of tile %0d before the tile's verdict", what, a, tile));
      else if (l.vrd_kind[tile] == VRD_UNCORR || l.vrd_kind[tile] == VRD_CHECKER)
        l.fail($sformatf(
               "%s %h of tile %0d after a %s verdict", what, a, tile, kind_name(l.vrd_kind[tile])));
    endfunction

    function void on_aw(mnt_axi_burst b);
      bit [31:0] a;
      for (int i = 0; i <= b.len; i++) begin
        a = b.addr + i * n;
        if (sb.out_owner.exists(a))
          tile_written(sb.out_owner[a], a, b.t_valid, "write address for beat");
      end
    endfunction

    function void on_w(mnt_axi_beat beat);
      if (sb.out_owner.exists(beat.addr))
        tile_written(sb.out_owner[beat.addr], beat.addr, beat.t, "write beat");
    endfunction

    function void on_reset();
      clear();
    endfunction
  endclass

  // the components, their wiring and the register and layer helpers shared by the tests
  class mnt_env;
    int n;
    int sp_words;
    int seed;
    virtual mnt_sys_if sys;
    virtual mnt_apb_if apb_vif;
    virtual mnt_axi_if axi_vif;
    virtual mnt_probe_if probe;
    mnt_rng rng;
    mnt_mem mem;
    mnt_axi_mem axi;
    mnt_apb_drv apb;
    mnt_scoreboard sb;
    mnt_tile_monitor mon;
    mnt_watchdog wd;
    mnt_alloc alloc;
    tb_time period;
    longint cycle;
    int next_id;
    int ok_layers;
    bit [31:0] err_addr;
    bit [31:0] last_lstat;
    bit hung;
    bit [3:0] irq_enable;

    function new(int n, int sp_words, int seed, virtual mnt_sys_if sys, virtual mnt_apb_if apb_vif,
                 virtual mnt_axi_if axi_vif, virtual mnt_probe_if probe);
      mnt_rng bus_rng;
      this.n = n;
      this.sp_words = sp_words;
      this.seed = seed;
      this.sys = sys;
      this.apb_vif = apb_vif;
      this.axi_vif = axi_vif;
      this.probe = probe;
      rng = new(64'(seed) * 64'h1000_0001 + 1);
      bus_rng = new(64'(seed) * 64'h2000_0003 + 2);
      mem = new(mnt_rng::mix(64'(seed) + 3));
      wd = new(sys);
      axi = new(axi_vif, mem, n, bus_rng, wd);
      apb = new(apb_vif, wd);
      sb = new(n, mem, axi);
      mon = new(probe, axi_vif, sb, n);
      axi.observers.push_back(sb);
      axi.observers.push_back(mon);
      alloc = new(32'h1000_0000 + 32'(rng.below(16)) * 32'h0100_0000);
      axi.trace = $test$plusargs("TRACE");
      mon.trace = axi.trace;
      next_id = 1 + rng.below(30000);
    endfunction

    task count_cycles();
      forever begin
        @(posedge sys.clk);
        cycle++;
      end
    endtask

    task start();
      tb_time t0;
      apb.idle();
      fork
        axi.run();
        mon.run();
        wd.run();
        count_cycles();
      join_none
      @(posedge sys.clk);
      t0 = $time;
      @(posedge sys.clk);
      period = $time - t0;
      sb.period = period;
    endtask

    task cycles(int count);
      repeat (count) @(posedge sys.clk);
    endtask

    // rst_ni falls and rises between clock edges, and the block is out of reset two edges later
    task reset(int low = 4);
      @(negedge sys.clk);
      sys.rst_n <= 1'b0;
      repeat (low) @(negedge sys.clk);
      sys.rst_n <= 1'b1;
      repeat (2) @(posedge sys.clk);
      after_reset();
    endtask

    function void after_reset();
      ok_layers  = 0;
      err_addr   = 0;
      last_lstat = 0;
    endfunction

    // registers
    task rd(bit [11:0] addr, output bit [31:0] data);
      bit err;
      apb.access(0, addr, 0, data, err);
      if (err) mnt_report::error($sformatf("APB read of %h answered with PSLVERR", addr));
    endtask

    task wr(bit [11:0] addr, bit [31:0] data, bit exp_err = 0);
      bit err;
      bit [31:0] unused;
      apb.access(1, addr, data, unused, err);
      if (err != exp_err)
        mnt_report::error(
            $sformatf("APB write of %h to %h: PSLVERR %0d, expected %0d", data, addr, err, exp_err
            ));
    endtask

    task expect_reg(bit [11:0] addr, bit [31:0] want, string what, bit [31:0] mask = 32'hffff_ffff);
      bit [31:0] v;
      rd(addr, v);
      mnt_report::check((v & mask) == (want & mask), $sformatf(
                        "%s: register %h reads %h, expected %h (mask %h)", what, addr, v, want, mask
                        ));
    endtask

    task expect_status(bit busy, bit halted, int level, string what);
      bit [31:0] want;
      want = 0;
      want[STATUS_BUSY] = busy;
      want[STATUS_HALTED] = halted;
      want[STATUS_QLEVEL_LSB+:STATUS_QLEVEL_W] = level;
      expect_reg(REG_STATUS, want, {what, ", STATUS"});
    endtask

    task push(mnt_layer l, bit exp_err = 0);
      wr(REG_QUEUE_PUSH, l.cfg.desc_addr, exp_err);
    endtask

    // layers
    function bit [15:0] new_id();
      next_id = next_id % 65535 + 1;
      return next_id;
    endfunction

    function mnt_layer_cfg new_cfg();
      mnt_layer_cfg cfg;
      cfg = new(n, sp_words);
      return cfg;
    endfunction

    function void place(mnt_layer_cfg cfg);
      cfg.layer_id = new_id();
      cfg.place(alloc, rng);
    endfunction

    function bit [7:0] data_byte(int mode);
      int pick;
      if (mode == 1) begin
        pick = rng.below(8);
        case (pick)
          0, 1: return 8'h80;
          2, 3: return 8'h7f;
          4: return 8'h81;
          5: return 8'hff;
          6: return 8'h00;
          default: return rng.byte8();
        endcase
      end
      if (mode == 2) return 8'(rng.range(-3, 3));
      return rng.byte8();
    endfunction

    // mode 0 keeps most outputs in range, 1 takes extreme values, 2 mixes both per channel
    function void fill_params(mnt_model m, int mode);
      int est, bias, mult, sh;
      est = m.r * 3000;
      if (m.cfg.c > 1) est = est * (1 + $clog2(m.cfg.c));
      for (int k = 0; k < m.kg * n; k++) begin
        if (mode == 0 || (mode == 2 && rng.percent(60))) begin
          mult = rng.range(1, 32767);
          sh   = $clog2(est) + $clog2(mult) - 7 + rng.range(-2, 2);
          if (rng.percent(20)) mult = -mult;
          if (sh < 0) sh = 0;
          bias = rng.range(-est, est);
        end else begin
          case (rng.below(
              6
          ))
            0: mult = 32'h8000_0000;
            1: mult = 32'h7fff_ffff;
            2: mult = -1;
            3: mult = 0;
            4: mult = 1;
            default: mult = rng.word();
          endcase
          case (rng.below(
              7
          ))
            0: sh = 0;
            1: sh = 1;
            2: sh = 31;
            3: sh = 32;
            4: sh = 62;
            5: sh = 63;
            default: sh = rng.range(0, 63);
          endcase
          case (rng.below(
              4
          ))
            0: bias = 32'h8000_0000;
            1: bias = 32'h7fff_ffff;
            2: bias = 0;
            default: bias = rng.word();
          endcase
        end
        mem.wr32(m.bias_addr(k), bias);
        mem.wr32(m.mult_addr(k), mult);
        mem.wr8(m.shift_addr(k), 8'(sh));
      end
    endfunction

    // inputs of live channels, every weight row and lane, every parameter
    function void fill(mnt_model m, int data_mode, int param_mode);
      for (int c = 0; c < m.cfg.c; c++)
      for (int y = 0; y < m.cfg.h_in; y++)
      for (int x = 0; x < m.cfg.w_in; x++) mem.wr8(m.in_addr(c, y, x), data_byte(data_mode));
      for (int ky = 0; ky < m.r; ky++)
      for (int kx = 0; kx < m.r; kx++)
      for (int c = 0; c < m.cg * n; c++)
      for (int k = 0; k < m.kg * n; k++) mem.wr8(m.wgt_addr(ky, kx, c, k), data_byte(data_mode));
      fill_params(m, param_mode);
    endfunction

    function mnt_layer commit(mnt_layer_cfg cfg, int data_mode = 0, int param_mode = 0);
      mnt_layer l;
      l = new(cfg);
      cfg.pack(l.desc, rng);
      l.valid = desc_valid(l.desc, n, sp_words);
      for (int i = 0; i < DESC_WORDS; i++) mem.wr32(cfg.desc_addr + 4 * i, l.desc[i]);
      if (l.valid) begin
        l.model = new(cfg);
        fill(l.model, data_mode, param_mode);
        l.model.build(mem);
      end
      sb.register(l);
      return l;
    endfunction

    function mnt_layer make(int c, int k, int r, int s, int pad, int h, int w, bit raw = 0,
                            bit relu = 0, int data_mode = 0, int param_mode = 0);
      mnt_layer_cfg cfg;
      cfg = new_cfg();
      cfg.set_conv(c, k, r, s, pad, h, w);
      cfg.raw  = raw;
      cfg.relu = relu;
      place(cfg);
      return commit(cfg, data_mode, param_mode);
    endfunction

    function mnt_layer tiny();
      return make(1, 1, 1, 1, 0, 1, 1);
    endfunction

    // polls LAYER_STATUS for the layer's ID. A layer whose descriptor read failed is found by
    // HALTED instead, because its ID is not known, and a layer marked no_id by BUSY alone.
    task wait_end(mnt_layer l, output bit [31:0] lstat, output bit seen, input longint limit = 0);
      longint start, bound;
      bit [31:0] st;
      start = cycle;
      bound = limit > 0 ? limit : l.cycle_bound(axi.timing.slow());
      seen  = 0;
      while (cycle - start < bound) begin
        rd(REG_LAYER_STATUS, lstat);
        if (lstat[31:16] == l.cfg.layer_id && lstat != last_lstat) begin
          seen = 1;
          return;
        end
        if (l.no_id || l.err_seen && l.err_client == prm::CLIENT_DESC) begin
          rd(REG_STATUS, st);
          if ((st[STATUS_HALTED] || l.no_id) && !st[STATUS_BUSY]) begin
            rd(REG_LAYER_STATUS, lstat);
            seen = 1;
            return;
          end
        end
      end
      rd(REG_STATUS, st);
      rd(REG_LAYER_STATUS, lstat);
      l.fail($sformatf(
             "did not end within %0d cycles, STATUS %h LAYER_STATUS %h, idle dma %b act %b wgt %b rck %b acc %b out %b, %s (%s)",
             bound,
             st,
             lstat,
             probe.idle[5],
             probe.idle[4],
             probe.idle[3],
             probe.idle[2],
             probe.idle[1],
             probe.idle[0],
             axi.pending(),
             l.cfg.str()
             ));
    endtask

    // end-of-layer checks of the next layer to end
    task finish_layer(mnt_layer l, bit [3:0] want, bit clear_irq = 1);
      bit [31:0] lstat, cycles, ea, irq, st, v;
      bit seen;
      bit desc_err;
      string summary;
      int irq_bit;
      longint span_lo, span_hi;
      tb_time t_seen;
      wait_end(l, lstat, seen);
      desc_err = l.err_seen && l.err_client == prm::CLIENT_DESC;
      t_seen = $time;
      hung = !seen;
      if (!seen) return;
      rd(REG_LAYER_CYCLES, cycles);
      rd(REG_ERR_ADDR, ea);
      rd(REG_IRQ_STATUS, irq);
      rd(REG_STATUS, st);
      last_lstat = lstat;
      summary = $sformatf(
          "%s ended %s after %0d cycles, %0d beats written",
          l.name,
          code_name(
              lstat[3:0]
          ),
          cycles,
          l.beats
      );
      if (l.valid && !l.cfg.raw)
        summary = {
          summary,
          $sformatf(", %0d of %0d bytes saturated", l.model.saturated, l.model.exp_byte.num())
        };
      mnt_report::note(summary);

      // status, client, address
      mnt_report::check(lstat[LSTAT_CODE_LSB+:LSTAT_CODE_W] == want, $sformatf(
                        "%s: code %s, expected %s", l.name, code_name(lstat[3:0]), code_name(want)
                        ));
      if (l.no_id)
        mnt_report::check(lstat[31:LSTAT_LAYER_LSB] == 0, $sformatf(
                          "%s: LAYER_STATUS layer ID %0d, expected 0", l.name, lstat[31:16]));
      else if (!desc_err)
        mnt_report::check(lstat[31:LSTAT_LAYER_LSB] == l.cfg.layer_id, $sformatf(
                          "%s: LAYER_STATUS layer ID %0d", l.name, lstat[31:16]));
      if (want >= CODE_RD_SLVERR && want <= CODE_WR_DECERR) begin
        mnt_report::check(lstat[LSTAT_CLIENT_LSB+:LSTAT_CLIENT_W] == l.err_client, $sformatf(
                          "%s: client %0d, expected %0d", l.name, lstat[10:8], l.err_client));
        mnt_report::check(ea == l.err_addr, $sformatf(
                          "%s: ERR_ADDR %h, expected %h", l.name, ea, l.err_addr));
        err_addr = l.err_addr;
      end else begin
        mnt_report::check(lstat[LSTAT_CLIENT_LSB+:LSTAT_CLIENT_W] == 0, $sformatf(
                          "%s: client %0d for code %s", l.name, lstat[10:8], code_name(want)));
        mnt_report::check(ea == err_addr, $sformatf("%s: ERR_ADDR changed to %h", l.name, ea));
      end

      // cycles from the descriptor request to the end, and no read after it
      l.ended = 1;
      mnt_report::check(cycles > 0, $sformatf("%s: LAYER_CYCLES is 0", l.name));
      if (l.started && l.t_last_ar > l.t_desc_valid + cycles * period)
        l.fail($sformatf(
               "read address issued %0d cycles after the layer's end",
               (l.t_last_ar - l.t_desc_valid) / period - cycles
               ));
      if (l.started) begin
        span_lo = (l.t_last - l.t_desc_valid) / period;
        span_hi = (t_seen - l.t_desc_valid) / period + 16;
        mnt_report::check(cycles >= span_lo && cycles <= span_hi, $sformatf(
                          "%s: LAYER_CYCLES %0d outside %0d..%0d seen on the bus",
                          l.name,
                          cycles,
                          span_lo,
                          span_hi
                          ));
      end

      // interrupt status and queue state
      irq_bit = want == CODE_OK ? IRQ_LAYER_DONE : IRQ_LAYER_ERROR;
      mnt_report::check(irq[irq_bit], $sformatf(
                        "%s: IRQ_STATUS %h lacks bit %0d", l.name, irq, irq_bit));
      if (clear_irq) wr(REG_IRQ_STATUS, 32'h1 << irq_bit);
      if (want != CODE_OK)
        mnt_report::check(st[STATUS_HALTED] && !st[STATUS_BUSY] && !st[STATUS_ABORTING], $sformatf(
                          "%s: STATUS %h after code %s", l.name, st, code_name(want)));
      else ok_layers++;
      mnt_report::check(!st[STATUS_FAULT] && probe.fault === 1'b0, $sformatf(
                        "%s: fault raised", l.name));

      // no log entry, correction or retry in a fault-free layer
      expect_reg(REG_CNT_LAYERS, ok_layers, {l.name, ": CNT_LAYERS"});
      expect_reg(REG_LOG_STATUS, 0, {l.name, ": LOG_STATUS"});
      rd(REG_CNT_CORRECTED, v);
      rd(REG_CNT_RETRIES, st);
      rd(REG_CNT_UNCORR, irq);
      rd(REG_CNT_LOG_DROPPED, ea);
      mnt_report::check((v | st | irq | ea) == 0, $sformatf(
                        "%s: counters corrected %0d retries %0d uncorrectable %0d dropped %0d",
                        l.name,
                        v,
                        st,
                        irq,
                        ea
                        ));

      // output and tiles
      if (l.valid) begin
        sb.check_image(l, want == CODE_OK);
        if (want == CODE_OK)
          mnt_report::check(
              l.verdicts == l.cfg.kg() * l.cfg.tiles(), $sformatf(
              "%s: %0d verdicts for %0d tiles", l.name, l.verdicts, l.cfg.kg() * l.cfg.tiles()));
      end
      mnt_report::check(l.errors == 0, $sformatf(
                        "%s: %0d errors on the bus or at the verdict port", l.name, l.errors));
    endtask

    // a hung layer is left behind with a reset so that the next case still runs
    task recover();
      if (!hung) return;
      mnt_report::note("resetting the block after a hung layer");
      reset();
      wr(REG_IRQ_ENABLE, irq_enable);
      hung = 0;
    endtask

    task wait_started(mnt_layer l, int bound = 100000);
      repeat (bound) begin
        if (l.started) return;
        @(posedge sys.clk);
      end
      l.fail("descriptor never read");
    endtask

    // idle block at the end of a test, irq_o against the interrupt registers
    task end_checks(bit halted = 0);
      bit [31:0] st, en;
      cycles(20);
      expect_status(0, halted, 0, "end of test");
      expect_reg(REG_LOG_STATUS, 0, "end of test, LOG_STATUS");
      expect_reg(REG_CNT_LAYERS, ok_layers, "end of test, CNT_LAYERS");
      rd(REG_IRQ_STATUS, st);
      rd(REG_IRQ_ENABLE, en);
      cycles(2);
      mnt_report::check(
          probe.irq === |(st & en), $sformatf(
          "end of test: irq_o %b with IRQ_STATUS %h and IRQ_ENABLE %h", probe.irq, st, en));
      mnt_report::check(probe.fault === 1'b0, "end of test: fault_o high");
    endtask
  endclass

  localparam int BAD_CASES = 26;
  localparam int EDGE_CASES = 6;

  // one broken validation rule on a placed, valid 1x1 layer
  function automatic string bad_case(int index, mnt_layer_cfg cfg);
    int n;
    n = cfg.n;
    case (index)
      0: cfg.c = 0;
      1: cfg.c = prm::CH_MAX + 1;
      2: cfg.k = 0;
      3: cfg.k = prm::CH_MAX + 1;
      4: begin
        cfg.ksize = 2;
        cfg.c = 2 * n + 1;
      end
      5: cfg.h_in = 0;
      6: cfg.h_in = prm::DIM_MAX + 1;
      7: cfg.w_in = 0;
      8: cfg.w_in = prm::DIM_MAX + 1;
      9: cfg.h_out = 0;
      10: cfg.h_out = prm::DIM_MAX + 1;
      11: cfg.w_out = 0;
      12: cfg.w_out = prm::DIM_MAX + 1;
      13: begin
        cfg.c = n;
        cfg.h_in = 64;
        cfg.w_in = cfg.sp_words / 64 + 1;
      end
      14: begin
        cfg.ksize   = 1;
        cfg.pad_top = 3;
      end
      15: begin
        cfg.ksize = 1;
        cfg.pad_left = 3;
      end
      16: cfg.pad_top = 1;
      17: begin
        cfg.ksize = 3;
        cfg.pad_left = 7;
      end
      18: cfg.in_base += n / 2;
      19: cfg.in_plane += n / 2;
      20: cfg.in_row += n / 2;
      21: cfg.wgt_base += n / 2;
      22: cfg.param_base += n / 2;
      23: cfg.out_base += n / 2;
      24: cfg.out_plane += n / 2;
      25: cfg.out_row += n / 2;
      default: ;
    endcase
    case (index)
      0: return "C = 0";
      1: return "C above 2048";
      2: return "K = 0";
      3: return "K above 2048";
      4: return "P above 64";
      5: return "H_IN = 0";
      6: return "H_IN above 512";
      7: return "W_IN = 0";
      8: return "W_IN above 512";
      9: return "H_OUT = 0";
      10: return "H_OUT above 512";
      11: return "W_OUT = 0";
      12: return "W_OUT above 512";
      13: return "input above the scratchpad";
      14: return "PAD_TOP = R";
      15: return "PAD_LEFT = R";
      16: return "PAD_TOP = 1 with R = 1";
      17: return "PAD_LEFT = 7 with R = 7";
      18: return "IN_BASE not a multiple of N";
      19: return "IN_PLANE not a multiple of N";
      20: return "IN_ROW not a multiple of N";
      21: return "WGT_BASE not a multiple of N";
      22: return "PARAM_BASE not a multiple of N";
      23: return "OUT_BASE not a multiple of N";
      24: return "OUT_PLANE not a multiple of N";
      25: return "OUT_ROW not a multiple of N";
      default: return "none";
    endcase
  endfunction

  // layers at the edge of the legal space, set before placement
  function automatic string edge_case(int index, mnt_layer_cfg cfg);
    int n;
    n = cfg.n;
    case (index)
      0: begin
        cfg.set_conv(n - 1, 3, 7, 1, 6, 4, 4);
        return "PAD_TOP = PAD_LEFT = 6 with R = 7";
      end
      1: begin
        cfg.set_conv(n, 2, 1, 1, 0, 64, cfg.sp_words / 64);
        cfg.h_out = 2;
        cfg.w_out = 2;
        return "input fills the scratchpad";
      end
      2: begin
        cfg.set_conv(prm::PASS_MAX * n, 3, 1, 1, 0, 4, 4);
        return "P = 64";
      end
      3: begin
        cfg.set_conv(2, 2, 1, 1, 0, prm::DIM_MAX, 1);
        return "H_IN = H_OUT = 512";
      end
      4: begin
        cfg.set_conv(2, 2, 1, 1, 0, 1, prm::DIM_MAX);
        return "W_IN = W_OUT = 512";
      end
      5: begin
        cfg.set_conv(1, prm::CH_MAX, 1, 1, 0, 1, 1);
        return "K = 2048";
      end
      default: return "none";
    endcase
  endfunction

  // the reference model against cases worked out by hand
  class mnt_model_test;
    localparam int INT_MIN = 32'h8000_0000;
    localparam int INT_MAX = 32'h7fff_ffff;

    int n;
    int sp_words;
    mnt_rng rng;
    mnt_mem mem;
    mnt_alloc alloc;

    function new(int n, int sp_words, int seed);
      this.n = n;
      this.sp_words = sp_words;
      rng = new(64'(seed) + 77);
      mem = new(64'(seed) + 78);
      alloc = new(32'h2000_0000);
    endfunction

    function mnt_layer_cfg layer(int c, int k, int r, int s, int pad, int h, int w, bit raw = 0);
      mnt_layer_cfg cfg;
      cfg = new(n, sp_words);
      cfg.set_conv(c, k, r, s, pad, h, w);
      cfg.raw = raw;
      cfg.layer_id = 7;
      cfg.place(alloc, rng);
      return cfg;
    endfunction

    // addresses spelled out again from the memory layout table
    function bit [31:0] in_at(mnt_layer_cfg cfg, int c, int y, int x);
      return cfg.in_base + (c / n) * cfg.in_plane + y * cfg.in_row + x * n + c % n;
    endfunction

    function bit [31:0] wgt_at(mnt_layer_cfg cfg, int ky, int kx, int c, int k);
      return cfg.wgt_base + (((k / n) * cfg.passes() + (ky * cfg.r() + kx) * cfg.cg() + c / n) * n + c % n) * n +
          k % n;
    endfunction

    function void zero(bit [31:0] base, int bytes);
      for (int i = 0; i < bytes; i++) mem.wr8(base + i, 0);
    endfunction

    function void params(mnt_layer_cfg cfg, int k, int bias, int mult, int sh);
      bit [31:0] group;
      group = cfg.param_base + 9 * n * (k / n);
      mem.wr32(group + 4 * (k % n), bias);
      mem.wr32(group + 4 * n + 4 * (k % n), mult);
      mem.wr8(group + 8 * n + k % n, sh);
    endfunction

    function void rq(int a, int b, int m, int sh, bit relu, int want);
      bit [7:0] got;
      got = mnt_model::requant(a, b, m, sh, relu);
      mnt_report::check($signed(got) == want, $sformatf(
                        "requant(A %0d, b %0d, m %0d, sh %0d, relu %0d) = %0d, expected %0d",
                        a,
                        b,
                        m,
                        sh,
                        relu,
                        $signed(
                            got
                        ),
                        want
                        ));
    endfunction

    function void requant_cases();
      rq(5, 0, 1, 1, 0, 3);
      rq(-5, 0, 1, 1, 0, -2);
      rq(-3, 0, 1, 1, 0, -1);
      rq(7, 0, 1, 2, 0, 2);
      rq(6, 0, 1, 2, 0, 2);
      rq(-6, 0, 1, 2, 0, -1);
      rq(-7, 0, 1, 2, 0, -2);
      rq(100, 0, 3, 2, 0, 75);
      rq(10, 0, 3, 3, 0, 4);
      rq(200, -100, 1, 0, 0, 100);
      rq(1000, 0, 1, 0, 0, 127);
      rq(-1000, 0, 1, 0, 0, -128);
      rq(-5, 0, 1, 0, 1, 0);
      rq(5, 0, 1, 0, 1, 5);
      rq(-1000, 0, 1, 0, 1, 0);
      rq(INT_MIN, -1, 1, 0, 0, 127);
      rq(INT_MAX, 1, INT_MIN, 63, 0, 1);
      rq(INT_MAX, 0, INT_MIN, 63, 0, 0);
      rq(INT_MIN, 0, INT_MIN, 62, 0, 1);
      rq(INT_MIN, 0, INT_MAX, 62, 0, -1);
      rq(INT_MIN, 0, INT_MIN, 0, 0, 127);
      rq(1, 0, INT_MIN, 32, 0, 0);
      rq(3, 0, INT_MIN, 32, 0, -1);
      rq(3, 0, INT_MIN, 33, 0, -1);
    endfunction

    // all-ones input and weights, each output counts C times its taps inside the input
    function void all_ones();
      mnt_layer_cfg cfg;
      mnt_model m;
      int taps_y, taps_x, bad;
      cfg = layer(n + 3, 2, 3, 1, 1, 5, 5);
      for (int c = 0; c < cfg.c; c++)
      for (int y = 0; y < 5; y++) for (int x = 0; x < 5; x++) mem.wr8(in_at(cfg, c, y, x), 1);
      for (int i = 0; i < cfg.wgt_bytes(); i++) mem.wr8(cfg.wgt_base + i, 1);
      for (int k = 0; k < n; k++) params(cfg, k, 0, 1, 0);
      m = new(cfg);
      m.build(mem);
      bad = 0;
      for (int k = 0; k < 2; k++)
      for (int oy = 0; oy < 5; oy++)
      for (int ox = 0; ox < 5; ox++) begin
        taps_y = (oy == 0 || oy == 4) ? 2 : 3;
        taps_x = (ox == 0 || ox == 4) ? 2 : 3;
        if (m.acc[k*25+oy*5+ox] != cfg.c * taps_y * taps_x) bad++;
      end
      mnt_report::check(bad == 0, $sformatf("all-ones 3x3: %0d wrong accumulators", bad));
      mnt_report::check(
          m.exp_byte[cfg.out_base+2*cfg.out_row+2*n] == 8'(9 * cfg.c > 127 ? 127 : 9 * cfg.c),
          "all-ones 3x3: centre output byte");
      mnt_report::check(m.exp_byte[cfg.out_base+1] == 8'(4 * cfg.c > 127 ? 127 : 4 * cfg.c),
                        "all-ones 3x3: corner output byte of channel 1");
    endfunction

    // identity 1x1 weights in RAW mode give the input bytes as output words
    function void identity(int s);
      mnt_layer_cfg cfg;
      mnt_model m;
      int bad, strb_bad;
      bit [31:0] a;
      bit [31:0] want;
      cfg = layer(n + 2, n + 2, 1, s, 0, 5, 5, 1);
      zero(cfg.wgt_base, cfg.wgt_bytes());
      for (int c = 0; c < cfg.c; c++) mem.wr8(wgt_at(cfg, 0, 0, c, c), 1);
      for (int c = 0; c < cfg.c; c++)
      for (int y = 0; y < 5; y++)
      for (int x = 0; x < 5; x++) mem.wr8(in_at(cfg, c, y, x), rng.byte8());
      m = new(cfg);
      m.build(mem);
      bad = 0;
      for (int k = 0; k < cfg.c; k++)
      for (int oy = 0; oy < cfg.h_out; oy++)
      for (int ox = 0; ox < cfg.w_out; ox++) begin
        want = int'(byte'(mem.rd8(in_at(cfg, k, oy * s, ox * s))));
        a = cfg.out_base + (k / n) * cfg.out_plane + oy * cfg.out_row + ox * 4 * n + 4 * (k % n);
        if (m.acc[k*cfg.npix()+oy*cfg.w_out+ox] != want) bad++;
        for (int i = 0; i < 4; i++) if (m.exp_byte[a+i] != want[8*i+:8]) bad++;
      end
      mnt_report::check(bad == 0, $sformatf("identity 1x1 stride %0d RAW: %0d mismatches", s, bad));
      mnt_report::check(cfg.h_out == (s == 1 ? 5 : 3), "identity 1x1: output size");

      // live channels n and n+1 sit in the first beat of the second k-group's pixel
      a = cfg.out_base + cfg.out_plane;
      strb_bad = 0;
      if (m.beat_strb[a] != 32'hff) strb_bad++;
      for (int b = 1; b < 4; b++) if (m.beat_strb[a+b*n] != 0) strb_bad++;
      if (m.beat_strb[cfg.out_base] != (33'h1 << n) - 1) strb_bad++;
      mnt_report::check(strb_bad == 0, "identity 1x1 RAW: write strobes of the last k-group");
    endfunction

    // one weight and one input byte place one value, scaled by the parameters of one channel
    function void single_tap();
      mnt_layer_cfg cfg;
      mnt_model m;
      bit [31:0] a;
      int others;
      cfg = layer(n + 2, n + 1, 3, 1, 1, 4, 4);
      zero(cfg.wgt_base, cfg.wgt_bytes());
      zero(cfg.param_base, cfg.param_bytes());
      mem.wr8(cfg.wgt_base + ((1 * cfg.passes() + (1 * 3 + 2) * 2 + 1) * n + 1) * n + 0, 1);
      for (int c = 0; c < cfg.c; c++)
      for (int y = 0; y < 4; y++) for (int x = 0; x < 4; x++) mem.wr8(in_at(cfg, c, y, x), 0);
      mem.wr8(in_at(cfg, n + 1, 2, 3), 5);
      params(cfg, n, 10, 3, 1);
      m = new(cfg);
      m.build(mem);
      others = 0;
      for (int k = 0; k < cfg.k; k++)
      for (int p = 0; p < 16; p++) if (!(k == n && p == 2 * 4 + 2) && m.acc[k*16+p] != 0) others++;
      mnt_report::check(m.acc[n*16+2*4+2] == 5 && others == 0, $sformatf(
                        "single tap: A = %0d at the tap, %0d other nonzero", m.acc[n*16+10], others
                        ));
      a = cfg.out_base + cfg.out_plane + 2 * cfg.out_row + 2 * n;
      mnt_report::check(m.exp_byte[a] == 8'd23 && m.exp_byte[cfg.out_base+cfg.out_plane] == 8'd15,
                        $sformatf(
                        "single tap: outputs %0d and %0d, expected 23 and 15",
                        m.exp_byte[a],
                        m.exp_byte[cfg.out_base+cfg.out_plane]
                        ));
      mnt_report::check(!m.exp_byte.exists(a + 1), "single tap: channel K has an expected byte");
    endfunction

    function void tiling();
      mnt_layer_cfg cfg;
      mnt_model m;
      cfg = new(n, sp_words);
      cfg.set_conv(1, 2 * n + 1, 1, 1, 0, 2, 8 * n + 11);
      m = new(cfg);
      mnt_report::check(cfg.tiles() == 3 && m.tile_count(0) == 8 * n && m.tile_count(2
                        ) == 22 && m.tile_index(1, 2) == 5 && m.tile_of(8 * n
                        ) == 1 && cfg.kg() == 3, "tiling counts");
    endfunction

    function void verdict_is(mnt_verdict v, bit [2:0] kind, int lane, int pixel, int syndrome,
                             string what);
      mnt_report::check(
          v.kind == kind && v.lane == lane && v.pixel == pixel && v.syndrome == syndrome, $sformatf(
          "%s: %s", what, v.str()));
    endfunction

    function void checks();
      mnt_layer_cfg cfg;
      mnt_model m;
      mnt_acc_fault none[$];
      mnt_acc_fault one[$];
      mnt_acc_fault two[$];
      mnt_verdict v;
      mnt_verdict w;
      int row[];
      int col[];
      bit [31:0] entry[4];
      bit [31:0] noise;
      cfg = layer(n + 1, n + 3, 3, 1, 1, 5, 5);
      for (int c = 0; c < cfg.c; c++)
      for (int y = 0; y < 5; y++)
      for (int x = 0; x < 5; x++) mem.wr8(in_at(cfg, c, y, x), rng.byte8());
      for (int i = 0; i < cfg.wgt_bytes(); i++) mem.wr8(cfg.wgt_base + i, rng.byte8());
      m = new(cfg);
      m.build(mem);

      // the checksum identity holds in both k-groups, dead lanes included
      for (int g = 0; g < 2; g++) begin
        v = m.predict(g, 0, none, 0, 1);
        verdict_is(v, VRD_CLEAN, 0, 0, 0, $sformatf("fault-free k-group %0d, full syndromes", g));
      end

      // one value off by 77
      one.push_back(fault_at(2, 7, 77));
      v = m.predict(1, 0, one, 0, 1);
      w = m.predict(1, 0, one, 0, 0);
      verdict_is(v, VRD_CORRECTED, 2, 7, 77, "one fault");
      mnt_report::check(v.same(w), "one fault: both syndrome routes agree");
      mnt_report::check(v.corrected == m.acc[(n+2)*25+7], "one fault: corrected value");
      one.delete();
      one.push_back(fault_at(5, 3, -1));
      v = m.predict(1, 0, one, 0, 1);
      verdict_is(v, VRD_CORRECTED, 5, 3, -1, "fault in a lane above K");

      // two faults are never corrected
      two.push_back(fault_at(2, 3, 5));
      two.push_back(fault_at(2, 9, 6));
      verdict_is(m.predict(0, 0, two, 0, 1), VRD_UNCORR, 2, 3, 5, "two faults in one lane");
      two.delete();
      two.push_back(fault_at(1, 4, 9));
      two.push_back(fault_at(3, 4, -9));
      verdict_is(m.predict(0, 0, two, 0, 1), VRD_UNCORR, 1, 0, 9, "two faults in one pixel");

      // patterns the accumulators alone cannot make
      row = new[n];
      col = new[4];
      foreach (row[i]) row[i] = 0;
      foreach (col[i]) col[i] = 0;
      row[3] = 12;
      verdict_is(mnt_model::decide(row, col, 0), VRD_ROW_CHECK, 3, 0, 12, "one row syndrome");
      col[2] = 12;
      col[1] = 0;
      row[3] = 11;
      verdict_is(mnt_model::decide(row, col, 0), VRD_UNCORR, 3, 2, 12, "row and column differ");
      row[3] = 0;
      verdict_is(mnt_model::decide(row, col, 0), VRD_COL_CHECK, 0, 2, 12, "one column syndrome");
      verdict_is(mnt_model::decide(row, col, 4'b0100), VRD_CHECKER, 0, 0, 4, "check_bits fault");

      // log entry fields
      v = m.predict(1, 0, one, 0, 0);
      m.log_entry(v, 1, 0, 1, entry);
      mnt_report::check(
          entry[0] == (32'd7 | ((n + 5) << 16)) && entry[1] == (32'd1 | (32'd1 << 27) |
                        (32'd1 << 28)) && entry[2] == 3 && entry[3] == 32'hffff_ffff,
          $sformatf("log entry %h %h %h %h", entry[0], entry[1], entry[2], entry[3]));
    endfunction

    function void validation();
      mnt_layer_cfg cfg;
      mnt_rng noise;
      bit [31:0] words[DESC_WORDS];
      string name;
      noise = new(5);
      for (int i = -1; i < BAD_CASES; i++) begin
        cfg = layer(1, 1, 1, 1, 0, 1, 1);
        name = i < 0 ? "valid 1x1" : bad_case(i, cfg);
        cfg.noise = 1;
        cfg.pack(words, noise);
        mnt_report::check(desc_valid(words, n, sp_words) == (i < 0), $sformatf(
                          "validation of %s", name));
      end
      for (int i = 0; i < EDGE_CASES; i++) begin
        cfg = new(n, sp_words);
        name = edge_case(i, cfg);
        cfg.layer_id = 9;
        cfg.place(alloc, rng);
        cfg.pack(words, noise);
        mnt_report::check(desc_valid(words, n, sp_words), $sformatf("validation of legal %s", name
                          ));
      end
    endfunction

    function void run();
      requant_cases();
      all_ones();
      identity(1);
      identity(2);
      single_tap();
      tiling();
      checks();
      validation();
    endfunction
  endclass

  // classes of the test extensions
`include "ext/fault_classes.svh"
`include "ext/cases_classes.svh"
`include "ext/perf_classes.svh"
`include "ext/hang_classes.svh"
`include "ext/meet_classes.svh"
`include "ext/out_classes.svh"

  class mnt_tests extends mnt_env;

    function new(int n, int sp_words, int seed, virtual mnt_sys_if sys, virtual mnt_apb_if apb_vif,
                 virtual mnt_axi_if axi_vif, virtual mnt_probe_if probe);
      super.new(n, sp_words, seed, sys, apb_vif, axi_vif, probe);
    endfunction

    task set_irq_enable(bit [3:0] value);
      wr(REG_IRQ_ENABLE, value);
      irq_enable = value;
    endtask

    task irq_level(bit want, string what);
      cycles(2);
      mnt_report::check(probe.irq === want, $sformatf(
                        "%s: irq_o %b, expected %b", what, probe.irq, want));
    endtask

    task wait_beats(mnt_layer l, int count, int bound = 200000);
      repeat (bound) begin
        if (l.beats >= count) return;
        @(posedge sys.clk);
      end
      l.fail($sformatf("fewer than %0d beats written", count));
    endtask

    // every register at its reset value
    task reset_values(string what, bit [31:0] irq_en = 0);
      bit [11:0] zero_regs[$];
      zero_regs = '{
          REG_CTRL,
          REG_STATUS,
          REG_QUEUE_PUSH,
          REG_IRQ_STATUS,
          REG_LAYER_STATUS,
          REG_ERR_ADDR,
          REG_LAYER_CYCLES,
          REG_CNT_LAYERS,
          REG_CNT_CORRECTED,
          REG_CNT_RETRIES,
          REG_CNT_UNCORR,
          REG_CNT_LOG_DROPPED,
          REG_LOG_STATUS,
          REG_LOG_POP,
          REG_LOG_ENTRY0,
          REG_LOG_ENTRY1,
          REG_LOG_ENTRY2,
          REG_LOG_ENTRY3
      };
      expect_reg(REG_ID, {ID_MAGIC, ID_VERSION, 8'(n)}, {what, ", ID"});
      foreach (zero_regs[i]) expect_reg(zero_regs[i], 0, what);
      expect_reg(REG_IRQ_ENABLE, irq_en, {what, ", IRQ_ENABLE"});
    endtask

    task test_regs();
      bit [11:0] read_only[$];
      bit [11:0] unmapped[$];
      bit [31:0] base;
      bit [31:0] lstat;
      mnt_layer bad;
      mnt_layer a;
      mnt_layer b;
      mnt_layer c;
      mnt_layer_cfg cfg;
      int ar_before;
      read_only = '{
          REG_ID,
          REG_STATUS,
          REG_LAYER_STATUS,
          REG_ERR_ADDR,
          REG_LAYER_CYCLES,
          REG_CNT_LAYERS,
          REG_CNT_CORRECTED,
          REG_CNT_RETRIES,
          REG_CNT_UNCORR,
          REG_CNT_LOG_DROPPED,
          REG_LOG_STATUS,
          REG_LOG_ENTRY0,
          REG_LOG_ENTRY1,
          REG_LOG_ENTRY2,
          REG_LOG_ENTRY3
      };
      unmapped = '{12'h038, 12'h03C, 12'h058, 12'h05C, 12'h0FC, 12'h100, 12'h400, 12'hFFC};

      // reset values, unmapped addresses, writes that must be ignored
      reset_values("after reset");
      foreach (unmapped[i]) expect_reg(unmapped[i], 0, "unmapped address");
      foreach (read_only[i]) wr(read_only[i], 32'hffff_ffff);
      foreach (unmapped[i]) wr(unmapped[i], 32'hffff_ffff);
      wr(REG_IRQ_STATUS, 32'hffff_ffff);
      wr(REG_CTRL, 32'hffff_ffff);
      reset_values("after writes to read-only and unmapped addresses");
      foreach (unmapped[i]) expect_reg(unmapped[i], 0, "unmapped address after a write");
      mnt_report::check(probe.fault === 1'b0 && probe.irq === 1'b0,
                        "fault_o or irq_o high after reset");

      // IRQ_ENABLE holds bits 3:0, address bits 1:0 are ignored
      wr(REG_IRQ_ENABLE, 32'hffff_ffff);
      expect_reg(REG_IRQ_ENABLE, 32'hf, "IRQ_ENABLE written with all ones");
      wr(REG_IRQ_ENABLE | 12'h3, 32'ha);
      expect_reg(REG_IRQ_ENABLE, 32'ha, "IRQ_ENABLE written at offset +3");
      expect_reg(REG_IRQ_ENABLE | 12'h2, 32'ha, "IRQ_ENABLE read at offset +2");
      irq_level(0, "all interrupts enabled, none pending");
      set_irq_enable(0);

      // requests that are ignored while idle
      wr(REG_LOG_POP, 32'h1);
      expect_reg(REG_LOG_STATUS, 0, "LOG_POP of an empty log");
      expect_reg(REG_LOG_ENTRY0, 0, "LOG_POP of an empty log, LOG_ENTRY0");
      wr(REG_CTRL, 32'h1 << CTRL_RESUME);
      wr(REG_CTRL, 32'h1 << CTRL_ABORT);
      wr(REG_CTRL, 32'h1 << CTRL_FAULT_CLR);
      expect_status(0, 0, 0, "RESUME, ABORT and FAULT_CLR while idle");
      expect_reg(REG_LAYER_STATUS, 0, "ABORT while idle, LAYER_STATUS");
      expect_reg(REG_IRQ_STATUS, 0, "ABORT while idle, IRQ_STATUS");

      // pushes that are refused
      wr(REG_QUEUE_PUSH, 32'h1000_0020, 1);
      wr(REG_QUEUE_PUSH, 32'h1000_0001, 1);
      expect_status(0, 0, 0, "refused misaligned pushes");
      cycles(50);
      mnt_report::check(axi.ar_count == 0, "a refused push caused a read");

      // a rejected layer halts the queue and sets LAYER_ERROR
      cfg = new_cfg();
      cfg.set_conv(1, 1, 1, 1, 0, 1, 1);
      place(cfg);
      void'(bad_case(0, cfg));
      bad = commit(cfg);
      push(bad);
      finish_layer(bad, CODE_REJECTED, 0);
      expect_status(0, 1, 0, "after a rejected layer");
      expect_reg(REG_IRQ_STATUS, 32'h1 << IRQ_LAYER_ERROR, "after a rejected layer, IRQ_STATUS");
      irq_level(0, "LAYER_ERROR pending, not enabled");
      set_irq_enable(4'h1 << IRQ_LAYER_ERROR);
      irq_level(1, "LAYER_ERROR pending and enabled");
      set_irq_enable(4'h1 << IRQ_LAYER_DONE);
      irq_level(0, "LAYER_ERROR pending, LAYER_DONE enabled");
      set_irq_enable(4'hf);
      irq_level(1, "LAYER_ERROR pending, all enabled");

      // W1C clears only the bits written as one
      wr(REG_IRQ_STATUS, 0);
      expect_reg(REG_IRQ_STATUS, 32'h1 << IRQ_LAYER_ERROR, "IRQ_STATUS written with 0");
      wr(REG_IRQ_STATUS, ~(32'h1 << IRQ_LAYER_ERROR));
      expect_reg(REG_IRQ_STATUS, 32'h1 << IRQ_LAYER_ERROR,
                 "IRQ_STATUS written with the other bits");
      irq_level(1, "after W1C of other bits");
      wr(REG_IRQ_STATUS, 32'h1 << IRQ_LAYER_ERROR);
      expect_reg(REG_IRQ_STATUS, 0, "IRQ_STATUS after W1C");
      irq_level(0, "after W1C of LAYER_ERROR");

      // sixteen entries fill the halted queue
      base = alloc.take(prm::DESC_BYTES * 20, prm::DESC_BYTES, rng);
      ar_before = axi.ar_count;
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        wr(REG_QUEUE_PUSH, base + i * prm::DESC_BYTES);
        expect_status(0, 1, i + 1, "pushes into the halted queue");
      end
      wr(REG_QUEUE_PUSH, base + QUEUE_DEPTH * prm::DESC_BYTES, 1);
      wr(REG_QUEUE_PUSH, base + 8, 1);
      expect_status(0, 1, QUEUE_DEPTH, "refused pushes into the full queue");
      rd(REG_LAYER_STATUS, lstat);
      wr(REG_CTRL, 32'h1 << CTRL_ABORT);
      expect_status(0, 1, QUEUE_DEPTH, "ABORT while halted");
      expect_reg(REG_LAYER_STATUS, lstat, "ABORT while halted, LAYER_STATUS");

      // FLUSH and RESUME in one write
      wr(REG_CTRL, (32'h1 << CTRL_FLUSH) | (32'h1 << CTRL_RESUME));
      expect_status(0, 0, 0, "FLUSH with RESUME");
      cycles(100);
      mnt_report::check(axi.ar_count == ar_before, "flushed addresses were read");
      wr(REG_CTRL, 32'h1 << CTRL_RESUME);
      expect_status(0, 0, 0, "RESUME while not halted");
      expect_reg(REG_IRQ_STATUS, 0, "RESUME while not halted, IRQ_STATUS");

      // FLUSH leaves the running layer alone
      a = make(n + 1, n + 1, 3, 1, 1, 8, 8);
      b = tiny();
      c = tiny();
      push(a);
      push(b);
      push(c);
      wait_started(a);
      wr(REG_CTRL, 32'h1 << CTRL_FLUSH);
      expect_status(1, 0, 0, "FLUSH while a layer runs");
      finish_layer(a, CODE_OK, 0);
      irq_level(1, "LAYER_DONE pending and enabled");
      wr(REG_IRQ_STATUS, 32'hf);
      irq_level(0, "after W1C of every bit");
      cycles(300);
      mnt_report::check(!b.started && !c.started, "flushed layers ran");
      end_checks();
    endtask

    task test_smoke();
      mnt_layer l;
      set_irq_enable(4'h3);
      l = make(n, n, 1, 1, 0, 4, 4);
      mnt_report::note(l.cfg.str());
      push(l);
      finish_layer(l, CODE_OK);
      end_checks();
    endtask

    task test_conv3x3();
      mnt_layer l;
      int h;
      h = n == 8 ? 12 : 18;
      set_irq_enable(4'h3);
      l = make(n + 3, n + 5, 3, 1, 1, h, h);
      mnt_report::note(l.cfg.str());
      push(l);
      finish_layer(l, CODE_OK);
      if (n == 8) begin
        l = make(n + 3, n + 5, 3, 1, 1, h, h, 1);
        mnt_report::note(l.cfg.str());
        push(l);
        finish_layer(l, CODE_OK);
      end
      end_checks();
    endtask

    task test_random();
      mnt_layer_cfg cfg;
      mnt_layer layers[$];
      int count;
      axi.timing.busy(rng);
      mnt_report::note({"memory: ", axi.timing.str()});
      set_irq_enable(4'h3);
      count = n == 8 ? 12 : 4;
      for (int i = 0; i < count; i++) begin
        cfg = new_cfg();
        if (n > 8) begin
          cfg.max_dim = 7;
          cfg.max_cg = 2;
          cfg.max_kg = 2;
          cfg.max_in_words = 96;
        end
        cfg.noise = 1;
        cfg.srandom(seed * 1000 + i);
        if (cfg.randomize() == 0) mnt_report::error("layer randomization failed");
        cfg.derive_out();
        place(cfg);
        layers.push_back(commit(cfg, rng.below(3), rng.below(3)));
        mnt_report::check(layers[i].valid, {"random layer is legal: ", cfg.str()});
        mnt_report::note(cfg.str());
      end
      foreach (layers[i]) push(layers[i]);
      foreach (layers[i]) finish_layer(layers[i], CODE_OK);
      end_checks();
    endtask

    // each broken rule with a queued layer behind it, then legal edge layers
    task test_reject();
      mnt_layer_cfg cfg;
      mnt_layer bad;
      mnt_layer good;
      string name;
      set_irq_enable(4'h3);
      for (int i = 0; i < BAD_CASES; i++) begin
        cfg = new_cfg();
        cfg.set_conv(1, 1, 1, 1, 0, 1, 1);
        cfg.noise = 1;
        place(cfg);
        name = bad_case(i, cfg);
        bad = commit(cfg);
        bad.name = {bad.name, " (", name, ")"};
        mnt_report::check(!bad.valid, {"model rejects ", name});
        good = tiny();
        push(bad);
        push(good);
        finish_layer(bad, CODE_REJECTED);
        if (hung) begin
          recover();
          continue;
        end
        cycles(20);
        expect_status(0, 1, 1, {"queue halted after ", name});
        mnt_report::check(!good.started, {"next layer ran before RESUME after ", name});
        wr(REG_CTRL, 32'h1 << CTRL_RESUME);
        finish_layer(good, CODE_OK);
      end
      for (int i = 0; i < EDGE_CASES; i++) begin
        if (n > 8 && i == 5) continue;
        cfg = new_cfg();
        name = edge_case(i, cfg);
        cfg.noise = 1;
        place(cfg);
        good = commit(cfg);
        good.name = {good.name, " (", name, ")"};
        mnt_report::check(good.valid, {"model accepts ", name});
        push(good);
        finish_layer(good, CODE_OK);
        recover();
      end
      end_checks();
    endtask

    // SLVERR and DECERR on each read client and on a write response
    task test_buserr();
      mnt_layer e;
      mnt_layer g;
      mnt_model m;
      mnt_err_range range;
      bit [31:0] lo;
      bit [3:0] want;
      bit [1:0] resp;
      int h, last;
      axi.timing.busy(rng);
      mnt_report::note({"memory: ", axi.timing.str()});
      set_irq_enable(4'h3);
      h = n == 8 ? 10 : 8;
      for (int client = 0; client <= prm::CLIENT_WRITE; client++)
        for (int kind = 0; kind < 2; kind++) begin
          resp = kind == 0 ? RESP_SLVERR : RESP_DECERR;
          e = make(n + 1, n + 1, 3, 1, 1, h, h);
          g = tiny();
          m = e.model;
          last = (e.cfg.tiles() - 1) * m.tile_pix;
          case (client)
            prm::CLIENT_DESC: lo = e.cfg.desc_addr;
            prm::CLIENT_PARAM: lo = e.cfg.param_base + 9 * n;
            prm::CLIENT_WGT: lo = m.wgt_addr(1, 1, 0, n);
            prm::CLIENT_ACT: lo = m.in_addr(n, h - 1, h - 1) & ~32'(n - 1);
            default: lo = m.out_addr(n, last / h, last % h);
          endcase
          if (client == prm::CLIENT_WRITE) want = kind == 0 ? CODE_WR_SLVERR : CODE_WR_DECERR;
          else want = kind == 0 ? CODE_RD_SLVERR : CODE_RD_DECERR;
          e.name = $sformatf("%s (%s on client %0d at %h)", e.name, code_name(want), client, lo);
          range = new(
              lo,
              lo + (client == prm::CLIENT_DESC ? prm::DESC_BYTES : n),
              client == prm::CLIENT_WRITE,
              resp
          );
          axi.err_ranges.push_back(range);
          push(e);
          push(g);
          finish_layer(e, want);
          if (hung) begin
            axi.err_ranges.delete();
            recover();
            continue;
          end
          mnt_report::check(e.err_seen && e.err_code == want && e.err_client == client, $sformatf(
                            "%s: the injected error did not reach the engine first", e.name));
          cycles(20);
          expect_status(0, 1, 1, {e.name, ", queue halted"});
          mnt_report::check(!g.started, {e.name, ": next layer ran before RESUME"});
          axi.err_ranges.delete();
          wr(REG_CTRL, 32'h1 << CTRL_RESUME);
          finish_layer(g, CODE_OK);
          recover();
        end
      end_checks();
    endtask

    task test_abort();
      mnt_layer a;
      mnt_layer b;
      bit [31:0] st;
      bit [31:0] lstat;
      int h;
      axi.timing.busy(rng);
      mnt_report::note({"memory: ", axi.timing.str()});
      set_irq_enable(4'h3);
      h = n == 8 ? 12 : 10;

      // abort while tiles are being written
      a = make(n + 1, 2 * n + 3, 3, 1, 1, h, h);
      b = tiny();
      push(a);
      push(b);
      wait_beats(a, 1);
      wr(REG_CTRL, 32'h1 << CTRL_ABORT);
      rd(REG_STATUS, st);
      mnt_report::check(st[STATUS_ABORTING] || !st[STATUS_BUSY], $sformatf(
                        "STATUS %h right after ABORT", st));
      // LAYER_ERROR is an end-of-layer event, so it must not show while the layer still aborts
      begin
        bit [31:0] irq;
        rd(REG_IRQ_STATUS, irq);
        rd(REG_STATUS, st);
        if (st[STATUS_ABORTING])
          mnt_report::check(!irq[IRQ_LAYER_ERROR], $sformatf(
                            "IRQ_STATUS %h shows LAYER_ERROR before the aborting layer ended", irq));
      end
      wr(REG_CTRL, 32'h1 << CTRL_ABORT);
      finish_layer(a, CODE_ABORTED);
      expect_status(0, 1, 1, "after an abort in mid-layer");
      mnt_report::check(!b.started, "next layer ran before RESUME after ABORT");
      wr(REG_CTRL, 32'h1 << CTRL_RESUME);
      finish_layer(b, CODE_OK);

      // abort while weights are loading
      a = make(n + 1, 2 * n + 3, 3, 1, 1, h, h);
      b = make(n, n + 2, 3, 2, 1, 7, 7);
      push(a);
      push(b);
      repeat (100000) begin
        if (a.reads[prm::CLIENT_WGT] > 0) break;
        @(posedge sys.clk);
      end
      wr(REG_CTRL, 32'h1 << CTRL_ABORT);
      finish_layer(a, CODE_ABORTED);
      wr(REG_CTRL, 32'h1 << CTRL_RESUME);
      finish_layer(b, CODE_OK);

      // abort at random points of a layer of nine tiles or more
      for (int i = 0; i < 3; i++) begin
        a = make(n + 1, 2 * n + 3, 3, 1, 1, h, h);
        b = tiny();
        push(a);
        push(b);
        wait_started(a);
        cycles(rng.range(20, 1500));
        wr(REG_CTRL, 32'h1 << CTRL_ABORT);
        finish_layer(a, CODE_ABORTED);
        wr(REG_CTRL, 32'h1 << CTRL_RESUME);
        finish_layer(b, CODE_OK);
      end

      // abort while idle is ignored
      rd(REG_LAYER_STATUS, lstat);
      wr(REG_CTRL, 32'h1 << CTRL_ABORT);
      cycles(20);
      expect_status(0, 0, 0, "ABORT while idle");
      expect_reg(REG_LAYER_STATUS, lstat, "ABORT while idle, LAYER_STATUS");
      expect_reg(REG_IRQ_STATUS, 0, "ABORT while idle, IRQ_STATUS");
      b = make(n + 2, n - 1, 3, 1, 1, 6, 6);
      push(b);
      finish_layer(b, CODE_OK);
      end_checks();
    endtask

    // reset in mid-layer, with an APB access started right at the release
    task test_reset();
      mnt_layer a;
      mnt_layer b;
      bit [31:0] unused;
      bit err;
      int h, ar_before;
      axi.timing.busy(rng);
      mnt_report::note({"memory: ", axi.timing.str()});
      set_irq_enable(4'h3);
      h = n == 8 ? 10 : 8;
      a = make(n + 1, n + 3, 3, 1, 1, h, h);
      b = tiny();
      push(a);
      push(b);
      wait_beats(a, 1);
      cycles(rng.range(0, 40));

      @(negedge sys.clk);
      sys.rst_n <= 1'b0;
      repeat (3) @(negedge sys.clk);
      sys.rst_n <= 1'b1;
      apb.allow_wait = 1;
      apb.access(1, REG_IRQ_ENABLE, 32'h3, unused, err, 1);
      apb.allow_wait = 0;
      mnt_report::check(apb.waits == 1 && !err, $sformatf(
                        "APB write started at the release: %0d wait states (expected 1), PSLVERR %0d",
                        apb.waits,
                        err
                        ));
      after_reset();
      irq_enable = 4'h3;
      reset_values("after a reset in mid-layer", 32'h3);
      ar_before = axi.ar_count;
      cycles(200);
      mnt_report::check(axi.ar_count == ar_before, "reads after reset with an empty queue");
      mnt_report::check(!b.started, "a layer queued before the reset ran");

      a = make(n + 1, n + 3, 3, 1, 1, h, h);
      push(a);
      finish_layer(a, CODE_OK);
      end_checks();
    endtask

    // tests of the extensions
`include "ext/fault_tests.svh"
`include "ext/cases_tests.svh"
`include "ext/perf_tests.svh"
`include "ext/cov_tests.svh"
`include "ext/hang_tests.svh"
`include "ext/faultsim_tests.svh"
`include "ext/upset_feed_tests.svh"
`include "ext/upset_wgt_tests.svh"
`include "ext/upset_cmd_tests.svh"
`include "ext/upset_dma_tests.svh"
`include "ext/upset_review_tests.svh"
`include "ext/meet_tests.svh"
`include "ext/wrap_tests.svh"
`include "ext/hold_tests.svh"
`include "ext/upset_retry_tests.svh"
`include "ext/meet_check_tests.svh"
`include "ext/upset_cfg_tests.svh"
`include "ext/upset_report_tests.svh"
`include "ext/upset_seq_tests.svh"
`include "ext/upset_out_tests.svh"
`include "ext/upset_wside_tests.svh"
`include "ext/abort_start_tests.svh"
`include "ext/abort_wreq_tests.svh"

    task run(string test);
      mnt_model_test model;
      mnt_report::note($sformatf("test %s, N = %0d, seed %0d", test, n, seed));
      start();
      watch_verdicts();
      reset();
      wd.armed = 1;
      case (test)
        "model": begin
          model = new(n, sp_words, seed);
          model.run();
        end
        "regs": test_regs();
        "smoke": test_smoke();
        "conv3x3": test_conv3x3();
        "random": test_random();
        "reject": test_reject();
        "buserr": test_buserr();
        "abort": test_abort();
        "reset": test_reset();
        "util_3x3s1", "util_3x3s2", "util_1x1": test_util(test);
        "cases": test_cases();
        "random_wide": test_random_wide();
        "cov_shapes": test_cov_shapes();
        "cov_abort_verdict": test_cov_abort_verdict();
        "cov_error_collision": test_cov_error_collision();
        "cov_log_overflow": test_cov_log_overflow();
        "hang_tile", "hang_stall", "hang_slow", "hang_record": test_hang(test);
        "upset_feed": test_upset_feed();
        "upset_wgt", "upset_wgt_req": test_upset(test);
        "upset_cmd": test_upset_cmd();
        "upset_dma": test_upset_dma();
        "upset_skew", "upset_done", "upset_burst", "meet_abort", "meet_bus": test_review(test);
        "fault_hold_pixel", "fault_hold_bank": test_fault_hold(test);
        "upset_retry": test_upset_retry();
        "upset_cfg", "upset_cfg_layer": test_upset_cfg(test);
        "upset_cfg_live": test_upset_cfg_live();
        "upset_report": test_upset_report();
        "upset_seq": test_upset_seq();
        "upset_mid": test_upset_mid();
        "upset_out_param", "upset_out_lane", "upset_out_flags", "upset_out_buf", "upset_out_wreg",
            "upset_out_force", "upset_out_meet", "upset_out_abort":
        test_upset_out(test);
        "upset_out_wctl", "upset_out_walk", "upset_out_pload", "upset_out_wreq",
            "upset_out_bufptr":
        test_upset_wside(test);
        "fault_campaign", "fault_dr1", "fault_dr2", "fault_dr3", "fault_dr4", "fault_dr5", "fault_dr13", "fault_dr14", "fault_dr15", "fault_dr16", "fault_colcheck", "fault_copy_pixel", "fault_retry_last", "fault_back_to_back", "fault_writes_outstanding", "fault_reset", "fault_side_last", "fault_side_first", "fault_side_first_exit", "fault_side_valid", "fault_side_bank", "fault_side_bank_early", "fault_tag_layer", "fault_pairs", "fault_late_wgt", "fault_late_side", "fault_overlap": test_fault(test);
        "faultsim_patterns": test_faultsim_patterns();
        "meet_err_abort": test_meet_err_abort();
        "meet_rd_wr_err": test_meet_rd_wr_err();
        "meet_log_order": test_meet_log_order();
        "meet_bus_check": test_meet_bus_check();
        "meet_last_err": test_meet_last_err();
        "wrap": test_wrap();
        "edge_s2": test_edge_s2();
        "abort_start", "abort_every": test_abort_start(test);
        "abort_wreq": test_abort_wreq();
        default: mnt_report::error($sformatf("unknown test %s", test));
      endcase
      report_verdicts();
      mon.report();
    endtask
  endclass

endpackage

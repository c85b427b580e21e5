  // injection sites, shared with mnt_tb_inject
  localparam int SITE_CELL_ACT = 0;
  localparam int SITE_CELL_PROD = 1;
  localparam int SITE_CELL_SUM = 2;
  localparam int SITE_CELL_WACT = 3;
  localparam int SITE_CELL_WSH = 4;
  localparam int SITE_CELL_FIRST = 5;
  localparam int SITE_CK_ACT = 6;
  localparam int SITE_CK_PROD = 7;
  localparam int SITE_CK_SUM = 8;
  localparam int SITE_CK_WACT = 9;
  localparam int SITE_CK_WSH = 10;
  localparam int SITE_CK_TAG_SH = 11;
  localparam int SITE_CK_TAG_ACT = 12;
  localparam int SITE_SIDE_VALID = 13;
  localparam int SITE_SIDE_FIRST = 14;
  localparam int SITE_SIDE_TILE_FIRST = 15;
  localparam int SITE_SIDE_TILE_LAST = 16;
  localparam int SITE_SIDE_BANK = 17;
  localparam int SITE_SIDE_PIXEL = 18;
  localparam int SITE_SIDE_TAG = 19;
  localparam int SITE_ACC_SUM = 20;
  localparam int SITE_SYN_COL_SUM = 21;
  localparam int SITE_SYN_COL_SYN = 22;
  localparam int SITE_SYN_ROW_SUM = 23;
  localparam int SITE_SYN_ROW_SNAP = 24;
  localparam int SITE_SYN_ROW_SYN = 25;
  localparam int SITE_RCK_LANE = 26;
  localparam int SITE_RCK_REF = 27;
  localparam int SITE_WGT_STORE = 28;
  localparam int SITE_FILT_STORE = 29;
  localparam int SITE_FILT_TREE = 30;
  localparam int SITE_FILT_CHAIN = 31;
  localparam int SITE_SYN_COL_PIX = 32;
  localparam int SITES = 33;

  // corruption kinds
  localparam int FK_FLIP = 0;
  localparam int FK_TOP = 1;
  localparam int FK_RANDOM = 2;
  localparam int FK_WRAP_ROW = 3;
  localparam int FK_WRAP_COL = 4;
  localparam int FK_CLEAR = 5;
  localparam int FK_DROP = 6;
  localparam int FK_ADD = 7;

  // check bits of a CHECKER verdict
  localparam bit [3:0] CHK_COPIES = 4'b0001;
  localparam bit [3:0] CHK_WEIGHTS = 4'b0010;
  localparam bit [3:0] CHK_EXIT = 4'b0100;
  localparam bit [3:0] CHK_SIDEBAND = 4'b1000;

  function automatic string site_name(int site);
    case (site)
      SITE_CELL_ACT: return "cell act_q";
      SITE_CELL_PROD: return "cell prod_s1";
      SITE_CELL_SUM: return "cell sum_s2";
      SITE_CELL_WACT: return "cell wgt_active_q";
      SITE_CELL_WSH: return "cell wgt_shadow_q";
      SITE_CELL_FIRST: return "cell first_q";
      SITE_CK_ACT: return "ck act_q";
      SITE_CK_PROD: return "ck prod_s1";
      SITE_CK_SUM: return "ck sum_s2";
      SITE_CK_WACT: return "ck wgt_active_q";
      SITE_CK_WSH: return "ck wgt_shadow_q";
      SITE_CK_TAG_SH: return "ck tag_shadow_q";
      SITE_CK_TAG_ACT: return "ck tag_active_q";
      SITE_SIDE_VALID: return "side valid_q";
      SITE_SIDE_FIRST: return "side first_q";
      SITE_SIDE_TILE_FIRST: return "side tile_first_q";
      SITE_SIDE_TILE_LAST: return "side tile_last_q";
      SITE_SIDE_BANK: return "side bank_q";
      SITE_SIDE_PIXEL: return "side pixel_q";
      SITE_SIDE_TAG: return "side tag_q";
      SITE_ACC_SUM: return "acc lane sum_s2";
      SITE_SYN_COL_SUM: return "syn col_sum_q";
      SITE_SYN_COL_SYN: return "syn col_syn_q";
      SITE_SYN_COL_PIX: return "syn col_pixel_q";
      SITE_SYN_ROW_SUM: return "syn row_sum_q";
      SITE_SYN_ROW_SNAP: return "syn row_snap_q";
      SITE_SYN_ROW_SYN: return "syn row_syn_q";
      SITE_RCK_LANE: return "rck lane";
      SITE_RCK_REF: return "rck lane, reference held";
      SITE_WGT_STORE: return "weight store";
      SITE_FILT_STORE: return "filter store";
      SITE_FILT_TREE: return "filter tree sum_q";
      SITE_FILT_CHAIN: return "filter chain sum_q";
      default: return $sformatf("site %0d", site);
    endcase
  endfunction

  function automatic string kind_text(int kind);
    case (kind)
      FK_FLIP: return "bit flip";
      FK_TOP: return "top bit";
      FK_RANDOM: return "random value";
      FK_WRAP_ROW: return "row sum past 2^31";
      FK_WRAP_COL: return "column sum past 2^31";
      FK_CLEAR: return "cleared";
      FK_DROP: return "row write dropped";
      FK_ADD: return "value added";
      default: return "?";
    endcase
  endfunction

  // syndromes and check bits that one attempt of a tile must produce
  class mnt_fault_effect;
    int row[];
    int col[];
    bit [3:0] bits;
    bit [3:0] optional;
    int delta[int];
    int side_terms;

    function new(int n, int pixels);
      row = new[n];
      col = new[pixels];
      foreach (row[i]) row[i] = 0;
      foreach (col[i]) col[i] = 0;
      bits = 0;
    endfunction

    // pixels are numbered within the tile
    function void data(int lane, int pixel, int d);
      if (d == 0) return;
      row[lane] += d;
      col[pixel] += d;
      if (delta.exists(lane * 4096 + pixel)) delta[lane*4096+pixel] += d;
      else delta[lane*4096+pixel] = d;
    endfunction

    function void checksum(int pixel, int d);
      if (d != 0) side_terms++;
      col[pixel] -= d;
    endfunction

    function void reference(int lane, int d);
      if (d != 0) side_terms++;
      row[lane] -= d;
    endfunction

    function int values();
      int count;
      count = 0;
      foreach (delta[key]) if (delta[key] != 0) count++;
      return count;
    endfunction
  endclass

  // one prediction, in the order the verdicts and drain re-check failures came
  class mnt_fault_record;
    int tile;
    int attempt;
    bit drain;
    tb_time t;
    mnt_verdict v;
  endclass

  // reference model with per-attempt effects of injections, for the tile monitor
  class mnt_fault_model extends mnt_model;
    mnt_fault_effect effects[int][int];
    int attempts[int];
    bit [3:0] sticky[int];
    mnt_fault_record history[$];
    bit [2:0] observed[int][$];
    int sum_w[];
    int ck_sum_w[];
    int drain_tile[$];
    int drain_pixel[$];
    int drain_any[$];
    tb_time period;

    // the output-check tests predict every failure after the drain themselves, so the drain
    // fault port is not sampled for their layers
    bit drain_port_off;

    function new(mnt_layer_cfg cfg);
      super.new(cfg);
    endfunction

    // a verdict taken in the cycle of a drain fault is logged ahead of it. Drain faults are
    // sampled in mid-cycle and verdicts at the edge that ends the cycle.
    function void record(mnt_fault_record rec);
      rec.t = $time;
      if (!rec.drain && history.size() > 0 && history[$].drain && history[$].t + period > rec.t)
        history.insert(history.size() - 1, rec);
      else history.push_back(rec);
    endfunction

    // a failed drain re-check of the tile's latest attempt, at the first pixel that fails
    function void drain_fault(int tile, int pixel);
      mnt_fault_record rec;
      rec = new();
      rec.tile = tile;
      rec.attempt = attempts.exists(tile) ? attempts[tile] - 1 : 0;
      rec.drain = 1;
      rec.v = new();
      rec.v.kind = VRD_CHECKER;
      rec.v.lane = 0;
      rec.v.pixel = pixel;
      rec.v.syndrome = 32'h1 << CHK_SRC_DRAIN;
      record(rec);
    endfunction

    // A failed output check of one attempt, logged after that attempt's verdict. The pixel is
    // the first one that failed before the write buffer, or 0 for a failure found after it.
    function void out_fault(int tile, int attempt, int pixel, bit [31:0] syndrome);
      mnt_fault_record rec;
      int at;
      rec = new();
      rec.tile = tile;
      rec.attempt = attempt;
      rec.drain = 1;
      rec.t = $time;
      rec.v = new();
      rec.v.kind = VRD_CHECKER;
      rec.v.lane = 0;
      rec.v.pixel = pixel;
      rec.v.syndrome = syndrome;
      at = history.size();
      for (int i = history.size() - 1; i >= 0; i--)
      if (!history[i].drain && history[i].tile == tile && history[i].attempt == attempt) begin
        at = i + 1;
        break;
      end
      history.insert(at, rec);
    endfunction

    function mnt_fault_effect effect(int tile, int attempt);
      if (!effects.exists(tile) || !effects[tile].exists(attempt))
        effects[tile][attempt] = new(n, tile_count(tile % tiles));
      return effects[tile][attempt];
    endfunction

    function bit has_effect(int tile, int attempt);
      return effects.exists(tile) && effects[tile].exists(attempt);
    endfunction

    // net error that earlier injections left in one accumulator of a tile attempt
    function int net_delta(int tile, int attempt, int lane, int pixel);
      if (!has_effect(tile, attempt) || !effects[tile][attempt].delta.exists(lane * 4096 + pixel))
        return 0;
      return effects[tile][attempt].delta[lane*4096+pixel];
    endfunction

    // verdict of one attempt, from the injected effects and the additive faults of the layer
    function mnt_verdict expect_verdict(int g, int t, int attempt, mnt_acc_fault faults[$]);
      mnt_fault_effect e;
      mnt_verdict v;
      int row[];
      int col[];
      int tile, key, d;
      bit [3:0] bits;
      tile = tile_index(g, t);
      row  = new[n];
      col  = new[tile_count(t)];
      foreach (row[i]) row[i] = 0;
      foreach (col[i]) col[i] = 0;
      bits = sticky.exists(g) ? sticky[g] : 4'h0;
      e = null;
      if (has_effect(tile, attempt)) begin
        e = effects[tile][attempt];
        foreach (row[i]) row[i] = e.row[i];
        foreach (col[i]) col[i] = e.col[i];
        bits |= e.bits;
      end
      foreach (faults[i]) begin
        row[faults[i].lane] += faults[i].delta;
        col[faults[i].pixel-t*tile_pix] += faults[i].delta;
      end
      v = decide(row, col, bits);
      if (v.kind == VRD_CORRECTED) begin
        key = v.lane * 4096 + v.pixel;
        d = (e != null && e.delta.exists(key)) ? e.delta[key] : 0;
        v.corrected = tile_acc(g, v.lane, t * tile_pix + v.pixel, faults) + d - int'(v.syndrome);
      end
      return v;
    endfunction

    function bit [2:0] expect_kind(int g, int t, int attempt);
      mnt_acc_fault none[$];
      mnt_verdict   v;
      v = expect_verdict(g, t, attempt, none);
      return v.kind;
    endfunction

    // called by the tile monitor at every verdict, in order
    virtual function mnt_verdict predict(int g, int t, mnt_acc_fault faults[$],
                                         bit [3:0] check_bits, bit full = 0);
      mnt_fault_record rec;
      int tile, attempt;
      tile = tile_index(g, t);
      attempt = attempts.exists(tile) ? attempts[tile] : 0;
      attempts[tile] = attempt + 1;
      rec = new();
      rec.tile = tile;
      rec.attempt = attempt;
      rec.v = expect_verdict(g, t, attempt, faults);

      // a check that may also see the fault is taken from the verdict port when it did
      if (rec.v.kind == VRD_CHECKER && has_effect(
              tile, attempt
          ) && ((32'(tb.dut.acc_cmd_vrd_syndrome) ^
                 rec.v.syndrome) & ~32'(effects[tile][attempt].optional)) == 0)
        rec.v.syndrome = tb.dut.acc_cmd_vrd_syndrome;
      if (check_bits != 0) begin
        rec.v.kind = VRD_CHECKER;
        rec.v.lane = 0;
        rec.v.pixel = 0;
        rec.v.syndrome = rec.v.syndrome | check_bits;
      end
      record(rec);
      return rec.v;
    endfunction

    // pass j: kernel tap and channel group
    function void tap(int j, output int ky, output int kx, output int grp);
      grp = j % cg;
      kx  = (j / cg) % r;
      ky  = j / (cg * r);
    endfunction

    // activation of array row rr in pass j for layer pixel pix
    function int act_at(int j, int rr, int pix);
      int ky, kx, grp;
      tap(j, ky, kx, grp);
      return act(ky, kx, grp * n + rr, pix);
    endfunction

    // weight of cell (rr, k) in pass j of k-group g
    function int wgt_at(int g, int j, int rr, int k);
      int ky, kx, grp;
      tap(j, ky, kx, grp);
      return int'(wgt[widx(ky, kx, grp*n+rr, g*n+k)]);
    endfunction

    // checksum filter of row rr, every lane included
    function int filt_at(int g, int j, int rr);
      int sum;
      sum = 0;
      for (int k = 0; k < n; k++) sum += wgt_at(g, j, rr, k);
      return sum;
    endfunction

    static function longint wrap(int width, longint x);
      longint m;
      m = x & ((64'sd1 <<< width) - 1);
      if (m >= (64'sd1 <<< (width - 1))) m -= 64'sd1 <<< width;
      return m;
    endfunction

    static function longint sx(int width, logic [31:0] raw);
      return wrap(width, longint'({32'h0, raw}));
    endfunction

    // column psum of lane k (n is the checksum column) through the widths of the array,
    // with one product (mode 1), partial sum (mode 2) or weight (mode 3) replaced at row at
    function longint chain(int g, int j, int k, int pix, int mode = 0, int at = -1,
                           longint value = 0);
      longint sum, prod, w;
      sum = 0;
      for (int rr = 0; rr < n; rr++) begin
        w = k < n ? wgt_at(g, j, rr, k) : filt_at(g, j, rr);
        if (mode == 3 && rr == at) w = value;
        prod = w * act_at(j, rr, pix);
        if (mode == 1 && rr == at) prod = value;
        sum = wrap(k < n ? sum_w[rr] : ck_sum_w[rr], sum + prod);
        if (mode == 2 && rr == at) sum = value;
      end
      return sum;
    endfunction

    // partial sum of rows 0 to at of lane k, at the width of row at
    function longint partial_col(int g, int j, int k, int pix, int at);
      longint sum, w;
      sum = 0;
      for (int rr = 0; rr <= at; rr++) begin
        w   = k < n ? wgt_at(g, j, rr, k) : filt_at(g, j, rr);
        sum = wrap(k < n ? sum_w[rr] : ck_sum_w[rr], sum + w * act_at(j, rr, pix));
      end
      return sum;
    endfunction

    // accumulator of lane k (n is the checksum lane) after passes 0 to j
    function int acc_after(int g, int j, int k, int pix);
      int sum;
      sum = 0;
      for (int jj = 0; jj <= j; jj++) sum += int'(chain(g, jj, k, pix));
      return sum;
    endfunction

    function int final_acc(int g, int k, int pix);
      return acc_after(g, passes - 1, k, pix);
    endfunction

    // input sum of row rr over the pixels of tile t in pass j
    function int isum(int t, int j, int rr);
      int sum;
      sum = 0;
      for (int p = 0; p < tile_count(t); p++) sum += act_at(j, rr, t * tile_pix + p);
      return sum;
    endfunction

    // row reference of lane k after passes 0 to j
    function int ref_after(int g, int t, int j, int k);
      int sum;
      sum = 0;
      for (int jj = 0; jj <= j; jj++)
      for (int rr = 0; rr < n; rr++) sum += wgt_at(g, jj, rr, k) * isum(t, jj, rr);
      return sum;
    endfunction

    function int row_total(int g, int t, int k, int upto);
      int sum;
      sum = 0;
      for (int p = 0; p <= upto; p++) sum += final_acc(g, k, t * tile_pix + p);
      return sum;
    endfunction

    function int col_total(int g, int t, int p, int upto);
      int sum;
      sum = 0;
      for (int k = 0; k <= upto; k++) sum += final_acc(g, k, t * tile_pix + p);
      return sum;
    endfunction

    function int first_slot(int g);
      return passes <= 32 ? 32 * (g % 2) : 0;
    endfunction
  endclass

  // one injection: where, when, what, and what came of it
  class mnt_fault;
    int site;
    mnt_layer layer;
    mnt_fault_model model;
    int g;
    int t;
    int attempt;
    int pass;
    int pixel;
    int row;
    int lane;
    int copy;
    int kind;
    int bit_index = -1;
    bit [31:0] random_value;
    int add_value;

    // window and target, set when the trigger is seen
    longint lo;
    longint hi;
    longint nominal;
    bit has_expect;
    logic [31:0] expect_value;
    bit hold;
    int bank;
    int pixels;
    logic [31:0] mask;
    logic [31:0] last_value;
    logic [31:0] old_row[];
    logic [31:0] old_tag;
    logic [31:0] old_filt;

    // results
    bit triggered;
    bit done;
    string why;
    logic [31:0] old_value;
    logic [31:0] new_value;
    int width;
    longint at;
    int deposits;

    function int tile();
      return model.tile_index(g, t);
    endfunction

    function string str();
      string text;
      text = $sformatf(
          "%s (%s) %s tile %0d attempt %0d pass %0d",
          site_name(
              site
          ),
          kind_text(
              kind
          ),
          layer.name,
          tile(),
          attempt,
          pass
      );
      case (site)
        SITE_WGT_STORE, SITE_FILT_STORE, SITE_FILT_TREE, SITE_FILT_CHAIN:
        text = $sformatf(
            "%s (%s) %s k-group %0d pass %0d row %0d lane %0d copy %0d",
            site_name(
                site
            ),
            kind_text(
                kind
            ),
            layer.name,
            g,
            pass,
            row,
            lane,
            copy
        );
        default:
        text = {text, $sformatf(" pixel %0d row %0d lane %0d copy %0d", pixel, row, lane, copy)};
      endcase
      if (done) text = {text, $sformatf(": %h -> %h (%0d bits)", old_value, new_value, width)};
      else if (why != "") text = {text, ": ", why};
      return text;
    endfunction
  endclass

  // counts per injection site
  class mnt_site_count;
    int injected;
    int missed;
    int unreached;
    int corrected;
    int checks;
    int retried;
    int uncorrectable;
    int checker_faults;
    int masked;
    int escapes;
    int mismatches;
    int offsets[int];
  endclass

  // deposits into the design at the cycle an injection names, and the bookkeeping of tiles
  class mnt_injector extends mnt_axi_observer;
    virtual mnt_sys_if sys;
    virtual mnt_probe_if vif;
    mnt_scoreboard sb;
    mnt_rng rng;
    int n;
    longint cycle;
    mnt_fault pending[$];
    mnt_fault running[$];
    mnt_fault all[$];
    mnt_site_count counts[SITES];
    bit trace;

    // tiles in the banks, passes in the array
    mnt_layer cur;
    mnt_layer bank_layer[2];
    int bank_tile[2];
    int bank_retry[2];
    int bank_pass[2];
    bit bank_busy[2];
    int load_q[$];
    int retry_jobs;
    int jobs_seen[$];
    longint jobs_at[$];
    int loads_done[$];
    longint loads_at[$];
    bit [31:0] wgt_beats[$];
    bit quiet;
    int quiet_bank;
    int watch_cycles;
    mnt_fault watched[$];

    // widths of the array's partial sums
    int sum_w[];
    int ck_sum_w[];
    int ck_prod_w;

    function new(virtual mnt_sys_if sys, virtual mnt_probe_if vif, mnt_scoreboard sb, int n,
                 mnt_rng rng);
      this.sys = sys;
      this.vif = vif;
      this.sb  = sb;
      this.n   = n;
      this.rng = rng;
      foreach (counts[i]) counts[i] = new();
    endfunction

    task touch(int site, int row, int col, int addr, bit write, logic [31:0] value,
               output logic [31:0] old, output int width);
      bit ok;
      tb.inject.touch(site, row, col, addr, write, value, old, width, ok);
      if (!ok)
        mnt_report::error($sformatf(
                          "injector: no target for %s row %0d col %0d", site_name(site), row, col));
    endtask

    task read(int site, int row, int col, output logic [31:0] value, input int addr = 0);
      int width;
      touch(site, row, col, addr, 0, 0, value, width);
    endtask

    task widths();
      logic [31:0] unused;
      sum_w = new[n];
      ck_sum_w = new[n];
      for (int r = 0; r < n; r++) begin
        touch(SITE_CELL_SUM, r, 0, 0, 0, 0, unused, sum_w[r]);
        touch(SITE_CK_SUM, r, 0, 0, 0, 0, unused, ck_sum_w[r]);
      end
      touch(SITE_CK_PROD, 0, 0, 0, 0, 0, unused, ck_prod_w);
    endtask

    function void add(mnt_fault f);
      f.model.sum_w = sum_w;
      f.model.ck_sum_w = ck_sum_w;
      pending.push_back(f);
      all.push_back(f);
    endfunction

    function void clear();
      bank_busy = '{0, 0};
      load_q.delete();
      wgt_beats.delete();
      foreach (running[i]) begin
        running[i].why = "reset";
      end
      running.delete();
    endfunction

    function void on_r(mnt_axi_beat beat);
      if (beat.id == prm::CLIENT_WGT) wgt_beats.push_back(beat.addr);
    endfunction

    function void on_reset();
      wgt_beats.delete();
    endfunction

    // faults of the layer that wait for a trigger that is not coming
    function void drop_pending(mnt_layer l, string why);
      for (int i = pending.size() - 1; i >= 0; i--)
      if (pending[i].layer == l) begin
        pending[i].why = why;
        pending.delete(i);
      end
      for (int i = running.size() - 1; i >= 0; i--)
      if (running[i].layer == l) begin
        running[i].why = why;
        running.delete(i);
      end
    endfunction

    function logic [31:0] width_mask(int width);
      return width >= 32 ? 32'hffff_ffff : (32'h1 << width) - 1;
    endfunction

    // new value from the old one
    function logic [31:0] corrupt(mnt_fault f, logic [31:0] old, int width);
      logic [31:0] m, v;
      int d;
      m = width_mask(width);
      case (f.kind)
        FK_TOP:   v = old ^ (32'h1 << (width - 1));
        FK_RANDOM: begin
          v = f.random_value & m;
          if (v == (old & m)) v = old ^ 32'h1;
        end
        FK_CLEAR: v = 0;
        FK_ADD: begin
          v = (old + f.add_value) & m;
          if (v == (old & m)) v = old ^ 32'h1;
        end
        FK_WRAP_ROW, FK_WRAP_COL: begin
          if (f.site == SITE_RCK_LANE || f.site == SITE_RCK_REF)
            d = 32'h8000_0000 + (f.random_value & 32'hff) - f.model.ref_after(
                f.g, f.t, f.model.passes - 1, f.lane
            );
          else if (f.kind == FK_WRAP_ROW && f.lane < n)
            d = 32'h8000_0000 + (f.random_value & 32'hff) - f.model.row_total(
                f.g, f.t, f.lane, f.model.tile_count(f.t) - 1
            );
          else
            d = 32'h8000_0000 + (f.random_value & 32'hff) - f.model.col_total(
                f.g, f.t, f.pixel, n - 1
            );
          if (d == 0) d = 1;
          v = old + d;
        end
        default: begin
          if (f.bit_index < 0 || f.bit_index >= width) f.bit_index = rng.below(width);
          v = old ^ (32'h1 << f.bit_index);
        end
      endcase
      return v & m;
    endfunction

    // value the targeted register holds for pass pixel p, where the site has one
    function logic [31:0] value_at(mnt_fault f, int p);
      mnt_fault_model m;
      int pix, j, r, k;
      m   = f.model;
      j   = f.pass;
      r   = f.row;
      k   = f.lane;
      pix = f.t * m.tile_pix + p;
      case (f.site)
        SITE_CELL_ACT, SITE_CK_ACT: return m.act_at(j, r, pix);
        SITE_CELL_PROD: return m.wgt_at(f.g, j, r, k) * m.act_at(j, r, pix);
        SITE_CK_PROD: return m.filt_at(f.g, j, r) * m.act_at(j, r, pix);
        SITE_CELL_SUM: return 32'(m.partial_col(f.g, j, k, pix, r));
        SITE_CK_SUM: return 32'(m.partial_col(f.g, j, n, pix, r));
        SITE_CELL_WACT, SITE_CELL_WSH: return m.wgt_at(f.g, j, r, k);
        SITE_CK_WACT, SITE_CK_WSH: return m.filt_at(f.g, j, r);
        SITE_CELL_FIRST: return p == 0;
        SITE_ACC_SUM: return m.acc_after(f.g, j, k, pix);
        SITE_SYN_COL_SUM: return m.col_total(f.g, f.t, p, k);
        SITE_SYN_ROW_SUM: return m.row_total(f.g, f.t, k, p);
        SITE_SYN_ROW_SNAP: return m.row_total(f.g, f.t, k, m.tile_count(f.t) - 1);
        SITE_RCK_LANE, SITE_RCK_REF: return m.ref_after(f.g, f.t, j, k);
        SITE_WGT_STORE: return m.wgt_at(f.g, j, r, k);
        SITE_FILT_STORE, SITE_FILT_TREE, SITE_FILT_CHAIN: return m.filt_at(f.g, j, r);
        default: return 0;
      endcase
    endfunction

    // a value-searched target must differ from what the register holds a few cycles either side
    function bit distinct(mnt_fault f);
      logic [31:0] v;
      int last;
      v = value_at(f, f.pixel);
      last = f.model.tile_count(f.t) - 1;
      if (f.site inside {SITE_CELL_ACT, SITE_CK_ACT, SITE_CELL_PROD, SITE_CK_PROD, SITE_CELL_SUM,
                         SITE_CK_SUM} && v[15:0] == 0)
        return 0;

      // an idle accumulator lane keeps its last sum, which may be the target of an earlier pass
      if (f.site == SITE_ACC_SUM && f.pass > 0)
        if (v == f.model.acc_after(
                f.g, f.pass - 1, f.lane, f.t * f.model.tile_pix + f.pixel
            ) || v == f.model.acc_after(
                f.g, f.pass - 1, f.lane, f.t * f.model.tile_pix + last
            ))
          return 0;
      if (!(f.site inside {SITE_CELL_ACT, SITE_CK_ACT, SITE_CELL_PROD, SITE_CK_PROD, SITE_CELL_SUM,
                           SITE_CK_SUM, SITE_ACC_SUM, SITE_SYN_COL_SUM, SITE_SYN_ROW_SUM}))
        return 1;
      for (int p = f.pixel - 3; p <= f.pixel + 3; p++)
      if (p != f.pixel && p >= 0 && p <= last && value_at(f, p) == v) return 0;
      return 1;
    endfunction

    // window and expected value of a fault whose pass starts in cycle t0
    function void arm(mnt_fault f, longint t0, int pixels, int bank);
      int r, k, p, out;
      r = f.row;
      k = f.lane;
      p = f.pixel;
      out = n + 2;
      f.bank = bank;
      f.pixels = pixels;
      f.triggered = 1;
      f.has_expect = 1;
      f.hold = 0;
      f.expect_value = value_at(f, p);
      case (f.site)
        SITE_CELL_ACT, SITE_CELL_WACT: f.nominal = t0 + p + r + k + 1;
        SITE_CK_ACT, SITE_CK_WACT: f.nominal = t0 + p + r + n + 1;
        SITE_CELL_PROD: f.nominal = t0 + p + r + k + 2;
        SITE_CK_PROD: f.nominal = t0 + p + r + n + 2;
        SITE_CELL_SUM: f.nominal = t0 + p + r + k + 3;
        SITE_CK_SUM: f.nominal = t0 + p + r + n + 3;
        SITE_CELL_WSH:
        if (f.kind == FK_DROP) begin
          // armed at the pass before, watches for the write of the row
          f.nominal = t0 + n + 1;
          f.has_expect = 0;
        end else f.nominal = t0 + r + k;
        SITE_CK_WSH: f.nominal = t0 + r + n;
        SITE_CELL_FIRST: f.nominal = t0 + r + k + 1;
        SITE_CK_TAG_SH: begin
          f.nominal = t0 + r + n;
          f.has_expect = 0;
        end
        SITE_CK_TAG_ACT: begin
          f.nominal = t0 + p + r + n + 1;
          f.has_expect = 0;
        end
        SITE_SIDE_VALID, SITE_SIDE_FIRST, SITE_SIDE_TILE_FIRST, SITE_SIDE_TILE_LAST,
            SITE_SIDE_BANK, SITE_SIDE_PIXEL, SITE_SIDE_TAG: begin
          f.nominal = t0 + p + r;
          f.has_expect = 0;
        end
        SITE_ACC_SUM, SITE_SYN_COL_SUM, SITE_SYN_ROW_SUM: f.nominal = t0 + p + out + k;
        SITE_SYN_ROW_SNAP: f.nominal = t0 + pixels - 1 + out + k;
        SITE_SYN_COL_SYN, SITE_SYN_COL_PIX: begin
          f.nominal = t0 + 2 * n + 14;
          f.has_expect = 0;
          f.hold = 1;
        end
        SITE_SYN_ROW_SYN: begin
          // the group register holds each group's syndromes for one cycle, so the upset is kept
          // on it through the read
          f.nominal = t0 + pixels - 1 + out + k;
          f.has_expect = 0;
          f.hold = 1;
        end
        SITE_RCK_LANE, SITE_RCK_REF: f.nominal = t0 + pixels - 1;
        default: ;
      endcase
      window(f);
    endfunction

    // exact-timing sites search two cycles either side, the others a range after
    function void window(mnt_fault f);
      case (f.site)
        SITE_ACC_SUM, SITE_SYN_COL_SUM, SITE_SYN_ROW_SUM: begin
          f.lo = f.nominal;
          f.hi = f.nominal + prm::ACC_RMW_MAX + 16;
        end
        SITE_SYN_ROW_SNAP: begin
          f.lo = f.nominal;
          f.hi = f.nominal + prm::ACC_RMW_MAX + 40;
        end
        SITE_SYN_COL_SYN, SITE_SYN_COL_PIX: begin
          f.lo = f.nominal;
          f.hi = f.nominal + f.pixels / 2;
        end
        SITE_SYN_ROW_SYN: begin
          f.lo = f.nominal;
          f.hi = f.nominal + prm::ACC_RMW_MAX + 60;
        end
        SITE_RCK_LANE, SITE_RCK_REF: begin
          f.lo = f.nominal;
          f.hi = f.nominal + 6 * n + 260;
        end
        SITE_WGT_STORE, SITE_FILT_STORE: begin
          f.lo = f.nominal;
          f.hi = f.nominal;
        end
        SITE_FILT_TREE, SITE_FILT_CHAIN: begin
          f.lo = f.nominal;
          f.hi = f.nominal + 40;
        end
        SITE_CELL_WACT, SITE_CELL_WSH, SITE_CK_WACT, SITE_CK_WSH:
        if (f.kind != FK_DROP) begin
          f.lo = f.nominal;
          f.hi = f.nominal;
        end else begin
          f.lo = f.nominal;
          f.hi = f.nominal + 4000;
        end
        default:
        if (f.has_expect) begin
          f.lo = f.nominal - 2;
          f.hi = f.nominal + 2;
        end else if (f.kind == FK_DROP) begin
          f.lo = f.nominal;
          f.hi = f.nominal + 4000;
        end else begin
          f.lo = f.nominal;
          f.hi = f.nominal;
        end
      endcase
      if (trace) mnt_report::note($sformatf("armed %s for cycles %0d..%0d", f.str(), f.lo, f.hi));
    endfunction

    function logic [31:0] target_row(mnt_fault f);
      case (f.site)
        SITE_SIDE_VALID, SITE_SIDE_FIRST, SITE_SIDE_TILE_FIRST, SITE_SIDE_TILE_LAST,
            SITE_SIDE_BANK, SITE_SIDE_PIXEL, SITE_SIDE_TAG:
        return f.row;
        SITE_SYN_COL_SUM, SITE_SYN_COL_SYN, SITE_SYN_COL_PIX, SITE_SYN_ROW_SUM, SITE_SYN_ROW_SNAP,
            SITE_SYN_ROW_SYN:
        return f.copy;
        SITE_WGT_STORE: return f.row % 2;
        SITE_RCK_LANE, SITE_RCK_REF, SITE_ACC_SUM: return 0;
        default: return f.row;
      endcase
    endfunction

    function int target_addr(mnt_fault f);
      int s;
      s = (f.model.first_slot(f.g) + f.pass) % prm::SLOTS;
      if (f.site == SITE_WGT_STORE) return s * (n / 2) + f.row / 2;
      if (f.site == SITE_FILT_STORE) return s * n + f.row;
      return 0;
    endfunction

    function int target_col(mnt_fault f);
      if (f.site == SITE_FILT_STORE) return f.copy;
      return f.lane;
    endfunction

    // the sideband stage must hold the named pixel of a valid pass
    task side_ready(mnt_fault f, output bit ok);
      logic [31:0] pixel, valid;
      read(SITE_SIDE_PIXEL, f.row, 0, pixel);
      read(SITE_SIDE_VALID, f.row, 0, valid);
      ok = pixel == f.pixel && valid == 1;
    endtask

    // one cycle of a fault's window, returns 1 when the fault is finished
    task step(mnt_fault f, output bit finished);
      logic [31:0] old, v, back;
      int width;
      bit ok;
      finished = 0;
      if (f.kind == FK_DROP) begin
        drop_step(f, finished);
        return;
      end
      touch(f.site, target_row(f), target_col(f), target_addr(f), 0, 0, old, width);

      // an accumulator holds the errors that earlier passes put into it
      if (f.site == SITE_ACC_SUM && f.has_expect)
        f.expect_value = value_at(f, f.pixel) + f.model.net_delta(f.tile(), f.attempt, f.lane,
                                                                  f.pixel);
      if (f.hold && f.deposits > 0) begin
        if (old == f.last_value) return;
        v = old ^ f.mask;
      end else begin
        if (f.has_expect && (old & width_mask(width)) != (f.expect_value & width_mask(width)))
          return;
        if (f.site >= SITE_SIDE_VALID && f.site <= SITE_SIDE_TAG) begin
          side_ready(f, ok);
          if (!ok) return;
        end
        v = corrupt(f, old, width);
        if (f.deposits == 0) begin
          f.old_value = old;
          f.width = width;
          f.at = cycle;
          f.mask = old ^ v;
        end
      end
      touch(f.site, target_row(f), target_col(f), target_addr(f), 1, v, back, width);
      read(f.site, target_row(f), target_col(f), back, target_addr(f));
      if ((back & width_mask(width)) != (v & width_mask(width)) || v == old) begin
        f.why = $sformatf("deposit of %h did not hold, read back %h", v, back);
        finished = !f.hold;
        return;
      end
      f.deposits++;
      f.last_value = v;
      if (f.deposits == 1) begin
        f.new_value = v;
        f.done = 1;
        effect(f);
        if (watch_cycles > 0) watched.push_back(f);
      end
      finished = !f.hold;
    endtask

    // the row write for the pass is undone in every cell of the row and the checksum cell
    task drop_step(mnt_fault f, output bit finished);
      logic [31:0] tag, v, unused;
      int width;
      finished = 0;
      read(SITE_CK_TAG_SH, f.row, 0, tag);
      if (f.deposits == 0) begin
        if (cycle == f.lo) begin
          f.old_tag = tag;
          f.old_row = new[n];
          for (int k = 0; k < n; k++) read(SITE_CELL_WSH, f.row, k, f.old_row[k]);
          read(SITE_CK_WSH, f.row, 0, f.old_filt);
          return;
        end
        if (tag == f.old_tag) return;
        f.old_value = f.old_tag;
        f.new_value = tag;
        f.width = 2;
        f.at = cycle;
        f.done = 1;
        effect(f);
      end
      for (int k = 0; k < n; k++) begin
        read(SITE_CELL_WSH, f.row, k, v);
        if (v != f.old_row[k]) touch(SITE_CELL_WSH, f.row, k, 0, 1, f.old_row[k], unused, width);
      end
      read(SITE_CK_WSH, f.row, 0, v);
      if (v != f.old_filt) touch(SITE_CK_WSH, f.row, 0, 0, 1, f.old_filt, unused, width);
      if (tag != f.old_tag) touch(SITE_CK_TAG_SH, f.row, 0, 0, 1, f.old_tag, unused, width);
      f.deposits++;

      // every data cell of the row has swapped by now and must have kept the old weight
      if (cycle >= f.hi) begin
        for (int k = 0; k < n; k++) begin
          read(SITE_CELL_WACT, f.row, k, v);
          if (v != f.old_row[k] && f.why == "")
            f.why = $sformatf("cell (%0d, %0d) swapped in %h", f.row, k, v);
        end
        finished = 1;
      end
    endtask

    // what the deposit does to the tile, as the specification's checks see it
    function void effect(mnt_fault f);
      mnt_fault_model  m;
      mnt_fault_effect e;
      int pix, d, base;
      longint value;
      m   = f.model;
      pix = f.t * m.tile_pix + f.pixel;
      case (f.site)
        SITE_CELL_ACT, SITE_CK_ACT: begin
          e = m.effect(f.tile(), f.attempt);
          e.bits |= CHK_EXIT;
        end
        SITE_SIDE_VALID, SITE_SIDE_FIRST: begin
          // the exit sums take their pixels and passes from the same flags
          e = m.effect(f.tile(), f.attempt);
          e.bits |= CHK_SIDEBAND;
          e.optional |= CHK_EXIT;
        end
        SITE_CELL_FIRST, SITE_CK_TAG_SH, SITE_CK_TAG_ACT,
            SITE_SIDE_TILE_FIRST, SITE_SIDE_TILE_LAST, SITE_SIDE_BANK, SITE_SIDE_PIXEL,
            SITE_SIDE_TAG: begin
          e = m.effect(f.tile(), f.attempt);
          e.bits |= CHK_SIDEBAND;
        end
        SITE_CELL_WSH:
        if (f.kind == FK_DROP) begin
          e = m.effect(f.tile(), f.attempt);
          e.bits |= CHK_SIDEBAND;
        end else column_effect(f, 3, 0, f.pixels - 1, m.sx(8, f.new_value));
        SITE_CELL_PROD: column_effect(f, 1, f.pixel, f.pixel, m.sx(16, f.new_value));
        SITE_CK_PROD: column_effect(f, 1, f.pixel, f.pixel, m.sx(ck_prod_w, f.new_value));
        SITE_CELL_SUM: column_effect(f, 2, f.pixel, f.pixel, m.sx(sum_w[f.row], f.new_value));
        SITE_CK_SUM: column_effect(f, 2, f.pixel, f.pixel, m.sx(ck_sum_w[f.row], f.new_value));
        SITE_CELL_WACT: column_effect(f, 3, f.pixel, f.pixels - 1, m.sx(8, f.new_value));
        SITE_CK_WACT: column_effect(f, 3, f.pixel, f.pixels - 1, m.sx(f.width, f.new_value));
        SITE_CK_WSH: column_effect(f, 3, 0, f.pixels - 1, m.sx(f.width, f.new_value));
        SITE_ACC_SUM: begin
          e = m.effect(f.tile(), f.attempt);
          d = int'(f.new_value - f.old_value);
          if (f.lane < n) e.data(f.lane, f.pixel, d);
          else e.checksum(f.pixel, d);
        end
        SITE_SYN_COL_SUM, SITE_SYN_COL_SYN, SITE_SYN_COL_PIX, SITE_SYN_ROW_SUM, SITE_SYN_ROW_SNAP,
            SITE_SYN_ROW_SYN: begin
          e = m.effect(f.tile(), f.attempt);
          e.bits |= CHK_COPIES;
        end
        SITE_RCK_LANE, SITE_RCK_REF: begin
          e = m.effect(f.tile(), f.attempt);
          e.reference(f.lane, int'(f.new_value - f.old_value));
        end
        SITE_WGT_STORE, SITE_FILT_STORE: begin
          if (m.sticky.exists(f.g)) m.sticky[f.g] |= CHK_WEIGHTS;
          else m.sticky[f.g] = CHK_WEIGHTS;
        end
        default: ;
      endcase
      if (trace) mnt_report::note({"injected ", f.str()});
    endfunction

    // a replaced product, partial sum or weight of one column, over a range of pixels
    function void column_effect(mnt_fault f, int mode, int first, int last, longint value);
      mnt_fault_model  m;
      mnt_fault_effect e;
      int k, pix;
      longint good, bad;
      m = f.model;
      e = m.effect(f.tile(), f.attempt);
      k = (f.site >= SITE_CK_ACT && f.site <= SITE_CK_TAG_ACT) ? n : f.lane;
      for (int p = first; p <= last; p++) begin
        pix  = f.t * m.tile_pix + p;
        good = m.chain(f.g, f.pass, k, pix);
        bad  = m.chain(f.g, f.pass, k, pix, mode, f.row, value);
        if (k < n) e.data(k, p, int'(bad - good));
        else e.checksum(p, int'(bad - good));
      end
    endfunction

    // pass starts, jobs, loads and verdicts, sampled in the middle of the cycle
    function void sample_jobs();
      int b, g, pix;
      if (vif.layer_start === 1'b1) cur = sb.cur;
      if (vif.job_valid === 1'b1 && vif.job_ready === 1'b1 && cur != null) begin
        b = vif.job_bank;
        g = vif.job_kgroup;
        pix = vif.job_oy * cur.cfg.w_out + vif.job_ox;
        bank_layer[b] = cur;
        bank_tile[b] = g * cur.model.tiles + pix / cur.model.tile_pix;
        bank_retry[b] = vif.job_retry;
        bank_busy[b] = 1;
        if (vif.job_retry) retry_jobs++;
        jobs_seen.push_back(bank_tile[b] | (vif.job_retry << 30));
        jobs_at.push_back(cycle);
      end
      if (vif.wload_valid === 1'b1 && vif.wload_ready === 1'b1) load_q.push_back(vif.wload_kgroup);
    endfunction

    // a drain re-check failure must be one the injections predicted, at the same pixel
    function void sample_drain();
      mnt_fault_model m;
      int pixel, tile;
      if (tb.dut.out_cmd_drain_fault !== 1'b1 || cur == null) return;
      pixel = int'(tb.dut.out_cmd_drain_fault_pixel);
      if (!$cast(m, cur.model)) return;
      if (m.drain_port_off) return;
      if (m.drain_tile.size() == 0 && m.drain_any.size() != 0) begin
        m.drain_fault(m.drain_any.pop_front(), pixel);
        return;
      end
      if (m.drain_tile.size() == 0) begin
        cur.fail($sformatf("drain re-check failed at pixel %0d, no injection predicts it", pixel));
        return;
      end
      tile = m.drain_tile.pop_front();
      if (m.drain_pixel[0] != pixel)
        cur.fail($sformatf(
                 "drain re-check of tile %0d failed at pixel %0d, predicted %0d",
                 tile,
                 pixel,
                 m.drain_pixel[0]
                 ));
      m.drain_fault(tile, m.drain_pixel.pop_front());
    endfunction

    task sample_verdict();
      mnt_fault_model m;
      bit [2:0] kinds[$];
      int b;
      if (vif.vrd_valid !== 1'b1 || vif.vrd_ready !== 1'b1) return;
      b = vif.vrd_bank;
      if (!bank_busy[b] || bank_layer[b] == null) return;
      bank_busy[b] = 0;
      if ($cast(m, bank_layer[b].model)) begin
        kinds.delete();
        if (m.observed.exists(bank_tile[b])) kinds = m.observed[bank_tile[b]];
        kinds.push_back(vif.vrd_kind);
        m.observed[bank_tile[b]] = kinds;
      end
      for (int i = running.size() - 1; i >= 0; i--)
        if (running[i].hold && running[i].layer == bank_layer[b] &&
          running[i].tile() == bank_tile[b] && running[i].attempt == bank_retry[b])
          running.delete(i);
      if (quiet && quiet_bank == b) begin
        tb.inject.array_checks(1);
        quiet = 0;
      end
    endtask

    function bit fits(mnt_fault f, mnt_layer l, int tile, int attempt, int pass);
      int trigger;
      trigger = f.pass;
      if (f.site == SITE_CELL_WSH && f.kind == FK_DROP) trigger = f.pass - 1;
      return f.layer == l && f.tile() == tile && f.attempt == attempt && trigger == pass &&
          (f.site < SITE_WGT_STORE || f.site == SITE_SYN_COL_PIX);
    endfunction

    task sample_pass();
      int b, pixels;
      bit first;
      if (tb.dut.act_wgt_pass_start !== 1'b1) return;
      b = int'(tb.dut.act_arr_bank);
      first = tb.dut.act_arr_tile_first === 1'b1;
      if (!bank_busy[b] || bank_layer[b] == null) return;
      if (first) bank_pass[b] = 0;
      else bank_pass[b]++;
      pixels = bank_layer[b].model.tile_count(bank_tile[b] % bank_layer[b].model.tiles);
      foreach (running[i])
        if (running[i].kind == FK_DROP && running[i].layer == bank_layer[b] &&
          running[i].tile() == bank_tile[b] && running[i].attempt == bank_retry[b] &&
          running[i].pass == bank_pass[b])
          running[i].hi = cycle + running[i].row + n;
      for (int i = pending.size() - 1; i >= 0; i--)
        if (fits(pending[i], bank_layer[b], bank_tile[b], bank_retry[b], bank_pass[b])) begin
          arm(pending[i], cycle, pixels, b);
          if (pending[i].kind == FK_DROP || pending[i].site == SITE_CELL_FIRST ||
              (pending[i].site >= SITE_SIDE_VALID && pending[i].site <= SITE_SIDE_TAG)) begin
            tb.inject.array_checks(0);
            quiet = 1;
            quiet_bank = b;
          end
          running.push_back(pending[i]);
          pending.delete(i);
        end
    endtask

    // store upsets after the k-group's load, builder glitches as its beats arrive
    task sample_loads();
      int g, off, row_index, gj;
      bit [31:0] addr;
      mnt_fault_model m;
      if (tb.dut.wgt_cmd_load_done === 1'b1 && load_q.size() > 0) begin
        g = load_q.pop_front();
        loads_done.push_back(g);
        loads_at.push_back(cycle);
        for (int i = pending.size() - 1; i >= 0; i--)
        if (pending[i].layer == cur && pending[i].g == g &&
            (pending[i].site == SITE_WGT_STORE || pending[i].site == SITE_FILT_STORE)) begin
          m = pending[i].model;
          pending[i].triggered = 1;
          pending[i].nominal = cycle;
          pending[i].has_expect = 1;
          pending[i].expect_value = value_at(pending[i], 0);
          window(pending[i]);
          running.push_back(pending[i]);
          pending.delete(i);
        end
      end
      while (wgt_beats.size() > 0) begin
        addr = wgt_beats.pop_front();
        if (cur == null) continue;
        off = addr - cur.cfg.wgt_base;
        row_index = off / n;
        gj = row_index / n;
        for (int i = pending.size() - 1; i >= 0; i--)
        if (pending[i].layer == cur && (pending[i].site == SITE_FILT_TREE ||
                                        pending[i].site == SITE_FILT_CHAIN)) begin
          m = pending[i].model;
          if (gj != pending[i].g * m.passes + pending[i].pass || row_index % n != pending[i].row)
            continue;
          pending[i].triggered = 1;
          pending[i].nominal = cycle;
          pending[i].has_expect = 1;
          pending[i].expect_value = value_at(pending[i], 0);
          window(pending[i]);
          running.push_back(pending[i]);
          pending.delete(i);
        end
      end
    endtask

    task run();
      bit finished;
      widths();
      forever begin
        @(negedge sys.clk);
        cycle++;
        if (sys.rst_n !== 1'b1) begin
          clear();
          continue;
        end
        sample_jobs();
        sample_pass();
        sample_loads();
        for (int i = 0; i < running.size(); i++) begin
          if (cycle < running[i].lo) continue;
          step(running[i], finished);
          if (!finished && cycle >= running[i].hi) begin
            finished = 1;
            if (!running[i].done && running[i].why == "")
              running[i].why = $sformatf(
                  "no cycle in %0d..%0d held the expected value %h",
                  running[i].lo,
                  running[i].hi,
                  running[i].expect_value
              );
          end
          if (finished) begin
            if (running[i].done && running[i].has_expect)
              counts[running[i].site].offsets[int'(running[i].at-running[i].nominal)]++;
            running.delete(i);
            i--;
          end
        end
        sample_verdict();
        sample_drain();
        watch();
      end
    endtask

    // the target of recent deposits, cycle by cycle, for diagnosis
    task watch();
      logic [31:0] v;
      for (int i = watched.size() - 1; i >= 0; i--) begin
        read(watched[i].site, target_row(watched[i]), target_col(watched[i]), v, target_addr(
             watched[i]));
        mnt_report::note(
            $sformatf("watch %0d: %s = %h", cycle - watched[i].at, site_name(watched[i].site), v));
        if (cycle - watched[i].at >= watch_cycles) watched.delete(i);
      end
    endtask
  endclass

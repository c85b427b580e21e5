  // output-check sites and the bit of a CHECKER syndrome that names a failed output check
  localparam int OSITE_PARAM = 0;
  localparam int OSITE_LANE = 1;
  localparam int OSITE_RAW = 2;
  localparam int OSITE_META = 3;
  localparam int OSITE_BUF = 4;
  localparam int OSITE_WREG = 5;
  localparam int OSITE_FORCE = 6;
  localparam int OSITES = 7;
  localparam int OUT_SYNDROME_BIT = 6;

  function automatic string out_site_name(int site, int field);
    case (site)
      OSITE_PARAM: return field == 0 ? "bias" : field == 1 ? "multiplier" : "shift";
      OSITE_LANE:
      return field > 10 ? $sformatf("lane check stage %0d", field - 10) :
          $sformatf("lane stage %0d", field);
      OSITE_RAW: return "RAW word";
      OSITE_META:
      case (field)
        0: return "beat strobe";
        1: return "beat last";
        2: return "beat half";
        default: return "beat tile last";
      endcase
      OSITE_BUF:
      case (field)
        0: return "buffer data";
        1: return "buffer strobe";
        2: return "buffer last";
        default: return "buffer code";
      endcase
      OSITE_WREG:
      return {field / 2 == 0 ? "W data" : "W strobe", field % 2 ? ", presented" : ", taken in"};
      OSITE_FORCE: return field == 0 ? "adder" : field == 1 ? "multiplier" : "shifter";
      default: return "?";
    endcase
  endfunction

  // Drains, bank reads, parameter loads and write beats of the running layer, per tile and
  // attempt, sampled in the middle of every cycle. The event sampled follows each sample, so a
  // test that waits on it acts on this cycle's state.
  class mnt_out_watch extends mnt_axi_observer;
    virtual mnt_probe_if vif;
    mnt_scoreboard sb;
    int n;
    longint cycle;
    mnt_layer cur;
    event sampled;
    bit trace;

    // drains per tile, the tile and attempt of each bank's latest drain
    int drains[int];
    int bank_tile[2];
    int bank_attempt[2];
    bit bank_open[2];
    int drain_tile_q[$];
    int drain_group_q[$];
    int drain_attempt_q[$];
    longint drain_at_q[$];

    // first cycle of the clean abort in the layer, or -1
    longint abort_at;

    // the tile whose pixels were last read from a bank and the highest pixel read in its attempt
    int read_tile;
    int read_attempt;
    int read_pixel;

    // highest pixel of each tile's current attempt seen on the bus with a strobe
    int bus_pixel[int];

    // beats of the output seen on the bus
    int w_tile[$];
    int w_attempt[$];
    int w_pixel[$];
    bit w_zero[$];
    tb_time w_time[$];

    // parameter beats per k-group
    int param_beats[int];

    function new(virtual mnt_probe_if vif, mnt_scoreboard sb, int n);
      this.vif = vif;
      this.sb  = sb;
      this.n   = n;
    endfunction

    function void clear();
      drains.delete();
      bank_open = '{0, 0};
      drain_tile_q.delete();
      drain_group_q.delete();
      drain_attempt_q.delete();
      drain_at_q.delete();
      abort_at = -1;
      read_tile = -1;
      read_attempt = -1;
      read_pixel = -1;
      bus_pixel.delete();
      w_tile.delete();
      w_attempt.delete();
      w_pixel.delete();
      w_zero.delete();
      w_time.delete();
      param_beats.delete();
    endfunction

    function int attempt_of(int tile);
      return drains.exists(tile) ? drains[tile] - 1 : -1;
    endfunction

    function void on_r(mnt_axi_beat beat);
      int g;
      if (cur == null || beat.burst.owner != cur || beat.id != prm::CLIENT_PARAM) return;
      g = (beat.addr - cur.cfg.param_base) / (9 * n);
      if (param_beats.exists(g)) param_beats[g]++;
      else param_beats[g] = 1;
    endfunction

    function void on_w(mnt_axi_beat beat);
      int tile, p;
      if (cur == null || !cur.valid || !cur.model.beat_tile.exists(beat.addr)) return;
      tile = cur.model.beat_tile[beat.addr];
      p = cur.model.beat_pix[beat.addr] % cur.model.npix - (tile % cur.model.tiles) *
          cur.model.tile_pix;
      w_tile.push_back(tile);
      w_attempt.push_back(attempt_of(tile));
      w_pixel.push_back(p);
      w_zero.push_back(beat.strb == 0);
      w_time.push_back(beat.t);
      if (beat.strb != 0 && (!bus_pixel.exists(tile) || bus_pixel[tile] < p)) bus_pixel[tile] = p;
    endfunction

    function void on_reset();
      cur = null;
      clear();
    endfunction

    function void sample();
      int tile, b, pixel;
      if (vif.layer_start === 1'b1) begin
        cur = sb.cur;
        clear();
      end
      if (cur == null || !cur.valid) return;
      if (tb.dut.cmd_out_drain_valid === 1'b1 && tb.dut.out_cmd_drain_ready === 1'b1) begin
        b = int'(tb.dut.cmd_out_drain_bank);
        tile = int'(tb.dut.cmd_out_drain_kgroup) * cur.model.tiles +
            (int'(tb.dut.cmd_out_drain_oy) * cur.cfg.w_out + int'(tb.dut.cmd_out_drain_ox)) /
            cur.model.tile_pix;
        drains[tile] = drains.exists(tile) ? drains[tile] + 1 : 1;
        bank_tile[b] = tile;
        bank_attempt[b] = drains[tile] - 1;
        bank_open[b] = 1;
        bus_pixel.delete(tile);
        drain_tile_q.push_back(tile);
        drain_group_q.push_back(int'(tb.dut.cmd_out_drain_kgroup));
        drain_attempt_q.push_back(drains[tile] - 1);
        drain_at_q.push_back(cycle);
        if (trace)
          mnt_report::note($sformatf("drain tile %0d attempt %0d bank %0d", tile, drains[tile] - 1,
                                     b));
      end
      if (vif.cmd_abort === 1'b1 && abort_at < 0) begin
        abort_at = cycle;
        if (trace) mnt_report::note("clean abort");
      end
      if (tb.dut.out_acc_rd_en === 1'b1) begin
        b = int'(tb.dut.out_acc_rd_bank);
        pixel = int'(tb.dut.out_acc_rd_pixel);
        if (bank_open[b]) begin
          if (bank_tile[b] != read_tile || bank_attempt[b] != read_attempt) read_pixel = -1;
          read_tile = bank_tile[b];
          read_attempt = bank_attempt[b];
          if (pixel > read_pixel) read_pixel = pixel;
        end
      end
    endfunction

    task run();
      forever begin
        @(negedge vif.clk);
        cycle++;
        if (vif.rst_n !== 1'b1) clear();
        else sample();
        ->sampled;
      end
    endtask
  endclass

    mnt_verdict_latency verdict_latency;

    task watch_verdicts();
      verdict_latency = new(probe, n);
      fork
        verdict_latency.run();
      join_none
    endtask

    function void report_verdicts();
      verdict_latency.report();
    endfunction

    // memory at a fixed latency of 100 cycles for read data and write responses, always ready
    function void fixed_memory();
      axi.timing = new();
      axi.timing.rlat_min = 100;
      axi.timing.rlat_max = 100;
      axi.timing.blat_min = 100;
      axi.timing.blat_max = 100;
    endfunction

    // MAC utilization over the span from the descriptor AR to the last write response
    task utilization(string name, int c, int k, int r, int s, int pad, int h, int w, int target);
      mnt_layer l;
      mnt_layer_timeline line;
      bit [31:0] layer_cycles;
      longint macs, cycles;
      real util, util_reg;
      string goal;
      fixed_memory();
      mnt_report::note({"memory: ", axi.timing.str()});
      set_irq_enable(4'h3);
      l = make(c, k, r, s, pad, h, w);
      mnt_report::note(l.cfg.str());
      line = new(probe, axi_vif, n, l.cfg.desc_addr, l.cfg.passes());
      line.trace = axi.trace;
      fork
        line.run();
      join_none
      push(l);
      finish_layer(l, CODE_OK);
      line.stop = 1;
      if (hung) return;
      rd(REG_LAYER_CYCLES, layer_cycles);
      if (line.t_desc < 0 || line.t_last_b <= line.t_desc) begin
        mnt_report::error($sformatf("%s: descriptor read or last write response not seen", name));
        return;
      end

      cycles = line.span();
      macs = longint'(l.cfg.h_out) * l.cfg.w_out * l.cfg.k * l.cfg.c * l.cfg.r() * l.cfg.r();
      util = 100.0 * macs / (real'(n) * n * cycles);
      util_reg = 100.0 * macs / (real'(n) * n * layer_cycles);
      if (n == 32) goal = $sformatf("target %0d %%", target);
      else goal = $sformatf("target %0d %% applies at N = 32, not checked", target);
      mnt_report::note($sformatf(
                       "utilization %s: %0.1f %% (%s), %0d cycles, LAYER_CYCLES %0d (%0.1f %%)",
                       name,
                       util,
                       goal,
                       cycles,
                       layer_cycles,
                       util_reg
                       ));
      line.report(name);
      if (n == 32)
        mnt_report::check(macs * 100 >= longint'(target) * n * n * cycles, $sformatf(
                          "%s: utilization %0.1f %% below the target of %0d %%", name, util, target));
      end_checks();
    endtask

    // the N = 8 build halves H and W to stay within its scratchpad
    task test_util(string name);
      int side;
      side = n >= 32 ? 56 : 28;
      case (name)
        "util_3x3s1": utilization(name, 2 * n, 2 * n, 3, 1, 1, side, side, 90);
        "util_3x3s2": utilization(name, 2 * n, 2 * n, 3, 2, 1, side, side, 80);
        default: utilization(name, 8 * n, 8 * n, 1, 1, 0, side / 2, side / 2, 80);
      endcase
    endtask

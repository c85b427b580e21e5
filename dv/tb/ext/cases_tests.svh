    // a RAW layer holding the case's tensors, with random bytes in every unused input channel,
    // weight row and weight lane
    function mnt_layer case_layer(mnt_case cs);
      mnt_layer_cfg cfg;
      mnt_layer l;
      mnt_model m;
      cfg = new_cfg();
      cfg.ksize = (cs.r - 1) / 2;
      cfg.stride2 = cs.stride == 2;
      cfg.pad_top = cs.pad_top;
      cfg.pad_left = cs.pad_left;
      cfg.c = cs.c;
      cfg.k = cs.k;
      cfg.h_in = cs.h_in;
      cfg.w_in = cs.w_in;
      cfg.h_out = cs.h_out;
      cfg.w_out = cs.w_out;
      cfg.raw = 1;
      cfg.relu = 0;
      cfg.noise = rng.percent(50);
      place(cfg);
      l = new(cfg);
      l.name = {l.name, " (", cs.name, ")"};
      cfg.pack(l.desc, rng);
      l.valid = desc_valid(l.desc, n, sp_words);
      for (int i = 0; i < DESC_WORDS; i++) mem.wr32(cfg.desc_addr + 4 * i, l.desc[i]);
      m = new(cfg);
      for (int ch = 0; ch < m.cg * n; ch++)
      for (int y = 0; y < cs.h_in; y++)
      for (int x = 0; x < cs.w_in; x++)
      mem.wr8(m.in_addr(ch, y, x), ch < cs.c ? cs.in_at(ch, y, x) : rng.byte8());
      for (int ky = 0; ky < cs.r; ky++)
      for (int kx = 0; kx < cs.r; kx++)
      for (int ch = 0; ch < m.cg * n; ch++)
      for (int oc = 0; oc < m.kg * n; oc++)
      mem.wr8(m.wgt_addr(ky, kx, ch, oc), ch < cs.c && oc < cs.k ?
              cs.wgt_at(ky, kx, ch, oc) : rng.byte8());
      l.model = m;
      m.build(mem);
      sb.register(l);
      return l;
    endfunction

    // the testbench's own accumulators against the file
    function void case_model_check(mnt_layer l, mnt_case cs);
      int wrong, npix;
      string first;
      wrong = 0;
      npix  = cs.h_out * cs.w_out;
      for (int oc = 0; oc < cs.k; oc++)
      for (int p = 0; p < npix; p++)
      if (l.model.acc[oc*npix+p] != cs.acc[oc*npix+p]) begin
        if (wrong == 0)
          first = $sformatf(
              "k %0d (oy %0d, ox %0d): model %0d, file %0d",
              oc,
              p / cs.w_out,
              p % cs.w_out,
              l.model.acc[oc*npix+p],
              cs.acc[oc*npix+p]
          );
        wrong++;
      end
      mnt_report::check(wrong == 0, $sformatf(
                        "%s: the reference model differs from the file in %0d accumulators, first %s",
                        l.name,
                        wrong,
                        first
                        ));
    endfunction

    // every INT32 word in memory against the file, whatever the model says
    function void case_output_check(mnt_layer l, mnt_case cs);
      int wrong, missing;
      bit [31:0] a;
      bit [31:0] seen;
      string first;
      wrong   = 0;
      missing = 0;
      for (int oc = 0; oc < cs.k; oc++)
      for (int oy = 0; oy < cs.h_out; oy++)
      for (int ox = 0; ox < cs.w_out; ox++) begin
        a = l.model.out_addr(oc, oy, ox);
        if (!mem.bytes.exists(a) || !mem.bytes.exists(a + 1) || !mem.bytes.exists(a + 2) ||
            !mem.bytes.exists(a + 3)) begin
          missing++;
          continue;
        end
        seen = mem.rd32(a);
        if (seen != cs.acc_at(oc, oy, ox)) begin
          if (wrong == 0)
            first = $sformatf(
                "k %0d (oy %0d, ox %0d) at %h: %0d, expected %0d",
                oc,
                oy,
                ox,
                a,
                $signed(seen),
                cs.acc_at(oc, oy, ox)
            );
          wrong++;
        end
      end
      mnt_report::check(missing == 0 && wrong == 0, $sformatf(
                        "%s: %0d of %0d INT32 outputs unwritten, %0d differ from the file%s",
                        l.name,
                        missing,
                        cs.k * cs.h_out * cs.w_out,
                        wrong,
                        wrong == 0 ? "" : {", first ", first}
                        ));
    endfunction

    // the queued case layers in order, each checked against its file
    task finish_cases(ref mnt_layer batch[$], ref mnt_case batch_cases[$], ref int ran);
      foreach (batch[j]) begin
        if (hung) begin
          batch[j].fail("not run, the layer before it hung");
          continue;
        end
        finish_layer(batch[j], CODE_OK);
        case_output_check(batch[j], batch_cases[j]);
        ran++;
      end
      recover();
      batch.delete();
      batch_cases.delete();
    endtask

    // layers of the case files in RAW mode, up to four queued at once
    task test_cases();
      string list_path;
      string files[$];
      string err;
      string reason;
      mnt_case cs;
      mnt_case batch_cases[$];
      mnt_layer batch[$];
      mnt_layer l;
      int ran, skipped;
      if (!$value$plusargs("CASES=%s", list_path)) list_path = "dv/tests/cases/list.txt";
      mnt_case::read_list(list_path, files);
      axi.timing.busy(rng);
      mnt_report::note({"memory: ", axi.timing.str()});
      set_irq_enable(4'h3);
      ran = 0;
      skipped = 0;
      foreach (files[i]) begin
        cs  = new(files[i]);
        err = cs.read();
        if (err != "") begin
          mnt_report::error($sformatf("case file %s: %s", files[i], err));
          continue;
        end
        reason = cs.limit(n, sp_words);
        if (reason != "") begin
          mnt_report::note($sformatf("skipped, illegal at N = %0d (%s): %s", n, reason, cs.str()));
          skipped++;
          continue;
        end
        l = case_layer(cs);
        mnt_report::check(l.valid, {"the testbench's validation accepts ", cs.str()});
        mnt_report::note({cs.str(), ", ", l.cfg.str()});
        case_model_check(l, cs);
        push(l);
        batch.push_back(l);
        batch_cases.push_back(cs);
        if (batch.size() == 4) finish_cases(batch, batch_cases, ran);
      end
      finish_cases(batch, batch_cases, ran);
      mnt_report::note($sformatf("cases: %0d run, %0d skipped as illegal at N = %0d", ran, skipped, n
                       ));
      mnt_report::check(ran > 0, $sformatf("no case of %s ran", list_path));
      end_checks();
    endtask

    // random legal layers across the descriptor space, queued together in rounds with new
    // memory timing for each round
    task test_random_wide();
      mnt_wide_draw draw;
      mnt_layer_cfg cfg;
      mnt_layer layers[$];
      int count;
      set_irq_enable(4'h3);
      draw  = new(n, sp_words);
      count = n == 8 ? 12 : 6;
      for (int round = 0; round < 2; round++) begin
        axi.timing = new();
        if (rng.percent(80)) axi.timing.busy(rng);
        mnt_report::note({"memory: ", axi.timing.str()});
        layers.delete();
        for (int i = 0; i < count; i++) begin
          cfg = new_cfg();
          draw.draw(cfg, rng);
          cfg.noise = 1;
          place(cfg);
          layers.push_back(commit(cfg, rng.below(3), rng.below(3)));
          mnt_report::check(layers[i].valid, {"random layer is legal: ", cfg.str()});
          mnt_report::note($sformatf("%s, %s, about %0d cycles", cfg.str(), draw.shape,
                                     draw.cycles(cfg)));
        end
        foreach (layers[i]) push(layers[i]);
        foreach (layers[i]) begin
          if (hung) begin
            layers[i].fail("not run, the layer before it hung");
            continue;
          end
          finish_layer(layers[i], CODE_OK);
        end
        recover();
      end
      end_checks();
    endtask

    // single bit flips of a request in the dma, before its burst is presented (a held read address,
    // the second address of a read split, a held read length, an unissued write address) or in the
    // address register once the burst is on the bus
    localparam int DMA_FIELDS = 6;
    localparam int DMA_FIRST_PRESENTED = 4;
    int dma_outcomes[DMA_FIELDS][2];

    function string dma_field_name(int field);
      case (field)
        0: return "read address";
        1: return "split address";
        2: return "read length";
        3: return "write address";
        4: return "AR address";
        5: return "AW address";
        default: return "?";
      endcase
    endfunction

    task dma_upset_one(int field, int index, bit last_try, output bit made);
      mnt_layer l;
      mnt_free_model m;
      bit [127:0] expect_log[$];
      bit [3:0] code;
      int prior, bit_index, want_bursts;
      bit flipped;
      string text;
      logic [31:0] addr;
      logic [3:0] len;
      process helper;
      l = upset_layer(UPSET_BANK_STATE);
      m = hang_model(l);
      m.free = 1;
      for (int d = 0; d < 8; d++) m.drain_any.push_back(-1);

      // high address bits keep the flipped address apart from every buffer of the layer
      bit_index = field == 2 ? fault_rng.below(4) : 20 + fault_rng.below(8);
      prior = fault_inj.retry_jobs;
      flipped = 0;
      text = "";
      sb.upset_bursts = 0;
      fault_push(l);
      fork
        begin
          helper = process::self();
          repeat (fault_rng.below(400) + 50 * index) @(negedge sys.clk);
          mon.upset_mode = 1;
          tb.inject.dma_flip(field, bit_index, addr, len);

          // a length flip keeps the address, so the hidden burst is looked for at it
          sb.upset_addr = addr;
          sb.upset_armed = 1;
          flipped = 1;
          text = $sformatf("%s bit %0d, request %h length %0d", dma_field_name(field), bit_index,
                           addr, len);
          mnt_report::note({"dma upset: ", text});
        end
      join_none
      wait_end_record(l, code);
      if (helper != null) helper.kill();
      helper = null;
      sb.upset_armed = 0;
      if (hung) fault_settle();
      mon.upset_mode = 0;
      if (hung) return;
      // a layer without a 4 KiB split leaves the split flip unmade, and the next layer tries again
      made = flipped;
      if (!flipped && !last_try)
        mnt_report::note($sformatf("%s: no %s to flip, another layer follows", l.name,
                                   dma_field_name(field)));
      else
        mnt_report::check(flipped, $sformatf("%s: %s flip was planned and never made", l.name,
                                             dma_field_name(field)));
      if (flipped) expect_log.push_back(sched_entry(l));
      mnt_report::check(code == (flipped ? CODE_UNCORRECTABLE : CODE_OK), $sformatf(
                        "%s: %s ended %s", l.name, flipped ? text : "no upset", code_name(code)));
      if (flipped) begin
        mnt_report::check(tb.dut.fault_o === 1'b1, $sformatf("%s: %s left fault_o low", l.name, text));
        want_bursts = field >= DMA_FIRST_PRESENTED ? 1 : 0;
        mnt_report::check(sb.upset_bursts == want_bursts, $sformatf(
                          "%s: %s reached the bus %0d times, %0d expected", l.name, text,
                          sb.upset_bursts, want_bursts));
      end
      record_check(l, code, expect_log, -1, prior);
      dma_outcomes[field][code == CODE_OK]++;
      if (code != CODE_OK) hang_next();
    endtask

    task test_upset_dma();
      int layers;
      hang_start();
      set_irq_enable(4'hf);
      layers = n == 8 ? 3 : 1;
      void'($value$plusargs("UPSET_LAYERS=%d", layers));
      for (int field = 0; field < DMA_FIELDS; field++)
        for (int i = 0; i < layers; i++) begin
          bit made;
          for (int attempt = 0; attempt < 4; attempt++) begin
            dma_upset_one(field, i, attempt == 3, made);
            if (made || hung) break;
          end
        end
      mnt_report::note("dma upsets: field, uncorrectable, ok");
      for (int field = 0; field < DMA_FIELDS; field++)
        mnt_report::note($sformatf("  %-14s %4d %4d", dma_field_name(field), dma_outcomes[field][0],
                                   dma_outcomes[field][1]));
      end_checks();
    endtask

    // single bit flips of a request queued in the dma: a held read address, the second address
    // of a read split, a held read length and an unissued write address
    localparam int DMA_FIELDS = 4;
    int dma_outcomes[DMA_FIELDS][2];
    int dma_leaks;

    function string dma_field_name(int field);
      case (field)
        0: return "read address";
        1: return "split address";
        2: return "read length";
        3: return "write address";
        default: return "?";
      endcase
    endfunction

    // the flipped request never reaches the bus, a length flip keeps its address
    task dma_watch(int field, logic [31:0] addr);
      forever begin
        @(posedge sys.clk);
        if (field == 3) begin
          if (tb.dut.u_dma.axi_awvalid_o && tb.dut.u_dma.axi_awready_i &&
              tb.dut.u_dma.axi_awaddr_o == addr) begin
            dma_leaks++;
            mnt_report::error($sformatf("write burst at the flipped address %h left", addr));
          end
        end else if (tb.dut.u_dma.axi_arvalid_o && tb.dut.u_dma.axi_arready_i &&
                     tb.dut.u_dma.axi_araddr_o == addr) begin
          dma_leaks++;
          mnt_report::error($sformatf("read burst at the flipped address %h left", addr));
        end
      end
    endtask

    task dma_upset_one(int field, int index);
      mnt_layer l;
      mnt_free_model m;
      bit [127:0] expect_log[$];
      bit [3:0] code;
      int prior, bit_index;
      bit flipped;
      string text;
      logic [31:0] addr;
      logic [3:0] len;
      process helper;
      process watcher;
      l = upset_layer(UPSET_BANK_STATE);
      m = hang_model(l);
      m.free = 1;
      for (int d = 0; d < 8; d++) m.drain_any.push_back(-1);

      // high address bits keep the flipped address apart from every buffer of the layer
      bit_index = field == 2 ? fault_rng.below(4) : 20 + fault_rng.below(8);
      prior = fault_inj.retry_jobs;
      flipped = 0;
      text = "";
      fault_push(l);
      fork
        begin
          helper = process::self();
          repeat (fault_rng.below(400) + 50 * index) @(negedge sys.clk);
          mon.upset_mode = 1;
          tb.inject.dma_flip(field, bit_index, addr, len);
          flipped = 1;
          text = $sformatf("%s bit %0d, request %h length %0d", dma_field_name(field), bit_index,
                           addr, len);
          mnt_report::note({"dma upset: ", text});
          fork
            begin
              watcher = process::self();
              dma_watch(field, addr);
            end
          join_none
        end
      join_none
      wait_end_record(l, code);
      if (helper != null) helper.kill();
      if (watcher != null) watcher.kill();
      helper  = null;
      watcher = null;
      if (hung) fault_settle();
      mon.upset_mode = 0;
      if (hung) return;
      if (flipped) expect_log.push_back(sched_entry(l));
      mnt_report::check(code == (flipped ? CODE_UNCORRECTABLE : CODE_OK), $sformatf(
                        "%s: %s ended %s", l.name, flipped ? text : "no upset", code_name(code)));
      if (flipped)
        mnt_report::check(tb.dut.fault_o === 1'b1, $sformatf("%s: %s left fault_o low", l.name, text));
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
        for (int i = 0; i < layers; i++) dma_upset_one(field, i);
      mnt_report::check(dma_leaks == 0, $sformatf("%0d flipped requests reached the bus", dma_leaks));
      mnt_report::note("dma upsets: field, uncorrectable, ok");
      for (int field = 0; field < DMA_FIELDS; field++)
        mnt_report::note($sformatf("  %-14s %4d %4d", dma_field_name(field), dma_outcomes[field][0],
                                   dma_outcomes[field][1]));
      end_checks();
    endtask

    // stimulus of the stuck-at fault simulation: every kernel size class, both strides, K not a
    // multiple of N, several passes per tile, extreme data in RAW mode and both banks
    task test_faultsim_patterns();
      mnt_layer layers[$];
      set_irq_enable(4'h3);
      layers.push_back(make(n + 5, n + 5, 1, 1, 0, 10, 10, 1, 0, 1));
      layers.push_back(make(n + 3, n + 5, 3, 1, 1, 9, 9, 0, 0, 2, 2));
      layers.push_back(make(n - 3, n + 3, 7, 2, 3, 12, 12, 1, 0, 1));
      layers.push_back(make(2 * n, n, 3, 2, 1, 15, 15, 1, 0, 1));
      layers.push_back(make(3, 5, 1, 2, 0, 13, 13, 1, 0, 1));
      layers.push_back(make(n, n, 1, 1, 0, 8, 8, 1, 0, 1));
      layers.push_back(make(n - 1, n + 1, 3, 1, 0, 8, 10, 0, 1, 0));
      foreach (layers[i]) begin
        mnt_report::check(layers[i].valid, {"pattern layer is legal: ", layers[i].cfg.str()});
        mnt_report::note(layers[i].cfg.str());
        push(layers[i]);
      end
      foreach (layers[i]) finish_layer(layers[i], CODE_OK);
      end_checks();
    endtask

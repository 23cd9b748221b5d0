// Latent error reset tests

    // One member of each stream fails, so the difference grows by one with every number, about
    // one every 20 us.
    // Function 12 tests every 128 us and resets every 256 us, so a reset that works keeps
    // its difference below the limit. Function 13 has the same test without a reset and
    // reports errors. Function 14 has a reset period but no latent error test, so neither
    // timer runs.
    task test_frer_latent_reset();
      frer_stream streams[$];
      int functions[$] = '{12, 13, 14};
      wait_init();
      for (int i = 0; i < 3; i++) begin
        frer_stream s = new();
        s.da = station(5200 + i);
        s.ports = '{8 + i, 2 + i};
        s.functions = '{12 + i, 12 + i};
        s.vids = '{0, 0};
        s.loss = '{0, 100};
        s.duplicates = '{0, 0};
        s.delays = '{0, 0};
        s.split = 12'(1 << (4 + i));
        s.numbers = 40;
        s.first_seq = $urandom_range(0, 65535);
        s.pause_every = 1;
        s.pause_us = 18;
        frer_install(s, 90 + 2 * i);
        frer_arrivals(s);
        streams.push_back(s);
      end
      recovery_full(12, 0, 8, 0, 1, 2, 20, 128, 1);
      recovery_full(13, 0, 8, 0, 1, 2, 20, 128, 0);
      recovery_full(14, 0, 8, 0, 0, 2, 20, 0, 1);
      frer_last_end = cycle;

      frer_run(streams, "one failed member per stream");
      drain();
      expect_delivered("failed members");
      settle_recovery(functions);
      foreach (functions[i]) expect_recovery(functions[i]);
      check(model.recovery_latent_resets[12] >= 2 && model.recovery_latent[12] == 0,
            $sformatf("model: function 12 has %0d latent resets and %0d latent errors",
                      model.recovery_latent_resets[12], model.recovery_latent[12]));
      check(model.recovery_latent_resets[13] == 0 && model.recovery_latent[13] > 0,
            $sformatf("model: function 13 has %0d latent resets and %0d latent errors",
                      model.recovery_latent_resets[13], model.recovery_latent[13]));
      final_checks();
    endtask

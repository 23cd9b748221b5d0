// Receive staging and output FIFO tests

    // Let both streams of every port deliver on their own time lines
    function void own_timelines(input bit on);
      for (int p = 0; p < num_ports; p++) rx_own_timelines[p] = on;
    endfunction

    // Minimum preemptable frames that complete their last beat in one cycle on every port.
    // A longer frame would run both streams of a port at line rate together, beyond the rate
    // of the port. Each is sent to a station of its own port, so it takes no egress that a
    // cut-through copy needs.
    function void pmac_beats_at(input longint at, ref wts_verdict verdicts[$]);
      for (int p = 0; p < num_ports; p++) begin
        wts_verdict verdict;
        rx_byte64_at[2*p+1] = at;
        verdict = send(p, 1, frame_of(station(3000 + p), station(3500 + p), untagged, 60));
        check(verdict.copies.size() == 0, $sformatf(
              "model filters preemptable frame %0d to its own port %0d", verdict.frame_id, p));
        verdicts.push_back(verdict);
      end
    endfunction

    function void expect_byte64(input wts_verdict verdicts[$], input longint at,
                                input string phase);
      foreach (verdicts[v]) begin
        wts_frame ingress = sent[verdicts[v].frame_id];
        check(ingress.byte64_cycle == at, $sformatf(
              "%s: frame %0d on stream %0d reached byte 64 in cycle %0d, planned %0d", phase,
              verdicts[v].frame_id, ingress.stream, ingress.byte64_cycle, at));
      end
    endfunction

    // Twelve aligned cut-through express frames while the preemptable streams of every
    // port complete a beat in the same cycle, so all 24 streams stage a beat at once
    task test_ct_aligned_streams();
      longint worst_all = -1;
      ct_setup();
      own_timelines(1);

      for (int round = 0; round < 3; round++) begin
        wts_verdict express[$];
        wts_verdict stored[$];
        longint at = cycle + 300;
        longint worst = -1;
        note($sformatf("round %0d: 24 streams complete a beat in one cycle, 12 cut through", round));
        align_byte64(at);
        for (int p = 0; p < num_ports; p++) begin
          int length = (p < fast_port_base) ? 60 : 600 + 200 * round;
          wts_verdict verdict = send(p, 0, frame_of(station(3000 + rotation(p)),
                                                    station(3100 + p), untagged, length));
          check(verdict.cut_through, $sformatf("model cuts frame %0d from port %0d through",
                                               verdict.frame_id, p));
          express.push_back(verdict);
        end
        pmac_beats_at(at, stored);
        drain();
        expect_delivered($sformatf("24-stream round %0d", round));
        expect_byte64(express, at, $sformatf("round %0d", round));
        expect_byte64(stored, at, $sformatf("round %0d", round));
        check_cut_through(express, $sformatf("24-stream round %0d", round));
        foreach (express[v]) begin
          longint latency = worst_latency(express[v]);
          check(latency >= 0, $sformatf("round %0d: frame from port %0d left", round, v));
          if (latency > worst) worst = latency;
        end
        if (worst > worst_all) worst_all = worst;
        note($sformatf("round %0d: worst cut-through copy %0d cycles after byte 64", round, worst));
      end
      own_timelines(0);
      note($sformatf("24 streams at byte 64: worst first egress word %0d cycles after byte 64, budget %0d",
                     worst_all, CUT_THROUGH_BUDGET));
      final_checks();
    endtask

    // A cut-through broadcast served last of twelve aligned headers, while the preemptable
    // streams of every port complete a beat in the same cycle
    task test_ct_multicast_streams();
      int sources[2];
      longint worst_all = -1;
      ct_setup();
      own_timelines(1);
      sources[0] = num_ports - 1;
      sources[1] = fast_port_base;
      foreach (sources[r]) begin
        int m = sources[r];
        wts_verdict multicast;
        wts_verdict stored[$];
        wts_verdict express[$];
        longint at;
        longint worst;
        wts_verdict broadcast_only[$];

        // A lone header from the multicast port puts its stream last in the round robin
        note($sformatf("round %0d: broadcast from port %0d served last, 24 streams at one beat",
                       r, m));
        void'(send(m, 0, frame_of(station(3000 + m), station(3300 + m), untagged, 64)));
        drain(500);
        at = cycle + 300;
        align_byte64(at);
        for (int p = 0; p < num_ports; p++) begin
          if (p == m) continue;
          express.push_back(send(p, 0, frame_of(station(3000 + m), station(3300 + p), untagged,
                                                (p < fast_port_base) ? 60 : 600)));
        end
        multicast = send(m, 0, frame_of(BROADCAST, station(3300 + m), untagged, 1000));
        check(multicast.cut_through && multicast.copies.size() == num_ports - 1, $sformatf(
              "model cuts the broadcast through to %0d ports", multicast.copies.size()));
        express.push_back(multicast);
        broadcast_only.push_back(multicast);
        pmac_beats_at(at, stored);
        drain();
        expect_delivered($sformatf("24-stream multicast round %0d", r));
        expect_byte64(express, at, $sformatf("multicast round %0d", r));
        expect_byte64(stored, at, $sformatf("multicast round %0d", r));
        check_cut_through(broadcast_only, $sformatf("24-stream multicast round %0d", r));
        worst = worst_latency(multicast);
        check(worst >= 0 && worst <= CUT_THROUGH_BUDGET, $sformatf(
              "round %0d: the last copy of the broadcast left %0d cycles after byte 64", r, worst));
        if (worst > worst_all) worst_all = worst;
        note($sformatf("round %0d: worst broadcast copy %0d cycles after byte 64", r, worst));
      end
      own_timelines(0);
      note($sformatf("broadcast with 24 streams at byte 64: worst copy %0d cycles after byte 64, budget %0d",
                     worst_all, CUT_THROUGH_BUDGET));
      final_checks();
    endtask

    // Frames of each port's stream and broadcasts in the burst test
    int stream_frames[MAX_PORTS];
    int broadcasts;

    // Keep one stream sending frames of random length to one station until the stop cycle
    task stream_until(input int p, input bit [47:0] da, input int min_length, input int max_length,
                      input int load_percent, input longint stop);
      int stream = 2 * p;
      stream_frames[p] = 0;
      while (cycle < stop) begin
        int length = $urandom_range(min_length, max_length);
        while (rx_pending[stream].size() >= 2) @(tick);
        rx_gap_cycles[stream] = int'(wire_cycles(p, length) * (100 - load_percent) / load_percent);
        void'(send(p, 0, frame_of(da, station(3600 + p), untagged, length)));
        stream_frames[p]++;
      end
      rx_gap_cycles[stream] = 0;
    endtask

    // Stored broadcasts from a 2.5 Gb/s port while every 10 Gb/s port runs a stream, with
    // every transmit MAC taking words as fast as the transmit contract allows and saving
    // its allowance for 8-word bursts in mid-frame. The merge models fail on any valid gap
    // inside a frame.
    task test_stored_bcast_bursts();
      int run_cycles;
      longint stop;
      if (!$value$plusargs("run_cycles=%d", run_cycles)) run_cycles = 120000;
      wait_init();
      broadcasts = 0;
      for (int p = 0; p < num_ports; p++) begin
        mac_insert(1, station(3000 + p), 12'(1 << p), 1);
        tx_contract_bursts[p] = 1;
        tx_burst_hold_percent[p] = 4;
      end
      note($sformatf("%0d cycles: broadcasts from port 0, 10 Gb/s streams at 70 %% load, burst MACs",
                     run_cycles));
      stop = cycle + run_cycles;
      fork
        begin
          while (cycle < stop) begin
            int lengths[4] = '{1514, 1000, 256, 60};
            int length = lengths[$urandom_range(0, 3)];
            wts_verdict verdict;
            while (rx_pending[0].size() >= 2) @(tick);
            verdict = send(0, 0, frame_of(BROADCAST, station(3600), untagged, length));
            check(!verdict.cut_through && verdict.copies.size() == num_ports - 1, $sformatf(
                  "model stores broadcast %0d with %0d copies", verdict.frame_id,
                  verdict.copies.size()));
            broadcasts++;
          end
        end
      join_none
      for (int p = fast_port_base; p < num_ports; p++) begin
        fork
          automatic int port = p;
          stream_until(port, station(3000 + rotation(port)), 60, 1514, 70, stop);
        join_none
      end
      wait fork;
      drain(3000, 600000);
      expect_delivered("stored broadcasts and 10 Gb/s streams");
      for (int p = fast_port_base; p < num_ports; p++)
        note($sformatf("stream from port %0d to port %0d: %0d frames", p, rotation(p),
                       stream_frames[p]));
      note($sformatf("%0d broadcasts of %0d copies", broadcasts, num_ports - 1));
      for (int p = 0; p < num_ports; p++)
        note($sformatf("port %0d MAC: %0d holds in mid-frame, longest run of %0d words back to back",
                       p, tx_holds_in_frame[p], tx_longest_run[p]));
      for (int p = 0; p < num_ports; p++) tx_contract_bursts[p] = 0;
      final_checks();
    endtask

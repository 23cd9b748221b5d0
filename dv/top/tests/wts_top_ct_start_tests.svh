// Cut-through start at every port speed

    // Set the speed code of a port and keep its other bits
    task set_port_speed(input int p, input logic [1:0] speed);
      set_port_ctrl(p, (model.port_ctrl[p] & ~32'h300) | (32'(speed) << WTS_PORT_CTRL_SPEED_LSB));
    endtask

    // Send one frame between two idle ports and give its first-word latency
    task ct_start_frame(input int source, input int dest, input bit [31:0] tags[$], input int length,
                        output longint latency);
      wts_verdict verdict;
      wts_verdict verdicts[$];
      verdict = send(source, 0, frame_of(station(3000 + dest), station(3100 + source), tags,
                                         length));
      check(verdict.cut_through && verdict.copies.size() == 1, $sformatf(
            "model cuts frame %0d from port %0d through to port %0d", verdict.frame_id, source,
            dest));
      drain();
      verdicts.push_back(verdict);
      check_cut_through(verdicts, $sformatf("port %0d to %0d", source, dest));
      latency = copy_latency(verdict.copies[0]);
      check(latency >= 0, $sformatf("frame %0d left port %0d", verdict.frame_id, dest));
    endtask

    // One 600-byte express frame at a time between idle ports of one speed, with
    // MACs that take their burst as the transmit contract allows. Tagged frames
    // lose their tag at the egress, so their third output beat waits for the
    // fourth ingress beat.
    task test_ct_start_speeds();
      int sources[4] = '{0, 2, fast_port_base, fast_port_base + 2};
      logic [1:0] speeds[4] = '{WTS_SPEED_1G, WTS_SPEED_2G5, WTS_SPEED_5G, WTS_SPEED_10G};
      int lengths[4] = '{600, 601, 602, 603};
      ct_setup();

      foreach (speeds[i]) begin
        int source = sources[i];
        int dest = source + 1;
        longint latency;
        longint worst_untagged = -1;
        longint worst_tagged = -1;
        set_port_speed(source, speeds[i]);
        set_port_speed(dest, speeds[i]);
        tx_contract_bursts[dest] = 1;
        tx_burst_hold_percent[dest] = 0;
        note($sformatf("port %0d to port %0d at %0d Mb/s", source, dest, port_mbps[dest]));

        // Measure untagged frames
        foreach (lengths[n]) begin
          ct_start_frame(source, dest, untagged, lengths[n], latency);
          note($sformatf("untagged %0d bytes: first word %0d cycles after byte 64", lengths[n],
                         latency));
          check(latency <= CUT_THROUGH_BUDGET, $sformatf(
                "%0d Mb/s: untagged frame left %0d cycles after byte 64, target %0d",
                port_mbps[dest], latency, CUT_THROUGH_BUDGET));
          if (latency > worst_untagged) worst_untagged = latency;
        end

        // Measure tagged frames, whose tag is popped
        foreach (lengths[n]) begin
          ct_start_frame(source, dest, {ctag(0, 1)}, lengths[n], latency);
          note($sformatf("tagged %0d bytes: first word %0d cycles after byte 64", lengths[n],
                         latency));
          check(latency <= CUT_THROUGH_BUDGET, $sformatf(
                "%0d Mb/s: tagged frame left %0d cycles after byte 64, target %0d",
                port_mbps[dest], latency, CUT_THROUGH_BUDGET));
          if (latency > worst_tagged) worst_tagged = latency;
        end

        tx_contract_bursts[dest] = 0;
        note($sformatf("%0d Mb/s: worst untagged %0d cycles, worst tagged %0d cycles",
                       port_mbps[dest], worst_untagged, worst_tagged));
      end
      expect_delivered("cut-through starts at every speed");
      final_checks();
    endtask

    // ------------------------------------------------------------------------------------------
    // Cut-through start margin under load

    localparam int MARGIN_SPEEDS = 3;
    localparam int MARGIN_VID = 50;
    // Core rate in Mb/s, the cost of one word in the contract allowance
    localparam longint CORE_MBPS = 24576;

    bit margin_running;
    wts_verdict margin_verdicts[MARGIN_SPEEDS][$];

    // Keep one stream sending frames of random length until the probe ends
    task margin_load(input int p, input bit [47:0] da, input int load_percent);
      int stream = 2 * p;
      stream_frames[p] = 0;
      while (margin_running) begin
        int length = $urandom_range(60, 1514);
        while (rx_pending[stream].size() >= 2) @(tick);
        rx_gap_cycles[stream] = int'(wire_cycles(p, length) * (100 - load_percent) / load_percent);
        void'(send(p, 0, frame_of(da, station(3600 + p), untagged, length)));
        stream_frames[p]++;
      end
      rx_gap_cycles[stream] = 0;
    endtask

    // Send cut-through frames one at a time, each when the destination stream is idle. The
    // kinds rotate through untagged, a popped tag and a tag rewritten in place.
    task margin_ct_frames(input int index, input int source, input int dest, input int count);
      for (int k = 0; k < count; k++) begin
        int length = $urandom_range(600, 1514);
        int pcp = $urandom_range(0, 7);
        bit [31:0] tags[$];
        wts_verdict verdict;
        longint wait_start;

        // Wait for the previous copy to leave, or to be lost
        while (rx_pending[2*source].size() != 0 || rx_busy[2*source]) @(tick);
        wait_start = cycle;
        while (tx_open[2*dest] ||
               (board.expected[2*dest].size() != 0 && cycle - wait_start < 2000))
          @(tick);
        wait_cycles($urandom_range(0, 300));

        if (k % 3 == 1) tags.push_back(ctag(pcp, 1));
        if (k % 3 == 2) tags.push_back(ctag(pcp, MARGIN_VID));
        verdict = send(source, 0, frame_of(station(3000 + dest), station(3100 + source), tags,
                                           length));
        check(verdict.cut_through && verdict.copies.size() == 1, $sformatf(
              "model cuts frame %0d from port %0d through to port %0d", verdict.frame_id, source,
              dest));
        margin_verdicts[index].push_back(verdict);
      end
    endtask

    // Count the words of a copy taken later than their earliest cycle under the contract
    function int margin_late_words(input wts_frame seen, input int mbps);
      int late = 0;
      int free_words = tx_contract_from_one ? 7 : 8;
      longint earliest = seen.first_cycle;
      foreach (seen.accept_cycles[w]) begin
        longint bound = seen.first_cycle;
        if (w > free_words)
          bound += (longint'(w - free_words) * CORE_MBPS + longint'(mbps) - 1) / longint'(mbps);
        if (w > 0) earliest = seen.accept_cycles[w-1] + 1;
        if (bound > earliest) earliest = bound;
        if (seen.accept_cycles[w] != earliest) late++;
      end
      return late;
    endfunction

    // Describe a copy that failed to leave whole, with the frame that left in its place
    function void margin_case(input string speed, input wts_copy copy, input int mbps);
      wts_frame ingress = sent[copy.frame_id];
      wts_frame ended = null;
      foreach (board.unmatched[u])
        if (ended == null && board.unmatched[u].stream == copy.stream &&
            board.unmatched[u].first_cycle > ingress.first_cycle)
          ended = board.unmatched[u];
      note($sformatf(
           "%s: frame %0d, %0d bytes with %0d tags, expected %0d bytes out, ingress from %0d, byte 64 at %0d, last word at %0d",
           speed, copy.frame_id, ingress.data.size(), (ingress.data[12] == 8'h81) ? 1 : 0,
           copy.data.size(), ingress.first_cycle, ingress.byte64_cycle, ingress.last_cycle));
      if (ended == null) begin
        note($sformatf("%s: frame %0d never started on port %0d", speed, copy.frame_id,
                       copy.port));
        return;
      end
      note($sformatf(
           "%s: port %0d sent %0d bytes, first word at %0d, %0d words, last whole word at %0d, error %0d in word %0d at %0d (contract earliest %0d)",
           speed, copy.port, ended.data.size(), ended.first_cycle, ended.accept_cycles.size(),
           (ended.accept_cycles.size() > 1) ? ended.accept_cycles[ended.accept_cycles.size()-2] :
           -1, ended.err, ended.accept_cycles.size() - 1,
           ended.accept_cycles[ended.accept_cycles.size()-1], ended.first_cycle +
           ((ended.accept_cycles.size() > 9) ? (longint'(ended.accept_cycles.size() - 9) * CORE_MBPS +
           longint'(mbps) - 1) / longint'(mbps) : 0)));
    endfunction

    // Cut-through express frames of 600 to 1,514 bytes between idle ports of one speed at 1,
    // 2.5 and 5 Gb/s, each to a MAC that takes every word at its earliest cycle in the transmit
    // contract. Stored streams at line rate between the 10 Gb/s ports, a multicast to three
    // ports and two more stored streams load every read port of the beat store and the receive
    // arbitration meanwhile. A copy that underruns ends with the error word and fails the test.
    task test_ct_start_margin();
      string names[MARGIN_SPEEDS] = '{"1G", "2.5G", "5G"};
      int sources[MARGIN_SPEEDS] = '{3, 0, fast_port_base};
      int dests[MARGIN_SPEEDS] = '{1, 2, fast_port_base + 1};
      logic [1:0] speeds[MARGIN_SPEEDS] = '{WTS_SPEED_1G, WTS_SPEED_2G5, WTS_SPEED_5G};
      bit [47:0] group = 48'h0100_5E00_0C01;
      int frames_per_speed;
      int unmatched_total;
      if (!$value$plusargs("margin_frames=%d", frames_per_speed)) frames_per_speed = 36;
      wait_init();
      board.collect_unmatched = 1;

      // Set speeds, stations, the rewrite VLAN and the multicast group
      for (int p = 0; p < fast_port_base; p++) set_port_speed(p, WTS_SPEED_2G5);
      for (int p = fast_port_base; p < num_ports; p++) set_port_speed(p, WTS_SPEED_10G);
      foreach (speeds[i]) begin
        set_port_speed(sources[i], speeds[i]);
        set_port_speed(dests[i], speeds[i]);
        set_port_bit(dests[i], WTS_PORT_CTRL_CUT_THROUGH, 1);
        tx_contract_bursts[dests[i]] = 1;
        tx_burst_hold_percent[dests[i]] = 0;
      end
      for (int p = 0; p < num_ports; p++) mac_insert(1, station(3000 + p), 12'(1 << p), 1);
      mac_insert(1, group, 12'(1 << 4 | 1 << 5 | 1 << 6), 1);
      vlan_write(MARGIN_VID, all_ports, 12'h000, 1, 0);
      wait_cycles(100);

      // Start the loads
      note($sformatf("%0d cut-through frames per speed under load", frames_per_speed));
      margin_running = 1;
      fork
        margin_load(fast_port_base + 2, station(3000 + fast_port_base + 3), 100);
        margin_load(fast_port_base + 3, station(3000 + fast_port_base + 2), 100);
        margin_load(7, group, 100);
        margin_load(4, station(3000 + fast_port_base), 90);
        margin_load(5, station(3000 + fast_port_base), 90);
        margin_load(6, station(3000), 90);
      join_none
      wait_cycles(3000);

      // Send the cut-through frames at every speed together
      foreach (speeds[i]) begin
        fork
          automatic int index = i;
          margin_ct_frames(index, sources[index], dests[index], frames_per_speed);
        join_none
      end
      while (margin_verdicts[0].size() + margin_verdicts[1].size() + margin_verdicts[2].size() <
             MARGIN_SPEEDS * frames_per_speed)
        @(tick);
      foreach (speeds[i]) begin
        while (rx_pending[2*sources[i]].size() != 0 || rx_busy[2*sources[i]] ||
               tx_open[2*dests[i]])
          @(tick);
      end
      margin_running = 0;
      wait fork;
      drain(3000, 600000);
      for (int p = 0; p < num_ports; p++)
        if (stream_frames[p] != 0)
          note($sformatf("load from port %0d: %0d frames", p, stream_frames[p]));

      // Judge every cut-through copy and give its latency
      foreach (speeds[i]) begin
        longint worst = -1;
        longint worst_kind[3] = '{-1, -1, -1};
        longint total = 0;
        int whole = 0;
        int late_words = 0;
        longint last_valid = -1;
        foreach (margin_verdicts[i][v]) begin
          wts_copy copy = margin_verdicts[i][v].copies[0];
          longint latency = copy_latency(copy);
          if (copy.seen == null) begin
            check(0, $sformatf("%s: cut-through frame %0d to port %0d did not leave whole",
                               names[i], copy.frame_id, copy.port));
            margin_case(names[i], copy, port_mbps[dests[i]]);
            continue;
          end
          whole++;
          total += latency;
          if (latency > worst) worst = latency;
          if (latency > worst_kind[v%3]) worst_kind[v%3] = latency;
          check(copy.seen.valid_cycle > last_valid, $sformatf(
                "%s: frame %0d left out of order", names[i], copy.frame_id));
          last_valid = copy.seen.valid_cycle;
          check(copy.seen.first_cycle == copy.seen.valid_cycle, $sformatf(
                "%s: frame %0d, first word taken %0d cycles after it was valid", names[i],
                copy.frame_id, copy.seen.first_cycle - copy.seen.valid_cycle));
          late_words += margin_late_words(copy.seen, port_mbps[dests[i]]);
        end
        check(late_words == 0, $sformatf(
              "%s: %0d words taken later than their earliest cycle in the contract", names[i],
              late_words));
        $display(
            "CT_MARGIN speed=%s frames=%0d whole=%0d worst=%0d mean=%.1f untagged=%0d popped=%0d rewritten=%0d",
            names[i], margin_verdicts[i].size(), whole, worst,
            (whole != 0) ? real'(total) / real'(whole) : -1.0, worst_kind[0], worst_kind[1],
            worst_kind[2]);
        tx_contract_bursts[dests[i]] = 0;
      end

      // Fail every frame that matched no copy, such as a copy cut short with the error word
      unmatched_total = board.unmatched.size();
      foreach (board.unmatched[u]) begin
        wts_frame frame = board.unmatched[u];
        check(0, $sformatf("tx stream %0d: frame of %0d bytes with error %0d matches no copy",
                           frame.stream, frame.data.size(), frame.err));
      end
      board.unmatched = {};
      board.collect_unmatched = 0;
      note($sformatf("%0d frames matched no copy", unmatched_total));
      expect_delivered("cut-through start margin");
      final_checks();
    endtask

// Aligned cut-through tests

    // Destination of port p in a rotation among ports of its own speed group
    function int rotation(input int p);
      if (p < fast_port_base) return (p + 1) % fast_port_base;
      return fast_port_base + (p - fast_port_base + 1) % (num_ports - fast_port_base);
    endfunction

    task ct_setup();
      wait_init();
      for (int p = 0; p < num_ports; p++) begin
        set_port_bit(p, WTS_PORT_CTRL_CUT_THROUGH, 1);
        mac_insert(1, station(3000 + p), 12'(1 << p), 1);
      end
    endtask

    // Frames that reach byte 64 in one cycle on every express stream
    function void align_byte64(input longint at);
      for (int p = 0; p < num_ports; p++) rx_byte64_at[2*p] = at;
    endfunction

    function longint worst_latency(input wts_verdict verdict);
      longint worst = -1;
      wts_frame ingress = sent[verdict.frame_id];
      foreach (verdict.copies[c]) begin
        if (verdict.copies[c].seen == null) continue;
        if (verdict.copies[c].seen.valid_cycle - ingress.byte64_cycle > worst)
          worst = verdict.copies[c].seen.valid_cycle - ingress.byte64_cycle;
      end
      return worst;
    endfunction

    // Twelve express cut-through frames reach byte 64 in the same cycle
    task test_ct_aligned();
      wts_verdict verdicts[$];
      longint at;
      ct_setup();

      // Long frames between fast ports, and minimum frames between slow ports, where a
      // longer frame cannot meet the start rule of the egress unit in 64 cycles
      for (int round = 0; round < 3; round++) begin
        note($sformatf("round %0d: twelve frames at byte 64 in one cycle", round));
        verdicts = {};
        at = cycle + 300;
        align_byte64(at);
        for (int p = 0; p < num_ports; p++) begin
          int length = (p < fast_port_base) ? 60 : 600 + 200 * round;
          wts_verdict verdict = send(p, 0, frame_of(station(3000 + rotation(p)), station(3100 + p),
                                                  untagged, length));
          check(verdict.cut_through, $sformatf("model cuts frame %0d from port %0d through",
                                               verdict.frame_id, p));
          verdicts.push_back(verdict);
        end
        drain();
        expect_delivered($sformatf("aligned round %0d", round));
        foreach (verdicts[v]) begin
          wts_frame ingress = sent[verdicts[v].frame_id];
          check(ingress.byte64_cycle == at, $sformatf("frame %0d reached byte 64 in cycle %0d, planned %0d",
                                                       verdicts[v].frame_id, ingress.byte64_cycle, at));
          note($sformatf("port %0d to %0d: first word %0d cycles after byte 64", v, rotation(v),
                         worst_latency(verdicts[v])));
        end
        check_cut_through(verdicts, $sformatf("aligned round %0d", round));
      end
      final_checks();
    endtask

    // The last of twelve aligned headers is a multicast to eleven idle cut-through ports
    task test_ct_multicast();
      int sources[2];
      ct_setup();
      sources[0] = num_ports - 1;
      sources[1] = fast_port_base;
      foreach (sources[r]) begin
        int m = sources[r];
        wts_verdict multicast;
        longint at;
        longint worst;

        // A lone header from the multicast port leaves the round robin just after it
        note($sformatf("round %0d: multicast from port %0d served last", r, m));
        void'(send(m, 0, frame_of(station(3000 + m), station(3300 + m), untagged, 64)));
        drain(500);
        at = cycle + 300;
        align_byte64(at);
        for (int p = 0; p < num_ports; p++) begin
          if (p == m) continue;
          void'(send(p, 0, frame_of(station(3000 + m), station(3300 + p), untagged,
                                    (p < fast_port_base) ? 60 : 600)));
        end
        multicast = send(m, 0, frame_of(BROADCAST, station(3300 + m), untagged, 1000));
        check(multicast.cut_through && multicast.copies.size() == num_ports - 1, $sformatf(
              "model cuts the broadcast through to %0d ports", multicast.copies.size()));
        drain();
        expect_delivered($sformatf("multicast round %0d", r));
        worst = worst_latency(multicast);
        check(worst >= 0 && worst <= CUT_THROUGH_BUDGET, $sformatf(
              "round %0d: the last copy of the broadcast left %0d cycles after byte 64", r, worst));
        foreach (multicast.copies[c]) begin
          wts_copy copy = multicast.copies[c];
          if (copy.seen == null) continue;
          check(copy.seen.valid_cycle - sent[multicast.frame_id].byte64_cycle <= CUT_THROUGH_BUDGET,
                $sformatf("round %0d: copy to port %0d left %0d cycles after byte 64", r, copy.port,
                          copy.seen.valid_cycle - sent[multicast.frame_id].byte64_cycle));
        end
        note($sformatf("round %0d: worst copy %0d cycles after byte 64", r, worst));
      end
      final_checks();
    endtask

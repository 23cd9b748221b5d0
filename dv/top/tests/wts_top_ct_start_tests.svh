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

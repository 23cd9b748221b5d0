// Cut-through latency at every speed

    // One 600-byte express frame between two idle cut-through ports of one speed
    task test_ct_latency(input int speed);
      string names[4] = '{"1G", "2.5G", "5G", "10G"};
      bit slow = speed == WTS_SPEED_1G || speed == WTS_SPEED_2G5;
      int source = slow ? 0 : fast_port_base;
      int target = source + 1;
      bit [47:0] destination = station(2400 + target);
      wts_verdict verdict;
      wts_frame ingress;
      wts_frame seen;
      longint latency;
      wait_init();

      // Set both ports to the speed, cut-through, and a static entry
      for (int p = source; p <= target; p++)
        set_port_ctrl(p, (model.port_ctrl[p] & ~32'h300) | (32'(speed) << WTS_PORT_CTRL_SPEED_LSB) |
                      (32'h1 << WTS_PORT_CTRL_CUT_THROUGH));
      mac_insert(1, destination, 12'(1 << target), 1);
      wait_cycles(100);

      note($sformatf("600-byte frame from port %0d to port %0d at %s", source, target,
                     names[speed]));
      verdict = send(source, 0, frame_of(destination, station(2400 + source), untagged, 600));
      check(verdict.cut_through && verdict.copies.size() == 1, $sformatf(
            "model cuts frame %0d through to port %0d only", verdict.frame_id, target));
      drain();
      expect_delivered("ct latency");

      // First egress word against the ingress word with byte 64
      ingress = sent[verdict.frame_id];
      seen = (verdict.copies.size() != 0) ? verdict.copies[0].seen : null;
      if (seen == null) begin
        check(0, $sformatf("CT_LATENCY speed=%s: frame %0d never left", names[speed],
                           verdict.frame_id));
      end else begin
        latency = seen.valid_cycle - ingress.byte64_cycle;
        $display("CT_LATENCY speed=%s cycles=%0d", names[speed], latency);
        check(latency <= CUT_THROUGH_BUDGET, $sformatf(
              "speed %s: first word %0d cycles after byte 64, budget %0d", names[speed], latency,
              CUT_THROUGH_BUDGET));
        check(seen.valid_cycle < ingress.last_cycle, $sformatf(
              "speed %s: first word before the ingress ends", names[speed]));
        check(seen.accept_cycles.size() == (seen.data.size() + 7) / 8, $sformatf(
              "speed %s: %0d words accepted for %0d bytes", names[speed],
              seen.accept_cycles.size(), seen.data.size()));
      end
      final_checks();
    endtask

// Release faults of the egress path under gate lists

    // Cycles within which a copy must leave once its port is idle and its gate open
    localparam int RELEASE_BOUND = 600;

    function int pcp_of(input int p, input int tc);
      for (int pcp = 0; pcp < 8; pcp++) if (model.traffic_class(p, pcp) == tc) return pcp;
      check(0, $sformatf("port %0d: no priority maps to class %0d", p, tc));
      return 0;
    endfunction

    function logic [19:0] overrun_stat(input int p, input int tc);
      return port_stat(p, 10'h240 + 10'(8 * tc));
    endfunction

    // First recorded cycle from a cycle on in which a class gate of a port has a state
    function longint gate_cycle(input int p, input int tc, input bit open, input longint from,
                                input longint to);
      for (longint c = from; c <= to; c++)
        if (time_log.gates_at.exists(c) && time_log.gates_at[c][8*p+tc] == open) return c;
      return -1;
    endfunction

    // A copy that the switch discards takes back its expected transmit counts
    function void expect_discard(input wts_copy copy, input bit queue_drop);
      board.withdraw(copy);
      model.tx_frames[copy.port]--;
      model.tx_octets[copy.port] -= copy.data.size() + FCS_BYTES;
      if (queue_drop) model.queue_drops[copy.port][copy.tc]++;
    endfunction

    // Frames that left on the other stream of their port, after a class map change
    function int match_other_stream();
      int moved = 0;
      foreach (board.unmatched[k]) begin
        wts_frame frame = board.unmatched[k];
        int other = frame.stream ^ 1;
        int found = -1;
        foreach (board.expected[other][i])
          if (found < 0 && board.copy_matches(board.expected[other][i], frame)) found = i;
        if (found < 0) begin
          check(0, $sformatf("tx stream %0d: unexpected frame of %0d bytes on either stream",
                             frame.stream, frame.data.size()));
          continue;
        end
        check(1, "");
        board.expected[other][found].seen = frame;
        board.expected[other][found].stream = frame.stream;
        board.matched.push_back(board.expected[other][found]);
        board.expected[other].delete(found);
        moved++;
      end
      board.unmatched = {};
      return moved;
    endfunction

    // ------------------------------------------------------------------------------------------
    // Waiting bytes under a MAC that takes its 8-word burst ahead of the line rate

    // Wire bytes of a frame with FCS, preamble and gap
    function longint wire_bytes_of(input int length);
      return ((length + FCS_BYTES < 64) ? 64 : length + FCS_BYTES) + WIRE_OVERHEAD;
    endfunction

    task test_sched_mac_burst();
      int e = 5;
      int source = 4;
      int tc = 7;
      bit [47:0] target = station(5100);
      wts_gate_list list;
      longint base;
      longint from;
      longint to;
      int first;
      longint rate;
      longint worst_undercount = 0;
      real worst_overrun = 0.0;
      int overruns = 0;
      int planned_behind = 0;
      int burst_frames = 0;
      int express_frames = 0;
      int wire_judged = 0;
      logic [31:0] late;
      longint previous_last = -1;
      time_log.clear();
      time_log.recording = 1;
      wait_init();
      set_port_ctrl(e, (model.port_ctrl[e] & ~32'h300) | (32'(WTS_SPEED_1G) << 8));
      mac_insert(1, target, 12'(1 << e), 1);
      rate = longint'(port_mbps[e]);
      wait_cycles(20);

      // Class 7 open 6 us of every 10 us, so every window opens on an idle MAC with a full burst
      list = sched_list('{8'h7F, 8'hFF}, '{4000, 6000}, '{0, 0}, 10000);
      base = ((latest_ns() + 30000) / 1000) * 1000;
      sched_change(e, list, base, "burst list");
      while (latest_ns() < base) @(tick);
      from = cycle;
      first = board.matched.size();

      note("express frames of 60 to 300 bytes kept queued through 40 windows at 1 Gb/s");
      for (int k = 0; k < 40 * 16; k++) begin
        while (class_pending(e, tc) >= 6) @(tick);
        void'(send(source, 0, frame_of(target, station(5101), {ctag(pcp_of(e, tc), 1)},
                                       $urandom_range(60, 300))));
        if (latest_ns() > base + 40 * 10000) break;
      end
      wait_rx_idle(3000);
      drain(3000, 300000);
      to = cycle;
      expect_delivered("burst list");

      // Judge every express frame of the port on the wire of the MAC model, which ends each frame
      // with its FCS, preamble and gap at the line rate behind what the MAC accepted before it.
      // The waiting bytes of the start control count the frame on the MAC as its wire bytes less
      // 8 for every accepted word.
      for (int i = first; i < board.matched.size(); i++) begin
        wts_copy copy = board.matched[i];
        wts_frame seen = copy.seen;
        real end_ns;
        longint bytes;
        longint close;
        if (copy.port != e || copy.stream != 2 * e) continue;
        express_frames++;
        if (seen == null || seen.accept_cycles.size() == 0 || seen.wire_end < 0.0) continue;
        wire_judged++;
        bytes = wire_bytes_of(seen.data.size());
        end_ns = seen.wire_end;
        if (previous_last < 0 || seen.valid_cycle > previous_last + 1000) burst_frames++;
        else planned_behind++;

        // Bytes still to go out on the wire against the count of the start control
        for (int w = 0; w < seen.accept_cycles.size(); w++) begin
          longint at = time_log.nanoseconds(seen.accept_cycles[w]);
          longint counted = bytes - 8 * (w + 1);
          longint on_wire = longint'($floor((end_ns - real'(at)) * real'(rate) / 8000.0));
          if (w + 1 == seen.accept_cycles.size()) counted = 0;
          if (on_wire - counted > worst_undercount) worst_undercount = on_wire - counted;
        end

        // The frame and its gap leave the wire before the gate of its class closes
        close = gate_models[e].next_close(copy.tc, time_log.nanoseconds(seen.valid_cycle), 20000);
        if (end_ns > real'(close)) begin
          overruns++;
          if (end_ns - real'(close) > worst_overrun) worst_overrun = end_ns - real'(close);
          check(0, $sformatf(
                "port %0d: frame %0d of %0d bytes, valid at %0d ns, ends on the wire at %.1f ns, %.1f ns after its gate closed",
                e, copy.frame_id, seen.data.size(), time_log.nanoseconds(seen.valid_cycle), end_ns,
                end_ns - real'(close)));
        end
        previous_last = seen.last_cycle;
      end

      reg_read(tas_reg(e, WTS_TAS_REG_LATE_FRAMES), late);
      note($sformatf("%0d frames first in their window, %0d planned behind a frame on the MAC",
                     burst_frames, planned_behind));
      note($sformatf("waiting bytes up to %0d bytes below the bytes still to go out on the wire",
                     worst_undercount));
      note($sformatf("on the wire of the MAC model, %0d of %0d frames end after their gate closed, by up to %.1f ns",
                     overruns, wire_judged, worst_overrun));
      check(wire_judged == express_frames && wire_judged > 0, $sformatf(
            "port %0d: %0d of %0d express frames judged on the wire", e, wire_judged,
            express_frames));
      check(overruns == 0, $sformatf(
            "port %0d: %0d express frames end on the wire after their gate closed, expected 0", e,
            overruns));
      check(planned_behind >= 60 && burst_frames >= 30, $sformatf(
            "frames planned behind a burst: %0d behind, %0d first in a window", planned_behind,
            burst_frames));
      check(late == 0, $sformatf("port %0d: LATE_FRAMES %0d under a bursting MAC, expected 0", e,
                                 late));
      check_gates(e, from, to, "burst list");
      reg_write(tas_reg(e, WTS_TAS_REG_GATE_CTRL), 0);
      final_checks();
    endtask

    // ------------------------------------------------------------------------------------------
    // Preemptable start at a gate close, to the cycle

    task test_sched_pmac_start();
      int pmac_port = fast_port_base + 1;
      int plain_port = fast_port_base + 2;
      int sources[2] = '{fast_port_base, fast_port_base + 3};
      int ports[2];
      int tc = 1;
      wts_gate_list list;
      longint base;
      longint from;
      longint calibration[2];
      longint release_delay;
      bit seen_offset[int];
      int trials = 0;
      ports[0] = pmac_port;
      ports[1] = plain_port;
      time_log.clear();
      time_log.recording = 1;
      wait_init();
      foreach (ports[i]) begin
        mac_insert(1, station(5200 + i), 12'(1 << ports[i]), 1);
        reg_write(port_reg(ports[i], WTS_REG_PORT_PREEMPT), 32'h0F);
        model.preempt_classes[ports[i]] = 8'h0F;
      end
      tx_verify_status[pmac_port] = WTS_VERIFY_SUCCEEDED;
      set_port_bit(pmac_port, WTS_PORT_CTRL_PREEMPT_EN, 1);
      wait_cycles(20);

      // Class 1 open 6 us of every 10 us on both ports
      list = sched_list('{8'hFF, 8'hFD}, '{6000, 4000}, '{0, 0}, 10000);
      base = ((latest_ns() + 40000) / 1000) * 1000;
      foreach (ports[i]) sched_change(ports[i], list.copy_at(0), base, $sformatf(
                                      "port %0d list", ports[i]));
      while (latest_ns() < base) @(tick);
      from = cycle;

      // Two trials far from the close give the cycles from the first accepted word of the
      // blocking frame to the first valid word of the frame behind it. Each later trial
      // releases the MAC so that the frame behind becomes eligible at an offset from the close.
      for (int t = 0; t < 18; t++) begin
        longint open_ns = base + 10000 * (t + 1);
        longint close_ns = open_ns + 6000;
        int target_offset = t - 11;
        wts_verdict blocking[2];
        wts_verdict behind[2];
        longint release_cycle;
        longint close_cycle;
        longint reopen_cycle;
        while (latest_ns() < open_ns + 300) @(tick);
        foreach (ports[i]) tx_blocked[ports[i]] = 1;
        foreach (ports[i]) begin
          blocking[i] = send(sources[i], 0, frame_of(station(5200 + i), station(5210 + i),
                                                     {ctag(pcp_of(ports[i], tc), 1)}, 60));
          behind[i] = send(sources[i], 0, frame_of(station(5200 + i), station(5210 + i),
                                                   {ctag(pcp_of(ports[i], tc), 1)}, 60));
        end
        if (t < 2) begin
          while (latest_ns() < open_ns + 3000) @(tick);
          release_cycle = cycle;
        end else begin
          while (latest_ns() < close_ns - 600) @(tick);
          release_cycle = cycle_planned(close_ns) + target_offset - calibration[0] - release_delay;
          while (cycle < release_cycle) @(tick);
        end
        foreach (ports[i]) tx_blocked[ports[i]] = 0;
        while (latest_ns() < close_ns + 4000 + 1500) @(tick);

        close_cycle = gate_cycle(pmac_port, tc, 0, release_cycle - 2000, cycle - 1);
        reopen_cycle = gate_cycle(pmac_port, tc, 1, close_cycle, cycle - 1);
        foreach (ports[i]) begin
          wts_copy first_copy = blocking[i].copies[0];
          wts_copy next_copy = behind[i].copies[0];
          longint eligible;
          longint valid;
          longint offset;
          string name = (i == 0) ? "preemption port" : "port without preemption";
          if (first_copy.seen == null || next_copy.seen == null) continue;
          valid = next_copy.seen.valid_cycle;
          if (t < 2) begin
            check(t == 0 || calibration[i] == valid - first_copy.seen.accept_cycles[0], $sformatf(
                  "%s: both calibration trials give %0d cycles", name, calibration[i]));
            calibration[i] = valid - first_copy.seen.accept_cycles[0];
            if (i == 0) release_delay = first_copy.seen.accept_cycles[0] - release_cycle;
            note($sformatf("%s: calibration trial %0d, frame behind valid %0d cycles after the first accepted word of the one before, which came %0d cycles after the release",
                           name, t, calibration[i], first_copy.seen.accept_cycles[0] - release_cycle));
            continue;
          end
          eligible = first_copy.seen.accept_cycles[0] + calibration[i];
          offset = eligible - close_cycle;
          trials++;
          note($sformatf("%s: trial %0d, eligible %0d cycles from the close in cycle %0d, first word valid in cycle %0d, reopening in cycle %0d",
                         name, t, offset, close_cycle, valid, reopen_cycle));

          // No first word from the close until the gate opens again
          check(valid < close_cycle || valid >= reopen_cycle, $sformatf(
                "%s: class %0d frame %0d eligible %0d cycles from the close first valid in cycle %0d, %0d cycles after the gate closed in cycle %0d",
                name, tc, next_copy.frame_id, offset, valid, valid - close_cycle, close_cycle));
          if (i == 0) begin
            seen_offset[int'(offset)] = 1;
            if (eligible < close_cycle)
              check(valid == eligible, $sformatf(
                    "%s: frame %0d eligible %0d cycles before the close valid in cycle %0d, model %0d",
                    name, next_copy.frame_id, -offset, valid, eligible));
            else if (valid >= reopen_cycle)
              check(valid <= reopen_cycle + 8, $sformatf(
                    "%s: frame %0d eligible at the close valid %0d cycles after the gate opened again, bound 8",
                    name, next_copy.frame_id, valid - reopen_cycle));
          end else begin
            check(valid <= reopen_cycle + LIVENESS_BOUND, $sformatf(
                  "%s: frame %0d valid %0d cycles after the gate opened again, bound %0d", name,
                  next_copy.frame_id, valid - reopen_cycle, LIVENESS_BOUND));
          end
        end
      end
      drain();
      expect_delivered("preemptable starts at a close");
      for (int k = -6; k <= 2; k++)
        check(seen_offset.exists(k), $sformatf(
              "preemption port: a frame eligible %0d cycles from the close was tried", k));
      sched_check_gates(pmac_port, from, cycle - 1, "preemption port");
      sched_check_gates(plain_port, from, cycle - 1, "port without preemption");
      foreach (ports[i]) reg_write(tas_reg(ports[i], WTS_TAS_REG_GATE_CTRL), 0);
      note($sformatf("%0d trials at the close", trials));
      final_checks();
    endtask

    // ------------------------------------------------------------------------------------------
    // Class map changes around a dequeue and while a preemptable frame is suspended

    task map_change(input int p, input bit by_status, input bit to_pmac);
      if (by_status) begin
        tx_verify_status[p] = to_pmac ? WTS_VERIFY_SUCCEEDED : WTS_VERIFY_FAILED;
      end else begin
        logic [7:0] classes = to_pmac ? 8'h0F : 8'h0B;
        model.preempt_classes[p] = classes;
        reg_write(port_reg(p, WTS_REG_PORT_PREEMPT), 32'(classes));
      end
    endtask

    task test_sched_map_change();
      int e = fast_port_base + 1;
      int source = fast_port_base;
      int fast_source = fast_port_base + 2;
      bit [47:0] target = station(5300);
      int held = 0;
      int moved = 0;
      int worst = 0;
      int tried = 0;
      time_log.clear();
      time_log.recording = 1;
      wait_init();
      mac_insert(1, target, 12'(1 << e), 1);
      reg_write(port_reg(e, WTS_REG_PORT_PREEMPT), 32'h0F);
      model.preempt_classes[e] = 8'h0F;
      tx_verify_status[e] = WTS_VERIFY_SUCCEEDED;
      set_port_bit(e, WTS_PORT_CTRL_PREEMPT_EN, 1);
      wait_cycles(20);
      board.collect_unmatched = 1;

      // Class 2 moves between the streams, class 5 stays express and class 0 preemptable.
      // The change comes at every cycle offset from 20 to 99 cycles after the last ingress
      // word of the class 2 frame, which covers its enqueue and its dequeue, and the traffic
      // then stops.
      note("class map changes around the dequeue of a moving class");
      for (int by_status = 1; by_status >= 0; by_status--) begin
        tx_verify_status[e] = WTS_VERIFY_SUCCEEDED;
        for (int k = 20; k < 100; k++) begin
          wts_verdict moving;
          wts_verdict fixed[2];
          longint last_word;
          bit to_pmac = (k % 2 == 0);
          map_change(e, by_status, !to_pmac);
          wait_cycles(40);
          moving = send(source, 0, frame_of(target, station(5301), {ctag(pcp_of(e, 2), 1)},
                                            $urandom_range(60, 200)));
          fixed[0] = send(fast_source, 0, frame_of(target, station(5302), {ctag(pcp_of(e, 5), 1)},
                                                   $urandom_range(60, 200)));
          fixed[1] = send(fast_source, 0, frame_of(target, station(5302), {ctag(pcp_of(e, 0), 1)},
                                                   $urandom_range(60, 200)));
          while (rx_pending[2*source].size() != 0 || sent[moving.frame_id].last_cycle <= 0)
            @(tick);
          last_word = sent[moving.frame_id].last_cycle;
          while (cycle < last_word + k) @(tick);
          map_change(e, by_status, to_pmac);
          wait_cycles(RELEASE_BOUND + 200);
          moved += match_other_stream();
          tried++;
          begin
            wts_verdict all[3] = '{moving, fixed[0], fixed[1]};
            foreach (all[j]) begin
              wts_copy copy = all[j].copies[0];
              longint ready = sent[copy.frame_id].last_cycle;
              if (copy.seen == null) begin
                held++;
                check(0, $sformatf(
                      "%s change %0d cycles after the last ingress word of frame %0d: class %0d frame %0d still held %0d cycles after its ingress ended",
                      by_status ? "verify status" : "PORT_PREEMPT", k, moving.frame_id, copy.tc,
                      copy.frame_id, cycle - ready));
                continue;
              end
              if (copy.seen.valid_cycle - ready > worst) worst = int'(copy.seen.valid_cycle - ready);
              check(copy.seen.valid_cycle - ready <= RELEASE_BOUND, $sformatf(
                    "class %0d frame %0d left %0d cycles after its ingress ended, bound %0d",
                    copy.tc, copy.frame_id, copy.seen.valid_cycle - ready, RELEASE_BOUND));
            end
          end
        end
      end
      drain();
      moved += match_other_stream();
      note($sformatf("%0d map changes, %0d frames left on the other stream, %0d held, worst %0d cycles from the last ingress word",
                     tried, moved, held, worst));
      expect_delivered("class map changes");
      board.collect_unmatched = 0;
      map_change(e, 0, 1);
      tx_verify_status[e] = WTS_VERIFY_SUCCEEDED;
      wait_cycles(100);
      test_map_change_suspended(e, fast_source, target);
      final_checks();
    endtask

    // A map change while a preemptable frame is held by the hold request, then class 7 opens
    task test_map_change_suspended(input int e, input int express_source, input bit [47:0] target);
      int bulk = fast_port_base;
      longint hold_advance = 300;
      wts_gate_list list;
      longint base;
      longint from;
      reg_write(port_reg(e, WTS_REG_PORT_PREEMPT), 32'h7F);
      model.preempt_classes[e] = 8'h7F;
      reg_write(port_reg(e, WTS_REG_PORT_HOLD_ADVANCE), 32'(hold_advance));
      reg_write(port_reg(e, WTS_REG_PORT_RELEASE_ADVANCE), 0);

      // Class 7 opens 4 us into each 20 us cycle, with the pMAC held from 300 ns before
      list = sched_list('{8'h7F, 8'hFF}, '{4000, 16000}, '{2, 1}, 20000);
      base = ((latest_ns() + 30000) / 1000) * 1000;
      sched_change(e, list, base, "suspended map change");
      from = cycle;
      // Rounds 0 and 1 change the map, round 2 is the same without a change
      for (int r = 0; r < 3; r++) begin
        longint open_ns = base + 20000 * (3 * r + 1) + 4000;
        longint plan = cycle_planned(open_ns);
        longint open_cycle;
        longint last_word;
        wts_verdict preemptable;
        wts_verdict express;
        while (cycle < plan - 1000) @(tick);
        plan = cycle_planned(open_ns);
        express = send(express_source, 0, frame_of(target, station(5303), {ctag(pcp_of(e, 7), 1)},
                                                   64));
        last_word = plan - 115 - 200;
        rx_byte64_at[2*bulk+1] = last_word - (wire_cycles(e, 1500) - wire_cycles(e, 60));
        preemptable = send(bulk, 1, frame_of(target, station(5304), {ctag(pcp_of(e, 0), 1)},
                                             1500));
        while (cycle < plan - 60) @(tick);
        if (r < 2) begin
          logic [7:0] classes = (r == 0) ? 8'h77 : 8'h7F;
          note($sformatf("round %0d: class map changed while the preemptable frame is held", r));
          model.preempt_classes[e] = classes;
          reg_write(port_reg(e, WTS_REG_PORT_PREEMPT), 32'(classes));
        end else begin
          note($sformatf("round %0d: no class map change while the preemptable frame is held", r));
        end
        drain(3000, 100000);
        expect_delivered($sformatf("suspended map change round %0d", r));
        open_cycle = gate_cycle(e, 7, 1, plan - 200, cycle - 1);
        if (express.copies[0].seen == null || preemptable.copies[0].seen == null) continue;
        note($sformatf("round %0d: class 7 open in cycle %0d, preemptable frame %0d to %0d, express valid %0d",
                       r, open_cycle, preemptable.copies[0].seen.first_cycle,
                       preemptable.copies[0].seen.last_cycle, express.copies[0].seen.valid_cycle));
        check(preemptable.copies[0].seen.first_cycle < plan - 60 &&
                  preemptable.copies[0].seen.last_cycle > open_cycle,
              $sformatf("round %0d: the preemptable frame was open across the map change", r));
        check(express.copies[0].seen.valid_cycle - open_cycle >= 0 &&
                  express.copies[0].seen.valid_cycle - open_cycle <= EXPRESS_BUDGET,
              $sformatf("round %0d: express frame valid %0d cycles after class 7 opened, target %0d",
                        r, express.copies[0].seen.valid_cycle - open_cycle, EXPRESS_BUDGET));
      end
      sched_check_gates(e, from, cycle - 1, "suspended map change");
      reg_write(tas_reg(e, WTS_TAS_REG_GATE_CTRL), 0);
    endtask

    // ------------------------------------------------------------------------------------------
    // Express prefetch whose choice changes just before its dequeue

    task test_sched_prefetch_change();
      int e = fast_port_base + 1;
      int low_source = fast_port_base;
      int high_source = fast_port_base + 2;
      bit [47:0] target = station(5400);
      wts_gate_list list;
      longint base;
      longint from;
      int trials = 0;
      wts_verdict low[$];
      wts_verdict high[$];
      longint opens[$];
      int high_first = 0;
      int low_first = 0;
      time_log.clear();
      time_log.recording = 1;
      wait_init();
      mac_insert(1, target, 12'(1 << e), 1);
      wait_cycles(20);

      // Classes 5 and 6 closed for 2 us of every 4 us. A class 5 frame waits, prefetched, and a
      // class 6 frame reaches its queue at every cycle offset around the opening, which moves
      // the choice just before the release.
      list = sched_list('{8'h9F, 8'hFF}, '{2000, 2000}, '{0, 0}, 4000);
      base = ((latest_ns() + 30000) / 1000) * 1000;
      sched_change(e, list, base, "prefetch list");
      while (latest_ns() < base) @(tick);
      from = cycle;
      for (int k = -48; k <= 48; k++) begin
        longint open_ns = base + 4000 * (k + 49) + 2000;
        longint plan;
        while (latest_ns() < open_ns - 1900) @(tick);
        low.push_back(send(low_source, 0, frame_of(target, station(5401), {ctag(pcp_of(e, 5), 1)},
                                                   $urandom_range(100, 400))));
        while (latest_ns() < open_ns - 500) @(tick);
        plan = cycle_planned(open_ns);
        rx_byte64_at[2*high_source] = plan + k - 64;
        high.push_back(send(high_source, 0, frame_of(target, station(5402), {ctag(pcp_of(e, 6), 1)},
                                                     60)));
        opens.push_back(plan);
        trials++;
      end
      drain();
      expect_delivered("prefetch choice changes");

      // Which class each opening sent first, by the last ingress word of the class 6 frame
      foreach (opens[i]) begin
        wts_copy low_copy = low[i].copies[0];
        wts_copy high_copy = high[i].copies[0];
        longint open_cycle = gate_cycle(e, 5, 1, opens[i] - 20, opens[i] + 20);
        if (low_copy.seen == null || high_copy.seen == null) continue;
        if (high_copy.seen.valid_cycle < low_copy.seen.valid_cycle) high_first++;
        else low_first++;
        note($sformatf("opening in cycle %0d: class 6 last ingress word %0d cycles from it, class 5 valid %0d, class 6 valid %0d",
                       open_cycle, sent[high_copy.frame_id].last_cycle - open_cycle,
                       low_copy.seen.valid_cycle - open_cycle, high_copy.seen.valid_cycle - open_cycle));
      end
      note($sformatf("class 6 sent first at %0d openings, class 5 at %0d", high_first, low_first));
      check(high_first > 0 && low_first > 0, "the choice changed both before and after the release");
      note($sformatf("%0d openings with a class 6 frame around the release", trials));
      sched_check_gates(e, from, cycle - 1, "prefetch list");
      reg_write(tas_reg(e, WTS_TAS_REG_GATE_CTRL), 0);
      final_checks();
    endtask

    // ------------------------------------------------------------------------------------------
    // Frames that can never leave: discarded at the head and counted in TX_OVERRUN

    task expect_overrun(input int p, input int tc, input longint expected, input string what);
      longint value;
      stat_read(overrun_stat(p, tc), value);
      check(value == expected, $sformatf("%s: port %0d TX_OVERRUN[%0d] %0d, expected %0d", what, p,
                                         tc, value, expected));
    endtask

    task test_tx_overrun();
      int e = fast_port_base + 1;
      int source = fast_port_base;
      bit [47:0] target = station(5500);
      int classes[2] = '{5, 1};
      int lengths[4] = '{1000, 100, 1000, 150};
      wts_verdict queued[2][4];
      wts_verdict stuck[3];
      wts_gate_list list;
      wts_gate_list narrow;
      longint base;
      longint from;
      time_log.clear();
      time_log.recording = 1;
      wait_init();
      mac_insert(1, target, 12'(1 << e), 1);
      reg_write(port_reg(e, WTS_REG_PORT_PREEMPT), 32'h0F);
      model.preempt_classes[e] = 8'h0F;
      tx_verify_status[e] = WTS_VERIFY_SUCCEEDED;
      set_port_bit(e, WTS_PORT_CTRL_PREEMPT_EN, 1);
      wait_cycles(20);

      // Classes 5 (express) and 1 (preemptable) closed for 20 us of every 40 us, class 6 open
      list = sched_list('{8'hDD, 8'hFF}, '{20000, 20000}, '{0, 0}, 40000);
      base = ((latest_ns() + 30000) / 1000) * 1000;
      sched_change(e, list, base, "overrun list");
      from = cycle;
      sched_wait_phase(list, 500, 1500);

      // Long and short frames wait behind the closed gates, then their maximum SDU falls
      note("maximum SDU lowered to 200 bytes under queued frames of classes 5 and 1");
      foreach (classes[c])
        foreach (lengths[i])
          queued[c][i] = send(source, 0, frame_of(target, station(5501), {ctag(
                                                  pcp_of(e, classes[c]), 1)}, lengths[i]));
      wait_rx_idle(300);
      check((latest_ns() - base) % 40000 < 18000, "frames queued while their gates are closed");
      foreach (classes[c]) set_class_max_sdu(e, classes[c], 200);
      foreach (classes[c])
        foreach (lengths[i])
          if (lengths[i] > 200) expect_discard(queued[c][i].copies[0], 1);
      sched_wait_phase(list, 30000, 32000);
      drain(3000, 100000);
      expect_delivered("maximum SDU lowered under queued frames");
      foreach (classes[c]) expect_overrun(e, classes[c], 2, "maximum SDU lowered");
      foreach (classes[c]) set_class_max_sdu(e, classes[c], 0);

      // Class 6 frames decided under a list where the class never closes, held on a stopped
      // MAC, then a list whose class 6 window is too short for the long one
      note("a list installed after the decision leaves no window for a 1,000-byte frame");
      sched_wait_phase(list, 500, 1500);
      tx_blocked[e] = 1;
      stuck[0] = send(source, 0, frame_of(target, station(5502), {ctag(pcp_of(e, 6), 1)}, 60));
      stuck[1] = send(source, 0, frame_of(target, station(5502), {ctag(pcp_of(e, 6), 1)}, 1000));
      stuck[2] = send(source, 0, frame_of(target, station(5502), {ctag(pcp_of(e, 6), 1)}, 60));
      wait_rx_idle(400);
      narrow = sched_list('{8'hBF, 8'hFF}, '{9700, 300}, '{0, 0}, 10000);
      sched_change(e, narrow, ((latest_ns() + 6000) / 1000) * 1000, "narrow class 6 list");
      while (latest_ns() < narrow.start + 1000) @(tick);
      expect_discard(stuck[1].copies[0], 0);
      tx_blocked[e] = 0;
      while (latest_ns() < narrow.start + 60000) @(tick);
      check(stuck[2].copies[0].seen != null, $sformatf(
            "class 6 frame %0d behind the 1,000-byte frame left within six list cycles",
            stuck[2].copies[0].frame_id));
      expect_overrun(e, 6, 1, "list installed after the decision");
      sched_check_gates(e, from, cycle - 1, "overrun lists");

      // Switching the list off lets a frame that waits for a window go
      reg_write(tas_reg(e, WTS_TAS_REG_GATE_CTRL), 0);
      drain(3000, 100000);
      expect_delivered("list installed after the decision");
      final_checks();
    endtask

    // ------------------------------------------------------------------------------------------
    // A 1 ms cycle with windows of 900 us and 100 us

    task long_cycle_feed(input int source, input int p, input int low_tc, input int high_tc,
                         input int low, input int high, input longint until_ns);
      while (feeding) begin
        if (rx_pending[2*source].size() < 2 && latest_ns() < until_ns) begin
          int tc = $urandom_range(low_tc, high_tc);
          if (class_pending(p, tc) < 4)
            void'(send(source, 0, frame_of(station(5600), station(5610 + source), {ctag(
                                           pcp_of(p, tc), 1)}, $urandom_range(low, high))));
        end
        @(tick);
      end
    endtask

    task test_sched_long_cycle();
      int e = fast_port_base + 1;
      int sources[3] = '{fast_port_base, fast_port_base + 2, fast_port_base + 3};
      longint cycle_time = 1000000;
      longint long_window = 900000;
      wts_gate_list list;
      longint base;
      longint from;
      longint windows[2][2];
      logic [31:0] late;
      time_log.clear();
      time_log.recording = 1;
      wait_init();
      mac_insert(1, station(5600), 12'(1 << e), 1);
      wait_cycles(20);

      list = sched_list('{8'h7F, 8'h80}, '{long_window, cycle_time - long_window}, '{0, 0},
                        cycle_time);
      base = ((latest_ns() + 30000) / 1000) * 1000;
      sched_change(e, list, base, "1 ms list");
      from = cycle;
      while (latest_ns() < base) @(tick);

      // Classes 0 to 6 from two ports keep the long window at line rate, class 7 from a third
      note("line rate on the 900 us window, class 7 in the 100 us window");
      feeding = 1;
      fork
        long_cycle_feed(sources[0], e, 0, 6, 64, 1514, base + 2 * cycle_time);
        long_cycle_feed(sources[1], e, 0, 6, 64, 1514, base + 2 * cycle_time);
        long_cycle_feed(sources[2], e, 7, 7, 64, 300, base + cycle_time - 5000);
      join_none
      while (latest_ns() < base + cycle_time + 50000) @(tick);
      feeding = 0;
      wait_rx_idle(2000);
      drain(3000, 600000);
      expect_delivered("1 ms list");

      // Line rate in the long windows, and no class 0 to 6 frame held back before the close
      windows[0] = '{base + 2000, base + long_window};
      windows[1] = '{base + cycle_time + 2000, base + cycle_time + 48000};
      foreach (windows[w]) begin
        longint bytes = 0;
        longint last_end = -1;
        longint span = windows[w][1] - windows[w][0];
        longint capacity = span * longint'(port_mbps[e]) / 8000;
        foreach (board.matched[i]) begin
          wts_copy copy = board.matched[i];
          longint at;
          longint end_ns;
          if (copy.port != e || copy.tc == 7 || copy.seen == null) continue;
          at = time_log.nanoseconds(copy.seen.valid_cycle);
          if (at < windows[w][0] || at >= windows[w][1]) continue;
          end_ns = at + (wire_bytes_of(copy.seen.data.size()) * 8000) / longint'(port_mbps[e]);
          bytes += wire_bytes_of(copy.seen.data.size());
          if (end_ns > last_end) last_end = end_ns;
        end
        note($sformatf("window %0d: %0d wire bytes of classes 0 to 6 in %0d ns, %0d at line rate",
                       w, bytes, span, capacity));
        check(bytes * 100 >= capacity * 97, $sformatf(
              "window %0d: classes 0 to 6 at %0d%% of the line rate, at least 97%%", w,
              (bytes * 100) / capacity));
        if (w == 0)
          check(last_end >= base + long_window - 2000, $sformatf(
                "last class 0 to 6 frame before the close ends %0d ns before it", base + long_window
                - last_end));
      end
      reg_read(tas_reg(e, WTS_TAS_REG_LATE_FRAMES), late);
      check(late == 0, $sformatf("port %0d: LATE_FRAMES %0d, expected 0", e, late));
      check_closed_classes(e, 48, "1 ms list");
      sched_check_gates(e, from, cycle - 1, "1 ms list");
      reg_write(tas_reg(e, WTS_TAS_REG_GATE_CTRL), 0);
      final_checks();
    endtask

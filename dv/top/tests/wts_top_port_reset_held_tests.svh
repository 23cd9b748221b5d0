// Port reset requests that meet a held copy

    // Class 5 closed for 14 us of every 20 us, so that its copy waits held for the gate
    localparam int HELD_CLASS = 5;
    localparam int HELD_PMAC_CLASS = 0;
    localparam longint HELD_CLOSED_NS = 14000;
    localparam longint HELD_OPEN_NS = 6000;
    // A copy dequeued at the opening needs 2 cycles to its first read, 3 to its queue entry and
    // 4 to its first word, so a first word within 8 cycles of the opening comes from a held copy
    localparam int HELD_START_BOUND = 8;

    // Round kinds: no request, a request on a port with nothing else to send, and a request
    // while a preemptable frame is stalled on the MAC, which keeps the port out of reset
    localparam int HELD_CONTROL = 0;
    localparam int HELD_IDLE = 1;
    localparam int HELD_STALLED = 2;

    // Copy outcomes
    localparam int HELD_MISSING = 0;
    localparam int HELD_WHOLE = 1;
    localparam int HELD_CUT = 2;

    // TX_DISCARDS, TX_ERRORS and QUEUE_DROP[0] to QUEUE_DROP[7] of a port
    task held_counts(input int p, output longint values[$]);
      longint value;
      values = {};
      stat_read(port_stat(p, WTS_STAT_TX_DISCARDS), value);
      values.push_back(value);
      stat_read(port_stat(p, WTS_STAT_TX_ERRORS), value);
      values.push_back(value);
      for (int tc = 0; tc < 8; tc++) begin
        stat_read(port_stat(p, WTS_STAT_QUEUE_DROP_BASE + 10'(8 * tc)), value);
        values.push_back(value);
      end
    endtask

    // Read IRQ_STATUS.PORT_RESET_DONE and clear it
    task reset_done_take(output bit done);
      logic [31:0] status;
      reg_read(WTS_WIN_GLOBAL + 20'(WTS_REG_IRQ_STATUS), status);
      done = status[WTS_IRQ_PORT_RESET_DONE];
      if (done)
        reg_write(WTS_WIN_GLOBAL + 20'(WTS_REG_IRQ_STATUS), 32'(1) << WTS_IRQ_PORT_RESET_DONE);
    endtask

    // Sort the frames of port e into whole copies, cut copies and strays, then reconcile the
    // missing copies with TX_DISCARDS and QUEUE_DROP. A port that entered reset releases a
    // held copy from its queue with PORT_FLUSH, one that did not counts it in TX_DISCARDS.
    task held_judge(input int e, input wts_copy copies[$], input int cut_index,
                    input int held_index, input longint counts_before[$], input bit entered,
                    input string phase);
      int outcome[$];
      int whole = 0;
      int cut = 0;
      int missing = 0;
      int strays = 0;
      int missing_in_class[8];
      longint counts_after[$];
      longint discards;
      longint errors;
      longint flushed = 0;
      longint flushes[8];
      string outcome_names[3] = '{"missing", "whole", "cut"};
      string reset_text = entered ? string'("entered") : string'("never entered");
      foreach (copies[c]) outcome.push_back(HELD_MISSING);
      foreach (missing_in_class[tc]) missing_in_class[tc] = 0;

      // Match every frame of the port to a copy of its own stream
      foreach (board.unmatched[f]) begin
        wts_frame frame = board.unmatched[f];
        int found = -1;
        if (frame.stream / 2 != e) begin
          check(0, $sformatf("%s: frame of %0d bytes on tx stream %0d", phase, frame.data.size(),
                             frame.stream));
          continue;
        end
        foreach (copies[c]) begin
          if (found >= 0 || outcome[c] != HELD_MISSING || copies[c].stream != frame.stream)
            continue;
          if (!frame.err && wts_scoreboard::same(copies[c].data, frame.data)) begin
            found = c;
            outcome[c] = HELD_WHOLE;
            copies[c].seen = frame;
            whole++;
          end else if (reset_cut_of(copies[c], frame)) begin
            found = c;
            outcome[c] = HELD_CUT;
            copies[c].seen = frame;
            cut++;
          end
        end
        if (found < 0) begin
          strays++;
          check(0, $sformatf("%s: port %0d sent a frame on stream %0d that is no copy: %s", phase,
                             e, frame.stream, reset_stray_text(frame, copies)));
        end
      end
      board.unmatched = {};
      foreach (copies[c]) begin
        if (outcome[c] == HELD_MISSING) begin
          missing++;
          missing_in_class[copies[c].tc]++;
        end
        note($sformatf("%s: frame %0d (%0d bytes, class %0d, tx stream %0d) %s%s", phase,
                       copies[c].frame_id, copies[c].data.size(), copies[c].tc, copies[c].stream,
                       outcome_names[outcome[c]],
                       (outcome[c] == HELD_CUT) ? $sformatf(
                           " after %0d bytes with the error word",
                           copies[c].seen.data.size() - 1) : ""));
      end

      // Counter changes of the round
      held_counts(e, counts_after);
      discards = counts_after[0] - counts_before[0];
      errors = counts_after[1] - counts_before[1];
      for (int tc = 0; tc < 8; tc++) begin
        flushes[tc] = counts_after[2+tc] - counts_before[2+tc];
        flushed += flushes[tc];
      end
      note($sformatf(
           "%s: %0d copies, %0d whole, %0d cut, %0d missing, %0d strays, TX_DISCARDS +%0d, QUEUE_DROP +%0d, TX_ERRORS +%0d, port %s reset",
           phase, copies.size(), whole, cut, missing, strays, discards, flushed, errors,
           reset_text));

      // Every copy leaves whole, ends cut with the error word or counts exactly once
      check(whole + cut + discards + flushed == copies.size() && discards + flushed == missing,
            $sformatf(
            "%s: whole %0d + cut %0d + TX_DISCARDS %0d + QUEUE_DROP %0d != %0d copies, %0d missing",
            phase, whole, cut, discards, flushed, copies.size(), missing));
      for (int tc = 0; tc < 8; tc++)
        check(flushes[tc] <= missing_in_class[tc], $sformatf(
              "%s: QUEUE_DROP[%0d] +%0d for %0d missing copies of the class", phase, tc,
              flushes[tc], missing_in_class[tc]));
      check(errors == cut, $sformatf("%s: TX_ERRORS +%0d for %0d cut frames", phase, errors, cut));
      if (cut_index >= 0)
        check(outcome[cut_index] == HELD_CUT, $sformatf(
              "%s: frame %0d in transmission ends with the error word", phase,
              copies[cut_index].frame_id));
      for (int c = 0; c < copies.size(); c++)
        if (c != cut_index)
          check(outcome[c] != HELD_CUT, $sformatf(
                "%s: frame %0d had not started and is not cut", phase, copies[c].frame_id));

      // Which counter takes the held copy
      if (!entered) begin
        check(flushed == 0, $sformatf("%s: QUEUE_DROP +%0d although the port never entered reset",
                                      phase, flushed));
      end else begin
        check(outcome[held_index] == HELD_MISSING && flushes[copies[held_index].tc] == 1 &&
                  discards == 0, $sformatf(
              "%s: held frame %0d %s, QUEUE_DROP[%0d] +%0d, TX_DISCARDS +%0d; a port that enters reset releases it with PORT_FLUSH",
              phase, copies[held_index].frame_id, outcome_names[outcome[held_index]],
              copies[held_index].tc, flushes[copies[held_index].tc], discards));
      end

      // Follow the outcome in the expected counters
      foreach (copies[c]) begin
        if (outcome[c] == HELD_WHOLE) continue;
        model.tx_frames[e]--;
        model.tx_octets[e] -= copies[c].data.size() + FCS_BYTES;
        if (outcome[c] == HELD_CUT) model.tx_errors[e]++;
      end
      for (int tc = 0; tc < 8; tc++) model.queue_drops[e][tc] += int'(flushes[tc]);
    endtask

    // Gate list of the held class on port e, preemptable classes 0 to 3 and a static entry
    task held_setup(input int e, output wts_gate_list list, output longint from);
      longint base;
      mac_insert(1, station(5600 + e), 12'(1 << e), 1);
      reg_write(port_reg(e, WTS_REG_PORT_PREEMPT), 32'h0F);
      model.preempt_classes[e] = 8'h0F;
      set_port_bit(e, WTS_PORT_CTRL_PREEMPT_EN, 1);
      wait_cycles(20);
      list = sched_list('{8'hDF, 8'hFF}, '{HELD_CLOSED_NS, HELD_OPEN_NS}, '{0, 0},
                        HELD_CLOSED_NS + HELD_OPEN_NS);
      base = ((latest_ns() + 30000) / 1000) * 1000;
      sched_change(e, list, base, "held class list");
      while (latest_ns() < base) @(tick);
      from = cycle;
    endtask

    // Stop the list of port e after checking its gates
    task held_teardown(input int e, input longint from);
      sched_check_gates(e, from, cycle - 1, "held class list");
      reg_write(tas_reg(e, WTS_TAS_REG_GATE_CTRL), 0);
    endtask

    // One copy of the held class waits for its gate on port e, as an express prefetch or as an
    // opened cut-through copy, and a reset request comes and goes or does not come
    task held_round(input int e, input int express_source, input int pmac_source, input bit ct,
                    input int mode, input wts_gate_list list, input string phase);
      bit [47:0] target = station(5600 + e);
      int length = ct ? $urandom_range(1300, 1500) : $urandom_range(100, 600);
      int lead = int'(wire_cycles(e, 600));
      int hold_cycles = int'($urandom_range(0, 4)) - 1;
      longint cycle_phase;
      longint open_ns;
      longint open_plan;
      longint open_cycle;
      longint byte64_plan = 0;
      longint pulse_plan;
      longint set_at = -1;
      longint clear_at = -1;
      longint stall_start = -1;
      longint counts_before[$];
      wts_verdict express;
      wts_verdict pmac = null;
      wts_copy copies[$];
      wts_frame ingress;
      bit entered = 0;
      logic [31:0] status;

      // Start near the beginning of a closed window
      sched_wait_phase(list, 200, 600);
      cycle_phase = (latest_ns() - list.start) % list.cycle_time;
      open_ns = latest_ns() - cycle_phase + HELD_CLOSED_NS;
      open_plan = cycle_planned(open_ns);
      if (mode != HELD_CONTROL) begin
        reset_done_take(entered);
        held_counts(e, counts_before);
        board.collect_unmatched = 1;
      end

      // Send the copy of the held class, a cut-through frame with byte 64 shortly before the
      // opening so that it still arrives when the gate opens
      if (ct) begin
        byte64_plan = open_plan - lead;
        rx_byte64_at[2*express_source] = byte64_plan;
      end
      express = send(express_source, 0, frame_of(target, station(5610 + express_source),
                                                 {ctag(pcp_of(e, HELD_CLASS), 1)}, length));
      check(express.copies.size() == 1 && express.copies[0].port == e &&
                express.copies[0].tc == HELD_CLASS && express.copies[0].stream == 2 * e &&
                express.cut_through == ct, $sformatf(
            "%s: model sends frame %0d to the express stream of port %0d in class %0d%s", phase,
            express.frame_id, e, HELD_CLASS, ct ? string'(", cut through") : string'(", stored")));
      copies.push_back(express.copies[0]);
      if (mode != HELD_CONTROL) board.withdraw(express.copies[0]);
      note($sformatf("%s: frame %0d of %0d bytes from port %0d waits for class %0d to open at %0d ns, near cycle %0d",
                     phase, express.frame_id, length, express_source, HELD_CLASS, open_ns,
                     open_plan));

      // Stall a preemptable frame on the MAC after its first word
      if (mode == HELD_STALLED) begin
        while (latest_ns() < open_ns - 5000) @(tick);
        pmac = send(pmac_source, 1, frame_of(target, station(5630),
                                             {ctag(pcp_of(e, HELD_PMAC_CLASS), 1)}, 600));
        check(pmac.copies.size() == 1 && pmac.copies[0].stream == 2 * e + 1, $sformatf(
              "%s: model sends frame %0d to the preemptable stream of port %0d", phase,
              pmac.frame_id, e));
        copies.push_back(pmac.copies[0]);
        board.withdraw(pmac.copies[0]);
        while (!tx_open[2*e+1] && cycle < open_plan - lead) @(tick);
        tx_blocked[e] = 1;
        stall_start = cycle;
        check(tx_open[2*e+1], $sformatf("%s: frame %0d started on the preemptable stream by cycle %0d",
                                        phase, pmac.frame_id, cycle));
        note($sformatf("%s: MAC of port %0d stalled in cycle %0d after the first word of frame %0d",
                       phase, e, stall_start, pmac.frame_id));
      end

      // Pulse the request while the copy is held
      if (mode != HELD_CONTROL) begin
        if (ct) pulse_plan = byte64_plan + $urandom_range(60, lead - 40);
        else if (mode == HELD_STALLED) pulse_plan = stall_start + $urandom_range(2, 100);
        else pulse_plan = cycle + $urandom_range(500, 32'(open_plan - cycle - 400));
        while (cycle < pulse_plan) @(tick);
        reset_request_withdraw(e, hold_cycles, set_at, clear_at);
        check(clear_at < open_plan - 20, $sformatf(
              "%s: request cleared in cycle %0d, before the opening near cycle %0d", phase,
              clear_at, open_plan));
      end
      if (mode == HELD_STALLED) begin
        wait_cycles(20);
        tx_blocked[e] = 0;
        note($sformatf("%s: MAC of port %0d released in cycle %0d", phase, e, cycle));
      end

      // Let the gate open and the port go quiet
      while (cycle < open_plan + 100) @(tick);
      drain();
      open_cycle = gate_cycle(e, HELD_CLASS, 1, open_plan - 40, open_plan + 40);
      check(open_cycle > 0, $sformatf("%s: class %0d opened near cycle %0d", phase, HELD_CLASS,
                                      open_plan));
      ingress = sent[express.frame_id];
      if (ct)
        note($sformatf("%s: frame %0d byte 64 in cycle %0d, last ingress word in cycle %0d",
                       phase, express.frame_id, ingress.byte64_cycle, ingress.last_cycle));
      if (mode != HELD_CONTROL) begin
        note($sformatf("%s: request written in cycle %0d, cleared in cycle %0d, %0d cycles %s the gate opened in cycle %0d",
                       phase, set_at, clear_at, open_cycle - set_at,
                       ct ? $sformatf("after byte 64 and %0d before", set_at - ingress.byte64_cycle)
                          : string'("before"), open_cycle));
        if (ct)
          check(set_at > ingress.byte64_cycle + 40 && set_at < ingress.last_cycle, $sformatf(
                "%s: request in cycle %0d while frame %0d still arrives (byte 64 in %0d, end in %0d)",
                phase, set_at, express.frame_id, ingress.byte64_cycle, ingress.last_cycle));
      end

      // A control round shows the hold by the start of the copy
      if (mode == HELD_CONTROL) begin
        wts_frame seen = express.copies[0].seen;
        expect_delivered(phase);
        if (seen != null && open_cycle > 0) begin
          note($sformatf("%s: frame %0d first word valid %0d cycles after the opening", phase,
                         express.frame_id, seen.valid_cycle - open_cycle));
          check(seen.valid_cycle - open_cycle <= HELD_START_BOUND, $sformatf(
                "%s: frame %0d started %0d cycles after the opening, a held copy starts within %0d",
                phase, express.frame_id, seen.valid_cycle - open_cycle, HELD_START_BOUND));
          if (ct)
            check(seen.valid_cycle < ingress.last_cycle, $sformatf(
                  "%s: frame %0d started in cycle %0d before its ingress ended in cycle %0d",
                  phase, express.frame_id, seen.valid_cycle, ingress.last_cycle));
        end
        return;
      end

      // Judge the round
      reset_done_take(entered);
      reg_read(WTS_WIN_GLOBAL + 20'(WTS_REG_PORT_RESET_STATUS), status);
      check(status[e] == 0, $sformatf("%s: port %0d out of reset", phase, e));
      if (mode == HELD_STALLED)
        check(!entered, $sformatf(
              "%s: port %0d never entered reset while its preemptable frame was stalled", phase,
              e));
      held_judge(e, copies, (mode == HELD_STALLED) ? 1 : -1, 0, counts_before, entered, phase);
      if (express.copies[0].seen != null && open_cycle > 0)
        note($sformatf("%s: frame %0d first word valid %0d cycles after the opening", phase,
                       express.frame_id, express.copies[0].seen.valid_cycle - open_cycle));
      board.collect_unmatched = 0;
    endtask

    // The held rounds on one port, requests between two control rounds
    task held_rounds(input int e, input int express_source, input int pmac_source, input bit ct,
                     input wts_gate_list list, input string name);
      held_round(e, express_source, pmac_source, ct, HELD_CONTROL, list, {name, " control"});
      held_round(e, express_source, pmac_source, ct, HELD_IDLE, list, {name, " idle port"});
      for (int k = 1; k <= 2; k++)
        held_round(e, express_source, pmac_source, ct, HELD_STALLED, list, $sformatf(
                   "%s stalled MAC %0d", name, k));
      held_round(e, express_source, pmac_source, ct, HELD_CONTROL, list, {name, " control again"});
    endtask

    // An express copy prefetched while its gate is closed, met by a request pulse
    task test_port_reset_held_pf();
      int e = fast_port_base + 1;
      wts_gate_list list;
      longint from;
      time_log.clear();
      time_log.recording = 1;
      wait_init();
      held_setup(e, list, from);
      held_rounds(e, fast_port_base, 0, 0, list, "prefetch");
      held_teardown(e, from);
      final_checks();
    endtask

    // A cut-through copy opened while its gate is closed and its frame still arrives, met by a
    // request pulse. The first two fast ports run at 10 Gb/s and the next two at 5 Gb/s, so that
    // each speed starts on a port of its own. The 4-port build has one such pair only.
    task test_port_reset_held_ct();
      logic [1:0] speeds[2] = '{WTS_SPEED_10G, WTS_SPEED_5G};
      time_log.clear();
      time_log.recording = 1;
      wait_init();
      foreach (speeds[i]) begin
        int source = (fast_port_base + 2 * i + 1 < num_ports) ? fast_port_base + 2 * i :
            fast_port_base;
        int e = source + 1;
        wts_gate_list list;
        longint from;
        set_port_speed(source, speeds[i]);
        set_port_speed(e, speeds[i]);
        set_port_bit(e, WTS_PORT_CTRL_CUT_THROUGH, 1);
        held_setup(e, list, from);
        held_rounds(e, source, 0, 1, list, $sformatf("cut-through %0d Mb/s", port_mbps[e]));
        held_teardown(e, from);
      end
      final_checks();
    endtask

// Express copies held again after a withdrawn port reset request

    // Class 7 closed for 8 us of every 14 us, classes 0 to 6 preemptable
    localparam int AGAIN_CLASS = 7;
    localparam int AGAIN_PMAC_CLASS = 0;
    localparam longint AGAIN_CLOSED_NS = 8000;
    localparam longint AGAIN_OPEN_NS = 6000;
    localparam bit [7:0] AGAIN_PREEMPT = 8'h7F;
    localparam bit [23:0] AGAIN_PCP_MAP = 24'hFAC688;
    // MAC stall on the preemptable stream, counted from the request
    localparam int AGAIN_STALL_CYCLES = 300;
    // Request offsets from the close of class 7
    localparam int AGAIN_OFFSET_LOW = 800;
    localparam int AGAIN_OFFSET_HIGH = 1400;
    // Ingress PORT_MAX_LEN and class 7 CLASS_MAX_SDU of the cut-through tries, whose class 0
    // frames are 600 bytes long with their FCS
    localparam int AGAIN_CT_MAX_LEN = 600;
    localparam int AGAIN_CT_MAX_SDU = 596;
    localparam int AGAIN_STORED_PMAC_LENGTH = 1500;
    // Cycles from the last ingress word of a stored frame, or from byte 64 of a cut-through frame,
    // to its first egress word on an idle stream, used only to place the second class 0 frame
    localparam int AGAIN_STORED_LEAD = 40;
    localparam int AGAIN_CT_LEAD = 60;

    // List, preemption, class map and static entry of port e
    task again_setup(input int e, output wts_gate_list list, output longint from);
      longint base;
      mac_insert(1, station(5700 + e), 12'(1 << e), 1);
      set_pcp_map(e, AGAIN_PCP_MAP);
      reg_write(port_reg(e, WTS_REG_PORT_PREEMPT), 32'(AGAIN_PREEMPT));
      model.preempt_classes[e] = AGAIN_PREEMPT;
      tx_verify_status[e] = 2'(WTS_VERIFY_DISABLED);
      set_port_bit(e, WTS_PORT_CTRL_PREEMPT_EN, 1);
      wait_cycles(20);
      check(model.preempt_active(e), $sformatf("port %0d preemption active", e));
      list = sched_list('{8'h7F, 8'hFF}, '{AGAIN_CLOSED_NS, AGAIN_OPEN_NS}, '{0, 0},
                        AGAIN_CLOSED_NS + AGAIN_OPEN_NS);
      base = ((latest_ns() + 30000) / 1000) * 1000;
      sched_change(e, list, base, "class 7 list");
      while (latest_ns() < base) @(tick);
      from = cycle;
    endtask

    // Wait until the frames offered to an rx stream have all arrived
    task again_rx_done(input int stream);
      longint limit = cycle + 20000;
      while ((rx_pending[stream].size() != 0 || rx_busy[stream]) && cycle < limit) @(tick);
      check(rx_pending[stream].size() == 0 && !rx_busy[stream], $sformatf(
            "rx stream %0d idle by cycle %0d", stream, cycle));
    endtask

    // One try on port e: a class 0 frame stalled on the preemptable stream after its first word,
    // a class 7 copy held for its gate behind it, PORT_RESET[e] set and cleared (or not, for a
    // control try), and a second class 0 frame on the preemptable stream when class 7 opens.
    // Returns the cycles from the opening on gate_state to the first valid class 7 word, -1
    // when the class 7 frame did not leave whole.
    task again_try(input int e, input int source, input bit ct, input bit request,
                   input int length, input int offset, input wts_gate_list list,
                   input string phase, output longint latency);
      bit [47:0] target = station(5700 + e);
      int pmac_length = ct ? AGAIN_CT_MAX_LEN - FCS_BYTES : AGAIN_STORED_PMAC_LENGTH;
      int hold_cycles = int'($urandom_range(0, 1)) - 1;
      longint cycle_phase;
      longint open_ns;
      longint open_plan;
      longint close_plan;
      longint open_cycle;
      longint close_cycle;
      longint limit;
      longint stall_start;
      longint pulse_plan;
      longint set_at = -1;
      longint clear_at = -1;
      longint start_plan;
      longint byte64_plan;
      longint counts_before[$];
      wts_verdict first_pmac;
      wts_verdict express;
      wts_verdict second_pmac;
      wts_copy copies[$];
      wts_frame seen;
      bit entered;
      logic [31:0] status;
      latency = -1;

      // Take the counters and the interrupt before the try
      reset_done_take(entered);
      held_counts(e, counts_before);
      board.collect_unmatched = 1;

      // Start near the beginning of a closed window
      sched_wait_phase(list, 100, 400);
      cycle_phase = (latest_ns() - list.start) % list.cycle_time;
      open_ns = latest_ns() - cycle_phase + AGAIN_CLOSED_NS;
      open_plan = cycle_planned(open_ns);
      close_plan = cycle_planned(open_ns - AGAIN_CLOSED_NS);

      // Send the first class 0 frame and the class 7 frame behind it
      first_pmac = send(source, 0, frame_of(target, station(5710),
                                            {ctag(pcp_of(e, AGAIN_PMAC_CLASS), 1)}, pmac_length));
      express = send(source, 0, frame_of(target, station(5711),
                                         {ctag(pcp_of(e, AGAIN_CLASS), 1)}, length));
      check(first_pmac.copies.size() == 1 && first_pmac.copies[0].stream == 2 * e + 1 &&
                first_pmac.cut_through == ct, $sformatf(
            "%s: model sends frame %0d to the preemptable stream of port %0d%s", phase,
            first_pmac.frame_id, e, ct ? string'(", cut through") : string'(", stored")));
      check(express.copies.size() == 1 && express.copies[0].stream == 2 * e &&
                express.copies[0].tc == AGAIN_CLASS && express.cut_through == ct, $sformatf(
            "%s: model sends frame %0d to the express stream of port %0d in class %0d%s", phase,
            express.frame_id, e, AGAIN_CLASS, ct ? string'(", cut through") : string'(", stored")));
      if (first_pmac.copies.size() != 1 || express.copies.size() != 1) return;
      copies.push_back(first_pmac.copies[0]);
      copies.push_back(express.copies[0]);
      foreach (copies[c]) board.withdraw(copies[c]);

      // Stall the MAC after the first word of the first class 0 frame. Both readies go low,
      // which on the express stream changes nothing because class 7 is closed.
      limit = cycle + 5000;
      while (!tx_open[2*e+1] && cycle < limit) @(tick);
      tx_blocked[e] = 1;
      stall_start = cycle;
      check(tx_open[2*e+1], $sformatf("%s: frame %0d started on the preemptable stream", phase,
                                      first_pmac.frame_id));

      // Pulse the request once the class 7 frame is in, about 800 cycles after the close
      again_rx_done(2 * source);
      pulse_plan = close_plan + offset;
      if (pulse_plan < sent[express.frame_id].last_cycle + 150)
        pulse_plan = sent[express.frame_id].last_cycle + 150;
      if (pulse_plan < stall_start + 20) pulse_plan = stall_start + 20;
      while (cycle < pulse_plan) @(tick);
      if (request) begin
        reset_request_withdraw(e, hold_cycles, set_at, clear_at);
        check(clear_at < open_plan - 100, $sformatf(
              "%s: request cleared in cycle %0d, before the opening near cycle %0d", phase,
              clear_at, open_plan));
        while (cycle < set_at + AGAIN_STALL_CYCLES) @(tick);
      end else begin
        while (cycle < pulse_plan + AGAIN_STALL_CYCLES) @(tick);
      end
      tx_blocked[e] = 0;

      // Place the second class 0 frame so that it is about half sent when class 7 opens
      start_plan = open_plan - wire_cycles(e, pmac_length) / 2;
      if (ct) byte64_plan = start_plan - AGAIN_CT_LEAD;
      else
        byte64_plan = start_plan - AGAIN_STORED_LEAD -
            (wire_cycles(source, pmac_length) - wire_cycles(source, 60));
      rx_byte64_at[2*source] = byte64_plan;
      second_pmac = send(source, 0, frame_of(target, station(5712),
                                             {ctag(pcp_of(e, AGAIN_PMAC_CLASS), 1)}, pmac_length));
      check(second_pmac.copies.size() == 1 && second_pmac.copies[0].stream == 2 * e + 1,
            $sformatf("%s: model sends frame %0d to the preemptable stream of port %0d", phase,
                      second_pmac.frame_id, e));
      if (second_pmac.copies.size() != 1) return;
      copies.push_back(second_pmac.copies[0]);
      board.withdraw(second_pmac.copies[0]);

      // Let class 7 open and the port go quiet
      while (cycle < open_plan + 200) @(tick);
      drain(1000);
      open_cycle = gate_cycle(e, AGAIN_CLASS, 1, open_plan - 40, open_plan + 40);
      close_cycle = gate_cycle(e, AGAIN_CLASS, 0, close_plan - 40, close_plan + 40);
      check(open_cycle > 0 && close_cycle > 0, $sformatf(
            "%s: class %0d closed near cycle %0d and opened near cycle %0d on gate_state", phase,
            AGAIN_CLASS, close_plan, open_plan));

      // Judge every copy of the port against its counters
      reset_done_take(entered);
      reg_read(WTS_WIN_GLOBAL + 20'(WTS_REG_PORT_RESET_STATUS), status);
      check(status[e] == 0, $sformatf("%s: port %0d out of reset", phase, e));
      check(!entered, $sformatf("%s: port %0d never entered reset", phase, e));
      held_judge(e, copies, request ? 0 : -1, 1, counts_before, entered, phase);
      board.collect_unmatched = 0;
      if (open_cycle <= 0 || close_cycle <= 0) return;

      // The stimulus ran as planned
      if (request)
        note($sformatf("%s: request written in cycle %0d, %0d cycles after class %0d closed, cleared in cycle %0d, %0d cycles before it opened in cycle %0d",
                       phase, set_at, set_at - close_cycle, AGAIN_CLASS, clear_at,
                       open_cycle - clear_at, open_cycle));
      if (first_pmac.copies[0].seen != null)
        check(first_pmac.copies[0].seen.first_cycle < (request ? set_at : pulse_plan), $sformatf(
              "%s: frame %0d on the preemptable stream from cycle %0d, before the request",
              phase, first_pmac.frame_id, first_pmac.copies[0].seen.first_cycle));
      check(sent[express.frame_id].last_cycle + 100 < (request ? set_at : pulse_plan), $sformatf(
            "%s: class %0d frame %0d received by cycle %0d, before the request", phase,
            AGAIN_CLASS, express.frame_id, sent[express.frame_id].last_cycle));

      // The first word of the class 7 frame within the express target of the opening
      seen = express.copies[0].seen;
      if (seen == null || seen.err) begin
        check(0, $sformatf("%s: class %0d frame %0d did not leave whole", phase, AGAIN_CLASS,
                           express.frame_id));
        return;
      end
      latency = seen.valid_cycle - open_cycle;
      if (second_pmac.copies[0].seen != null)
        check(second_pmac.copies[0].seen.first_cycle < open_cycle &&
                  second_pmac.copies[0].seen.last_cycle > seen.valid_cycle, $sformatf(
              "%s: frame %0d on the preemptable stream from cycle %0d to %0d, across the opening",
              phase, second_pmac.frame_id, second_pmac.copies[0].seen.first_cycle,
              second_pmac.copies[0].seen.last_cycle));
      $display("HELD_AGAIN ports=%0d copy=%s speed=%0d request=%0d length=%0d offset=%0d cycles=%0d",
               num_ports, ct ? string'("cut-through") : string'("stored"), port_mbps[e], request,
               length, request ? set_at - close_cycle : pulse_plan - close_cycle, latency);
      check(latency >= 0 && latency <= EXPRESS_BUDGET, $sformatf(
            "%s: class %0d frame %0d of %0d bytes valid %0d cycles after class %0d opened in cycle %0d, target %0d",
            phase, AGAIN_CLASS, express.frame_id, length, latency, AGAIN_CLASS, open_cycle,
            EXPRESS_BUDGET));
    endtask

    // Tries of every class 7 length from 64 to 464 bytes, each with a request and as a control
    task again_tries(input int e, input int source, input bit ct, input int lengths[$],
                     input wts_gate_list list, input string name);
      longint worst[2] = '{-1, -1};
      int late[2] = '{0, 0};
      foreach (lengths[k]) begin
        int offset = $urandom_range(AGAIN_OFFSET_LOW, AGAIN_OFFSET_HIGH);
        for (int request = 1; request >= 0; request--) begin
          longint latency;
          string phase = $sformatf("%s try %0d%s", name, k, request ? string'("") :
                                                                     string'(" control"));
          note($sformatf("%s: class %0d frame of %0d bytes, %s %0d cycles after the close",
                         phase, AGAIN_CLASS, lengths[k],
                         request ? string'("request") : string'("MAC released"),
                         offset + (request ? 0 : AGAIN_STALL_CYCLES)));
          again_try(e, source, ct, 1'(request), lengths[k], offset, list, phase, latency);
          if (latency < 0 || latency > EXPRESS_BUDGET) late[request]++;
          if (latency > worst[request]) worst[request] = latency;
        end
      end
      note($sformatf("%s: with the request worst %0d cycles, %0d of %0d tries late, without it worst %0d cycles, %0d late",
                     name, worst[1], late[1], lengths.size(), worst[0], late[0]));
    endtask

    // A stored express copy prefetched for its gate while a preemptable frame is stalled
    task test_port_reset_held_again_pf();
      int source = fast_port_base;
      int e = fast_port_base + 1;
      int lengths[$] = '{64, 114, 164, 214, 264, 314, 364, 414, 464};
      wts_gate_list list;
      longint from;
      time_log.clear();
      time_log.recording = 1;
      wait_init();
      again_setup(e, list, from);
      again_tries(e, source, 0, lengths, list, "stored");
      held_teardown(e, from);
      final_checks();
    endtask

    // A cut-through express copy opened at its commit while a preemptable frame is stalled, with
    // the egress port at 10 and at 2.5 Gb/s and the ingress port at 10 Gb/s
    task test_port_reset_held_again_ct();
      int source = fast_port_base;
      int e = fast_port_base + 1;
      int lengths[$] = '{64, 164, 264, 364, 464};
      logic [1:0] speeds[2] = '{WTS_SPEED_10G, WTS_SPEED_2G5};
      wts_gate_list list;
      longint from;
      time_log.clear();
      time_log.recording = 1;
      wait_init();
      set_max_len(source, AGAIN_CT_MAX_LEN);
      set_class_max_sdu(e, AGAIN_CLASS, AGAIN_CT_MAX_SDU);
      set_port_bit(e, WTS_PORT_CTRL_CUT_THROUGH, 1);
      again_setup(e, list, from);
      foreach (speeds[i]) begin
        set_port_speed(e, speeds[i]);
        wait_cycles(20);
        again_tries(e, source, 1, lengths, list, $sformatf("cut-through %0d Mb/s", port_mbps[e]));
      end
      held_teardown(e, from);
      final_checks();
    endtask

// Cut-through express copies committed on a busy express stream

    // Classes 6 and 7 express, class 7 closed for 8 us of every 14 us
    localparam int BUSY_CLASS = 7;
    localparam int BUSY_OTHER_CLASS = 6;
    localparam int BUSY_PMAC_CLASS = 1;
    localparam longint BUSY_CLOSED_NS = 8000;
    localparam longint BUSY_OPEN_NS = 6000;
    localparam bit [7:0] BUSY_PREEMPT = 8'h3F;
    localparam bit [23:0] BUSY_PCP_MAP = 24'hFAC688;
    // Ingress PORT_MAX_LEN and class 7 CLASS_MAX_SDU, so that every frame is cut through
    localparam int BUSY_MAX_LEN = 600;
    localparam int BUSY_MAX_SDU = 596;
    // Cycles from byte 64 of a cut-through frame to its first egress word on an idle stream,
    // used only to place the class 1 frame
    localparam int BUSY_CT_LEAD = 60;
    // The class 6 frame must end at least this many cycles before class 7 opens
    localparam int BUSY_QUIET_CYCLES = 1500;

    // List, preemption, cut-through mode and static entry of port e, frames from ports a and b
    task busy_setup(input int e, input int a, input int b, output wts_gate_list list,
                    output longint from);
      longint base;
      mac_insert(1, station(5800 + e), 12'(1 << e), 1);
      set_pcp_map(e, BUSY_PCP_MAP);
      reg_write(port_reg(e, WTS_REG_PORT_PREEMPT), 32'(BUSY_PREEMPT));
      model.preempt_classes[e] = BUSY_PREEMPT;
      tx_verify_status[e] = 2'(WTS_VERIFY_DISABLED);
      set_port_bit(e, WTS_PORT_CTRL_PREEMPT_EN, 1);
      set_port_bit(e, WTS_PORT_CTRL_CUT_THROUGH, 1);
      set_max_len(a, BUSY_MAX_LEN);
      set_max_len(b, BUSY_MAX_LEN);
      set_class_max_sdu(e, BUSY_CLASS, BUSY_MAX_SDU);
      wait_cycles(20);
      check(model.preempt_active(e), $sformatf("port %0d preemption active", e));
      list = sched_list('{8'h7F, 8'hFF}, '{BUSY_CLOSED_NS, BUSY_OPEN_NS}, '{0, 0},
                        BUSY_CLOSED_NS + BUSY_OPEN_NS);
      base = ((latest_ns() + 30000) / 1000) * 1000;
      sched_change(e, list, base, "class 7 list");
      while (latest_ns() < base) @(tick);
      from = cycle;
    endtask

    // One try on port e: a class 6 frame from b on the express MAC, a class 7 frame from a
    // committed behind it while class 7 is closed, and a class 1 frame from b on the preemptable
    // stream when class 7 opens. Returns the cycles from the opening on gate_state to the first
    // valid class 7 word, -1 when the class 7 frame did not leave whole.
    task busy_try(input int e, input int a, input int b, input int length,
                  input wts_gate_list list, input string phase, output longint latency);
      bit [47:0] target = station(5800 + e);
      int long_length = BUSY_MAX_LEN - FCS_BYTES;
      longint cycle_phase;
      longint open_ns;
      longint open_plan;
      longint open_cycle;
      longint start_plan;
      longint limit;
      longint counts_before[$];
      wts_verdict other;
      wts_verdict express;
      wts_verdict pmac;
      wts_copy copies[$];
      wts_frame seen;
      latency = -1;

      // Start near the beginning of a closed window
      held_counts(e, counts_before);
      board.collect_unmatched = 1;
      sched_wait_phase(list, 100, 400);
      cycle_phase = (latest_ns() - list.start) % list.cycle_time;
      open_ns = latest_ns() - cycle_phase + BUSY_CLOSED_NS;
      open_plan = cycle_planned(open_ns);

      // Send the class 6 frame and wait for it on the express stream
      other = send(b, 0, frame_of(target, station(5810),
                                  {ctag(pcp_of(e, BUSY_OTHER_CLASS), 1)}, long_length));
      check(other.copies.size() == 1 && other.copies[0].stream == 2 * e, $sformatf(
            "%s: model sends frame %0d to the express stream of port %0d", phase,
            other.frame_id, e));
      if (other.copies.size() != 1) return;
      copies.push_back(other.copies[0]);
      board.withdraw(other.copies[0]);
      limit = cycle + 5000;
      while (!tx_open[2*e] && cycle < limit) @(tick);
      check(tx_open[2*e], $sformatf("%s: frame %0d started on the express stream", phase,
                                    other.frame_id));

      // Send the class 7 frame while the class 6 frame is on the MAC
      express = send(a, 0, frame_of(target, station(5811), {ctag(pcp_of(e, BUSY_CLASS), 1)},
                                    length));
      check(express.copies.size() == 1 && express.copies[0].stream == 2 * e &&
                express.copies[0].tc == BUSY_CLASS && express.cut_through, $sformatf(
            "%s: model cuts frame %0d through to the express stream of port %0d in class %0d",
            phase, express.frame_id, e, BUSY_CLASS));
      if (express.copies.size() != 1) return;
      copies.push_back(express.copies[0]);
      board.withdraw(express.copies[0]);

      // Place the class 1 frame so that it is about half sent when class 7 opens
      start_plan = open_plan - wire_cycles(e, long_length) / 2;
      limit = cycle + 20000;
      while ((rx_pending[2*b].size() != 0 || rx_busy[2*b]) && cycle < limit) @(tick);
      rx_byte64_at[2*b] = start_plan - BUSY_CT_LEAD;
      pmac = send(b, 0, frame_of(target, station(5812), {ctag(pcp_of(e, BUSY_PMAC_CLASS), 1)},
                                 long_length));
      check(pmac.copies.size() == 1 && pmac.copies[0].stream == 2 * e + 1, $sformatf(
            "%s: model sends frame %0d to the preemptable stream of port %0d", phase,
            pmac.frame_id, e));
      if (pmac.copies.size() != 1) return;
      copies.push_back(pmac.copies[0]);
      board.withdraw(pmac.copies[0]);

      // Let class 7 open and the port go quiet, then judge every copy
      while (cycle < open_plan + 200) @(tick);
      drain(1000);
      open_cycle = gate_cycle(e, BUSY_CLASS, 1, open_plan - 40, open_plan + 40);
      check(open_cycle > 0, $sformatf("%s: class %0d opened near cycle %0d on gate_state", phase,
                                      BUSY_CLASS, open_plan));
      held_judge(e, copies, -1, 1, counts_before, 0, phase);
      board.collect_unmatched = 0;
      if (open_cycle <= 0) return;

      // The stimulus ran as planned
      seen = express.copies[0].seen;
      if (other.copies[0].seen != null) begin
        check(other.copies[0].seen.last_cycle > sent[express.frame_id].byte64_cycle + 40,
              $sformatf("%s: frame %0d on the MAC until cycle %0d, after the commit of frame %0d",
                        phase, other.frame_id, other.copies[0].seen.last_cycle,
                        express.frame_id));
        check(other.copies[0].seen.last_cycle + BUSY_QUIET_CYCLES < open_cycle, $sformatf(
              "%s: frame %0d ended in cycle %0d, %0d cycles before the opening", phase,
              other.frame_id, other.copies[0].seen.last_cycle,
              open_cycle - other.copies[0].seen.last_cycle));
      end
      if (seen == null || seen.err) begin
        check(0, $sformatf("%s: class %0d frame %0d did not leave whole", phase, BUSY_CLASS,
                           express.frame_id));
        return;
      end
      if (pmac.copies[0].seen != null)
        check(pmac.copies[0].seen.first_cycle < open_cycle &&
                  pmac.copies[0].seen.last_cycle > seen.valid_cycle, $sformatf(
              "%s: frame %0d on the preemptable stream from cycle %0d to %0d, across the opening",
              phase, pmac.frame_id, pmac.copies[0].seen.first_cycle,
              pmac.copies[0].seen.last_cycle));

      // The first word of the class 7 frame within the express target of the opening
      latency = seen.valid_cycle - open_cycle;
      $display("EXPRESS_CT_BUSY speed=%0d length=%0d cycles=%0d", port_mbps[e], length, latency);
      check(latency >= 0 && latency <= EXPRESS_BUDGET, $sformatf(
            "%s: class %0d frame %0d of %0d bytes valid %0d cycles after class %0d opened in cycle %0d, target %0d",
            phase, BUSY_CLASS, express.frame_id, length, latency, BUSY_CLASS, open_cycle,
            EXPRESS_BUDGET));
    endtask

    // Class 7 frames of 64 to 464 bytes from a 10 Gb/s port, cut through to port e at 5 and at
    // 2.5 Gb/s while a class 6 frame from another 10 Gb/s port holds the express stream of e
    task test_express_ct_busy();
      int a = fast_port_base;
      int e = fast_port_base + 1;
      int b = fast_port_base + 2;
      int lengths[$] = '{64, 164, 264, 364, 464};
      logic [1:0] speeds[2] = '{WTS_SPEED_5G, WTS_SPEED_2G5};
      wts_gate_list list;
      longint from;
      time_log.clear();
      time_log.recording = 1;
      wait_init();
      busy_setup(e, a, b, list, from);
      foreach (speeds[i]) begin
        longint worst = -1;
        int late = 0;
        set_port_speed(e, speeds[i]);
        wait_cycles(20);
        foreach (lengths[k]) begin
          longint latency;
          string phase = $sformatf("%0d Mb/s try %0d", port_mbps[e], k);
          note($sformatf("%s: class %0d frame of %0d bytes behind a class %0d frame", phase,
                         BUSY_CLASS, lengths[k], BUSY_OTHER_CLASS));
          busy_try(e, a, b, lengths[k], list, phase, latency);
          if (latency < 0 || latency > EXPRESS_BUDGET) late++;
          if (latency > worst) worst = latency;
        end
        note($sformatf("%0d Mb/s: worst %0d cycles, %0d of %0d tries late", port_mbps[e], worst,
                       late, lengths.size()));
      end
      held_teardown(e, from);
      final_checks();
    endtask

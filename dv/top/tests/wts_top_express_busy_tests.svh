// Express cut-through copy behind a busy express stream

    // Class 7 closed for 8 us of every 14 us, classes 6 and 7 express
    localparam int BUSY_CLASS = 7;
    localparam int BUSY_BLOCKER_CLASS = 6;
    localparam int BUSY_PMAC_CLASS = 1;
    localparam longint BUSY_CLOSED_NS = 8000;
    localparam longint BUSY_OPEN_NS = 6000;
    localparam bit [7:0] BUSY_PREEMPT = 8'h3F;
    localparam bit [23:0] BUSY_PCP_MAP = 24'hFAC688;
    // PORT_MAX_LEN of both ingress ports and CLASS_MAX_SDU of class 7, so every frame is cut
    // through. The class 6 and class 1 frames are 600 bytes long with their FCS.
    localparam int BUSY_MAX_LEN = 600;
    localparam int BUSY_MAX_SDU = 596;
    localparam int BUSY_LONG_LENGTH = BUSY_MAX_LEN - FCS_BYTES;
    // Cycles from the end of the class 6 frame on the MAC to the opening
    localparam int BUSY_IDLE_CYCLES = 2000;
    // Cycles from byte 64 to the first egress word of a cut-through copy below 10 Gb/s, used only
    // to place the frames
    localparam int BUSY_CT_LEAD = 90;
    // Byte 64 to the commit: 4 cycles in wts_rx, 22 of slot wait, 14 of header pipeline and 6 of
    // commit and enqueue
    localparam int BUSY_COMMIT_BOUND = 46;

    // List, preemption, cut-through and class limits of port e, frames from ports a and b
    task busy_setup(input int e, input int a, input int b, output wts_gate_list list,
                    output longint from);
      longint base;
      mac_insert(1, station(5800 + e), 12'(1 << e), 1);
      set_max_len(a, BUSY_MAX_LEN);
      set_max_len(b, BUSY_MAX_LEN);
      set_pcp_map(e, BUSY_PCP_MAP);
      set_class_max_sdu(e, BUSY_CLASS, BUSY_MAX_SDU);
      reg_write(port_reg(e, WTS_REG_PORT_PREEMPT), 32'(BUSY_PREEMPT));
      model.preempt_classes[e] = BUSY_PREEMPT;
      tx_verify_status[e] = 2'(WTS_VERIFY_DISABLED);
      set_port_bit(e, WTS_PORT_CTRL_CUT_THROUGH, 1);
      set_port_bit(e, WTS_PORT_CTRL_PREEMPT_EN, 1);
      wait_cycles(20);
      check(model.preempt_active(e), $sformatf("port %0d preemption active", e));
      list = sched_list('{8'h7F, 8'hFF}, '{BUSY_CLOSED_NS, BUSY_OPEN_NS}, '{0, 0},
                        BUSY_CLOSED_NS + BUSY_OPEN_NS);
      base = ((latest_ns() + 30000) / 1000) * 1000;
      sched_change(e, list, base, "class 7 list");
      while (latest_ns() < base) @(tick);
      from = cycle;
    endtask

    // Offer a frame on the express rx stream of port p with its byte 64 in a planned cycle. The
    // plan is taken by the next frame that starts, so wait until the frames before it started.
    task busy_send_at(input int p, input longint byte64_plan, input wts_frame frame,
                      output wts_verdict verdict);
      while (rx_pending[2*p].size() != 0) @(tick);
      rx_byte64_at[2*p] = byte64_plan;
      verdict = send(p, 0, frame);
    endtask

    // One try on port e. With the blocker, a class 6 frame from port b is on the express MAC
    // while the class 7 frame from port a reaches its commit, and it ends about 2,000 cycles
    // before class 7 opens. A class 1 frame runs on the preemptable stream across the opening.
    // Returns the cycles from the opening on gate_state to the first valid class 7 word, -1 when
    // the class 7 frame did not leave whole.
    task busy_try(input int e, input int a, input int b, input bit blocker, input int length,
                  input wts_gate_list list, input string phase, output longint latency);
      bit [47:0] target = station(5800 + e);
      longint blocker_wire = wire_cycles(e, BUSY_LONG_LENGTH);
      longint cycle_phase;
      longint open_ns;
      longint open_plan;
      longint close_plan;
      longint open_cycle;
      longint close_cycle;
      longint blocker_start_plan;
      wts_verdict blocking = null;
      wts_verdict express;
      wts_verdict pmac;
      wts_frame ingress;
      wts_frame seen;
      latency = -1;

      // Start at the beginning of a closed window
      sched_wait_phase(list, 20, 150);
      cycle_phase = (latest_ns() - list.start) % list.cycle_time;
      open_ns = latest_ns() - cycle_phase + BUSY_CLOSED_NS;
      open_plan = cycle_planned(open_ns);
      close_plan = cycle_planned(open_ns - BUSY_CLOSED_NS);
      blocker_start_plan = open_plan - BUSY_IDLE_CYCLES - blocker_wire;

      // Send the class 6 frame so that it ends on the MAC about 2,000 cycles before the opening
      if (blocker) begin
        busy_send_at(b, blocker_start_plan - BUSY_CT_LEAD, frame_of(
                     target, station(5810), {ctag(pcp_of(e, BUSY_BLOCKER_CLASS), 1)},
                     BUSY_LONG_LENGTH), blocking);
        check(blocking.copies.size() == 1 && blocking.copies[0].stream == 2 * e &&
                  blocking.copies[0].tc == BUSY_BLOCKER_CLASS && blocking.cut_through, $sformatf(
              "%s: model cuts class %0d frame %0d through to the express stream of port %0d",
              phase, BUSY_BLOCKER_CLASS, blocking.frame_id, e));
      end

      // Send the class 7 frame so that it commits half way through the class 6 frame
      busy_send_at(a, blocker_start_plan + blocker_wire / 2 - BUSY_COMMIT_BOUND, frame_of(
                   target, station(5811), {ctag(pcp_of(e, BUSY_CLASS), 1)}, length), express);
      check(express.copies.size() == 1 && express.copies[0].stream == 2 * e &&
                express.copies[0].tc == BUSY_CLASS && express.cut_through, $sformatf(
            "%s: model cuts class %0d frame %0d through to the express stream of port %0d",
            phase, BUSY_CLASS, express.frame_id, e));

      // Send the class 1 frame so that it is half sent when class 7 opens
      busy_send_at(b, open_plan - blocker_wire / 2 - BUSY_CT_LEAD, frame_of(
                   target, station(5812), {ctag(pcp_of(e, BUSY_PMAC_CLASS), 1)},
                   BUSY_LONG_LENGTH), pmac);
      check(pmac.copies.size() == 1 && pmac.copies[0].stream == 2 * e + 1, $sformatf(
            "%s: model sends class %0d frame %0d to the preemptable stream of port %0d", phase,
            BUSY_PMAC_CLASS, pmac.frame_id, e));
      if (express.copies.size() != 1 || pmac.copies.size() != 1) return;
      if (blocker && blocking.copies.size() != 1) return;

      // Let class 7 open and the port go quiet, every frame checked by the scoreboard
      while (cycle < open_plan + 200) @(tick);
      drain(1000);
      expect_delivered(phase);
      open_cycle = gate_cycle(e, BUSY_CLASS, 1, open_plan - 40, open_plan + 40);
      close_cycle = gate_cycle(e, BUSY_CLASS, 0, close_plan - 40, close_plan + 40);
      check(open_cycle > 0 && close_cycle > 0, $sformatf(
            "%s: class %0d closed near cycle %0d and opened near cycle %0d on gate_state", phase,
            BUSY_CLASS, close_plan, open_plan));
      if (open_cycle <= 0 || close_cycle <= 0) return;
      ingress = sent[express.frame_id];
      seen = express.copies[0].seen;
      if (seen == null) begin
        check(0, $sformatf("%s: class %0d frame %0d did not leave whole", phase, BUSY_CLASS,
                           express.frame_id));
        return;
      end

      // The stimulus ran as planned
      note($sformatf("%s: class %0d byte 64 in cycle %0d, %0d cycles after the close, opening in cycle %0d",
                     phase, BUSY_CLASS, ingress.byte64_cycle, ingress.byte64_cycle - close_cycle,
                     open_cycle));
      if (blocker && blocking.copies[0].seen != null) begin
        wts_frame busy = blocking.copies[0].seen;
        note($sformatf("%s: class %0d frame on the express stream from cycle %0d to %0d, %0d cycles before the opening",
                       phase, BUSY_BLOCKER_CLASS, busy.first_cycle, busy.last_cycle,
                       open_cycle - busy.last_cycle));
        check(sent[blocking.frame_id].byte64_cycle > close_cycle, $sformatf(
              "%s: class %0d frame %0d arrives in the closed entry", phase, BUSY_BLOCKER_CLASS,
              blocking.frame_id));
        check(busy.first_cycle < ingress.byte64_cycle &&
                  busy.last_cycle > ingress.byte64_cycle + BUSY_COMMIT_BOUND, $sformatf(
              "%s: class %0d frame on the MAC from cycle %0d to %0d, while frame %0d commits after byte 64 in cycle %0d",
              phase, BUSY_BLOCKER_CLASS, busy.first_cycle, busy.last_cycle, express.frame_id,
              ingress.byte64_cycle));
        check(open_cycle - busy.last_cycle > BUSY_IDLE_CYCLES / 2, $sformatf(
              "%s: class %0d frame ends %0d cycles before the opening", phase,
              BUSY_BLOCKER_CLASS, open_cycle - busy.last_cycle));
      end
      check(ingress.last_cycle + 100 < open_cycle, $sformatf(
            "%s: class %0d frame %0d received by cycle %0d, before the opening", phase,
            BUSY_CLASS, express.frame_id, ingress.last_cycle));
      if (pmac.copies[0].seen != null)
        check(pmac.copies[0].seen.first_cycle < open_cycle &&
                  pmac.copies[0].seen.last_cycle > seen.valid_cycle, $sformatf(
              "%s: class %0d frame %0d on the preemptable stream from cycle %0d to %0d, across the opening",
              phase, BUSY_PMAC_CLASS, pmac.frame_id, pmac.copies[0].seen.first_cycle,
              pmac.copies[0].seen.last_cycle));

      // The first word of the class 7 frame within the express target of the opening
      latency = seen.valid_cycle - open_cycle;
      $display("EXPRESS_BUSY ports=%0d speed=%0d blocker=%0d length=%0d cycles=%0d", num_ports,
               port_mbps[e], blocker, length, latency);
      check(latency >= 0 && latency <= EXPRESS_BUDGET, $sformatf(
            "%s: class %0d frame %0d of %0d bytes valid %0d cycles after class %0d opened in cycle %0d, target %0d",
            phase, BUSY_CLASS, express.frame_id, length, latency, BUSY_CLASS, open_cycle,
            EXPRESS_BUDGET));
    endtask

    // Tries of class 7 lengths from 64 to 464 bytes, each behind a class 6 frame and as a control
    // without it
    task busy_tries(input int e, input int a, input int b, input wts_gate_list list,
                    input string name);
      int lengths[$] = '{64, 164, 264, 364, 464};
      longint worst[2] = '{-1, -1};
      int late[2] = '{0, 0};
      foreach (lengths[k]) begin
        for (int blocker = 1; blocker >= 0; blocker--) begin
          longint latency;
          string phase = $sformatf("%s try %0d%s", name, k, blocker ? string'("") :
                                                                     string'(" control"));
          note($sformatf("%s: class %0d frame of %0d bytes%s", phase, BUSY_CLASS, lengths[k],
                         blocker ? string'(" behind a class 6 frame") : string'("")));
          busy_try(e, a, b, 1'(blocker), lengths[k], list, phase, latency);
          if (latency < 0 || latency > EXPRESS_BUDGET) late[blocker]++;
          if (latency > worst[blocker]) worst[blocker] = latency;
        end
      end
      note($sformatf("%s: behind the class 6 frame worst %0d cycles, %0d of %0d tries late, without it worst %0d cycles, %0d late",
                     name, worst[1], late[1], lengths.size(), worst[0], late[0]));
    endtask

    // Port e at 2.5 and 5 Gb/s, frames from ports a and b at 10 Gb/s. The 4-port build has only
    // two fast ports, so there one port sends all three frames.
    task test_express_ct_busy();
      int a = fast_port_base;
      int e = num_ports - 1;
      int b = (e - 1 > a) ? e - 1 : a;
      logic [1:0] speeds[2] = '{WTS_SPEED_2G5, WTS_SPEED_5G};
      wts_gate_list list;
      longint from;
      time_log.clear();
      time_log.recording = 1;
      wait_init();
      busy_setup(e, a, b, list, from);
      foreach (speeds[i]) begin
        set_port_speed(e, speeds[i]);
        wait_cycles(20);
        busy_tries(e, a, b, list, $sformatf("port %0d at %0d Mb/s", e, port_mbps[e]));
      end
      held_teardown(e, from);
      final_checks();
    endtask

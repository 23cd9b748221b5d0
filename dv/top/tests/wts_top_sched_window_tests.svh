// Operational maximum SDU from the windows of a running list

    localparam logic [11:0] TAS_REG_OPER_MAX_SDU = 12'h060;

    function logic [19:0] oper_sdu_reg(input int p, input int tc);
      return tas_reg(p, TAS_REG_OPER_MAX_SDU + 12'(4 * tc));
    endfunction

    // OPER_MAX_SDU of every class against the model, with or without a running list
    task expect_oper_max_sdu(input int p, input wts_gate_list list, input string what);
      bit [7:0] gates[$];
      longint intervals[$];
      longint cycle_time = 0;
      string line = "";
      if (list != null) begin
        foreach (list.entries[i]) begin
          gates.push_back(list.entries[i].gates);
          intervals.push_back(list.entries[i].interval);
        end
        cycle_time = list.cycle_time;
      end
      for (int tc = 0; tc < 8; tc++) begin
        logic [31:0] value;
        int expected = model.oper_max_sdu(p, tc, list != null, gates, intervals, cycle_time);
        reg_read(oper_sdu_reg(p, tc), value);
        line = {line, $sformatf(" %0d", expected)};
        check(value == 32'(expected), $sformatf("%s: port %0d OPER_MAX_SDU[%0d] %0d, expected %0d",
                                                what, p, tc, value, expected));
      end
      note($sformatf("%s: port %0d OPER_MAX_SDU of classes 0 to 7 expected%s", what, p, line));
    endtask

    // Start of the first window of a class at or after a time
    function longint window_open(input int p, input int tc, input longint t);
      longint at = t;
      bit [7:0] gates = gate_models[p].state(at);
      while (!gates[tc]) begin
        at = gate_models[p].next_event(at);
        gates = gate_models[p].state(at);
      end
      return at;
    endfunction

    task test_sched_window_sdu();
      int e = 5;
      int source = 4;
      bit [47:0] target = station(5700);
      wts_gate_list list;
      longint base;
      longint from;
      longint queued_ns;
      longint opens;
      longint started;
      wts_verdict head;
      wts_verdict behind[2];
      wts_verdict joined;
      wts_verdict after_joined;
      wts_verdict high[3];
      wts_verdict all[$];
      wts_verdict earlier[$];
      int waiting;
      time_log.clear();
      time_log.recording = 1;
      wait_init();
      set_port_ctrl(e, (model.port_ctrl[e] & ~32'h300) | (32'(WTS_SPEED_1G) << 8));
      mac_insert(1, target, 12'(1 << e), 1);

      // Class 0 preemptable, classes 1 and 3 with a maximum SDU of their own
      reg_write(port_reg(e, WTS_REG_PORT_PREEMPT), 32'h01);
      model.preempt_classes[e] = 8'h01;
      tx_verify_status[e] = WTS_VERIFY_SUCCEEDED;
      set_port_bit(e, WTS_PORT_CTRL_PREEMPT_EN, 1);
      set_class_max_sdu(e, 1, 1200);
      set_class_max_sdu(e, 3, 1000);
      wait_cycles(20);
      expect_oper_max_sdu(e, null, "no list");

      // Class 5 open for 2 and 3 us, class 6 for 4 us at each end of the cycle, class 7 always,
      // classes 2 and 4 never, class 0 preemptable with windows of every length
      list = sched_list('{8'hC9, 8'hA8, 8'h8B, 8'hA8, 8'h81, 8'hC0}, '{4000, 2000, 4000, 3000, 3000,
                                                                      4000}, '{0, 0, 0, 0, 0, 0},
                        20000);
      base = ((latest_ns() + 30000) / 1000) * 1000;
      sched_change(e, list, base, "window list");
      from = cycle;
      while (latest_ns() < list.start + 200) @(tick);
      expect_oper_max_sdu(e, list, "window list");

      // A 700-byte frame of class 6 fits only the window joined across the cycle end, a 600-byte
      // head of class 5 fits no window of its class
      note("frames of classes 5, 6 and 7 queued while classes 5 and 6 are closed");
      sched_wait_phase(list, 13000, 13200);
      queued_ns = latest_ns();
      joined = send(source, 0, frame_of(target, station(5701), {ctag(pcp_of(e, 6), 1)}, 700));
      after_joined = send(source, 0, frame_of(target, station(5701), {ctag(pcp_of(e, 6), 1)}, 100));
      head = send(source, 0, frame_of(target, station(5702), {ctag(pcp_of(e, 5), 1)}, 600));
      foreach (behind[k])
        behind[k] = send(source, 0, frame_of(target, station(5702), {ctag(pcp_of(e, 5), 1)}, 200));
      foreach (high[k])
        high[k] = send(source, 0, frame_of(target, station(5703), {ctag(pcp_of(e, 7), 1)},
                                           $urandom_range(60, 100)));
      all = {joined, after_joined, head, behind[0], behind[1], high[0], high[1], high[2]};
      foreach (all[k])
        check(all[k].copies.size() == 1 && !all[k].cut_through, $sformatf(
              "model stores frame %0d for port %0d", all[k].frame_id, e));
      expect_discard(head.copies[0], 1);
      wait_rx_idle(200);

      // The head is a candidate whatever its gate, but it waits for the express stream, which the
      // higher classes take first. Once they have left it must be gone.
      earlier = {joined, after_joined, high[0], high[1], high[2]};
      do begin
        @(tick);
        waiting = 0;
        foreach (earlier[k]) if (earlier[k].copies[0].seen == null) waiting++;
      end while (waiting != 0 && cycle < from + 400000);
      wait_cycles(100);
      expect_overrun(e, 5, 1, "head above every class 5 window, after the class 6 and 7 frames");

      drain(3000, 200000);
      expect_delivered("window list");

      // The joined window carries the 700-byte frame the first time it opens
      opens = window_open(e, 6, queued_ns);
      if (joined.copies[0].seen == null) return;
      started = time_log.nanoseconds(joined.copies[0].seen.valid_cycle);
      note($sformatf("class 6 window opens at %0d ns, 700-byte frame valid at %0d ns", opens,
                     started));
      check(started >= opens && started < opens + 1000, $sformatf(
            "700-byte class 6 frame starts within 1 us of the joined window at %0d ns, at %0d ns",
            opens, started));
      for (int tc = 0; tc < 8; tc++) expect_overrun(e, tc, (tc == 5) ? 1 : 0, "window list");

      // A new speed converts the same windows again
      set_port_ctrl(e, (model.port_ctrl[e] & ~32'h300) | (32'(WTS_SPEED_2G5) << 8));
      wait_cycles(10);
      expect_oper_max_sdu(e, list, "window list at 2.5 Gb/s");
      sched_check_gates(e, from, cycle - 1, "window list");

      // Without a list only CLASS_MAX_SDU limits a class
      reg_write(tas_reg(e, WTS_TAS_REG_GATE_CTRL), 0);
      wait_cycles(20);
      expect_oper_max_sdu(e, null, "list switched off");
      final_checks();
    endtask

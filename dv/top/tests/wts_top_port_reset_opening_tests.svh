// Port reset requests around the opening of prefetched express copies

    // Class 7 closed for 8 us of every 14 us on every port, classes 0 to 6 preemptable
    localparam int OPENING_CLASS = 7;
    localparam longint OPENING_CLOSED_NS = 8000;
    localparam longint OPENING_OPEN_NS = 6000;
    localparam bit [7:0] OPENING_PREEMPT = 8'h7F;
    localparam bit [23:0] OPENING_PCP_MAP = 24'hFAC688;
    // Cycle offsets of the request rise from the opening on gate_state
    localparam int OPENING_OFFSET_LOW = -4;
    localparam int OPENING_OFFSET_HIGH = 6;
    // Polls of PORT_RESET_STATUS before a port that does not enter or leave reset fails
    localparam int OPENING_POLLS = 500;
    // Cycles before the opening at which a preemptable frame to the port is sent, so that it is
    // dequeued and sent long before the opening
    localparam int OPENING_LATE_LEAD = 2500;
    localparam int OPENING_PMAC_CLASS = 0;

    // TX_FRAMES, TX_ERRORS, TX_DISCARDS and QUEUE_DROP[7] of a port, and DROP[PORT_FLUSH] of its
    // frame's ingress port
    task opening_counts(input int e, input int source, output longint values[5]);
      stat_read(port_stat(e, WTS_STAT_TX_FRAMES), values[0]);
      stat_read(port_stat(e, WTS_STAT_TX_ERRORS), values[1]);
      stat_read(port_stat(e, WTS_STAT_TX_DISCARDS), values[2]);
      stat_read(port_stat(e, WTS_STAT_QUEUE_DROP_BASE + 10'(8 * OPENING_CLASS)), values[3]);
      stat_read(port_stat(source, WTS_STAT_DROP_BASE + 10'(8 * WTS_DROP_PORT_FLUSH)), values[4]);
    endtask

    // Write PORT_RESET with both channels in one cycle, raised in a given cycle, and give the
    // cycle in which the reset request of port e rose
    task opening_request(input int e, input logic [31:0] value, input longint at,
                         output longint rise);
      wts_axil_request request = new();
      request.write = 1;
      request.addr = WTS_WIN_GLOBAL + 20'(WTS_REG_PORT_RESET);
      request.data = value;
      request.strb = 4'hF;
      request.together = 1;
      request.not_before = at;
      reset_request_rise[e] = -1;
      axil_requests.push_back(request);
      while (!request.done) @(tick);
      check(request.resp == WTS_AXI_OKAY && request.raised == at, $sformatf(
            "PORT_RESET write raised in cycle %0d, planned %0d, response %0d", request.raised, at,
            request.resp));
      for (int k = 0; k < 20 && reset_request_rise[e] < 0; k++) @(tick);
      rise = reset_request_rise[e];
    endtask

    // Wait until PORT_RESET_STATUS shows port e in reset or out of it
    task opening_wait_status(input int e, input bit in_reset, input string phase);
      logic [31:0] status;
      int polls = 0;
      do begin
        reg_read(WTS_WIN_GLOBAL + 20'(WTS_REG_PORT_RESET_STATUS), status);
        polls++;
      end while (status[e] != in_reset && polls < OPENING_POLLS);
      check(status[e] == in_reset, $sformatf("%s: PORT_RESET_STATUS %03x, port %0d %s reset",
                                             phase, status, e,
                                             in_reset ? string'("in") : string'("out of")));
    endtask

    // Request a reset of port e at cycle at, clear it once the port is in reset, and wait until
    // the port is out of it. Gives the cycle of the request rise.
    task opening_reset(input int e, input longint at, input string phase, output longint rise);
      bit done;
      rx_expect_ready[e] = 0;
      opening_request(e, 32'(1) << e, at, rise);
      opening_wait_status(e, 1, phase);
      reg_write(WTS_WIN_GLOBAL + 20'(WTS_REG_PORT_RESET), 0);
      opening_wait_status(e, 0, phase);
      rx_expect_ready[e] = 1;
      reset_done_take(done);
      check(done, $sformatf("%s: IRQ_STATUS.PORT_RESET_DONE set after port %0d left reset", phase,
                            e));
    endtask

    // Cycle in which the distributed time first reaches a time, from the time base as it runs
    function longint cycle_exact(input longint at_ns);
      logic signed [127:0] now_total = wts_time_log::total(time_log.time_at[cycle-1]);
      logic signed [127:0] increment = $signed({88'b0, time_log.increment_at[cycle-1]});
      logic signed [127:0] target = $signed(128'(at_ns)) <<< 32;
      return cycle - 1 + longint'((target - now_total + increment - 1) / increment);
    endfunction

    // The same list on every port with one base time, static entries and the class map
    task opening_setup(output wts_gate_list lists[MAX_PORTS], output longint from);
      longint base;
      for (int p = 0; p < num_ports; p++) begin
        mac_insert(1, station(5900 + p), 12'(1 << p), 1);
        set_pcp_map(p, OPENING_PCP_MAP);
        reg_write(port_reg(p, WTS_REG_PORT_PREEMPT), 32'(OPENING_PREEMPT));
        model.preempt_classes[p] = OPENING_PREEMPT;
        tx_verify_status[p] = 2'(WTS_VERIFY_DISABLED);
        set_port_bit(p, WTS_PORT_CTRL_PREEMPT_EN, 1);
      end
      wait_cycles(20);
      base = ((latest_ns() + 60000) / 1000) * 1000;
      for (int p = 0; p < num_ports; p++) begin
        check(model.preempt_active(p), $sformatf("port %0d preemption active", p));
        lists[p] = sched_list('{8'h7F, 8'hFF}, '{OPENING_CLOSED_NS, OPENING_OPEN_NS}, '{0, 0},
                              OPENING_CLOSED_NS + OPENING_OPEN_NS);
        sched_change(p, lists[p], base, $sformatf("port %0d list", p));
      end
      check(latest_ns() < base, $sformatf("lists programmed before the base time %0d ns", base));
      while (latest_ns() < base) @(tick);
      from = cycle;
    endtask

    // One try: a class 7 frame to every port in the closed entry and, with a request, the reset
    // request of port e rising offset cycles after class 7 opens. For a late try, a preemptable
    // frame to port e is the last dequeue before the opening, which leaves the round-robin of the
    // dequeues just past port e, so its class 7 dequeue comes after those of every other port.
    task opening_try(input int e, input bit request, input bit late, input int offset,
                     input int write_latency, input wts_gate_list list, input string phase);
      wts_verdict verdicts[MAX_PORTS];
      wts_verdict pmac = null;
      longint sent_frames;
      wts_copy copy;
      longint cycle_phase;
      longint open_ns;
      longint open_exact;
      longint open_cycle;
      longint rise = -1;
      longint counts_before[5];
      longint counts_after[5];
      longint change[5];
      longint worst = -1;
      int source = (e + 1) % num_ports;
      int whole = 0;
      int cut = 0;
      int strays = 0;
      string outcome;

      // Start near the beginning of a closed window
      sched_wait_phase(list, 200, 600);
      cycle_phase = (latest_ns() - list.start) % list.cycle_time;
      open_ns = latest_ns() - cycle_phase + OPENING_CLOSED_NS;
      open_exact = cycle_exact(open_ns);
      if (request) begin
        opening_counts(e, source, counts_before);
        board.collect_unmatched = 1;
      end

      // One class 7 frame to every port, each from the next port up
      for (int p = 0; p < num_ports; p++) begin
        int from_port = (p + 1) % num_ports;
        verdicts[p] = send(from_port, 0, frame_of(station(5900 + p), station(5950 + from_port),
                                                  {ctag(pcp_of(p, OPENING_CLASS), 1)},
                                                  $urandom_range(64, 264)));
        check(verdicts[p].copies.size() == 1 && verdicts[p].copies[0].stream == 2 * p &&
                  verdicts[p].copies[0].tc == OPENING_CLASS && !verdicts[p].cut_through,
              $sformatf("%s: model stores frame %0d for the express stream of port %0d", phase,
                        verdicts[p].frame_id, p));
        if (verdicts[p].copies.size() != 1) return;
      end
      copy = verdicts[e].copies[0];
      if (request) board.withdraw(copy);

      // Send the preemptable frame of a late try
      if (late) begin
        while (cycle < open_exact - OPENING_LATE_LEAD) @(tick);
        pmac = send(source, 0, frame_of(station(5900 + e), station(5950 + source),
                                        {ctag(pcp_of(e, OPENING_PMAC_CLASS), 1)}, 60));
        check(pmac.copies.size() == 1 && pmac.copies[0].stream == 2 * e + 1, $sformatf(
              "%s: model sends frame %0d to the preemptable stream of port %0d", phase,
              pmac.frame_id, e));
        if (pmac.copies.size() != 1) return;
      end

      // Raise the request so that it rises in the planned cycle
      if (request) begin
        while (cycle < open_exact + offset - write_latency - 3) @(tick);
        opening_reset(e, open_exact + offset - write_latency, phase, rise);
      end
      while (cycle < open_exact + 200) @(tick);
      drain(600);
      expect_delivered(phase);

      // Opening on gate_state, and the request against it
      open_cycle = gate_cycle(e, OPENING_CLASS, 1, open_exact - 40, open_exact + 40);
      check(open_cycle == open_exact, $sformatf(
            "%s: class %0d opened in cycle %0d on gate_state, time base gives %0d", phase,
            OPENING_CLASS, open_cycle, open_exact));
      for (int p = 0; p < num_ports; p++) begin
        wts_frame seen = verdicts[p].copies[0].seen;
        if (p == e && request) continue;
        if (seen == null) continue;
        if (seen.valid_cycle - open_exact > worst) worst = seen.valid_cycle - open_exact;
        if (!request)
          check(seen.valid_cycle - open_exact <= HELD_START_BOUND, $sformatf(
                "%s: port %0d frame %0d started %0d cycles after the opening, a held copy starts within %0d",
                phase, p, verdicts[p].frame_id, seen.valid_cycle - open_exact,
                HELD_START_BOUND));
      end
      if (late && pmac.copies[0].seen != null)
        check(pmac.copies[0].seen.last_cycle < open_exact - OPENING_LATE_LEAD / 2, $sformatf(
              "%s: preemptable frame %0d sent by cycle %0d, long before the opening", phase,
              pmac.frame_id, pmac.copies[0].seen.last_cycle));
      if (!request) begin
        note($sformatf("%s: every port started its frame, the last %0d cycles after the opening",
                       phase, worst));
        return;
      end
      check(rise - open_exact == offset, $sformatf(
            "%s: request of port %0d rose in cycle %0d, %0d cycles from the opening, planned %0d",
            phase, e, rise, rise - open_exact, offset));

      // Sort the frames of port e into the whole copy, the cut copy and strays
      foreach (board.unmatched[f]) begin
        wts_frame frame = board.unmatched[f];
        if (frame.stream == 2 * e && !frame.err && whole + cut == 0 &&
            wts_scoreboard::same(copy.data, frame.data)) begin
          whole++;
          copy.seen = frame;
        end else if (frame.stream == 2 * e && whole + cut == 0 && reset_cut_of(copy, frame)) begin
          cut++;
          copy.seen = frame;
        end else begin
          strays++;
          check(0, $sformatf("%s: tx stream %0d sent a frame that is no copy: %s", phase,
                             frame.stream, reset_stray_text(frame, {copy})));
        end
      end
      board.unmatched = {};
      board.collect_unmatched = 0;

      // The copy counts exactly once, as sent or as dropped
      opening_counts(e, source, counts_after);
      foreach (change[i]) change[i] = counts_after[i] - counts_before[i];
      sent_frames = change[0] - ((pmac != null && pmac.copies[0].seen != null) ? 1 : 0);
      if (whole != 0) outcome = "whole";
      else if (cut != 0) outcome = $sformatf("cut after %0d bytes", copy.seen.data.size() - 1);
      else outcome = "missing";
      $display("PORT_RESET_OPENING ports=%0d port=%0d dequeue=%s offset=%0d length=%0d frame=%s TX_FRAMES=%0d TX_ERRORS=%0d TX_DISCARDS=%0d QUEUE_DROP=%0d",
               num_ports, e, late ? string'("last") : string'("any"), rise - open_exact,
               copy.data.size(), outcome, sent_frames, change[1], change[2], change[3]);
      check(sent_frames + change[1] + change[2] + change[3] == 1, $sformatf(
            "%s: frame %0d to port %0d %s, counted %0d times: TX_FRAMES +%0d, TX_ERRORS +%0d, TX_DISCARDS +%0d, QUEUE_DROP[%0d] +%0d",
            phase, copy.frame_id, e, outcome, sent_frames + change[1] + change[2] + change[3],
            sent_frames, change[1], change[2], OPENING_CLASS, change[3]));
      check(sent_frames == whole && change[1] == cut, $sformatf(
            "%s: %0d whole and %0d cut frames on port %0d, TX_FRAMES +%0d and TX_ERRORS +%0d",
            phase, whole, cut, e, sent_frames, change[1]));
      check(change[4] == 0, $sformatf("%s: DROP[PORT_FLUSH] of port %0d +%0d, a copy drop", phase,
                                      source, change[4]));

      // Follow the outcome in the expected counters
      if (whole == 0) begin
        model.tx_frames[e]--;
        model.tx_octets[e] -= copy.data.size() + FCS_BYTES;
      end
      if (cut != 0) model.tx_errors[e]++;
      model.queue_drops[e][OPENING_CLASS] += int'(change[3]);
      model.drops[source][WTS_DROP_PORT_FLUSH] += int'(change[4]);
    endtask

    // Requests rising from a few cycles before to a few after the opening, on several ports, with
    // the port's class 7 dequeue in the place the round-robin gives it and behind every other
    // port, after a control try on each port
    task test_port_reset_opening();
      int ports[$];
      wts_gate_list lists[MAX_PORTS];
      longint from;
      longint rise;
      int write_latency;
      time_log.clear();
      time_log.recording = 1;
      wait_init();

      // Ports whose dequeues come early and late in the round of the opening
      if (num_ports > fast_port_base + 2) ports = '{0, 5, fast_port_base, num_ports - 1};
      else ports = '{0, 1, fast_port_base, num_ports - 1};

      // Cycles from a PORT_RESET write to the rise of the request, on an idle port
      begin
        longint at = cycle + 4;
        opening_reset(ports[0], at, "calibration", rise);
        write_latency = int'(rise - at);
      end
      note($sformatf("a PORT_RESET write raised in cycle c raises the request in cycle c + %0d",
                     write_latency));
      check(write_latency > 0 && write_latency < 20, $sformatf(
            "request rose %0d cycles after the write was raised", write_latency));

      opening_setup(lists, from);
      foreach (ports[i]) begin
        int e = ports[i];
        opening_try(e, 0, 1, 0, write_latency, lists[e], $sformatf("port %0d control", e));
        for (int late = 0; late <= 1; late++)
          for (int offset = OPENING_OFFSET_LOW; offset <= OPENING_OFFSET_HIGH; offset++)
            opening_try(e, 1, 1'(late), offset, write_latency, lists[e], $sformatf(
                        "port %0d%s offset %0d", e, late ? string'(" last dequeue") : string'(""),
                        offset));
      end

      // Gates of every port against the list model, then stop the lists
      for (int p = 0; p < num_ports; p++) held_teardown(p, from);
      final_checks();
    endtask

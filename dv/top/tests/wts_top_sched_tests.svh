// Gate control list, guard band and shaper tests

    wts_gate_model gate_models[MAX_PORTS];
    bit feeding;

    function logic [19:0] tas_reg(input int p, input logic [11:0] offset);
      return WTS_WIN_TAS + 20'(p * WTS_TAS_PORT_STRIDE) + 20'(offset);
    endfunction

    // Whole nanoseconds of the last recorded cycle
    function longint latest_ns();
      return time_log.nanoseconds(cycle - 1);
    endfunction

    function wts_gate_list gate_list(input bit [7:0] gates[$], input longint intervals[$],
                                     input longint cycle_time, input longint extension);
      wts_gate_list list = new();
      foreach (gates[i]) list.entries.push_back('{gates: gates[i], interval: intervals[i]});
      list.cycle_time = cycle_time;
      list.extension = extension;
      return list;
    endfunction

    task gate_entry_write(input int p, input int entry, input bit [7:0] gates,
                          input longint interval);
      logic [127:0] data = '0;
      data[WTS_TAS_ENTRY_GATES_LSB+:8] = gates;
      data[WTS_TAS_ENTRY_OP_LSB+:2] = WTS_TAS_OP_SET;
      data[WTS_TAS_ENTRY_INTERVAL_LSB+:32] = 32'(interval);
      table_expect_ok(WTS_TBL_GATE_LIST, WTS_TBL_OP_WRITE, p * WTS_TAS_LIST_DEPTH + entry, data,
                      $sformatf("port %0d gate entry %0d write", p, entry));
    endtask

    // Wait until a request now would put R + 2000 ns inside a window of the phase of base
    task wait_phase(input longint base, input longint cycle_time, input longint low,
                    input longint high);
      longint phase;
      do begin
        @(tick);
        phase = (latest_ns() + TAS_SETUP_NS + 100 - base) % cycle_time;
        if (phase < 0) phase += cycle_time;
      end while (phase < low || phase > high);
    endtask

    // Write the admin list and registers, request the change and predict its change time
    task gate_change(input int p, input wts_gate_list list, input longint base,
                     input string what, input longint phase_low = -1,
                     input longint phase_high = -1);
      longint requested;
      longint answered;
      longint first;
      longint last;
      logic [31:0] status;
      logic [31:0] words[3];
      int polls = 0;
      if (gate_models[p] == null) gate_models[p] = new();
      foreach (list.entries[i]) gate_entry_write(p, i, list.entries[i].gates, list.entries[i].interval);
      reg_write(tas_reg(p, WTS_TAS_REG_ADMIN_LIST_LEN), 32'(list.entries.size()));
      reg_write(tas_reg(p, WTS_TAS_REG_ADMIN_CYCLE_TIME), 32'(list.cycle_time));
      reg_write(tas_reg(p, WTS_TAS_REG_ADMIN_CYCLE_EXT), 32'(list.extension));
      reg_write(tas_reg(p, WTS_TAS_REG_ADMIN_BASE_NS), 32'(base % 2000000));
      reg_write(tas_reg(p, WTS_TAS_REG_ADMIN_BASE_SEC_LO), 32'(base / 2000000));
      reg_write(tas_reg(p, WTS_TAS_REG_ADMIN_BASE_SEC_HI), 0);

      // The request time is the lead time of the cycle the write reaches the unit
      if (phase_low >= 0) wait_phase(base, list.cycle_time, phase_low, phase_high);
      requested = cycle;
      reg_write(tas_reg(p, WTS_TAS_REG_GATE_CTRL),
                32'((1 << WTS_TAS_GATE_CTRL_ENABLE) | (1 << WTS_TAS_GATE_CTRL_CONFIG_CHANGE)));
      answered = cycle;
      wait_cycles(12);
      first = wts_gate_model::change_time(time_log.nanoseconds(requested + WTS_PTP_LEAD), base,
                                          list.cycle_time);
      last = wts_gate_model::change_time(time_log.nanoseconds(answered + WTS_PTP_LEAD), base,
                                         list.cycle_time);
      check(first == last, $sformatf("%s: change time %0d or %0d ns, the test must not straddle a boundary",
                                     what, first, last));
      list.start = first;
      list.setup = time_log.nanoseconds(answered + WTS_PTP_LEAD) + TAS_SETUP_NS;
      gate_models[p].lists.push_back(list);
      begin
        longint skipped = gate_models[p].skipped_start(gate_models[p].lists.size() - 2);
        list.setup = time_log.nanoseconds(requested + WTS_PTP_LEAD) + TAS_SETUP_NS;
        check(skipped == gate_models[p].skipped_start(gate_models[p].lists.size() - 2),
              $sformatf("%s: the skipped cycle start does not depend on the write cycle", what));
        note($sformatf("%s: change at %0d ns, base %0d ns, request near %0d ns%s", what, first,
                       base, time_log.nanoseconds(requested + WTS_PTP_LEAD),
                       skipped >= 0 ? $sformatf(", old cycle start %0d ns skipped", skipped) : ""));
      end

      // CHANGE_TIME once it is known
      do begin
        reg_read(tas_reg(p, WTS_TAS_REG_STATUS), status);
        polls++;
      end while (!status[WTS_TAS_STATUS_CHANGE_KNOWN] && status[WTS_TAS_STATUS_CONFIG_PENDING] &&
                 polls < 200);
      if (status[WTS_TAS_STATUS_CHANGE_KNOWN]) begin
        reg_read(tas_reg(p, WTS_TAS_REG_CHANGE_TIME_NS), words[0]);
        reg_read(tas_reg(p, WTS_TAS_REG_CHANGE_TIME_SEC_LO), words[1]);
        reg_read(tas_reg(p, WTS_TAS_REG_CHANGE_TIME_SEC_HI), words[2]);
        check(longint'(words[1]) * 2000000 + longint'(words[0]) == first && words[2] == 0,
              $sformatf("%s: CHANGE_TIME %0d.%09d s, expected %0d ns", what, words[1], words[0],
                        first));
      end else begin
        check(latest_ns() >= first, $sformatf("%s: STATUS %02x without CHANGE_KNOWN before %0d ns",
                                              what, status, first));
      end
    endtask

    // gate_state of a port against its model in every recorded cycle of a span
    task check_gates(input int p, input longint from, input longint to, input string what);
      int mismatches = 0;
      int compared = 0;
      for (longint c = from; c <= to; c++) begin
        bit [7:0] expected;
        bit [7:0] seen;
        if (!time_log.time_at.exists(c) || !time_log.gates_at.exists(c)) continue;
        expected = (gate_models[p] == null) ? 8'hFF : gate_models[p].state(time_log.nanoseconds(c));
        seen = time_log.gates_at[c][8*p+:8];
        compared++;
        if (seen != expected) begin
          mismatches++;
          if (mismatches <= 8)
            check(0, $sformatf("%s: port %0d cycle %0d at %0d ns: gate_state %02x, model %02x", what,
                               p, c, time_log.nanoseconds(c), seen, expected));
        end
      end
      check(mismatches == 0 && compared > 0, $sformatf(
            "%s: port %0d gate_state matched the model in %0d of %0d cycles", what, p,
            compared - mismatches, compared));
      if (p == 0 || gate_models[p] != null)
        note($sformatf("%s: port %0d gate_state compared in %0d cycles, %0d mismatches", what, p,
                       compared, mismatches));
    endtask

    // Every copy of a class left while its gate was open shortly before or in the cycle of its
    // first word
    task check_closed_classes(input int p, input int window, input string what);
      int checked = 0;
      foreach (board.matched[i]) begin
        wts_copy copy = board.matched[i];
        bit open = 0;
        if (copy.port != p || copy.seen == null) continue;
        for (longint c = copy.seen.valid_cycle - window; c <= copy.seen.valid_cycle; c++) begin
          if (time_log.gates_at.exists(c) && time_log.gates_at[c][8*p+copy.tc]) open = 1;
        end
        checked++;
        check(open, $sformatf("%s: frame %0d of class %0d started in cycle %0d with its gate closed",
                              what, copy.frame_id, copy.tc, copy.seen.valid_cycle));
      end
      note($sformatf("%s: %0d frames on port %0d started with their gates open", what, checked, p));
    endtask

    // A frame of a gated express class must fit before its gate closes
    task check_guard_band(input int p, input int tc, input int window, input string what);
      int checked = 0;
      real ns_per_byte = 8000.0 / real'(port_mbps[p]);
      foreach (board.matched[i]) begin
        wts_copy copy = board.matched[i];
        wts_frame ingress;
        bit fits = 0;
        longint length;
        longint duration;
        if (copy.port != p || copy.tc != tc || copy.seen == null) continue;
        ingress = sent[copy.frame_id];
        length = ingress.data.size();
        if (length + FCS_BYTES < 64) length = 60;
        duration = longint'($ceil(real'(length + FCS_BYTES + WIRE_OVERHEAD) * ns_per_byte));
        for (longint c = copy.seen.valid_cycle - window; c <= copy.seen.valid_cycle; c++) begin
          longint at;
          if (!time_log.gates_at.exists(c) || !time_log.gates_at[c][8*p+tc]) continue;
          at = time_log.nanoseconds(c);
          if (at + duration <= gate_models[p].next_close(tc, at, 200000)) fits = 1;
        end
        checked++;
        check(fits, $sformatf("%s: frame %0d of %0d bytes started in cycle %0d at %0d ns and does not fit before %0d ns",
                              what, copy.frame_id, length, copy.seen.valid_cycle,
                              time_log.nanoseconds(copy.seen.valid_cycle),
                              gate_models[p].next_close(tc, time_log.nanoseconds(copy.seen.valid_cycle) - 1000,
                                                        200000)));
      end
      note($sformatf("%s: guard band checked on %0d frames of class %0d", what, checked, tc));
    endtask

    // Keep a receive stream busy with frames of the given priorities until told to stop
    task feed(input int p, input bit [47:0] da, input int pcps[$], input int low, input int high);
      int k = 0;
      while (feeding) begin
        if (rx_pending[2*p].size() < 2) begin
          bit [31:0] tags[$];
          tags.push_back(ctag(pcps[k%pcps.size()], 1));
          void'(send(p, 0, frame_of(da, station(2600 + p), tags, $urandom_range(low, high))));
          k++;
        end
        @(tick);
      end
    endtask

    // Gate transitions to the cycle across two switchovers and rate changes of 200 ppm
    task test_gate_list();
      int g = fast_port_base + 1;
      int source = fast_port_base;
      bit [47:0] target = station(2500);
      wts_gate_list list;
      longint base;
      longint checked_from;
      longint checked_to;
      logic [31:0] value;
      time_log.clear();
      time_log.recording = 1;
      wait_init();
      mac_insert(1, target, 12'(1 << g), 1);
      set_addend(WTS_ADDEND_NOMINAL + WTS_ADDEND_NOMINAL / 5000);
      wait_cycles(20);
      checked_from = cycle;
      rx_gap_cycles[2*source] = 60;
      feeding = 1;
      fork
        feed(source, target, '{2, 5}, 180, 220);
      join_none

      // A list whose last entry falls past the cycle end, with the base time ahead
      note("first list with its base time ahead");
      list = gate_list('{8'hFB, 8'hDF, 8'h01, 8'hFF, 8'h24, 8'h00},
                       '{3000, 2000, 1000, 10, 2000, 500}, 7000, 0);
      base = ((latest_ns() + 40000) / 1000) * 1000;
      gate_change(g, list, base, "first list");
      while (latest_ns() < base + 3 * 7000) @(tick);
      set_addend(WTS_ADDEND_NOMINAL - WTS_ADDEND_NOMINAL / 5000);
      while (latest_ns() < base + 6 * 7000) @(tick);

      // A change with its base time in the past is moved on by whole cycles
      note("second list with its base time in the past and an extension");
      list = gate_list('{8'h04, 8'h20, 8'hFF, 8'h00}, '{1500, 1500, 1000, 1000}, 5000, 2500);
      base = 1234;
      gate_change(g, list, base, "second list", 2000, 3000);
      reg_read(tas_reg(g, WTS_TAS_REG_CHANGE_ERRORS), value);
      check(value == 1, $sformatf("CHANGE_ERRORS %0d after a past base time, expected 1", value));
      while (latest_ns() < gate_models[g].lists[1].start + 8 * 5000) @(tick);

      // A base time ahead that falls in the middle of a running cycle
      note("third list starting in the middle of a cycle");
      list = gate_list('{8'hDB, 8'hFF}, '{1700, 1300}, 3000, 0);
      base = latest_ns() + 9000 + 1234;
      gate_change(g, list, base, "third list");
      while (latest_ns() < gate_models[g].lists[2].start + 6 * 3000) @(tick);
      reg_read(tas_reg(g, WTS_TAS_REG_OPER_CYCLE_TIME), value);
      check(value == 3000, $sformatf("OPER_CYCLE_TIME %0d after the third list", value));
      reg_read(tas_reg(g, WTS_TAS_REG_CHANGE_ERRORS), value);
      check(value == 1, $sformatf("CHANGE_ERRORS %0d after the third list, expected 1", value));
      reg_read(WTS_WIN_GLOBAL + 20'(WTS_REG_IRQ_STATUS), value);
      check(value[WTS_IRQ_TAS_CHANGE], $sformatf("IRQ_STATUS.TAS_CHANGE set: %03x", value));

      // Stop the traffic, then the list
      feeding = 0;
      wait_rx_idle(3000);
      checked_to = cycle;
      reg_write(tas_reg(g, WTS_TAS_REG_GATE_CTRL), 0);
      rx_gap_cycles[2*source] = 0;
      drain();
      expect_delivered("gate lists");
      check_gates(g, checked_from, checked_to, "gate lists");
      for (int p = 0; p < num_ports; p++)
        if (p != g) check_gates(p, checked_from, checked_to, "ports without a list");
      check_closed_classes(g, 48, "gate lists");
      begin
        longint increments[longint];
        foreach (time_log.increment_at[c]) if (c > checked_from) increments[time_log.increment_at[c]] = 1;
        check(increments.num() == 2 && increments.exists(WTS_ADDEND_NOMINAL + WTS_ADDEND_NOMINAL / 5000) &&
                  increments.exists(WTS_ADDEND_NOMINAL - WTS_ADDEND_NOMINAL / 5000),
              $sformatf("time base increments took exactly the two programmed addends (%0d values)",
                        increments.num()));
      end
      final_checks();
    endtask

    // Grant cycles of a backlogged shaped class, from the credit rules, relative to the first
    function void shaper_grants(input longint slope, input int charges[$], output longint grants[$]);
      longint credit = 0;
      longint at = 0;
      grants = {0};
      for (int k = 1; k < charges.size(); k++) begin
        longint next = at + 5;
        longint c = credit + 4 * slope - longint'(charges[k-1]) * (longint'(1) << 20);
        while (c < 0) begin
          c += slope;
          next++;
        end
        at = next;
        credit = c + slope;
        grants.push_back(at);
      end
    endfunction

    function int wire_charge(input int stored);
      return ((stored + FCS_BYTES < 64) ? 64 : stored + FCS_BYTES) + WIRE_OVERHEAD;
    endfunction

    // Copies of one class to a port, in the order they left
    function void class_copies(input int p, input int tc, input int first, output wts_copy copies[$]);
      copies = {};
      for (int i = first; i < board.matched.size(); i++)
        if (board.matched[i].port == p && board.matched[i].tc == tc) copies.push_back(board.matched[i]);
    endfunction

    // Credit-based shaper rates against the credit arithmetic
    task test_cbs();
      int e = fast_port_base + 1;
      int source = fast_port_base;
      int bulk = fast_port_base + 2;
      bit [47:0] target = station(2700);
      longint slope_high = longint'(1) << 19;
      longint slope_low = longint'(1) << 18;
      int first;
      wts_copy copies[$];
      int charges[$];
      longint grants[$];
      wait_init();
      mac_insert(1, target, 12'(1 << e), 1);
      reg_write(class_reg(e, 3, WTS_REG_CLASS_IDLE_SLOPE), 32'(slope_high));

      note("one backlogged class at 1.536 Gb/s");
      first = board.matched.size();
      for (int k = 0; k < 24; k++)
        void'(send(source, 0, frame_of(target, station(2701), {ctag(3, 1)}, 300 + 8 * (k % 5))));
      drain();
      expect_delivered("one shaped class");
      class_copies(e, 3, first, copies);
      charges = {};
      foreach (copies[k]) charges.push_back(wire_charge(sent[copies[k].frame_id].data.size()));
      shaper_grants(slope_high, charges, grants);
      begin
        longint worst = 0;
        foreach (copies[k]) begin
          longint seen = copies[k].seen.valid_cycle - copies[0].seen.valid_cycle;
          check(seen >= grants[k] - 3 && seen <= grants[k] + 3, $sformatf(
                "shaped frame %0d first word %0d cycles after the first, credit model %0d", k, seen,
                grants[k]));
          if (seen - grants[k] > worst || grants[k] - seen > worst)
            worst = (seen > grants[k]) ? seen - grants[k] : grants[k] - seen;
        end
        note($sformatf("%0d shaped frames within %0d cycles of the credit model", copies.size(),
                       worst));
      end

      // Two shaped classes above a saturating best-effort class
      note("classes 5 and 3 shaped over a saturating class 1");
      reg_write(class_reg(e, 5, WTS_REG_CLASS_IDLE_SLOPE), 32'(slope_low));
      first = board.matched.size();
      for (int k = 0; k < 40; k++)
        void'(send(bulk, 0, frame_of(target, station(2702), {ctag(1, 1)}, 1000)));
      for (int k = 0; k < 20; k++) begin
        void'(send(source, 0, frame_of(target, station(2701), {ctag(3, 1)}, 200 + 16 * (k % 7))));
        if (k < 12) void'(send(source, 0, frame_of(target, station(2701), {ctag(5, 1)}, 300)));
      end
      drain(3000, 600000);
      expect_delivered("shaped and best effort");
      for (int j = 0; j < 2; j++) begin
        int tc = (j == 0) ? 3 : 5;
        longint slope = (tc == 3) ? slope_high : slope_low;
        real expected = 0;
        longint span;
        class_copies(e, tc, first, copies);
        for (int k = 0; k + 1 < copies.size(); k++)
          expected += real'(wire_charge(sent[copies[k].frame_id].data.size())) * 1048576.0 / real'(slope);
        span = copies[copies.size()-1].seen.valid_cycle - copies[0].seen.valid_cycle;
        note($sformatf("class %0d: %0d frames over %0d cycles, credit arithmetic %0.0f cycles", tc,
                       copies.size(), span, expected));
        check(copies.size() > 1 && real'(span) >= expected - 600.0 && real'(span) <= expected + 600.0,
              $sformatf("class %0d: %0d frames over %0d cycles, credit arithmetic %0.0f cycles", tc,
                        copies.size(), span, expected));
      end

      note("an idle class keeps no credit");
      reg_write(class_reg(e, 5, WTS_REG_CLASS_IDLE_SLOPE), 0);
      wait_cycles(5000);
      first = board.matched.size();
      void'(send(source, 0, frame_of(target, station(2701), {ctag(3, 1)}, 300)));
      void'(send(source, 0, frame_of(target, station(2701), {ctag(3, 1)}, 300)));
      drain();
      expect_delivered("after idle");
      class_copies(e, 3, first, copies);
      if (copies.size() == 2)
        check(copies[1].seen.valid_cycle - copies[0].seen.valid_cycle >= 640, $sformatf(
              "second frame after idle waits for credit: %0d cycles",
              copies[1].seen.valid_cycle - copies[0].seen.valid_cycle));
      final_checks();
    endtask

    // A short class maximum SDU on a cut-through port stores the frame, and guard bands hold
    task test_ct_small_sdu();
      int g = fast_port_base + 1;
      int source = fast_port_base;
      bit [47:0] target = station(2800);
      wts_verdict verdict;
      wts_gate_list list;
      longint base;
      longint checked_from;
      int first;
      time_log.clear();
      time_log.recording = 1;
      wait_init();
      checked_from = cycle;
      set_port_bit(source, WTS_PORT_CTRL_CUT_THROUGH, 1);
      set_port_bit(g, WTS_PORT_CTRL_CUT_THROUGH, 1);
      mac_insert(1, target, 12'(1 << g), 1);
      set_class_max_sdu(g, 0, 256);

      note("class 7 without a maximum SDU is cut through, class 0 with 256 bytes is stored");
      verdict = send(source, 0, frame_of(target, station(2801), {ctag(7, 1)}, 1000));
      check(verdict.cut_through, "model cuts the class 7 frame through");
      wait_rx_idle(600);
      verdict = send(source, 0, frame_of(target, station(2801), untagged, 1000));
      check(!verdict.cut_through && verdict.queue_drops == 1, "model stores and drops the 1000-byte class 0 frame");
      wait_rx_idle(600);
      verdict = send(source, 0, frame_of(target, station(2801), untagged, 250));
      check(!verdict.cut_through, "model stores the 250-byte class 0 frame");
      drain();
      expect_delivered("cut-through rule");
      foreach (board.matched[i]) begin
        wts_copy copy = board.matched[i];
        wts_frame ingress = sent[copy.frame_id];
        if (copy.cut_through)
          check(copy.seen.valid_cycle - ingress.byte64_cycle <= CUT_THROUGH_BUDGET &&
                    copy.seen.valid_cycle < ingress.last_cycle,
                $sformatf("class 7 frame %0d cut through, first word %0d cycles after byte 64",
                          copy.frame_id, copy.seen.valid_cycle - ingress.byte64_cycle));
        else
          check(copy.seen.valid_cycle > ingress.last_cycle, $sformatf(
                "class 0 frame %0d stored, first word after its ingress ended", copy.frame_id));
      end

      // Class 0 open for 3 us of every 5 us, kept busy so a frame waits at every close
      note("class 0 behind a gate, frames of up to 256 bytes and one of 1500 bytes");
      list = gate_list('{8'hFF, 8'hFE}, '{3000, 2000}, 5000, 0);
      base = ((latest_ns() + 30000) / 1000) * 1000;
      gate_change(g, list, base, "class 0 gate");
      first = board.matched.size();
      feeding = 1;
      fork
        feed(source, target, '{0}, 100, 256);
      join_none
      while (latest_ns() < base + 5000 * 8) @(tick);
      void'(send(source, 0, frame_of(target, station(2801), {ctag(0, 1)}, 1500)));
      while (latest_ns() < base + 5000 * 10) @(tick);
      feeding = 0;
      wait_rx_idle(2000);
      drain(3000, 300000);
      expect_delivered("class 0 behind its gate");
      check_gates(g, checked_from, cycle - 1, "class 0 gate");
      check_closed_classes(g, 48, "class 0 gate");
      check_guard_band(g, 0, 48, "class 0 gate");
      for (int i = first; i < board.matched.size(); i++) begin
        wts_copy copy = board.matched[i];
        if (copy.port == g)
          check(!copy.cut_through && copy.seen.valid_cycle > sent[copy.frame_id].last_cycle,
                $sformatf("class 0 frame %0d stored and forwarded", copy.frame_id));
      end
      reg_write(tas_reg(g, WTS_TAS_REG_GATE_CTRL), 0);
      final_checks();
    endtask

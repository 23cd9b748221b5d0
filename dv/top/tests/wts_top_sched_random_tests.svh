// Random gate control lists under random traffic

    // An express frame that fits at an idle express stream must have a first word valid within
    // this many cycles. The fit is judged with a margin of the bound itself, so the frame still
    // fits in every decision cycle up to the bound, plus the 8 words that the MAC may take ahead
    // of its line rate.
    localparam int LIVENESS_BOUND = 128;
    localparam longint LIVENESS_BOUND_NS = 334;
    localparam longint START_LATENCY_NS = 100;
    localparam int EDIT_BYTES = 10;
    localparam int MAC_LEAD_BYTES = 64;
    // A stored frame is judged from this many cycles after its last ingress word
    localparam int ENQUEUE_CYCLES = 64;
    localparam int PENDING_LIMIT = 6;
    localparam longint NEVER_CLOSES = 64'h7FFF_FFFF_FFFF_FFFF;
    localparam longint TRACKER_HORIZON_NS = 65536;

    int random_source[MAX_PORTS];
    bit random_feeding;
    wts_copy random_copies[$];
    int random_offered[MAX_PORTS];
    int random_dropped[MAX_PORTS];
    int random_list_count[MAX_PORTS];
    longint random_gates_off[MAX_PORTS];

    // Express copies discarded above OPER_MAX_SDU, and those whose grant may fall under a list
    // that keeps them or under one that discards them
    int random_discarded[MAX_PORTS][8];
    // Stored copies above CLASS_MAX_SDU, which the switch discards at the head as well
    int random_sdu_drops[MAX_PORTS][8];
    int random_either[MAX_PORTS];
    // Earliest time in ns at which each discarded copy can have left its queue
    longint random_gone_ns[longint];
    // A new list's window limits apply a few cycles after its change time
    localparam longint LIMIT_SWITCH_NS = 20;
    localparam int PLANNED_CUT_THROUGH = 1996;

    // Times in ns from which the guard band is judged, the cycles from each change request
    // until its change time is known, and the times of the tracker restarts
    longint judge_from[MAX_PORTS];
    longint judge_to[MAX_PORTS];
    longint quiet_from[MAX_PORTS][$];
    longint quiet_to[MAX_PORTS][$];
    longint restart_ns[MAX_PORTS][$];
    // Share of the tracker's catch-up rate after a restart that the test allows, in quarters
    localparam longint TRACKER_RATE_QUARTERS = 3;
    // Cycles after CHANGE_KNOWN in which no express class fits
    localparam int KNOWN_SETTLE_CYCLES = 8;

    // Gate changes of the model, and the open spans of each class with their close
    longint line_at[MAX_PORTS][$];
    bit [7:0] line_gates[MAX_PORTS][$];
    longint open_from[MAX_PORTS][8][$];
    longint open_close[MAX_PORTS][8][$];

    // Per cycle from the first judged cycle
    longint cycle_base;
    longint cycle_times[];
    bit express_busy[MAX_PORTS][];
    bit express_end[MAX_PORTS][];
    longint express_starts[MAX_PORTS][$];

    // Gate pattern of one class over a list of count entries
    function void class_pattern(input int count, input int kind, ref bit open[$]);
      open = {};
      case (kind)
        0: repeat (count) open.push_back(1);
        1: repeat (count) open.push_back(0);

        // Closed in one short run only, so its close lies far ahead elsewhere
        2: begin
          int run = $urandom_range(1, (count < 8) ? 1 : 4);
          int at = $urandom_range(0, count - 1);
          for (int i = 0; i < count; i++)
            open.push_back(!((i - at + count) % count < run));
        end

        // Long open runs between short closed runs
        3: begin
          bit state = $urandom_range(0, 1);
          while (open.size() < count) begin
            int run = state ? $urandom_range(3, 60) : $urandom_range(1, 10);
            repeat (run) if (open.size() < count) open.push_back(state);
            state = !state;
          end
        end
        default: repeat (count) open.push_back($urandom_range(0, 9) < 6);
      endcase
    endfunction

    function string kind_name(input int kind);
      case (kind)
        0: return "open";
        1: return "closed";
        2: return "far";
        3: return "runs";
        default: return "mixed";
      endcase
    endfunction

    // Random list with a class open in every entry, one closed in every entry and one whose
    // close lies far ahead, the other classes random
    function wts_gate_list random_list(input int count, input longint shortest,
                                       input longint longest, input bit short_entries,
                                       output string kinds);
      bit [7:0] gates[$];
      longint intervals[$];
      int ops[$];
      int kind[8];
      longint total = 0;
      longint cycle_time;
      wts_gate_list list;
      int always_open = $urandom_range(0, 7);
      int always_closed = (always_open + $urandom_range(1, 7)) % 8;
      int far_close = (always_closed + $urandom_range(1, 6)) % 8;
      if (far_close == always_open) far_close = (far_close + 1) % 8;
      if (far_close == always_closed) far_close = (far_close + 1) % 8;
      foreach (kind[tc]) kind[tc] = (count < 8) ? (($urandom_range(0, 1) == 0) ? 2 : 4) :
                                     $urandom_range(2, 4);
      kind[always_open] = 0;
      kind[always_closed] = 1;
      kind[far_close] = 2;

      // Gates entry by entry from the class patterns
      repeat (count) gates.push_back(8'h00);
      foreach (kind[tc]) begin
        bit open[$];
        class_pattern(count, kind[tc], open);
        foreach (open[i]) gates[i][tc] = open[i];
      end
      for (int i = 0; i < count; i++) begin
        longint interval;
        if (short_entries)
          interval = ($urandom_range(0, 9) == 0) ? longint'($urandom_range(
              int'(TAS_MIN_INTERVAL), 300)) : 100;
        else interval = longint'($urandom_range(int'(shortest), int'(longest)));
        intervals.push_back(interval);
        ops.push_back(0);
        total += (interval < TAS_MIN_INTERVAL) ? TAS_MIN_INTERVAL : interval;
      end

      // Cycle time exact, truncating the last entries or extending the last state
      case ($urandom_range(0, 2))
        0: cycle_time = total;
        1: cycle_time = total - (total * $urandom_range(1, 15)) / 100;
        default: cycle_time = total + (total * $urandom_range(1, 25)) / 100;
      endcase
      if (cycle_time < TAS_MIN_INTERVAL) cycle_time = TAS_MIN_INTERVAL;
      list = sched_list(gates, intervals, ops, cycle_time);
      kinds = "";
      foreach (kind[tc]) kinds = {kinds, $sformatf(" %0d %s", tc, kind_name(kind[tc]))};
      return list;
    endfunction

    // Write the admin list, then request the change with its base time a lead ahead
    task random_change(input int p, input wts_gate_list list, input longint lead,
                       input longint extension, input string what);
      longint requested;
      longint answered;
      longint first;
      longint last;
      longint base;
      logic [31:0] status;
      int polls = 0;
      if (gate_models[p] == null) begin
        gate_models[p] = new();
        epoch_models[p].push_back(gate_models[p]);
        epoch_cycles[p].push_back(0);
      end
      list.extension = extension;
      foreach (list.entries[i])
        sched_entry_write(p, i, list.entries[i].gates, list.op(i), list.entries[i].interval);
      base = latest_ns() + lead + longint'($urandom_range(0, 999));
      reg_write(tas_reg(p, WTS_TAS_REG_ADMIN_LIST_LEN), 32'(list.entries.size()));
      reg_write(tas_reg(p, WTS_TAS_REG_ADMIN_CYCLE_TIME), 32'(list.cycle_time));
      reg_write(tas_reg(p, WTS_TAS_REG_ADMIN_CYCLE_EXT), 32'(list.extension));
      reg_write(tas_reg(p, WTS_TAS_REG_ADMIN_BASE_NS), 32'(base % NS_PER_SECOND));
      reg_write(tas_reg(p, WTS_TAS_REG_ADMIN_BASE_SEC_LO), 32'(base / NS_PER_SECOND));
      reg_write(tas_reg(p, WTS_TAS_REG_ADMIN_BASE_SEC_HI), 0);

      // Request the change, the base time well ahead of the setup time
      requested = cycle;
      reg_write(tas_reg(p, WTS_TAS_REG_GATE_CTRL),
                32'((1 << WTS_TAS_GATE_CTRL_ENABLE) | (1 << WTS_TAS_GATE_CTRL_CONFIG_CHANGE)));
      answered = cycle;
      wait_cycles(12);
      first = wts_gate_model::change_time(time_log.nanoseconds(requested + WTS_PTP_LEAD), base,
                                          list.cycle_time);
      last = wts_gate_model::change_time(time_log.nanoseconds(answered + WTS_PTP_LEAD), base,
                                         list.cycle_time);
      check(first == base && last == base, $sformatf(
            "%s: change time %0d or %0d ns, base %0d ns ahead of the setup time", what, first,
            last, base));
      list.start = first;
      list.base_time = base;
      list.setup = time_log.nanoseconds(answered + WTS_PTP_LEAD) + TAS_SETUP_NS;
      gate_models[p].lists.push_back(list);

      // Wait for CHANGE_KNOWN and check CHANGE_TIME
      do begin
        reg_read(tas_reg(p, WTS_TAS_REG_STATUS), status);
        polls++;
      end while (!status[WTS_TAS_STATUS_CHANGE_KNOWN] && polls < 200);

      // No express class fits from the request until the change time has been known for a few
      // cycles, and the tracker starts again from the running entry at the request
      wait_cycles(KNOWN_SETTLE_CYCLES + 1);
      quiet_from[p].push_back(requested);
      quiet_to[p].push_back(cycle);
      restart_ns[p].push_back(time_log.nanoseconds(answered + WTS_PTP_LEAD));
      if (random_list_count[p] == 0) judge_from[p] = latest_ns();
      random_list_count[p]++;
      check(status[WTS_TAS_STATUS_CHANGE_KNOWN], $sformatf(
            "%s: STATUS %02x shows CHANGE_KNOWN", what, status));
      begin
        logic [31:0] words[2];
        reg_read(tas_reg(p, WTS_TAS_REG_CHANGE_TIME_NS), words[0]);
        reg_read(tas_reg(p, WTS_TAS_REG_CHANGE_TIME_SEC_LO), words[1]);
        check(longint'(words[1]) * NS_PER_SECOND + longint'(words[0]) == first, $sformatf(
              "%s: CHANGE_TIME %0d.%09d s, expected %0d ns", what, words[1], words[0], first));
      end
      note($sformatf("%s: port %0d, %0d entries, cycle %0d ns, extension %0d ns, change at %0d ns",
                     what, p, list.entries.size(), list.cycle_time, extension, first));
    endtask

    // Copies of a class to a port not yet delivered
    function int class_pending(input int p, input int tc);
      int count = 0;
      for (int s = 2 * p; s <= 2 * p + 1; s++)
        foreach (board.expected[s][i]) if (board.expected[s][i].tc == tc) count++;
      return count;
    endfunction

    // Keep the queues of a port non-empty with random classes and lengths
    task random_feed(input int p);
      int source = random_source[p];
      bit [47:0] target = station(4100 + p);
      while (random_feeding) begin
        if (rx_pending[2*source].size() < 2) begin
          int pcp = -1;
          int tc = 0;
          for (int tries = 0; tries < 16 && pcp < 0; tries++) begin
            int candidate = $urandom_range(0, 7);
            tc = model.traffic_class(p, candidate);
            if (class_pending(p, tc) < PENDING_LIMIT) pcp = candidate;
          end
          if (pcp >= 0) begin
            int sdu = model.class_max_sdu[p][tc];
            int longest = (sdu != 0 && sdu < 1514) ? sdu : 1514;
            int length;
            wts_verdict verdict;
            case ($urandom_range(0, 9))
              0: length = 60;
              1: length = longest;
              2: length = (sdu != 0 && sdu < 1514) ? $urandom_range(sdu + 1, 1514) :
                          $urandom_range(60, longest);
              default: length = $urandom_range(60, longest);
            endcase
            verdict = send(source, 0, frame_of(target, station(4000 + source), {ctag(pcp, 1)},
                                               length));
            foreach (verdict.copies[i]) random_copies.push_back(verdict.copies[i]);
            random_offered[p]++;
            random_dropped[p] += verdict.queue_drops;
            random_sdu_drops[p][tc] += verdict.queue_drops;
          end
        end
        @(tick);
      end
    endtask

    // Report the traffic while it runs
    task random_progress(input int ports[$]);
      while (random_feeding) begin
        string text = "";
        wait_cycles(40000);
        foreach (ports[i])
          text = {text, $sformatf(" port %0d %0d/%0d", ports[i], random_offered[ports[i]],
                                  board.expected[2*ports[i]].size() +
                                  board.expected[2*ports[i]+1].size())};
        note($sformatf("at %0d ns, %0d copies delivered, offered/pending:%s", latest_ns(),
                       board.matched.size(), text));
      end
    endtask

    // Gate changes of a port's model from one time to another
    task build_timeline(input int p, input longint from, input longint to);
      wts_gate_model gates = gate_models[p];
      longint at = from;
      bit [7:0] state;
      line_at[p] = {};
      line_gates[p] = {};
      state = (gates == null) ? 8'hFF : gates.state(from);
      line_at[p].push_back(from);
      line_gates[p].push_back(state);
      while (gates != null && at < to) begin
        at = gates.next_event(at);
        state = gates.state(at);
        if (state != line_gates[p][line_gates[p].size()-1]) begin
          line_at[p].push_back(at);
          line_gates[p].push_back(state);
        end
      end

      // Open spans of every class, each with the time its gate next closes
      for (int tc = 0; tc < 8; tc++) begin
        longint opened = -1;
        open_from[p][tc] = {};
        open_close[p][tc] = {};
        foreach (line_at[p][i]) begin
          bit open = line_gates[p][i][tc];
          if (open && opened < 0) opened = line_at[p][i];
          if (!open && opened >= 0) begin
            open_from[p][tc].push_back(opened);
            open_close[p][tc].push_back(line_at[p][i]);
            opened = -1;
          end
        end
        if (opened >= 0) begin
          open_from[p][tc].push_back(opened);
          open_close[p][tc].push_back(NEVER_CLOSES);
        end
      end
    endtask

    // Whole nanoseconds of every cycle from the first judged one
    task record_cycle_times(input longint last_cycle);
      cycle_times = new[last_cycle - cycle_base + 1];
      for (longint c = cycle_base; c <= last_cycle; c++)
        cycle_times[c-cycle_base] = time_log.time_at.exists(c) ? time_log.nanoseconds(c) : -1;
    endtask

    // gate_state of every port against the model in every recorded cycle
    task random_check_gates(input longint from, input longint to);
      for (int p = 0; p < num_ports; p++) begin
        int mismatches = 0;
        int compared = 0;
        int k = 0;
        for (longint c = from; c <= to; c++) begin
          longint at = cycle_times[c-cycle_base];
          bit [7:0] seen;
          if (at < 0 || !time_log.gates_at.exists(c)) continue;
          while (k + 1 < line_at[p].size() && line_at[p][k+1] <= at) k++;
          seen = time_log.gates_at[c][8*p+:8];
          compared++;
          if (seen != line_gates[p][k]) begin
            mismatches++;
            if (mismatches <= 8)
              check(0, $sformatf("random lists: port %0d cycle %0d at %0d ns: gate_state %02x, model %02x",
                                 p, c, at, seen, line_gates[p][k]));
          end
        end
        check(mismatches == 0 && compared > 0, $sformatf(
              "random lists: port %0d gate_state matched the model in %0d of %0d cycles", p,
              compared - mismatches, compared));
        if (line_at[p].size() > 1)
          note($sformatf("port %0d: gate_state compared in %0d cycles over %0d gate changes, %0d mismatches",
                         p, compared, line_at[p].size() - 1, mismatches));
      end
    endtask

    function bit judged(input int p, input longint c, input longint at);
      if (at < judge_from[p] || at > judge_to[p]) return 0;
      foreach (quiet_from[p][i]) if (c >= quiet_from[p][i] && c <= quiet_to[p][i]) return 0;
      return 1;
    endfunction

    // Latest close that the tracker must report after its last restart. After a restart at
    // t_r it has read ahead of the time by about the time since t_r, and the test allows it
    // three quarters of that rate. Beyond its horizon the answer is exact.
    function longint tracker_close(input int p, input longint at, input longint close);
      longint restart = -1;
      longint reach;
      foreach (restart_ns[p][i]) if (restart_ns[p][i] <= at) restart = restart_ns[p][i];
      if (restart < 0) return close;
      reach = ((at - restart) * TRACKER_RATE_QUARTERS) / 4;
      if (reach >= TRACKER_HORIZON_NS) return close;
      return (close == NEVER_CLOSES || close > at + reach) ? at + reach : close;
    endfunction

    // Time a frame needs from a decision at T, with the liveness margin
    function longint fit_need(input int p, input int length);
      longint rate = longint'(port_mbps[p]);
      longint bytes = ((length + EDIT_BYTES + FCS_BYTES < 64) ? 64 :
                      length + EDIT_BYTES + FCS_BYTES) + WIRE_OVERHEAD;
      return START_LATENCY_NS + (bytes * 8000 + rate - 1) / rate + LIVENESS_BOUND_NS +
          (MAC_LEAD_BYTES * 8000 + rate - 1) / rate;
    endfunction

    function longint copy_key(input wts_copy copy);
      return longint'(copy.frame_id) * MAX_PORTS + copy.port;
    endfunction

    // First recorded cycle at or after a time
    function longint cycle_at(input longint at);
      int low = 0;
      int high = cycle_times.size();
      while (low < high) begin
        int middle = (low + high) / 2;
        if (cycle_times[middle] < at) low = middle + 1;
        else high = middle;
      end
      return cycle_base + low;
    endfunction

    // First express start of a port after a cycle
    function longint next_start(input int p, input longint c);
      int low = 0;
      int high = express_starts[p].size();
      while (low < high) begin
        int middle = (low + high) / 2;
        if (express_starts[p][middle] <= c) low = middle + 1;
        else high = middle;
      end
      return (low < express_starts[p].size()) ? express_starts[p][low] : -1;
    endfunction

    // Close of a class as the four-event lookahead sees it, for sorting the failures
    function longint window_close(input int p, input int tc, input longint at);
      wts_gate_model gates = gate_models[p];
      int k = gates.running(at);
      longint event_at = at;
      bit open_everywhere = (k >= 0);
      if (k >= 0) begin
        longint offset = 0;
        foreach (gates.lists[k].entries[i]) begin
          if (offset >= gates.lists[k].cycle_time) break;
          if (!gates.lists[k].entries[i].gates[tc]) open_everywhere = 0;
          offset += gates.lists[k].step(i);
        end
      end
      for (int i = 0; i < 4; i++) begin
        event_at = gates.next_event(event_at);
        if (i < 3 && !gates.state(event_at)[tc]) return event_at;
      end
      return open_everywhere ? NEVER_CLOSES : event_at;
    endfunction

    // Every queued express frame that fits with the margin at an idle express stream starts
    // within the bound
    task check_liveness(input int ports[$], input longint last_cycle);
      longint previous[int];
      int starved[MAX_PORTS];
      int judged_frames[MAX_PORTS];
      int fitted_frames[MAX_PORTS];
      int beyond[MAX_PORTS];
      longint worst[MAX_PORTS];
      longint worst_kept[MAX_PORTS];
      int worst_frame[MAX_PORTS];
      int shown = 0;
      note($sformatf(
           "liveness bound %0d cycles, fit margin %0d ns start latency, %0d ns for the bound, %0d edit bytes and %0d bytes of MAC lead at the port rate",
           LIVENESS_BOUND, START_LATENCY_NS, LIVENESS_BOUND_NS, EDIT_BYTES, MAC_LEAD_BYTES));

      // Busy express streams and their starts
      foreach (ports[i]) begin
        int p = ports[i];
        starved[p] = 0;
        beyond[p] = 0;
        worst_kept[p] = 0;
        judged_frames[p] = 0;
        fitted_frames[p] = 0;
        worst[p] = 0;
        worst_frame[p] = -1;
        express_busy[p] = new[last_cycle - cycle_base + 1];
        express_end[p] = new[last_cycle - cycle_base + 1];
        express_starts[p] = {};
      end
      foreach (board.matched[i]) begin
        wts_copy copy = board.matched[i];
        if (copy.seen == null || copy.seen.stream % 2 != 0 || express_busy[copy.port].size() == 0)
          continue;
        express_starts[copy.port].push_back(copy.seen.valid_cycle);
        for (longint c = copy.seen.valid_cycle; c <= copy.seen.last_cycle && c <= last_cycle; c++)
          if (c >= cycle_base) express_busy[copy.port][c-cycle_base] = 1;
        if (copy.seen.last_cycle + 1 >= cycle_base && copy.seen.last_cycle + 1 <= last_cycle)
          express_end[copy.port][copy.seen.last_cycle+1-cycle_base] = 1;
      end
      foreach (ports[i]) express_starts[ports[i]].sort();

      // Each express copy from the time it heads its class queue to its first word, judged in
      // every cycle in which the express stream is idle and in the cycle after each express
      // frame's last word, where the next frame is planned behind nothing on the MAC
      foreach (random_copies[i]) begin
        wts_copy copy = random_copies[i];
        int p = copy.port;
        int tc = copy.tc;
        int key = p * 8 + tc;
        int length;
        longint need;
        longint head;
        longint last;
        int span = 0;
        bit fitted = 0;
        if (copy.stream % 2 != 0 || express_busy[p].size() == 0) continue;

        // Hold the next copy of the queue back until a discarded copy can have gone
        if (copy.seen == null) begin
          if (random_gone_ns.exists(copy_key(copy))) begin
            longint gone = cycle_at(random_gone_ns[copy_key(copy)]);
            if (!previous.exists(key) || previous[key] < gone) previous[key] = gone;
          end
          continue;
        end
        head = sent[copy.frame_id].last_cycle + ENQUEUE_CYCLES;
        if (previous.exists(key) && previous[key] > head) head = previous[key];
        previous[key] = copy.seen.valid_cycle;
        last = (copy.seen.valid_cycle < last_cycle) ? copy.seen.valid_cycle : last_cycle;
        length = sent[copy.frame_id].data.size();
        need = fit_need(p, length);
        judged_frames[p]++;
        for (longint c = (head > cycle_base) ? head : cycle_base; c < last; c++) begin
          longint at = cycle_times[c-cycle_base];
          longint close;
          longint start;
          if (at < 0 || (express_busy[p][c-cycle_base] && !express_end[p][c-cycle_base]) ||
              !judged(p, c, at))
            continue;
          while (span < open_close[p][tc].size() && open_close[p][tc][span] <= at) span++;
          if (span >= open_from[p][tc].size() || open_from[p][tc][span] > at) continue;
          close = tracker_close(p, at, open_close[p][tc][span]);
          if (close != NEVER_CLOSES && at + need > close) continue;
          fitted = 1;
          start = next_start(p, c - 1);
          if (start < 0) start = last_cycle;
          if (start - c > worst[p]) begin
            worst[p] = start - c;
            worst_frame[p] = copy.frame_id;
          end
          if (start - c <= LIVENESS_BOUND && start - c > worst_kept[p]) worst_kept[p] = start - c;
          if (start - c > LIVENESS_BOUND) begin
            wts_gate_model gates = gate_models[p];
            int k = gates.running(at);
            longint seen_close = window_close(p, tc, at);
            bit outside = seen_close != NEVER_CLOSES && at + need > seen_close;
            string close_text = "never";
            string window_text = "the frame fits within the next four events";
            if (close != NEVER_CLOSES)
              close_text = $sformatf("%0d ns (%0d ns ahead)", close, close - at);
            if (outside) window_text = $sformatf("the fourth event at %0d ns", seen_close);
            starved[p]++;
            beyond[p] += int'(outside);
            if (shown < 24) begin
              shown++;
              check(0, $sformatf(
                    "liveness: port %0d class %0d frame %0d of %0d bytes fits from %0d ns (cycle %0d), its gate closes at %s, list %0d of %0d entries, %s, no express start for %0d cycles, the frame starts at %0d ns",
                    p, tc, copy.frame_id, length, at, c, close_text, k,
                    (k >= 0) ? gates.lists[k].entries.size() : 0, window_text, start - c,
                    time_log.nanoseconds(copy.seen.valid_cycle)));
            end
            break;
          end

          // Skip to the next start, which ends this idle stretch
          if (start > c) c = start - 1;
        end
        if (fitted) fitted_frames[p]++;
      end
      foreach (ports[i]) begin
        int p = ports[i];
        string text = $sformatf(
            "liveness: port %0d, %0d express frames judged, %0d fitted at a free stream, %0d starved (%0d with the close beyond the fourth event), worst start %0d cycles after the fit (frame %0d), worst within the bound %0d cycles",
            p, judged_frames[p], fitted_frames[p], starved[p], beyond[p], worst[p],
            worst_frame[p], worst_kept[p]);
        note(text);
        check(starved[p] == 0, text);
      end
    endtask

    // OPER_MAX_SDU of a class under list k of a port's model, or under no list for k < 0
    function int list_max_sdu(input int p, input int tc, input int k);
      bit [7:0] gates[$];
      longint intervals[$];
      wts_gate_list list;
      if (k < 0) return model.oper_max_sdu(p, tc, 0, gates, intervals, 0);
      list = gate_models[p].lists[k];
      foreach (list.entries[i]) begin
        gates.push_back(list.entries[i].gates);
        intervals.push_back(list.entries[i].interval);
      end
      return model.oper_max_sdu(p, tc, 1, gates, intervals, list.cycle_time);
    endfunction

    // Decide every express copy against OPER_MAX_SDU of the lists that run between its ingress
    // and its grant. The grant lies before the copy's first egress word, or for a copy that
    // never left, before the first word of the next copy of its queue that left, and before
    // GATE_ENABLE = 0. A copy that only one outcome fits must have had it. One that both fit
    // (a switchover while it heads its queue) may have either and is counted.
    task random_max_sdu(input int ports[$]);
      int total_either = 0;
      int total_discarded = 0;
      foreach (ports[i]) random_either[ports[i]] = 0;
      foreach (random_copies[i]) begin
        wts_copy copy = random_copies[i];
        int p = copy.port;
        int tc = copy.tc;
        int length = sent[copy.frame_id].data.size();
        longint from;
        longint to = -1;
        bit keep = 0;
        bit discard = 0;
        longint discard_from = -1;
        if (copy.stream % 2 != 0 || gate_models[p] == null) continue;
        if (copy.cut_through)
          length = (model.class_max_sdu[p][tc] != 0) ? model.class_max_sdu[p][tc] :
                   PLANNED_CUT_THROUGH;
        from = time_log.nanoseconds(sent[copy.frame_id].first_cycle) - LIMIT_SWITCH_NS;

        // Latest grant
        if (copy.seen != null) begin
          to = time_log.nanoseconds(copy.seen.valid_cycle);
        end else begin
          for (int j = i + 1; j < random_copies.size() && to < 0; j++)
            if (random_copies[j].port == p && random_copies[j].stream == copy.stream &&
                random_copies[j].tc == tc && random_copies[j].seen != null)
              to = time_log.nanoseconds(random_copies[j].seen.valid_cycle);
          if (to < 0 || to >= random_gates_off[p]) to = random_gates_off[p] - 1;
        end

        // Limits of every list in force meanwhile
        for (int k = gate_models[p].running(from); k <= gate_models[p].running(to); k++) begin
          int limit = list_max_sdu(p, tc, k);
          if (limit != 0 && length > limit) begin
            if (!discard)
              discard_from = (gate_models[p].lists[k].start > from) ?
                  gate_models[p].lists[k].start : from;
            discard = 1;
          end else begin
            keep = 1;
          end
        end
        if (keep && discard) begin
          random_either[p]++;
          total_either++;
        end
        if (!keep && copy.seen != null)
          check(0, $sformatf(
                "port %0d class %0d frame %0d of %0d bytes left, above OPER_MAX_SDU of every list from %0d to %0d ns",
                p, tc, copy.frame_id, length, from, to));
        if (discard && copy.seen == null) begin
          expect_discard(copy, 1);
          random_gone_ns[copy_key(copy)] = discard_from;
          random_discarded[p][tc]++;
          total_discarded++;
        end
      end

      // Express copies of one queue that left did so in order
      foreach (random_copies[i]) begin
        wts_copy copy = random_copies[i];
        if (copy.stream % 2 != 0 || copy.seen == null) continue;
        for (int j = i + 1; j < random_copies.size(); j++) begin
          wts_copy later = random_copies[j];
          if (later.port != copy.port || later.stream != copy.stream || later.tc != copy.tc ||
              later.seen == null)
            continue;
          check(later.seen.valid_cycle > copy.seen.valid_cycle, $sformatf(
                "tx stream %0d: frame %0d left before frame %0d of class %0d", copy.stream,
                later.frame_id, copy.frame_id, copy.tc));
          break;
        end
      end
      foreach (ports[i]) begin
        string text = "";
        for (int tc = 0; tc < 8; tc++)
          text = {text, $sformatf(" %0d", random_discarded[ports[i]][tc])};
        note($sformatf(
             "port %0d: express copies discarded above OPER_MAX_SDU in classes 0 to 7:%s, %0d with a switchover before their grant that allows either outcome",
             ports[i], text, random_either[ports[i]]));
      end
      note($sformatf("%0d express copies discarded above OPER_MAX_SDU, %0d allowed either outcome",
                     total_discarded, total_either));
    endtask

    // TX_OVERRUN of every port and class against the discards
    task random_check_overruns();
      for (int p = 0; p < num_ports; p++)
        for (int tc = 0; tc < 8; tc++)
          expect_overrun(p, tc, longint'(random_discarded[p][tc] + random_sdu_drops[p][tc]),
                         "random lists");
    endtask

    // Random lists on four ports, one port without a list, random express and preemptable
    // traffic, switchovers while the traffic runs
    task test_sched_random();
      int gated[$] = '{fast_port_base + 1, fast_port_base + 2, 2, 5};
      int plain = 3;
      int ports[$];
      int phase_cycles;
      longint checked_from;
      longint stop_cycle;
      longint stop_ns;
      string kinds;
      wts_gate_list list;
      if (!$value$plusargs("phase_cycles=%d", phase_cycles)) phase_cycles = 100000;
      time_log.clear();
      time_log.recording = 1;
      wait_init();
      foreach (random_discarded[p, tc]) begin
        random_discarded[p][tc] = 0;
        random_sdu_drops[p][tc] = 0;
      end
      random_gone_ns.delete();

      // Express copies above OPER_MAX_SDU are decided after the run, so the frames that pass
      // them are judged then
      board.defer_order = 1;
      checked_from = cycle;
      cycle_base = cycle;
      ports = gated;
      ports.push_back(plain);
      foreach (random_source[p]) random_source[p] = -1;
      random_source[fast_port_base + 1] = fast_port_base;
      random_source[fast_port_base + 2] = fast_port_base + 3;
      random_source[2] = 0;
      random_source[5] = 4;
      random_source[plain] = 6;
      foreach (ports[i]) begin
        int p = ports[i];
        random_offered[p] = 0;
        random_dropped[p] = 0;
        random_list_count[p] = 0;
        judge_from[p] = NEVER_CLOSES;
        judge_to[p] = NEVER_CLOSES;
        mac_insert(1, station(4100 + p), 12'(1 << p), 1);
      end

      // Port 5 at 1 Gb/s, preemption on ports 10 and 5
      set_port_ctrl(5, (model.port_ctrl[5] & ~32'h300) | (32'(WTS_SPEED_1G) << 8));
      reg_write(port_reg(fast_port_base + 2, WTS_REG_PORT_PREEMPT), 32'h0F);
      model.preempt_classes[fast_port_base + 2] = 8'h0F;
      tx_verify_status[fast_port_base + 2] = WTS_VERIFY_SUCCEEDED;
      set_port_bit(fast_port_base + 2, WTS_PORT_CTRL_PREEMPT_EN, 1);
      reg_write(port_reg(5, WTS_REG_PORT_PREEMPT), 32'h07);
      model.preempt_classes[5] = 8'h07;
      tx_verify_status[5] = WTS_VERIFY_SUCCEEDED;
      set_port_bit(5, WTS_PORT_CTRL_PREEMPT_EN, 1);

      // A maximum SDU on one class of every port
      foreach (ports[i]) set_class_max_sdu(ports[i], $urandom_range(0, 7), $urandom_range(200, 1200));
      wait_cycles(20);

      // First lists: many short entries, entries of microseconds and mixed entries
      note("first lists");
      list = random_list($urandom_range(100, WTS_TAS_LIST_DEPTH), 0, 0, 1, kinds);
      note($sformatf("port %0d classes:%s", gated[0], kinds));
      random_change(gated[0], list, 60000, 0, "short entries");
      list = random_list($urandom_range(2, 8), 500, 5000, 0, kinds);
      note($sformatf("port %0d classes:%s", gated[1], kinds));
      random_change(gated[1], list, 40000, 0, "microsecond entries, preemption");
      list = random_list($urandom_range(2, 16), TAS_MIN_INTERVAL, 5000, 0, kinds);
      note($sformatf("port %0d classes:%s", gated[2], kinds));
      random_change(gated[2], list, 30000, 0, "mixed entries");
      list = random_list($urandom_range(20, 60), TAS_MIN_INTERVAL, 1000, 0, kinds);
      note($sformatf("port %0d classes:%s", gated[3], kinds));
      random_change(gated[3], list, 30000, 0, "mixed entries at 1 Gb/s, preemption");

      // Traffic to every port
      random_feeding = 1;
      foreach (ports[i]) begin
        automatic int p = ports[i];
        fork
          random_feed(p);
        join_none
      end
      fork
        random_progress(ports);
      join_none
      wait_cycles(phase_cycles);

      // Switchovers with random extensions while the traffic runs
      note("switchovers");
      list = random_list($urandom_range(100, WTS_TAS_LIST_DEPTH), 0, 0, 1, kinds);
      note($sformatf("port %0d classes:%s", gated[0], kinds));
      random_change(gated[0], list, 30000, longint'($urandom_range(0, 30000)),
                    "second short entries");
      list = random_list($urandom_range(2, 8), 500, 5000, 0, kinds);
      note($sformatf("port %0d classes:%s", gated[1], kinds));
      random_change(gated[1], list, 20000, longint'($urandom_range(0, 10000)),
                    "second microsecond entries");
      list = random_list($urandom_range(2, 16), TAS_MIN_INTERVAL, 5000, 0, kinds);
      note($sformatf("port %0d classes:%s", gated[2], kinds));
      random_change(gated[2], list, 20000, longint'($urandom_range(0, 10000)),
                    "second mixed entries");
      wait_cycles(phase_cycles);

      // Let the open classes drain under their lists, then stop the lists
      note("traffic stopped");
      random_feeding = 0;
      wait_rx_idle(20000);
      stop_cycle = cycle;
      stop_ns = latest_ns();
      foreach (gated[i]) judge_to[gated[i]] = stop_ns;
      judge_to[plain] = stop_ns;
      for (int p = 0; p < num_ports; p++) build_timeline(p, time_log.nanoseconds(checked_from),
                                                           stop_ns + 300000);
      foreach (gated[i]) begin
        int p = gated[i];
        logic [31:0] late;
        longint written;
        // Every frame is stored and the MAC takes each word at its line rate, so no frame may
        // miss its latest start
        reg_read(tas_reg(p, WTS_TAS_REG_LATE_FRAMES), late);
        check(late == 0, $sformatf("port %0d: LATE_FRAMES %0d, expected 0", p, late));
        written = latest_ns();
        random_gates_off[p] = written;
        reg_write(tas_reg(p, WTS_TAS_REG_GATE_CTRL), 0);

        // The gates follow ADMIN_GATE_STATES from the write on, which the model gets as a list
        // open in every entry. A frame that starts while the gates still follow the old list
        // is then judged against no close, which errs on the lenient side.
        list = sched_list('{8'hFF}, '{1000000}, '{0}, 1000000);
        list.start = written;
        list.setup = list.start;
        list.base_time = list.start;
        gate_models[p].lists.push_back(list);
      end
      drain(3000, 400000);
      note("express copies against OPER_MAX_SDU");
      random_max_sdu(ports);
      board.settle_order();
      expect_delivered("random lists");
      random_check_overruns();
      foreach (ports[i])
        note($sformatf("port %0d: %0d frames offered, %0d dropped for their maximum SDU",
                       ports[i], random_offered[ports[i]], random_dropped[ports[i]]));

      note("gate states against the model");
      record_cycle_times(stop_cycle - 1);
      random_check_gates(checked_from, stop_cycle - 1);
      note("express liveness against the exact next close");
      check_liveness(gated, stop_cycle - 1);
      final_checks();
    endtask

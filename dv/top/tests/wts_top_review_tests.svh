// Express latency, buffer pool and receive preemption tests

    // Cycles of a frame of a given length on the wire of a port, preamble and gap included
    function longint wire_cycles(input int p, input int stored);
      return longint'($ceil(real'(stored + FCS_BYTES + WIRE_OVERHEAD) * 8.0 * 0.384 /
                            (real'(port_mbps[p]) / 1000.0)));
    endfunction

    // First recorded cycle whose distributed time reaches a time in ns
    function longint cycle_reaching(input longint at_ns, input longint from);
      for (longint c = from; time_log.time_at.exists(c); c++)
        if (time_log.nanoseconds(c) >= at_ns) return c;
      return -1;
    endfunction

    // Nanoseconds per cycle of the time base as it runs now
    function real ns_per_cycle();
      return real'(time_log.increment_at[cycle-1]) / 4294967296.0;
    endfunction

    // Cycle at which the time base will reach a time
    function longint cycle_planned(input longint at_ns);
      return cycle + longint'(real'(at_ns - latest_ns()) / ns_per_cycle());
    endfunction

    // Class 7 opens on every port in one cycle while each port sends a preemptable frame
    task test_express_all_ports();
      int express_lengths[3] = '{64, 300, 600};
      wts_gate_list list;
      longint base;
      longint checked_from;
      longint worst = 0;
      longint latencies[$];
      time_log.clear();
      time_log.recording = 1;
      wait_init();

      // Classes 0 to 6 preemptable, class 7 closed while no list runs
      for (int p = 0; p < num_ports; p++) begin
        mac_insert(1, station(4100 + p), 12'(1 << p), 1);
        reg_write(port_reg(p, WTS_REG_PORT_PREEMPT), 32'h7F);
        model.preempt_classes[p] = 8'h7F;
        set_port_bit(p, WTS_PORT_CTRL_PREEMPT_EN, 1);
        reg_write(tas_reg(p, WTS_TAS_REG_ADMIN_GATE_STATES), 32'h7F);
        gate_models[p] = new();
        gate_models[p].admin_states = 8'h7F;
      end
      wait_cycles(20);
      checked_from = cycle;

      // The same list on every port, class 7 opening 4 us into each 20 us cycle
      note("class 7 list on all ports with one base time");
      base = ((latest_ns() + 60000) / 1000) * 1000;
      for (int p = 0; p < num_ports; p++) begin
        list = gate_list('{8'h7F, 8'hFF}, '{4000, 16000}, 20000, 0);
        gate_change(p, list, base, $sformatf("port %0d list", p));
      end
      check(latest_ns() < base, $sformatf("lists programmed before the base time %0d ns", base));

      foreach (express_lengths[r]) begin
        longint open_ns = base + 40000 * (r + 1) + 4000;
        longint open_cycle;
        longint plan = cycle_planned(open_ns);
        wts_verdict preemptable[MAX_PORTS];
        wts_verdict express[MAX_PORTS];
        note($sformatf("round %0d: class 7 opens at %0d ns, near cycle %0d, express frames of %0d bytes",
                       r, open_ns, plan, express_lengths[r]));

        // Each preemptable frame ends so that its copy is half sent at the opening, and the
        // express frame behind it on the same wire is stored before the opening
        while (cycle < plan - 3500) @(tick);
        for (int p = 0; p < num_ports; p++) begin
          int half = int'(wire_cycles(p, 1500) / 2);
          longint express_done = wire_cycles(p, express_lengths[r] + 24) + 150;
          longint lead = (60 + half > express_done) ? 60 + half : express_done;
          longint last_word = plan - lead;
          rx_byte64_at[2*p+1] = last_word - (wire_cycles(p, 1500) - wire_cycles(p, 60));
          preemptable[p] = send(p, 1, frame_of(station(4100 + rotation(p)), station(4200 + p),
                                               {ctag(1, 1)}, 1500));
        end
        wait_cycles(3);
        for (int p = 0; p < num_ports; p++)
          express[p] = send(p, 0, frame_of(station(4100 + rotation(p)), station(4200 + p),
                                           {ctag(7, 1)}, express_lengths[r]));
        drain(3000, 100000);
        expect_delivered($sformatf("round %0d", r));

        // Opening as the list and the time base give it, and as gate_state shows it
        open_cycle = cycle_reaching(open_ns, plan - 2000);
        check(open_cycle > 0, $sformatf("round %0d: the opening at %0d ns was recorded", r, open_ns));
        if (open_cycle <= 0) continue;
        for (int p = 0; p < num_ports; p++) begin
          wts_copy slow_copy = preemptable[p].copies[0];
          wts_copy fast_copy = express[p].copies[0];
          longint gate_cycle = -1;
          longint latency;
          for (longint c = open_cycle - 8; c <= open_cycle + 8; c++)
            if (gate_cycle < 0 && time_log.gates_at.exists(c) && time_log.gates_at[c][8*p+7])
              gate_cycle = c;
          check(gate_cycle == open_cycle, $sformatf(
                "round %0d port %0d: gate_state opened class 7 in cycle %0d, model %0d", r, p,
                gate_cycle, open_cycle));
          if (slow_copy.seen == null || fast_copy.seen == null) continue;

          // The express frame waited behind its gate while a preemptable frame was on the wire
          check(sent[fast_copy.frame_id].last_cycle + 20 < open_cycle, $sformatf(
                "round %0d port %0d: express frame received in cycle %0d, before the opening",
                r, fast_copy.port, sent[fast_copy.frame_id].last_cycle));
          check(slow_copy.seen.first_cycle < open_cycle &&
                    slow_copy.seen.last_cycle > fast_copy.seen.valid_cycle,
                $sformatf("round %0d port %0d: preemptable frame on the wire from cycle %0d to %0d around the opening",
                          r, slow_copy.port, slow_copy.seen.first_cycle, slow_copy.seen.last_cycle));
          latency = fast_copy.seen.valid_cycle - open_cycle;
          latencies.push_back(latency);
          note($sformatf("round %0d port %0d: class 7 open in cycle %0d, preemptable frame %0d to %0d, express received %0d, valid %0d",
                         r, fast_copy.port, open_cycle, slow_copy.seen.first_cycle,
                         slow_copy.seen.last_cycle, sent[fast_copy.frame_id].last_cycle,
                         fast_copy.seen.valid_cycle));
          if (latency > worst) worst = latency;
          check(latency >= 0 && latency <= EXPRESS_BUDGET, $sformatf(
                "round %0d port %0d: express frame %0d valid %0d cycles after class 7 opened, bound %0d",
                r, fast_copy.port, fast_copy.frame_id, latency, EXPRESS_BUDGET));
          note($sformatf("round %0d port %0d: express first word %0d cycles after the opening",
                         r, fast_copy.port, latency));
        end
      end

      // Gates of every port against the list model, then stop the lists
      for (int p = 0; p < num_ports; p++) begin
        check_gates(p, checked_from, cycle - 1, "class 7 lists");
        check(tx_preemptions[p] >= $size(express_lengths), $sformatf(
              "port %0d: %0d preemptable frames preempted", p, tx_preemptions[p]));
        reg_write(tas_reg(p, WTS_TAS_REG_GATE_CTRL), 0);
      end
      note($sformatf("worst express latency %0d cycles over %0d frames, bound %0d", worst,
                     latencies.size(), EXPRESS_BUDGET));
      time_log.recording = 0;
      final_checks();
    endtask

    // Bulk and scheduled frames of one phase, with the counters read before it
    wts_verdict bulk_verdicts[$];
    wts_verdict sched_verdicts[$];
    longint drops_before[MAX_PORTS][WTS_NUM_REASONS];
    longint queue_drops_before[MAX_PORTS];

    task read_drop_counters(output longint frames[MAX_PORTS][WTS_NUM_REASONS],
                            output longint copies[MAX_PORTS]);
      for (int p = 0; p < num_ports; p++) begin
        foreach (frames[p][r])
          if (r inside {WTS_DROP_REPL_FULL, WTS_DROP_BUFFER_FULL})
            stat_read(port_stat(p, WTS_STAT_DROP_BASE + 10'(8 * r)), frames[p][r]);
        stat_read(port_stat(p, WTS_STAT_QUEUE_DROP_BASE), copies[p]);
      end
    endtask

    // Settle the model with the bulk frames that did not leave. A copy missing from a frame
    // that left elsewhere was refused, and a frame missing everywhere was either dropped
    // whole (REPL_FULL or BUFFER_FULL at its ingress) or refused on every port.
    task settle_bulk(input string phase, output int refused_copies);
      longint frames_now[MAX_PORTS][WTS_NUM_REASONS];
      longint copies_now[MAX_PORTS];
      wts_verdict whole[MAX_PORTS][$];
      longint counted = 0;
      refused_copies = 0;
      read_drop_counters(frames_now, copies_now);
      foreach (bulk_verdicts[v]) begin
        int seen = 0;
        foreach (bulk_verdicts[v].copies[c]) if (bulk_verdicts[v].copies[c].seen != null) seen++;
        if (seen == 0) begin
          whole[bulk_verdicts[v].ingress_stream/2].push_back(bulk_verdicts[v]);
        end else begin
          foreach (bulk_verdicts[v].copies[c]) begin
            if (bulk_verdicts[v].copies[c].seen != null) continue;
            board.withdraw(bulk_verdicts[v].copies[c]);
            model.refuse(bulk_verdicts[v].copies[c]);
            refused_copies++;
          end
        end
      end
      for (int q = 0; q < num_ports; q++) begin
        longint repl = frames_now[q][WTS_DROP_REPL_FULL] - drops_before[q][WTS_DROP_REPL_FULL];
        longint full = frames_now[q][WTS_DROP_BUFFER_FULL] - drops_before[q][WTS_DROP_BUFFER_FULL];
        check(full == 0, $sformatf("%s: port %0d counted %0d BUFFER_FULL drops", phase, q, full));
        check(repl <= whole[q].size(), $sformatf(
              "%s: port %0d counted %0d REPL_FULL drops for %0d frames lost whole", phase, q, repl,
              whole[q].size()));
        foreach (whole[q][i]) begin
          if (i < repl) begin
            frame_lost(whole[q][i]);
            model.drops[q][WTS_DROP_REPL_FULL]++;
          end else begin
            foreach (whole[q][i].copies[c]) begin
              board.withdraw(whole[q][i].copies[c]);
              model.refuse(whole[q][i].copies[c]);
              refused_copies++;
            end
          end
        end
      end
      for (int p = 0; p < num_ports; p++) counted += copies_now[p] - queue_drops_before[p];
      check(counted == refused_copies, $sformatf(
            "%s: %0d copy drops counted in class 0, %0d copies refused", phase, counted,
            refused_copies));
      note($sformatf("%s: %0d bulk frames, %0d copies refused", phase, bulk_verdicts.size(),
                     refused_copies));
    endtask

    // Every scheduled frame left
    function void check_scheduled(input string phase);
      int seen = 0;
      foreach (sched_verdicts[v]) if (sched_verdicts[v].copies[0].seen != null) seen++;
      check(seen == sched_verdicts.size() && seen > 0, $sformatf(
            "%s: %0d of %0d scheduled frames delivered", phase, seen, sched_verdicts.size()));
      note($sformatf("%s: %0d of %0d scheduled frames delivered", phase, seen,
                     sched_verdicts.size()));
    endfunction

    task set_admin_gates(input int p, input bit [7:0] gates);
      reg_write(tas_reg(p, WTS_TAS_REG_ADMIN_GATE_STATES), 32'(gates));
    endtask

    // Scheduled class 7 against bulk class 0 behind closed gates, split frames held on two ports
    task test_sched_pools();
      int sched_port = num_ports - 1;
      int split_a = 2;
      int split_b = 3;
      bit [47:0] split_station = station(4390);
      wts_verdict split_verdicts[$];
      logic [31:0] free_cells;
      logic [31:0] lowest_free;
      longint stop_at;
      int refused;
      int desc_reserve = num_cells - 2816;
      int cell_reserve = num_cells - 6 * num_ports - 4096;
      wait_init();
      board.defer_order = 1;

      // Shrink the bulk pools to 2,816 descriptors and 4,096 cells to keep the run short
      reg_write(WTS_WIN_GLOBAL + 20'(WTS_REG_SCHED_DESC_RESERVE), desc_reserve);
      reg_write(WTS_WIN_GLOBAL + 20'(WTS_REG_SCHED_CELL_RESERVE), cell_reserve);
      for (int p = 0; p < num_ports; p++) begin
        mac_insert(1, station(4300 + p), 12'(1 << p), 1);
        reg_write(port_reg(p, WTS_REG_PORT_SCHED_TC), 32'h80);
        set_admin_gates(p, 8'hFE);
      end

      // Descriptors run out with the cells almost unused
      note("64-byte broadcasts from ports 0 to 9 behind closed class 0 gates, scheduled frames to the last port");
      read_drop_counters(drops_before, queue_drops_before);
      bulk_verdicts = {};
      sched_verdicts = {};
      for (int k = 0; k < 40; k++) begin
        for (int p = 0; p < num_ports - 2; p++)
          bulk_verdicts.push_back(send(p, k % 2, frame_of(BROADCAST, station(4320 + p), untagged, 60)
                                  ));
        if (k % 2 == 0)
          sched_verdicts.push_back(send(num_ports - 2, 0, frame_of(station(4300 + sched_port),
                                   station(4320 + num_ports - 2), {ctag(7, 1)}, $urandom_range(60, 300))));
      end
      wait_rx_idle(300);
      reg_read(WTS_WIN_GLOBAL + 20'(WTS_REG_BUF_USED), free_cells);
      note($sformatf("%0d cells used with the bulk descriptors taken", free_cells));
      for (int p = 0; p < num_ports; p++) set_admin_gates(p, 8'hFF);
      drain(500, 600000);
      settle_bulk("broadcast flood", refused);
      check(refused > 0, $sformatf("broadcast flood: %0d bulk copies refused", refused));
      check_scheduled("broadcast flood");
      board.settle_order();
      board.defer_order = 1;
      expect_delivered("broadcast flood");

      // Split frames held on two ports before the bulk pool fills
      note("split frames to two held ports, then maximum-size bulk fills the shared pool");
      for (int p = 0; p < num_ports; p++) set_admin_gates(p, 8'hFE);
      sid_write(0, 1, split_station, 40);
      generator_write(40, 1, 0, 12'(1 << split_a) | 12'(1 << split_b), 0);
      for (int k = 0; k < 8; k++)
        split_verdicts.push_back(send(0, 0, frame_of(split_station, station(4391), untagged, 1000)));
      wait_rx_idle(300);
      foreach (split_verdicts[v])
        check(split_verdicts[v].copies.size() == 2, $sformatf(
              "model splits frame %0d to two ports", split_verdicts[v].frame_id));

      // Bulk to the partner port on both streams, scheduled frames from every stream
      read_drop_counters(drops_before, queue_drops_before);
      bulk_verdicts = {};
      sched_verdicts = {};
      for (int p = 0; p < num_ports; p++) set_max_len(p, 2000);
      stop_at = cycle + 35000;
      lowest_free = num_cells;
      fork
        begin
          int k = 0;
          while (cycle < stop_at) begin
            for (int p = 0; p < num_ports; p++)
              if (rx_pending[2*p].size() + rx_pending[2*p+1].size() < 2)
                bulk_verdicts.push_back(send(p, k % 2, frame_of(station(4300 + (p ^ 1) % num_ports),
                                                                station(4340 + p), untagged, 1996)));
            if (k % 1500 == 0)
              for (int p = 0; p < num_ports; p++) begin
                int target = (p == sched_port) ? sched_port - 1 : sched_port;
                sched_verdicts.push_back(send(p, (k / 1500) % 2, frame_of(station(4300 + target),
                                         station(4360 + p), {ctag(7, 1)}, $urandom_range(60, 400))));
              end
            k++;
            @(tick);
          end
        end
        begin
          while (cycle < stop_at) begin
            reg_read(WTS_WIN_GLOBAL + 20'(WTS_REG_BUF_FREE), free_cells);
            if (free_cells < lowest_free) lowest_free = free_cells;
            wait_cycles(500);
          end
        end
      join
      wait_rx_idle(300);
      note($sformatf("%0d cells free at the lowest, %0d reserved and %0d headroom", lowest_free,
                     cell_reserve, 6 * num_ports));

      // Frames still arriving hold a reservation of 16 cells and fewer written cells
      check(lowest_free <= cell_reserve + 6 * num_ports + 2 * num_ports * 16 + 64, $sformatf(
            "bulk filled its pool: %0d cells free at the lowest", lowest_free));

      // Release one port of the split frames first, the other one later
      set_admin_gates(split_a, 8'hFF);
      wait_cycles(20000);
      foreach (split_verdicts[v])
        check(split_verdicts[v].copies[1].seen == null, $sformatf(
              "split frame %0d still held on port %0d", split_verdicts[v].frame_id, split_b));
      for (int p = 0; p < num_ports; p++) set_admin_gates(p, 8'hFF);
      drain(500, 800000);
      foreach (split_verdicts[v]) begin
        int seen = 0;
        foreach (split_verdicts[v].copies[c]) if (split_verdicts[v].copies[c].seen != null) seen++;
        check(seen == 2, $sformatf("split frame %0d delivered on %0d of 2 ports",
                                   split_verdicts[v].frame_id, seen));
      end
      settle_bulk("pool fill", refused);
      check(refused > 0, $sformatf("pool fill: %0d bulk copies refused", refused));
      check_scheduled("pool fill");
      board.settle_order();
      expect_delivered("pool fill");
      for (int p = 0; p < num_ports; p++) set_max_len(p, 1522);
      reg_write(WTS_WIN_GLOBAL + 20'(WTS_REG_SCHED_DESC_RESERVE), num_cells / 8);
      reg_write(WTS_WIN_GLOBAL + 20'(WTS_REG_SCHED_CELL_RESERVE), num_cells / 8);
      final_checks();
    endtask

    // Express frames that interrupt a preemptable frame on the same receive wire
    task test_rx_preemption();
      int ports[4];
      int rounds;
      int interrupted = 0;
      int express_count = 0;
      wts_verdict pairs[$];
      if (!$value$plusargs("rounds=%d", rounds)) rounds = 12;
      ports = '{0, 3, fast_port_base, num_ports - 1};
      wait_init();
      for (int p = 0; p < num_ports; p++) mac_insert(1, station(4400 + p), 12'(1 << p), 1);
      foreach (ports[i]) rx_preempt_enable[ports[i]] = 1;

      note($sformatf("%0d rounds of preemptable frames interrupted by express frames", rounds));
      for (int r = 0; r < rounds; r++) begin
        foreach (ports[i]) begin
          int p = ports[i];
          int slow_length = $urandom_range(400, 1500);
          int interruptions = $urandom_range(1, 3);
          longint start = cycle + 20;
          longint span = wire_cycles(p, slow_length);
          wts_verdict slow;
          slow = send(p, 1, frame_of(station(4400 + rotation(p)), station(4500 + p),
                                     {ctag($urandom_range(0, 3), 1)}, slow_length));
          pairs.push_back(slow);

          // Interrupt the frame at random points past its first 64 bytes
          begin
            automatic int port = p;
            automatic int count = interruptions;
            automatic longint first = start + wire_cycles(port, 80);
            automatic longint window = span - wire_cycles(port, 200);
            automatic int target = rotation(rotation(port));
            fork
              begin
                for (int k = 0; k < count; k++) begin
                  int fast_length = $urandom_range(60, 300);
                  longint at = first + window * (k + 1) / (count + 1) + wire_cycles(port, 64) * k;
                  while (cycle < at - wire_cycles(port, 80) || rx_busy[2*port]) @(tick);
                  rx_byte64_at[2*port] = cycle + wire_cycles(port, 64) + 2;
                  pairs.push_back(send(port, 0, frame_of(station(4400 + target),
                                                         station(4500 + port),
                                                         {ctag($urandom_range(4, 7), 1)},
                                                         fast_length)));
                  express_count++;
                end
              end
            join_none
          end
        end
        wait_cycles(20);
        wait_rx_idle(200);
      end
      drain(3000, 400000);
      expect_delivered("receive preemption");

      // An express frame between the first and last word of a preemptable frame of its port
      foreach (pairs[i]) begin
        wts_frame fast_frame = sent[pairs[i].frame_id];
        if (fast_frame.stream % 2 != 0) continue;
        foreach (pairs[j]) begin
          wts_frame slow_frame = sent[pairs[j].frame_id];
          if (slow_frame.stream != fast_frame.stream + 1) continue;
          if (fast_frame.first_cycle > slow_frame.first_cycle &&
              fast_frame.last_cycle < slow_frame.last_cycle)
            interrupted++;
        end
      end
      check(interrupted == express_count, $sformatf(
            "%0d of %0d express frames arrived inside a preemptable frame of their port",
            interrupted, express_count));
      note($sformatf("%0d of %0d express frames arrived inside a preemptable frame of their port",
                     interrupted, express_count));
      foreach (ports[i]) rx_preempt_enable[ports[i]] = 0;
      final_checks();
    endtask

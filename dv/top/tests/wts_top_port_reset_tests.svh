// Withdrawn port reset tests

    // A frame that the reset cut: whole words of the copy, then the one-byte error word
    function bit reset_cut_of(input wts_copy copy, input wts_frame frame);
      int kept = frame.data.size() - 1;
      if (!frame.err || kept < 8 || kept % 8 != 0 || kept >= copy.data.size()) return 0;
      if (frame.data[kept] != 8'h00) return 0;
      for (int i = 0; i < kept; i++) if (frame.data[i] != copy.data[i]) return 0;
      return 1;
    endfunction

    // Name the copies whose bytes a stray frame carries, to show a splice
    function string reset_stray_text(input wts_frame frame, input wts_copy copies[$]);
      string text = $sformatf("%0d bytes, tuser %0d", frame.data.size(), frame.err);
      int offset = 0;
      while (offset < frame.data.size()) begin
        int best = -1;
        int best_length = 0;
        foreach (copies[c]) begin
          int length = 0;
          while (offset + length < frame.data.size() && length < copies[c].data.size() &&
                 frame.data[offset+length] == copies[c].data[length])
            length++;
          if (length > best_length) begin
            best = c;
            best_length = length;
          end
        end
        if (best_length < 14) begin
          text = {text, $sformatf(", %0d unknown bytes", frame.data.size() - offset)};
          break;
        end
        text = {text, $sformatf(", bytes %0d to %0d are the first %0d of frame %0d (%0d bytes)",
                                offset, offset + best_length - 1, best_length,
                                copies[best].frame_id, copies[best].data.size())};
        offset += best_length;
      end
      return text;
    endfunction

    // Hold the MAC of a port until the queued copies are stored, then let them go
    task reset_offer(input int target, input int sources[$], input int lengths[$],
                     output wts_verdict verdicts[$]);
      bit [47:0] destination = station(2300 + target);
      verdicts = {};
      mac_insert(1, destination, 12'(1 << target), 1);
      tx_blocked[target] = 1;
      foreach (lengths[k]) begin
        wts_verdict verdict = send(sources[k], 0, frame_of(destination, station(2310 + k), untagged,
                                                            lengths[k]));
        check(verdict.copies.size() == 1 && !verdict.cut_through && verdict.copies[0].port == target,
              $sformatf("model stores frame %0d for port %0d only", verdict.frame_id, target));
        board.withdraw(verdict.copies[0]);
        verdicts.push_back(verdict);
        wait_rx_idle(100);
      end
    endtask

    // Let the MAC go and stall it once the first word of copy number cut_index is accepted
    task reset_stall_at(input int target, input int cut_index, input int stall_cycles,
                        output longint stall_start);
      int starts = 0;
      bit was_open = tx_open[2*target];
      longint limit = cycle + 100000;
      tx_blocked[target] = 0;
      while (starts <= cut_index && cycle < limit) begin
        @(tick);
        if (tx_open[2*target] && !was_open) starts++;
        was_open = tx_open[2*target];
      end
      tx_blocked[target] = 1;
      stall_start = cycle;
      check(starts > cut_index, $sformatf("port %0d started copy %0d", target, cut_index));
      note($sformatf("port %0d: MAC stalled for %0d cycles after the first word of copy %0d",
                     target, stall_cycles, cut_index));
    endtask

    // Set PORT_RESET[target] and clear it again, hold_cycles apart or back to back for -1, and
    // give the cycles in which the two writes were raised
    task reset_request_withdraw(input int target, input int hold_cycles, output longint set_at,
                                output longint clear_at);
      wts_axil_request set_request = new();
      wts_axil_request clear_request = new();
      set_request.write = 1;
      set_request.addr = WTS_WIN_GLOBAL + 20'(WTS_REG_PORT_RESET);
      set_request.data = 32'(1 << target);
      set_request.strb = 4'hF;
      clear_request.write = 1;
      clear_request.addr = set_request.addr;
      clear_request.data = 0;
      clear_request.strb = 4'hF;

      // Queue both writes together for the shortest pulse the bus allows
      axil_requests.push_back(set_request);
      if (hold_cycles >= 0) begin
        while (!set_request.done) @(tick);
        wait_cycles(hold_cycles);
      end
      axil_requests.push_back(clear_request);
      while (!set_request.done || !clear_request.done) @(tick);
      check(set_request.resp == WTS_AXI_OKAY && clear_request.resp == WTS_AXI_OKAY,
            "PORT_RESET writes answered OKAY");
      note($sformatf("PORT_RESET bit %0d written in cycle %0d, cleared in cycle %0d", target,
                     set_request.raised, clear_request.raised));
      set_at = set_request.raised;
      clear_at = clear_request.raised;
    endtask

    // Sort the egress frames of the port into whole copies, one cut copy and strays, then
    // reconcile them with TX_DISCARDS
    task reset_judge(input int target, input wts_verdict verdicts[$], input int cut_index,
                     input longint discards_before, input string phase);
      wts_copy copies[$];
      int outcome[$];
      int whole = 0;
      int cut = 0;
      int missing = 0;
      int strays = 0;
      longint discards;
      foreach (verdicts[v]) foreach (verdicts[v].copies[c]) copies.push_back(verdicts[v].copies[c]);
      foreach (copies[c]) outcome.push_back(0);

      foreach (board.unmatched[f]) begin
        wts_frame frame = board.unmatched[f];
        int found = -1;
        if (frame.stream != 2 * target) begin
          check(0, $sformatf("%s: frame of %0d bytes on tx stream %0d", phase, frame.data.size(),
                             frame.stream));
          continue;
        end
        foreach (copies[c]) begin
          if (found >= 0 || outcome[c] != 0) continue;
          if (!frame.err && wts_scoreboard::same(copies[c].data, frame.data)) begin
            found = c;
            outcome[c] = 1;
            whole++;
          end else if (reset_cut_of(copies[c], frame)) begin
            found = c;
            outcome[c] = 2;
            cut++;
            note($sformatf("%s: frame %0d cut after %0d bytes with the error word", phase,
                           copies[c].frame_id, frame.data.size() - 1));
          end
        end
        if (found < 0) begin
          strays++;
          check(0, $sformatf("%s: port %0d sent a frame that is no copy: %s", phase, target,
                             reset_stray_text(frame, copies)));
        end
      end
      board.unmatched = {};

      // Counters follow what left
      foreach (copies[c]) begin
        if (outcome[c] != 1) begin
          model.tx_frames[target]--;
          model.tx_octets[target] -= copies[c].data.size() + FCS_BYTES;
        end
        if (outcome[c] == 2) model.tx_errors[target]++;
        if (outcome[c] == 0) begin
          missing++;
          note($sformatf("%s: frame %0d (%0d bytes) never left", phase, copies[c].frame_id,
                         copies[c].data.size()));
        end
      end
      stat_read(port_stat(target, WTS_STAT_TX_DISCARDS), discards);
      discards -= discards_before;
      note($sformatf("%s: %0d copies offered, %0d whole, %0d cut, %0d missing, %0d strays, TX_DISCARDS %0d",
                     phase, copies.size(), whole, cut, missing, strays, discards));

      if (cut_index >= 0)
        check(outcome[cut_index] == 2, $sformatf(
              "%s: frame %0d ends with the error word", phase, copies[cut_index].frame_id));
      check(cut == ((cut_index >= 0) ? 1 : 0), $sformatf("%s: %0d frames cut", phase, cut));
      check(whole + cut + discards == copies.size() && discards == missing, $sformatf(
            "%s: whole %0d + cut %0d + TX_DISCARDS %0d != %0d offered, %0d missing", phase, whole,
            cut, discards, copies.size(), missing));
    endtask

    // Stall the MAC inside one copy, request the reset and withdraw it during the stall
    task reset_withdraw_run(input int target, input int sources[$], input int lengths[$],
                            input int cut_index, input int stall_cycles, input int request_delay,
                            input int hold_cycles, input string phase);
      wts_verdict verdicts[$];
      longint discards_before;
      longint stall_start;
      longint set_at;
      longint clear_at;
      logic [31:0] status;
      board.collect_unmatched = 1;
      stat_read(port_stat(target, WTS_STAT_TX_DISCARDS), discards_before);

      note($sformatf("%s: %0d frames stored for port %0d", phase, lengths.size(), target));
      reset_offer(target, sources, lengths, verdicts);
      reset_stall_at(target, cut_index, stall_cycles, stall_start);

      // Request and withdraw the reset inside the stall
      wait_cycles(request_delay);
      reset_request_withdraw(target, hold_cycles, set_at, clear_at);
      check(cycle - stall_start < stall_cycles, $sformatf(
            "%s: reset withdrawn %0d cycles into the stall", phase, cycle - stall_start));
      while (cycle - stall_start < stall_cycles) @(tick);
      tx_blocked[target] = 0;

      // Check the outcome once the port is quiet
      drain();
      reg_read(WTS_WIN_GLOBAL + 20'(WTS_REG_PORT_RESET_STATUS), status);
      check(status[target] == 0, $sformatf("%s: port %0d out of reset", phase, target));
      reset_judge(target, verdicts, cut_index, discards_before, phase);
      board.collect_unmatched = 0;
    endtask

    // Long frame X stalled in its first words, the request held for about 6 cycles
    task test_port_reset_stall();
      int target = (num_ports > 2) ? 2 : last_port();
      int sources[$];
      int lengths[$] = '{200, 640, 1358, 900, 1400, 420};
      int others[$];
      wait_init();
      for (int p = 0; p < num_ports; p++) if (p != target) others.push_back(p);
      foreach (lengths[k]) sources.push_back(others[k%others.size()]);
      reset_withdraw_run(target, sources, lengths, 2, 400, 2, 6, "stall");
      expect_delivered("stall");
      final_checks();
    endtask

    // A 1,400-byte frame stalled after its first word and a 500-byte frame behind it
    task test_port_reset_withdraw();
      int sources[$] = '{0, 0};
      int lengths[$] = '{1400, 500};
      wait_init();
      reset_withdraw_run(last_port(), sources, lengths, 0, 300, 2, 0, "withdraw");
      expect_delivered("withdraw");
      final_checks();
    endtask

    // The same with both writes queued back to back
    task test_port_reset_pulse();
      int sources[$] = '{0, 0};
      int lengths[$] = '{1400, 500};
      wait_init();
      reset_withdraw_run(last_port(), sources, lengths, 0, 300, 2, -1, "pulse");
      expect_delivered("pulse");
      final_checks();
    endtask

    // Request and withdraw on an idle port, then traffic through it
    task test_port_reset_idle();
      int target = last_port();
      int sources[$] = '{0, 0, 1};
      int lengths[$] = '{1400, 500, 64};
      wts_verdict verdicts[$];
      longint discards_before;
      longint set_at;
      longint clear_at;
      logic [31:0] status;
      int polls = 0;
      wait_init();
      board.collect_unmatched = 1;
      stat_read(port_stat(target, WTS_STAT_TX_DISCARDS), discards_before);

      note($sformatf("idle: reset requested and withdrawn on port %0d", target));
      reset_request_withdraw(target, 0, set_at, clear_at);
      do begin
        reg_read(WTS_WIN_GLOBAL + 20'(WTS_REG_PORT_RESET_STATUS), status);
        polls++;
      end while (status[target] && polls < 500);
      check(!status[target], $sformatf("idle: port %0d out of reset", target));

      note("idle: frames through the port afterwards");
      reset_offer(target, sources, lengths, verdicts);
      tx_blocked[target] = 0;
      drain();
      reset_judge(target, verdicts, -1, discards_before, "idle");
      board.collect_unmatched = 0;
      expect_delivered("idle");
      final_checks();
    endtask

    // Copies that wait held for the gate of class 5 on a 10 Gb/s port, a stored copy prefetched
    // on the express stream or a cut-through copy opened at its decision, see PORT_RESET set and
    // cleared at once. A preemptable frame stalled on the MAC keeps the port out of reset, and the
    // request cuts it. Each held copy must leave whole when the gate opens, or count once in
    // TX_DISCARDS.
    task test_port_reset_held();
      int target = fast_port_base + 1;
      int source = fast_port_base;
      int pmac_source = fast_port_base + 2;
      bit [47:0] destination = station(2400);
      wts_gate_list list;
      wts_copy copies[$];
      bit cut_due[$];
      int outcome[$];
      longint base;
      longint discards_before;
      longint discards;
      int whole = 0;
      int cut = 0;
      int missing = 0;
      logic [31:0] status;
      longint set_at;
      longint clear_at;
      time_log.clear();
      time_log.recording = 1;
      wait_init();
      mac_insert(1, destination, 12'(1 << target), 1);

      // Classes 0 to 3 preemptable, class 5 closed for 6 us of every 8 us
      tx_verify_status[target] = 2'(WTS_VERIFY_SUCCEEDED);
      reg_write(port_reg(target, WTS_REG_PORT_PREEMPT), 32'h0F);
      model.preempt_classes[target] = 8'h0F;
      set_port_bit(target, WTS_PORT_CTRL_PREEMPT_EN, 1);
      wait_cycles(20);
      check(model.preempt_active(target), $sformatf("port %0d preemption active", target));
      list = sched_list('{8'hDF, 8'hFF}, '{6000, 2000}, '{0, 0}, 8000);
      base = ((latest_ns() + 30000) / 1000) * 1000;
      sched_change(target, list, base, "held list");
      while (latest_ns() < base) @(tick);
      board.collect_unmatched = 1;
      stat_read(port_stat(target, WTS_STAT_TX_DISCARDS), discards_before);

      for (int cut_through = 0; cut_through < 2; cut_through++) begin
        set_port_bit(target, WTS_PORT_CTRL_CUT_THROUGH, 1'(cut_through));
        for (int k = 0; k < 6; k++) begin
          string phase = $sformatf("%s, request %0d cycles in",
                                   cut_through ? "opened copy" : "prefetch", 40 * k);
          wts_verdict stalled;
          wts_verdict held;
          longint limit;

          // Stall a preemptable frame on the MAC after its first word
          sched_wait_phase(list, 50, 150);
          stalled = send(pmac_source, 0, frame_of(destination, station(2402),
                                                  {ctag(pcp_of(target, 2), 1)}, 1200));
          limit = cycle + 5000;
          while (!tx_open[2*target+1] && cycle < limit) @(tick);
          tx_blocked[target] = 1;
          check(tx_open[2*target+1], $sformatf("%s: preemptable frame started", phase));

          // Hold a class 5 copy and pulse the request
          held = send(source, 0, frame_of(destination, station(2401), {ctag(pcp_of(target, 5), 1)},
                                          cut_through ? 600 : 300));
          check(held.copies.size() == 1 && held.cut_through == 1'(cut_through) &&
                held.copies[0].port == target, $sformatf(
                "%s: model %s frame %0d for port %0d only", phase,
                cut_through ? "cuts through" : "stores", held.frame_id, target));
          foreach (stalled.copies[c]) begin
            board.withdraw(stalled.copies[c]);
            copies.push_back(stalled.copies[c]);
            cut_due.push_back(1);
          end
          foreach (held.copies[c]) begin
            board.withdraw(held.copies[c]);
            copies.push_back(held.copies[c]);
            cut_due.push_back(0);
          end
          if (!cut_through) wait_rx_idle(100);
          wait_cycles(40 * k);
          reset_request_withdraw(target, -1, set_at, clear_at);
          check((latest_ns() - list.start) % list.cycle_time < 6000, $sformatf(
                "%s: request withdrawn while the gate is closed", phase));
          wait_cycles(50);
          tx_blocked[target] = 0;
        end
      end
      drain();

      // The preemptable frames end with the error word, the held copies leave whole
      foreach (copies[c]) outcome.push_back(0);
      foreach (board.unmatched[f]) begin
        wts_frame frame = board.unmatched[f];
        int found = -1;
        foreach (copies[c]) begin
          if (found >= 0 || outcome[c] != 0 || frame.stream / 2 != target) continue;
          if (!cut_due[c] && !frame.err && wts_scoreboard::same(copies[c].data, frame.data)) begin
            found = c;
            outcome[c] = 1;
            whole++;
          end else if (cut_due[c] && reset_cut_of(copies[c], frame)) begin
            found = c;
            outcome[c] = 2;
            cut++;
          end
        end
        if (found < 0)
          check(0, $sformatf("held: stream %0d sent a frame that is no expected copy: %s",
                             frame.stream, reset_stray_text(frame, copies)));
      end
      board.unmatched = {};
      board.collect_unmatched = 0;
      foreach (copies[c]) begin
        if (outcome[c] != 1) begin
          model.tx_frames[target]--;
          model.tx_octets[target] -= copies[c].data.size() + FCS_BYTES;
        end
        if (outcome[c] == 2) model.tx_errors[target]++;
        if (outcome[c] == 0 && !cut_due[c]) begin
          missing++;
          note($sformatf("held: frame %0d (%0d bytes) never left", copies[c].frame_id,
                         copies[c].data.size()));
        end
        check(outcome[c] != 0 || !cut_due[c], $sformatf(
              "held: preemptable frame %0d ends with the error word", copies[c].frame_id));
      end
      stat_read(port_stat(target, WTS_STAT_TX_DISCARDS), discards);
      discards -= discards_before;
      note($sformatf("held: %0d held copies, %0d whole, %0d missing, %0d preemptable frames cut, TX_DISCARDS %0d",
                     copies.size() - cut, whole, missing, cut, discards));
      check(whole + discards == copies.size() / 2 && discards == missing, $sformatf(
            "held: whole %0d + TX_DISCARDS %0d != %0d held copies, %0d missing", whole, discards,
            copies.size() / 2, missing));

      // The port never entered reset
      reg_read(WTS_WIN_GLOBAL + 20'(WTS_REG_IRQ_STATUS), status);
      check(!status[WTS_IRQ_PORT_RESET_DONE], $sformatf(
            "held: port %0d never entered reset, IRQ_STATUS %03x", target, status));
      set_port_bit(target, WTS_PORT_CTRL_CUT_THROUGH, 0);
      reg_write(tas_reg(target, WTS_TAS_REG_GATE_CTRL), 0);
      expect_delivered("held");
      final_checks();
    endtask

// Replication and elimination tests

    // Last word of the frame placed before, so the next one ends after it
    longint frer_last_end;

    function real byte_cycles(input int p);
      return 8.0 * 0.384 / (real'(port_mbps[p]) / 1000.0);
    endfunction

    // Generation entry with every field
    task generator_full(input int handle, input bit gen_en, input int seq, input bit rcv_en,
                        input int index, input logic [11:0] split, input logic [11:0] strip);
      logic [127:0] data = '0;
      data[WTS_GEN_T_GEN_EN_LSB] = gen_en;
      data[WTS_GEN_T_RCV_EN_LSB] = rcv_en;
      data[WTS_GEN_T_RCV_INDEX_LSB+:8] = 8'(index);
      data[WTS_GEN_T_SEQ_LSB+:16] = 16'(seq);
      data[WTS_GEN_T_SPLIT_LSB+:12] = split;
      data[WTS_GEN_T_STRIP_LSB+:12] = strip;
      table_expect_ok(WTS_TBL_GEN, WTS_TBL_OP_WRITE, handle, data, $sformatf(
                      "generator %0d write", handle));
      model.generators[handle] = '{
          gen_en: gen_en,
          rcv_en: rcv_en,
          rcv_index: index,
          seq: 16'(seq),
          split: split,
          strip: strip
      };
    endtask

    // Recovery entry with its reset timer, latent error test and latent reset, whose period
    // counts units of 256 us
    task recovery_full(input int index, input bit match, input int hist_len, input int timeout_us,
                       input bit latent_en, input int paths, input int limit, input int period_us,
                       input int reset_periods = 0);
      logic [127:0] data = '0;
      data[WTS_RCV_T_EN_LSB] = 1'b1;
      data[WTS_RCV_T_MATCH_LSB] = match;
      data[WTS_RCV_T_LATENT_EN_LSB] = latent_en;
      data[WTS_RCV_T_PATHS_LSB+:4] = 4'(paths);
      data[WTS_RCV_T_HIST_LEN_LSB+:6] = 6'(hist_len);
      data[WTS_RCV_T_TIMEOUT_LSB+:20] = 20'(timeout_us);
      data[WTS_RCV_T_LIMIT_LSB+:12] = 12'(limit);
      data[WTS_RCV_T_TEST_PERIOD_LSB+:20] = 20'(period_us);
      data[WTS_RCV_T_RESET_PERIOD_LSB+:12] = 12'(reset_periods);
      table_expect_ok(WTS_TBL_RECOVERY, WTS_TBL_OP_WRITE, index, data, $sformatf(
                      "recovery %0d write", index));
      model.recoveries[index] = '{
          en: 1,
          match: match,
          take_no_seq: 0,
          hist_len: (hist_len < 2) ? 2 : (hist_len > 32) ? 32 : hist_len,
          take_any: 1,
          seq: 0,
          history: 0
      };
      model.recovery_timers(index, timeout_us, latent_en, paths, limit, period_us, cycle,
                            reset_periods);
    endtask

    // R-TAG frame whose payload is marked with its stream and number, so copies are equal
    function wts_frame rtag_frame(input bit [47:0] da, input int vid, input int seq,
                                  input int length, input int mark);
      bit [31:0] tags[$];
      wts_frame frame;
      int at;
      if (vid != 0) tags.push_back(ctag(0, vid));
      tags.push_back(32'hF1C1_0000);
      frame = make_frame(da, station(5900), tags, 16'(seq), length, mark);
      at = 12 + 4 * tags.size() + 2;
      frame.data[at] = 8'h88;
      frame.data[at+1] = 8'hB5;
      frame.id = next_id++;
      return frame;
    endfunction

    // Place a frame so that its last word comes at least 60 cycles after the one before,
    // which keeps the end tokens, and so the recovery steps, in the order of offering.
    // A frame whose recovery step could meet its timer or a latent test either way waits.
    task offer_in_order(input int p, input wts_frame frame, input int index,
                        output wts_verdict verdict, input bit serial = 0);
      real cycles_per_byte = byte_cycles(p);
      int on_wire = frame.data.size() + FCS_BYTES;
      int head = (on_wire < 64) ? on_wire : 64;
      longint start;
      longint at;
      longint last_word;
      int stream = 2 * p;
      start = cycle + 40;
      if ((rx_wire_free[p] + 255) / 256 + 2 > start) start = (rx_wire_free[p] + 255) / 256 + 2;
      if (frer_last_end + 60 - longint'($ceil(on_wire * cycles_per_byte)) > start)
        start = frer_last_end + 60 - longint'($ceil(on_wire * cycles_per_byte));

      // A serial frame starts its header only after the end of the frame before
      if (serial && frer_last_end + 40 - longint'($ceil(head * cycles_per_byte)) > start)
        start = frer_last_end + 40 - longint'($ceil(head * cycles_per_byte));
      forever begin
        at = start + longint'($ceil(head * cycles_per_byte)) + 1;
        last_word = at + longint'($ceil((on_wire - head) * cycles_per_byte)) + 2;
        if (index >= 0 && model.recovery_doubt(index, last_word + 25)) begin
          start += 300;
          continue;
        end
        if (qci_active && qci_doubt(at, last_word)) begin
          start += 37;
          continue;
        end
        break;
      end
      while (cycle < start - 20 || rx_pending[stream].size() != 0 || rx_busy[stream]) @(tick);
      rx_byte64_at[stream] = at;
      model.recovery_at = last_word + 25;
      if (qci_active) qci_commit(last_word);
      verdict = send(p, 0, frame);
      while (rx_pending[stream].size() != 0) @(tick);
      frer_last_end = last_word;
    endtask

    // Arrival order of a stream: loss, duplication and a delay of some frames per member
    function void frer_arrivals(input frer_stream s);
      longint keys[$];
      member_copy_t copies[int];
      int count = 0;
      for (int n = 0; n < s.numbers; n++) begin
        foreach (s.ports[m]) begin
          int copies_of = ($urandom_range(0, 99) < s.loss[m]) ? 0 : 1;
          if (copies_of != 0 && $urandom_range(0, 99) < s.duplicates[m]) copies_of = 2;
          for (int c = 0; c < copies_of; c++) begin
            longint key = 16 * longint'(n) + $urandom_range(0, 16 * s.delays[m] + 15);
            copies[count] = '{
                port: s.ports[m],
                vid: s.vids[m],
                function_index: s.functions[m],
                seq: (s.first_seq + n) % 65536
            };
            keys.push_back(key * 65536 + count);
            count++;
          end
        end
      end
      keys.sort();
      s.arrivals = {};
      foreach (keys[i]) s.arrivals.push_back(copies[int'(keys[i] % 65536)]);
      s.next = 0;
      s.held_until = 0;
    endfunction

    // Install a stream: identification, generation entry with its split and recovery mapping
    task frer_install(input frer_stream s, input int first_handle);
      int handles[int];
      foreach (s.ports[m]) begin
        int vid = (s.vids[m] == 0) ? 1 : s.vids[m];
        if (!handles.exists(vid)) begin
          int handle = first_handle + handles.num();
          handles[vid] = handle;
          sid_write(0, vid, s.da, handle);
          generator_full(handle, 0, 0, 1, s.functions[m], s.split, s.strip);
        end
      end
    endtask

    // Every recovery counter of a function against the model
    task expect_recovery(input int index);
      logic [19:0] base = WTS_WIN_STAT_FRER + 20'(index * WTS_STAT_FRER_STRIDE);
      expect_stat(base + 20'(8 * WTS_FRER_PASSED), model.recovery_passed[index], $sformatf(
                  "recovery %0d PASSED", index));
      expect_stat(base + 20'(8 * WTS_FRER_DISCARDED), model.recovery_discarded[index], $sformatf(
                  "recovery %0d DISCARDED", index));
      expect_stat(base + 20'(8 * WTS_FRER_OUT_OF_ORDER), model.recovery_ooo[index], $sformatf(
                  "recovery %0d OUT_OF_ORDER", index));
      expect_stat(base + 20'(8 * WTS_FRER_ROGUE), model.recovery_rogue[index], $sformatf(
                  "recovery %0d ROGUE", index));
      expect_stat(base + 20'(8 * WTS_FRER_LOST), model.recovery_lost[index], $sformatf(
                  "recovery %0d LOST", index));
      expect_stat(base + 20'(8 * WTS_FRER_TAGLESS), model.recovery_tagless[index], $sformatf(
                  "recovery %0d TAGLESS", index));
      expect_stat(base + 20'(8 * WTS_FRER_RESET), model.recovery_resets[index], $sformatf(
                  "recovery %0d RESET", index));
      expect_stat(base + 20'(8 * WTS_FRER_LATENT_ERROR), model.recovery_latent[index], $sformatf(
                  "recovery %0d LATENT_ERROR", index));
      expect_stat(base + 20'(8 * FRER_LATENT_RESET), model.recovery_latent_resets[index],
                  $sformatf("recovery %0d LATENT_RESET", index));
      note($sformatf(
           "recovery %0d: %0d passed, %0d discarded, %0d out of order, %0d rogue, %0d lost, %0d resets, %0d latent errors, %0d latent resets",
           index, model.recovery_passed[index], model.recovery_discarded[index],
           model.recovery_ooo[index], model.recovery_rogue[index], model.recovery_lost[index],
           model.recovery_resets[index], model.recovery_latent[index],
           model.recovery_latent_resets[index]));
    endtask

    // Wait until every latent test and timer of the functions has surely run, after which
    // nothing changes while the counters are read
    task settle_recovery(input int indexes[$]);
      foreach (indexes[i]) begin
        int index = indexes[i];
        longint expiry;
        if (model.recovery_latent_en[index]) begin
          model.latent_catch_up(index, frer_last_end + 25);
          while (cycle < model.latent_high[index] + 200) @(tick);
          model.latent_catch_up(index, cycle);
        end

        expiry = model.timer_expiry(index);
        while (cycle < expiry) @(tick);
        model.timer_settle(index, cycle);
      end

      // Wait out every latent test or reset that could fall due while the counters are read
      for (int attempt = 0; attempt < 50; attempt++) begin
        longint clear_at = cycle;
        foreach (indexes[i]) begin
          int index = indexes[i];
          model.latent_catch_up(index, cycle);
          if (model.recovery_latent_en[index] && model.recovery_period_us[index] != 0 &&
              cycle + SETTLE_READ_CYCLES >= model.latent_low[index] &&
              model.latent_high[index] + 200 > clear_at)
            clear_at = model.latent_high[index] + 200;
          if (model.resets_on(index) && cycle + SETTLE_READ_CYCLES >= model.reset_low(index) &&
              model.reset_high(index) + 200 > clear_at)
            clear_at = model.reset_high(index) + 200;
        end
        if (clear_at == cycle) return;
        while (cycle < clear_at) @(tick);
      end
      check(0, "recovery counters: no time clear of latent tests and resets to read them");
    endtask

    // Offer the streams in a random interleaving, each with its own pauses
    task frer_run(input frer_stream streams[$], input string phase);
      int remaining;
      int offered = 0;
      do begin
        int ready[$];
        remaining = 0;
        foreach (streams[i]) begin
          if (streams[i].next < streams[i].arrivals.size()) begin
            remaining++;
            if (streams[i].held_until <= cycle) ready.push_back(i);
          end
        end
        if (remaining == 0) break;
        if (ready.size() == 0) begin
          wait_cycles(100);
          continue;
        end
        begin
          frer_stream s = streams[ready[$urandom_range(0, ready.size() - 1)]];
          member_copy_t copy = s.arrivals[s.next];
          wts_verdict verdict;
          offer_in_order(copy.port, rtag_frame(s.da, copy.vid, copy.seq, 64 + (copy.seq * 37) % 117,
                                               (int'(s.da[15:0]) << 16) | copy.seq), copy.function_index,
                         verdict);
          s.next++;
          offered++;
          if (s.pause_every > 0 && s.next % s.pause_every == 0)
            s.held_until = cycle + longint'(s.pause_us) * 384;
          if (offered % 500 == 0) note($sformatf("%s: %0d frames offered", phase, offered));
        end
      end while (1);
      note($sformatf("%s: %0d frames offered", phase, offered));
    endtask

    // R-TAG streams arriving as two or three members on different ports with their own
    // loss, duplication and reordering, vector and match recovery, individual and sequence
    // recovery, splitting on egress
    task test_frer_random();
      frer_stream streams[$];
      int functions[$] = '{0, 1, 2, 3, 4, 5, 6, 7};
      wait_init();
      set_global_ctrl(0, 0);
      vlan_write(20, all_ports, 0, 20, 0);
      vlan_write(21, all_ports, 0, 21, 0);

      // Vector recovery with histories 2, 4, 17 and 32, match recovery, two individual
      // functions and one function whose second path is broken
      for (int k = 0; k < 7; k++) begin
        frer_stream s = new();
        streams.push_back(s);
      end
      streams[0].ports = '{0, 1};
      streams[0].functions = '{0, 0};
      streams[0].loss = '{10, 10};
      streams[0].duplicates = '{5, 5};
      streams[0].delays = '{0, 2};
      streams[0].split = 12'(1 << 8) | 12'(1 << 9);
      streams[0].strip = 12'(1 << 9);
      streams[0].first_seq = 65450;
      streams[0].pause_every = 40;
      streams[0].pause_us = 45;
      streams[1].ports = '{2, 3, 8};
      streams[1].functions = '{1, 1, 1};
      streams[1].loss = '{20, 20, 20};
      streams[1].duplicates = '{5, 5, 5};
      streams[1].delays = '{0, 3, 5};
      streams[1].split = 12'(1 << 10) | 12'(1 << 11);
      streams[1].pause_every = 70;
      streams[1].pause_us = 45;
      streams[2].ports = '{9, 10};
      streams[2].functions = '{2, 2};
      streams[2].loss = '{5, 30};
      streams[2].duplicates = '{10, 10};
      streams[2].delays = '{6, 0};
      streams[2].split = 12'(1 << 4) | 12'(1 << 5);
      streams[3].ports = '{4, 5, 11};
      streams[3].functions = '{3, 3, 3};
      streams[3].loss = '{15, 15, 15};
      streams[3].duplicates = '{5, 0, 5};
      streams[3].delays = '{8, 0, 4};
      streams[3].split = 12'(1 << 0) | 12'(1 << 1) | 12'(1 << 2);
      streams[3].strip = 12'(1 << 1);
      streams[3].first_seq = 65400;
      streams[3].pause_every = 90;
      streams[3].pause_us = 60;
      streams[4].ports = '{6, 7};
      streams[4].functions = '{4, 4};
      streams[4].loss = '{10, 10};
      streams[4].duplicates = '{5, 5};
      streams[4].delays = '{0, 2};
      streams[4].split = 12'(1 << 3) | 12'(1 << 8);
      streams[5].ports = '{0, 11};
      streams[5].vids = '{20, 21};
      streams[5].functions = '{5, 6};
      streams[5].loss = '{0, 0};
      streams[5].duplicates = '{20, 20};
      streams[5].delays = '{2, 2};
      streams[5].split = 12'(1 << 6) | 12'(1 << 7);
      streams[6].ports = '{1, 9};
      streams[6].functions = '{7, 7};
      streams[6].loss = '{0, 100};
      streams[6].duplicates = '{0, 0};
      streams[6].delays = '{0, 0};
      streams[6].split = 12'(1 << 2) | 12'(1 << 10);
      foreach (streams[i]) begin
        streams[i].da = station(5000 + i);
        streams[i].numbers = 220;
        if (streams[i].vids.size() == 0) foreach (streams[i].ports[m]) streams[i].vids.push_back(0);
        if (i != 0 && i != 3) streams[i].first_seq = $urandom_range(0, 65535);
        frer_install(streams[i], 60 + 4 * i);
        frer_arrivals(streams[i]);
        note($sformatf("stream %0d: %0d members, %0d arrivals from %0d numbers", i,
                       streams[i].ports.size(), streams[i].arrivals.size(), streams[i].numbers));
      end
      recovery_full(0, 0, 2, 30, 0, 2, 0, 0);
      recovery_full(1, 0, 4, 30, 0, 3, 0, 0);
      recovery_full(2, 0, 17, 0, 1, 2, 8, 200, 2);
      recovery_full(3, 0, 32, 40, 0, 3, 0, 0);
      recovery_full(4, 1, 2, 0, 0, 2, 0, 0);
      recovery_full(5, 0, 4, 0, 0, 1, 0, 0);
      recovery_full(6, 0, 8, 0, 0, 1, 0, 0);
      recovery_full(7, 0, 8, 0, 1, 2, 4, 100, 1);

      frer_last_end = cycle;
      frer_run(streams, "member streams");
      drain();
      expect_delivered("recovered streams");
      settle_recovery(functions);
      foreach (functions[i]) expect_recovery(functions[i]);
      final_checks();
    endtask

    // One frame of a directed sequence, after a pause in microseconds
    task wrap_step(input frer_stream s, input int member, input int seq, input int pause_us);
      wts_verdict verdict;
      if (pause_us > 0) wait_cycles(pause_us * 384);
      offer_in_order(s.ports[member], rtag_frame(s.da, 0, seq, 80, (int'(s.da[15:0]) << 16) | seq),
                     s.functions[member], verdict);
      note($sformatf("number %0d on port %0d: %s", seq, s.ports[member],
                     verdict.reason == WTS_DROP_NONE ? "passes" : "discarded"));
    endtask

    // Sequence wrap with duplicates across a reset timeout, in vector and match recovery
    task test_frer_wrap();
      frer_stream streams[2];
      int functions[$] = '{10, 11};
      wait_init();
      foreach (streams[i]) begin
        streams[i] = new();
        streams[i].da = station(5100 + i);
        streams[i].ports = '{8 + 2 * i, 9 + 2 * i};
        streams[i].functions = '{10 + i, 10 + i};
        streams[i].vids = '{0, 0};
        streams[i].split = 12'(1 << (3 + i));
        frer_install(streams[i], 80 + 2 * i);
      end
      recovery_full(10, 0, 8, 20, 0, 2, 0, 0);
      recovery_full(11, 1, 2, 20, 0, 2, 0, 0);
      frer_last_end = cycle;

      foreach (streams[i]) begin
        frer_stream s = streams[i];
        note($sformatf("%s recovery: duplicates across the wrap", i == 0 ? "vector" : "match"));
        wrap_step(s, 0, 65533, 0);
        wrap_step(s, 1, 65533, 0);
        wrap_step(s, 0, 65534, 0);
        wrap_step(s, 0, 65535, 0);
        wrap_step(s, 1, 65534, 0);
        wrap_step(s, 1, 65535, 0);
        wrap_step(s, 0, 0, 0);
        wrap_step(s, 1, 0, 0);

        // The timer runs out between the two copies of one number
        note("reset timeout between the copies of 0 and 65535");
        wrap_step(s, 1, 65535, 35);
        wrap_step(s, 0, 1, 0);
        wrap_step(s, 1, 1, 0);
        wrap_step(s, 0, 0, 0);

        // A pause below the timeout keeps the state
        note("pause below the timeout");
        wrap_step(s, 0, 2, 12);
        wrap_step(s, 1, 2, 0);

        // The timer runs out right at the wrap, then old and new numbers meet
        note("reset timeout just before the wrap");
        wrap_step(s, 0, 65534, 0);
        wrap_step(s, 0, 65535, 30);
        wrap_step(s, 1, 65535, 0);
        wrap_step(s, 1, 0, 0);
        wrap_step(s, 0, 65534, 0);
        wrap_step(s, 0, 0, 0);
        wrap_step(s, 1, 1, 25);
        wrap_step(s, 0, 1, 0);
        wrap_step(s, 0, 3, 0);
        wrap_step(s, 1, 2, 0);
      end
      drain();
      expect_delivered("wrap");
      settle_recovery(functions);
      foreach (functions[i]) expect_recovery(functions[i]);
      final_checks();
    endtask

    // Stream filters, gates and meters in front of recovery. Admin states and closing latches
    // of the gates are mirrored here, and every frame is placed where its gate state, its
    // octet budget and its meter color are certain.
    sgate_state_t qci_admin[64];
    bit qci_latch[64];
    bit qci_invalid_en[64];
    bit qci_octets_en[64];
    int qci_list_gate;
    int qci_octets[$];
    longint qci_budget[longint];
    wts_meter_model qci_meters[int];
    longint qci_after_low[int];
    longint qci_after_high[int];
    int qci_handle;
    int qci_length;
    int qci_pcp;
    bit qci_dei;
    bit qci_active;
    // Outcome of the frame being placed
    sgate_state_t qci_state;
    bit qci_charged;
    longint qci_event;
    bit qci_octet_drop;
    int qci_color;
    wts_meter_model qci_trial;
    int qci_colors[3];
    int qci_octet_drops;
    int qci_invalid;

    // Start of the list entry that a header at this time sees, and that entry's octet limit
    function longint qci_entry(input longint at_ns, output int limit);
      wts_sgate_list list = sgate_model.lists[0];
      sgate_state_t state;
      longint start = list.event_at(at_ns, state);
      longint offset = start - list.cycle_start(at_ns);
      longint position = 0;
      limit = 0;
      foreach (list.entries[i]) begin
        if (position == offset) limit = qci_octets[i];
        position += list.step(i);
      end
      return start;
    endfunction

    // 1 when the outcome of the frame at this placement is not certain
    function bit qci_doubt(input longint at, input longint last_word);
      filter_t filter = model.filters[qci_handle];
      int gate = filter.gate_id;
      bit applies = filter.valid && filter.pmask[qci_pcp];
      bit sdu_over;
      bit gated;
      qci_charged = 0;
      qci_octet_drop = 0;
      qci_color = 0;
      qci_state = qci_admin[gate];
      if (!applies) return 0;

      // Gate state over the span in which the header can reach it
      if (filter.gate_en && gate == qci_list_gate && sgate_model.lists.size() != 0) begin
        sgate_state_t early = sgate_model.state(planned_ns(at + 2));
        sgate_state_t late = sgate_model.state(planned_ns(at + 36));
        if (early.open != late.open || early.ipv_valid != late.ipv_valid || early.ipv != late.ipv)
          return 1;
        qci_state = early;
      end
      if (qci_latch[gate]) qci_state.open = 0;
      gated = filter.gate_en && !filter.blocked && !qci_state.open;
      sdu_over = filter.max_sdu != 0 && qci_length > filter.max_sdu;

      // Octet budget of the entry that the end token is charged to
      if (filter.gate_en && gate == qci_list_gate && !filter.blocked && !gated && !sdu_over) begin
        int limit;
        int late_limit;
        longint early = qci_entry(planned_ns(last_word - 2), limit);
        if (early != qci_entry(planned_ns(last_word + 40), late_limit)) return 1;
        qci_charged = 1;
        qci_event = early;
        if (limit != 0) begin
          if (!qci_budget.exists(early)) qci_budget[early] = limit;
          qci_octet_drop = qci_length > qci_budget[early];
        end else begin
          qci_charged = 0;
        end
      end

      // Meter color over the span of its coloring
      if (filter.meter_en && !filter.blocked && !gated && !sdu_over && !qci_octet_drop) begin
        int least;
        int most;
        int m = filter.meter_id;
        qci_trial = meter_copy(qci_meters[m]);
        refresh_count(m, qci_after_low[m], qci_after_high[m], last_word + 3, last_word + 42,
                      least, most);
        qci_trial.refreshes(least, most);
        qci_color = qci_trial.color(qci_length, qci_dei);
        if (qci_color < 0) return 1;
        qci_trial.take(qci_length, qci_color);
      end else begin
        qci_color = -2;
      end
      return 0;
    endfunction

    // Hand the certain outcome to the switch model and update the mirrors
    function void qci_commit(input longint last_word);
      filter_t filter = model.filters[qci_handle];
      int gate = filter.gate_id;
      bit applies = filter.valid && filter.pmask[qci_pcp];
      if (!applies) return;
      model.gates[gate] = '{open: qci_state.open, ipv_valid: qci_state.ipv_valid, ipv: qci_state.ipv};
      if (filter.gate_en && !filter.blocked && !qci_state.open && qci_invalid_en[gate]) begin
        qci_latch[gate] = 1;
        qci_invalid++;
      end
      if (qci_charged) begin
        if (qci_octet_drop) begin
          model.octets_exceeded = 1;
          qci_octet_drops++;
          if (qci_octets_en[gate]) qci_latch[gate] = 1;
        end else begin
          qci_budget[qci_event] -= qci_length;
        end
      end
      if (qci_color >= 0) begin
        int m = filter.meter_id;
        qci_meters[m] = qci_trial;
        qci_after_low[m] = last_word + 3;
        qci_after_high[m] = last_word + 42;
        qci_colors[qci_color]++;
        model.meters[m] = '{
            committed: (qci_color == 0) ? 1024 * longint'(qci_length + FCS_BYTES) : 0,
            excess: (qci_color == 1) ? 1024 * longint'(qci_length + FCS_BYTES) : 0,
            drop_yellow: qci_trial.drop_yellow
        };
      end
    endfunction

    // Wait until the last frame has ended, so a register or table write meets no frame
    task qci_quiet();
      while (cycle < frer_last_end + 60) @(tick);
    endtask

    task qci_admin_state(input int gate, input sgate_state_t state);
      qci_quiet();
      reg_write(sgate_reg(gate, WTS_SGATE_REG_ADMIN_STATE), {27'b0, 3'(state.ipv), state.ipv_valid,
                                                             state.open});
      qci_admin[gate] = state;
    endtask

    task qci_clear_latch(input int gate, input int latch_bit);
      qci_quiet();
      reg_write(sgate_reg(gate, WTS_SGATE_REG_CLOSE_STATUS), 32'(1 << latch_bit));
      qci_latch[gate] = 0;
    endtask

    // List with octet limits, its base time ahead so that the change time is the base time
    task qci_list(input int gate, input wts_sgate_list list, input int octets[$]);
      longint base = ((latest_ns() + 40000) / 1000) * 1000;
      logic [31:0] status;
      foreach (list.entries[i]) begin
        logic [127:0] data = sgate_word(list.entries[i].state, list.entries[i].interval);
        data[WTS_SGATE_T_OCTETS_LSB+:WTS_SGATE_OCTETS_W] = WTS_SGATE_OCTETS_W'(octets[i]);
        table_expect_ok(WTS_TBL_SGATE_LIST, WTS_TBL_OP_WRITE, gate * WTS_SGATE_ENTRIES + i, data,
                        $sformatf("gate %0d entry %0d write", gate, i));
      end
      reg_write(sgate_reg(gate, WTS_SGATE_REG_ADMIN_LIST_LEN), 32'(list.entries.size()));
      reg_write(sgate_reg(gate, WTS_SGATE_REG_ADMIN_CYCLE_TIME), 32'(list.cycle_time));
      reg_write(sgate_reg(gate, WTS_SGATE_REG_ADMIN_BASE_NS), 32'(base));
      reg_write(sgate_reg(gate, WTS_SGATE_REG_ADMIN_BASE_SEC_LO), 0);
      reg_write(sgate_reg(gate, WTS_SGATE_REG_ADMIN_BASE_SEC_HI), 0);
      reg_write(sgate_reg(gate, WTS_SGATE_REG_CTRL),
                32'((1 << WTS_SGATE_CTRL_ENABLE) | (1 << WTS_SGATE_CTRL_CONFIG_CHANGE)));
      check(base >= latest_ns() + 4096 + 2000, $sformatf(
            "gate %0d: base time %0d ns well after the request", gate, base));
      list.start = base;
      sgate_model.lists.push_back(list);
      qci_octets = octets;
      qci_list_gate = gate;
      while (latest_ns() < base + 100) @(tick);
      reg_read(sgate_reg(gate, WTS_SGATE_REG_STATUS), status);
      check(status[WTS_SGATE_STATUS_RUNNING], $sformatf("gate %0d list running, STATUS %02x", gate,
                                                        status));
      note($sformatf("gate %0d: list of %0d entries from %0d ns", gate, list.entries.size(), base));
    endtask

    // Qci in front of recovery on the same streams under random traffic
    task test_psfp_frer_random();
      frer_stream streams[2];
      int functions[$] = '{20, 21};
      int handles[3] = '{100, 101, 102};
      wts_sgate_list list;
      int remaining;
      int offered = 0;
      reset_cycle = cycle;
      time_log.clear();
      time_log.recording = 1;
      wait_init();
      set_global_ctrl(0, 0);
      sgate_model = new();
      qci_list_gate = -1;
      foreach (qci_admin[g]) qci_admin[g] = '{open: 1, ipv_valid: 0, ipv: 0};
      vlan_write(30, all_ports, 0, 30, 0);
      vlan_write(31, all_ports, 0, 31, 0);

      // Odd classes leave on the preemptable stream of the split ports, so the IPV shows
      foreach (handles[i]) begin
        int p = (i == 2) ? 11 : 4;
        reg_write(port_reg(p, WTS_REG_PORT_PREEMPT), 32'hAA);
        model.preempt_classes[p] = 8'hAA;
        set_port_bit(p, WTS_PORT_CTRL_PREEMPT_EN, 1);
      end

      // Two streams, one on two handles of its own VLANs and one on a single handle
      foreach (streams[i]) streams[i] = new();
      streams[0].da = station(5200);
      streams[0].ports = '{8, 9};
      streams[0].vids = '{30, 31};
      streams[0].functions = '{20, 20};
      streams[0].loss = '{10, 10};
      streams[0].duplicates = '{10, 10};
      streams[0].delays = '{0, 3};
      streams[0].split = 12'(1 << 4) | 12'(1 << 5);
      streams[1].da = station(5201);
      streams[1].ports = '{10, 2};
      streams[1].vids = '{0, 0};
      streams[1].functions = '{21, 21};
      streams[1].loss = '{10, 10};
      streams[1].duplicates = '{10, 10};
      streams[1].delays = '{2, 0};
      streams[1].split = 12'(1 << 6) | 12'(1 << 11);
      foreach (streams[i]) begin
        streams[i].numbers = 300;
        streams[i].first_seq = $urandom_range(0, 65535);
        frer_install(streams[i], 100 + 2 * i);
        frer_arrivals(streams[i]);
      end
      recovery_full(20, 0, 32, 20, 0, 2, 0, 0);
      recovery_full(21, 1, 2, 20, 0, 2, 0, 0);

      // Filter 100 blocks on oversize and skips PCP 4, 101 has a color-aware coupled meter and
      // closes its gate on invalid receive, 102 runs a list with octet limits and a meter that
      // drops yellow
      filter_write_full(100, 1, 0, 8'hEF, 200, 1, 10, 0, 0);
      filter_write_full(101, 0, 0, 8'hFF, 230, 1, 11, 1, 40);
      filter_write_full(102, 0, 0, 8'hFF, 0, 1, 12, 1, 41);
      qci_meters[40] = new();
      qci_meters[40].cir = 52429;
      qci_meters[40].eir = 26214;
      qci_meters[40].cbs = 1500;
      qci_meters[40].ebs = 1000;
      qci_meters[40].coupling = 1;
      qci_meters[40].aware = 1;
      qci_meters[41] = new();
      qci_meters[41].cir = 20000;
      qci_meters[41].eir = 10000;
      qci_meters[41].cbs = 1000;
      qci_meters[41].ebs = 600;
      qci_meters[41].drop_yellow = 1;
      foreach (qci_meters[m]) begin
        meter_configure(m, qci_meters[m]);
        qci_after_low[m] = cycle;
        qci_after_high[m] = cycle;
      end
      reg_write(sgate_reg(11, WTS_SGATE_REG_CLOSE_CTRL), 32'(1 << WTS_SGATE_CLOSE_INVALID_RX));
      qci_invalid_en[11] = 1;
      reg_write(sgate_reg(12, WTS_SGATE_REG_CLOSE_CTRL), 32'(1 << WTS_SGATE_CLOSE_OCTETS));
      qci_octets_en[12] = 1;
      list = new();
      list.entries.push_back('{state: '{open: 1, ipv_valid: 1, ipv: 5}, interval: 30000});
      list.entries.push_back('{state: '{open: 0, ipv_valid: 0, ipv: 0}, interval: 8000});
      list.entries.push_back('{state: '{open: 1, ipv_valid: 0, ipv: 0}, interval: 12000});
      list.cycle_time = 50000;
      qci_list(12, list, '{900, 0, 400});

      // Random frames with gate changes, latch clears and unblocking between them
      frer_last_end = cycle;
      do begin
        int ready[$];
        int pick;
        remaining = 0;
        foreach (streams[i]) if (streams[i].next < streams[i].arrivals.size()) ready.push_back(i);
        if (ready.size() == 0) break;
        pick = $urandom_range(0, 99);
        if (pick < 3) begin
          qci_admin_state(10, '{open: $urandom_range(0, 4) != 0, ipv_valid: $urandom_range(0, 1),
                                ipv: $urandom_range(0, 7)});
        end else if (pick < 6) begin
          qci_admin_state(11, '{open: $urandom_range(0, 4) != 0, ipv_valid: $urandom_range(0, 1),
                                ipv: $urandom_range(0, 7)});
        end else if (pick < 16 && qci_latch[11]) begin
          qci_clear_latch(11, WTS_SGATE_CLOSE_INVALID_RX);
        end else if (pick < 26 && qci_latch[12]) begin
          qci_clear_latch(12, WTS_SGATE_CLOSE_OCTETS);
        end else if (pick < 30 && model.filters[100].blocked) begin
          qci_quiet();
          filter_write_full(100, 1, 0, 8'hEF, 200, 1, 10, 0, 0);
        end
        begin
          frer_stream s = streams[ready[$urandom_range(0, ready.size() - 1)]];
          member_copy_t copy = s.arrivals[s.next];
          wts_verdict verdict;
          wts_frame frame;
          bit [31:0] tags[$];
          qci_length = $urandom_range(64, 280);
          qci_pcp = (copy.vid != 0) ? $urandom_range(0, 7) : 0;
          qci_dei = (copy.vid != 0) ? ($urandom_range(0, 2) == 0) : 0;
          if (s == streams[1]) qci_handle = 102;
          else qci_handle = (copy.vid == 31) ? 101 : 100;
          if (copy.vid != 0) tags.push_back(ctag(qci_pcp, copy.vid, qci_dei));
          tags.push_back(32'hF1C1_0000);
          frame = make_frame(s.da, station(5901), tags, 16'(copy.seq), qci_length, next_id);
          frame.data[12+4*tags.size()+2] = 8'h88;
          frame.data[12+4*tags.size()+3] = 8'hB5;
          frame.id = next_id++;
          qci_active = 1;
          offer_in_order(copy.port, frame, copy.function_index, verdict, 1);
          qci_active = 0;
          s.next++;
          offered++;
          if (offered % 200 == 0) note($sformatf("Qci and recovery: %0d frames offered", offered));
        end
      end while (1);
      qci_quiet();
      note($sformatf("Qci and recovery: %0d frames, %0d green, %0d yellow, %0d red, %0d over the octet limit, %0d closing on invalid receive",
                     offered, qci_colors[0], qci_colors[1], qci_colors[2], qci_octet_drops,
                     qci_invalid));
      drain();
      expect_delivered("Qci and recovery");
      settle_recovery(functions);
      foreach (functions[i]) expect_recovery(functions[i]);
      foreach (handles[i]) begin
        logic [19:0] stats = WTS_WIN_STAT_FILTER + 20'(handles[i] * WTS_STAT_FILTER_STRIDE);
        expect_stat(stats + 20'(WTS_STAT_FILTER_MATCHING), model.filter_matching[handles[i]],
                    $sformatf("filter %0d MATCHING", handles[i]));
        expect_stat(stats + 20'(WTS_STAT_FILTER_PASSING), model.filter_passing[handles[i]],
                    $sformatf("filter %0d PASSING", handles[i]));
        expect_stat(stats + 20'(WTS_STAT_FILTER_GATE_DROP), model.filter_gate_drop[handles[i]],
                    $sformatf("filter %0d GATE_DROP", handles[i]));
        expect_stat(stats + 20'(WTS_STAT_FILTER_SDU_DROP), model.filter_sdu_drop[handles[i]],
                    $sformatf("filter %0d SDU_DROP", handles[i]));
        expect_stat(stats + 20'(WTS_STAT_FILTER_METER_DROP), model.filter_meter_drop[handles[i]],
                    $sformatf("filter %0d METER_DROP", handles[i]));
      end
      check(qci_colors[0] > 0 && qci_colors[1] > 0 && qci_colors[2] > 0 && qci_octet_drops > 0 &&
            qci_invalid > 0, "every color, an octet drop and an invalid receive were met");
      time_log.recording = 0;
      final_checks();
    endtask

    // Copies that never left were refused at admission, which drops every copy of a frame
    function int settle_refused(input wts_verdict verdicts[$], input string what);
      int refused = 0;
      foreach (verdicts[v]) begin
        int seen = 0;
        foreach (verdicts[v].copies[c]) if (verdicts[v].copies[c].seen != null) seen++;
        if (seen != 0) begin
          check(seen == verdicts[v].copies.size(), $sformatf(
                "%s: frame %0d left on %0d of its %0d ports", what, verdicts[v].frame_id, seen,
                verdicts[v].copies.size()));
          continue;
        end
        foreach (verdicts[v].copies[c]) begin
          board.withdraw(verdicts[v].copies[c]);
          model.refuse(verdicts[v].copies[c]);
        end
        if (verdicts[v].copies.size() != 0) refused++;
      end
      note($sformatf("%s: %0d of %0d frames refused at admission", what, refused, verdicts.size()));
      return refused;
    endfunction

    // A split copy that left a port, passed on by a neighbour bridge that tags it with its
    // own VID, to a port of the receiving side
    task loop_back(input wts_copy copy, input int p, input int vid, inout wts_verdict verdicts[$]);
      wts_frame frame = new();
      wts_verdict verdict;
      bit [31:0] tag = ctag(0, vid);
      for (int i = 0; i < 12; i++) frame.data.push_back(copy.seen.data[i]);
      for (int i = 3; i >= 0; i--) frame.data.push_back(tag[8*i+:8]);
      for (int i = 12; i < copy.seen.data.size(); i++) frame.data.push_back(copy.seen.data[i]);
      frame.id = next_id++;
      offer_in_order(p, frame, 30, verdict);
      verdicts.push_back(verdict);
    endtask

    // Buffer exhaustion while split frames hold cells on two ports, with the receiving side
    // recovering the two copies
    task test_split_recovery();
      int source = 8;
      int held = 9;
      int first = 10;
      int bulk_source = 11;
      bit [47:0] split_da = station(5400);
      wts_verdict split_verdicts[$];
      wts_verdict bulk_frames[$];
      wts_verdict received[$];
      int looped[int];
      int functions[$] = '{30};
      bit bulk_on;
      int lost_numbers = 0;
      logic [31:0] used;
      wait_init();
      set_global_ctrl(0, 0);
      board.defer_order = 1;

      // A bulk pool of 1,024 cells, so admission refuses bulk frames while cells are left
      reg_write(WTS_WIN_GLOBAL + 20'(WTS_REG_SCHED_CELL_RESERVE), num_cells - 6 * num_ports - 1024);
      for (int p = 0; p < num_ports; p++) set_max_len(p, 2000);
      mac_insert(1, station(5300 + held), 12'(1 << held), 1);
      mac_insert(1, station(5300 + first), 12'(1 << first), 1);

      // Splitting side, and the receiving side with one function for both VIDs
      sid_write(0, 1, split_da, 110);
      generator_full(110, 1, 65520, 0, 0, 12'(1 << held) | 12'(1 << first), 0);
      vlan_write(40, all_ports, 0, 40, 0);
      vlan_write(41, all_ports, 0, 41, 0);
      sid_write(0, 40, split_da, 111);
      sid_write(0, 41, split_da, 112);
      generator_full(111, 0, 0, 1, 30, 12'(1 << 6), 12'(1 << 6));
      generator_full(112, 0, 0, 1, 30, 12'(1 << 6), 12'(1 << 6));
      recovery_full(30, 0, 32, 0, 0, 2, 0, 0);

      note($sformatf("split frames from port %0d held on ports %0d and %0d", source, held, first));
      tx_blocked[held] = 1;
      tx_blocked[first] = 1;
      for (int k = 0; k < 12; k++)
        split_verdicts.push_back(send(source, 0, frame_of(split_da, station(5401), untagged, 1000)));
      wait_rx_idle(300);

      note("maximum-size bulk to the held ports fills the pool, more split frames between");
      for (int k = 0; k < 72; k++) begin
        int from = (k % 3 == 0) ? bulk_source : k % 4;
        bulk_frames.push_back(send(from, 0, frame_of(station(5300 + ((k % 2) ? held : first)),
                                                       station(5410 + from), untagged, 1996)));
        if (k % 3 == 1)
          split_verdicts.push_back(send(source, 0, frame_of(split_da, station(5401), untagged, 1000)));
      end
      wait_rx_idle(300);
      reg_read(WTS_WIN_GLOBAL + 20'(WTS_REG_BUF_USED), used);
      note($sformatf("%0d cells used with both ports held, 8 more split frames", used));
      for (int k = 0; k < 8; k++)
        split_verdicts.push_back(send(source, 0, frame_of(split_da, station(5401), untagged, 1000)));
      wait_rx_idle(300);

      // The first port drains while bulk keeps the pool full behind the held port, and its
      // split copies reach the receiving side meanwhile
      note($sformatf("port %0d released, its split copies looped back to port 5 as VID 41", first));
      tx_blocked[first] = 0;
      bulk_on = 1;
      frer_last_end = cycle;
      fork
        begin
          while (bulk_on) begin
            if (rx_pending[2*bulk_source].size() < 2)
              bulk_frames.push_back(send(bulk_source, 0, frame_of(station(5300 + held),
                                                                    station(5410 + bulk_source),
                                                                    untagged, 1996)));
            @(tick);
          end
        end
        begin
          longint quiet = cycle;
          while (cycle < quiet + 30000) begin
            foreach (split_verdicts[v]) begin
              wts_copy copy = split_verdicts[v].copies.size() == 2 ? split_verdicts[v].copies[1] : null;
              if (copy != null && copy.port == first && copy.seen != null &&
                  !looped.exists(copy.frame_id)) begin
                looped[copy.frame_id] = 1;
                loop_back(copy, 5, 41, received);
                quiet = cycle;
              end
            end
            @(tick);
          end
          bulk_on = 0;
        end
      join
      wait_rx_idle(300);
      note($sformatf("%0d copies looped back from port %0d", looped.num(), first));

      // The held port drains last, 40 short split frames follow so that the numbers lost
      // to refusals leave the history, and the copies of the held port take the other path
      note($sformatf("port %0d released, its split copies looped back to port 4 as VID 40", held));
      tx_blocked[held] = 0;
      drain(3000, 800000);
      for (int k = 0; k < 40; k++)
        split_verdicts.push_back(send(source, 0, frame_of(split_da, station(5401), untagged, 120)));
      drain();
      foreach (split_verdicts[v]) begin
        wts_copy copy = split_verdicts[v].copies.size() == 2 ? split_verdicts[v].copies[0] : null;
        if (copy != null && copy.port == held && copy.seen != null) loop_back(copy, 4, 40, received);
      end
      drain();

      // Refused frames explain every copy that did not leave
      check(settle_refused(split_verdicts, "split frames") > 0,
            "some split frames were refused while the pool was full");
      void'(settle_refused(bulk_frames, "bulk frames"));
      void'(settle_refused(received, "receiving side"));
      foreach (received[v])
        if (received[v].reason == WTS_DROP_NONE && received[v].copies.size() != 0 &&
            received[v].copies[0].seen == null)
          lost_numbers++;
      note($sformatf("%0d numbers passed by recovery and then refused at admission", lost_numbers));
      board.settle_order();
      expect_delivered("split and recovery");
      settle_recovery(functions);
      expect_recovery(30);
      for (int p = 0; p < num_ports; p++) set_max_len(p, 1522);
      final_checks();
    endtask

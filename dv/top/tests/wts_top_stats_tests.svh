// Counter and table race tests

    // Every port at its line rate to its partner port, with receive errors and stream filters
    task test_counters_linerate();
      longint stop_at;
      wait_init();
      for (int p = 0; p < num_ports; p++) mac_insert(1, station(3400 + p), 12'(1 << p), 1);

      // Filters with a maximum SDU on the streams towards even ports
      for (int q = 0; q < num_ports; q += 2) begin
        sid_write(0, 1, station(3400 + q), 60 + q);
        filter_write(60 + q, 0, 0, 8'hFF, 1200);
      end

      note("line-rate traffic on every port, 64 to 1518 bytes");
      stop_at = cycle + 24000;
      for (int p = 0; p < num_ports; p++) begin
        longint wire_cycles = 0;
        real byte_cycles = 8.0 * 0.384 / (real'(port_mbps[p]) / 1000.0);
        while (wire_cycles < 24000) begin
          int kind = $urandom_range(0, 39);
          int length = $urandom_range(60, 1514);
          wts_frame frame;
          if (kind == 0) length = $urandom_range(20, 59);
          if (kind == 1) length = $urandom_range(1519, 1700);
          frame = frame_of(station(3400 + (p ^ 1) % num_ports), station(3500 + p), untagged, length);
          if (kind == 2) frame.bad_fcs = 1;
          if (kind == 3) frame = frame_of(BROADCAST, station(3500 + p), untagged, length);
          void'(send(p, $urandom_range(0, 1), frame));
          wire_cycles += longint'(real'(length + FCS_BYTES + WIRE_OVERHEAD) * byte_cycles);
        end
      end
      drain(3000, 600000);
      expect_delivered("line rate");
      note($sformatf("traffic ended %0d cycles after its planned end", cycle - stop_at));

      // Per-filter counters of every installed filter
      for (int q = 0; q < num_ports; q += 2) begin
        logic [19:0] base = WTS_WIN_STAT_FILTER + 20'((60 + q) * WTS_STAT_FILTER_STRIDE);
        expect_stat(base + 20'(WTS_STAT_FILTER_MATCHING), model.filter_matching[60+q], $sformatf(
                    "filter %0d MATCHING", 60 + q));
        expect_stat(base + 20'(WTS_STAT_FILTER_PASSING), model.filter_passing[60+q], $sformatf(
                    "filter %0d PASSING", 60 + q));
        expect_stat(base + 20'(WTS_STAT_FILTER_GATE_DROP), 0, $sformatf("filter %0d GATE_DROP",
                                                                         60 + q));
        expect_stat(base + 20'(WTS_STAT_FILTER_SDU_DROP), model.filter_sdu_drop[60+q], $sformatf(
                    "filter %0d SDU_DROP", 60 + q));
        expect_stat(base + 20'(WTS_STAT_FILTER_METER_DROP), 0, $sformatf("filter %0d METER_DROP",
                                                                          60 + q));
      end
      final_checks();
    endtask

    // Possible outcome of a frame that races a table operation
    typedef struct {
      bit [11:0] ports;
      bit rtag;
    } race_outcome_t;

    int race_ids[$];
    // R-TAG numbers of race frames that took an outcome with an R-TAG, in frame order
    int race_numbers[$];

    // Send a frame outside the model, which cannot know the outcome
    function void race_send(input int p, input wts_frame frame);
      sent[frame.id] = frame;
      rx_pending[2*p].push_back(frame);
      race_ids.push_back(frame.id);
    endfunction

    // Frame id behind the tags, an R-TAG and the EtherType, as frame_of writes it
    function int payload_id(input wts_frame frame);
      int at = 12;
      while ({frame.data[at], frame.data[at+1]} inside {16'h8100, 16'h88A8}) at += 4;
      if ({frame.data[at], frame.data[at+1]} == model.rtag_etype) at += 6;
      return {frame.data[at+2], frame.data[at+3], frame.data[at+4], frame.data[at+5]};
    endfunction

    // Copy bytes of an outcome, with the R-TAG number of the seen copy
    function bit copy_fits(input wts_frame ingress, input wts_frame seen, input bit rtag);
      byte unsigned expected[$] = ingress.data;
      if (rtag) begin
        if (seen.data.size() < 18) return 0;
        expected = {ingress.data[0:11], 8'hF1, 8'hC1, 8'h00, 8'h00, seen.data[16], seen.data[17],
                    ingress.data[12:$]};
      end
      return wts_scoreboard::same(expected, seen.data);
    endfunction

    // Judge the race frames: each takes one outcome, in order, and the table change
    // applies to no header before the command and to every header after the answer
    task race_judge(input race_outcome_t outcomes[$], input int first_new, input longint command,
                    input longint answer, input string what, output int chosen[$]);
      wts_frame copies[int][$];
      int last = 0;
      int counts[$];
      foreach (outcomes[o]) counts.push_back(0);
      chosen = {};
      foreach (board.unmatched[i]) begin
        int id = payload_id(board.unmatched[i]);
        bit known = 0;
        foreach (race_ids[r]) if (race_ids[r] == id) known = 1;
        if (known) copies[id].push_back(board.unmatched[i]);
        else check(0, $sformatf("%s: unexpected frame of %0d bytes on stream %0d", what,
                                board.unmatched[i].data.size(), board.unmatched[i].stream));
      end
      board.unmatched = {};
      foreach (race_ids[r]) begin
        int id = race_ids[r];
        wts_frame ingress = sent[id];
        bit [11:0] ports = 0;
        int found = -1;
        if (copies.exists(id)) foreach (copies[id][c]) ports |= 12'(1 << (copies[id][c].stream / 2));
        foreach (outcomes[o]) begin
          bit fits = (ports == outcomes[o].ports) && copies.exists(id) &&
              copies[id].size() == $countones(ports);
          if (fits) foreach (copies[id][c]) if (!copy_fits(ingress, copies[id][c], outcomes[o].rtag)) fits = 0;
          if (fits && found < 0) found = o;
        end
        chosen.push_back(found);
        check(found >= 0, $sformatf("%s: frame %0d reached ports %03x, which no outcome allows", what,
                                    id, ports));
        if (found < 0) continue;
        counts[found]++;
        check(found >= last, $sformatf("%s: frame %0d took outcome %0d after outcome %0d", what, id,
                                       found, last));
        if (found > last) last = found;
        if (ingress.byte64_cycle + 32 < command)
          check(found < first_new, $sformatf("%s: frame %0d of byte 64 in cycle %0d saw the change commanded in cycle %0d",
                                             what, id, ingress.byte64_cycle, command));
        if (ingress.byte64_cycle > answer)
          check(found >= first_new, $sformatf("%s: frame %0d of byte 64 in cycle %0d missed the change answered in cycle %0d",
                                              what, id, ingress.byte64_cycle, answer));

        if (outcomes[found].rtag) race_numbers.push_back({copies[id][0].data[16], copies[id][0].data[17]});

        // The model counts what the frame did
        model.rx_frames[ingress.stream/2]++;
        model.rx_octets[ingress.stream/2] += ingress.data.size() + FCS_BYTES;
        foreach (copies[id][c]) begin
          model.tx_frames[copies[id][c].stream/2]++;
          model.tx_octets[copies[id][c].stream/2] += copies[id][c].data.size() + FCS_BYTES;
        end
      end
      begin
        string text = "";
        foreach (counts[o]) text = {text, $sformatf(" %0d", counts[o])};
        note($sformatf("%s: %0d frames, outcomes%s, command in cycle %0d, answer in %0d", what,
                       race_ids.size(), text, command, answer));
      end
      race_ids = {};
    endtask

    // A table command with the cycles of its write and of the answer seen
    task timed_command(input logic [3:0] id, input logic [3:0] op, input int index,
                       input logic [127:0] data, output logic [3:0] status,
                       output logic [127:0] result, output longint command, output longint answer);
      logic [31:0] word;
      int polls = 0;
      for (int i = 0; i < 4; i++)
        reg_write(WTS_WIN_TABLE + 20'(WTS_REG_TBL_DATA0) + 20'(4 * i), data[32*i+:32]);
      reg_write(WTS_WIN_TABLE + 20'(WTS_REG_TBL_INDEX), 32'(index));
      command = cycle;
      reg_write(WTS_WIN_TABLE + 20'(WTS_REG_TBL_CMD), {24'b0, op, id});
      do begin
        reg_read(WTS_WIN_TABLE + 20'(WTS_REG_TBL_STATUS), word);
        polls++;
      end while (word[WTS_TBL_STATUS_BUSY] && polls < 5000);
      answer = cycle;
      status = word[WTS_TBL_STATUS_CODE_LSB+:4];
      for (int i = 0; i < 4; i++)
        reg_read(WTS_WIN_TABLE + 20'(WTS_REG_TBL_DATA0) + 20'(4 * i), result[32*i+:32]);
    endtask

    // Frames of one stream spaced so that some meet the table operation
    task race_stream(input int p, input bit [47:0] da, input bit [31:0] tags[$], input int count,
                     input int spacing);
      for (int k = 0; k < count; k++) begin
        race_send(p, frame_of(da, station(3600 + p), tags, 64));
        wait_cycles(spacing);
      end
    endtask

    // Table operations on the entries that traffic is using at the time
    task test_table_race();
      bit [47:0] mover = station(3700);
      bit [47:0] doomed = station(3701);
      bit [47:0] stream_da = station(3702);
      bit [47:0] newcomer = station(3703);
      bit [11:0] members = 12'(1 << 0 | 1 << 2 | 1 << 4);
      race_outcome_t outcomes[$];
      logic [3:0] status;
      logic [127:0] result;
      logic [127:0] data;
      longint command;
      longint answer;
      int chosen[$];
      int sid_port = fast_port_base + 1;
      wait_init();
      board.collect_unmatched = 1;
      mac_insert(1, station(3710), 12'(1 << 2), 1);
      mac_insert(1, doomed, 12'(1 << 6), 1);
      mac_insert(1, stream_da, 12'(1 << sid_port), 1);

      // INSERT of a static entry while the station moves and frames to it flow
      note("MAC INSERT against learning of the same station and frames to it");
      void'(send(3, 0, frame_of(station(3710), mover, untagged, 64)));
      drain(500);
      fork
        race_stream(fast_port_base, mover, untagged, 40, 30);
        begin
          wait_cycles(300);
          for (int k = 0; k < 6; k++) begin
            void'(send(4, 0, frame_of(station(3710), mover, untagged, 64)));
            wait_cycles(50);
          end
        end
      join_none
      wait_cycles(500);
      data = '0;
      data[WTS_FDB_TD_MAC_LSB+:48] = mover;
      data[WTS_FDB_TD_FID_LSB+:12] = 12'd1;
      data[WTS_FDB_TD_PORTS_LSB+:12] = 12'(1 << 5);
      data[WTS_FDB_TD_STATIC_LSB] = 1'b1;
      timed_command(WTS_TBL_MAC, WTS_TBL_OP_INSERT, 0, data, status, result, command, answer);
      check(status == WTS_TBL_OK && result[WTS_FDB_TD_STATIC_LSB] && result[WTS_FDB_TD_PORTS_LSB+:12] == 12'(1 << 5),
            $sformatf("INSERT answered status %0d, ports %03x", status, result[WTS_FDB_TD_PORTS_LSB+:12]));
      model.macs[{12'd1, mover}] = '{ports: 12'(1 << 5), is_static: 1, last_seen: cycle};
      drain();
      outcomes = '{'{ports: 12'(1 << 3), rtag: 0}, '{ports: 12'(1 << 4), rtag: 0},
                   '{ports: 12'(1 << 5), rtag: 0}};
      race_judge(outcomes, 2, command, answer, "MAC INSERT", chosen);
      mac_lookup(1, mover, status, result);
      check(status == WTS_TBL_OK && result[WTS_FDB_TD_STATIC_LSB] &&
                result[WTS_FDB_TD_PORTS_LSB+:12] == 12'(1 << 5),
            $sformatf("static entry kept against learning: status %0d, static %0d, ports %03x",
                      status, result[WTS_FDB_TD_STATIC_LSB], result[WTS_FDB_TD_PORTS_LSB+:12]));

      // DELETE of an entry that frames use, which then flood
      note("MAC DELETE while frames use the entry");
      fork
        race_stream(fast_port_base + 2, doomed, untagged, 30, 30);
      join_none
      wait_cycles(500);
      data = '0;
      data[WTS_FDB_TD_MAC_LSB+:48] = doomed;
      data[WTS_FDB_TD_FID_LSB+:12] = 12'd1;
      timed_command(WTS_TBL_MAC, WTS_TBL_OP_DELETE, 0, data, status, result, command, answer);
      check(status == WTS_TBL_OK && result[WTS_FDB_TD_PORTS_LSB+:12] == 12'(1 << 6) &&
                result[WTS_FDB_TD_MAC_LSB+:48] == doomed,
            $sformatf("DELETE answered status %0d with ports %03x", status,
                      result[WTS_FDB_TD_PORTS_LSB+:12]));
      model.macs.delete({12'd1, doomed});
      drain();
      outcomes = '{'{ports: 12'(1 << 6), rtag: 0},
                   '{ports: all_ports & ~12'(1 << (fast_port_base + 2)), rtag: 0}};
      race_judge(outcomes, 1, command, answer, "MAC DELETE", chosen);

      // LOOKUP and READ of a station that is being learned
      note("MAC LOOKUP and READ while a new station is learned");
      void'(send(7 % num_ports, 0, frame_of(station(3710), newcomer, untagged, 64)));
      data = '0;
      data[WTS_FDB_TD_MAC_LSB+:48] = newcomer;
      data[WTS_FDB_TD_FID_LSB+:12] = 12'd1;
      wait_cycles(60);
      timed_command(WTS_TBL_MAC, WTS_TBL_OP_LOOKUP, 0, data, status, result, command, answer);
      check(status == WTS_TBL_NOT_FOUND ||
                (status == WTS_TBL_OK && result[WTS_FDB_TD_MAC_LSB+:48] == newcomer &&
                 result[WTS_FDB_TD_PORTS_LSB+:12] == 12'(1 << (7 % num_ports)) &&
                 !result[WTS_FDB_TD_STATIC_LSB]),
            $sformatf("LOOKUP during learning: status %0d, ports %03x", status,
                      result[WTS_FDB_TD_PORTS_LSB+:12]));
      drain(500);
      mac_lookup(1, newcomer, status, result);
      check(status == WTS_TBL_OK && result[WTS_FDB_TD_PORTS_LSB+:12] == 12'(1 << (7 % num_ports)),
            $sformatf("LOOKUP after learning: status %0d", status));
      if (status == WTS_TBL_OK) begin
        int index = int'(result[WTS_FDB_TD_WAY_LSB+:2]) * 2048 + int'(result[WTS_FDB_TD_SET_LSB+:11]);
        logic [127:0] entry;
        table_command(WTS_TBL_MAC, WTS_TBL_OP_READ, index, '0, status, entry);
        check(status == WTS_TBL_OK && entry[WTS_FDB_TD_VALID_LSB] &&
                  entry[WTS_FDB_TD_MAC_LSB+:48] == newcomer,
              $sformatf("READ of way %0d set %0d: status %0d, valid %0d", result[WTS_FDB_TD_WAY_LSB+:2],
                        result[WTS_FDB_TD_SET_LSB+:11], status, entry[WTS_FDB_TD_VALID_LSB]));
      end

      // VLAN member set widened while its broadcasts flow
      note("VLAN WRITE while broadcasts of the VLAN flow");
      vlan_write(300, members, 12'h000, 300, 1);
      fork
        race_stream(0, BROADCAST, {ctag(2, 300)}, 30, 60);
      join_none
      wait_cycles(600);
      data = '0;
      data[WTS_FDB_TD_VLAN_MEMBER_LSB+:12] = members | 12'(1 << 6 | 1 << 8);
      data[WTS_FDB_TD_VLAN_FID_LSB+:12] = 12'd300;
      data[WTS_FDB_TD_VLAN_LEARN_LSB] = 1'b1;
      timed_command(WTS_TBL_VLAN, WTS_TBL_OP_WRITE, 300, data, status, result, command, answer);
      check(status == WTS_TBL_OK, $sformatf("VLAN write status %0d", status));
      model.vlans[300].member = members | 12'(1 << 6 | 1 << 8);
      drain();
      outcomes = '{'{ports: 12'(1 << 2 | 1 << 4), rtag: 0},
                   '{ports: 12'(1 << 2 | 1 << 4 | 1 << 6 | 1 << 8), rtag: 0}};
      race_judge(outcomes, 1, command, answer, "VLAN WRITE", chosen);
      table_command(WTS_TBL_VLAN, WTS_TBL_OP_READ, 300, '0, status, result);
      check(status == WTS_TBL_OK && result[WTS_FDB_TD_VLAN_MEMBER_LSB+:12] == (members | 12'(1 << 6 | 1 << 8)),
            $sformatf("VLAN read back: status %0d, members %03x", status,
                      result[WTS_FDB_TD_VLAN_MEMBER_LSB+:12]));

      // Stream identification installed, then removed, while the stream flows
      note("SID WRITE and removal while the stream flows");
      generator_write(70, 1, 1000, 0, 0);
      race_numbers = {};
      fork
        race_stream(fast_port_base, stream_da, untagged, 30, 30);
      join_none
      wait_cycles(500);
      begin
        bit [60:0] key = {1'b0, 12'd1, stream_da};
        int index = 2 * model.sid_hash(key, WTS_SID_POLY_HALF0);
        data = '0;
        data[WTS_SID_T_MAC_LSB+:48] = stream_da;
        data[WTS_SID_T_VID_LSB+:12] = 12'd1;
        data[WTS_SID_T_HANDLE_LSB+:10] = 10'd70;
        data[WTS_SID_T_VALID_LSB] = 1'b1;
        sid_used[index] = 70;
        timed_command(WTS_TBL_SID, WTS_TBL_OP_WRITE, index, data, status, result, command, answer);
        check(status == WTS_TBL_OK, $sformatf("SID write status %0d", status));
        drain();
        outcomes = '{'{ports: 12'(1 << sid_port), rtag: 0},
                     '{ports: 12'(1 << sid_port), rtag: 1}};
        race_judge(outcomes, 1, command, answer, "SID WRITE", chosen);

        // Inserted numbers count up from the generator's value in frame order
        foreach (chosen[k]) begin
          if (chosen[k] != 1) continue;
          model.generated[70]++;
          model.generators[70].seq++;
        end
        table_command(WTS_TBL_SID, WTS_TBL_OP_READ, index, '0, status, result);
        check(status == WTS_TBL_OK && result[95:0] == data[95:0], $sformatf(
              "SID read back: status %0d, %024x", status, result[95:0]));
        table_command(WTS_TBL_GEN, WTS_TBL_OP_READ, 70, '0, status, result);
        check(result[WTS_GEN_T_SEQ_LSB+:16] == 16'(model.generators[70].seq), $sformatf(
              "generator 70 sequence %0d, expected %0d", result[WTS_GEN_T_SEQ_LSB+:16],
              model.generators[70].seq));

        fork
          race_stream(fast_port_base, stream_da, untagged, 30, 30);
        join_none
        wait_cycles(500);
        timed_command(WTS_TBL_SID, WTS_TBL_OP_WRITE, index, '0, status, result, command, answer);
        check(status == WTS_TBL_OK, $sformatf("SID removal status %0d", status));
        drain();
        outcomes = '{'{ports: 12'(1 << sid_port), rtag: 1},
                     '{ports: 12'(1 << sid_port), rtag: 0}};
        race_judge(outcomes, 1, command, answer, "SID removal", chosen);
        foreach (chosen[k]) begin
          if (chosen[k] != 0) continue;
          model.generated[70]++;
          model.generators[70].seq++;
        end
      end
      foreach (race_numbers[k])
        check(race_numbers[k] == 1000 + k, $sformatf("R-TAG number %0d of the stream is %0d", k,
                                                     race_numbers[k]));
      check(race_numbers.size() == model.generated[70], $sformatf(
            "%0d R-TAG numbers seen, %0d frames generated", race_numbers.size(), model.generated[70]));
      expect_stat(WTS_WIN_STAT_GEN + 20'(70 * WTS_STAT_GEN_STRIDE), model.generated[70],
                  "GEN_FRAME of handle 70");
      board.collect_unmatched = 0;
      expect_delivered("table races");
      reset_access();
      final_checks();
    endtask

    // An access raised in the first cycle after a per-port reset ends. A cut-through copy
    // to the port holds the reset open until its ingress frame ends.
    task reset_access();
      int p = 1;
      int source = 0;
      bit [47:0] target = station(3720);
      wts_verdict verdict;
      wts_frame ingress;
      wts_axil_request request = new();
      logic [31:0] status;
      int polls = 0;
      note("per-port reset held by a cut-through copy, then a read in its first cycle after");
      set_port_bit(source, WTS_PORT_CTRL_CUT_THROUGH, 1);
      set_port_bit(p, WTS_PORT_CTRL_CUT_THROUGH, 1);
      set_max_len(source, 2000);
      mac_insert(1, target, 12'(1 << p), 1);
      tx_blocked[p] = 1;
      verdict = send(source, 0, frame_of(target, station(3721), untagged, 1996));
      ingress = sent[verdict.frame_id];
      check(verdict.cut_through && verdict.copies.size() == 1, "model cuts the long frame through");
      while (ingress.byte64_cycle == 0 || cycle < ingress.byte64_cycle + 300) @(tick);

      // The first word waits at the held MAC and leaves with a one-byte error word
      reg_write(WTS_WIN_GLOBAL + 20'(WTS_REG_PORT_RESET), 32'(1 << p));
      rx_expect_ready[p] = 0;
      begin
        wts_copy copy = verdict.copies[0];
        wts_copy marked = new();
        board.withdraw(copy);
        marked.port = p;
        marked.stream = copy.stream;
        marked.tc = copy.tc;
        marked.ingress_stream = copy.ingress_stream;
        marked.frame_id = copy.frame_id;
        for (int i = 0; i < 8; i++) marked.data.push_back(copy.data[i]);
        marked.data.push_back(8'h00);
        marked.err = 1;
        board.expected[copy.stream].push_front(marked);
        model.tx_frames[p]--;
        model.tx_octets[p] -= copy.data.size() + FCS_BYTES;
        model.tx_errors[p]++;
      end
      wait_cycles(50);
      tx_blocked[p] = 0;
      do begin
        reg_read(WTS_WIN_GLOBAL + 20'(WTS_REG_PORT_RESET_STATUS), status);
        polls++;
      end while (!status[p] && polls < 200);
      check(status[p], $sformatf("port %0d in reset", p));
      reg_write(WTS_WIN_GLOBAL + 20'(WTS_REG_PORT_RESET), 0);
      check(ingress.last_cycle == 0, "the ingress frame still arrives when the reset is released");

      // Raised as soon as the port is ready again
      request.write = 0;
      request.addr = port_reg(p, WTS_REG_PORT_STATUS);
      request.after_port_ready = p;
      axil_requests.push_back(request);
      while (!request.done) @(tick);
      check(request.raised == rx_ready_rise[p], $sformatf(
            "read raised in cycle %0d, port %0d ready again from cycle %0d", request.raised, p,
            rx_ready_rise[p]));
      check(request.resp == WTS_AXI_OKAY && !request.data[WTS_PORT_STATUS_IN_RESET], $sformatf(
            "PORT_STATUS %02x, response %0d, in the first cycle after the reset", request.data,
            request.resp));
      check(rx_ready_rise[p] > ingress.last_cycle, "the reset ended after the ingress frame");
      rx_expect_ready[p] = 1;
      drain();

      note("traffic through the port after its reset");
      void'(send(source, 0, frame_of(target, station(3721), untagged, 300)));
      void'(send(p, 0, frame_of(station(3721), station(3722), untagged, 300)));
      drain();
      expect_delivered("after the per-port reset");
    endtask

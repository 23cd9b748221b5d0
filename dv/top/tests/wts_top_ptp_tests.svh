// One-step and two-step timestamp tests

    // Time base registers
    task ptp_write(input logic [11:0] offset, input logic [31:0] data);
      reg_write(WTS_WIN_PTP + 20'(offset), data);
    endtask

    task set_addend(input logic [39:0] addend);
      ptp_write(WTS_PTP_REG_ADDEND_LO, addend[31:0]);
      ptp_write(WTS_PTP_REG_ADDEND_HI, 32'(addend[39:32]));
      note($sformatf("addend %010x", addend));
    endtask

    // Set or add a step value of signed seconds and nanoseconds
    task step_time(input bit add, input longint seconds, input int nanoseconds);
      ptp_write(WTS_PTP_REG_STEP_SEC_LO, seconds[31:0]);
      ptp_write(WTS_PTP_REG_STEP_SEC_HI, 32'(seconds[47:32]));
      ptp_write(WTS_PTP_REG_STEP_NS, 32'(nanoseconds));
      ptp_write(WTS_PTP_REG_STEP_FRAC, 0);
      ptp_write(WTS_PTP_REG_STEP_CMD, add ? 32'(WTS_PTP_STEP_ADD) : 32'(WTS_PTP_STEP_SET));
    endtask

    task set_latencies(input int p, input logic [31:0] rx_latency, input logic [31:0] tx_latency);
      reg_write(port_reg(p, WTS_REG_PORT_RX_LATENCY), rx_latency);
      reg_write(port_reg(p, WTS_REG_PORT_TX_LATENCY), tx_latency);
      model.rx_latency[p] = rx_latency;
      model.tx_latency[p] = tx_latency;
    endtask

    function void push16(input wts_frame frame, input bit [15:0] value);
      frame.data.push_back(value[15:8]);
      frame.data.push_back(value[7:0]);
    endfunction

    // gPTP message behind the given VLAN tags and an optional R-TAG
    function wts_frame ptp_frame(input bit [47:0] da, input bit [47:0] sa, input bit [31:0] tags[$],
                                 input bit with_rtag, input int rtag_seq, input int message_type,
                                 input bit [63:0] correction, input int domain);
      wts_frame frame = new();
      int length = (message_type == 2 || message_type == 3) ? 54 : 44;
      frame.id = next_id++;
      for (int i = 5; i >= 0; i--) frame.data.push_back(da[8*i+:8]);
      for (int i = 5; i >= 0; i--) frame.data.push_back(sa[8*i+:8]);
      foreach (tags[t]) begin
        push16(frame, tags[t][31:16]);
        push16(frame, tags[t][15:0]);
      end
      if (with_rtag) begin
        push16(frame, model.rtag_etype);
        push16(frame, 16'h0000);
        push16(frame, 16'(rtag_seq));
      end
      push16(frame, 16'h88F7);

      // Common header, then the body of the message type
      frame.data.push_back(8'(message_type));
      frame.data.push_back(8'h02);
      push16(frame, 16'(length));
      frame.data.push_back(8'(domain));
      frame.data.push_back(8'h00);
      push16(frame, 16'h0000);
      for (int i = 7; i >= 0; i--) frame.data.push_back(correction[8*i+:8]);
      repeat (4) frame.data.push_back(8'h00);
      push16(frame, 16'h0200);
      push16(frame, 16'h00FF);
      push16(frame, 16'hFE00);
      push16(frame, 16'h0001);
      push16(frame, 16'h0001);
      push16(frame, 16'(frame.id));
      frame.data.push_back(8'(message_type == 0 ? 0 : message_type == 1 ? 1 :
                              message_type == 8 ? 2 : 5));
      frame.data.push_back(8'h7F);
      for (int i = 34; i < length; i++) frame.data.push_back(8'(frame.id * 7 + i));
      while (frame.data.size() < 60) frame.data.push_back(8'h00);
      return frame;
    endfunction

    function bit [63:0] random_correction();
      bit [63:0] value = {$urandom, $urandom};
      case ($urandom_range(0, 3))
        0: value = 64'(value[31:0]);
        1: value = -64'(value[39:0]);
        default: ;
      endcase
      return value;
    endfunction

    // Ports of the timestamp tests: two ingress and two one-step egress ports
    int ptp_fids[3] = '{1, 100, 200};
    int ptp_fast_in;
    int ptp_fast_out;
    int ptp_slow_in;
    int ptp_slow_out;
    bit [47:0] ptp_inserted;
    bit [47:0] ptp_stripped;
    bit [47:0] ptp_unicast = station(2099);
    bit [47:0] ptp_unicast_slow = station(2098);

    task ptp_setup();
      bit [11:0] members;
      bit [11:0] outputs;
      ptp_fast_in = fast_port_base;
      ptp_fast_out = fast_port_base + 1;
      ptp_slow_in = 2;
      ptp_slow_out = 3;
      ptp_inserted = station(2001);
      ptp_stripped = station(2002);
      members = 12'((1 << ptp_fast_in) | (1 << ptp_fast_out) | (1 << ptp_slow_in) |
                    (1 << ptp_slow_out));
      outputs = 12'((1 << ptp_fast_out) | (1 << ptp_slow_out));
      board.model = model;
      time_log.clear();
      time_log.recording = 1;
      wait_init();

      // Latencies with fractions, an S-tag ingress and an S-tag egress
      set_latencies(ptp_fast_in, 32'h0123_8000, 32'h0000_0000);
      set_latencies(ptp_slow_in, 32'h0045_0001, 32'h0000_0000);
      set_latencies(ptp_fast_out, 32'h0000_0000, 32'h0067_4000);
      set_latencies(ptp_slow_out, 32'h0000_0000, 32'h0001_FFFF);
      set_port_bit(ptp_slow_in, WTS_PORT_CTRL_STAG, 1);
      set_port_bit(ptp_slow_out, WTS_PORT_CTRL_STAG, 1);
      vlan_write(100, members, 12'(1 << ptp_fast_out), 100, 1);
      vlan_write(200, members, 12'(1 << ptp_slow_out), 200, 1);

      // Peer and end-to-end addresses reach both egress ports in every FID
      foreach (ptp_fids[f]) begin
        mac_insert(ptp_fids[f], GPTP_PEER, outputs, 1);
        mac_insert(ptp_fids[f], GPTP_E2E, outputs, 1);
      end

      // One talker gets an R-TAG on egress, another loses its R-TAG on the fast port
      foreach (ptp_fids[f]) begin
        sid_write(1, ptp_fids[f], ptp_inserted, 40);
        sid_write(1, ptp_fids[f], ptp_stripped, 41);
      end
      generator_write(40, 1, 16'hFFF0, 0, 0);
      generator_write(41, 0, 0, 0, 12'(1 << ptp_fast_out));
      foreach (ptp_fids[f]) begin
        mac_insert(ptp_fids[f], ptp_unicast, 12'(1 << ptp_fast_out), 1);
        mac_insert(ptp_fids[f], ptp_unicast_slow, 12'(1 << ptp_slow_out), 1);
      end
    endtask

    // Every message type, tag layout and R-TAG case from both ingress ports
    task ptp_burst(input int rounds, input bit events_only = 0, input bit [47:0] da_override = 0);
      bit [31:0] layouts[4][$];
      int types[6] = '{0, 1, 2, 3, 8, 11};
      bit [47:0] talkers[3];
      layouts[0] = {};
      layouts[1] = {ctag(7, 100)};
      layouts[2] = {ctag(5, 0)};
      layouts[3] = {stag(6, 200), ctag(3, 100)};
      talkers[0] = station(2000);
      talkers[1] = ptp_inserted;
      talkers[2] = ptp_stripped;
      for (int round = 0; round < rounds; round++) begin
        foreach (types[t]) begin
          if (events_only && types[t] > 3) continue;
          foreach (layouts[l]) begin
            for (int with_rtag = 0; with_rtag < 2; with_rtag++) begin
              int source = ($urandom_range(0, 1) == 0) ? ptp_fast_in : ptp_slow_in;
              int talker = $urandom_range(0, 2);
              bit pmac = $urandom_range(0, 1);
              bit [47:0] da = (types[t] == 2 || types[t] == 3) ? GPTP_PEER : GPTP_E2E;
              wts_frame frame;
              if (da_override != 0) da = da_override;
              frame = ptp_frame(da, talkers[talker], layouts[l], with_rtag, $urandom_range(0, 65535),
                                types[t], random_correction(), $urandom_range(0, 127));

              // The generator numbers frames in arrival order, so its talker keeps to one stream
              if (talkers[talker] == ptp_inserted) begin
                source = ptp_fast_in;
                pmac = 0;
              end
              void'(send(source, pmac, frame));
            end
          end
        end
      end
    endtask

    // The scapy frames of every tag layout, once each
    task ptp_pcap_frames();
      wts_frame frames[$];
      int count = read_pcap("dv/tests/cases/ptp.pcap", frames);
      check(count > 0, $sformatf("dv/tests/cases/ptp.pcap holds frames (%0d)", count));
      foreach (frames[i]) begin
        frames[i].id = next_id++;
        void'(send((i % 2 == 0) ? ptp_fast_in : ptp_slow_in, 0, frames[i]));
      end
    endtask

    // tshark's correction field in nanoseconds and fraction against the model
    task ptp_subns_check();
      string pcap_path = {out_dir, "/egress_matched.pcap"};
      string fields_path = {out_dir, "/egress_correction.txt"};
      int status;
      int fd;
      int index = 0;
      int decoded = 0;
      status = $system({"tshark -n -r ", pcap_path, " -T fields -E occurrence=f",
                        " -e ptp.v2.sequenceid -e ptp.v2.correction.ns -e ptp.v2.correction.subns > ",
                        fields_path, " 2>> ", out_dir, "/tshark.log"});
      check(status == 0, $sformatf("tshark correction decode exit status %0d", status));
      if (status != 0) return;
      fd = $fopen(fields_path, "r");
      foreach (board.matched[i]) begin
        wts_copy copy = board.matched[i];
        string line;
        int sequence_id;
        longint nanoseconds;
        real fraction;
        int fields;
        if ($fgets(line, fd) == 0) break;
        index++;
        if (!copy.ptp) continue;
        fields = $sscanf(line, "%d\t%d\t%f", sequence_id, nanoseconds, fraction);
        check(fields == 3 && sequence_id == copy.ptp_seq &&
                  nanoseconds == (copy.correction >>> 16) &&
                  longint'(fraction * 65536.0) == longint'(copy.correction & 64'hFFFF),
              $sformatf("tshark frame %0d: sequence %0d, correction %0d ns + %f, model %0d: %0d ns + %0d/65536",
                        index, sequence_id, nanoseconds, fraction, copy.ptp_seq,
                        copy.correction >>> 16, copy.correction & 64'hFFFF));
        decoded++;
      end
      $fclose(fd);
      check(index == board.matched.size(), "tshark listed every frame for the correction check");
      note($sformatf("tshark correction fields of %0d PTP frames checked", decoded));
    endtask

    // Egress ports one-step or two-step
    task ptp_mode(input bit one_step);
      set_port_bit(ptp_fast_out, WTS_PORT_CTRL_ONE_STEP, one_step);
      set_port_bit(ptp_slow_out, WTS_PORT_CTRL_ONE_STEP, one_step);
    endtask

    function int one_step_copies();
      int count = 0;
      foreach (board.matched[i]) if (board.matched[i].one_step) count++;
      return count;
    endfunction

    // Two-step records of the matched copies not yet read from the FIFO
    wts_copy ts_waiting[$];

    function void ts_collect(input int from);
      for (int i = from; i < board.matched.size(); i++)
      if (board.matched[i].ptp_event && !board.matched[i].one_step)
        ts_waiting.push_back(board.matched[i]);
    endfunction

    // Read every FIFO entry and match it with a waiting record
    task ts_read_all(input int expected_count, input bit expect_overflow, input string phase);
      logic [31:0] status;
      logic [31:0] words[8];
      int entries;
      reg_read(WTS_WIN_TX + 20'(WTS_TX_REG_TS_STATUS), status);
      entries = int'(status[4:0]);
      check(entries == expected_count && status[WTS_TX_TS_OVERFLOW_BIT] == expect_overflow,
            $sformatf("%s: TS_STATUS %03x, expected %0d entries and overflow %0d", phase, status,
                      expected_count, expect_overflow));
      for (int e = 0; e < entries; e++) begin
        int found = -1;
        for (int w = 0; w < 8; w++) reg_read(WTS_WIN_TX + 20'(WTS_TX_REG_TS_DATA0) + 20'(4 * w), words[w]);
        foreach (ts_waiting[i]) begin
          wts_copy copy = ts_waiting[i];
          if (words[0][15:0] == 16'(copy.ptp_seq) && words[0][27:24] == 4'(copy.ptp_msgtype) &&
              words[1][4:0] == 5'(copy.stream)) begin
            found = i;
            break;
          end
        end
        check(found >= 0, $sformatf("%s: FIFO entry of stream %0d, sequence %0d, type %0d is unexpected",
                                    phase, words[1][4:0], words[0][15:0], words[0][27:24]));
        if (found >= 0) begin
          wts_copy copy = ts_waiting[found];
          bit [111:0] ingress = model.ingress_time(copy.ingress);
          bit [111:0] egress = model.egress_time(copy.seen);
          check(words[0][23:16] == 8'(copy.ptp_domain), $sformatf(
                "%s: frame %0d domain %0d, expected %0d", phase, copy.frame_id, words[0][23:16],
                copy.ptp_domain));
          check({words[1][31:16], words[2], words[3]} == {ingress[79:64], ingress[63:0]},
                $sformatf("%s: frame %0d ingress %04x.%08x.%08x, expected %04x.%08x.%08x", phase,
                          copy.frame_id, words[1][31:16], words[2], words[3], ingress[79:64],
                          ingress[63:32], ingress[31:0]));
          check({words[5][15:0], words[4], words[6], words[7]} == egress, $sformatf(
                "%s: frame %0d egress %04x%08x.%08x.%08x, expected %012x.%08x.%08x", phase,
                copy.frame_id, words[5][15:0], words[4], words[6], words[7], egress[111:64],
                egress[63:32], egress[31:0]));
          ts_waiting.delete(found);
        end
      end
      reg_read(WTS_WIN_TX + 20'(WTS_TX_REG_TS_STATUS), status);
      check(status[4:0] == 0, $sformatf("%s: FIFO empty after reading, TS_STATUS %03x", phase, status));
    endtask

    // One-step corrections with back-to-back and random MAC readiness, then two-step records
    task test_one_step();
      int first;
      logic [31:0] irq_status;
      ptp_setup();
      ptp_mode(1);

      note("one-step frames of every type and layout, MAC ready every cycle");
      ptp_pcap_frames();
      ptp_burst(1);
      drain();
      expect_delivered("one-step back to back");

      note("one-step frames with random MAC readiness and a rate change of +200 ppm");
      for (int p = 0; p < num_ports; p++) tx_stall_percent[p] = 40;
      ptp_burst(1);
      wait_cycles(300);
      set_addend(WTS_ADDEND_NOMINAL + WTS_ADDEND_NOMINAL / 5000);
      drain();
      expect_delivered("one-step random readiness");
      for (int p = 0; p < num_ports; p++) tx_stall_percent[p] = 0;
      check(one_step_copies() >= 150, $sformatf("%0d one-step copies checked", one_step_copies()));
      tshark_check();
      ptp_subns_check();

      note("two-step records through the timestamp FIFO");
      reg_write(WTS_WIN_GLOBAL + 20'(WTS_REG_IRQ_STATUS), 32'hFFFF_FFFF);
      ptp_mode(0);
      for (int batch = 0; batch < 3; batch++) begin
        int types[4] = '{0, 1, 2, 3};
        bit [31:0] tags[$];
        first = board.matched.size();
        if (batch == 1) tags.push_back(ctag(7, 100));
        foreach (types[t]) begin
          bit [47:0] da = (types[t] >= 2) ? GPTP_PEER : GPTP_E2E;
          void'(send((batch % 2 == 0) ? ptp_fast_in : ptp_slow_in, t % 2,
                     ptp_frame(da, station(2000), tags, batch == 2, batch, types[t],
                               random_correction(), batch + 5)));
        end
        void'(send(ptp_fast_in, 0, ptp_frame(GPTP_E2E, station(2000), untagged, 0, 0, 8,
                                             random_correction(), 1)));
        drain();
        expect_delivered($sformatf("two-step batch %0d", batch));
        ts_collect(first);
        ts_read_all(ts_waiting.size(), 0, $sformatf("two-step batch %0d", batch));
        if (batch == 0) begin
          reg_read(WTS_WIN_GLOBAL + 20'(WTS_REG_IRQ_STATUS), irq_status);
          check(irq_status[WTS_IRQ_TWO_STEP], $sformatf(
                "IRQ_STATUS.TWO_STEP set by the first entry: %03x", irq_status));
        end
      end

      // Twenty records on one stream into a FIFO of sixteen keep the oldest sixteen
      note("two-step FIFO overflow");
      first = board.matched.size();
      for (int k = 0; k < 20; k++)
        void'(send(ptp_fast_in, 0, ptp_frame(ptp_unicast, station(2000), untagged, 0, 0, k % 2,
                                             random_correction(), 3)));
      drain();
      expect_delivered("two-step overflow");
      ts_collect(first);
      check(ts_waiting.size() == 20, $sformatf("20 two-step copies (%0d)", ts_waiting.size()));
      while (ts_waiting.size() > 16) void'(ts_waiting.pop_back());
      ts_read_all(16, 1, "two-step overflow");
      check(ts_waiting.size() == 0, $sformatf("%0d of the oldest records were not read",
                                               ts_waiting.size()));
      ts_waiting = {};
      reg_write(WTS_WIN_TX + 20'(WTS_TX_REG_TS_STATUS), 32'(1 << WTS_TX_TS_OVERFLOW_BIT));
      expect_reg(WTS_WIN_TX + 20'(WTS_TX_REG_TS_STATUS), 0, "TS_STATUS after clearing OVERFLOW");
      final_checks();
    endtask

    // A backward step of 1 s while one-step frames wait behind a held MAC
    task test_one_step_step();
      logic signed [127:0] second = 128'sd1000000000 <<< 32;
      int steps;
      ptp_setup();
      set_port_bit(ptp_fast_out, WTS_PORT_CTRL_ONE_STEP, 1);

      note("time base set to 100 s");
      steps = time_log.step_cycles.size();
      step_time(0, 100, 0);
      wait_cycles(40);
      check(time_log.step_cycles.size() == steps + 1, "one step seen on ptp_time_out");
      if (time_log.step_cycles.size() == steps + 1)
        check(time_log.time_at[time_log.step_cycles[steps]] == {48'd100, 32'd0, 32'd0}, $sformatf(
              "time after the set step %012x.%08x.%08x",
              time_log.time_at[time_log.step_cycles[steps]][111:64],
              time_log.time_at[time_log.step_cycles[steps]][63:32],
              time_log.time_at[time_log.step_cycles[steps]][31:0]));

      note("event frames wait behind held MACs");
      tx_blocked[ptp_fast_out] = 1;
      tx_blocked[ptp_slow_out] = 1;
      ptp_burst(1, 1, ptp_unicast);
      for (int k = 0; k < 8; k++)
        void'(send(ptp_fast_in, k % 2, ptp_frame(ptp_unicast_slow, station(2000), untagged, 0, 0,
                                                 k % 4, random_correction(), 9)));
      wait_rx_idle(4000);

      note("time base stepped back by 1 s");
      steps = time_log.step_cycles.size();
      step_time(1, -1, 0);
      wait_cycles(40);
      check(time_log.step_cycles.size() == steps + 1, "one backward step seen on ptp_time_out");
      if (time_log.step_cycles.size() == steps + 1)
        check(time_log.step_jumps[steps] == -second, $sformatf(
              "backward step of %0d ns", time_log.step_jumps[steps] >>> 32));
      wait_cycles(2000);
      tx_blocked[ptp_fast_out] = 0;
      tx_blocked[ptp_slow_out] = 0;
      drain();
      expect_delivered("frames across the step");

      // The residence excludes the step, and reported timestamps include it
      foreach (board.matched[i]) begin
        wts_copy copy = board.matched[i];
        if (!copy.one_step) continue;
        check(copy.seen.first_cycle > time_log.step_cycles[steps] &&
                  copy.ingress.sof_cycle < time_log.step_cycles[steps],
              $sformatf("frame %0d waited across the step", copy.frame_id));
        check(((copy.correction - copy.correction_in) >>> 16) inside {[1000 : 100000]}, $sformatf(
              "frame %0d residence %0d ns", copy.frame_id,
              (copy.correction - copy.correction_in) >>> 16));
      end
      ts_collect(0);
      check(ts_waiting.size() == 8, $sformatf("8 two-step copies (%0d)", ts_waiting.size()));
      ts_read_all(ts_waiting.size(), 0, "two-step across the step");
      final_checks();
    endtask

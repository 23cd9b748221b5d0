// Stream gate list and flow meter tests

    wts_sgate_model sgate_model;
    longint reset_cycle;
    bit table_lock;
    // Refresh phase of the meters after the reset synchronizer, in cycles
    localparam int REFRESH_SLACK = 4;

    function logic [19:0] sgate_reg(input int g, input logic [5:0] offset);
      return WTS_WIN_PSFP + 20'(g << WTS_SGATE_STRIDE_SHIFT) + 20'(offset);
    endfunction

    // Time base at a future cycle, at its present rate
    function longint planned_ns(input longint at);
      return latest_ns() + longint'(real'(at - cycle + 1) * ns_per_cycle());
    endfunction

    function logic [127:0] sgate_word(input sgate_state_t state, input longint interval);
      logic [127:0] data = '0;
      data[WTS_SGATE_OPEN] = state.open;
      data[WTS_SGATE_IPV_VALID] = state.ipv_valid;
      data[WTS_SGATE_IPV_LSB+:3] = 3'(state.ipv);
      data[WTS_SGATE_T_INTERVAL_LSB+:30] = 30'(interval);
      return data;
    endfunction

    // Write the admin list, request the change and predict its change time
    task sgate_change(input int g, input wts_sgate_list list, input longint base,
                      input string what);
      longint requested;
      longint answered;
      longint first;
      longint last;
      logic [31:0] status;
      logic [31:0] words[3];
      int polls = 0;
      foreach (list.entries[i])
        table_expect_ok(WTS_TBL_SGATE_LIST, WTS_TBL_OP_WRITE, g * WTS_SGATE_ENTRIES + i,
                        sgate_word(list.entries[i].state, list.entries[i].interval),
                        $sformatf("%s: entry %0d write", what, i));
      reg_write(sgate_reg(g, WTS_SGATE_REG_ADMIN_LIST_LEN), 32'(list.entries.size()));
      reg_write(sgate_reg(g, WTS_SGATE_REG_ADMIN_CYCLE_TIME), 32'(list.cycle_time));
      reg_write(sgate_reg(g, WTS_SGATE_REG_ADMIN_BASE_NS), 32'(base));
      reg_write(sgate_reg(g, WTS_SGATE_REG_ADMIN_BASE_SEC_LO), 0);
      reg_write(sgate_reg(g, WTS_SGATE_REG_ADMIN_BASE_SEC_HI), 0);

      // The request time lies between the cycle the write is queued and its answer
      requested = cycle;
      reg_write(sgate_reg(g, WTS_SGATE_REG_CTRL),
                32'((1 << WTS_SGATE_CTRL_ENABLE) | (1 << WTS_SGATE_CTRL_CONFIG_CHANGE)));
      answered = cycle;
      wait_cycles(12);
      first = sgate_model.change_time(time_log.nanoseconds(requested + WTS_PTP_LEAD), base,
                                      time_log.nanoseconds(requested + WTS_PTP_LEAD));
      last = sgate_model.change_time(time_log.nanoseconds(answered + WTS_PTP_LEAD), base,
                                     time_log.nanoseconds(answered + WTS_PTP_LEAD));
      check(first == last, $sformatf("%s: change time %0d or %0d ns, the request straddles a boundary",
                                     what, first, last));
      list.start = first;
      sgate_model.lists.push_back(list);
      note($sformatf("%s: change at %0d ns, base %0d ns, request near %0d ns", what, first, base,
                     time_log.nanoseconds(requested + WTS_PTP_LEAD)));

      // CHANGE_TIME once STATUS shows it known, which the unit may only learn late
      do begin
        reg_read(sgate_reg(g, WTS_SGATE_REG_STATUS), status);
        polls++;
      end while (!status[WTS_SGATE_STATUS_KNOWN] && status[WTS_SGATE_STATUS_PENDING] &&
                 latest_ns() < first + 1000);
      check(status[WTS_SGATE_STATUS_KNOWN] || !status[WTS_SGATE_STATUS_PENDING], $sformatf(
            "%s: STATUS %02x still pending after the change time", what, status));
      if (!status[WTS_SGATE_STATUS_KNOWN])
        note($sformatf("%s: the change took effect before STATUS showed its time known", what));
      if (status[WTS_SGATE_STATUS_KNOWN]) begin
        reg_read(sgate_reg(g, WTS_SGATE_REG_CHANGE_TIME_NS), words[0]);
        reg_read(sgate_reg(g, WTS_SGATE_REG_CHANGE_TIME_SEC_LO), words[1]);
        reg_read(sgate_reg(g, WTS_SGATE_REG_CHANGE_TIME_SEC_HI), words[2]);
        check(words[0] == first && words[1] == 0 && words[2] == 0, $sformatf(
              "%s: CHANGE_TIME %0d.%09d s, expected %0d ns", what, words[1], words[0], first));
      end
    endtask

    // Frames of a gated stream placed where the gate state is certain at their header
    task sgate_frames(input int source, input int g, input bit [47:0] da, input longint until_ns,
                      input string phase, inout int counts[3]);
      longint at = cycle + 200;
      longint sent_at = cycle;
      while (planned_ns(at) < until_ns) begin
        sgate_state_t early = sgate_model.state(planned_ns(at + 4));
        sgate_state_t late = sgate_model.state(planned_ns(at + 30));
        if (early.open != late.open || early.ipv_valid != late.ipv_valid || early.ipv != late.ipv)
        begin
          at += 40;
          continue;
        end
        while (cycle < at - 40) @(tick);
        rx_byte64_at[2*source] = at;
        model.gates[g] = '{open: early.open, ipv_valid: early.ipv_valid, ipv: early.ipv};
        void'(send(source, 0, frame_of(da, station(4650 + source), {ctag(2, 1)},
                                       $urandom_range(64, 160))));
        if (!early.open) counts[0]++;
        else if (early.ipv_valid) counts[2]++;
        else counts[1]++;
        sent_at = at;
        at += $urandom_range(300, 500);
      end

      // Let the last header pass the gate before a test changes it
      while (cycle < sent_at + 60) @(tick);
      note($sformatf("%s: %0d frames at a closed gate, %0d open, %0d open with an IPV", phase,
                     counts[0], counts[1], counts[2]));
    endtask

    // Stream gate lists with their change times, the IPV and PSFP_GATE
    task test_psfp_gates();
      int source = fast_port_base;
      int target = fast_port_base + 1;
      int g = 9;
      int h = 50;
      bit [47:0] da = station(4600);
      wts_sgate_list list;
      longint base;
      logic [31:0] value;
      int counts[3] = '{0, 0, 0};
      logic [19:0] stats;
      time_log.clear();
      time_log.recording = 1;
      wait_init();
      sgate_model = new();
      mac_insert(1, da, 12'(1 << target), 1);
      sid_write(0, 1, da, h);
      filter_write_full(h, 0, 0, 8'hFF, 0, 1, g, 0, 0);

      // Class 5 leaves on the preemptable stream of the target, so the IPV shows
      reg_write(port_reg(target, WTS_REG_PORT_PREEMPT), 32'h20);
      model.preempt_classes[target] = 8'h20;
      set_port_bit(target, WTS_PORT_CTRL_PREEMPT_EN, 1);

      note("gate closed while no list runs");
      stream_gate_state(g, 0, 0, 0);
      sgate_model.admin = '{open: 0, ipv_valid: 0, ipv: 0};
      sgate_frames(source, g, da, latest_ns() + 8000, "admin closed", counts);

      // An entry that starts less than 2,048 ns before the cycle end is not taken
      note("first list with its base time ahead");
      list = new();
      list.entries.push_back('{state: '{open: 1, ipv_valid: 1, ipv: 5}, interval: 6000});
      list.entries.push_back('{state: '{open: 0, ipv_valid: 0, ipv: 0}, interval: 4000});
      list.entries.push_back('{state: '{open: 1, ipv_valid: 0, ipv: 0}, interval: 1000});
      list.entries.push_back('{state: '{open: 1, ipv_valid: 1, ipv: 3}, interval: 7500});
      list.entries.push_back('{state: '{open: 0, ipv_valid: 0, ipv: 0}, interval: 500});
      list.cycle_time = 20000;
      base = ((latest_ns() + 30000) / 1000) * 1000;
      sgate_change(g, list, base, "first list");
      sgate_frames(source, g, da, base + 3 * 20000, "first list", counts);
      reg_read(sgate_reg(g, WTS_SGATE_REG_OPER_LIST_LEN), value);
      check(value == 5, $sformatf("OPER_LIST_LEN %0d, expected 5", value));
      reg_read(sgate_reg(g, WTS_SGATE_REG_OPER_CYCLE_TIME), value);
      check(value == 20000, $sformatf("OPER_CYCLE_TIME %0d, expected 20000", value));

      // A base time in the past while a list runs takes the next cycle end after R + 4096
      note("second list with its base time in the past");
      while (((latest_ns() + 4096 + 600 - base) % 20000) < 3000 ||
             ((latest_ns() + 4096 + 600 - base) % 20000) > 12000) @(tick);
      list = new();
      list.entries.push_back('{state: '{open: 0, ipv_valid: 0, ipv: 0}, interval: 3000});
      list.entries.push_back('{state: '{open: 1, ipv_valid: 1, ipv: 5}, interval: 5000});
      list.cycle_time = 8000;
      sgate_change(g, list, 1000, "second list");
      sgate_frames(source, g, da, sgate_model.lists[1].start + 4 * 8000, "second list", counts);
      reg_read(sgate_reg(g, WTS_SGATE_REG_STATUS), value);
      check(value[WTS_SGATE_STATUS_RUNNING] && !value[WTS_SGATE_STATUS_PENDING], $sformatf(
            "STATUS %02x with the second list running", value));

      // Disabling returns the gate to its admin state
      note("list stopped, gate open by its admin state");
      reg_write(sgate_reg(g, WTS_SGATE_REG_CTRL), 0);
      stream_gate_state(g, 1, 0, 0);
      sgate_model = new();
      sgate_frames(source, g, da, latest_ns() + 8000, "stopped", counts);
      drain();
      expect_delivered("stream gates");
      check(counts[0] > 10 && counts[1] > 10 && counts[2] > 10, $sformatf(
            "frames met the gate closed %0d times, open %0d and open with an IPV %0d", counts[0],
            counts[1], counts[2]));
      stats = WTS_WIN_STAT_FILTER + 20'(h * WTS_STAT_FILTER_STRIDE);
      expect_stat(stats + 20'(WTS_STAT_FILTER_MATCHING), model.filter_matching[h], "MATCHING");
      expect_stat(stats + 20'(WTS_STAT_FILTER_PASSING), model.filter_passing[h], "PASSING");
      expect_stat(stats + 20'(WTS_STAT_FILTER_GATE_DROP), model.filter_gate_drop[h], "GATE_DROP");
      time_log.recording = 0;
      final_checks();
    endtask

    // Refreshes of meter m that surely and that possibly fall into (after, before]
    function void refresh_count(input int m, input longint after_low, input longint after_high,
                                input longint before_low, input longint before_high,
                                output int least, output int most);
      longint first = reset_cycle + 2 + 2 * m;
      least = 0;
      most = 0;
      for (longint j = (after_low - first) / 1024 - 1; first + 1024 * j <= before_high; j++) begin
        longint low = first + 1024 * j;
        longint high = low + REFRESH_SLACK;
        if (high < after_low || j < 0) continue;
        if (low > after_high && high < before_low) least++;
        if (high > after_low && low <= before_high) most++;
      end
    endfunction

    function wts_meter_model meter_copy(input wts_meter_model m);
      wts_meter_model other = new();
      other.cir = m.cir;
      other.eir = m.eir;
      other.cbs = m.cbs;
      other.ebs = m.ebs;
      other.coupling = m.coupling;
      other.aware = m.aware;
      other.drop_yellow = m.drop_yellow;
      other.mark_red_en = m.mark_red_en;
      other.mark_red = m.mark_red;
      other.c_low = m.c_low;
      other.c_high = m.c_high;
      other.e_low = m.e_low;
      other.e_high = m.e_high;
      other.green = m.green;
      other.yellow = m.yellow;
      other.red = m.red;
      return other;
    endfunction

    task meter_configure(input int index, input wts_meter_model m);
      logic [127:0] data = '0;
      data[WTS_METER_T_CIR_LSB+:32] = 32'(m.cir);
      data[WTS_METER_T_EIR_LSB+:32] = 32'(m.eir);
      data[WTS_METER_T_CBS_LSB+:24] = 24'(m.cbs);
      data[WTS_METER_T_COUPLING_LSB] = m.coupling;
      data[WTS_METER_T_AWARE_LSB] = m.aware;
      data[WTS_METER_T_DROP_YELLOW_LSB] = m.drop_yellow;
      data[WTS_METER_T_MARK_RED_EN_LSB] = m.mark_red_en;
      data[WTS_METER_T_EBS_LSB+:24] = 24'(m.ebs);
      table_expect_ok(WTS_TBL_METER, WTS_TBL_OP_WRITE, index, data, $sformatf(
                      "meter %0d configuration", index));
      m.configure();
    endtask

    // Buckets read back against the bounds of the model
    task meter_read_back(input int index, inout wts_meter_model m, inout longint after_low,
                         inout longint after_high);
      logic [3:0] status;
      logic [127:0] result;
      longint issued;
      longint bucket;
      int least;
      int most;

      // Take the table registers, which the other metered streams share
      while (table_lock) @(tick);
      table_lock = 1;
      issued = cycle;
      table_command(WTS_TBL_METER, WTS_TBL_OP_READ, 32'h8000 + index, '0, status, result);
      table_lock = 0;
      refresh_count(index, after_low, after_high, issued, cycle, least, most);
      m.refreshes(least, most);
      after_low = issued;
      after_high = cycle;
      check(status == WTS_TBL_OK, $sformatf("meter %0d state read: status %0d", index, status));
      bucket = longint'(result[WTS_METER_T_C_LSB+:34]);
      check(bucket >= m.c_low && bucket <= m.c_high, $sformatf(
            "meter %0d committed bucket %0d, model %0d to %0d", index, bucket, m.c_low, m.c_high));
      bucket = longint'(result[WTS_METER_T_E_LSB+:34]);
      check(bucket >= m.e_low && bucket <= m.e_high, $sformatf(
            "meter %0d excess bucket %0d, model %0d to %0d", index, bucket, m.e_low, m.e_high));
      check(result[WTS_METER_T_MARK_RED_LSB] == m.mark_red, $sformatf(
            "meter %0d mark_red %0d, model %0d", index, result[WTS_METER_T_MARK_RED_LSB], m.mark_red));
    endtask

    // Metered frames on one port, each placed where its color is certain
    task meter_stream(input int source, input int index, input int handle, input bit [47:0] da,
                      input wts_meter_model m, input int frames, input int quiet_every);
      real byte_cycles = 8.0 * 0.384 / (real'(port_mbps[source]) / 1000.0);
      longint after_low = cycle;
      longint after_high = cycle;
      longint at = cycle + 300;
      for (int k = 0; k < frames; k++) begin
        int length = $urandom_range(60, 600);
        bit dei = $urandom_range(0, 2) == 0;
        int result;
        longint last_word;
        longint low;
        longint high;
        wts_meter_model trial;
        if (quiet_every > 0 && k % quiet_every == quiet_every - 1) at += 6000;
        forever begin
          int least;
          int most;
          last_word = at + longint'($ceil(real'(length + FCS_BYTES - 64) * byte_cycles));
          low = last_word + 6;
          high = last_word + 42;
          trial = meter_copy(m);
          refresh_count(index, after_low, after_high, low, high, least, most);
          trial.refreshes(least, most);
          result = trial.color(length, dei);
          if (result >= 0) break;
          at += 37;
        end
        trial.take(length, result);
        m.c_low = trial.c_low;
        m.c_high = trial.c_high;
        m.e_low = trial.e_low;
        m.e_high = trial.e_high;
        m.mark_red = trial.mark_red;
        m.green = trial.green;
        m.yellow = trial.yellow;
        m.red = trial.red;
        after_low = low;
        after_high = high;

        while (cycle < at - longint'(64.0 * byte_cycles) - 20) @(tick);

        // The model of the switch takes the color through its bucket state
        model.meters[index] = '{
            committed: (result == 0) ? 1024 * longint'(length + FCS_BYTES) : 0,
            excess: (result == 1) ? 1024 * longint'(length + FCS_BYTES) : 0,
            drop_yellow: m.drop_yellow
        };
        rx_byte64_at[2*source] = at;
        void'(send(source, 0, frame_of(da, station(4750 + source), {ctag(1, 1, dei)}, length)));
        at = last_word + longint'(88.0 * byte_cycles) + $urandom_range(20, 500);
      end

      // Let the buckets refill a little, then read them back
      while (cycle < at + 2000) @(tick);
      meter_read_back(index, m, after_low, after_high);
      note($sformatf("meter %0d: %0d green, %0d yellow, %0d red", index, m.green, m.yellow, m.red));
    endtask

    // Meters with non-zero rates, color blind and aware, coupling, drop on yellow, mark red
    task test_psfp_meters();
      int sources[3] = '{fast_port_base, fast_port_base + 2, 0};
      wts_meter_model meters[3];
      int handles[3] = '{51, 52, 53};
      int indexes[3] = '{30, 31, 32};
      reset_cycle = cycle;
      wait_init();

      // One unit of rate is 2^-20 bytes per cycle, 209,715 about 0.2 bytes per cycle
      foreach (meters[i]) meters[i] = new();
      meters[0].cir = 209715;
      meters[0].eir = 104858;
      meters[0].cbs = 2000;
      meters[0].ebs = 1000;
      meters[1].cir = 209715;
      meters[1].eir = 0;
      meters[1].cbs = 2000;
      meters[1].ebs = 3000;
      meters[1].coupling = 1;
      meters[1].aware = 1;
      meters[2].cir = 52429;
      meters[2].eir = 26214;
      meters[2].cbs = 1000;
      meters[2].ebs = 600;
      meters[2].drop_yellow = 1;
      meters[2].mark_red_en = 1;
      foreach (meters[i]) begin
        bit [47:0] da = station(4700 + i);
        mac_insert(1, da, 12'(1 << (sources[i] + 1)), 1);
        sid_write(0, 1, da, handles[i]);
        filter_write_full(handles[i], 0, 0, 8'hFF, 0, 0, 0, 1, indexes[i]);
        meter_configure(indexes[i], meters[i]);
      end

      note("metered streams on three ports at once");
      fork
        meter_stream(sources[0], indexes[0], handles[0], station(4700), meters[0], 70, 35);
        meter_stream(sources[1], indexes[1], handles[1], station(4701), meters[1], 70, 20);
        meter_stream(sources[2], indexes[2], handles[2], station(4702), meters[2], 30, 0);
      join

      // A new configuration clears mark_red and fills both buckets
      check(meters[2].mark_red, "meter 32 marks every frame red after its first red frame");
      note("meter 32 configured again");
      meter_configure(indexes[2], meters[2]);
      meter_stream(sources[2], indexes[2], handles[2], station(4702), meters[2], 12, 0);
      drain();
      expect_delivered("meters");
      foreach (meters[i]) begin
        logic [19:0] stats = WTS_WIN_STAT_FILTER + 20'(handles[i] * WTS_STAT_FILTER_STRIDE);
        expect_stat(stats + 20'(WTS_STAT_FILTER_PASSING), model.filter_passing[handles[i]],
                    $sformatf("filter %0d PASSING", handles[i]));
        expect_stat(stats + 20'(WTS_STAT_FILTER_METER_DROP), model.filter_meter_drop[handles[i]],
                    $sformatf("filter %0d METER_DROP", handles[i]));
      end
      check(meters[0].green > 0 && meters[0].yellow > 0 && meters[0].red > 0 && meters[1].yellow > 0,
            $sformatf("colors seen: meter 30 %0d/%0d/%0d, meter 31 %0d/%0d/%0d", meters[0].green,
                      meters[0].yellow, meters[0].red, meters[1].green, meters[1].yellow,
                      meters[1].red));
      final_checks();
    endtask

// Buffer, replication and disabled-port drop tests

    // A frame dropped whole leaves the scoreboard and the transmit counts of the model
    function void frame_lost(input wts_verdict verdict);
      foreach (verdict.copies[c]) begin
        board.withdraw(verdict.copies[c]);
        model.tx_frames[verdict.copies[c].port]--;
        model.tx_octets[verdict.copies[c].port] -= verdict.copies[c].data.size() + FCS_BYTES;
      end
    endfunction

    // Frames none of whose copies left, each one all or nothing
    function void undelivered(input wts_verdict verdicts[$], output wts_verdict lost[$],
                              input string what);
      lost = {};
      foreach (verdicts[v]) begin
        int seen = 0;
        foreach (verdicts[v].copies[c]) if (verdicts[v].copies[c].seen != null) seen++;
        if (seen == 0 && verdicts[v].copies.size() != 0) lost.push_back(verdicts[v]);
        else
          check(seen == verdicts[v].copies.size(), $sformatf(
                "%s: frame %0d left on %0d of its %0d ports", what, verdicts[v].frame_id, seen,
                verdicts[v].copies.size()));
      end
    endfunction

    // Minimum broadcasts from every port at once overrun the bulk replication FIFO
    task test_repl_full();
      wts_verdict verdicts[$];
      wts_verdict lost[$];
      int per_port[MAX_PORTS];
      wait_init();
      board.defer_order = 1;
      note("six minimum broadcasts from every port, the first ones aligned");
      align_byte64(cycle + 300);
      for (int k = 0; k < 6; k++)
        for (int p = 0; p < num_ports; p++)
          verdicts.push_back(send(p, 0, frame_of(BROADCAST, station(3800 + p), untagged, 60)));
      drain(500);
      undelivered(verdicts, lost, "broadcasts");
      foreach (lost[i]) begin
        frame_lost(lost[i]);
        model.drops[lost[i].ingress_stream/2][WTS_DROP_REPL_FULL]++;
        per_port[lost[i].ingress_stream/2]++;
      end
      board.settle_order();
      check(lost.size() > 0, $sformatf("%0d of %0d broadcasts dropped whole for a full replication FIFO",
                                       lost.size(), verdicts.size()));
      for (int p = 0; p < num_ports; p++)
        note($sformatf("port %0d: %0d broadcasts dropped", p, per_port[p]));
      expect_delivered("replication");
      final_checks();
    endtask

    // Cells run out while frames that the decision drops keep arriving, then one frame
    // outgrows its reservation
    task test_buffer_full();
      wts_verdict verdicts[$];
      wts_verdict lost[$];
      longint buffer_full = 0;
      longint counted[MAX_PORTS];
      int lost_from[MAX_PORTS];
      int fills[MAX_PORTS];
      logic [31:0] free_cells;
      wait_init();
      board.defer_order = 1;
      reg_write(WTS_WIN_GLOBAL + 20'(WTS_REG_SCHED_CELL_RESERVE), 0);
      for (int p = 0; p < num_ports; p++) begin
        tx_blocked[p] = 1;
        set_max_len(p, 2000);
        mac_insert(1, station(3900 + p), 12'(1 << p), 1);
      end

      // Each port fills its partner's queue, the fast ports four times as much
      note("filling the buffer towards held ports");
      for (int p = 0; p < num_ports; p++) fills[p] = (p < fast_port_base) ? 22 : 90;
      for (int k = 0; k < 90; k++)
        for (int p = 0; p < num_ports; p++)
          if (k < fills[p])
            verdicts.push_back(send(p, 0, frame_of(station(3900 + (p ^ 1) % num_ports),
                                                   station(3950 + p), untagged, 1996)));
      wait_rx_idle(500);
      reg_read(WTS_WIN_GLOBAL + 20'(WTS_REG_BUF_FREE), free_cells);
      note($sformatf("%0d cells free with the pool full", free_cells));

      // Long frames to their own port while short frames look for cells
      note("frames with no destination on the slow ports, short frames on the fast ports");
      for (int p = 0; p < fast_port_base; p++)
        void'(send(p, 0, frame_of(station(3900 + p), station(3950 + p), untagged, 1996)));
      for (int k = 0; k < 80; k++)
        for (int p = fast_port_base; p < num_ports; p++)
          verdicts.push_back(send(p, k % 2, frame_of(station(3900 + (p ^ 1) % num_ports),
                                                     station(3950 + p), untagged, 60)));
      wait_rx_idle(500);
      for (int p = 0; p < num_ports; p++) tx_blocked[p] = 0;
      drain(500, 800000);

      // A frame refused for cells is a copy drop of its queue, one cut for no cell a frame
      // drop, and together they explain every frame that did not leave
      undelivered(verdicts, lost, "exhaustion");
      foreach (lost[i]) begin
        frame_lost(lost[i]);
        lost_from[lost[i].ingress_stream/2]++;
      end
      board.settle_order();
      for (int p = 0; p < num_ports; p++) begin
        int q = (p ^ 1) % num_ports;
        longint refused;
        stat_read(port_stat(p, WTS_STAT_DROP_BASE + 10'(8 * WTS_DROP_BUFFER_FULL)), counted[p]);
        stat_read(port_stat(q, WTS_STAT_QUEUE_DROP_BASE), refused);
        check(counted[p] + refused == lost_from[p], $sformatf(
              "port %0d: %0d frames lost, %0d BUFFER_FULL and %0d refused at admission", p,
              lost_from[p], counted[p], refused));
        model.drops[p][WTS_DROP_BUFFER_FULL] = counted[p];
        model.queue_drops[q][0] = refused;
        buffer_full += counted[p];
      end
      note($sformatf("%0d frames dropped with BUFFER_FULL while the pool was full", buffer_full));
      expect_delivered("exhaustion");
      for (int p = 0; p < num_ports; p++) set_max_len(p, 1522);
      cut_past_reservation(2, 3);
      final_checks();
    endtask

    // A PORT_MAX_LEN raise during a frame leaves it a reservation too small to finish in
    task cut_past_reservation(input int p, input int q);
      real word_cycles = 8.0 * 8.0 * 0.384;
      logic [31:0] speed_mask = 32'h3 << WTS_PORT_CTRL_SPEED_LSB;
      logic [31:0] saved_ctrl = model.port_ctrl[p];
      logic [31:0] free_cells;
      wts_verdict verdict;
      wts_frame frame;
      longint byte256_cycle;
      longint raised_at;

      // Slow the ingress to 1 Gb/s and reserve two cells per copy
      note($sformatf("PORT_MAX_LEN of port %0d raised from 256 to 2000 during a frame to port %0d",
                     p, q));
      set_port_ctrl(p, (saved_ctrl & ~speed_mask) | (32'(WTS_SPEED_1G) << WTS_PORT_CTRL_SPEED_LSB));
      set_max_len(p, 256);

      // Offer the frame as the switch will receive it, whole and under the raised limit
      model.max_len[p] = 2000;
      verdict = send(p, 0, frame_of(station(3900 + q), station(3950 + p), untagged, 996));
      check(verdict.copies.size() == 1, $sformatf(
            "model sends frame %0d to port %0d only", verdict.frame_id, q));
      frame = sent[verdict.frame_id];

      // Raise the limit about 500 cycles into the frame
      while (frame.first_cycle == 0 || cycle < frame.first_cycle + 500) @(tick);
      reg_write(port_reg(p, WTS_REG_PORT_MAX_LEN), 2000);
      raised_at = cycle;
      byte256_cycle = frame.first_cycle + longint'(31.0 * word_cycles);
      check(raised_at < byte256_cycle, $sformatf(
            "limit raised at cycle %0d, before the 256th byte at about %0d", raised_at,
            byte256_cycle));

      // Expect the frame cut at its third cell, with no copy and one BUFFER_FULL drop
      frame_lost(verdict);
      model.drops[p][WTS_DROP_BUFFER_FULL]++;
      drain();
      expect_delivered("cut past its reservation");
      expect_stat(port_stat(p, WTS_STAT_DROP_BASE + 10'(8 * WTS_DROP_BUFFER_FULL)),
                  model.drops[p][WTS_DROP_BUFFER_FULL], $sformatf(
                  "port %0d BUFFER_FULL drops after the cut", p));
      expect_stat(port_stat(q, WTS_STAT_TX_FRAMES), model.tx_frames[q], $sformatf(
                  "port %0d TX_FRAMES after the cut", q));

      // Check that the cut frame left no cell behind
      reg_read(WTS_WIN_GLOBAL + 20'(WTS_REG_BUF_FREE), free_cells);
      check(free_cells == num_cells, $sformatf(
            "%0d of %0d cells free after the cut", free_cells, num_cells));

      // Restore the port
      set_port_ctrl(p, saved_ctrl);
      set_max_len(p, 1522);
    endtask

    // Frames on a port with its receive disabled, and a frame in flight when it is disabled
    task test_port_down();
      int p = 2;
      int q = 3;
      wts_verdict verdict;
      wts_frame frame;
      longint disabled_at;
      wait_init();

      note("frames on a port with its receive disabled are dropped");
      set_port_bit(p, WTS_PORT_CTRL_RX_EN, 0);
      for (int k = 0; k < 5; k++) begin
        frame = frame_of(BROADCAST, station(4000 + p), untagged, 64 + 100 * k);
        sent[frame.id] = frame;
        rx_pending[2*p+k%2].push_back(frame);
        model.drops[p][WTS_DROP_PORT_DOWN]++;
      end
      drain(500);
      check(board.matched.size() == 0, "nothing left the switch from the disabled port");

      note("receive enabled again");
      set_port_bit(p, WTS_PORT_CTRL_RX_EN, 1);
      void'(send(p, 0, frame_of(BROADCAST, station(4000 + p), untagged, 200)));
      drain();

      note("receive disabled while a frame arrives, which is still forwarded");
      verdict = send(q, 0, frame_of(BROADCAST, station(4000 + q), untagged, 1500));
      frame = sent[verdict.frame_id];
      while (frame.first_cycle == 0 || cycle < frame.first_cycle + 100) @(tick);
      set_port_bit(q, WTS_PORT_CTRL_RX_EN, 0);
      disabled_at = cycle;
      frame = frame_of(BROADCAST, station(4000 + q), untagged, 300);
      sent[frame.id] = frame;
      rx_pending[2*q].push_back(frame);
      model.drops[q][WTS_DROP_PORT_DOWN]++;
      drain();
      check(sent[verdict.frame_id].last_cycle > disabled_at,
            "the forwarded frame was still arriving when its port was disabled");
      set_port_bit(q, WTS_PORT_CTRL_RX_EN, 1);
      void'(send(q, 1, frame_of(BROADCAST, station(4000 + q), untagged, 100)));
      drain();
      expect_delivered("disabled receive");
      final_checks();
    endtask

// Buffer exhaustion with a split stream

task automatic test_split_exhaust();
  localparam int HANDLE = 5;
  localparam int FIRST_SEQ = 100;
  int source = 0;
  int held = FAST_PORT_BASE + 1;
  int open_port = FAST_PORT_BASE + 2;
  bit [47:0] split_da = 48'h02_00_00_00_0F_00;
  int split_ids[int];
  int split_sent = 0;
  int held_during_fill = 0;
  longint value;
  logic [127:0] result;

  bench.wait_init();
  learn_stations();
  board.clear_figures();

  // Stream identification, filter and generator of the split stream
  note($sformatf("split stream from port %0d to ports %0d and %0d, handle %0d", source, held,
                 open_port, HANDLE));
  bench.sid_write(WTS_SID_TYPE_NULL, 1, split_da, HANDLE);
  bench.filter_write(HANDLE, 1'b0, 1'b0, 8'hFF, 0);
  bench.generator_write(HANDLE, 1'b1, FIRST_SEQ, 12'((1 << held) | (1 << open_port)), 12'h0);

  // Bulk may take the whole buffer, so it runs out of cells
  bench.reg_write(WTS_WIN_GLOBAL + 20'(WTS_REG_SCHED_CELL_RESERVE), 32'h0);
  bench.reg_write(WTS_WIN_GLOBAL + 20'(WTS_REG_SCHED_DESC_RESERVE), 32'h0);

  // Every port but the open one is held, and copies to held ports may be refused
  for (int p = 0; p < NUM_PORTS; p++) begin
    board.lossy[2*p] = 1;
    board.lossy[2*p+1] = 1;
    if (p != open_port) tx_blocked[p] = 1;
  end
  tally.clear_drops();

  // Bulk to the held ports from every port, split frames from the source
  note("bulk traffic to the held ports until the buffer is exhausted");
  traffic_stop = 0;
  fork
    begin
      int sent;
      feed_stream(source, 1'b0, split_da, station(source), no_tags, 64, 1518, 1500, cycle + 90_000,
                  sent);
      split_sent = sent;
    end
    begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (p == source) continue;
        fork
          automatic int port = p;
          bulk_stream(port, 1'b0, 12'(port_set & ~(1 << open_port)), 1000, 1518, cycle + 80_000);
        join_none
      end
      wait fork;
    end
  join
  note($sformatf("traffic stopped: %0d split frames sent, lowest free count %0d, %0d cells used",
                 split_sent, tally.free_low, dut.bm_used_count));
  report_drops("exhaustion");
  check(tally.copy_drops[WTS_DROP_ADMIT_CELLS] + tally.frame_drops[WTS_DROP_BUFFER_FULL] > 0,
        "the buffer ran out and frames were refused");
  foreach (tally.copy_drops[r]) begin
    if (r != WTS_DROP_ADMIT_CELLS) check(tally.copy_drops[r] == 0,
          $sformatf("%0d copy drops with reason %0d", tally.copy_drops[r], r));
    if (r != WTS_DROP_BUFFER_FULL) check(tally.frame_drops[r] == 0,
          $sformatf("%0d frame drops with reason %0d", tally.frame_drops[r], r));
  end

  // Split copies whose other copy has left wait on the held port while the buffer is full
  bench.wait_cycles(2000);
  held_during_fill = board.delivered_from_to[2*source][open_port];
  note($sformatf("%0d split copies have left port %0d, their copies wait on held port %0d",
                 held_during_fill, open_port, held));
  check(held_during_fill > 0 && board.delivered_from_to[2*source][held] == 0,
        "split copies held on one port while their other copies have left");

  // Release the held ports, everything admitted must leave intact
  release_holds();
  note("held ports released");
  drain_to_empty(500, 600_000);
  board.settle();
  bench.expect_delivered("exhaustion");
  expect_copy_accounting("exhaustion", 2);
  foreach (board.lost_copies[i]) begin
    if (board.lost_copies[i].ingress_stream == 2 * source) split_ids[board.lost_copies[i].frame_id]++;
  end
  foreach (split_ids[id]) check(split_ids[id] == 2,
        $sformatf("split frame %0d lost %0d of its 2 copies", id, split_ids[id]));
  check(board.delivered_from_to[2*source][held] == board.delivered_from_to[2*source][open_port],
        $sformatf("split copies left port %0d %0d times and port %0d %0d times", held,
                  board.delivered_from_to[2*source][held], open_port,
                  board.delivered_from_to[2*source][open_port]));
  note($sformatf("%0d split frames sent, %0d refused whole, %0d delivered on both ports",
                 split_sent, split_ids.num(), board.delivered_from_to[2*source][held]));

  // Counters of the stream
  bench.stat_read(WTS_WIN_STAT_FILTER + 20'(HANDLE * WTS_STAT_FILTER_STRIDE) + 20'(WTS_STAT_FILTER_MATCHING),
            value);
  check(value == model.filter_matching[HANDLE],
        $sformatf("filter %0d MATCHING %0d, expected %0d", HANDLE, value, model.filter_matching[HANDLE]));
  bench.stat_read(WTS_WIN_STAT_GEN + 20'(HANDLE * WTS_STAT_GEN_STRIDE), value);
  check(value == model.generated[HANDLE],
        $sformatf("generated frames of handle %0d: %0d, expected %0d", HANDLE, value,
                  model.generated[HANDLE]));
  bench.table_expect_ok(WTS_TBL_GEN, WTS_TBL_OP_READ, HANDLE, '0, "generator read");
  for (int i = 0; i < 4; i++) bench.reg_read(WTS_WIN_TABLE + 20'(WTS_REG_TBL_DATA0) + 20'(4 * i), result[32*i+:32]);
  check(result[WTS_GEN_T_SEQ_LSB+:16] == model.generators[HANDLE].seq,
        $sformatf("generator sequence %0d, expected %0d", result[WTS_GEN_T_SEQ_LSB+:16],
                  model.generators[HANDLE].seq));
  expect_cells_free("after the release");
  board.leniency_off();
endtask

// Wait until the used cell count has not moved for a while
task automatic wait_cells_steady(input int steady_cycles, input int limit);
  longint start = cycle;
  longint last_change = cycle;
  int last_used = int'(dut.bm_used_count);
  while (cycle - last_change < steady_cycles && cycle - start < limit) begin
    @(negedge clk);
    if (int'(dut.bm_used_count) != last_used) begin
      last_used = int'(dut.bm_used_count);
      last_change = cycle;
    end
  end
endtask

// Buffer exhaustion while both copies of every split frame wait on held ports
task automatic test_split_hold();
  localparam int HANDLE = 6;
  int source = 0;
  int first = FAST_PORT_BASE + 1;
  int second = FAST_PORT_BASE + 2;
  bit [11:0] split_ports = 12'((1 << first) | (1 << second));
  bit [47:0] split_da = 48'h02_00_00_00_0F_01;
  int split_sent = 0;
  int split_ids[int];
  int used_held;

  bench.wait_init();
  learn_stations();
  board.clear_figures();
  note($sformatf("split stream from port %0d to ports %0d and %0d, both held", source, first,
                 second));
  bench.sid_write(WTS_SID_TYPE_NULL, 1, split_da, HANDLE);
  bench.filter_write(HANDLE, 1'b0, 1'b0, 8'hFF, 0);
  bench.generator_write(HANDLE, 1'b1, 0, split_ports, 12'h0);
  bench.reg_write(WTS_WIN_GLOBAL + 20'(WTS_REG_SCHED_CELL_RESERVE), 32'h0);
  bench.reg_write(WTS_WIN_GLOBAL + 20'(WTS_REG_SCHED_DESC_RESERVE), 32'h0);
  for (int p = 0; p < NUM_PORTS; p++) begin
    board.lossy[2*p] = 1;
    board.lossy[2*p+1] = 1;
    tx_blocked[p] = 1;
  end
  tally.clear_drops();

  // Split frames on both held ports, bulk to the other held ports until the cells run out
  note("bulk to every other held port until the buffer is exhausted");
  traffic_stop = 0;
  fork
    begin
      int sent;
      feed_stream(source, 1'b0, split_da, station(source), no_tags, 64, 1518, 1500, cycle + 90_000,
                  sent);
      split_sent = sent;
    end
    begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (p == source) continue;
        fork
          automatic int port = p;
          bulk_stream(port, 1'b0, 12'(port_set & ~split_ports), 1000, 1518, cycle + 80_000);
        join_none
      end
      wait fork;
    end
  join
  report_drops("exhaustion");
  note($sformatf("%0d split frames sent, lowest free count %0d, %0d cells used", split_sent,
                 tally.free_low, dut.bm_used_count));
  check(tally.copy_drops[WTS_DROP_ADMIT_CELLS] + tally.frame_drops[WTS_DROP_BUFFER_FULL] > 0,
        "the buffer ran out and frames were refused");
  check(board.delivered_from_to[2*source][first] == 0 &&
            board.delivered_from_to[2*source][second] == 0,
        "no split copy left while both ports were held");

  // Release every port but the first split port; its copies keep their cells
  for (int p = 0; p < NUM_PORTS; p++) if (p != first) tx_blocked[p] = 0;
  wait_cells_steady(3000, 400_000);
  used_held = int'(dut.bm_used_count);
  note($sformatf("%0d split copies left port %0d, %0d cells still used for port %0d",
                 board.delivered_from_to[2*source][second], second, used_held, first));
  check(board.delivered_from_to[2*source][second] > 0 &&
            board.delivered_from_to[2*source][first] == 0 && used_held > 0,
        "split copies left one port while their cells stayed for the other");

  // Fresh traffic that would take any cell freed too early
  note("fresh traffic to the open ports while the first split port is held");
  traffic_stop = 0;
  fork
    begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (p == first) continue;
        fork
          automatic int port = p;
          bulk_stream(port, 1'b0, 12'(port_set & ~(1 << first)), 64, 1518, cycle + 20_000);
        join_none
      end
      wait fork;
    end
  join
  wait_cells_steady(3000, 200_000);
  check(int'(dut.bm_used_count) == used_held,
        $sformatf("%0d cells used with only the held copies left, %0d before the fresh traffic",
                  dut.bm_used_count, used_held));

  // Release the last port, every admitted copy must leave intact
  release_holds();
  drain_to_empty(500, 600_000);
  board.settle();
  bench.expect_delivered("split hold");
  expect_copy_accounting("split hold", 2);
  foreach (board.lost_copies[i]) begin
    if (board.lost_copies[i].ingress_stream == 2 * source)
      split_ids[board.lost_copies[i].frame_id]++;
  end
  foreach (split_ids[id])
    check(split_ids[id] == 2, $sformatf("split frame %0d lost %0d of its 2 copies", id, split_ids[id]));
  check(board.delivered_from_to[2*source][first] == board.delivered_from_to[2*source][second],
        $sformatf("split copies left port %0d %0d times and port %0d %0d times", first,
                  board.delivered_from_to[2*source][first], second,
                  board.delivered_from_to[2*source][second]));
  expect_cells_free("after the split hold");
  board.leniency_off();
endtask

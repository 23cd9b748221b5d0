// Design review cases

localparam int SCHED_PCP = 7;

// Scheduled frames arrive while bulk fills the shared pool on every stream
task automatic test_headroom();
  int sched_port = NUM_PORTS - 1;
  int sched_class;
  int sched_sent[MAX_PORTS];
  int sched_total = 0;
  bit [31:0] sched_tags[$];

  longint stop;

  bench.wait_init();
  learn_stations();
  board.clear_figures();
  sched_class = model.traffic_class(sched_port, SCHED_PCP);
  set_sched_classes(sched_port, 8'(1 << sched_class));
  note($sformatf("class %0d of port %0d is scheduled, every other port is held", sched_class,
                 sched_port));

  // Bulk copies to held ports may be refused, the scheduled port must get everything
  for (int p = 0; p < NUM_PORTS; p++) begin
    if (p == sched_port) continue;
    board.lossy[2*p] = 1;
    board.lossy[2*p+1] = 1;
    tx_blocked[p] = 1;
  end
  tally.clear_drops();
  sched_tags = {ctag(SCHED_PCP, 0)};

  // Maximum-size bulk on both streams of every port, scheduled frames between them
  traffic_stop = 0;
  stop = cycle + 70_000;
  fork
    begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        fork
          automatic int port = p;
          begin
            int previous = -1;
            int count = 0;
            while (cycle < stop) begin
              int stream = 2 * port + $urandom_range(0, 1);
              int target = weighted_target(port, 12'(port_set & ~(1 << sched_port)));
              take_wire(port, previous, stream);
              void'(send_kept(port, stream % 2, wire_frame(station(target), station(port), no_tags,
                                                           $urandom_range(1400, 1518))));
              previous = stream;
              count++;
              if (port != sched_port && count % 4 == 0) begin
                take_wire(port, previous, 2 * port);
                void'(send_kept(port, 1'b0, wire_frame(station(sched_port), station(port),
                                                       sched_tags, $urandom_range(64, 300))));
                sched_sent[port]++;
                previous = 2 * port;
              end
            end
          end
        join_none
      end
      wait fork;
    end
  join
  foreach (sched_sent[p]) sched_total += sched_sent[p];
  note($sformatf("bulk stopped: %0d scheduled frames sent, lowest free count %0d", sched_total,
                 tally.free_low));
  report_drops("headroom");
  check(tally.copy_drops[WTS_DROP_ADMIT_CELLS] > 0, "bulk filled the shared pool");
  bench.wait_rx_idle(3000);
  check(board.expected[2*sched_port].size() == 0 && board.expected[2*sched_port+1].size() == 0,
        $sformatf("%0d scheduled frames still missing while bulk is held",
                  board.expected[2*sched_port].size() + board.expected[2*sched_port+1].size()));
  check(board.port_frames[sched_port] == sched_total,
        $sformatf("scheduled frames delivered %0d of %0d", board.port_frames[sched_port], sched_total));

  // Release the bulk and account for every refused copy
  release_holds();
  drain_to_empty(500, 600_000);
  board.settle();
  bench.expect_delivered("headroom");
  expect_copy_accounting("headroom", 1);
  check(tally.frame_drops[WTS_DROP_BUFFER_FULL] == 0,
        $sformatf("%0d frames cut because no cell was free", tally.frame_drops[WTS_DROP_BUFFER_FULL]));
  expect_cells_free("headroom");
  board.leniency_off();
endtask

// Bulk broadcasts held at egress take descriptors while a scheduled stream must lose nothing
task automatic test_sched_bulk();
  localparam int SCHED_VID = 100;
  int sched_port = NUM_PORTS - 1;
  int source = NUM_PORTS - 2;
  int sched_class;
  int sched_sent = 0;
  int bulk_ports = NUM_PORTS - 2;
  int copies = NUM_PORTS - 2;
  longint stop;

  bench.wait_init();

  // VLAN 1 without the scheduled port, VLAN 100 between the source and it
  bench.vlan_write(1, 12'(port_set & ~(1 << sched_port)), 12'(port_set & ~(1 << sched_port)), 1, 1'b1);
  bench.vlan_write(SCHED_VID, 12'((1 << source) | (1 << sched_port)),
             12'((1 << source) | (1 << sched_port)), SCHED_VID, 1'b1);
  sched_class = model.traffic_class(sched_port, SCHED_PCP);
  set_sched_classes(sched_port, 8'(1 << sched_class));
  note($sformatf("broadcasts from ports 0 to %0d held at egress, scheduled class %0d from port %0d to %0d",
                 bulk_ports - 1, sched_class, source, sched_port));

  for (int p = 0; p < NUM_PORTS; p++) begin
    if (p == sched_port) continue;
    board.lossy[2*p] = 1;
    board.lossy[2*p+1] = 1;
    tx_blocked[p] = 1;
  end
  tally.clear_drops();
  board.clear_figures();

  // Minimum-size broadcasts at line rate, the scheduled stream beside them
  traffic_stop = 0;
  stop = cycle + 25_000;
  fork
    begin
      int sent;
      bit [31:0] tags[$] = {ctag(SCHED_PCP, SCHED_VID)};
      feed_stream(source, 1'b0, station(sched_port), station(source), tags, 64, 300, 100, stop,
                  sent);
      sched_sent = sent;
    end
    begin
      for (int p = 0; p < bulk_ports; p++) begin
        fork
          automatic int port = p;
          begin
            int sent;
            feed_stream(port, 1'b0, 48'hFFFF_FFFF_FFFF, station(port), no_tags, 64, 64, 0, stop,
                        sent);
          end
        join_none
      end
      wait fork;
    end
  join
  report_drops("broadcast flood");
  check(tally.copy_drops[WTS_DROP_ADMIT_DESC] > 0,
        $sformatf("bulk ran out of descriptors: %0d ADMIT_DESC copy drops",
                  tally.copy_drops[WTS_DROP_ADMIT_DESC]));
  bench.wait_rx_idle(3000);
  check(board.expected[2*sched_port].size() == 0,
        $sformatf("%0d scheduled frames missing while the bulk is held", board.expected[2*sched_port].size()));
  check(board.port_frames[sched_port] == sched_sent,
        $sformatf("scheduled frames delivered %0d of %0d", board.port_frames[sched_port], sched_sent));
  note($sformatf("%0d scheduled frames delivered during the flood, %0d cells used",
                 board.port_frames[sched_port], dut.bm_used_count));

  // Release the bulk and account for every refused copy
  release_holds();
  drain_to_empty(500, 900_000);
  board.settle();
  bench.expect_delivered("broadcast flood");
  expect_copy_accounting("broadcast flood", copies);
  check(board.lost == tally.copy_drop_total() + copies * tally.frame_drop_total(),
        $sformatf("%0d broadcast copies lost, %0d copy drops and %0d frame drops of %0d copies",
                  board.lost, tally.copy_drop_total(), tally.frame_drop_total(), copies));
  note($sformatf("%0d broadcast copies delivered, %0d lost", board.delivered - sched_sent, board.lost));
  expect_cells_free("after the flood");
  board.leniency_off();
endtask

// A free place among the four of a key
function automatic bit sid_place_free(input bit [60:0] key);
  int first = 2 * wts_model::sid_hash(key, WTS_SID_POLY_HALF0);
  int second = 1024 + 2 * wts_model::sid_hash(key, WTS_SID_POLY_HALF1);
  return !bench.sid_used.exists(first) || !bench.sid_used.exists(first + 1) || !bench.sid_used.exists(second) ||
      !bench.sid_used.exists(second + 1);
endfunction

// Stream identification at the full header rate
localparam int RUN_FRAMES = 8;

task automatic test_sid_linerate();
  int route[MAX_PORTS];
  int handle_of_stream[MAX_STREAMS];
  int fillers = 250;
  int installed = 0;
  longint stop;
  longint value;
  int handles[$];

  bench.wait_init();
  learn_stations();
  derange(0, FAST_PORT_BASE - 1, route);
  derange(FAST_PORT_BASE, NUM_PORTS - 1, route);

  // Express streams: half by destination, a quarter by source, the rest without a handle.
  // Preemptable streams: every one identified and blocked, so their headers load the pipeline
  // but not the egress.
  for (int p = 0; p < NUM_PORTS; p++) begin
    int h = 2 * p;
    handle_of_stream[2*p] = -1;
    if (p % 4 < 2) begin
      bench.sid_write(WTS_SID_TYPE_NULL, 1, station(route[p]), h);
      handle_of_stream[2*p] = h;
    end else if (p % 4 == 2) begin
      bench.sid_write(WTS_SID_TYPE_SMAC, 1, station(p), h);
      handle_of_stream[2*p] = h;
    end
    if (handle_of_stream[2*p] >= 0) begin
      bench.filter_write(h, 1'b0, 1'b0, 8'hFF, 0);
      handles.push_back(h);
    end
    bench.sid_write(WTS_SID_TYPE_NULL, 1, 48'h02_00_00_01_00_00 | 48'(p), h + 1);
    bench.filter_write(h + 1, 1'b0, 1'b1, 8'hFF, 0);
    handle_of_stream[2*p+1] = h + 1;
    handles.push_back(h + 1);
  end

  // Filler entries that no frame matches, so the looked-up sets are full
  note($sformatf("installing up to %0d filler stream identification entries", fillers));
  for (int i = 0; i < fillers; i++) begin
    bit [47:0] mac = 48'h0A_00_00_00_00_00 | 48'($urandom);
    bit [60:0] key = {1'($urandom), 12'($urandom_range(2, 4094)), mac};
    if (model.sid.exists(key) || !sid_place_free(key)) continue;
    bench.sid_write(key[60], int'(key[59:48]), key[47:0], 512 + i);
    installed++;
  end
  note($sformatf("%0d filler entries installed, %0d entries in all", installed, model.sid.num()));

  // Minimum-size frames back to back on every port, in runs on either stream
  board.clear_figures();
  traffic_stop = 0;
  stop = cycle + 40_000;
  note("minimum-size frames at line rate on every port");
  fork
    begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        fork
          automatic int port = p;
          begin
            int previous = -1;
            while (cycle < stop) begin
              int stream = 2 * port + $urandom_range(0, 1);
              repeat (RUN_FRAMES) begin
                take_wire(port, previous, stream);
                if (stream % 2 == 0) begin
                  void'(send_kept(port, 1'b0, wire_frame(station(route[port]), station(port),
                                                         no_tags, 64)));
                end else begin
                  void'(send_kept(port, 1'b1, wire_frame(48'h02_00_00_01_00_00 | 48'(port),
                                                         station(port), no_tags, 64)));
                end
                previous = stream;
              end
            end
          end
        join_none
      end
      wait fork;
    end
  join
  bench.drain();
  bench.expect_delivered("stream identification at line rate");

  // Every frame of an identified stream was counted by its filter
  foreach (handles[i]) begin
    int h = handles[i];
    bench.stat_read(WTS_WIN_STAT_FILTER + 20'(h * WTS_STAT_FILTER_STRIDE) + 20'(WTS_STAT_FILTER_MATCHING),
              value);
    check(value == model.filter_matching[h] && value > 0,
          $sformatf("filter %0d MATCHING %0d, expected %0d", h, value, model.filter_matching[h]));
    bench.stat_read(WTS_WIN_STAT_FILTER + 20'(h * WTS_STAT_FILTER_STRIDE) + 20'(WTS_STAT_FILTER_PASSING),
              value);
    check(value == model.filter_passing[h],
          $sformatf("filter %0d PASSING %0d, expected %0d", h, value, model.filter_passing[h]));
  end
  note($sformatf("%0d filters checked, %0d frames delivered", handles.size(), board.delivered));
  bench.check_counters();
  expect_cells_free("stream identification");
endtask

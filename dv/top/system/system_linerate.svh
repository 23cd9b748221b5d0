// Line-rate test

// Egress throughput is measured from here on, after the queues have started
localparam int WARMUP_CYCLES = 5000;

longint offered_frames[MAX_PORTS];
longint offered_bytes[MAX_PORTS];
longint offered_first[MAX_PORTS];
longint offered_last[MAX_PORTS];

// Keep one port's receive streams busy until the stop cycle
task automatic feed_port(input int p, input int dest, input bit pmac, input longint stop,
                         input wts_length_mix mix, input int pmac_percent,
                         input bit all_classes = 0);
  int previous = -1;
  offered_first[p] = cycle;
  while (cycle < stop) begin
    int length = mix.next();
    int stream = 2 * p;
    bit [31:0] tags[$];
    wts_frame frame;

    // A burst stays on its stream, other frames pick one at random
    if (pmac) begin
      if (mix.burst_left > 0 && length == BYTES_MIN && previous >= 0) stream = previous;
      else stream = 2 * p + (($urandom_range(0, 99) < pmac_percent) ? 1 : 0);
    end

    take_wire(p, previous, stream);

    // Priority tags put express and preemptable frames in their own classes
    tags = {};
    if (pmac) tags.push_back(ctag((stream % 2) ? $urandom_range(0, 3) : $urandom_range(4, 7), 0));
    else if (all_classes) tags.push_back(ctag($urandom_range(0, 7), 0));
    frame = wire_frame(station(dest), station(p), tags, length);
    void'(send_kept(p, stream % 2, frame));
    offered_frames[p]++;
    offered_bytes[p] += length + WIRE_OVERHEAD;
    previous = stream;
  end
  if (previous >= 0) wait_stream_idle(previous);
  offered_last[p] = cycle;
endtask

// Traffic at line rate on every port with its figures, and the line busy share of each egress port
task automatic linerate_phase(input bit pmac, input bit all_classes, input longint run_cycles,
                              input string streams, ref int route[MAX_PORTS],
                              ref real busy_share[MAX_PORTS], input int unsigned seed = 0);
  longint start;
  longint total_offered = 0;
  longint total_delivered = 0;
  int missing;
  int pmac_percent = 40;

  board.clear_figures();
  foreach (offered_frames[p]) begin
    offered_frames[p] = 0;
    offered_bytes[p] = 0;
  end
  traffic_stop = 0;
  start = cycle;
  board.window_start = start + WARMUP_CYCLES;
  board.window_stop = start + run_cycles;
  note($sformatf("traffic for %0d cycles on %s", run_cycles, streams));
  fork
    begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        fork
          automatic int port = p;
          begin
            wts_length_mix mix = new(6);

            // Reseed each feeder, so phases given one seed offer the same frames
            if (seed != 0) process::self().srandom(seed + port);
            feed_port(port, route[port], pmac, start + run_cycles, mix, pmac_percent,
                      all_classes);
          end
        join_none
      end
      wait fork;
    end
  join
  note("traffic stopped, draining");
  bench.drain();

  // Figures
  missing = board.pending();
  bench.expect_delivered("line rate");
  check(board.reordered == 0, $sformatf("%0d frames reordered within a stream", board.reordered));
  $display("");
  $display("Line-rate figures (%0d cycles of traffic, %s)", run_cycles, streams);
  $display("route     Mb/s   offered  delivered  ingress %%  egress %%  MAC busy %%  line busy %%");
  for (int p = 0; p < NUM_PORTS; p++) begin
    int dest = route[p];
    real ingress = rate_percent(offered_bytes[p], offered_last[p] - offered_first[p], port_mbps[p]);
    real egress = rate_percent(board.port_window_bytes[dest],
                               board.window_stop - board.window_start, port_mbps[dest]);
    real busy = rate_percent(board.port_window_charged[dest],
                             board.window_stop - board.window_start, port_mbps[dest]);
    real line = 100.0 * board.port_window_line[dest] / real'(board.window_stop - board.window_start);
    busy_share[dest] = line;
    $display("%2d -> %2d  %6d  %8d  %9d  %9.2f  %8.2f  %10.2f  %11.2f", p, dest, port_mbps[p],
             offered_frames[p], board.port_frames[dest], ingress, egress, busy, line);
    check(board.port_frames[dest] == offered_frames[p],
          $sformatf("port %0d: %0d frames delivered of %0d offered", dest, board.port_frames[dest],
                    offered_frames[p]));
    total_offered += offered_frames[p];
    total_delivered += board.port_frames[dest];
  end
  $display("frames offered %0d, delivered %0d, lost %0d, reordered %0d", total_offered,
           total_delivered, missing, board.reordered);
  for (int kind = 0; kind < 2; kind++) begin
    string name = "express";
    if (board.latency_count[kind] == 0) continue;
    if (kind == 1) name = "preemptable";
    $display("%s egress, last ingress word to first egress word: worst %0d cycles (%.1f ns, frame %0d), mean %.1f cycles",
             name, board.latency_max[kind],
             real'(board.latency_max[kind]) * 1000.0 / 384.0, board.latency_max_id[kind],
             real'(board.latency_sum[kind]) / real'(board.latency_count[kind]));
  end
  $display("");
endtask

task automatic test_linerate(input bit pmac, input bit gate_lists = 0);
  int route[MAX_PORTS];
  real busy_without[MAX_PORTS];
  real busy_with[MAX_PORTS];
  longint run_cycles;
  string streams = "express streams";
  int unsigned traffic_seed = $urandom_range(1, 32'h7fff_ffff);

  if (!$value$plusargs("run_cycles=%d", run_cycles)) run_cycles = 250_000;
  bench.wait_init();

  // Preemption on every port, classes 0 to 3 preemptable
  if (pmac) begin
    streams = "express and preemptable streams";
    note("preemption on every port, classes 0 to 3 preemptable");
    for (int p = 0; p < NUM_PORTS; p++) set_preemption(p, 8'h0F);
  end
  learn_stations();

  // Unicast routes between ports of equal speed, no port its own destination
  derange(0, FAST_PORT_BASE - 1, route);
  derange(FAST_PORT_BASE, NUM_PORTS - 1, route);
  for (int p = 0; p < NUM_PORTS; p++) begin
    note($sformatf("route: port %0d (%0d Mb/s) to port %0d", p, port_mbps[p], route[p]));
  end

  if (!gate_lists) begin
    linerate_phase(pmac, 0, run_cycles, streams, route, busy_with);
  end else begin
    // The same traffic of all eight classes without and then with the lists
    linerate_phase(0, 1, run_cycles, "express streams, eight classes, no gate list", route,
                   busy_without, traffic_seed);
    start_gate_lists();
    linerate_phase(0, 1, run_cycles, "express streams, eight classes, gate lists", route,
                   busy_with, traffic_seed);
    stop_gate_lists();
    $display("Line busy share of the express frames with gate lists against the run without");
    $display("port  without %%  with %%");
    for (int p = 0; p < NUM_PORTS; p++) begin
      $display("%4d  %9.2f  %6.2f", p, busy_without[p], busy_with[p]);
      check(busy_with[p] >= 0.98 * busy_without[p], $sformatf(
            "port %0d: line busy %.2f %% with gate lists, %.2f %% without", p, busy_with[p],
            busy_without[p]));
    end
    $display("");
  end

  bench.check_counters();
  expect_cells_free("line rate");
endtask

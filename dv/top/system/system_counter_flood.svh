// Counter reads back to back under full receive event load

// Phases of 64-byte frames with some runts and bad FCS alternate with phases of 1-byte runts,
// which give the highest receive event rate that the wire allows (21 bytes a frame).
localparam int FLOOD_RUN_CYCLES = 24_000;
localparam int FLOOD_PHASE_CYCLES = 3_000;
localparam int FLOOD_RUNT_PERCENT = 15;
localparam int FLOOD_BAD_FCS_PERCENT = 6;

int flood_sent[MAX_PORTS][2];

function automatic wts_frame flood_frame(input int p, input int target, input bit runts_only);
  wts_frame frame = wire_frame(station(target), station(p), no_tags, 64);
  if (runts_only) frame.wire_limit = 1;
  else if ($urandom_range(0, 99) < FLOOD_RUNT_PERCENT) frame.wire_limit = $urandom_range(1, 63);
  else frame.bad_fcs = $urandom_range(0, 99) < FLOOD_BAD_FCS_PERCENT;
  return frame;
endfunction

// Keep one port's wire full until the stop cycle
task automatic flood_port(input int p, input int target, input longint start, input longint stop);
  while (cycle < stop) begin
    bit runts_only;
    take_wire(p, -1, 2 * p);
    if (cycle >= stop) break;
    runts_only = ((cycle - start) / FLOOD_PHASE_CYCLES) % 2 == 1;
    void'(send_kept(p, 1'b0, flood_frame(p, target, runts_only)));
    flood_sent[p][int'(runts_only)]++;
  end
endtask

// Read the low word of one counter back to back, never backwards and never above the model
task automatic flood_reader(input logic [19:0] addr, input int p, input longint stop,
                            output int reads);
  longint previous = 0;
  reads = 0;
  while (cycle < stop) begin
    logic [31:0] low;
    bench.reg_read(addr, low);
    if (longint'(low) < previous || longint'(low) > model.rx_runts[p])
      check(0, $sformatf("port %0d RX_RUNTS read %0d after %0d, the model has offered %0d", p,
                         low, previous, model.rx_runts[p]));
    previous = longint'(low);
    reads++;
  end
endtask

task automatic test_counter_flood();
  int route[MAX_PORTS];
  int watched = FAST_PORT_BASE;
  logic [19:0] addr = bench.port_stat(watched, WTS_STAT_RX_RUNTS);
  longint start;
  longint stop;
  longint runt_frames = 0;
  int reads;
  real rate;

  bench.wait_init();
  learn_stations();
  derange(0, FAST_PORT_BASE - 1, route);
  derange(FAST_PORT_BASE, NUM_PORTS - 1, route);
  foreach (bound_worst[k]) begin
    bound_worst[k] = 0;
    bound_count[k] = 0;
    bound_over[k] = 0;
  end
  foreach (flood_sent[p]) flood_sent[p] = '{0, 0};

  // Flood every port and read one receive counter meanwhile
  start = cycle + 20;
  stop = start + FLOOD_RUN_CYCLES;
  note($sformatf("%0d cycles of full load on every port, 64-byte frames and runts in phases of %0d cycles, port %0d RX_RUNTS read back to back (bound %0d cycles)",
                 FLOOD_RUN_CYCLES, FLOOD_PHASE_CYCLES, watched, MGMT_BOUND_REGISTER));
  traffic_stop = 0;
  bound_watch = 1;
  fork
    begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        fork
          automatic int port = p;
          flood_port(port, route[port], start, stop);
        join_none
      end
      wait fork;
    end
    begin
      while (cycle < start) @(negedge clk);
      flood_reader(addr, watched, stop, reads);
    end
  join
  bound_watch = 0;

  // Receive event rate of the runt phases
  for (int p = 0; p < NUM_PORTS; p++) runt_frames += flood_sent[p][1];
  rate = real'(runt_frames) / real'(FLOOD_RUN_CYCLES / 2);
  note($sformatf("%0d counter reads, worst %0d cycles, %0d over the bound", reads,
                 bound_worst[ACCESS_COUNTER], bound_over[ACCESS_COUNTER]));
  note($sformatf("runt phases: %0d frames, %.3f receive events per cycle", runt_frames, rate));
  for (int p = 0; p < NUM_PORTS; p++)
    note($sformatf("port %0d: %0d frames in the 64-byte phases, %0d runts in the runt phases", p,
                   flood_sent[p][0], flood_sent[p][1]));
  check(reads >= FLOOD_RUN_CYCLES / MGMT_BOUND_REGISTER && bound_count[ACCESS_COUNTER] == reads,
        $sformatf("%0d counter reads timed of %0d in %0d cycles", bound_count[ACCESS_COUNTER],
                  reads, FLOOD_RUN_CYCLES));
  check(rate > 0.875, $sformatf(
        "runt phases offer %.3f receive events per cycle, above the 7 in 8 cycles a reader leaves",
        rate));

  // Every count against the model at rest
  bench.drain();
  bench.expect_delivered("counter flood");
  bench.expect_stat(addr, model.rx_runts[watched], $sformatf("port %0d RX_RUNTS at rest",
                                                             watched));
  bench.check_counters();
  expect_cells_free("counter flood");
endtask

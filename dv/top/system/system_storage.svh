// Receive staging at line rate with 65-byte frames

// Every port at line rate with frames of 65 bytes (69 with the FCS) on both streams, one
// byte into a third beat, which needs the most staging writes per byte. No frame may be
// lost to a staging overflow.
task automatic test_linerate_65();
  int route[MAX_PORTS];
  real busy[MAX_PORTS];
  longint run_cycles;
  longint overflows = 0;
  if (!$value$plusargs("run_cycles=%d", run_cycles)) run_cycles = 50_000;
  bench.wait_init();

  // Preemption on every port, classes 0 to 3 preemptable
  note("preemption on every port, classes 0 to 3 preemptable");
  for (int p = 0; p < NUM_PORTS; p++) set_preemption(p, 8'h0F);
  learn_stations();

  derange(0, FAST_PORT_BASE - 1, route);
  derange(FAST_PORT_BASE, NUM_PORTS - 1, route);
  for (int p = 0; p < NUM_PORTS; p++) begin
    note($sformatf("route: port %0d (%0d Mb/s) to port %0d", p, port_mbps[p], route[p]));
  end

  wts_length_mix::fixed_length = 65 + FCS_BYTES;
  linerate_phase(1, 0, run_cycles, "65-byte frames, express and preemptable streams", route,
                 busy);
  wts_length_mix::fixed_length = 0;

  // Staging overflows, counted and seen as receive errors
  for (int p = 0; p < NUM_PORTS; p++) begin
    longint value;
    bench.stat_read(bench.port_stat(p, WTS_STAT_RX_OVERFLOW), value);
    overflows += value;
  end
  check(overflows == 0, $sformatf("%0d staging overflows at line rate", overflows));
  note($sformatf("65-byte frames at line rate: %0d RX_OVERFLOW counts, %0d frames reordered",
                 overflows, board.reordered));
  report_drops("65-byte frames");
  bench.check_counters();
  expect_cells_free("65-byte frames");
endtask

// Cell conservation test

task automatic test_cells();
  int r = $urandom_range(0, NUM_PORTS - 1);

  bench.wait_init();
  add_groups(6);
  learn_stations();

  // Random traffic with stalls and held ports
  note("phase 1: random unicast, multicast and flooded traffic with egress backpressure");
  fork
    random_holds(20, 20000, 3);
  join_none
  random_traffic(40_000);
  release_holds();
  bench.drain();
  bench.expect_delivered("phase 1");
  bench.check_counters();
  note($sformatf("phase 1: %0d frames sent, most cells used %0d", traffic_sent, tally.used_high));
  expect_cells_free("phase 1");

  // Per-port reset while frames wait for the port
  note($sformatf("phase 2: port %0d reset with traffic and backpressure", r));
  tally.clear_drops();
  for (int p = 0; p < NUM_PORTS; p++) tx_stall_percent[p] = 15;
  fork
    random_traffic(40_000);
  join_none
  bench.wait_cycles($urandom_range(8_000, 15_000));
  port_reset_in_traffic(r, 1'b0);
  wait fork;
  release_holds();
  drain_to_empty();
  board.settle();
  bench.expect_delivered("phase 2");
  expect_port_reset_losses(r);
  expect_cells_free("phase 2");
  board.leniency_off();

  // Core reset while ports are held
  note("phase 3: core reset with held ports");
  fork
    random_holds(20, 20000, 3);
  join_none
  fork
    random_traffic(200_000);
  join_none
  bench.wait_cycles($urandom_range(20_000, 30_000));
  core_reset_assert(12);
  wait fork;
  core_reset = 1'b0;
  bench.wait_init();
  check(int'(dut.bm_free_count) == NUM_CELLS && dut.bm_used_count == 0 && dut.bm_inflight_count == 0,
        $sformatf("cells after the core reset: free %0d, used %0d, in flight %0d", dut.bm_free_count,
                  dut.bm_used_count, dut.bm_inflight_count));

  // Traffic again from the reset state
  note("phase 4: random traffic with backpressure after the core reset");
  add_groups(6);
  learn_stations();
  fork
    random_holds(20, 20000, 3);
  join_none
  random_traffic(30_000);
  release_holds();
  bench.drain();
  bench.expect_delivered("phase 4");
  bench.check_counters();
  expect_cells_free("phase 4");
endtask

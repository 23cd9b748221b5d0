// Reset tests

// Cycles of the largest counter sweep after reset
localparam int CSR_SWEEP_CYCLES = 1024;

// Per-port counters as offsets, read from the switch and taken from the model
localparam int COUNTER_SET = 48;
longint counters_dut[MAX_PORTS][COUNTER_SET];
longint counters_model[MAX_PORTS][COUNTER_SET];

function automatic logic [9:0] counter_offset(input int index);
  if (index < 10) return 10'(8 * index);
  if (index < 16 + WTS_NUM_REASONS) return WTS_STAT_DROP_BASE + 10'(8 * (index - 16));
  return WTS_STAT_QUEUE_DROP_BASE + 10'(8 * (index - 40));
endfunction

function automatic bit counter_used(input int index);
  return index < 10 || (index >= 16 && index < 16 + WTS_NUM_REASONS) || (index >= 40 && index < 48);
endfunction

function automatic longint model_counter(input int p, input int index);
  case (index)
    0: return model.rx_frames[p];
    1: return model.rx_octets[p];
    2: return model.rx_fcs[p];
    3: return model.rx_runts[p];
    4: return model.rx_oversize[p];
    5: return model.rx_macerr[p];
    6: return 0;
    7: return model.tx_frames[p];
    8: return model.tx_octets[p];
    9: return model.tx_errors[p];
    default: begin
      if (index >= 16 && index < 16 + WTS_NUM_REASONS) return model.drops[p][index-16];
      if (index >= 40 && index < 48) return model.queue_drops[p][index-40];
      return 0;
    end
  endcase
endfunction

task automatic snapshot_counters();
  for (int p = 0; p < NUM_PORTS; p++) begin
    for (int i = 0; i < COUNTER_SET; i++) begin
      if (!counter_used(i)) continue;
      bench.stat_read(bench.port_stat(p, counter_offset(i)), counters_dut[p][i]);
      counters_model[p][i] = model_counter(p, i);
    end
  end
endtask

// Counter increments since the snapshot against the model's
task automatic expect_counter_deltas(input string phase);
  int mismatches = 0;
  for (int p = 0; p < NUM_PORTS; p++) begin
    for (int i = 0; i < COUNTER_SET; i++) begin
      longint value;
      longint expected;
      if (!counter_used(i)) continue;
      bench.stat_read(bench.port_stat(p, counter_offset(i)), value);
      expected = model_counter(p, i) - counters_model[p][i];
      if (value - counters_dut[p][i] != expected) mismatches++;
      check(value - counters_dut[p][i] == expected,
            $sformatf("%s: port %0d counter at %03x rose by %0d, expected %0d", phase, p,
                      counter_offset(i), value - counters_dut[p][i], expected));
    end
  end
  note($sformatf("%s: counter increments checked, %0d mismatches", phase, mismatches));
endtask

// Wait on a condition sampled at falling edges, with a limit
task automatic wait_port_reset(input int p, input bit level, input int limit, output bit reached);
  longint start = cycle;
  while (dut.csr_port_rst[p] != level && cycle - start < limit) @(negedge clk);
  reached = dut.csr_port_rst[p] == level;
endtask

// Core reset in mid-traffic. Every queued frame is lost and the model starts again.
task automatic core_reset_assert(input int hold_cycles);
  int open_rx = 0;
  int open_tx = 0;
  traffic_stop = 1;
  for (int s = 0; s < NUM_STREAMS; s++) begin
    open_rx += rx_busy[s];
    open_tx += tx_open[s];
  end
  note($sformatf("core reset asserted: %0d rx frames and %0d tx frames open, %0d cells used, %0d in flight",
                 open_rx, open_tx, dut.bm_used_count, dut.bm_inflight_count));
  core_reset = 1'b1;
  for (int p = 0; p < NUM_PORTS; p++) rx_expect_ready[p] = 0;

  // Frames finished before the edge are matched first, then the rest is forgotten
  repeat (2) @(negedge clk);
  release_holds();
  for (int s = 0; s < NUM_STREAMS; s++) begin
    rx_pending[s] = {};
    check(!tx_open[s], $sformatf("tx stream %0d: frame left open by the merge model in reset", s));
  end
  note($sformatf("core reset: %0d expected copies dropped with the queues", board.flush_expected()));
  model.reset();
  bench.sid_used.delete();
  groups = {};
  tally.clear_drops();
  repeat (hold_cycles - 2) @(negedge clk);
endtask

// Release the core reset with a plain read and a table command in the first cycle
task automatic core_reset_release_with_access();
  logic [31:0] data;
  logic [1:0] read_resp;
  logic [1:0] write_resp;
  longint read_answer;
  longint write_answer;
  longint release_cycle;
  logic [31:0] status;
  int busy_polls = 0;
  int early_idle = 0;
  longint counter;

  tally.watch_request = 1;
  core_reset = 1'b0;
  release_cycle = cycle;
  note("core reset released, ID read and table command in the same cycle");
  fork
    probe_read(WTS_WIN_GLOBAL + 20'(WTS_REG_ID), data, read_resp, read_answer);
    probe_write(WTS_WIN_TABLE + 20'(WTS_REG_TBL_CMD), {24'b0, WTS_TBL_OP_READ, WTS_TBL_VLAN},
                write_resp, write_answer);
  join
  @(negedge clk);
  check(tally.core_release > 0 && tally.request_cycle == tally.core_release,
        $sformatf("first request raised in cycle %0d, first cycle out of reset %0d",
                  tally.request_cycle, tally.core_release));
  check(read_resp == WTS_AXI_OKAY && data == WTS_ID_VALUE,
        $sformatf("ID in the first cycle after reset: %08x, response %0d", data, read_resp));
  check(read_answer - release_cycle < 16,
        $sformatf("ID read answered %0d cycles after reset", read_answer - release_cycle));
  check(write_resp == WTS_AXI_OKAY, $sformatf("TBL_CMD write response %0d", write_resp));

  // The command waits for the VLAN table sweep
  do begin
    bit sweep_done = dut.fdb_init_done;
    bench.reg_read(WTS_WIN_TABLE + 20'(WTS_REG_TBL_STATUS), status);
    if (status[WTS_TBL_STATUS_BUSY]) busy_polls++;
    else if (!sweep_done) early_idle++;
  end while (status[WTS_TBL_STATUS_BUSY] && cycle - release_cycle < 20000);
  check(busy_polls > 0 && early_idle == 0,
        $sformatf("table command busy in %0d polls, idle before the sweep in %0d", busy_polls,
                  early_idle));
  check(status[WTS_TBL_STATUS_CODE_LSB+:4] == WTS_TBL_OK,
        $sformatf("table command after the sweep: status %0d", status[WTS_TBL_STATUS_CODE_LSB+:4]));
  note($sformatf("table command done %0d cycles after reset, busy in %0d polls",
                 cycle - release_cycle, busy_polls));

  // A counter read waits for the counter sweep
  bench.stat_read(bench.port_stat(0, WTS_STAT_RX_FRAMES), counter);
  bench.reg_read(WTS_WIN_GLOBAL + 20'(WTS_REG_STATUS), status);
  check(status[WTS_STATUS_CSR_INIT] && counter == 0 && cycle - release_cycle >= CSR_SWEEP_CYCLES,
        $sformatf("RX_FRAMES %0d answered %0d cycles after reset, STATUS %03x", counter,
                  cycle - release_cycle, status));
endtask

// Per-port reset in mid-traffic with a frame held open by the MAC
task automatic port_reset_in_traffic(input int r, input bit timed_access);
  logic [31:0] data;
  logic [1:0] resp;
  longint answered;
  bit reached;
  int held_open = 0;
  logic [31:0] ctrl_before;
  longint start;

  board.cut_ok[2*r] = 1;
  board.cut_ok[2*r+1] = 1;
  board.lossy_ingress[2*r] = 1;
  board.lossy_ingress[2*r+1] = 1;
  bench.reg_read(bench.port_reg(r, WTS_REG_PORT_CTRL), ctrl_before);

  // Stop the MAC in the middle of a frame, trying again if the frame ends first
  start = cycle;
  while (held_open == 0 && cycle - start < 50000) begin
    while (!tx_open[2*r] && !tx_open[2*r+1] && cycle - start < 50000) @(negedge clk);
    tx_blocked[r] = 1;
    bench.wait_cycles(2);
    held_open = tx_open[2*r] + tx_open[2*r+1];
    if (held_open == 0) tx_blocked[r] = 0;
  end
  note($sformatf("port %0d: %0d frames held open with tready low, %0d cells used", r, held_open,
                 dut.bm_used_count));
  check(held_open > 0, $sformatf("port %0d: a frame in progress when the reset is requested", r));

  // The port waits for the held word before it enters reset
  rx_expect_ready[r] = 0;
  bench.reg_write(WTS_WIN_GLOBAL + 20'(WTS_REG_PORT_RESET), 32'(1 << r));
  bench.wait_cycles(300);
  check(!dut.csr_port_rst[r], $sformatf("port %0d entered reset while the MAC held a word", r));
  tx_blocked[r] = 0;
  wait_port_reset(r, 1'b1, 20000, reached);
  check(reached, $sformatf("port %0d entered reset after the MAC took the word", r));
  check(!tx_open[2*r] && !tx_open[2*r+1],
        $sformatf("port %0d: frame still open at the MAC when the port entered reset", r));
  note($sformatf("port %0d in reset, %0d frames ended with the error marker so far", r,
                 board.port_cut[r]));

  // Registers answer in reset and show it
  bench.expect_reg(WTS_WIN_GLOBAL + 20'(WTS_REG_PORT_RESET_STATUS), 32'(1 << r), "PORT_RESET_STATUS");
  bench.reg_read(bench.port_reg(r, WTS_REG_PORT_STATUS), data);
  check(data[WTS_PORT_STATUS_IN_RESET], $sformatf("port %0d PORT_STATUS in reset: %08x", r, data));
  bench.wait_cycles($urandom_range(200, 1000));
  for (int cycle_index = 0; cycle_index < 4; cycle_index++) begin
    check(!tx_open[2*r] && !tx_open[2*r+1], $sformatf("port %0d: frame open while in reset", r));
    bench.wait_cycles(10);
  end

  // Release, with a read raised in the first cycle out of reset
  tally.watch_request = 0;
  fork
    bench.reg_write(WTS_WIN_GLOBAL + 20'(WTS_REG_PORT_RESET), 32'h0);
    if (timed_access) begin
      longint begun = cycle;
      tally.watch_read = 1;
      while (dut.csr_port_rst[r] && cycle - begun < 20000) @(negedge clk);
      probe_read(bench.port_reg(r, WTS_REG_PORT_CTRL), data, resp, answered);
      check(resp == WTS_AXI_OKAY && data == ctrl_before,
            $sformatf("port %0d PORT_CTRL in the first cycle after its reset: %08x, response %0d, before %08x",
                      r, data, resp, ctrl_before));
    end
  join
  wait_port_reset(r, 1'b0, 20000, reached);
  check(reached, $sformatf("port %0d left reset", r));
  if (!reached) begin
    note($sformatf("port %0d: reset request %0d, quiesced %0d, flushed %0d, rx ready %0d %0d",
                   r, dut.csr_port_rst_req[r], dut.tx_port_quiesced[r], dut.bm_port_flushed[r],
                   rx_e_tready[r], rx_p_tready[r]));
  end
  rx_expect_ready[r] = 1;
  if (timed_access) begin
    check(tally.port_release[r] > 0 && tally.request_cycle == tally.port_release[r],
          $sformatf("port %0d: request raised in cycle %0d, first cycle out of reset %0d", r,
                    tally.request_cycle, tally.port_release[r]));
  end
  bench.reg_read(WTS_WIN_GLOBAL + 20'(WTS_REG_IRQ_STATUS), data);
  check(data[WTS_IRQ_PORT_RESET_DONE], $sformatf("IRQ_STATUS after the port reset: %08x", data));
  bench.reg_write(WTS_WIN_GLOBAL + 20'(WTS_REG_IRQ_STATUS), 32'(1 << WTS_IRQ_PORT_RESET_DONE));
  note($sformatf("port %0d out of reset", r));
endtask

// Lost and cut copies around a port reset against what the switch counted
task automatic expect_port_reset_losses(input int r);
  longint value;
  longint discards;
  int lost_to_port = board.lost_to(r);
  int lost_from_port = board.lost_frames_from(r);
  sum_port_queue_drops(r, value);
  bench.stat_read(bench.port_stat(r, WTS_STAT_TX_DISCARDS), discards);
  check(lost_to_port == tally.copy_drops[WTS_DROP_PORT_FLUSH] + discards &&
            value == tally.copy_drops[WTS_DROP_PORT_FLUSH],
        $sformatf("port %0d: %0d copies lost, %0d PORT_FLUSH copy drops, QUEUE_DROP %0d, TX_DISCARDS %0d",
                  r, lost_to_port, tally.copy_drops[WTS_DROP_PORT_FLUSH], value, discards));
  check(tally.copy_drop_total() == tally.copy_drops[WTS_DROP_PORT_FLUSH],
        $sformatf("only PORT_FLUSH copy drops, %0d of %0d", tally.copy_drops[WTS_DROP_PORT_FLUSH],
                  tally.copy_drop_total()));
  check(lost_from_port <= 2,
        $sformatf("port %0d: %0d received frames lost, at most one per stream", r, lost_from_port));
  foreach (board.lost_copies[i]) begin
    wts_copy copy = board.lost_copies[i];
    check(copy.port == r || copy.ingress_stream / 2 == r,
          $sformatf("frame %0d from stream %0d to port %0d lost", copy.frame_id,
                    copy.ingress_stream, copy.port));
  end
  bench.stat_read(bench.port_stat(r, WTS_STAT_TX_ERRORS), value);
  check(value == board.port_cut[r],
        $sformatf("port %0d TX_ERRORS %0d, %0d frames seen with the error marker", r, value,
                  board.port_cut[r]));
  note($sformatf("port %0d reset: %0d copies to it flushed, %0d cut, %0d received frames lost", r,
                 lost_to_port, board.port_cut[r], lost_from_port));
endtask

task automatic test_core_reset();
  bench.wait_init();
  add_groups(4);
  learn_stations();

  // Traffic with held ports, then the reset
  note("traffic with held ports before the core reset");
  fork
    random_holds(10, 6000);
  join_none
  fork
    random_traffic(200_000);
  join_none
  bench.wait_cycles($urandom_range(25_000, 40_000));
  core_reset_assert(16);
  wait fork;
  core_reset_release_with_access();
  bench.wait_init();
  check(int'(dut.bm_free_count) == NUM_CELLS && dut.bm_used_count == 0 && dut.bm_inflight_count == 0,
        $sformatf("cells after the core reset: free %0d, used %0d, in flight %0d", dut.bm_free_count,
                  dut.bm_used_count, dut.bm_inflight_count));
  bench.expect_reg(WTS_WIN_GLOBAL + 20'(WTS_REG_SCRATCH), 32'h0, "SCRATCH after the core reset");

  // Forwarding from the reset state
  add_groups(4);
  learn_stations();
  note("traffic after the core reset");
  random_traffic(40_000);
  bench.drain();
  bench.expect_delivered("after the core reset");
  bench.check_counters();
  expect_cells_free("after the core reset");
endtask

task automatic test_port_reset();
  int r = $urandom_range(0, NUM_PORTS - 1);
  bench.wait_init();
  add_groups(4);
  learn_stations();
  note($sformatf("port %0d is reset in mid-traffic", r));
  fork
    random_traffic(60_000);
  join_none
  bench.wait_cycles($urandom_range(8_000, 15_000));
  port_reset_in_traffic(r, 1'b1);
  wait fork;
  drain_to_empty();
  board.settle();
  bench.expect_delivered("around the port reset");
  expect_port_reset_losses(r);
  expect_cells_free("after the port reset");

  // Forwarding after the reset, counted from here
  board.leniency_off();
  snapshot_counters();
  tally.clear_drops();
  note("traffic after the port reset");
  random_traffic(40_000);
  bench.drain();
  bench.expect_delivered("after the port reset");
  check(tally.copy_drop_total() == 0 && tally.frame_drop_total() == 0,
        $sformatf("drops after the port reset: %0d copies, %0d frames", tally.copy_drop_total(),
                  tally.frame_drop_total()));
  expect_counter_deltas("after the port reset");
  expect_cells_free("after the port reset traffic");
endtask

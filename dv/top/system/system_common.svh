// System test helpers

bit [11:0] port_set = 12'((1 << NUM_PORTS) - 1);
bit traffic_stop;

// Empty tag list, because Verilator takes no empty queue literal as an argument
bit [31:0] no_tags[$];

// Send a frame and keep it for the latency figure
function automatic wts_verdict send_kept(input int p, input bit pmac, input wts_frame frame);
  wts_verdict verdict = bench.send(p, pmac, frame);
  board.remember(frame, verdict);
  return verdict;
endfunction

// Frame of a length on the wire (FCS included) with the payload marked by its id
function automatic wts_frame wire_frame(input bit [47:0] da, input bit [47:0] sa,
                                         input bit [31:0] tags[$], input int wire_length);
  return bench.frame_of(da, sa, tags, wire_length - FCS_BYTES);
endfunction

// Random derangement of the ports from first to last
function automatic void derange(input int first, input int last, ref int map[MAX_PORTS]);
  int count = last - first + 1;
  int order[$];
  bit fixed_point;
  do begin
    order = {};
    for (int i = 0; i < count; i++) order.push_back(first + i);
    order.shuffle();
    fixed_point = 0;
    for (int i = 0; i < count; i++) if (order[i] == first + i) fixed_point = 1;
  end while (fixed_point);
  for (int i = 0; i < count; i++) map[first+i] = order[i];
endfunction

// Cycles of wire time for a number of bytes at a port's rate, rounded up
function automatic int wire_cycles(input int p, input int bytes);
  return int'($ceil(real'(bytes) * 8.0 * 384.0 / real'(port_mbps[p])));
endfunction

// Wait until a stream's MAC has nothing queued or in progress
task automatic wait_stream_idle(input int stream);
  while (rx_busy[stream] || rx_pending[stream].size() != 0) @(negedge clk);
endtask

// Wait until a stream may queue its next frame. The MAC models share the wire of a port, so a
// change of stream only waits when the idle time after the previous frame must be kept.
task automatic take_wire(input int p, input int previous, input int stream,
                         input int idle_cycles = 0);
  if (previous >= 0 && stream != previous && idle_cycles > 0) begin
    wait_stream_idle(previous);
    repeat (wire_cycles(p, WIRE_OVERHEAD) + idle_cycles) @(negedge clk);
  end
  while (rx_pending[stream].size() >= 2 && !traffic_stop) @(negedge clk);
endtask

// Learning phase: every port sends one broadcast from its own station
task automatic learn_stations(input int station_base = 0);
  note("learning phase: one broadcast from every port");

  // Space the frames out, because the learn queue holds only four requests
  for (int p = 0; p < NUM_PORTS; p++) begin
    void'(send_kept(p, 0, wire_frame(48'hFFFF_FFFF_FFFF, station(station_base + p), no_tags, 64)));
    bench.wait_cycles(200);
  end
  board.keep_matched = 1;
  bench.drain();
  bench.expect_delivered("learning phase");
  board.keep_matched = 0;
  board.matched = {};
  for (int p = 0; p < NUM_PORTS; p++) begin
    logic [3:0] status;
    logic [127:0] result;
    bench.mac_lookup(1, station(station_base + p), status, result);
    check(status == WTS_TBL_OK && result[WTS_FDB_TD_PORTS_LSB+:12] == 12'(1 << p),
          $sformatf("station %0d learned on port %0d: status %0d, ports %03x", station_base + p, p,
                    status, result[WTS_FDB_TD_PORTS_LSB+:12]));
  end
endtask

// Wait for the buffer to empty, then check every cell is free
task automatic expect_cells_free(input string phase, input int limit = 200000);
  longint start = cycle;
  while (cycle - start < limit && (dut.bm_used_count != 0 || dut.bm_inflight_count != 0))
    @(negedge clk);
  check(int'(dut.bm_free_count) == NUM_CELLS,
        $sformatf("%s: free count %0d at idle, expected %0d (used %0d, in flight %0d)", phase,
                  dut.bm_free_count, NUM_CELLS, dut.bm_used_count, dut.bm_inflight_count));
  bench.check_buffer_empty();
  note($sformatf("%s: all %0d cells free", phase, NUM_CELLS));
endtask

// Drop events seen on the drop bus
task automatic report_drops(input string phase);
  for (int r = 0; r < WTS_NUM_REASONS; r++) begin
    if (tally.frame_drops[r] != 0) note($sformatf("%s: %0d frame drops with reason %0d", phase,
                                                  tally.frame_drops[r], r));
    if (tally.copy_drops[r] != 0) note($sformatf("%s: %0d copy drops with reason %0d", phase,
                                                 tally.copy_drops[r], r));
  end
endtask

// Sum of a per-port counter over every port
task automatic sum_port_stat(input logic [9:0] offset, output longint total);
  longint value;
  total = 0;
  for (int p = 0; p < NUM_PORTS; p++) begin
    bench.stat_read(bench.port_stat(p, offset), value);
    total += value;
  end
endtask

task automatic sum_port_queue_drops(input int p, output longint total);
  longint value;
  total = 0;
  for (int tc = 0; tc < 8; tc++) begin
    bench.stat_read(bench.port_stat(p, WTS_STAT_QUEUE_DROP_BASE + 10'(8 * tc)), value);
    total += value;
  end
endtask

task automatic sum_queue_drops(output longint total);
  longint value;
  total = 0;
  for (int p = 0; p < NUM_PORTS; p++) begin
    for (int tc = 0; tc < 8; tc++) begin
      bench.stat_read(bench.port_stat(p, WTS_STAT_QUEUE_DROP_BASE + 10'(8 * tc)), value);
      total += value;
    end
  end
endtask

// Lost copies grouped by frame must add up to the drops the switch reported
task automatic expect_copy_accounting(input string phase, input int copies_per_frame);
  int lost_of[int];
  longint queue_drops;
  foreach (board.lost_copies[i]) lost_of[board.lost_copies[i].frame_id]++;
  check(board.lost >= tally.copy_drop_total(),
        $sformatf("%s: %0d copies lost, fewer than %0d copy drops", phase, board.lost,
                  tally.copy_drop_total()));
  check(board.lost - tally.copy_drop_total() <= copies_per_frame * tally.frame_drop_total() &&
            board.lost - tally.copy_drop_total() >= tally.frame_drop_total(),
        $sformatf("%s: %0d copies lost beyond %0d copy drops, %0d frame drops", phase,
                  board.lost - tally.copy_drop_total(), tally.copy_drop_total(),
                  tally.frame_drop_total()));
  note($sformatf("%s: %0d copies of %0d frames lost, %0d copy drops, %0d frame drops", phase,
                 board.lost, lost_of.num(), tally.copy_drop_total(), tally.frame_drop_total()));

  // The counters agree with the drop events
  sum_queue_drops(queue_drops);
  check(queue_drops == tally.copy_drop_total(),
        $sformatf("%s: QUEUE_DROP counters %0d, copy drop events %0d", phase, queue_drops,
                  tally.copy_drop_total()));
  for (int r = 1; r < WTS_NUM_REASONS; r++) begin
    longint value;
    if (tally.frame_drops[r] == 0) continue;
    sum_port_stat(WTS_STAT_DROP_BASE + 10'(8 * r), value);
    check(value == tally.frame_drops[r],
          $sformatf("%s: DROP[%0d] counters %0d, drop events %0d", phase, r, value,
                    tally.frame_drops[r]));
  end
endtask

// Checks that hold at the end of every test
task automatic close_checks();
  check(tally.cell_checks > 0 && tally.cell_errors == 0,
        $sformatf("cell sum equal to %0d in %0d of %0d cycles", NUM_CELLS,
                  tally.cell_checks - tally.cell_errors, tally.cell_checks));
  note($sformatf("cell sum checked in %0d cycles, %0d errors, lowest free count %0d, highest used %0d",
                 tally.cell_checks, tally.cell_errors, tally.free_low, tally.used_high));
endtask

// Preemptable classes of a port, mirrored in the model and the merge model
task automatic set_preemption(input int p, input logic [7:0] classes);
  bench.reg_write(bench.port_reg(p, WTS_REG_PORT_PREEMPT), 32'(classes));
  model.preempt_classes[p] = classes;
  bench.set_port_bit(p, WTS_PORT_CTRL_PREEMPT_EN, 1'b1);
endtask

task automatic set_sched_classes(input int p, input logic [7:0] classes);
  bench.reg_write(bench.port_reg(p, WTS_REG_PORT_SCHED_TC), 32'(classes));
endtask

// Random traffic: unicast to learned stations, static groups, broadcast and unknown unicast
bit [47:0] groups[$];
int traffic_load_percent = 15;
int traffic_sent;

task automatic random_traffic_port(input int p, input longint stop, input wts_length_mix mix,
                                   input int station_base = 0);
  int previous = -1;
  int previous_gap = 0;
  while (cycle < stop && !traffic_stop) begin
    int length = mix.next();
    int stream = 2 * p + (($urandom_range(0, 99) < 30) ? 1 : 0);
    int pick = $urandom_range(0, 99);
    int pcp = $urandom_range(0, 7);
    bit [47:0] da;
    bit [31:0] tags[$];
    int gap;
    if (pick < 80) begin
      da = station(station_base + weighted_target(p, port_set));
    end else if (pick < 92 && groups.size() != 0) begin
      da = groups[$urandom_range(0, groups.size() - 1)];
    end else if (pick < 97) begin
      da = 48'hFFFF_FFFF_FFFF;
    end else begin
      da = station(4000 + $urandom_range(0, 99));
    end

    // The idle time after a frame sets the load
    take_wire(p, previous, stream, previous_gap);
    if (traffic_stop) break;

    gap = wire_cycles(p, (length + WIRE_OVERHEAD) * (100 - traffic_load_percent) /
                      traffic_load_percent);
    rx_gap_cycles[stream] = gap;
    tags = {};
    if ($urandom_range(0, 1)) tags.push_back(ctag(pcp, 0));
    void'(send_kept(p, stream % 2, wire_frame(da, station(station_base + p), tags, length)));
    traffic_sent++;
    previous = stream;
    previous_gap = gap;
  end
endtask

// Random traffic on every port until the stop cycle or the stop flag
task automatic random_traffic(input longint cycles, input int station_base = 0);
  longint stop = cycle + cycles;
  traffic_stop = 0;
  traffic_sent = 0;
  fork
    begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        fork
          automatic int port = p;
          begin
            wts_length_mix mix = new(2);
            random_traffic_port(port, stop, mix, station_base);
          end
        join_none
      end
      wait fork;
    end
  join

  // Frames still queued in the MAC models leave without their idle time
  foreach (rx_gap_cycles[s]) rx_gap_cycles[s] = 0;
endtask

// Static multicast groups over random port sets
task automatic add_groups(input int count);
  for (int g = 0; g < count; g++) begin
    bit [47:0] group = 48'h01_00_5E_00_00_00 | 48'(g + 1);
    logic [11:0] ports;
    do ports = 12'($urandom) & port_set; while ($countones(ports) < 2);
    bench.mac_insert(1, group, ports, 1'b1);
    groups.push_back(group);
    note($sformatf("group %012x to ports %03x", group, ports));
  end
endtask

// Egress backpressure: random stalls on every port and long holds on some
bit holds_on;

task automatic random_holds(input int stall_percent, input int hold_cycles_max,
                            input int concurrent = 1);
  for (int p = 0; p < NUM_PORTS; p++) tx_stall_percent[p] = stall_percent;
  holds_on = 1;
  for (int k = 0; k < concurrent; k++) begin
    fork
      while (holds_on) begin
        int p = $urandom_range(0, NUM_PORTS - 1);
        int hold = $urandom_range(hold_cycles_max / 4, hold_cycles_max);
        tx_blocked[p] = 1;
        repeat (hold) begin
          @(negedge clk);
          if (!holds_on) break;
        end
        tx_blocked[p] = 0;
        repeat ($urandom_range(100, 2000)) @(negedge clk);
      end
    join_none
  end
  wait fork;
endtask

task automatic release_holds();
  holds_on = 0;
  for (int p = 0; p < NUM_PORTS; p++) begin
    tx_stall_percent[p] = 0;
    tx_blocked[p] = 0;
  end
endtask

// Wait until the receive side is idle, the buffer is empty and the egress is quiet
task automatic drain_to_empty(input int quiet_cycles = 500, input int limit = 400000);
  longint start = cycle;
  while (!rx_idle() && cycle - start < limit) @(negedge clk);
  tx_last_activity = cycle;
  while (cycle - start < limit) begin
    @(negedge clk);
    if (dut.bm_used_count == 0 && dut.bm_inflight_count == 0 &&
        cycle - tx_last_activity > quiet_cycles)
      break;
  end
  check(rx_idle(), "rx streams idle at the end of a drain");
  check(dut.bm_used_count == 0 && dut.bm_inflight_count == 0,
        $sformatf("buffer empty %0d cycles after the drain started", cycle - start));
  for (int s = 0; s < NUM_STREAMS; s++) check(!tx_open[s], $sformatf("tx stream %0d left with an open frame", s));
endtask

// One stream sending frames to one destination until the stop cycle or the stop flag
task automatic feed_stream(input int p, input bit pmac, input bit [47:0] da, input bit [47:0] sa,
                           input bit [31:0] tags[$], input int min_length, input int max_length,
                           input int gap, input longint stop, output int sent);
  int stream = 2 * p + int'(pmac);
  sent = 0;
  while (cycle < stop && !traffic_stop) begin
    while (rx_pending[stream].size() >= 2 && !traffic_stop) @(negedge clk);
    if (traffic_stop || cycle >= stop) break;
    rx_gap_cycles[stream] = gap;
    void'(send_kept(p, pmac, wire_frame(da, sa, tags, $urandom_range(min_length, max_length))));
    sent++;
  end
endtask

// Random destination among allowed ports, weighted by line rate so held queues drain together
function automatic int weighted_target(input int p, input bit [11:0] allowed);
  int q;
  do q = $urandom_range(0, NUM_PORTS - 1);
  while (q == p || !allowed[q] || $urandom_range(1, 10000) > port_mbps[q]);
  return q;
endfunction

// Bulk unicast from one stream to learned stations of the allowed ports
task automatic bulk_stream(input int p, input bit pmac, input bit [11:0] allowed,
                           input int min_length, input int max_length, input longint stop);
  while (cycle < stop && !traffic_stop) begin
    int sent;
    int target = weighted_target(p, allowed);
    longint burst_end = cycle + $urandom_range(2000, 6000);
    feed_stream(p, pmac, station(target), station(p), no_tags, min_length, max_length, 0,
                (burst_end < stop) ? burst_end : stop, sent);
  end
endtask

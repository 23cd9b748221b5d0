// Drop counter reads under full drop load

localparam int DROP_FLOOD_CYCLES = 24_000;
localparam int DROP_FLOOD_PHASE_CYCLES = 3_000;
localparam int DROP_FLOOD_CONGEST_PERCENT = 60;
localparam int DROP_FLOOD_READ_BOUND = 8;
localparam int DROP_FLOOD_HOT_SLOW = 0;
localparam int DROP_FLOOD_HOT_FAST = FAST_PORT_BASE;
localparam int DROP_FLOOD_SDU_HANDLE = 700;
localparam int DROP_FLOOD_METER_HANDLE = 720;
localparam int DROP_FLOOD_GATE_HANDLE = 740;
localparam int DROP_FLOOD_MAX_SDU = 40;
localparam int DROP_FLOOD_CELL_LIMIT = 40;
localparam int DROP_FLOOD_DESC_LIMIT = 6;
localparam int DROP_FLOOD_FOREIGN_VID = 77;
localparam bit [47:0] DROP_FLOOD_LINK_LOCAL = 48'h01_80_C2_00_00_0E;

typedef enum int {
  DROP_KIND_CONGEST,
  DROP_KIND_SDU,
  DROP_KIND_METER,
  DROP_KIND_GATE,
  DROP_KIND_VLAN,
  DROP_KIND_NO_DEST,
  DROP_KIND_LINK_LOCAL,
  DROP_KIND_FCS
} drop_kind_t;

localparam int DROP_KINDS = 8;

longint drop_flood_sent[MAX_PORTS][DROP_KINDS];
longint drop_flood_previous[bit [19:0]];

// Hot egress port of every ingress port. Ports 0 and 8 feed each other.
function automatic int drop_flood_hot(input int p);
  if (p == DROP_FLOOD_HOT_SLOW) return DROP_FLOOD_HOT_FAST;
  if (p == DROP_FLOOD_HOT_FAST) return DROP_FLOOD_HOT_SLOW;
  return (p < FAST_PORT_BASE) ? DROP_FLOOD_HOT_SLOW : DROP_FLOOD_HOT_FAST;
endfunction

// Port that no congested copy reaches, for frames dropped at their end
function automatic int drop_flood_quiet(input int p);
  int q = (p + 1) % NUM_PORTS;
  while (q == DROP_FLOOD_HOT_SLOW || q == DROP_FLOOD_HOT_FAST || q == p) q = (q + 1) % NUM_PORTS;
  return q;
endfunction

function automatic logic [19:0] drop_flood_filter_addr(input int handle, input logic [5:0] offset);
  return WTS_WIN_STAT_FILTER + 20'(handle * WTS_STAT_FILTER_STRIDE) + 20'(offset);
endfunction

// Small queue limits on the hot ports, filters that police and block on every port
task automatic drop_flood_install();
  for (int q = 0; q < NUM_PORTS; q++) begin
    if (q != DROP_FLOOD_HOT_SLOW && q != DROP_FLOOD_HOT_FAST) continue;
    for (int tc = 0; tc < 8; tc++) begin
      if (tc < 4)
        bench.reg_write(bench.class_reg(q, tc, WTS_REG_CLASS_CELL_LIMIT), DROP_FLOOD_CELL_LIMIT);
      else bench.reg_write(bench.class_reg(q, tc, WTS_REG_CLASS_DESC_LIMIT), DROP_FLOOD_DESC_LIMIT);
    end
  end
  for (int p = 0; p < NUM_PORTS; p++) begin
    bench.sid_write(1, 1, station(2100 + p), DROP_FLOOD_SDU_HANDLE + p);
    bench.filter_write(DROP_FLOOD_SDU_HANDLE + p, 1'b0, 1'b0, 8'hFF, DROP_FLOOD_MAX_SDU);
    bench.sid_write(1, 1, station(2200 + p), DROP_FLOOD_METER_HANDLE + p);
    bench.meter_write(p, 0, 0, 1'b1);
    bench.filter_write_full(DROP_FLOOD_METER_HANDLE + p, 1'b0, 1'b0, 8'hFF, 0, 1'b0, 0, 1'b1, p);
    bench.sid_write(1, 1, station(2300 + p), DROP_FLOOD_GATE_HANDLE + p);
    bench.stream_gate_state(p, 1'b0, 1'b0, 0);
    bench.filter_write_full(DROP_FLOOD_GATE_HANDLE + p, 1'b0, 1'b0, 8'hFF, 0, 1'b1, p, 1'b0, 0);
  end
endtask

// One 64-byte frame of a drop kind
function automatic wts_frame drop_flood_frame(input int p, input drop_kind_t kind);
  bit [31:0] tags[$];
  wts_frame frame;
  int hot = drop_flood_hot(p);
  int quiet = drop_flood_quiet(p);
  case (kind)
    DROP_KIND_CONGEST: begin
      tags.push_back(ctag($urandom_range(0, 7), 1));
      frame = wire_frame(station(hot), station(p), tags, 64);
    end
    DROP_KIND_SDU: frame = wire_frame(station(quiet), station(2100 + p), no_tags, 64);
    DROP_KIND_METER: frame = wire_frame(station(quiet), station(2200 + p), no_tags, 64);
    DROP_KIND_GATE: frame = wire_frame(station(quiet), station(2300 + p), no_tags, 64);
    DROP_KIND_VLAN: begin
      tags.push_back(ctag($urandom_range(0, 7), DROP_FLOOD_FOREIGN_VID));
      frame = wire_frame(station(quiet), station(p), tags, 64);
    end
    DROP_KIND_NO_DEST: frame = wire_frame(station(p), station(p), no_tags, 64);
    DROP_KIND_LINK_LOCAL: frame = wire_frame(DROP_FLOOD_LINK_LOCAL, station(p), no_tags, 64);
    default: begin
      frame = wire_frame(station(quiet), station(p), no_tags, 64);
      frame.bad_fcs = 1;
    end
  endcase
  return frame;
endfunction

// Keep one port's wire full. Even phases mix congested copies with dropped frames, odd
// phases carry dropped frames only.
task automatic drop_flood_port(input int p, input longint start, input longint stop);
  while (cycle < stop) begin
    drop_kind_t kind;
    bit drops_only;
    take_wire(p, -1, 2 * p);
    if (cycle >= stop) break;
    drops_only = ((cycle - start) / DROP_FLOOD_PHASE_CYCLES) % 2 == 1;
    if (!drops_only && $urandom_range(0, 99) < DROP_FLOOD_CONGEST_PERCENT)
      kind = DROP_KIND_CONGEST;
    else kind = drop_kind_t'($urandom_range(1, DROP_KINDS - 1));
    void'(send_kept(p, 1'b0, drop_flood_frame(p, kind)));
    drop_flood_sent[p][kind]++;
  end
endtask

// Read drop counters back to back, never backwards and never above the model
task automatic drop_flood_reader(input longint stop, output int reads);
  int reasons[7] = '{
      WTS_DROP_RX_ERROR,
      WTS_DROP_VLAN_INGRESS,
      WTS_DROP_LINK_LOCAL,
      WTS_DROP_NO_DEST,
      WTS_DROP_PSFP_GATE,
      WTS_DROP_PSFP_SDU,
      WTS_DROP_PSFP_METER
  };
  reads = 0;
  while (cycle < stop) begin
    logic [19:0] addr;
    longint value;
    longint upper;
    string what;
    int pick = $urandom_range(0, 99);
    int p = $urandom_range(0, NUM_PORTS - 1);

    // Queue drops of a hot port, frame drops of any port, or the drops of a filter
    if (pick < 45) begin
      int hot = (pick % 2 == 0) ? DROP_FLOOD_HOT_SLOW : DROP_FLOOD_HOT_FAST;
      int tc = $urandom_range(0, 7);
      addr = bench.port_stat(hot, WTS_STAT_QUEUE_DROP_BASE + 10'(8 * tc));
      what = $sformatf("port %0d QUEUE_DROP[%0d]", hot, tc);
      bench.stat_read(addr, value);
      upper = model.queue_offered[hot][tc];
    end else if (pick < 85) begin
      int r = reasons[$urandom_range(0, 6)];
      addr = bench.port_stat(p, WTS_STAT_DROP_BASE + 10'(8 * r));
      what = $sformatf("port %0d DROP[%0d]", p, r);
      bench.stat_read(addr, value);
      upper = model.drops[p][r];
    end else if (pick < 90) begin
      addr = drop_flood_filter_addr(DROP_FLOOD_SDU_HANDLE + p, WTS_STAT_FILTER_SDU_DROP);
      what = $sformatf("filter %0d SDU_DROP", DROP_FLOOD_SDU_HANDLE + p);
      bench.stat_read(addr, value);
      upper = model.filter_sdu_drop[DROP_FLOOD_SDU_HANDLE+p];
    end else if (pick < 95) begin
      addr = drop_flood_filter_addr(DROP_FLOOD_METER_HANDLE + p, WTS_STAT_FILTER_METER_DROP);
      what = $sformatf("filter %0d METER_DROP", DROP_FLOOD_METER_HANDLE + p);
      bench.stat_read(addr, value);
      upper = model.filter_meter_drop[DROP_FLOOD_METER_HANDLE+p];
    end else begin
      addr = drop_flood_filter_addr(DROP_FLOOD_GATE_HANDLE + p, WTS_STAT_FILTER_GATE_DROP);
      what = $sformatf("filter %0d GATE_DROP", DROP_FLOOD_GATE_HANDLE + p);
      bench.stat_read(addr, value);
      upper = model.filter_gate_drop[DROP_FLOOD_GATE_HANDLE+p];
    end
    reads += 2;

    if (!drop_flood_previous.exists(addr)) drop_flood_previous[addr] = 0;
    check(value >= drop_flood_previous[addr] && value <= upper, $sformatf(
          "%s read %0d after %0d, the model has at most %0d", what, value,
          drop_flood_previous[addr], upper));
    drop_flood_previous[addr] = value;
  end
endtask

// Sums of the frame drop, queue drop and transmit counters over every port
task automatic drop_flood_totals(output longint frame_drops, output longint queue_drops,
                                 output longint transmitted);
  longint value;
  frame_drops = 0;
  for (int r = 1; r < WTS_NUM_REASONS; r++) begin
    sum_port_stat(WTS_STAT_DROP_BASE + 10'(8 * r), value);
    frame_drops += value;
  end
  sum_queue_drops(queue_drops);
  sum_port_stat(WTS_STAT_TX_FRAMES, transmitted);
endtask

task automatic test_counter_flood_drop();
  longint start;
  longint stop;
  longint frames = 0;
  longint congested = 0;
  longint frame_drops[2];
  longint queue_drops[2];
  longint transmitted[2];
  longint lost_of[MAX_PORTS][8];
  int reads;

  bench.wait_init();
  learn_stations();
  foreach (bound_worst[k]) begin
    bound_worst[k] = 0;
    bound_count[k] = 0;
    bound_over[k] = 0;
  end
  foreach (drop_flood_sent[p, k]) drop_flood_sent[p][k] = 0;
  drop_flood_previous.delete();

  // Stop learning, so the policed sources stay out of the MAC table
  bench.set_global_ctrl(1'b0, 1'b0);
  drop_flood_install();

  // Copies to the hot ports may be refused, every other copy must leave
  board.lossy[2*DROP_FLOOD_HOT_SLOW] = 1;
  board.lossy[2*DROP_FLOOD_HOT_FAST] = 1;
  drop_flood_totals(frame_drops[0], queue_drops[0], transmitted[0]);

  // Flood every port and read the drop counters meanwhile
  start = cycle + 20;
  stop = start + DROP_FLOOD_CYCLES;
  note($sformatf("%0d cycles of 64-byte frames at line rate on every port in phases of %0d cycles, %0d %% of the even phases to ports %0d and %0d, drop counters read back to back (bound %0d cycles)",
                 DROP_FLOOD_CYCLES, DROP_FLOOD_PHASE_CYCLES, DROP_FLOOD_CONGEST_PERCENT,
                 DROP_FLOOD_HOT_SLOW, DROP_FLOOD_HOT_FAST, DROP_FLOOD_READ_BOUND));
  traffic_stop = 0;
  bound_watch = 1;
  fork
    begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        fork
          automatic int port = p;
          begin
            while (cycle < start) @(negedge clk);
            drop_flood_port(port, start, stop);
          end
        join_none
      end
      wait fork;
    end
    begin
      while (cycle < start) @(negedge clk);
      drop_flood_reader(stop, reads);
    end
  join
  bound_watch = 0;

  // Offered load and read bound
  for (int p = 0; p < NUM_PORTS; p++) begin
    string line = $sformatf("port %0d sent", p);
    for (int k = 0; k < DROP_KINDS; k++) begin
      drop_kind_t kind = drop_kind_t'(k);
      line = {line, $sformatf(" %s %0d", kind.name(), drop_flood_sent[p][k])};
      frames += drop_flood_sent[p][k];
    end
    congested += drop_flood_sent[p][DROP_KIND_CONGEST];
    note(line);
  end
  note($sformatf("%0d frames, %.3f per cycle, %0d to the hot ports; %0d counter reads, worst %0d cycles",
                 frames, real'(frames) / real'(DROP_FLOOD_CYCLES), congested, reads,
                 bound_worst[ACCESS_COUNTER]));
  check(bound_count[ACCESS_COUNTER] == reads && reads >= DROP_FLOOD_CYCLES / MGMT_BOUND_REGISTER,
        $sformatf("%0d counter reads timed of %0d in %0d cycles", bound_count[ACCESS_COUNTER],
                  reads, DROP_FLOOD_CYCLES));
  check(bound_worst[ACCESS_COUNTER] <= DROP_FLOOD_READ_BOUND, $sformatf(
        "worst counter read %0d cycles, bound %0d", bound_worst[ACCESS_COUNTER],
        DROP_FLOOD_READ_BOUND));

  // Copies that never left are refused copies of their queue
  bench.drain();
  board.settle();
  foreach (lost_of[p, tc]) lost_of[p][tc] = 0;
  foreach (board.lost_copies[i]) begin
    model.refuse(board.lost_copies[i]);
    lost_of[board.lost_copies[i].port][board.lost_copies[i].tc]++;
  end
  bench.expect_delivered("drop flood");
  for (int q = 0; q < NUM_PORTS; q++) begin
    string line = "";
    if (q != DROP_FLOOD_HOT_SLOW && q != DROP_FLOOD_HOT_FAST) continue;
    for (int tc = 0; tc < 8; tc++)
      line = {line, $sformatf(" %0d/%0d", lost_of[q][tc], model.queue_offered[q][tc])};
    note($sformatf("port %0d copies refused of offered by class:%s", q, line));
  end
  check(board.lost > 0, "no copy to a hot port was refused");

  // Every frame of the flood is transmitted, dropped or refused, and counted once
  drop_flood_totals(frame_drops[1], queue_drops[1], transmitted[1]);
  note($sformatf("flood counts: %0d frame drops, %0d queue drops, %0d transmitted, %0d offered",
                 frame_drops[1] - frame_drops[0], queue_drops[1] - queue_drops[0],
                 transmitted[1] - transmitted[0], frames));
  check(frame_drops[1] - frame_drops[0] + queue_drops[1] - queue_drops[0] + transmitted[1] -
            transmitted[0] == frames, $sformatf(
        "frame drops %0d, queue drops %0d and transmitted %0d do not add up to %0d frames",
        frame_drops[1] - frame_drops[0], queue_drops[1] - queue_drops[0],
        transmitted[1] - transmitted[0], frames));

  // Every counter against the model
  bench.check_counters();
  for (int p = 0; p < NUM_PORTS; p++) begin
    bench.expect_stat(drop_flood_filter_addr(DROP_FLOOD_SDU_HANDLE + p, WTS_STAT_FILTER_MATCHING),
                      model.filter_matching[DROP_FLOOD_SDU_HANDLE+p], $sformatf(
                      "filter %0d MATCHING", DROP_FLOOD_SDU_HANDLE + p));
    bench.expect_stat(drop_flood_filter_addr(DROP_FLOOD_SDU_HANDLE + p, WTS_STAT_FILTER_SDU_DROP),
                      model.filter_sdu_drop[DROP_FLOOD_SDU_HANDLE+p], $sformatf(
                      "filter %0d SDU_DROP", DROP_FLOOD_SDU_HANDLE + p));
    bench.expect_stat(drop_flood_filter_addr(DROP_FLOOD_METER_HANDLE + p,
                                             WTS_STAT_FILTER_METER_DROP),
                      model.filter_meter_drop[DROP_FLOOD_METER_HANDLE+p], $sformatf(
                      "filter %0d METER_DROP", DROP_FLOOD_METER_HANDLE + p));
    bench.expect_stat(drop_flood_filter_addr(DROP_FLOOD_GATE_HANDLE + p, WTS_STAT_FILTER_GATE_DROP),
                      model.filter_gate_drop[DROP_FLOOD_GATE_HANDLE+p], $sformatf(
                      "filter %0d GATE_DROP", DROP_FLOOD_GATE_HANDLE + p));
  end
  bench.check_buffer_empty();
endtask

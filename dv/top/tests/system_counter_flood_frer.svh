// Recovery counter reads under full recovery load

localparam int FRER_FLOOD_CYCLES = 24_000;
localparam int FRER_FLOOD_FUNCTIONS = 16;
localparam int FRER_FLOOD_GENERATORS = 2;
localparam int FRER_FLOOD_HANDLE_BASE = 100;
localparam int FRER_FLOOD_GEN_HANDLE_BASE = 600;
localparam int FRER_FLOOD_TIMEOUT_US = 10;
localparam int FRER_FLOOD_GEN_PERCENT = 10;
localparam int FRER_FLOOD_ROGUE_OFFSET = 20_000;

// A timed function pauses for more than twice its timeout, so the reset is never in doubt
localparam int FRER_FLOOD_PAUSE_CYCLES = 2 * FRER_FLOOD_TIMEOUT_US * 384 + 2_000;

// Frames wait up to two places in the MAC model, so a frame reaches recovery about this many
// cycles after it is offered. The timer margins of the model cover the spread.
localparam int FRER_FLOOD_ARRIVAL_CYCLES = 200;

localparam int FRER_FLOOD_KIND_FIRST = WTS_FRER_PASSED;
localparam int FRER_FLOOD_KIND_LAST = WTS_FRER_LATENT_RESET;

int frer_flood_next[256];
int frer_flood_recent[256][$];
int frer_flood_held[256][$];
longint frer_flood_paused[256];
bit frer_flood_timed[256];
longint frer_flood_sent[MAX_PORTS];
longint frer_flood_generated[MAX_PORTS];
longint frer_flood_previous[bit [19:0]];

function automatic int frer_flood_index(input int p, input int k);
  return p * FRER_FLOOD_FUNCTIONS + k;
endfunction

function automatic bit [47:0] frer_flood_source(input int index);
  return station(2000 + index);
endfunction

function automatic bit [47:0] frer_flood_gen_source(input int p, input int g);
  return station(3000 + FRER_FLOOD_GENERATORS * p + g);
endfunction

function automatic int frer_flood_gen_handle(input int p, input int g);
  return FRER_FLOOD_GEN_HANDLE_BASE + FRER_FLOOD_GENERATORS * p + g;
endfunction

function automatic logic [19:0] frer_flood_addr(input int index, input int kind);
  return WTS_WIN_STAT_FRER + 20'(index * WTS_STAT_FRER_STRIDE) + 20'(8 * kind);
endfunction

function automatic longint frer_flood_model(input int index, input int kind);
  case (kind)
    WTS_FRER_PASSED: return model.recovery_passed[index];
    WTS_FRER_DISCARDED: return model.recovery_discarded[index];
    WTS_FRER_OUT_OF_ORDER: return model.recovery_ooo[index];
    WTS_FRER_ROGUE: return model.recovery_rogue[index];
    WTS_FRER_LOST: return model.recovery_lost[index];
    WTS_FRER_TAGLESS: return model.recovery_tagless[index];
    WTS_FRER_RESET: return model.recovery_resets[index];
    WTS_FRER_LATENT_ERROR: return model.recovery_latent[index];
    default: return model.recovery_latent_resets[index];
  endcase
endfunction

function automatic string frer_flood_kind_name(input int kind);
  case (kind)
    WTS_FRER_PASSED: return "PASSED";
    WTS_FRER_DISCARDED: return "DISCARDED";
    WTS_FRER_OUT_OF_ORDER: return "OUT_OF_ORDER";
    WTS_FRER_ROGUE: return "ROGUE";
    WTS_FRER_LOST: return "LOST";
    WTS_FRER_TAGLESS: return "TAGLESS";
    WTS_FRER_RESET: return "RESET";
    WTS_FRER_LATENT_ERROR: return "LATENT_ERROR";
    default: return "LATENT_RESET";
  endcase
endfunction

// Recovery entry with its reset timer, mirrored in the model
task automatic frer_flood_recovery(input int index, input bit match, input bit take_no_seq,
                                   input int hist_len, input int timeout_us);
  logic [127:0] data = '0;
  data[0] = 1'b1;
  data[1] = match;
  data[2] = take_no_seq;
  data[7:4] = 4'd1;
  data[13:8] = 6'(hist_len);
  data[51:32] = 20'(timeout_us);
  bench.table_expect_ok(WTS_TBL_RECOVERY, WTS_TBL_OP_WRITE, index, data,
                        $sformatf("recovery %0d write", index));
  model.recoveries[index] = '{
      en: 1,
      match: match,
      take_no_seq: take_no_seq,
      hist_len: hist_len,
      take_any: 1,
      seq: 0,
      history: 0
  };
  model.recovery_timers(index, timeout_us, 0, 1, 0, 0, cycle, 0);
endtask

// Identification, mapping and recovery of every function, and the generators of every port
task automatic frer_flood_install();
  int lengths[5] = '{2, 3, 4, 6, 8};
  for (int p = 0; p < NUM_PORTS; p++) begin
    for (int k = 0; k < FRER_FLOOD_FUNCTIONS; k++) begin
      int index = frer_flood_index(p, k);
      int handle = FRER_FLOOD_HANDLE_BASE + index;
      bit match = k % 5 == 4;
      bit take_no_seq = k % 3 == 0;
      frer_flood_timed[index] = k % 4 == 1;
      bench.sid_write(1, 1, frer_flood_source(index), handle);
      bench.generator_recovery(handle, index);
      frer_flood_recovery(index, match, take_no_seq, lengths[k%5],
                          frer_flood_timed[index] ? FRER_FLOOD_TIMEOUT_US : 0);
      frer_flood_next[index] = $urandom_range(0, 65535);
      frer_flood_recent[index] = {};
      frer_flood_held[index] = {};
      frer_flood_paused[index] = 0;
    end
    for (int g = 0; g < FRER_FLOOD_GENERATORS; g++) begin
      int handle = frer_flood_gen_handle(p, g);
      bench.sid_write(1, 1, frer_flood_gen_source(p, g), handle);
      bench.generator_write(handle, 1, $urandom_range(0, 65535), '0, '0);
    end
  end
endtask

// 64-byte frame with an R-TAG, whose payload keeps the low half of its id
function automatic wts_frame frer_flood_rtag_frame(input bit [47:0] da, input bit [47:0] sa,
                                                   input int seq);
  bit [31:0] tags[$];
  wts_frame frame;
  tags.push_back({WTS_RTAG_ETYPE_DEFAULT, 16'h0000});
  frame = make_frame(da, sa, tags, 16'(seq), 64 - FCS_BYTES, bench.next_id);
  bench.next_id++;
  frame.data[18] = 8'h88;
  frame.data[19] = 8'hB5;
  return frame;
endfunction

function automatic wts_frame frer_flood_plain_frame(input bit [47:0] da, input bit [47:0] sa);
  wts_frame frame = make_frame(da, sa, no_tags, 16'h88B5, 64 - FCS_BYTES, bench.next_id);
  bench.next_id++;
  return frame;
endfunction

// Next number of a function: in order mostly, with duplicates, swaps, gaps, rogues and no tag
function automatic wts_frame frer_flood_frame(input int index, input bit [47:0] da);
  bit [47:0] sa = frer_flood_source(index);
  int pick = $urandom_range(0, 99);
  int seq;

  // Send a held number late
  if (frer_flood_held[index].size() != 0 && pick < 40) begin
    seq = frer_flood_held[index].pop_front();

  // Repeat a recent number
  end else if (pick < 52 && frer_flood_recent[index].size() != 0) begin
    seq = frer_flood_recent[index][$urandom_range(0, frer_flood_recent[index].size() - 1)];

  // Hold one number back and send the next
  end else if (pick < 60) begin
    frer_flood_held[index].push_back(frer_flood_next[index]);
    seq = (frer_flood_next[index] + 1) % 65536;
    frer_flood_next[index] = (frer_flood_next[index] + 2) % 65536;

  // Lose one to three numbers
  end else if (pick < 66) begin
    frer_flood_next[index] = (frer_flood_next[index] + $urandom_range(1, 3)) % 65536;
    seq = frer_flood_next[index];
    frer_flood_next[index] = (seq + 1) % 65536;

  // Send a number far from the stream
  end else if (pick < 70) begin
    seq = (frer_flood_next[index] + FRER_FLOOD_ROGUE_OFFSET) % 65536;

  // Send the frame without its R-TAG
  end else if (pick < 74) begin
    return frer_flood_plain_frame(da, sa);

  end else begin
    seq = frer_flood_next[index];
    frer_flood_next[index] = (seq + 1) % 65536;
  end

  frer_flood_recent[index].push_back(seq);
  if (frer_flood_recent[index].size() > 4) void'(frer_flood_recent[index].pop_front());
  return frer_flood_rtag_frame(da, sa, seq);
endfunction

// Keep one port's wire full with recovery frames of its own functions and generated frames
task automatic frer_flood_port(input int p, input int target, input longint stop);
  int turn = 0;
  while (cycle < stop) begin
    int index = -1;
    int g;
    wts_frame frame;

    take_wire(p, -1, 2 * p);
    if (cycle >= stop) break;

    // Pick the next function that is neither paused nor near its timer
    model.recovery_at = cycle + FRER_FLOOD_ARRIVAL_CYCLES;
    if ($urandom_range(0, 99) >= FRER_FLOOD_GEN_PERCENT) begin
      for (int step = 0; step < FRER_FLOOD_FUNCTIONS && index < 0; step++) begin
        int candidate = frer_flood_index(p, (turn + step) % FRER_FLOOD_FUNCTIONS);
        if (frer_flood_paused[candidate] > cycle) continue;
        if (model.timer_doubt(candidate, model.recovery_at)) continue;
        index = candidate;
        turn = (turn + step + 1) % FRER_FLOOD_FUNCTIONS;
      end
    end

    // Offer a recovery frame, or a frame for a generator
    if (index >= 0) begin
      frame = frer_flood_frame(index, station(target));
      void'(send_kept(p, 1'b0, frame));
      if (frer_flood_timed[index] && $urandom_range(0, 9) == 0)
        frer_flood_paused[index] = cycle + FRER_FLOOD_PAUSE_CYCLES;
    end else begin
      g = $urandom_range(0, FRER_FLOOD_GENERATORS - 1);
      void'(send_kept(p, 1'b0, frer_flood_plain_frame(station(target), frer_flood_gen_source(p, g)
                                                      )));
      frer_flood_generated[p]++;
    end
    frer_flood_sent[p]++;
  end
endtask

// Read recovery and generation counters back to back, never backwards and never above the model
task automatic frer_flood_reader(input longint stop, output int reads);
  reads = 0;
  while (cycle < stop) begin
    logic [19:0] addr;
    longint value;
    longint upper;
    string what;
    int p = $urandom_range(0, NUM_PORTS - 1);

    // Pick a recovery counter, or one generated-frame counter in eight
    if ($urandom_range(0, 7) != 0) begin
      int index = frer_flood_index(p, $urandom_range(0, FRER_FLOOD_FUNCTIONS - 1));
      int kind = $urandom_range(FRER_FLOOD_KIND_FIRST, WTS_FRER_RESET);
      addr = frer_flood_addr(index, kind);
      what = $sformatf("recovery %0d %s", index, frer_flood_kind_name(kind));
      bench.stat_read(addr, value);

      // An idle timed function can be reset by the scan before the model sees it
      upper = frer_flood_model(index, kind);
      if (kind == WTS_FRER_RESET && frer_flood_timed[index]) upper++;
    end else begin
      int handle = frer_flood_gen_handle(p, $urandom_range(0, FRER_FLOOD_GENERATORS - 1));
      addr = WTS_WIN_STAT_GEN + 20'(8 * handle);
      what = $sformatf("generator %0d GEN_FRAME", handle);
      bench.stat_read(addr, value);
      upper = model.generated[handle];
    end
    reads += 2;

    if (!frer_flood_previous.exists(addr)) frer_flood_previous[addr] = 0;
    check(value >= frer_flood_previous[addr] && value <= upper, $sformatf(
          "%s read %0d after %0d, the model has at most %0d", what, value,
          frer_flood_previous[addr], upper));
    frer_flood_previous[addr] = value;
  end
endtask

task automatic test_counter_flood_frer();
  int route[MAX_PORTS];
  longint start;
  longint stop;
  longint total_sent = 0;
  longint kind_total[WTS_STAT_FRER_KINDS];
  int reads;
  int functions = NUM_PORTS * FRER_FLOOD_FUNCTIONS;

  bench.wait_init();
  learn_stations();
  derange(0, FAST_PORT_BASE - 1, route);
  derange(FAST_PORT_BASE, NUM_PORTS - 1, route);
  foreach (bound_worst[k]) begin
    bound_worst[k] = 0;
    bound_count[k] = 0;
    bound_over[k] = 0;
  end
  foreach (frer_flood_sent[p]) begin
    frer_flood_sent[p] = 0;
    frer_flood_generated[p] = 0;
  end
  frer_flood_previous.delete();

  // Stop learning, so the sources of the identified streams stay out of the MAC table
  bench.set_global_ctrl(1'b0, 1'b0);

  // Install the functions and their streams
  note($sformatf("installing %0d recovery functions and %0d generators", functions,
                 NUM_PORTS * FRER_FLOOD_GENERATORS));
  frer_flood_install();
  note($sformatf("installed at cycle %0d", cycle));

  // Flood every port and read the recovery window meanwhile
  start = cycle + 20;
  stop = start + FRER_FLOOD_CYCLES;
  note($sformatf("%0d cycles of 64-byte frames at line rate on every port, %0d functions a port, recovery and generation counters read back to back (bound %0d cycles)",
                 FRER_FLOOD_CYCLES, FRER_FLOOD_FUNCTIONS, MGMT_BOUND_REGISTER / 2));
  traffic_stop = 0;
  bound_watch = 1;
  fork
    begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        fork
          automatic int port = p;
          begin
            while (cycle < start) @(negedge clk);
            frer_flood_port(port, route[port], stop);
          end
        join_none
      end
      wait fork;
    end
    begin
      while (cycle < start) @(negedge clk);
      frer_flood_reader(stop, reads);
    end
  join
  bound_watch = 0;

  // Read bound and load figures
  for (int p = 0; p < NUM_PORTS; p++) begin
    total_sent += frer_flood_sent[p];
    note($sformatf("port %0d: %0d frames, %0d of them for a generator", p, frer_flood_sent[p],
                   frer_flood_generated[p]));
  end
  note($sformatf("%0d frames, %.3f per cycle; %0d counter reads, worst %0d cycles", total_sent,
                 real'(total_sent) / real'(FRER_FLOOD_CYCLES), reads, bound_worst[ACCESS_COUNTER]));
  check(bound_count[ACCESS_COUNTER] == reads && reads >= FRER_FLOOD_CYCLES / MGMT_BOUND_REGISTER,
        $sformatf("%0d counter reads timed of %0d in %0d cycles", bound_count[ACCESS_COUNTER],
                  reads, FRER_FLOOD_CYCLES));

  // No other access runs during the flood, so every counter read has the unqueued bound
  check(bound_worst[ACCESS_COUNTER] <= MGMT_BOUND_REGISTER / 2, $sformatf(
        "worst counter read %0d cycles, bound %0d", bound_worst[ACCESS_COUNTER],
        MGMT_BOUND_REGISTER / 2));

  // Let idle timers expire, then count the scan resets in the model
  bench.drain();
  bench.expect_delivered("recovery flood");
  bench.wait_cycles(2 * FRER_FLOOD_TIMEOUT_US * 384 + 2_000);
  for (int index = 0; index < functions; index++)
    if (frer_flood_timed[index]) model.timer_settle(index, cycle);

  // Every kind must have moved
  foreach (kind_total[k]) kind_total[k] = 0;
  for (int index = 0; index < functions; index++)
    for (int kind = FRER_FLOOD_KIND_FIRST; kind <= FRER_FLOOD_KIND_LAST; kind++)
      kind_total[kind] += frer_flood_model(index, kind);
  for (int kind = FRER_FLOOD_KIND_FIRST; kind <= WTS_FRER_RESET; kind++) begin
    note($sformatf("model %s: %0d events", frer_flood_kind_name(kind), kind_total[kind]));
    check(kind_total[kind] > 0, $sformatf("the stimulus moved no %s counter",
                                          frer_flood_kind_name(kind)));
  end

  // Every recovery and generation counter against the model
  note("checking recovery and generation counters");
  for (int index = 0; index < functions; index++)
    for (int kind = FRER_FLOOD_KIND_FIRST; kind <= FRER_FLOOD_KIND_LAST; kind++)
      bench.expect_stat(frer_flood_addr(index, kind), frer_flood_model(index, kind), $sformatf(
                        "recovery %0d %s", index, frer_flood_kind_name(kind)));
  for (int p = 0; p < NUM_PORTS; p++) begin
    for (int g = 0; g < FRER_FLOOD_GENERATORS; g++) begin
      int handle = frer_flood_gen_handle(p, g);
      bench.expect_stat(WTS_WIN_STAT_GEN + 20'(8 * handle), model.generated[handle], $sformatf(
                        "generator %0d GEN_FRAME", handle));
    end
  end
  bench.check_counters();
  bench.check_buffer_empty();
endtask

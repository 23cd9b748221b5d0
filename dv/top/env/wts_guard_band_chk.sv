// Guard-band checker at the MAC interface

module wts_guard_band_chk #(
    parameter int NUM_PORTS = 12
) (
    input logic clk,
    input logic [NUM_PORTS-1:0] hold_req,
    input logic [NUM_PORTS*8-1:0] gate_state,
    input logic [WTS_TIME_W-1:0] ptp_time
);

  import wts_env_pkg::*;
  import wts_model_pkg::*;
  import wts_top_tests_pkg::*;

  // A preemptable frame can stay suspended for many thousand cycles behind express traffic at
  // 1 Gb/s, so the history reaches back about 1.3 ms
  localparam int HISTORY = 1 << 19;
  localparam longint NS_PER_SECOND = 1000000000;

  // Time and gates of the recent cycles
  longint history_cycle[HISTORY];
  longint history_ns[HISTORY];
  logic [NUM_PORTS*8-1:0] history_gates[HISTORY];

  int next_copy;
  int checked;
  int preemptable;
  int without_list;
  int across_step;
  int off_model;
  int violations;

  initial begin
    next_copy = 0;
    checked = 0;
    preemptable = 0;
    without_list = 0;
    across_step = 0;
    off_model = 0;
    violations = 0;
    for (int i = 0; i < HISTORY; i++) history_cycle[i] = -1;
    for (int p = 0; p < MAX_PORTS; p++) guard_epoch_cycle[p] = 0;
  end

  function automatic longint now_ns();
    return longint'(ptp_time[111:64]) * NS_PER_SECOND + longint'(ptp_time[63:32]);
  endfunction

  // Record the cycle
  always @(negedge clk) begin
    automatic int slot = int'(cycle % HISTORY);
    history_cycle[slot] = cycle;
    history_ns[slot] = now_ns();
    history_gates[slot] = gate_state;
    if (time_log.recording) hold_log[cycle] = MAX_PORTS'(hold_req);
  end

  // Gate of a class still open on gate_state in the first two recorded cycles at or after a
  // time, which a close one cycle late would not give
  function automatic bit open_at(input int p, input int tc, input longint from,
                                 input longint at_ns);
    for (longint c = from; history_cycle[int'(c % HISTORY)] == c; c++) begin
      int slot = int'(c % HISTORY);
      int next = int'((c + 1) % HISTORY);
      if (history_ns[slot] >= at_ns)
        return history_cycle[next] == c + 1 && history_gates[slot][8*p+tc] &&
            history_gates[next][8*p+tc];
    end
    return 0;
  endfunction

  // Judge a copy once the time has passed its end by 64 byte times, so that gate_state
  // covers its close
  function automatic bit settled(input wts_copy copy);
    int slot;
    longint frame_bytes;
    if (copy.seen == null || copy.seen.stream % 2 != 0) return 1;
    slot = int'(copy.seen.valid_cycle % HISTORY);
    if (history_cycle[slot] != copy.seen.valid_cycle) return 1;
    frame_bytes = longint'(copy.seen.data.size()) + FCS_BYTES + WIRE_OVERHEAD + 64;
    return now_ns() * longint'(port_mbps[copy.port]) >
        history_ns[slot] * longint'(port_mbps[copy.port]) + frame_bytes * 8000;
  endfunction

  // Express copy against the gate model of its port
  function automatic void check_copy(input wts_copy copy);
    wts_gate_model gates;
    longint first;
    longint start_ns;
    longint close_ns;
    longint frame_bytes;
    longint rate;
    int slot;
    int p = copy.port;

    if (copy.seen == null) return;
    first = copy.seen.valid_cycle;

    // A preemptable frame has its first word valid on an open gate
    if (copy.seen.stream % 2 != 0) begin
      slot = int'(first % HISTORY);
      if (history_cycle[slot] != first) begin
        check(0, $sformatf(
              "guard band: port %0d frame %0d, cycle %0d no longer recorded",
              p,
              copy.frame_id,
              first
              ));
      end else begin
        preemptable++;
        if (!history_gates[slot][8*p+copy.tc]) begin
          violations++;
          check(0, $sformatf(
                "guard band: port %0d preemptable frame %0d of class %0d valid in cycle %0d on its closed gate",
                p,
                copy.frame_id,
                copy.tc,
                first
                ));
        end
      end
      return;
    end

    gates = guard_tests.gate_models[p];
    if (gates == null) begin
      without_list++;
      return;
    end
    if (first < guard_epoch_cycle[p]) begin
      across_step++;
      return;
    end
    slot = int'(first % HISTORY);
    if (history_cycle[slot] != first) begin
      check(0, $sformatf(
            "guard band: port %0d frame %0d, cycle %0d no longer recorded", p, copy.frame_id, first
            ));
      return;
    end
    start_ns = history_ns[slot];

    // Ports without a running list in the model, or whose gates the model does not describe
    // (a list switched off by a register write), are not judged
    if (gates.running(start_ns) < 0) begin
      without_list++;
      return;
    end
    if (history_gates[slot][8*p+:8] != gates.state(start_ns)) begin
      off_model++;
      return;
    end

    // The frame with FCS, preamble and gap ends before the class closes, counted from the
    // first cycle its first word is valid
    frame_bytes = longint'(copy.seen.data.size()) + FCS_BYTES;
    if (frame_bytes < 64) frame_bytes = 64;
    frame_bytes += WIRE_OVERHEAD;
    rate = longint'(port_mbps[p]);
    checked++;
    if (!gates.state(start_ns) [copy.tc]) begin
      violations++;
      check(0, $sformatf(
            "guard band: port %0d frame %0d of class %0d started at %0d ns with its gate closed",
            p,
            copy.frame_id,
            copy.tc,
            start_ns
            ));
      return;
    end
    close_ns = gates.next_close(copy.tc, start_ns, (frame_bytes * 8000) / rate + 1);
    if (start_ns * rate + frame_bytes * 8000 > close_ns * rate) begin
      // A close that gate_state does not show belongs to a list that a register write switched
      // off after the start, which the model does not follow
      if (open_at(p, copy.tc, first, close_ns)) begin
        off_model++;
        return;
      end
      violations++;
      check(0, $sformatf(
            "guard band: port %0d frame %0d of class %0d, %0d wire bytes from %0d ns, gate closes at %0d ns",
            p,
            copy.frame_id,
            copy.tc,
            frame_bytes,
            start_ns,
            close_ns
            ));
    end
  endfunction

  // Judge the copies matched since the last cycle
  always @(negedge clk) begin
    if (guard_tests != null && guard_tests.board != null) begin
      if (guard_tests.board.matched.size() < next_copy) next_copy = 0;
      while (next_copy < guard_tests.board.matched.size() &&
             settled(guard_tests.board.matched[next_copy])) begin
        check_copy(guard_tests.board.matched[next_copy]);
        next_copy++;
      end
    end
  end

  final begin
    $display(
        "guard band: %0d express and %0d preemptable frames checked, %0d violations, %0d express frames without a list, %0d across a step, %0d with gates off the model",
        checked, preemptable, violations, without_list, across_step, off_model);
  end

endmodule

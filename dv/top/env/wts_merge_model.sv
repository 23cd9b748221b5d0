// Merge sublayer model for one transmit port

module wts_merge_model #(
    parameter int PORT = 0
) (
    input logic clk,
    input logic rst_n,
    input logic e_tvalid,
    output logic e_tready,
    input logic [63:0] e_tdata,
    input logic [7:0] e_tkeep,
    input logic e_tlast,
    input logic e_tuser,
    output logic e_sof,
    output logic [7:0] e_sof_offset,
    input logic p_tvalid,
    output logic p_tready,
    input logic [63:0] p_tdata,
    input logic [7:0] p_tkeep,
    input logic p_tlast,
    input logic p_tuser,
    output logic p_sof,
    output logic [7:0] p_sof_offset,
    input logic hold_req,
    output logic [1:0] verify_status
);

  import wts_env_pkg::*;

  localparam int EXPRESS = 0;
  localparam int PMAC = 1;
  localparam real BUCKET_DEPTH = 8.0;
  // FCS, preamble and gap of every frame, 24 bytes
  localparam real FRAME_OVERHEAD_WORDS = 3.0;
  localparam int MIN_FRAME_BYTES = 64;
  // Transmit contract: word w of a frame no earlier than (w - 8) word times after the first word.
  // The allowance counts in Mb/s times cycles, so every cycle adds the port rate and every word
  // costs the core rate, which keeps the earliest cycle exact.
  localparam longint CORE_MBPS = 24576;
  localparam int CONTRACT_WORDS = 8;
  localparam longint ALLOWANCE_FULL = CONTRACT_WORDS * CORE_MBPS;

  // Handshake of each stream as sampled at the clock edge
  logic valid[2];
  logic ready[2];
  logic [63:0] data[2];
  logic [7:0] keep[2];
  logic last[2];
  logic user[2];
  bit waiting[2];
  logic [63:0] held_data[2];
  logic [7:0] held_keep[2];
  logic held_last[2];
  logic held_user[2];
  wts_frame frame[2];
  wts_frame sof_frame[2];
  bit sof_due[2];
  longint valid_since[2];
  longint frame_mbps[2];

  real tokens;
  longint allowance;
  longint allowance_floor;
  real wire_free;
  wts_frame wire_due[$];
  longint now;
  int stall_left;
  int run;

  function automatic bit keep_ok(input logic [7:0] value, input logic is_last);
    if (value == 8'h00) return 0;
    if (((value + 8'h01) & value) != 8'h00) return 0;
    if (!is_last && value != 8'hFF) return 0;
    return 1;
  endfunction

  // Line of the express MAC in ns: a frame starts when the MAC accepts its first word or when the
  // express frame before it ends, whichever is later, and takes its bytes with FCS, preamble and
  // gap at the line rate. Frames are timed at the falling edge after their last word, when the
  // time log holds the cycle of their first word.
  function automatic void time_wire(input wts_frame ended);
    int bytes = ((ended.data.size() + FCS_BYTES < MIN_FRAME_BYTES) ? MIN_FRAME_BYTES :
                 ended.data.size() + FCS_BYTES) + WIRE_OVERHEAD;
    real start;
    ended.wire_end = -1.0;
    if (!time_log.time_at.exists(ended.first_cycle)) return;
    start = real'(time_log.nanoseconds(ended.first_cycle));
    if (wire_free > start) start = wire_free;
    ended.wire_end = start + real'(bytes) * 8000.0 / real'(port_mbps[PORT]);
    wire_free = ended.wire_end;
  endfunction

  // The strobe belongs to the frame whose first word was taken last
  function automatic void note_strobe(input wts_frame started, input logic [7:0] offset);
    if (started == null) return;
    started.tx_sof_cycle  = now;
    started.tx_sof_offset = int'(offset);
  endfunction

  task automatic sample_stream(input int s);
    int stream = 2 * PORT + s;
    string name = $sformatf("tx port %0d %s", PORT, s == EXPRESS ? "express" : "pmac");

    // Words offered and not taken must stay valid and unchanged
    if (waiting[s]) begin
      check(
          valid[s] && data[s] == held_data[s] && keep[s] == held_keep[s] &&
                last[s] == held_last[s] && user[s] == held_user[s],
          $sformatf("%s: word withdrawn or changed before it was accepted", name));
    end

    // A frame never pauses
    if (tx_open[stream] && !valid[s]) begin
      check(0, $sformatf("%s: valid gap inside frame", name));
    end

    if (valid[s] && !keep_ok(keep[s], last[s])) begin
      check(0, $sformatf("%s: bad tkeep %02x (last %0d)", name, keep[s], last[s]));
    end

    if (valid[s] && !tx_open[stream] && !waiting[s]) valid_since[s] = now;
    waiting[s]   = valid[s] && !ready[s];
    held_data[s] = data[s];
    held_keep[s] = keep[s];
    held_last[s] = last[s];
    held_user[s] = user[s];

    // Collect accepted words
    if (valid[s] && ready[s]) begin
      tx_last_activity = now;
      if (!tx_open[stream]) begin
        frame[s] = new();
        frame[s].stream = stream;
        frame[s].first_cycle = now;
        frame[s].valid_cycle = valid_since[s];
        tx_open[stream] = 1;
        frame_mbps[s] = longint'(port_mbps[PORT]);
        sof_due[s] = 1;
        sof_frame[s] = frame[s];
      end
      for (int i = 0; i < 8; i++) if (keep[s][i]) frame[s].data.push_back(data[s][8*i+:8]);

      // Check the word against its earliest cycle in the transmit contract, at the highest rate
      // the port had during the frame
      if (longint'(port_mbps[PORT]) > frame_mbps[s]) frame_mbps[s] = longint'(port_mbps[PORT]);
      if ((now - frame[s].first_cycle) * frame_mbps[s] <
          longint'(frame[s].accept_cycles.size() - CONTRACT_WORDS) * CORE_MBPS)
        check(0, $sformatf(
              "%s: word %0d taken %0d cycles after the first word, earlier than the contract allows",
              name,
              frame[s].accept_cycles.size(),
              now - frame[s].first_cycle
              ));
      frame[s].accept_cycles.push_back(now);
      if (last[s]) begin
        if (user[s])
          note($sformatf(
               "%s: frame of %0d bytes ends with the error marker", name, frame[s].data.size()));
        frame[s].err = user[s];
        frame[s].last_cycle = now;
        if (s == EXPRESS) wire_due.push_back(frame[s]);
        tx_collected[stream].push_back(frame[s]);
        tx_open[stream] = 0;
        frame[s] = null;
      end
    end
  endtask

  initial begin
    e_tready = 1'b0;
    p_tready = 1'b0;
    e_sof = 1'b0;
    p_sof = 1'b0;
    e_sof_offset = '0;
    p_sof_offset = '0;
    verify_status = '0;
    tokens = 0.0;
    allowance = ALLOWANCE_FULL;
    if ($test$plusargs("tx_contract_from_one")) tx_contract_from_one = 1;
    allowance_floor = tx_contract_from_one ? CORE_MBPS : 0;
    wire_free = 0.0;
    stall_left = 0;
    run = 0;
    tx_longest_run[PORT] = 0;
    tx_holds_in_frame[PORT] = 0;
    now = 0;
    for (int s = 0; s < 2; s++) begin
      waiting[s] = 0;
      frame[s] = null;
      sof_frame[s] = null;
      sof_due[s] = 0;
      tx_open[2*PORT+s] = 0;
    end
    tx_hold_cycles[PORT] = 0;
    tx_preemptions[PORT] = 0;

    forever begin
      @(posedge clk);
      valid[EXPRESS] = e_tvalid;
      ready[EXPRESS] = e_tready;
      data[EXPRESS] = e_tdata;
      keep[EXPRESS] = e_tkeep;
      last[EXPRESS] = e_tlast;
      user[EXPRESS] = e_tuser;
      valid[PMAC] = p_tvalid;
      ready[PMAC] = p_tready;
      data[PMAC] = p_tdata;
      keep[PMAC] = p_tkeep;
      last[PMAC] = p_tlast;
      user[PMAC] = p_tuser;

      if (!rst_n) begin
        // The MAC discards open frames on a core reset
        for (int s = 0; s < 2; s++) begin
          check(!valid[s], $sformatf("tx port %0d stream %0d: valid during core reset", PORT, s));
          if (tx_open[2*PORT+s])
            note($sformatf("tx port %0d stream %0d: open frame discarded by reset", PORT, s));
          tx_open[2*PORT+s] = 0;
          frame[s] = null;
          waiting[s] = 0;
        end
      end else begin
        if (tx_open[2*PORT+PMAC] && valid[EXPRESS] && ready[EXPRESS] && !tx_open[2*PORT+EXPRESS])
          tx_preemptions[PORT]++;
        sample_stream(EXPRESS);
        sample_stream(PMAC);
        // Charge the bytes on the wire, so a short last word costs only its bytes
        for (int s = 0; s < 2; s++)
        if (valid[s] && ready[s]) begin
          tokens -= real'($countones(keep[s])) / 8.0;
          if (last[s]) tokens -= FRAME_OVERHEAD_WORDS;
          allowance -= CORE_MBPS;
        end

        // Runs of words accepted back to back
        if ((valid[EXPRESS] && ready[EXPRESS]) || (valid[PMAC] && ready[PMAC])) begin
          run++;
          if (run > tx_longest_run[PORT]) tx_longest_run[PORT] = run;
        end else begin
          run = 0;
        end
      end
      if (hold_req) tx_hold_cycles[PORT]++;

      // Drive the next cycle
      @(negedge clk);
      while (wire_due.size() != 0) time_wire(wire_due.pop_front());
      now = cycle;
      verify_status = tx_verify_status[PORT];
      tokens += (real'(port_mbps[PORT]) / 1000.0) / CORE_GBPS;
      if (tokens > BUCKET_DEPTH) tokens = BUCKET_DEPTH;

      // Fill the contract allowance, at most 8 words ahead
      allowance += longint'(port_mbps[PORT]);
      if (allowance > ALLOWANCE_FULL) allowance = ALLOWANCE_FULL;

      // Start-of-frame strobes in the cycle after the first word
      e_sof = sof_due[EXPRESS];
      p_sof = sof_due[PMAC];
      e_sof_offset = sof_due[EXPRESS] ? 8'($urandom_range(0, 255)) : 8'h00;
      p_sof_offset = sof_due[PMAC] ? 8'($urandom_range(0, 255)) : 8'h00;
      if (sof_due[EXPRESS]) note_strobe(sof_frame[EXPRESS], e_sof_offset);
      if (sof_due[PMAC]) note_strobe(sof_frame[PMAC], p_sof_offset);
      sof_due[EXPRESS] = 0;
      sof_due[PMAC] = 0;

      // Random stalls of both streams. A burst MAC holds long enough to save a full allowance.
      if (stall_left > 0) begin
        stall_left--;
      end else if (tx_contract_bursts[PORT]) begin
        if ($urandom_range(0, 99) < tx_burst_hold_percent[PORT]) begin
          stall_left = $urandom_range(1, 2 * int'(BUCKET_DEPTH * CORE_GBPS * 1000.0 /
                                                  real'(port_mbps[PORT])));
          if (tx_open[2*PORT] || tx_open[2*PORT+1]) tx_holds_in_frame[PORT]++;
        end
      end else if (tx_stall_percent[PORT] > 0 && $urandom_range(
              0, 99
          ) < tx_stall_percent[PORT]) begin
        stall_left = $urandom_range(0, 12);
      end

      // A burst MAC takes a word while its allowance is not negative, so a full allowance gives
      // the first 9 words back to back and word w exactly at its earliest cycle after that. With
      // the first word as word 1 it keeps one word in hand, which gives 8 words back to back.
      if (!rst_n || tx_blocked[PORT] || stall_left > 0 ||
          (tx_contract_bursts[PORT] ? allowance < allowance_floor : tokens < 1.0)) begin
        e_tready = 1'b0;
        p_tready = 1'b0;
      end else if (tx_preempt_active[PORT]) begin
        // Express goes first and preempts a pMAC frame, hold keeps pMAC off the wire
        e_tready = 1'b1;
        p_tready = !e_tvalid && !tx_open[2*PORT+EXPRESS] && !hold_req;
      end else begin
        // Without preemption the frame on the wire finishes first
        e_tready = !tx_open[2*PORT+PMAC];
        p_tready = !tx_open[2*PORT+EXPRESS] && !(e_tvalid && !tx_open[2*PORT+PMAC]);
      end
    end
  end

endmodule

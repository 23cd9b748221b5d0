// System test scoreboard and figures

package wts_system_pkg;

  import wts_env_pkg::*;
  import wts_model_pkg::*;

  // Scoreboard that also tolerates counted losses and cut frames
  class wts_system_board extends wts_scoreboard;
    // Streams on which a missing copy counts as lost instead of failing
    bit lossy[MAX_STREAMS];
    // Streams on which an error-marked prefix may stand for a whole copy
    bit cut_ok[MAX_STREAMS];
    // Ingress streams whose frames may be lost anywhere
    bit lossy_ingress[MAX_STREAMS];
    bit keep_matched;

    int delivered;
    int lost;
    int cut;
    int reordered;
    int last_id[MAX_STREAMS][int];
    wts_copy lost_copies[$];

    // Ingress frames by id, for the latency figure
    wts_frame sent[int];
    int copies_left[int];
    // Latency figures apart for the express and the preemptable egress stream
    longint latency_max[2];
    longint latency_sum[2];
    int latency_count[2];
    int latency_max_id[2];

    // Egress figures per port
    longint port_frames[MAX_PORTS];
    longint port_cut[MAX_PORTS];
    int delivered_from_to[MAX_STREAMS][MAX_PORTS];
    longint port_wire_bytes[MAX_PORTS];
    longint port_first[MAX_PORTS];
    longint port_last[MAX_PORTS];
    // Egress bytes of frames that started inside the measurement window
    longint window_start;
    longint window_stop;
    longint port_window_bytes[MAX_PORTS];
    // The same frames as the merge model charges them, whole words and three words a frame
    longint port_window_charged[MAX_PORTS];
    // Line time of the express frames inside the window, in cycles. A frame starts on the line
    // when the MAC takes its first word or when the frame before ends, and the part of it that
    // lies outside the window is left out.
    real port_line_free[MAX_PORTS];
    real port_window_line[MAX_PORTS];

    function new();
      super.new();
      keep_matched = 0;
      leniency_off();

      // The system tests judge every frame here
      collect_unmatched = 0;
      clear_figures();
    endfunction

    function void clear_figures();
      delivered = 0;
      lost = 0;
      cut = 0;
      reordered = 0;
      foreach (latency_max[k]) begin
        latency_max[k] = 0;
        latency_sum[k] = 0;
        latency_count[k] = 0;
        latency_max_id[k] = -1;
      end
      lost_copies = {};
      foreach (last_id[s]) last_id[s].delete();
      for (int p = 0; p < MAX_PORTS; p++) begin
        port_frames[p] = 0;
        port_cut[p] = 0;
        for (int s = 0; s < MAX_STREAMS; s++) delivered_from_to[s][p] = 0;
        port_wire_bytes[p] = 0;
        port_first[p] = -1;
        port_last[p] = -1;
        port_window_bytes[p] = 0;
        port_window_charged[p] = 0;
        port_line_free[p] = 0.0;
        port_window_line[p] = 0.0;
      end
      window_start = -1;
      window_stop = -1;
    endfunction

    function void leniency_off();
      foreach (lossy[s]) begin
        lossy[s] = 0;
        cut_ok[s] = 0;
        lossy_ingress[s] = 0;
      end
    endfunction

    function bit may_lose(input wts_copy copy);
      return lossy[copy.stream] || cut_ok[copy.stream] || lossy_ingress[copy.ingress_stream];
    endfunction

    function void lose(input wts_copy copy);
      lost++;
      lost_copies.push_back(copy);
      retire(copy, null);
    endfunction

    // Forget every expected copy, as after a core reset
    function int flush_expected();
      int count = pending();
      foreach (expected[s]) expected[s] = {};
      sent.delete();
      copies_left.delete();
      return count;
    endfunction

    function void remember(input wts_frame frame, input wts_verdict verdict);
      if (verdict.copies.size() == 0) return;
      sent[frame.id] = frame;
      copies_left[frame.id] = verdict.copies.size();
    endfunction

    // Error-marked frame made of whole words of a copy and the one-byte end word
    static function bit is_cut_of(input byte unsigned whole[$], input byte unsigned part[$]);
      int kept = part.size() - 1;
      if (part.size() < 2 || kept % 8 != 0 || kept >= whole.size()) return 0;
      if (part[kept] != 8'h00) return 0;
      for (int i = 0; i < kept; i++) if (part[i] != whole[i]) return 0;
      return 1;
    endfunction

    function void retire(input wts_copy copy, input wts_frame frame);
      int id = copy.frame_id;
      if (!copies_left.exists(id)) return;
      if (frame != null && sent[id].last_cycle > 0) begin
        longint latency = frame.first_cycle - sent[id].last_cycle;
        int kind = frame.stream % 2;
        if (latency > latency_max[kind]) begin
          latency_max[kind] = latency;
          latency_max_id[kind] = id;
        end
        latency_sum[kind] += latency;
        latency_count[kind]++;
      end
      copies_left[id]--;
      if (copies_left[id] == 0) begin
        copies_left.delete(id);
        sent.delete(id);
      end
    endfunction

    function void observe(input wts_frame frame);
      int s = frame.stream;
      int port = s / 2;
      int found = -1;
      bit was_cut = 0;
      int key;
      wts_copy copy;

      foreach (expected[s][i]) begin
        if (expected[s][i].err == frame.err && same(expected[s][i].data, frame.data)) begin
          found = i;
          break;
        end
      end
      if (found < 0 && frame.err && cut_ok[s]) begin
        foreach (expected[s][i]) begin
          if (is_cut_of(expected[s][i].data, frame.data)) begin
            found = i;
            was_cut = 1;
            break;
          end
        end
      end
      if (found < 0) begin
        unexpected++;
        check(0, $sformatf("tx stream %0d: unexpected frame, %0d bytes, err %0d: %s", s,
                           frame.data.size(), frame.err, frame.hex(96)));
        if (expected[s].size() != 0)
          note($sformatf("  oldest expected on stream %0d: frame %0d, %0d bytes: %s", s,
                         expected[s][0].frame_id, expected[s][0].data.size(),
                         hex_of(expected[s][0].data)));
        return;
      end
      copy = expected[s][found];
      key = 16 * copy.ingress_stream + copy.tc;

      // Earlier copies of the same ingress stream and class were lost or overtaken
      for (int i = found - 1; i >= 0; i--) begin
        if (16 * expected[s][i].ingress_stream + expected[s][i].tc != key) continue;
        if (may_lose(expected[s][i])) begin
          lose(expected[s][i]);
          expected[s].delete(i);
          found--;
        end else begin
          reordered++;
          check(0, $sformatf("tx stream %0d: frame %0d from stream %0d left before frame %0d", s,
                             copy.frame_id, copy.ingress_stream, expected[s][i].frame_id));
          break;
        end
      end
      if (last_id[s].exists(key) && last_id[s][key] > copy.frame_id) begin
        reordered++;
        check(0, $sformatf("tx stream %0d: frame %0d from stream %0d after frame %0d", s,
                           copy.frame_id, copy.ingress_stream, last_id[s][key]));
      end
      last_id[s][key] = copy.frame_id;
      check(1, "");

      // Figures
      if (was_cut) begin
        cut++;
        port_cut[port]++;
      end else begin
        delivered++;
        delivered_from_to[copy.ingress_stream][port]++;
      end
      port_frames[port]++;
      begin
        int bytes = ((frame.data.size() + FCS_BYTES < 64) ? 64 : frame.data.size() + FCS_BYTES) +
            WIRE_OVERHEAD;
        port_wire_bytes[port] += bytes;
        if (frame.first_cycle >= window_start && frame.first_cycle < window_stop) begin
          port_window_bytes[port] += bytes;
          port_window_charged[port] += 8 * ((frame.data.size() + 7) / 8 + 3);
        end
        if (s % 2 == 0) add_line_time(port, frame.first_cycle, bytes);
      end
      if (port_first[port] < 0) port_first[port] = frame.first_cycle;
      port_last[port] = frame.last_cycle;
      retire(copy, frame);
      copy.seen = frame;
      if (keep_matched) matched.push_back(copy);
      expected[s].delete(found);
    endfunction

    // Add the part of a frame's line time that lies inside the window
    function void add_line_time(input int port, input longint first_cycle, input int bytes);
      real start = real'(first_cycle);
      real stop;
      if (port_line_free[port] > start) start = port_line_free[port];
      stop = start + real'(bytes) * 8.0 * CORE_GBPS / 64.0 / (real'(port_mbps[port]) / 1000.0);
      port_line_free[port] = stop;
      if (window_start < 0) return;
      if (start < real'(window_start)) start = real'(window_start);
      if (stop > real'(window_stop)) stop = real'(window_stop);
      if (stop > start) port_window_line[port] += stop - start;
    endfunction

    // Copies still expected that may be lost are lost, the others stay for the report
    function void settle();
      foreach (expected[s]) begin
        for (int i = expected[s].size() - 1; i >= 0; i--) begin
          if (!may_lose(expected[s][i])) continue;
          lose(expected[s][i]);
          expected[s].delete(i);
        end
      end
    endfunction

    // Lost copies by egress port and by ingress port
    function int lost_to(input int port);
      int count = 0;
      foreach (lost_copies[i]) if (lost_copies[i].port == port) count++;
      return count;
    endfunction

    function int lost_frames_from(input int port);
      int ids[int];
      foreach (lost_copies[i]) if (lost_copies[i].ingress_stream / 2 == port) ids[lost_copies[i].frame_id] = 1;
      return ids.num();
    endfunction
  endclass

  // Time log that never records, because no system test checks times
  class wts_system_time_log extends wts_time_log;
    function new();
      super.new();
      recording = 0;
    endfunction
  endclass

  // Counts kept by the clocked monitors of the testbench
  class wts_system_tally;
    longint cell_checks;
    longint cell_errors;
    int free_low;
    int used_high;
    longint frame_drops[32];
    longint copy_drops[32];
    longint copy_drop_port[MAX_PORTS];
    longint core_release;
    longint port_release[MAX_PORTS];
    bit port_in_reset[MAX_PORTS];
    bit watch_request;
    bit watch_read;
    longint request_cycle;

    function new();
      core_release = -1;
      foreach (port_in_reset[p]) port_in_reset[p] = 0;
      clear();
    endfunction

    function void clear();
      cell_checks = 0;
      cell_errors = 0;
      free_low = 1 << 30;
      used_high = 0;
      clear_drops();
      foreach (port_release[p]) port_release[p] = -1;
      watch_request = 0;
      watch_read = 0;
      request_cycle = -1;
    endfunction

    function void clear_drops();
      foreach (frame_drops[r]) begin
        frame_drops[r] = 0;
        copy_drops[r] = 0;
      end
      foreach (copy_drop_port[p]) copy_drop_port[p] = 0;
    endfunction

    function void cells(input int free_cells, input int used, input int inflight, input int total);
      cell_checks++;
      if (free_cells + used + inflight != total) begin
        cell_errors++;
        if (cell_errors <= 5)
          note($sformatf("cells: free %0d + used %0d + in flight %0d != %0d", free_cells, used,
                         inflight, total));
      end
      if (free_cells < free_low) free_low = free_cells;
      if (used > used_high) used_high = used;
    endfunction

    function void drop(input int reason, input bit copy, input int port);
      if (copy) begin
        copy_drops[reason]++;
        if (port < MAX_PORTS) copy_drop_port[port]++;
      end else begin
        frame_drops[reason]++;
      end
    endfunction

    function longint frame_drop_total();
      longint total = 0;
      foreach (frame_drops[r]) total += frame_drops[r];
      return total;
    endfunction

    function longint copy_drop_total();
      longint total = 0;
      foreach (copy_drops[r]) total += copy_drops[r];
      return total;
    endfunction
  endclass

  localparam int BYTES_MIN = 64;
  localparam int BYTES_MAX = 1518;

  // Fixed mix of lengths with bursts of minimum frames
  class wts_length_mix;
    int burst_left;
    int bursts;
    int burst_percent;
    // Set by a test whose frames all have one length on the wire
    static int fixed_length = 0;

    function new(input int percent = 4);
      burst_left = 0;
      bursts = 0;
      burst_percent = percent;
    endfunction

    function int next();
      int pick;
      if (fixed_length != 0) return fixed_length;
      if (burst_left > 0) begin
        burst_left--;
        return BYTES_MIN;
      end
      if ($urandom_range(0, 99) < burst_percent) begin
        burst_left = $urandom_range(15, 47);
        bursts++;
        return BYTES_MIN;
      end
      pick = $urandom_range(0, 99);
      if (pick < 35) return $urandom_range(BYTES_MIN, 127);
      if (pick < 60) return $urandom_range(128, 511);
      if (pick < 75) return $urandom_range(512, 1023);
      return $urandom_range(1024, BYTES_MAX);
    endfunction
  endclass

  // Line-rate figures in percent, over a window of cycles
  function automatic real rate_percent(input longint bytes_on_wire, input longint cycles,
                                       input int mbps);
    if (cycles <= 0 || mbps <= 0) return 0.0;
    return 100.0 * (real'(bytes_on_wire) * 8.0 / (real'(cycles) / 384.0)) / real'(mbps);
  endfunction

endpackage

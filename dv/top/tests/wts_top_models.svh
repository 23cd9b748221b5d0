// Gate control list model

  typedef struct {
    bit [7:0] gates;
    longint interval;
  } gate_entry_t;

  // One list running from its change time, times in whole nanoseconds
  class wts_gate_list;
    gate_entry_t entries[$];
    longint cycle_time;
    longint extension;
    longint start;
    longint setup;

    function longint step(input int i);
      return (entries[i].interval < TAS_MIN_INTERVAL) ? TAS_MIN_INTERVAL : entries[i].interval;
    endfunction

    function longint cycle_start(input longint t);
      return start + ((t - start) / cycle_time) * cycle_time;
    endfunction

    // Entries set the gates while they start before the cycle end
    function bit [7:0] state_at(input longint t);
      longint offset = t - cycle_start(t);
      longint at = 0;
      bit [7:0] gates = entries[0].gates;
      foreach (entries[i]) begin
        if (at > offset || at >= cycle_time) break;
        gates = entries[i].gates;
        at += step(i);
      end
      return gates;
    endfunction

    // First entry or cycle start after t
    function longint next_event(input longint t);
      longint base = cycle_start(t);
      longint at = 0;
      foreach (entries[i]) begin
        if (at >= cycle_time) break;
        if (base + at > t) return base + at;
        at += step(i);
      end
      return base + cycle_time;
    endfunction
  endclass

  class wts_gate_model;
    bit [7:0] admin_states = 8'hFF;
    wts_gate_list lists[$];

    // Change time of a request at R, past base times moved on by whole cycles
    static function longint change_time(input longint request, input longint base,
                                        input longint cycle_time);
      longint earliest = request + TAS_SETUP_NS;
      if (base >= earliest) return base;
      return earliest + ((cycle_time - (earliest - base) % cycle_time) % cycle_time);
    endfunction

    function int running(input longint t);
      int k = -1;
      foreach (lists[i]) if (lists[i].start <= t) k = i;
      return k;
    endfunction

    // Cycle starts of the old list from max(CCT - X, A) up to CCT are skipped
    function longint skipped_start(input int k);
      longint change;
      longint lower;
      longint first;
      if (k < 0 || k + 1 >= lists.size()) return -1;
      change = lists[k+1].start;
      lower = change - lists[k+1].extension;
      if (lower < lists[k+1].setup) lower = lists[k+1].setup;
      if (lower < lists[k].start) lower = lists[k].start;
      first = lists[k].cycle_start(lower);
      if (first < lower) first += lists[k].cycle_time;
      if (first == lists[k].start || first >= change) return -1;
      return first;
    endfunction

    function bit [7:0] state(input longint t);
      int k = running(t);
      longint skipped;
      if (k < 0) return admin_states;
      skipped = skipped_start(k);
      if (skipped >= 0 && t >= skipped) return lists[k].state_at(skipped - 1);
      return lists[k].state_at(t);
    endfunction

    function longint next_event(input longint t);
      int k = running(t);
      longint at;
      if (k < 0) return (lists.size() != 0) ? lists[0].start : t + 1000000;
      at = lists[k].next_event(t);
      if (k + 1 < lists.size() && lists[k+1].start < at) at = lists[k+1].start;
      return at;
    endfunction

    // Time at which the gate of a class next closes, at most a horizon ahead
    function longint next_close(input int tc, input longint t, input longint horizon);
      longint at = t;
      while (at < t + horizon) begin
        bit [7:0] gates;
        at = next_event(at);
        gates = state(at);
        if (!gates[tc]) return at;
      end
      return t + horizon;
    endfunction
  endclass

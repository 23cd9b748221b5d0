// Gate sequencer testbench

module tb_wts_gcl;

  parameter int NUM_PORTS = 4;

  `include "wts_defs.vh"
  `include "wts_regs.vh"
  `include "wts_tas.vh"

  localparam int NUM_STREAMS = 2 * NUM_PORTS;
  localparam int NUM_QUEUES = NUM_PORTS * WTS_NUM_TC;
  localparam longint NS = 1000000000;
  localparam longint SETUP = 2000;
  localparam longint MIN_STEP = 64;
  localparam int LEAD = WTS_PTP_LEAD;
  // Bytes that the egress edits can add, which an express send must also fit
  localparam int EDIT_MAX = 10;
  // Register write to gate_state when no list runs
  localparam int ADMIN_LATENCY = 6;
  localparam longint NOMINAL = 64'h2_9AAA_AAAB;

  typedef struct {
    bit [7:0] gates;
    bit [1:0] op;
    longint   interval;
  } entry_t;

  typedef struct {
    int len;
    longint cycle;
    longint ext;
    longint base;
    entry_t list[256];
  } sched_t;

  // Clock, reset and counters
  logic clk;
  logic rst_n;
  int   cycle;
  int   passed;
  int   failed;
  int   seed;

  always #1 clk = !clk;

  // Time base model: lead counter and its delayed copy
  longint lead_ns;
  longint lead_frac;
  longint addend;
  longint time_hist_ns[LEAD+1];
  longint time_hist_frac[LEAD+1];
  bit step_hist[LEAD+1];
  bit step_pending;
  longint step_amount;

  // Unit ports
  logic csr_reg_valid;
  logic csr_reg_write;
  logic [WTS_AXI_ADDR_W-1:0] csr_reg_addr;
  logic [WTS_AXI_DATA_W-1:0] csr_reg_wdata;
  logic csr_tbl_valid;
  logic [WTS_TBL_ID_W-1:0] csr_tbl_id;
  logic [WTS_TBL_OP_W-1:0] csr_tbl_op;
  logic [WTS_TBL_INDEX_W-1:0] csr_tbl_index;
  logic [WTS_TBL_DATA_W-1:0] csr_tbl_wdata;
  logic [WTS_TIME_W-1:0] ptp_time;
  logic [WTS_TIME_W-1:0] ptp_lead_time;
  logic ptp_step;
  logic ptp_lead_step;
  wire tas_reg_ack;
  wire [WTS_AXI_DATA_W-1:0] tas_reg_rdata;
  wire tas_reg_err;
  wire tas_tbl_ack;
  wire [WTS_TBL_DATA_W-1:0] tas_tbl_rdata;
  wire [WTS_TBL_STATUS_W-1:0] tas_tbl_status;
  wire [NUM_STREAMS-1:0] tas_deq_req;
  wire [NUM_STREAMS*WTS_TC_W-1:0] tas_deq_tc;
  wire [NUM_STREAMS-1:0] tas_deq_drop;
  wire [NUM_QUEUES-1:0] tas_gate_state;
  wire [NUM_PORTS-1:0] tas_gate_hold;
  wire [NUM_PORTS-1:0] tas_pf_valid;
  wire [NUM_PORTS*WTS_TC_W-1:0] tas_pf_tc;
  wire [NUM_PORTS-1:0] tas_pf_release;
  wire tas_init_done;
  wire tas_irq_change;
  wire tas_irq_error;
  wire [NUM_STREAMS-1:0] tas_start_ok;
  wire [NUM_PORTS-1:0] tas_start_drop;
  logic [NUM_PORTS-1:0] frame_drop;
  wire tas_overrun_valid;
  wire [WTS_PORT_W-1:0] tas_overrun_port;
  wire [WTS_TC_W-1:0] tas_overrun_class;

  // Queue heads, port settings and the preemption control behind tas
  logic [NUM_QUEUES-1:0] head_valid;
  logic [NUM_QUEUES*WTS_LEN_W-1:0] head_len;
  logic [NUM_QUEUES-1:0] head_ct;
  logic [NUM_QUEUES*WTS_LEN_W-1:0] class_max_sdu;
  logic [NUM_PORTS*WTS_SPEED_W-1:0] port_speed;
  logic [NUM_PORTS*16-1:0] hold_advance;
  logic [NUM_PORTS*16-1:0] release_advance;
  logic [NUM_STREAMS-1:0] stream_busy;
  logic [NUM_STREAMS-1:0] ctx_low;
  logic [NUM_STREAMS-1:0] frame_start;
  logic [NUM_PORTS-1:0] mac_accept;
  logic [NUM_PORTS-1:0] mac_last;
  logic [NUM_PORTS*WTS_WORD_KEEP_W-1:0] mac_keep;
  wire [NUM_STREAMS-1:0] deq_grant = tas_deq_req;
  wire [NUM_QUEUES-1:0] pre_tc_pmac;
  wire [NUM_PORTS-1:0] pre_active;
  wire [NUM_PORTS-1:0] mac_hold_req;

  // Grant every request at once, and drop the read context for one cycle
  always @(posedge clk) begin
    if (!rst_n) ctx_low <= '0;
    else ctx_low <= deq_grant & ~tas_deq_drop;
  end

  wts_tas #(
      .NUM_PORTS(NUM_PORTS)
  ) u_tas (
      .clk(clk),
      .rst_n(rst_n),
      .csr_reg_valid(csr_reg_valid),
      .csr_reg_write(csr_reg_write),
      .csr_reg_addr(csr_reg_addr),
      .csr_reg_wdata(csr_reg_wdata),
      .csr_reg_sel(1'b1),
      .csr_tbl_valid(csr_tbl_valid),
      .csr_tbl_id(csr_tbl_id),
      .csr_tbl_op(csr_tbl_op),
      .csr_tbl_index(csr_tbl_index),
      .csr_tbl_wdata(csr_tbl_wdata),
      .ptp_time(ptp_time),
      .ptp_lead_time(ptp_lead_time),
      .ptp_step(ptp_step),
      .ptp_lead_step(ptp_lead_step),
      .qm_head_valid(head_valid),
      .qm_head_len(head_len),
      .qm_head_ct(head_ct),
      .qm_deq_grant(deq_grant),
      .bm_rd_ctx_free(~ctx_low),
      .tx_stream_busy(stream_busy),
      .tx_frame_start(frame_start),
      .tx_frame_drop(frame_drop),
      .mac_e_accept(mac_accept),
      .mac_e_last(mac_last),
      .mac_e_keep(mac_keep),
      .pre_tc_pmac('0),
      .csr_class_max_sdu(class_max_sdu),
      .csr_class_idle_slope('0),
      .csr_port_speed(port_speed),
      .csr_port_hold_advance(hold_advance),
      .csr_port_release_advance(release_advance),
      .csr_port_tx_en('1),
      .csr_port_rst('0),
      .tas_reg_ack(tas_reg_ack),
      .tas_reg_rdata(tas_reg_rdata),
      .tas_reg_err(tas_reg_err),
      .tas_tbl_ack(tas_tbl_ack),
      .tas_tbl_rdata(tas_tbl_rdata),
      .tas_tbl_status(tas_tbl_status),
      .tas_deq_req(tas_deq_req),
      .tas_deq_tc(tas_deq_tc),
      .tas_deq_drop(tas_deq_drop),
      .tas_gate_state(tas_gate_state),
      .tas_gate_hold(tas_gate_hold),
      .tas_pf_valid(tas_pf_valid),
      .tas_pf_tc(tas_pf_tc),
      .tas_pf_release(tas_pf_release),
      .tas_start_ok(tas_start_ok),
      .tas_start_drop(tas_start_drop),
      .tas_overrun_valid(tas_overrun_valid),
      .tas_overrun_port(tas_overrun_port),
      .tas_overrun_class(tas_overrun_class),
      .tas_init_done(tas_init_done),
      .tas_irq_change(tas_irq_change),
      .tas_irq_error(tas_irq_error)
  );

  wts_pre #(
      .NUM_PORTS(NUM_PORTS)
  ) u_pre (
      .clk(clk),
      .rst_n(rst_n),
      .csr_port_preempt_en('1),
      .csr_port_preempt_class('0),
      .mac_verify_status('0),
      .tas_gate_hold(tas_gate_hold),
      .tx_stream_busy(stream_busy),
      .csr_port_rst('0),
      .pre_tc_pmac(pre_tc_pmac),
      .pre_active(pre_active),
      .mac_hold_req(mac_hold_req)
  );

  // Guard band result and express bytes not yet taken of every express selector
  logic [NUM_QUEUES-1:0] probe_fits;
  int probe_pending[NUM_PORTS];
  logic [NUM_PORTS-1:0] probe_start_blocked;
  for (genvar gp = 0; gp < NUM_PORTS; gp++) begin : g_probe
    assign probe_fits[gp*WTS_NUM_TC+:WTS_NUM_TC] = u_tas.g_port[gp].u_sel.sel_fits;
    assign probe_pending[gp] = int'(u_tas.g_port[gp].u_start.reserve_q) - EDIT_MAX;
    assign probe_start_blocked[gp] = u_tas.tas_start_full[2*gp] || u_tas.tas_start_waiting[gp];
  end

  // Transmit model: a granted frame starts as soon as the start control allows
  // it, and an express frame is taken by the MAC two cycles later
  int start_due[NUM_STREAMS];
  bit heads_frozen;
  // Wire bytes of each express frame of port 0 that its MAC has not ended
  int sent_bytes[$];
  int end_in[NUM_PORTS];
  bit mac_stall[NUM_PORTS];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < NUM_STREAMS; s++) start_due[s] = 0;
    end else begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        if (tas_deq_req[s] && !tas_deq_drop[s]) start_due[s]++;
      end
      if (tas_deq_req[0] && !tas_deq_drop[0]) begin
        sent_bytes.push_back(wire_bytes_of(guard_len(int'(tas_deq_tc[0+:3])) + EDIT_MAX));
      end
      if (mac_last[0] && sent_bytes.size() != 0) void'(sent_bytes.pop_front());
    end
  end

  // Bytes held by the express MAC of port 0 after the rule of the start
  // control, in 1/16 bytes. A word adds its bytes and the first word of a
  // frame 24 more for the FCS, preamble and gap. The word counts from the
  // second cycle after it, and R / 8 bytes drain for every ns that the
  // distributed time advanced three cycles earlier.
  longint held_model;
  longint held_time[6];
  int held_add[3];
  int held_words;

  always @(posedge clk) begin
    if (!rst_n) begin
      held_model = 0;
      held_words = 0;
      foreach (held_add[i]) held_add[i] = 0;
    end else begin
      automatic longint rate16 = (port_speed[1:0] == 0) ? 2 : (port_speed[1:0] == 1) ? 5 :
          (port_speed[1:0] == 2) ? 10 : 20;
      automatic longint step;
      for (int i = 5; i > 0; i--) held_time[i] = held_time[i-1];
      held_time[0] = time_hist_ns[LEAD];
      for (int i = 2; i > 0; i--) held_add[i] = held_add[i-1];
      held_add[0] = mac_accept[0] ? held_word_bytes(held_words, mac_keep[7:0]) : 0;
      if (mac_accept[0]) held_words = mac_last[0] ? 0 : held_words + 1;
      step = held_time[4] - held_time[5];
      if (step > 15) step = 15;
      if (step < 0) step = 0;
      held_model = (held_model > step * rate16) ? held_model - step * rate16 : 0;
      held_model += 16 * held_add[2];
      if (held_model > 65535) held_model = 65535;
    end
  end

  // Line bytes of an accepted word after the held count's rule
  function automatic int held_word_bytes(int words_before, logic [7:0] keep);
    return $countones(keep) + ((words_before == 0) ? 24 : 0);
  endfunction

  always @(negedge clk) begin
    frame_start = '0;
    frame_drop  = '0;
    mac_accept  = '0;
    mac_last    = '0;
    mac_keep    = '1;
    if (rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (end_in[p] != 0) begin
          end_in[p]--;
          if (end_in[p] == 0) begin
            mac_accept[p] = 1'b1;
            mac_last[p]   = 1'b1;
          end
        end
        if (start_due[2*p] != 0 && tas_start_drop[p] && end_in[p] == 0 && !mac_accept[p]) begin
          frame_drop[p] = 1'b1;
          start_due[2*p]--;
          if (p == 0 && sent_bytes.size() != 0) void'(sent_bytes.pop_front());
        end else if (start_due[2*p] != 0 && tas_start_ok[2*p] && end_in[p] == 0 &&
                     !mac_accept[p] && !mac_stall[p]) begin
          frame_start[2*p] = 1'b1;
          start_due[2*p]--;
          end_in[p] = 2;
        end
        if (start_due[2*p+1] != 0 && tas_start_ok[2*p+1]) begin
          frame_start[2*p+1] = 1'b1;
          start_due[2*p+1]--;
        end
      end
    end
  end

  // Sequencer model, one per port, in the distributed time

  sched_t admin[NUM_PORTS];
  sched_t oper[NUM_PORTS];
  sched_t pend[NUM_PORTS];
  bit admin_enable[NUM_PORTS];
  bit [7:0] admin_gates[NUM_PORTS];
  bit oper_valid[NUM_PORTS];
  bit pend_active[NUM_PORTS];
  bit pend_swap[NUM_PORTS];
  longint pend_change[NUM_PORTS];
  longint pend_skip[NUM_PORTS];
  bit hold[NUM_PORTS];
  bit [7:0] gate[NUM_PORTS];
  bit [7:0] gate_prev[NUM_PORTS];
  longint cycle_start[NUM_PORTS];
  longint cycle_end[NUM_PORTS];
  int next_index[NUM_PORTS];
  bit [7:0] oper_open[NUM_PORTS];
  longint next_time[NUM_PORTS];
  int idle_at[NUM_PORTS];
  int model_irq_change;
  int model_errors[NUM_PORTS];

  // Events the model applied in this cycle, with their operation
  longint applied_time[NUM_PORTS][$];
  bit [1:0] applied_op[NUM_PORTS][$];

  // Guard band and hold model state
  localparam longint START_PS = 100000;
  localparam longint BYTE_PS[4] = '{8000, 3200, 1600, 800};
  localparam longint ROOM_MAX = 4095;
  bit guard_checking;
  bit hold_checking;
  bit heads_random;
  bit long_checking;
  int long_fit_checks[NUM_PORTS];
  int long_fit_misses[NUM_PORTS];
  int long_hold_edges;
  int long_hold_late;
  int long_blocked_cycles;
  int long_window_cycles;
  bit long_hold_prev;
  int settle_at[NUM_PORTS];
  int best_prev[NUM_PORTS];
  int pending_prev[NUM_PORTS];
  bit fits_prev[NUM_QUEUES];
  int len_prev[NUM_QUEUES];
  bit hold_known[NUM_PORTS];
  bit hold_model[NUM_PORTS];
  longint fired[NUM_PORTS][$];
  logic [NUM_STREAMS-1:0] req_prev;
  int count_fit_checks;
  int count_boundaries[4][2];
  int count_requests;
  int count_hold_changes;
  int count_hold_checks;

  // Statistics for the summary
  int count_events;
  int count_changes;
  int count_steps;
  int count_truncated;
  int count_extended;
  int count_gate_checks;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) $display("FAIL cycle %0d: %s", cycle, what);
    end
  endfunction

  function automatic longint step_of(longint interval);
    return (interval < MIN_STEP) ? MIN_STEP : interval;
  endfunction

  // First boundary of base + k * cycle at or after request plus setup
  function automatic longint change_time_of(longint request, longint base, longint cycle_time);
    automatic longint earliest = request + SETUP;
    automatic longint distance;
    if (base >= earliest) return base;
    distance = (earliest - base) % cycle_time;
    return (distance == 0) ? earliest : earliest + cycle_time - distance;
  endfunction

  function automatic longint max_of(longint a, longint b);
    return (a > b) ? a : b;
  endfunction

  // Classes open in every running entry of a list
  function automatic bit [7:0] open_always(sched_t sc);
    automatic bit [7:0] mask = 8'hFF;
    automatic longint offset = 0;
    for (int i = 0; i < sc.len && offset < sc.cycle; i++) begin
      mask &= sc.list[i].gates;
      offset += step_of(sc.list[i].interval);
    end
    return mask;
  endfunction

  // Start a list at a boundary
  task automatic start_list(int p, longint at);
    applied_time[p].push_back(at);
    applied_op[p].push_back(oper[p].list[0].op);
    oper_open[p] = open_always(oper[p]);
    cycle_start[p] = at;
    cycle_end[p] = at + oper[p].cycle;
    gate[p] = oper[p].list[0].gates;
    next_index[p] = 1;
    next_time[p] = at + step_of(oper[p].list[0].interval);
  endtask

  // Apply every event due at time now
  task automatic advance(int p, longint now);
    forever begin
      automatic bit entry_left;
      automatic bit change_first;
      automatic longint regular;
      if (!oper_valid[p] || hold[p]) begin
        if (pend_active[p] && pend_change[p] <= now) begin
          if (pend_swap[p]) begin
            oper[p] = pend[p];
            window_dirty[p] = 1;
            model_irq_change++;
          end
          oper_valid[p] = 1;
          pend_active[p] = 0;
          hold[p] = 0;
          start_list(p, pend_change[p]);
          count_changes++;
          continue;
        end
        return;
      end
      entry_left = next_index[p] < oper[p].len && next_time[p] < cycle_end[p];
      regular = entry_left ? next_time[p] : cycle_end[p];
      change_first = pend_active[p] &&
          (entry_left ? next_time[p] >= pend_change[p] : cycle_end[p] >= pend_skip[p]);
      if (change_first) begin
        if (pend_change[p] > now) return;
        if (pend_change[p] < cycle_end[p] && entry_left) count_truncated++;
        if (!entry_left && pend_change[p] > cycle_end[p]) count_extended++;
        if (pend_swap[p]) begin
          oper[p] = pend[p];
          window_dirty[p] = 1;
          model_irq_change++;
        end
        pend_active[p] = 0;
        start_list(p, pend_change[p]);
        count_changes++;
        continue;
      end
      if (regular > now) return;
      count_events++;
      if (entry_left) begin
        applied_time[p].push_back(next_time[p]);
        applied_op[p].push_back(oper[p].list[next_index[p]].op);
        gate[p] = oper[p].list[next_index[p]].gates;
        next_time[p] += step_of(oper[p].list[next_index[p]].interval);
        next_index[p]++;
      end else begin
        start_list(p, cycle_end[p]);
      end
    end
  endtask

  // Window limits of the operational lists, worked out again after a switch
  // or a speed change
  bit window_dirty[NUM_PORTS];
  int window_speed[NUM_PORTS];
  int window_cache[NUM_PORTS][WTS_NUM_TC];

  // Window limit of a class of the operational list, 0 for none
  function automatic int window_limit_of(int p, int tc);
    automatic longint t = 0;
    automatic longint starts[$];
    automatic longint best = 0;
    automatic longint open_run = 0;
    automatic longint first = 0;
    automatic bit lead = 1;
    automatic bit any_open = 0;
    automatic bit all_open = 1;
    automatic longint bytes;
    automatic longint sdu;
    for (int i = 0; i < oper[p].len && t < oper[p].cycle; i++) begin
      starts.push_back(t);
      t += step_of(oper[p].list[i].interval);
    end
    foreach (starts[i]) begin
      automatic longint span = (i + 1 < starts.size()) ? starts[i+1] - starts[i] :
          oper[p].cycle - starts[i];
      if (oper[p].list[i].gates[tc]) begin
        open_run += span;
        any_open = 1;
      end else begin
        all_open = 0;
        if (lead) first = open_run;
        lead = 0;
        if (open_run > best) best = open_run;
        open_run = 0;
      end
    end
    if (all_open || !any_open) return 0;
    if (open_run + first > best) best = open_run + first;
    bytes = (best > 103) ? ((best - 103) * 1000) / BYTE_PS[port_speed[p*2+:2]] : 0;
    if (bytes > 4095) bytes = 4095;
    sdu = bytes - 34;
    if (sdu < 1) sdu = 1;
    if (sdu > 2047) sdu = 2047;
    return int'(sdu);
  endfunction

  function automatic int guard_len(int q);
    automatic int sdu = int'(class_max_sdu[q*WTS_LEN_W+:WTS_LEN_W]);
    if (!head_ct[q]) return int'(head_len[q*WTS_LEN_W+:WTS_LEN_W]);
    return (sdu != 0) ? sdu : 1996;
  endfunction

  // Frame ends before the true next close of its class
  function automatic bit fits_model(int p, int tc, longint now, int len);
    automatic longint close = next_close(p, tc);
    automatic longint wire_len = ((len + 4 < 64) ? 64 : len + 4) + 20;
    if (close < 0 || oper_open[p][tc]) return 1;
    return now * 1000 + START_PS + wire_len * BYTE_PS[port_speed[p*2+:2]] <= close * 1000;
  endfunction

  // Frame behind the waiting bytes fits the room to the true next close in
  // whole wire bytes, saturated at 4,095, which a class that never closes gets
  function automatic bit fits_queued_model(int p, int tc, longint now, int len);
    automatic longint close = next_close(p, tc);
    automatic longint wire_len = ((len + 4 < 64) ? 64 : len + 4) + 20;
    automatic longint room;
    if (close < 0 || oper_open[p][tc]) return wire_len <= ROOM_MAX;
    room = (close * 1000 - now * 1000 - START_PS) / BYTE_PS[port_speed[p*2+:2]];
    if (close * 1000 < now * 1000 + START_PS) return 0;
    if (room > ROOM_MAX) room = ROOM_MAX;
    return wire_len <= room;
  endfunction

  function automatic int wire_bytes_of(int len);
    return ((len + 4 < 64) ? 64 : len + 4) + 20;
  endfunction

  function automatic bit is_fired(int p, longint t);
    foreach (fired[p][i]) if (fired[p][i] == t) return 1;
    return 0;
  endfunction

  function automatic longint advance_of(int p, bit [1:0] op);
    return (op == WTS_TAS_OP_SET_HOLD) ? longint'(hold_advance[p*16+:16]) :
        longint'(release_advance[p*16+:16]);
  endfunction

  // True next close of a class under the running list, -1 when it never closes
  function automatic longint next_close(int p, int tc);
    automatic int idx = next_index[p];
    automatic longint nt = next_time[p];
    automatic longint ce = cycle_end[p];
    for (int n = 0; n < 2 * oper[p].len + 2; n++) begin
      if (idx < oper[p].len && nt < ce) begin
        if (!oper[p].list[idx].gates[tc]) return nt;
        nt += step_of(oper[p].list[idx].interval);
        idx++;
      end else begin
        if (!oper[p].list[0].gates[tc]) return ce;
        idx = 1;
        nt = ce + step_of(oper[p].list[0].interval);
        ce += oper[p].cycle;
      end
    end
    return -1;
  endfunction

  // Long lists: the watched class of a port fits against its true next close
  task automatic long_fit(int p, int tc, longint now);
    automatic int q = p * WTS_NUM_TC + tc;
    automatic longint close = next_close(p, tc);
    automatic longint wire_len = ((guard_len(q) + 4 < 64) ? 64 : guard_len(q) + 4) + 20;
    automatic bit fit = (close < 0) ||
        (now * 1000 + START_PS + wire_len * BYTE_PS[port_speed[p*2+:2]] <= close * 1000);
    if (!gate[p][tc]) return;
    long_fit_checks[p]++;
    if (probe_fits[q] != fit) begin
      long_fit_misses[p]++;
      if (long_fit_misses[p] <= 3)
        $display("gcl: port %0d class %0d fits %0b, true next close %0d gives %0b (time %0d)", p,
                 tc, probe_fits[q], close, fit, now);
    end
  endtask

  // Long lists: hold and release edges of port 2 at the entry time minus the advance
  task automatic long_hold(longint now);
    automatic longint start = cycle_start[2];
    automatic longint due;
    if (mac_hold_req[2] == long_hold_prev) return;
    due = mac_hold_req[2] ? start + LONG_HOLD_ENTRY * LONG_INTERVAL - longint'(hold_advance[32+:16]) :
        start + LONG_RELEASE_ENTRY * LONG_INTERVAL - longint'(release_advance[32+:16]);
    long_hold_edges++;
    if (!(now >= due && now < due + 4)) begin
      long_hold_late++;
      if (long_hold_late <= 3)
        $display("gcl: port 2 hold request %0b at %0d, due at %0d", mac_hold_req[2], now, due);
    end
  endtask

  // Upcoming holds and releases whose request time has come, in request time order
  // and, for equal request times, in entry order
  task automatic due_actions(int p, longint now);
    automatic longint due_time[$];
    automatic longint due_entry[$];
    automatic bit due_level[$];
    automatic longint reach = now + max_of(longint'(hold_advance[p*16+:16]),
                                           longint'(release_advance[p*16+:16]));
    automatic int idx = next_index[p];
    automatic longint nt = next_time[p];
    automatic longint ce = cycle_end[p];
    for (int n = 0; n < 4 * oper[p].len + 4; n++) begin
      automatic longint et;
      automatic bit [1:0] eop;
      if (idx < oper[p].len && nt < ce) begin
        et = nt;
        eop = oper[p].list[idx].op;
        nt += step_of(oper[p].list[idx].interval);
        idx++;
      end else begin
        et = ce;
        eop = oper[p].list[0].op;
        idx = 1;
        nt = ce + step_of(oper[p].list[0].interval);
        ce += oper[p].cycle;
      end
      if (et > reach) break;
      if (eop inside {WTS_TAS_OP_SET_HOLD, WTS_TAS_OP_SET_RELEASE} && !is_fired(p, et) &&
          et - advance_of(p, eop) <= now) begin
        automatic int at = due_time.size();
        while (at > 0 && due_time[at-1] > et - advance_of(p, eop)) at--;
        due_time.insert(at, et - advance_of(p, eop));
        due_entry.insert(at, et);
        due_level.insert(at, eop == WTS_TAS_OP_SET_HOLD);
      end
    end
    foreach (due_time[i]) begin
      fired[p].push_back(due_entry[i]);
      hold_model[p] = due_level[i];
      hold_known[p] = 1;
    end
  endtask

  // Guard band and hold request of one port against the model
  task automatic guard_and_hold(int p, longint now);
    automatic bit steady = admin_enable[p] && oper_valid[p] && !pend_active[p] && !hold[p];
    automatic int best = -1;
    if (long_checking && p == 0) begin
      // Class 3 never closes, so it fits whenever the closes are known
      if (u_tas.g_gcl[0].u_gcl.close_valid) long_window_cycles++;
      else long_window_cycles = 0;
      if (long_window_cycles > 8 && gate[0][3] && admin_enable[0] && !hold[0]) begin
        if (!probe_fits[3]) long_blocked_cycles++;
      end
    end
    if (!steady) begin
      if (p == 2) long_hold_prev = mac_hold_req[2];
      settle_at[p] = cycle + 200;
      hold_known[p] = 0;
      applied_time[p].delete();
      applied_op[p].delete();
      best_prev[p] = -2;
      return;
    end
    if (long_checking && cycle >= settle_at[p]) begin
      if (p == 0) long_fit(0, 3, now);
      if (p == 1) long_fit(1, 5, now);
      if (p == 2) long_hold(now);
      if (p == 3 && NUM_PORTS > 3) long_fit(3, 0, now);
    end
    if (p == 2) long_hold_prev = mac_hold_req[2];

    // Hold and release: popped events act now, upcoming ones at their advance
    foreach (applied_time[p][i]) begin
      if (applied_op[p][i] inside {WTS_TAS_OP_SET_HOLD, WTS_TAS_OP_SET_RELEASE} &&
          !is_fired(p, applied_time[p][i])) begin
        fired[p].push_back(applied_time[p][i]);
        hold_model[p] = (applied_op[p][i] == WTS_TAS_OP_SET_HOLD);
        hold_known[p] = 1;
      end
    end
    applied_time[p].delete();
    applied_op[p].delete();
    due_actions(p, now);
    while (fired[p].size() > 64) void'(fired[p].pop_front());
    if (hold_checking && hold_known[p] && cycle >= settle_at[p]) begin
      check(mac_hold_req[p] == hold_model[p], $sformatf(
            "port %0d hold request %0b, model %0b (time %0d)", p, mac_hold_req[p], hold_model[p],
            now));
      count_hold_checks++;
    end

    // Express fit per class with an open gate, and the class to request
    for (int tc = 0; tc < WTS_NUM_TC; tc++) begin
      automatic int q = p * WTS_NUM_TC + tc;
      automatic int len = guard_len(q);
      automatic bit fit = fits_model(p, tc, now, len);
      automatic int sdu = int'(class_max_sdu[q*WTS_LEN_W+:WTS_LEN_W]);
      automatic int window;
      automatic bit oversize;
      if (window_dirty[p] || window_speed[p] != int'(port_speed[p*2+:2])) begin
        for (int k = 0; k < WTS_NUM_TC; k++) window_cache[p][k] = window_limit_of(p, k);
        window_dirty[p] = 0;
        window_speed[p] = int'(port_speed[p*2+:2]);
      end
      window = window_cache[p][tc];
      oversize = (!head_ct[q] && sdu != 0 && int'(head_len[q*WTS_LEN_W+:WTS_LEN_W]) > sdu) ||
          (window != 0 && len > window);
      // A head above its maximum SDU is discarded whatever its gate
      if (!gate[p][tc]) begin
        if (head_valid[q] && oversize) best = tc;
        continue;
      end
      if (guard_checking && cycle >= settle_at[p]) begin
        check(probe_fits[q] == fit, $sformatf(
              "port %0d class %0d length %0d fits %0b, model %0b (time %0d)", p, tc, len,
              probe_fits[q], fit, now));
        count_fit_checks++;
        if (len == len_prev[q] && fit != fits_prev[q])
          count_boundaries[port_speed[p*2+:2]][head_ct[q]]++;
      end
      fits_prev[q] = fit;
      len_prev[q] = len;
      // Only a discard passes a full start list or a frame waiting for room
      if (head_valid[q] && (oversize || (!probe_start_blocked[p] &&
                                         fits_queued_model(p, tc, now, len + EDIT_MAX +
                                                           probe_pending[p]))))
        best = tc;
    end

    // A new express request takes the best class of the decision cycle
    if (guard_checking && cycle >= settle_at[p] && tas_deq_req[2*p] && !req_prev[2*p] &&
        best_prev[p] != -2) begin
      check(int'(tas_deq_tc[2*p*3+:3]) == best_prev[p], $sformatf(
            "port %0d requests class %0d, model %0d, %0d bytes waiting", p, tas_deq_tc[2*p*3+:3],
            best_prev[p], pending_prev[p]));
      count_requests++;
    end
    best_prev[p] = best;
    pending_prev[p] = probe_pending[p];
  endtask

  // Time base helpers
  function automatic logic [WTS_TIME_W-1:0] pack_time(longint ns, longint frac);
    automatic logic [WTS_TIME_W-1:0] t;
    t[WTS_TIME_SEC_LSB+:48] = 48'(ns / NS);
    t[WTS_TIME_NS_LSB+:32] = 32'(ns % NS);
    t[31:0] = 32'(frac);
    return t;
  endfunction

  function automatic longint lead_after(int cycles);
    automatic longint total = lead_frac + longint'(cycles) * addend;
    return lead_ns + (total >> 32);
  endfunction

  // Drive the time base at the negative edge
  task automatic tick_time();
    automatic longint total;
    for (int i = LEAD; i > 0; i--) begin
      time_hist_ns[i] = time_hist_ns[i-1];
      time_hist_frac[i] = time_hist_frac[i-1];
      step_hist[i] = step_hist[i-1];
    end
    total = lead_frac + addend;
    lead_ns += total >> 32;
    lead_frac = total & 64'hFFFF_FFFF;
    step_hist[0] = 0;
    if (step_pending) begin
      lead_ns += step_amount;
      if (lead_ns < NS) lead_ns = NS;
      step_hist[0] = 1;
      step_pending = 0;
    end
    time_hist_ns[0] = lead_ns;
    time_hist_frac[0] = lead_frac;
    ptp_lead_time = pack_time(lead_ns, lead_frac);
    ptp_time = pack_time(time_hist_ns[LEAD], time_hist_frac[LEAD]);
    ptp_step = step_hist[LEAD];
    ptp_lead_step = step_hist[0];
  endtask

  always @(negedge clk) begin
    if (rst_n) tick_time();
  end

  // Compare gates and interrupts with the model every cycle
  always @(posedge clk) begin
    cycle++;
    if (rst_n && tas_init_done) begin
      automatic longint now = time_hist_ns[LEAD];
      automatic bit stepped = step_hist[LEAD];
      model_irq_change = 0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (idle_at[p] == cycle) begin
          oper_valid[p] = 0;
          pend_active[p] = 0;
          hold[p] = 0;
        end
        if (stepped && admin_enable[p] && (oper_valid[p] || pend_active[p])) begin
          // Request time is the lead value of the step cycle
          automatic longint request = time_hist_ns[0];
          count_steps++;
          hold[p] = 1;
          gate[p] = gate_prev[p];
          if (!pend_active[p]) begin
            pend[p] = oper[p];
            pend_active[p] = 1;
            pend_swap[p] = 0;
          end
          pend_change[p] = change_time_of(request, pend[p].base, pend[p].cycle);
          pend_skip[p] = max_of(pend_change[p] - (pend_swap[p] ? pend[p].ext : 0), request + SETUP);
        end
        if (!admin_enable_out(p)) begin
          gate[p] = admin_gates_out(p);
        end else if (!oper_valid[p] && !hold[p]) begin
          gate[p] = admin_gates_out(p);
          advance(p, now);
        end else begin
          advance(p, now);
        end
        check(tas_gate_state[p*8+:8] == gate[p], $sformatf(
              "port %0d gates %h, model %h (time %0d)", p, tas_gate_state[p*8+:8], gate[p], now));
        count_gate_checks++;
        gate_prev[p] = gate[p];
        guard_and_hold(p, now);
      end
      req_prev = tas_deq_req;
      check(tas_irq_change == (model_irq_change != 0), $sformatf(
            "change interrupt %0b, model %0d", tas_irq_change, model_irq_change));
    end
  end

  // Admin enable and gates as they reach gate_state
  bit enable_out[NUM_PORTS];
  bit [7:0] gates_out[NUM_PORTS];
  int enable_due[NUM_PORTS][$];
  bit enable_due_value[NUM_PORTS][$];
  int gates_due[NUM_PORTS][$];
  bit [7:0] gates_due_value[NUM_PORTS][$];

  function automatic bit admin_enable_out(int p);
    while (enable_due[p].size() != 0 && enable_due[p][0] <= cycle) begin
      enable_out[p] = enable_due_value[p][0];
      void'(enable_due[p].pop_front());
      void'(enable_due_value[p].pop_front());
    end
    return enable_out[p];
  endfunction

  function automatic bit [7:0] admin_gates_out(int p);
    while (gates_due[p].size() != 0 && gates_due[p][0] <= cycle) begin
      gates_out[p] = gates_due_value[p][0];
      void'(gates_due[p].pop_front());
      void'(gates_due_value[p].pop_front());
    end
    return gates_out[p];
  endfunction

  // Register and table access

  int write_cycle;

  task automatic reg_access(bit write, int port, int offset, int wdata, output int rdata,
                            output bit err);
    automatic int waited = 0;
    @(negedge clk);
    csr_reg_valid = 1'b1;
    csr_reg_write = write;
    csr_reg_addr  = WTS_AXI_ADDR_W'(WTS_WIN_TAS + port * WTS_TAS_PORT_STRIDE + offset);
    csr_reg_wdata = wdata;
    write_cycle   = cycle + 1;
    @(negedge clk);
    csr_reg_valid = 1'b0;
    while (!tas_reg_ack && waited < 10) begin
      @(negedge clk);
      waited++;
    end
    rdata = int'(tas_reg_rdata);
    err   = tas_reg_err;
  endtask

  task automatic reg_write(int port, int offset, int wdata);
    automatic int rdata;
    automatic bit err;
    reg_access(1, port, offset, wdata, rdata, err);
    check(!err, $sformatf("write of offset %h accepted", offset));
  endtask

  function automatic int reg_read_value(int port, int offset);
    return 0;
  endfunction

  task automatic reg_read(int port, int offset, output int rdata);
    automatic bit err;
    reg_access(0, port, offset, 0, rdata, err);
    check(!err, $sformatf("read of offset %h accepted", offset));
  endtask

  task automatic tbl_access(bit write, int index, entry_t e, output entry_t r,
                            output logic [3:0] status, output int waited);
    waited = 0;
    @(negedge clk);
    csr_tbl_valid = 1'b1;
    csr_tbl_id = WTS_TBL_GATE_LIST;
    csr_tbl_op = write ? WTS_TBL_OP_WRITE : WTS_TBL_OP_READ;
    csr_tbl_index = 16'(index);
    csr_tbl_wdata = '0;
    csr_tbl_wdata[7:0] = e.gates;
    csr_tbl_wdata[9:8] = e.op;
    csr_tbl_wdata[63:32] = 32'(e.interval);
    @(negedge clk);
    csr_tbl_valid = 1'b0;
    while (!tas_tbl_ack && waited < 5000) begin
      @(negedge clk);
      waited++;
    end
    check(tas_tbl_ack, $sformatf("table access %h answered", index));
    r.gates = tas_tbl_rdata[7:0];
    r.op = tas_tbl_rdata[9:8];
    r.interval = longint'(tas_tbl_rdata[63:32]);
    status = tas_tbl_status;
  endtask

  task automatic write_entry(int p, int i, entry_t e);
    automatic entry_t r;
    automatic logic [3:0] status;
    automatic int waited;
    tbl_access(1, p * 256 + i, e, r, status, waited);
    check(status == WTS_TBL_OK, $sformatf("port %0d entry %0d written, status %0d", p, i, status));
    admin[p].list[i] = e;
  endtask

  // Program a random admin list
  task automatic random_list(int p, int len, longint min_interval, longint max_interval,
                             longint cycle_time, longint ext);
    for (int i = 0; i < len; i++) begin
      automatic entry_t e;
      e.gates = 8'($urandom());
      e.op = 2'($urandom_range(2));
      e.interval = longint'($urandom_range(int'(max_interval), int'(min_interval)));
      write_entry(p, i, e);
    end
    admin[p].len   = len;
    admin[p].cycle = cycle_time;
    admin[p].ext   = ext;
    reg_write(p, int'(WTS_TAS_REG_ADMIN_LIST_LEN), len);
    reg_write(p, int'(WTS_TAS_REG_ADMIN_CYCLE_TIME), int'(cycle_time));
    reg_write(p, int'(WTS_TAS_REG_ADMIN_CYCLE_EXT), int'(ext));
  endtask

  task automatic set_base(int p, longint base);
    admin[p].base = base;
    reg_write(p, int'(WTS_TAS_REG_ADMIN_BASE_NS), int'(base % NS));
    reg_write(p, int'(WTS_TAS_REG_ADMIN_BASE_SEC_LO), int'(base / NS));
  endtask

  // Request a change, and model it from the lead value of the write cycle
  task automatic config_change(int p, output longint change_at, output longint request);
    automatic bit refused = pend_active[p];
    automatic int w;
    @(negedge clk);
    csr_reg_valid = 1'b1;
    csr_reg_write = 1'b1;
    csr_reg_addr = WTS_AXI_ADDR_W'(WTS_WIN_TAS + p * WTS_TAS_PORT_STRIDE + WTS_TAS_REG_GATE_CTRL);
    csr_reg_wdata = 32'h3;
    w = cycle + 1;
    @(posedge clk);
    request = time_hist_ns[0];
    admin_enable[p] = 1;
    change_at = change_time_of(request, admin[p].base, admin[p].cycle);
    if (!refused) begin
      pend[p] = admin[p];
      pend_active[p] = 1;
      pend_swap[p] = 1;
      pend_change[p] = change_at;
      pend_skip[p] = max_of(change_at - admin[p].ext, request + SETUP);
      if (oper_valid[p] && admin[p].base < request + SETUP) model_errors[p]++;
    end else begin
      model_errors[p]++;
    end
    enable_due[p].push_back(w + ADMIN_LATENCY);
    enable_due_value[p].push_back(1);
    @(negedge clk);
    csr_reg_valid = 1'b0;
    repeat (2) @(negedge clk);
  endtask

  task automatic disable_port(int p);
    reg_write(p, int'(WTS_TAS_REG_GATE_CTRL), 0);
    admin_enable[p] = 0;
    idle_at[p] = write_cycle + ADMIN_LATENCY;
    enable_due[p].push_back(write_cycle + ADMIN_LATENCY);
    enable_due_value[p].push_back(0);
  endtask

  task automatic set_admin_gates(int p, bit [7:0] g);
    reg_write(p, int'(WTS_TAS_REG_ADMIN_GATE_STATES), int'(g));
    gates_due[p].push_back(write_cycle + ADMIN_LATENCY);
    gates_due_value[p].push_back(g);
  endtask

  task automatic run(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic run_until(longint ns_time);
    while (time_hist_ns[LEAD] < ns_time) @(negedge clk);
  endtask

  task automatic wait_idle(int p);
    automatic int status;
    automatic int waited = 0;
    do begin
      reg_read(p, int'(WTS_TAS_REG_STATUS), status);
      run(20);
      waited++;
    end while ((status & 5) != 0 && waited < 2000);
    check((status & 5) == 0, $sformatf("port %0d change and copy-back finish", p));
  endtask

  // Read back the admin list and compare
  task automatic check_admin_readback(int p, int len, string what);
    automatic int bad = 0;
    for (int i = 0; i < len; i++) begin
      automatic entry_t r;
      automatic logic [3:0] status;
      automatic int waited;
      tbl_access(0, p * 256 + i, admin[p].list[0], r, status, waited);
      if (r.gates != admin[p].list[i].gates || r.op != admin[p].list[i].op ||
          r.interval != admin[p].list[i].interval)
        bad++;
    end
    check(bad == 0, $sformatf("%s: %0d admin entries differ on port %0d", what, bad, p));
  endtask

  task automatic check_oper_readback(int p, int len, string what);
    automatic int bad = 0;
    for (int i = 0; i < len; i++) begin
      automatic entry_t r;
      automatic logic [3:0] status;
      automatic int waited;
      tbl_access(0, 16'h8000 + p * 256 + i, admin[p].list[0], r, status, waited);
      if (r.gates != oper[p].list[i].gates || r.interval != oper[p].list[i].interval) bad++;
    end
    check(bad == 0, $sformatf("%s: %0d operational entries differ on port %0d", what, bad, p));
  endtask

  // Wait for an open gate on a running list, then step and wait for the re-anchor
  task automatic step_while_open(int p, longint amount);
    automatic int waited = 0;
    automatic int steps_before = count_steps;
    while (!(oper_valid[p] && !pend_active[p] && !hold[p] && gate[p] != 8'h00) &&
           waited < 100000) begin
      run(1);
      waited++;
    end
    check(waited < 100000, $sformatf("port %0d has an open gate before the step of %0d ns", p,
                                     amount));
    time_step(amount);
    run(LEAD + 4);
    check(count_steps > steps_before && hold[p], $sformatf(
          "step of %0d ns holds port %0d", amount, p));

    // A step back past the base time holds the gates until the base, so step forward again
    if (pend_change[p] > time_hist_ns[LEAD] + 1000000) begin
      $display("gcl: port %0d held until its base time %0d, stepping forward again", p,
               pend_change[p]);
      run(1000);
      time_step(-amount);
      run(LEAD + 4);
    end
    run_until(pend_change[p] + 2000);
    check(!hold[p] && oper_valid[p], $sformatf("port %0d runs again after the step of %0d ns", p,
                                               amount));
  endtask

  task automatic time_step(longint amount);
    @(negedge clk);
    step_amount  = amount;
    step_pending = 1;
  endtask

  // Heads change length and kind at random while the guard band is checked
  always @(negedge clk) begin
    if (rst_n && guard_checking && heads_random && !heads_frozen) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if ($urandom_range(19) == 0) begin
          head_len[q*WTS_LEN_W+:WTS_LEN_W] = WTS_LEN_W'($urandom_range(1700, 40));
          head_ct[q] = ($urandom_range(3) == 0);
        end
      end
    end
  end

  always @(posedge clk) begin
    if (hold_checking && mac_hold_req != $past(mac_hold_req)) count_hold_changes++;
  end

  // Lists on every port at its own speed, with heads on every class
  task automatic guard_phase();
    automatic longint change_at;
    automatic longint request;
    automatic int busy_requests = 0;
    automatic int stall_bytes = 0;
    automatic int held_bytes;
    addend = NOMINAL;

    // Drop whatever the earlier phases left pending
    for (int p = 0; p < NUM_PORTS; p++) disable_port(p);
    run(20);
    for (int p = 0; p < NUM_PORTS; p++) begin
      automatic int speed = p % 4;
      automatic longint scale = longint'(8 >> speed);
      automatic longint sum = 0;
      port_speed[p*2+:2] = 2'(speed);
      hold_advance[p*16+:16] = 16'($urandom_range(120));
      release_advance[p*16+:16] = 16'($urandom_range(120));
      random_list(p, $urandom_range(6, 3), 150 * scale, 1200 * scale, 0, 0);
      for (int i = 0; i < admin[p].len; i++) sum += step_of(admin[p].list[i].interval);
      admin[p].cycle = sum;
      reg_write(p, int'(WTS_TAS_REG_ADMIN_CYCLE_TIME), int'(sum));
      set_base(p, lead_ns + 40000 + p * 1000);
      for (int tc = 0; tc < WTS_NUM_TC; tc++) begin
        class_max_sdu[(p*WTS_NUM_TC+tc)*WTS_LEN_W+:WTS_LEN_W] =
            ($urandom_range(1) == 0) ? '0 : WTS_LEN_W'($urandom_range(1700, 64));
      end
    end
    for (int p = 0; p < NUM_PORTS; p++) config_change(p, change_at, request);
    head_valid = '1;
    guard_checking = 1;
    hold_checking = 1;
    run(90000);

    // Hold the express MAC of port 0. Sends go on only while they fit behind
    // the bytes the MAC has not taken, and never beyond the start list.
    $display("gcl: express MAC of port 0 stalled");
    heads_frozen = 1;
    run(20);
    @(negedge clk);
    mac_stall[0] = 1'b1;
    repeat (3000) begin
      @(negedge clk);
      if (tas_deq_req[0] && !tas_deq_drop[0]) busy_requests++;
    end
    foreach (sent_bytes[i]) stall_bytes += sent_bytes[i];
    held_bytes = int'((held_model + 15) / 16);
    $display("gcl: %0d express sends while the MAC was stalled, %0d bytes waiting, %0d of them held",
             busy_requests, probe_pending[0], held_bytes);
    check(busy_requests <= WTS_TAS_START_DEPTH - 1, $sformatf(
          "%0d express sends while the MAC was stalled", busy_requests));
    check(probe_pending[0] >= stall_bytes + held_bytes - 1 &&
          probe_pending[0] <= stall_bytes + held_bytes + 1, $sformatf(
          "port 0 waiting bytes %0d, model %0d and %0d held", probe_pending[0], stall_bytes,
          held_bytes));
    mac_stall[0] = 1'b0;
    heads_frozen = 0;
    run(3000);
    guard_checking = 0;
    hold_checking = 0;

    // Take each port's heads away in a cycle without a request of that port.
    // Selection runs ahead of the MAC, so with many ports some port has a
    // request in almost every cycle.
    @(negedge clk);
    while (head_valid != '0) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (tas_deq_req[2*p+:2] == 2'b00) head_valid[p*WTS_NUM_TC+:WTS_NUM_TC] = '0;
      end
      @(negedge clk);
    end
    run(20);

    $display("gcl: %0d fit checks, %0d new requests, %0d hold checks, %0d hold changes",
             count_fit_checks, count_requests, count_hold_checks, count_hold_changes);
    for (int speed = 0; speed < 4; speed++) begin
      $display("gcl: speed code %0d, %0d stored and %0d cut-through boundaries crossed", speed,
               count_boundaries[speed][0], count_boundaries[speed][1]);
      if (speed < NUM_PORTS) begin
        check(count_boundaries[speed][0] != 0, $sformatf("speed %0d stored boundary seen", speed));
        check(count_boundaries[speed][1] != 0, $sformatf(
              "speed %0d cut-through boundary seen", speed));
      end
    end
    check(count_requests != 0, "express requests checked");
    check(count_hold_changes >= 2 * NUM_PORTS, "hold requests rose and fell");
  endtask

  localparam int LONG_LEN = 256;
  localparam longint LONG_INTERVAL = 100;
  localparam int LONG_CLOSE_ENTRY = 200;
  localparam int LONG_HOLD_ENTRY = 100;
  localparam int LONG_RELEASE_ENTRY = 150;

  // 256 entries of 100 ns: keep_open classes open in all, close_class closed from close_from on
  task automatic long_list(int p, bit [7:0] keep_open, int close_class, int close_from);
    for (int i = 0; i < LONG_LEN; i++) begin
      automatic entry_t e;
      e.gates = 8'($urandom()) | keep_open;
      if (close_class >= 0) e.gates[close_class] = (i < close_from);
      e.op = (p == 2 && i == LONG_HOLD_ENTRY) ? 2'd1 :
          (p == 2 && i == LONG_RELEASE_ENTRY) ? 2'd2 : 2'd0;
      e.interval = LONG_INTERVAL;
      write_entry(p, i, e);
    end
    admin[p].len   = LONG_LEN;
    admin[p].cycle = LONG_LEN * LONG_INTERVAL;
    admin[p].ext   = 0;
    reg_write(p, int'(WTS_TAS_REG_ADMIN_LIST_LEN), LONG_LEN);
    reg_write(p, int'(WTS_TAS_REG_ADMIN_CYCLE_TIME), int'(admin[p].cycle));
    reg_write(p, int'(WTS_TAS_REG_ADMIN_CYCLE_EXT), 0);
  endtask

  // A 1 ms cycle with classes 0 to 6 open for 900 us and class 7 for 100 us
  localparam longint WIDE_OPEN = 900000;
  localparam longint WIDE_REST = 100000;

  task automatic wide_list(int p);
    automatic entry_t e;
    e.op = 2'd0;
    e.gates = 8'h7F;
    e.interval = 32'(WIDE_OPEN);
    write_entry(p, 0, e);
    e.gates = 8'h80;
    e.interval = 32'(WIDE_REST);
    write_entry(p, 1, e);
    admin[p].len   = 2;
    admin[p].cycle = WIDE_OPEN + WIDE_REST;
    admin[p].ext   = 0;
    reg_write(p, int'(WTS_TAS_REG_ADMIN_LIST_LEN), 2);
    reg_write(p, int'(WTS_TAS_REG_ADMIN_CYCLE_TIME), int'(admin[p].cycle));
    reg_write(p, int'(WTS_TAS_REG_ADMIN_CYCLE_EXT), 0);
  endtask

  task automatic long_phase();
    automatic longint change_at;
    automatic longint request;
    automatic int class3_requests = 0;
    addend = NOMINAL;
    heads_random = 0;
    for (int p = 0; p < NUM_PORTS; p++) disable_port(p);
    run(20);

    // 1 Gb/s, 10 Gb/s and 2.5 Gb/s, stored heads of 1,518 bytes on every class
    port_speed = '0;
    port_speed[2+:2] = 2'(WTS_SPEED_10G);
    port_speed[4+:2] = 2'(WTS_SPEED_2G5);
    hold_advance[32+:16] = 16'd1000;
    release_advance[32+:16] = 16'd450;
    class_max_sdu = '0;
    head_ct = '0;
    for (int q = 0; q < NUM_QUEUES; q++) head_len[q*WTS_LEN_W+:WTS_LEN_W] = WTS_LEN_W'(1518);
    long_list(0, 8'h08, -1, 0);
    long_list(1, 8'h00, 5, LONG_CLOSE_ENTRY);
    long_list(2, 8'h00, -1, 0);
    for (int p = 0; p < 3; p++) set_base(p, lead_ns + 60000 + p * 1000);
    for (int p = 0; p < 3; p++) config_change(p, change_at, request);
    head_valid = '1;
    guard_checking = 1;
    long_checking = 1;
    run_until(change_at + 3 * LONG_LEN * LONG_INTERVAL);

    $display("gcl: switchover between two long lists on ports 0 and 1");
    for (int p = 0; p < 2; p++) wait_idle(p);
    long_list(0, 8'h08, -1, 0);
    long_list(1, 8'h00, 5, LONG_CLOSE_ENTRY);
    for (int p = 0; p < 2; p++) set_base(p, lead_ns + 30000 + p * 1000);
    for (int p = 0; p < 2; p++) config_change(p, change_at, request);
    run_until(change_at + 2 * LONG_LEN * LONG_INTERVAL);
    guard_checking = 0;
    long_checking = 0;
    @(negedge clk);
    while (tas_deq_req != '0) @(negedge clk);
    head_valid = '0;
    run(20);

    $display("gcl: class 3 never closes: %0d fit checks, %0d differ, %0d cycles held back",
             long_fit_checks[0], long_fit_misses[0], long_blocked_cycles);
    $display("gcl: class 5 closes 200 entries ahead: %0d fit checks, %0d differ",
             long_fit_checks[1], long_fit_misses[1]);
    $display("gcl: hold advance of 10 entries: %0d edges, %0d not at the due time",
             long_hold_edges, long_hold_late);
    check(long_fit_checks[0] > 1000 && long_fit_misses[0] == 0 && long_blocked_cycles == 0,
          "class 3 open in every entry never closes");
    check(long_fit_checks[1] > 1000 && long_fit_misses[1] == 0,
          "class 5 fits against a close 200 entries ahead");
    check(long_hold_edges >= 6 && long_hold_late == 0,
          "hold and release advances longer than three entries act at their due time");

    // Class 0 closes 900,000 ns after it opens, far past the tracker's horizon
    if (NUM_PORTS > 3) begin
      $display("gcl: 1 ms cycle, classes 0 to 6 open for 900 us on port 3 at 1 Gb/s");
      for (int p = 0; p < NUM_PORTS; p++) disable_port(p);
      run(20);
      port_speed[6+:2] = 2'(WTS_SPEED_1G);
      wide_list(3);
      set_base(3, lead_ns + 60000);
      config_change(3, change_at, request);
      head_valid = '1;
      guard_checking = 1;
      long_checking = 1;
      run_until(change_at + WIDE_OPEN + 20000);
      guard_checking = 0;
      long_checking = 0;
      @(negedge clk);
      while (tas_deq_req != '0) @(negedge clk);
      head_valid = '0;
      run(20);
      $display("gcl: class 0 closes 900 us ahead: %0d fit checks, %0d differ",
               long_fit_checks[3], long_fit_misses[3]);
      check(long_fit_checks[3] > 300000 && long_fit_misses[3] == 0,
            "class 0 fits against a close 900 us ahead and stops before it");
    end
  endtask

  // Change times whole seconds ahead, against CHANGE_TIME
  localparam longint DIVIDE_CYCLE = 64'd4250000000;

  task automatic read_change_time(int p, output longint change_time);
    automatic int status;
    automatic int ns;
    automatic int sec;
    automatic int waited = 0;
    do begin
      reg_read(p, int'(WTS_TAS_REG_STATUS), status);
      waited++;
    end while (((status >> WTS_TAS_STATUS_CHANGE_KNOWN) & 1) == 0 && waited < 200);
    check(((status >> WTS_TAS_STATUS_CHANGE_KNOWN) & 1) != 0, $sformatf(
          "port %0d change time known", p));
    reg_read(p, int'(WTS_TAS_REG_CHANGE_TIME_NS), ns);
    reg_read(p, int'(WTS_TAS_REG_CHANGE_TIME_SEC_LO), sec);
    change_time = longint'(unsigned'(sec)) * NS + longint'(ns);
  endtask

  task automatic divide_phase();
    automatic longint change_at;
    automatic longint request;
    automatic longint change_time;
    automatic longint ahead[5] = '{
        64'd500000000, 64'd1500000000, 64'd2500000000, 64'd3500000000, 64'd4200000000};
    automatic longint extension[5] = '{
        64'd1000000000, 64'd2000000000, 64'd3000000000, 64'd4000000000, 64'd0};

    // Place each change k seconds into the future with a past base time
    for (int k = 0; k < 5; k++) begin
      random_list(0, 3, 200, 900, DIVIDE_CYCLE, extension[k]);
      set_base(0, lead_ns + SETUP + 200 + ahead[k] - DIVIDE_CYCLE);
      config_change(0, change_at, request);
      read_change_time(0, change_time);
      $display("gcl: cycle %0d ns, extension %0d ns, change %0d ns after the request", DIVIDE_CYCLE,
               extension[k], change_at - request);
      check(change_time == change_at, $sformatf("change time %0d, model %0d", change_time,
                                                change_at));
      if (k < 4) begin
        disable_port(0);
        run(20);
      end
    end

    // Step to 20 us before the last change so that it takes effect
    $display("gcl: step of %0d ns up to the change", change_at - lead_ns - 20000);
    time_step(change_at - lead_ns - 20000);
    run(LEAD + 40);
    read_change_time(0, change_time);
    check(change_time == pend_change[0], $sformatf("change time after the step %0d, model %0d",
                                                   change_time, pend_change[0]));
    run_until(pend_change[0] + 20000);
    check(oper_valid[0], "list running after the change");
    wait_idle(0);
    check_oper_readback(0, 3, "change after the step");
    disable_port(0);
    run(20);

    // Request in the last 2 us of a second, so the setup time carries a second
    random_list(0, 2, 200, 900, 5000, 0);
    begin
      automatic longint boundary = (lead_ns / NS + 1) * NS;
      set_base(0, boundary + 3000);
      time_step(boundary - 1500 - lead_ns);
      run(LEAD + 2);
    end
    config_change(0, change_at, request);
    $display("gcl: request at %0d ns into its second, change at %0d", request % NS, change_at);
    check(request % NS + SETUP >= NS, "request within the setup time of the next second");
    read_change_time(0, change_time);
    check(change_time == change_at, $sformatf("change time %0d, model %0d", change_time,
                                              change_at));
    run_until(change_at + 10000);
    wait_idle(0);
    check_errors(0, "divide");
    disable_port(0);
    run(20);
  endtask

  task automatic check_errors(int p, string what);
    automatic int rdata;
    reg_read(p, int'(WTS_TAS_REG_CHANGE_ERRORS), rdata);
    check(rdata == model_errors[p], $sformatf(
          "%s: port %0d change errors %0d, model %0d", what, p, rdata, model_errors[p]));
  endtask

  initial begin
    automatic longint change_at;
    automatic longint request;
    automatic int rdata;
    automatic bit err;
    clk = 1'b0;
    rst_n = 1'b0;
    cycle = 0;
    passed = 0;
    failed = 0;
    seed = 1;
    csr_reg_valid = 1'b0;
    csr_reg_write = 1'b0;
    csr_reg_addr = '0;
    csr_reg_wdata = '0;
    csr_tbl_valid = 1'b0;
    csr_tbl_id = '0;
    csr_tbl_op = '0;
    csr_tbl_index = '0;
    csr_tbl_wdata = '0;
    head_valid = '0;
    head_len = '0;
    head_ct = '0;
    class_max_sdu = '0;
    port_speed = '0;
    hold_advance = '0;
    release_advance = '0;
    stream_busy = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      end_in[p] = 0;
      mac_stall[p] = 0;
    end
    heads_frozen = 0;
    guard_checking = 0;
    hold_checking = 0;
    heads_random = 1;
    long_checking = 0;
    long_fit_checks = '{default: 0};
    long_fit_misses = '{default: 0};
    long_hold_edges = 0;
    long_hold_late = 0;
    long_blocked_cycles = 0;
    long_window_cycles = 0;
    long_hold_prev = 0;
    count_fit_checks = 0;
    count_requests = 0;
    count_hold_changes = 0;
    count_hold_checks = 0;
    count_boundaries = '{default: 0};
    req_prev = '0;
    lead_ns = 5 * NS + 123;
    lead_frac = 0;
    addend = NOMINAL;
    step_pending = 0;
    for (int i = 0; i <= LEAD; i++) begin
      time_hist_ns[i] = lead_ns;
      time_hist_frac[i] = 0;
      step_hist[i] = 0;
    end
    ptp_lead_time = pack_time(lead_ns, 0);
    ptp_time = pack_time(lead_ns, 0);
    ptp_step = 0;
    ptp_lead_step = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      admin_enable[p] = 0;
      admin_gates[p] = 8'hFF;
      enable_out[p] = 0;
      gates_out[p] = 8'hFF;
      oper_valid[p] = 0;
      pend_active[p] = 0;
      hold[p] = 0;
      gate[p] = 8'hFF;
      gate_prev[p] = 8'hFF;
      idle_at[p] = -1;
      model_errors[p] = 0;
      settle_at[p] = 0;
      best_prev[p] = -2;
      hold_known[p] = 0;
      hold_model[p] = 0;
      admin[p].len = 0;
      admin[p].cycle = 0;
      admin[p].ext = 0;
      admin[p].base = 0;
      for (int i = 0; i < 256; i++) admin[p].list[i] = '{8'h00, 2'd0, 0};
    end
    count_events = 0;
    count_changes = 0;
    count_steps = 0;
    count_truncated = 0;
    count_extended = 0;
    count_gate_checks = 0;
    void'($value$plusargs("seed=%d", seed));
    process::self().srandom(seed);
    $display("gcl: seed %0d, %0d ports", seed, NUM_PORTS);
    run(3);
    rst_n = 1'b1;

    $display("gcl: init sweep and reset values");
    while (!tas_init_done) run(1);
    reg_read(0, int'(WTS_TAS_REG_ADMIN_GATE_STATES), rdata);
    check(rdata == 32'hFF, $sformatf("admin gate states reset value %h", rdata));
    reg_read(1, int'(WTS_TAS_REG_STATUS), rdata);
    check(rdata == 0, $sformatf("status reset value %h", rdata));
    reg_access(0, 0, 12'h800, 0, rdata, err);
    check(err, "unmapped offset answers SLVERR");
    check(tas_gate_state == '1, "gates open after reset");
    begin
      automatic entry_t r;
      automatic logic [3:0] status;
      automatic int waited;
      tbl_access(0, 3 * 256 + 17, admin[0].list[0], r, status, waited);
      check(status == WTS_TBL_OK && r.gates == 0 && r.interval == 0, "cleared entry reads zero");
      tbl_access(1, 16'h8000 + 5, admin[0].list[0], r, status, waited);
      check(status == WTS_TBL_BAD_OP, "operational list is read-only");
      tbl_access(0, NUM_PORTS * 256, admin[0].list[0], r, status, waited);
      check(status == WTS_TBL_BAD_INDEX, $sformatf("port beyond the build, status %0d", status));
    end

    if ($test$plusargs("long")) begin
      $display("gcl: long lists, next close and hold advance");
      long_phase();
      $display("%0d passed, %0d failed", passed, failed);
      $finish;
      forever @(negedge clk);
    end

    if ($test$plusargs("divide")) begin
      $display("gcl: change times up to 4 s ahead and across a second");
      divide_phase();
      $display("%0d passed, %0d failed", passed, failed);
      $finish;
      forever @(negedge clk);
    end

    $display("gcl: admin gate states while no list runs");
    set_admin_gates(2, 8'h5A);
    run(20);

    $display("gcl: first lists on every port, base in the future");
    for (int p = 0; p < NUM_PORTS; p++) begin
      random_list(p, 3 + p * 2, 64, 3000, 0, 0);
      begin
        automatic longint sum = 0;
        for (int i = 0; i < admin[p].len; i++) sum += step_of(admin[p].list[i].interval);
        admin[p].cycle = sum - ((p == 1) ? 500 : 0) + ((p == 2) ? 700 : 0);
        reg_write(p, int'(WTS_TAS_REG_ADMIN_CYCLE_TIME), int'(admin[p].cycle));
      end
      set_base(p, lead_ns + 20000 + p * 777);
    end
    for (int p = 0; p < NUM_PORTS; p++) config_change(p, change_at, request);
    run(30000);
    check(count_changes >= NUM_PORTS, "every port switched");
    for (int p = 0; p < NUM_PORTS; p++) begin
      reg_read(p, int'(WTS_TAS_REG_STATUS), rdata);
      check((rdata & 2) != 0, $sformatf("port %0d operational", p));
    end

    $display("gcl: admin list reads back after the switchover");
    for (int p = 0; p < NUM_PORTS; p++) begin
      wait_idle(p);
      check_admin_readback(p, admin[p].len, "after first switch");
      check_oper_readback(p, oper[p].len, "after first switch");
    end

    $display("gcl: change with the base time in the past, mid-cycle");
    random_list(0, 6, 100, 2000, 7000, 0);
    set_base(0, 2 * NS + 333);
    config_change(0, change_at, request);
    run_until(change_at + 20000);
    wait_idle(0);
    check_errors(0, "past base");

    $display("gcl: past base times on every port at once, divider queue full");
    for (int p = 0; p < NUM_PORTS; p++) begin
      wait_idle(p);
      set_base(p, NS + 4321 * p);
    end
    for (int p = 0; p < NUM_PORTS; p++) config_change(p, change_at, request);
    for (int p = 0; p < NUM_PORTS; p++) run_until(pend_change[p] + 3000);
    for (int p = 0; p < NUM_PORTS; p++) wait_idle(p);

    $display("gcl: base just inside and just outside the setup time");
    for (int k = 0; k < 2; k++) begin
      automatic longint predicted;
      random_list(1, 4, 200, 900, 3000, 0);
      // Base and change writes take five cycles from here
      @(posedge clk);
      predicted = lead_after(5);
      set_base(1, predicted + SETUP - 1 + k);
      config_change(1, change_at, request);
      check(request == predicted, $sformatf("request time %0d, predicted %0d", request, predicted));
      check(change_at == request + SETUP + ((k == 0) ? 2999 : 0), $sformatf(
            "setup case %0d changes at %0d after the request", k, change_at - request));
      run_until(change_at + 10000);
      wait_idle(1);
    end

    $display("gcl: cycle time extension");
    random_list(2, 3, 300, 600, 5000, 4000);
    // Put the change 500 ns after a cycle start of the running list
    begin
      automatic longint cycles = (lead_ns + 20000 - oper[2].base) / oper[2].cycle + 1;
      set_base(2, oper[2].base + cycles * oper[2].cycle + 500);
    end
    config_change(2, change_at, request);
    run_until(change_at + 20000);
    wait_idle(2);

    $display("gcl: change with only the base time moved");
    set_base(3, admin[3].base + 10 * admin[3].cycle + 1234);
    config_change(3, change_at, request);
    run_until(change_at + 5000);
    wait_idle(3);
    check_admin_readback(3, admin[3].len, "base moved");
    check_oper_readback(3, admin[3].len, "base moved");

    $display("gcl: admin write during the copy-back");
    begin
      automatic entry_t e = '{8'hA5, 2'd1, 4321};
      automatic entry_t r;
      automatic logic [3:0] status;
      automatic int waited;
      automatic int copy_seen = 0;
      random_list(0, 250, 64, 200, 30000, 0);
      set_base(0, lead_ns + 10000);
      config_change(0, change_at, request);
      run_until(change_at + 2);
      run(60);
      reg_read(0, int'(WTS_TAS_REG_STATUS), rdata);
      copy_seen = (rdata >> 2) & 1;
      check(copy_seen == 1, "copy-back running at the write");
      tbl_access(1, 200, e, r, status, waited);
      check(status == WTS_TBL_OK && waited > 50, $sformatf(
            "write held until the copy-back ends, %0d cycles", waited));
      admin[0].list[200] = e;
      reg_read(0, int'(WTS_TAS_REG_STATUS), rdata);
      check((rdata & 4) == 0, "copy-back over at the answer");
      tbl_access(0, 200, e, r, status, waited);
      check(r.gates == e.gates && r.interval == e.interval, "entry 200 keeps the software value");
      check_admin_readback(0, 250, "after copy-back");
    end

    $display("gcl: refused change while pending");
    random_list(1, 3, 500, 900, 2500, 0);
    set_base(1, lead_ns + 50000);
    config_change(1, change_at, request);
    config_change(1, change_at, request);
    check_errors(1, "refused change");
    run_until(pend_change[1] + 3000);
    wait_idle(1);

    $display("gcl: random changes under rate adjustment and time steps");
    for (int round = 0; round < 12; round++) begin
      automatic int p = $urandom_range(NUM_PORTS - 1);
      automatic int len = $urandom_range(8, 1);
      automatic longint sum = 0;
      addend = NOMINAL + (longint'($urandom_range(2000)) - 1000) * NOMINAL / 5000000;
      wait_idle(p);
      random_list(p, len, 64, 1500, 0, 0);
      for (int i = 0; i < len; i++) sum += step_of(admin[p].list[i].interval);
      admin[p].cycle = sum + longint'($urandom_range(600)) - 300;
      if (admin[p].cycle < 64) admin[p].cycle = 64;
      admin[p].ext = $urandom_range(1) ? longint'($urandom_range(int'(admin[p].cycle))) : 0;
      reg_write(p, int'(WTS_TAS_REG_ADMIN_CYCLE_TIME), int'(admin[p].cycle));
      reg_write(p, int'(WTS_TAS_REG_ADMIN_CYCLE_EXT), int'(admin[p].ext));
      set_base(p, lead_ns + longint'($urandom_range(20000)) - 10000);
      config_change(p, change_at, request);
      run($urandom_range(3000, 500));
      if (round % 3 == 1) begin
        time_step(longint'($urandom_range(40000)) - 20000);
        run($urandom_range(3000, 1500));
      end
      run_until(change_at + 2000);
      run(200);
    end
    addend = NOMINAL;

    $display("gcl: backward steps of 300 us, 1 ns, half a cycle and 1 s while a gate is open");
    time_step(-300000);
    run(4000);
    time_step(150000);
    run(4000);
    for (int p = 0; p < NUM_PORTS; p++) wait_idle(p);
    step_while_open(0, -1);
    step_while_open(0, -(oper[0].cycle / 2));
    step_while_open(0, -NS);
    $display("gcl: forward steps of 1 ns and across a pending change time");
    step_while_open(0, 1);
    begin
      automatic int steps_before = count_steps;
      wait_idle(1);
      random_list(1, 5, 100, 2000, 0, 0);
      begin
        automatic longint sum = 0;
        for (int i = 0; i < admin[1].len; i++) sum += step_of(admin[1].list[i].interval);
        admin[1].cycle = sum;
        reg_write(1, int'(WTS_TAS_REG_ADMIN_CYCLE_TIME), int'(sum));
      end
      set_base(1, lead_ns + 20000);
      config_change(1, change_at, request);
      run(200);
      time_step(change_at - lead_ns + 5000);
      run(50);
      check(pend_active[1] && pend_change[1] > change_at, $sformatf(
            "port 1 change moved from %0d to %0d by the forward step", change_at, pend_change[1]));
      run_until(pend_change[1] + 3000);
      check(count_steps > steps_before, "forward step across the change time re-anchored");
      wait_idle(1);
    end

    $display("gcl: disable and admin gates");
    disable_port(3);
    run(50);
    set_admin_gates(3, 8'h0F);
    run(50);
    for (int p = 0; p < NUM_PORTS; p++) check_errors(p, "end");

    $display("gcl: guard band and hold timing on every port");
    guard_phase();

    $display(
        "gcl: %0d gate checks, %0d events, %0d changes, %0d steps, %0d truncated, %0d extended",
        count_gate_checks, count_events, count_changes, count_steps, count_truncated,
        count_extended);
    check(count_truncated != 0, "a cycle was truncated by a change");
    check(count_extended != 0, "a cycle was extended to a change");
    check(count_steps != 0, "steps re-anchored the lists");
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule

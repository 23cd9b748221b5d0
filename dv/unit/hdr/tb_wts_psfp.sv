// Stream gate and flow meter testbench

module tb_wts_psfp;

  `include "wts_defs.vh"
  `include "wts_regs.vh"

  localparam int NUM_PORTS = 12;
  localparam int NUM_STREAMS = 2 * NUM_PORTS;
  localparam int GATES = 64;
  localparam int METERS = 512;
  localparam int ENTRIES = 32;
  localparam longint MIN_INTERVAL = 2048;
  localparam longint SETUP_NS = 4096;
  localparam longint NS_PER_SEC = 1000000000;
  localparam int LEAD = 8;
  localparam int ACK_TIMEOUT = 20000;

  // Register offsets and table layouts as the unit section gives them
  localparam int REG_CTRL = 'h00;
  localparam int REG_ADMIN_STATE = 'h04;
  localparam int REG_ADMIN_LIST_LEN = 'h08;
  localparam int REG_ADMIN_CYCLE_TIME = 'h0C;
  localparam int REG_ADMIN_BASE_NS = 'h10;
  localparam int REG_ADMIN_BASE_SEC_LO = 'h14;
  localparam int REG_ADMIN_BASE_SEC_HI = 'h18;
  localparam int REG_OPER_STATE = 'h1C;
  localparam int REG_OPER_LIST_LEN = 'h20;
  localparam int REG_CHANGE_TIME_NS = 'h28;
  localparam int REG_STATUS = 'h34;
  localparam int REG_CLOSE_CTRL = 'h38;
  localparam int REG_CLOSE_STATUS = 'h3C;
  localparam int CLOSE_INVALID_RX = 0;
  localparam int CLOSE_OCTETS = 1;
  localparam int LIST_OCTETS_LSB = 64;
  localparam int FLT_GATE_ID_LSB = 32;
  localparam int FLT_GATE_EN = 47;
  localparam int FLT_METER_ID_LSB = 48;
  localparam int FLT_METER_EN = 63;

  // Clock, reset and slot phase
  logic clk;
  logic rst_n = 1'b0;
  logic rx_slot_first;
  longint unsigned cycle;

  always begin
    clk = 1'b0;
    #1;
    clk = 1'b1;
    #1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rx_slot_first <= 1'b1;
    else rx_slot_first <= ~rx_slot_first;
  end

  // Time base model: the lead counter adds the addend every cycle and the
  // distributed time is the lead value of 8 cycles earlier
  typedef struct {
    longint sec;
    longint ns;
    longint frac;
  } ptime_t;

  ptime_t lead_now;
  ptime_t lead_line[LEAD];
  longint addend;
  logic [WTS_TIME_W-1:0] ptp_time;
  logic [WTS_TIME_W-1:0] ptp_lead_time;

  function automatic logic [WTS_TIME_W-1:0] pack(ptime_t t);
    return {48'(t.sec), 32'(t.ns), 32'(t.frac)};
  endfunction

  function automatic ptime_t tick(ptime_t t, longint add);
    longint frac = t.frac + (add & 64'hFFFF_FFFF);
    t.ns   = t.ns + (add >> 32) + (frac >> 32);
    t.frac = frac & 64'hFFFF_FFFF;
    if (t.ns >= NS_PER_SEC) begin
      t.ns -= NS_PER_SEC;
      t.sec += 1;
    end
    return t;
  endfunction

  // Move a time by a signed number of nanoseconds
  function automatic ptime_t shift(ptime_t t, longint amount);
    longint total = t.sec * NS_PER_SEC + t.ns + amount;
    t.sec = total / NS_PER_SEC;
    t.ns  = total % NS_PER_SEC;
    return t;
  endfunction

  ptime_t start_time;
  bit step_pending;
  longint step_amount;
  logic lead_step_now;
  logic [LEAD-1:0] step_line;

  always @(posedge clk) begin
    if (!rst_n) begin
      lead_now <= start_time;
      for (int i = 0; i < LEAD; i++) lead_line[i] <= start_time;
      lead_step_now <= 1'b0;
      step_line <= '0;
      step_pending = 0;
    end else begin
      for (int i = LEAD - 1; i > 0; i--) lead_line[i] <= lead_line[i-1];
      lead_line[0] <= lead_now;
      step_line <= {step_line[LEAD-2:0], lead_step_now};
      lead_step_now <= step_pending;
      if (step_pending) begin
        lead_now <= shift(tick(lead_now, addend), step_amount);
        step_pending = 0;
      end else begin
        lead_now <= tick(lead_now, addend);
      end
    end
  end

  task automatic time_step(longint amount);
    @(negedge clk);
    step_amount  = amount;
    step_pending = 1;
  endtask

  assign ptp_lead_time = pack(lead_now);
  assign ptp_time = pack(lead_line[LEAD-1]);

  function automatic longint ns_of(logic [WTS_TIME_W-1:0] t);
    return longint'(t[WTS_TIME_SEC_LSB+:48]) * NS_PER_SEC + longint'(t[WTS_TIME_NS_LSB+:32]);
  endfunction

  // Unit
  logic csr_reg_valid = 1'b0;
  logic csr_reg_write = 1'b0;
  logic [WTS_AXI_ADDR_W-1:0] csr_reg_addr = '0;
  logic [WTS_AXI_DATA_W-1:0] csr_reg_wdata = '0;
  logic csr_tbl_valid = 1'b0;
  logic [WTS_TBL_ID_W-1:0] csr_tbl_id = '0;
  logic [WTS_TBL_OP_W-1:0] csr_tbl_op = '0;
  logic [WTS_TBL_INDEX_W-1:0] csr_tbl_index = '0;
  logic [WTS_TBL_DATA_W-1:0] csr_tbl_wdata = '0;
  logic prs_ph_valid;
  logic [WTS_PH_W-1:0] prs_ph = '0;
  logic prs_end_valid;
  logic [WTS_END_W-1:0] prs_end = '0;
  logic psfp_reg_ack;
  logic [WTS_AXI_DATA_W-1:0] psfp_reg_rdata;
  logic psfp_reg_err;
  logic psfp_tbl_ack;
  logic [WTS_TBL_DATA_W-1:0] psfp_tbl_rdata;
  logic [WTS_TBL_STATUS_W-1:0] psfp_tbl_status;
  logic psfp_sf_valid;
  logic [WTS_SF_W-1:0] psfp_sf;
  logic psfp_end_valid;
  logic [WTS_END_W-1:0] psfp_end;
  logic psfp_stat_valid;
  logic [WTS_PSFPS_W-1:0] psfp_stat;
  logic psfp_init_done;
  logic psfp_irq_blocked;

  wts_psfp #(
      .NUM_PORTS(NUM_PORTS)
  ) u_psfp (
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
      .prs_ph_valid(prs_ph_valid),
      .prs_ph(prs_ph),
      .prs_end_valid(prs_end_valid),
      .prs_end(prs_end),
      .rx_slot_first(rx_slot_first),
      .ptp_time(ptp_time),
      .ptp_lead_time(ptp_lead_time),
      .ptp_lead_step(lead_step_now),
      .psfp_reg_ack(psfp_reg_ack),
      .psfp_reg_rdata(psfp_reg_rdata),
      .psfp_reg_err(psfp_reg_err),
      .psfp_tbl_ack(psfp_tbl_ack),
      .psfp_tbl_rdata(psfp_tbl_rdata),
      .psfp_tbl_status(psfp_tbl_status),
      .psfp_sf_valid(psfp_sf_valid),
      .psfp_sf(psfp_sf),
      .psfp_end_valid(psfp_end_valid),
      .psfp_end(psfp_end),
      .psfp_stat_valid(psfp_stat_valid),
      .psfp_stat(psfp_stat),
      .psfp_init_done(psfp_init_done),
      .psfp_irq_blocked(psfp_irq_blocked)
  );

  // Results
  int passed = 0;
  int failed = 0;

  task automatic check(bit ok, string what);
    if (ok) passed++;
    else begin
      failed++;
      if (failed < 40) $display("FAIL @%0d: %s", cycle, what);
    end
  endtask

  // Register bus and table port
  longint request_lead;

  task automatic reg_op(input bit write, input int gate, input int offset, input bit [31:0] wdata,
                        output bit [31:0] rdata, output bit err);
    int waited = 0;
    @(negedge clk);
    csr_reg_valid <= 1'b1;
    csr_reg_write <= write;
    csr_reg_addr  <= 20'(32'h20000 + gate * 'h40 + offset);
    csr_reg_wdata <= wdata;
    request_lead = ns_of(ptp_lead_time);
    @(negedge clk);
    csr_reg_valid <= 1'b0;
    while (!psfp_reg_ack && waited < ACK_TIMEOUT) begin
      @(negedge clk);
      waited++;
    end
    check(waited < ACK_TIMEOUT, $sformatf("register %h answered", offset));
    rdata = psfp_reg_rdata;
    err   = psfp_reg_err;
  endtask

  task automatic reg_write(int gate, int offset, bit [31:0] wdata);
    bit [31:0] rdata;
    bit err;
    reg_op(1, gate, offset, wdata, rdata, err);
    check(!err, $sformatf("gate %0d register %h write accepted", gate, offset));
  endtask

  task automatic reg_read(int gate, int offset, output bit [31:0] rdata);
    bit err;
    reg_op(0, gate, offset, 0, rdata, err);
    check(!err, $sformatf("gate %0d register %h read accepted", gate, offset));
  endtask

  longint ack_cycle;

  task automatic tbl_op(input bit [3:0] id, input bit [3:0] op, input int index,
                        input bit [127:0] wdata, output bit [127:0] rdata, output bit [3:0] status);
    int waited = 0;
    @(negedge clk);
    csr_tbl_valid <= 1'b1;
    csr_tbl_id <= id;
    csr_tbl_op <= op;
    csr_tbl_index <= index[15:0];
    csr_tbl_wdata <= wdata;
    @(negedge clk);
    csr_tbl_valid <= 1'b0;
    while (!psfp_tbl_ack && waited < ACK_TIMEOUT) begin
      @(negedge clk);
      waited++;
    end
    ack_cycle = cycle;
    check(waited < ACK_TIMEOUT, $sformatf("table %0d index %0d answered", id, index));
    rdata  = psfp_tbl_rdata;
    status = psfp_tbl_status;
  endtask

  task automatic tbl_write(bit [3:0] id, int index, bit [127:0] wdata);
    bit [127:0] rdata;
    bit [  3:0] status;
    tbl_op(id, WTS_TBL_OP_WRITE, index, wdata, rdata, status);
    check(status == WTS_TBL_OK, $sformatf("table %0d write %0d status %0d", id, index, status));
  endtask

  task automatic tbl_read(bit [3:0] id, int index, output bit [127:0] rdata);
    bit [3:0] status;
    tbl_op(id, WTS_TBL_OP_READ, index, '0, rdata, status);
    check(status == WTS_TBL_OK, $sformatf("table %0d read %0d status %0d", id, index, status));
  endtask

  task automatic filter_install(int handle, bit gate_en, int gate, bit meter_en, int meter);
    bit [127:0] d = '0;
    d[0] = 1'b1;
    d[15:8] = 8'hFF;
    d[FLT_GATE_ID_LSB+:6] = 6'(gate);
    d[FLT_GATE_EN] = gate_en;
    d[FLT_METER_ID_LSB+:9] = 9'(meter);
    d[FLT_METER_EN] = meter_en;
    tbl_write(WTS_TBL_FILTER, handle, d);
  endtask

  // Gate model, written from the sequencer rules
  typedef struct {
    bit open;
    bit ipv_valid;
    bit [2:0] ipv;
    longint interval;
    longint octets;
  } entry_t;

  typedef struct {
    bit enable;
    bit [4:0] admin_state;
    int admin_len;
    longint admin_cycle;
    longint admin_base;
    entry_t admin_list[ENTRIES];
    bit running;
    entry_t oper_list[ENTRIES];
    int oper_len;
    longint oper_cycle;
    longint start;
    int index;
    bit pending;
    bit known;
    longint change;
    bit next_valid;
    longint next_time;
    int next_kind;
    bit [4:0] state;
    bit hold;
    bit invalid_en;
    bit octets_en;
    bit invalid_latch;
    bit octets_latch;
    bit octets_limited;
    longint octets_left;
  } gate_t;

  localparam int KIND_ENTRY = 0;
  localparam int KIND_CYCLE = 1;
  localparam int KIND_SWITCH = 2;

  gate_t gates[GATES];

  function automatic bit [4:0] entry_state(entry_t e);
    return {e.ipv, e.ipv_valid, e.open};
  endfunction

  function automatic longint at_least_min(longint value);
    return value < MIN_INTERVAL ? MIN_INTERVAL : value;
  endfunction

  // Next event of a running list after its current entry, which began at t
  function automatic void plan_next(ref gate_t g, input longint t);
    longint next = t + at_least_min(g.oper_list[g.index].interval);
    longint cycle_end = g.start + g.oper_cycle;
    bit fixed = g.pending && g.known;
    if (g.index + 1 < g.oper_len && next + MIN_INTERVAL <= cycle_end &&
        (!fixed || next + MIN_INTERVAL <= g.change)) begin
      g.next_kind = KIND_ENTRY;
      g.next_time = next;
    end else if (fixed && (g.change <= cycle_end || cycle_end + MIN_INTERVAL > g.change)) begin
      g.next_kind = KIND_SWITCH;
      g.next_time = g.change;
    end else if (g.pending && !g.known && cycle_end >= g.change) begin
      g.next_kind = KIND_SWITCH;
      g.next_time = cycle_end;
      g.change = cycle_end;
      g.known = 1;
    end else begin
      g.next_kind = KIND_CYCLE;
      g.next_time = cycle_end;
    end
    g.next_valid = 1;
  endfunction

  function automatic void gate_advance(int n, longint now);
    while (gates[n].next_valid && gates[n].next_time <= now) begin
      longint t = gates[n].next_time;
      gates[n].hold = 0;
      case (gates[n].next_kind)
        KIND_ENTRY: gates[n].index++;
        KIND_CYCLE: begin
          gates[n].index = 0;
          gates[n].start = t;
        end
        default: begin
          gates[n].oper_list = gates[n].admin_list;
          gates[n].oper_len = gates[n].admin_len;
          gates[n].oper_cycle = gates[n].admin_cycle;
          gates[n].start = t;
          gates[n].index = 0;
          gates[n].running = 1;
          gates[n].pending = 0;
          gates[n].known = 0;
        end
      endcase
      gates[n].state = entry_state(gates[n].oper_list[gates[n].index]);
      gates[n].octets_left = gates[n].oper_list[gates[n].index].octets;
      gates[n].octets_limited = gates[n].octets_left != 0;
      plan_next(gates[n], t);
    end
  endfunction

  // Time step: every gate with a list or a change holds its state, a pending
  // change moves to max(B, R + setup), a running list starts over at R + setup
  longint model_cycle = -1;
  int steps_seen = 0;

  function automatic void gate_step(int n, longint request);
    longint a = request + SETUP_NS;
    gates[n].hold = gates[n].pending || gates[n].running;
    if (gates[n].pending) begin
      gates[n].change = (gates[n].admin_base >= a) ? gates[n].admin_base : a;
      gates[n].known = 1;
      gates[n].next_valid = 1;
      gates[n].next_kind = KIND_SWITCH;
      gates[n].next_time = gates[n].change;
    end else if (gates[n].running) begin
      gates[n].next_valid = 1;
      gates[n].next_kind = KIND_CYCLE;
      gates[n].next_time = a;
    end
  endfunction

  // Look for a step once per cycle, before any gate advances in that cycle
  function automatic void step_check();
    longint now = ns_of(ptp_time);
    if (longint'(cycle) == model_cycle) return;
    if (model_cycle >= 0 && step_line[LEAD-1]) begin
      steps_seen++;
      for (int n = 0; n < GATES; n++) gate_step(n, ns_of(ptp_lead_time));
    end
    model_cycle = longint'(cycle);
  endfunction

  // A change requested with the lead time R
  function automatic void gate_change(int n, longint request);
    longint a = request + SETUP_NS;
    bit ahead = gates[n].admin_base >= a;
    gates[n].pending = 1;
    gates[n].enable  = 1;
    gates[n].change  = ahead ? gates[n].admin_base : a;
    gates[n].known   = ahead || !gates[n].running;
    if (!gates[n].running) begin
      gates[n].next_valid = 1;
      gates[n].next_kind  = KIND_SWITCH;
      gates[n].next_time  = gates[n].change;
    end else if (gates[n].known && gates[n].next_time + MIN_INTERVAL > gates[n].change) begin
      gates[n].next_kind = KIND_SWITCH;
      gates[n].next_time = gates[n].change;
    end else if (!gates[n].known && gates[n].next_kind == KIND_CYCLE &&
                 gates[n].next_time >= a) begin
      gates[n].next_kind = KIND_SWITCH;
      gates[n].change = gates[n].next_time;
      gates[n].known = 1;
    end
  endfunction

  // Gate states seen by a header of each cycle, for the every-cycle compare
  bit [4:0] model_states[4][GATES];
  bit gate_compare = 0;
  int gate_compares;

  always @(posedge clk) begin
    if (rst_n && psfp_init_done) begin
      automatic longint now = ns_of(ptp_time);
      step_check();
      for (int n = 0; n < GATES; n++) begin
        gate_advance(n, now);
        model_states[cycle%4][n] = gates[n].running ? gates[n].state : gates[n].admin_state;
      end
      if (gate_compare && cycle >= 2) begin
        for (int n = 0; n < GATES; n++) begin
          automatic logic [4:0] seen = u_psfp.gate_state[n*5+:5];
          if (seen !== model_states[(cycle-2)%4][n]) begin
            check(0, $sformatf("gate %0d state %b, model %b", n, seen, model_states[(cycle-2)%4][n]
                  ));
          end
        end
        gate_compares++;
      end
    end
  end

  task automatic gate_list_write(int n, int len, longint cycle_time, longint base);
    for (int e = 0; e < ENTRIES; e++) begin
      entry_t en;
      bit [127:0] d = '0;
      en.open = $urandom_range(1);
      en.ipv_valid = $urandom_range(1);
      en.ipv = 3'($urandom);
      en.interval = ($urandom_range(4) == 0) ? $urandom_range(2047, 100) :
          $urandom_range(6000, 2048);
      en.octets = ($urandom_range(1) == 0) ? 0 : $urandom_range(2500, 100);
      d[4:0] = entry_state(en);
      d[32+:30] = 30'(en.interval);
      d[LIST_OCTETS_LSB+:29] = 29'(en.octets);
      if (e < len) begin
        tbl_write(WTS_TBL_SGATE_LIST, n * ENTRIES + e, d);
        gates[n].admin_list[e] = en;
      end
    end
    gates[n].admin_len   = len;
    gates[n].admin_cycle = cycle_time;
    gates[n].admin_base  = base;
    reg_write(n, REG_ADMIN_LIST_LEN, len);
    reg_write(n, REG_ADMIN_CYCLE_TIME, 32'(cycle_time));
    reg_write(n, REG_ADMIN_BASE_NS, 32'(base % NS_PER_SEC));
    reg_write(n, REG_ADMIN_BASE_SEC_LO, 32'(base / NS_PER_SEC));
    reg_write(n, REG_ADMIN_BASE_SEC_HI, 0);
  endtask

  task automatic gate_request(int n);
    bit [31:0] rdata;
    bit err;
    reg_op(1, n, REG_CTRL, 32'h3, rdata, err);
    check(!err, $sformatf("gate %0d change accepted", n));
    gate_change(n, request_lead);
  endtask

  // Header and end token driver, one header per slot and its end in the same slot
  typedef struct {
    int stream;
    int handle;
    bit [2:0] pcp;
    bit dei;
    int len;
    bit fcs;
    bit passed;
  } frame_t;

  frame_t frames[$];
  bit [3:0] stream_tag[NUM_STREAMS];
  bit [WTS_SF_W-1:0] exp_sf[$];
  int handle_gate[1024];

  function automatic bit [WTS_PH_W-1:0] header(frame_t f);
    bit [WTS_PH_W-1:0] ph = '0;
    ph[WTS_PH_STREAM_LSB+:5] = 5'(f.stream);
    ph[WTS_PH_TAG_LSB+:4] = stream_tag[f.stream];
    ph[WTS_PH_PCP_LSB+:3] = f.pcp;
    ph[WTS_PH_DEI_LSB] = f.dei;
    ph[WTS_PH_SID_HIT_LSB] = 1'b1;
    ph[WTS_PH_HANDLE_LSB+:10] = 10'(f.handle);
    return ph;
  endfunction

  function automatic bit [WTS_END_W-1:0] end_token(frame_t f);
    bit [WTS_END_W-1:0] t = '0;
    t[WTS_END_STREAM_LSB+:5] = 5'(f.stream);
    t[WTS_END_TAG_LSB+:4] = stream_tag[f.stream];
    t[WTS_END_LEN_LSB+:11] = 11'(f.len);
    t[WTS_END_FCS_LSB] = f.fcs;
    return t;
  endfunction

  // Gate test traffic: the expected filter result from the gate model
  int gate_headers = 0;
  int gate_closed_seen = 0;
  int gate_ipv_seen = 0;
  bit gate_traffic = 0;
  bit meter_traffic = 0;

  // Closing counts, and the expected end records of the gate traffic
  int focus_handles[$];
  int invalid_closes = 0;
  int octets_closes = 0;
  int octets_drops = 0;
  int octets_charged = 0;
  bit [1:0] exp_end[$];
  bit gate_end_check = 0;

  // Octet budget of the running interval, a gate without a list has none
  function automatic bit octets_exceeded(int n, int len);
    return gates[n].running && gates[n].octets_limited && len > gates[n].octets_left;
  endfunction

  task automatic gate_drive();
    if (rst_n && psfp_init_done && (gate_traffic || frames.size() != 0)) begin
      if (rx_slot_first && gate_traffic) begin
        frame_t f;
        bit [WTS_SF_W-1:0] sf = '0;
        bit [4:0] st;
        int n;
        f.stream = $urandom_range(NUM_STREAMS - 1);
        f.handle = (focus_handles.size() != 0 && $urandom_range(1) == 0) ?
            focus_handles[$urandom_range(focus_handles.size() - 1)] : $urandom_range(63);
        f.pcp = 3'($urandom);
        f.dei = 0;
        f.len = $urandom_range(600, 60);
        f.fcs = 0;
        n = handle_gate[f.handle];
        step_check();
        gate_advance(n, ns_of(ptp_time));
        st = gates[n].running ? gates[n].state : gates[n].admin_state;
        if (gates[n].invalid_latch || gates[n].octets_latch) st[0] = 0;
        sf[WTS_SF_PASS_LSB] = st[0];
        sf[WTS_SF_REASON_LSB+:5] = st[0] ? WTS_DROP_NONE : WTS_DROP_PSFP_GATE;
        sf[WTS_SF_IPV_VALID_LSB] = st[0] && st[1];
        sf[WTS_SF_IPV_LSB+:3] = (st[0] && st[1]) ? st[4:2] : 3'd0;
        if (!st[0]) gate_closed_seen++;
        if (st[0] && st[1]) gate_ipv_seen++;

        // Mark a closed gate for good when its invalid receive closing is on
        if (!st[0] && gates[n].invalid_en && !gates[n].invalid_latch) begin
          gates[n].invalid_latch = 1;
          invalid_closes++;
        end
        f.passed = st[0];
        exp_sf.push_back(sf);
        prs_ph <= header(f);
        prs_ph_valid <= 1'b1;
        frames.push_back(f);
        gate_headers++;
      end else if (!rx_slot_first && frames.size() != 0) begin
        frame_t f = frames.pop_front();
        int n = handle_gate[f.handle];
        bit good = f.passed;

        // Charge the frame to the interval its end token meets
        step_check();
        gate_advance(n, ns_of(ptp_time));
        if (f.passed) begin
          if (octets_exceeded(n, f.len)) begin
            good = 0;
            octets_drops++;
            if (gates[n].octets_en && !gates[n].octets_latch) begin
              gates[n].octets_latch = 1;
              octets_closes++;
            end
          end else if (gates[n].running && gates[n].octets_limited) begin
            gates[n].octets_left -= f.len;
            octets_charged++;
          end
        end
        exp_end.push_back({good, f.passed});
        prs_end <= end_token(f);
        prs_end_valid <= 1'b1;
        stream_tag[f.stream]++;
      end
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && psfp_sf_valid) begin
      if (exp_sf.size() == 0) check(0, "psfp_sf without a header");
      else begin
        automatic bit [WTS_SF_W-1:0] e = exp_sf.pop_front();
        if (psfp_sf !== e) check(0, $sformatf("psfp_sf %h, model %h", psfp_sf, e));
        else check(1, "psfp_sf");
      end
    end
  end

  // End records of the gate traffic: good, or dropped by the stream gate
  always @(posedge clk) begin
    if (rst_n && psfp_end_valid && gate_end_check) begin
      if (exp_end.size() == 0) check(0, "psfp_end without an end token");
      else begin
        automatic bit [1:0] e = exp_end.pop_front();
        automatic bit [4:0] reason = e[1] ? WTS_DROP_NONE : WTS_DROP_PSFP_GATE;
        if (psfp_end[WTS_END_GOOD_LSB] !== e[1] || psfp_end[WTS_END_REASON_LSB+:5] !== reason) begin
          check(0, $sformatf("psfp_end good %0d reason %0d, model %0d %0d (header %s)",
                             psfp_end[WTS_END_GOOD_LSB], psfp_end[WTS_END_REASON_LSB+:5], e[1],
                             reason, e[0] ? "passed" : "closed"));
        end else check(1, "psfp_end");
      end
    end
  end

  // Random time base rate within 200 ppm, changed every few hundred cycles
  bit rate_wander = 0;

  always @(posedge clk) begin
    if (rate_wander && $urandom_range(299) == 0) begin
      automatic longint nominal = 64'h2_AAAA_AAAB;
      automatic longint ppm = longint'($urandom_range(400)) - 200;
      addend <= nominal + (nominal * ppm) / 1000000;
    end
  end

  task automatic gates_run(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // Stop headers and the compare while a register write changes a gate state
  task automatic gates_pause(bit pause);
    if (pause) begin
      gate_traffic = 0;
      repeat (8) @(negedge clk);
      gate_compare = 0;
    end else begin
      repeat (4) @(negedge clk);
      gate_compare = 1;
      gate_traffic = 1;
    end
  endtask

  // Read an admin or operational list back against the model
  task automatic list_compare(int n, bit oper);
    bit [127:0] rdata;
    int len = oper ? gates[n].oper_len : gates[n].admin_len;
    for (int e = 0; e < len; e++) begin
      entry_t en = oper ? gates[n].oper_list[e] : gates[n].admin_list[e];
      tbl_read(WTS_TBL_SGATE_LIST, (oper ? 16'h8000 : 0) + n * ENTRIES + e, rdata);
      check(rdata[4:0] == entry_state(en) && rdata[32+:30] == 30'(en.interval) &&
            rdata[LIST_OCTETS_LSB+:29] == 29'(en.octets), $sformatf(
            "gate %0d %s entry %0d reads %h %0d %0d, model %h %0d %0d", n,
            oper ? "operational" : "admin", e, rdata[4:0], rdata[32+:30],
            rdata[LIST_OCTETS_LSB+:29], entry_state(en), en.interval, en.octets));
    end
  endtask

  // Register reads to gates whose first change is pending, with reads issued
  // back to back across each change time so that one meets the switch itself
  localparam int FIRST_GATE = 24;
  localparam int FIRST_GATES = 8;
  localparam longint FIRST_SPACING = 4000;
  localparam longint FIRST_WINDOW = 150;

  task automatic test_first_change_reads();
    bit [31:0] rdata;
    longint first_base;
    int reads = 0;
    $display("sgate: register reads while the first change of a gate is pending");

    // Close the idle gates, so the switch to the list is visible
    gates_pause(1);
    for (int n = FIRST_GATE; n < FIRST_GATE + FIRST_GATES; n++) begin
      reg_write(n, REG_ADMIN_STATE, 0);
      gates[n].admin_state = 0;
    end
    gates_pause(0);

    // Request the changes, spaced apart
    first_base = ns_of(ptp_time) + 60000;
    for (int n = FIRST_GATE; n < FIRST_GATE + FIRST_GATES; n++) begin
      gate_list_write(n, $urandom_range(8, 1), $urandom_range(20000, 6000),
                      first_base + (n - FIRST_GATE) * FIRST_SPACING);
      gate_request(n);
      reg_read(n, REG_STATUS, rdata);
      check(rdata[2:0] == 3'b101, $sformatf(
            "gate %0d status %b after its first change request, expected pending and known",
            n, rdata[3:0]));
    end

    // Read STATUS continuously around every change time
    for (int n = FIRST_GATE; n < FIRST_GATE + FIRST_GATES; n++) begin
      longint change = gates[n].change;
      check(gates[n].pending && !gates[n].running, $sformatf(
            "gate %0d change still ahead when its reads start", n));
      while (ns_of(ptp_time) < change - FIRST_WINDOW) @(negedge clk);
      while (ns_of(ptp_time) < change + FIRST_WINDOW) begin
        reg_read(n, REG_STATUS, rdata);
        reads++;
      end
      gates_run(20);
      reg_read(n, REG_STATUS, rdata);
      check(rdata[1:0] == 2'b10 && gates[n].running, $sformatf(
            "gate %0d status %b after its change time, expected the list running", n, rdata[3:0]));
      reg_read(n, REG_OPER_LIST_LEN, rdata);
      check(rdata[5:0] == 6'(gates[n].oper_len), $sformatf(
            "gate %0d operational length %0d, model %0d", n, rdata[5:0], gates[n].oper_len));
    end
    $display("sgate: %0d status reads across %0d first changes", reads, FIRST_GATES);
  endtask

  // Steps forward, backward, with changes pending, and one too small to count
  task automatic test_steps();
    bit [31:0] rdata;
    longint now;
    int running_gate = -1;
    int steps_before = steps_seen;
    $display("sgate: time steps hold the gates and re-anchor their lists");
    for (int n = 0; n < 16; n++) begin
      if (running_gate < 0 && gates[n].running && !gates[n].pending) running_gate = n;
    end
    check(running_gate >= 0, "a gate runs a list before the steps");

    // Forward step, the hold shows in STATUS and the restart in CHANGE_TIME
    time_step(30000);
    gates_run(100);
    reg_read(running_gate, REG_STATUS, rdata);
    check(rdata[4] && rdata[1], $sformatf(
          "gate %0d status %b while held after a step", running_gate, rdata[4:0]));
    reg_read(running_gate, REG_CHANGE_TIME_NS, rdata);
    check(gates[running_gate].next_kind == KIND_CYCLE &&
          longint'(rdata) == gates[running_gate].next_time % NS_PER_SEC, $sformatf(
          "gate %0d restart time %0d, model %0d", running_gate, rdata,
          gates[running_gate].next_time % NS_PER_SEC));
    gates_run(4000);
    reg_read(running_gate, REG_STATUS, rdata);
    check(!rdata[4], $sformatf("gate %0d hold over after its restart", running_gate));

    // Backward step while lists run
    time_step(-50000);
    gates_run(4000);

    // Changes pending on idle and running gates, bases ahead and behind
    now = ns_of(ptp_time);
    gate_list_write(40, 5, 12000, now + 150000);
    gate_request(40);
    gate_list_write(41, 3, 9000, now + 20000);
    gate_request(41);
    gate_list_write(3, 4, 15000, now + 120000);
    gate_request(3);
    gate_list_write(5, 6, 25000, now - 70000);
    gate_request(5);
    gates_run(300);
    time_step(60000);
    gates_run(100);
    reg_read(41, REG_STATUS, rdata);
    check(rdata[2:0] == 3'b101 && rdata[4], $sformatf("gate 41 status %b after the step", rdata[4:0]));
    reg_read(41, REG_CHANGE_TIME_NS, rdata);
    check(longint'(rdata) == gates[41].change % NS_PER_SEC, $sformatf(
          "gate 41 change time %0d, model %0d", rdata, gates[41].change % NS_PER_SEC));
    gates_run(6000);
    for (int n = 0; n < 16; n++) begin
      reg_read(n, REG_STATUS, rdata);
      check(rdata[1] == gates[n].running && rdata[0] == gates[n].pending &&
            rdata[4] == gates[n].hold, $sformatf(
            "gate %0d status %b after the steps, model hold %0b", n, rdata[4:0], gates[n].hold));
    end

    // An advance below one increment is a step too
    time_step(5);
    gates_run(4000);

    // Backward steps of 1 ns, half a cycle time and 1 s while the gate is open
    step_while_open(running_gate, -1);
    step_while_open(running_gate, -(gates[running_gate].oper_cycle / 2));
    step_while_open(running_gate, -NS_PER_SEC);

    // Forward step across the change time of a pending change
    now = ns_of(ptp_time);
    gate_list_write(42, 4, 10000, now + 20000);
    gate_request(42);
    gates_run(300);
    time_step(40000);
    gates_run(100);
    reg_read(42, REG_CHANGE_TIME_NS, rdata);
    check(gates[42].pending && longint'(rdata) == gates[42].change % NS_PER_SEC &&
          gates[42].change > now + 40000, $sformatf(
          "gate 42 change time %0d after the forward step, model %0d", rdata,
          gates[42].change % NS_PER_SEC));
    gates_run(6000);
    check(gates[42].running && !gates[42].pending, "gate 42 runs its new list");
    check(steps_seen == steps_before + 8, $sformatf("%0d steps seen, 8 expected",
                                                    steps_seen - steps_before));
  endtask

  // Step while the model shows the gate open, then check the restart
  task automatic step_while_open(int n, longint amount);
    bit [31:0] rdata;
    int waited = 0;
    while (!(gates[n].running && !gates[n].hold && gates[n].state[0]) && waited < 100000) begin
      gates_run(1);
      waited++;
    end
    check(waited < 100000, $sformatf("gate %0d opens before the step of %0d ns", n, amount));
    time_step(amount);
    gates_run(100);
    reg_read(n, REG_STATUS, rdata);
    check(rdata[4] && gates[n].hold, $sformatf(
          "gate %0d status %b after a step of %0d ns, model hold %0b", n, rdata[4:0], amount,
          gates[n].hold));
    gates_run(4000);
    reg_read(n, REG_STATUS, rdata);
    check(!rdata[4] && !gates[n].hold, $sformatf(
          "gate %0d hold over after the step of %0d ns", n, amount));
  endtask

  // Gate closing: invalid receive and octets exceeded, with lists running
  localparam int CLOSE_GATE = 48;
  localparam int CLOSE_GATES = 8;

  task automatic close_status_compare(string when);
    bit [31:0] rdata;
    for (int n = CLOSE_GATE; n < CLOSE_GATE + CLOSE_GATES; n++) begin
      reg_read(n, REG_CLOSE_STATUS, rdata);
      check(rdata[1:0] == {gates[n].octets_latch, gates[n].invalid_latch}, $sformatf(
            "gate %0d closing status %b %s, model %b", n, rdata[1:0], when,
            {gates[n].octets_latch, gates[n].invalid_latch}));
      reg_read(n, REG_OPER_STATE, rdata);
      if (gates[n].octets_latch || gates[n].invalid_latch) begin
        check(!rdata[0], $sformatf("gate %0d shows closed while latched", n));
      end
    end
  endtask

  task automatic test_close();
    bit [31:0] rdata;
    longint now;
    int invalid_before = invalid_closes;
    int octets_before = octets_closes;
    $display("sgate: gate closing on invalid receive and on octets exceeded");

    // Enables: invalid receive, octets, both, none
    gates_pause(1);
    for (int n = CLOSE_GATE; n < CLOSE_GATE + CLOSE_GATES; n++) begin
      bit [1:0] en = 2'(n % 4);
      reg_write(n, REG_CLOSE_CTRL, en);
      gates[n].invalid_en = en[CLOSE_INVALID_RX];
      gates[n].octets_en  = en[CLOSE_OCTETS];
      reg_read(n, REG_CLOSE_CTRL, rdata);
      check(rdata == 32'(en), $sformatf("gate %0d closing enables read %h", n, rdata));
    end
    for (int h = 0; h < GATES; h++) begin
      if (handle_gate[h] >= CLOSE_GATE && handle_gate[h] < CLOSE_GATE + CLOSE_GATES) begin
        focus_handles.push_back(h);
      end
    end
    gates_pause(0);

    // Lists with octet limits on every gate
    now = ns_of(ptp_time);
    for (int n = CLOSE_GATE; n < CLOSE_GATE + CLOSE_GATES; n++) begin
      gate_list_write(n, $urandom_range(6, 2), $urandom_range(20000, 8000),
                      now + $urandom_range(30000, 10000));
      gate_request(n);
    end
    gates_run(30000);
    close_status_compare("after the first lists");

    // Clear the latches and let them close again
    repeat (3) begin
      gates_pause(1);
      for (int n = CLOSE_GATE; n < CLOSE_GATE + CLOSE_GATES; n++) begin
        reg_write(n, REG_CLOSE_STATUS, 32'h3);
        gates[n].invalid_latch = 0;
        gates[n].octets_latch  = 0;
      end
      close_status_compare("after the clear");
      gates_pause(0);
      gates_run(12000);
      close_status_compare("after more traffic");
    end

    // Switch the closing off and clear, so later steps see plain gates
    gates_pause(1);
    for (int n = CLOSE_GATE; n < CLOSE_GATE + CLOSE_GATES; n++) begin
      reg_write(n, REG_CLOSE_CTRL, 0);
      reg_write(n, REG_CLOSE_STATUS, 32'h3);
      gates[n].invalid_en = 0;
      gates[n].octets_en = 0;
      gates[n].invalid_latch = 0;
      gates[n].octets_latch = 0;
    end
    gates_pause(0);
    focus_handles.delete();
    $display("sgate: %0d invalid receive closings, %0d octet closings, %0d octet drops",
             invalid_closes - invalid_before, octets_closes - octets_before, octets_drops);
    check(invalid_closes - invalid_before > 3 && octets_closes - octets_before > 3,
          "both closings seen");
  endtask

  task automatic test_sgate();
    bit [31:0] rdata;
    bit err;
    bit [127:0] tdata;
    bit [3:0] status;
    longint now;
    $display("sgate: 64 filters, each on its own gate");
    for (int h = 0; h < GATES; h++) begin
      handle_gate[h] = (h * 5) % GATES;
      filter_install(h, 1, handle_gate[h], 0, 0);
    end
    rate_wander  = 1;
    gate_compare = 1;
    gate_end_check = 1;
    gate_traffic = 1;

    $display("sgate: admin states and IPV without a list");
    gates_pause(1);
    for (int n = 0; n < 8; n++) begin
      bit [4:0] st = 5'($urandom);
      reg_write(n, REG_ADMIN_STATE, st);
      gates[n].admin_state = st;
      reg_read(n, REG_ADMIN_STATE, rdata);
      check(rdata[4:0] == st, "admin state reads back");
    end
    gates_pause(0);
    gates_run(200);

    $display("sgate: lists with base times in the future, past and running");
    for (int n = 0; n < 16; n++) begin
      int len = $urandom_range(ENTRIES, 1);
      longint cycle_time = $urandom_range(40000, 4096);
      now = ns_of(ptp_time);
      gate_list_write(n, len, cycle_time, (n % 3 == 0) ? now - $urandom_range(100000
                      ) : now + $urandom_range(60000, 6000));
      gate_request(n);
    end
    gates_run(30000);
    for (int n = 0; n < 16; n++) begin
      reg_read(n, REG_STATUS, rdata);
      check(rdata[1] == gates[n].running && rdata[0] == gates[n].pending, $sformatf(
            "gate %0d status %b, model running %0d pending %0d",
            n,
            rdata[3:0],
            gates[n].running,
            gates[n].pending
            ));
    end

    $display("sgate: changes while running, truncation and next-boundary rule");
    for (int n = 0; n < 16; n++) begin
      int len = $urandom_range(ENTRIES, 1);
      now = ns_of(ptp_time);
      gate_list_write(n, len, $urandom_range(30000, 3000), (n % 2 == 0) ? now - $urandom_range(50000
                      ) : now + $urandom_range(40000, 5000));
      gate_request(n);
    end
    gates_run(20000);

    $display("sgate: admin list reads back after the switchover, operational list too");
    for (int n = 0; n < 4; n++) begin
      list_compare(n, 0);
      list_compare(n, 1);
    end

    $display("sgate: refused change, write while pending, bad requests");
    now = ns_of(ptp_time);
    gate_list_write(20, 4, 10000, now + 200000);
    gate_request(20);
    reg_op(1, 20, REG_CTRL, 32'h3, rdata, err);
    check(err, "second change while pending is refused");
    tbl_op(WTS_TBL_SGATE_LIST, WTS_TBL_OP_WRITE, 20 * ENTRIES, '0, tdata, status);
    check(status == WTS_TBL_BAD_OP, "admin list write while pending answers BAD_OP");
    reg_write(21, REG_ADMIN_LIST_LEN, 0);
    reg_op(1, 21, REG_CTRL, 32'h3, rdata, err);
    check(err, "change with an empty list is refused");
    tbl_op(WTS_TBL_SGATE_LIST, WTS_TBL_OP_WRITE, 16'h8000, '0, tdata, status);
    check(status == WTS_TBL_BAD_OP, "operational list write answers BAD_OP");
    tbl_op(WTS_TBL_SGATE_LIST, WTS_TBL_OP_READ, 16'h0800, '0, tdata, status);
    check(status == WTS_TBL_BAD_INDEX, "index above the gates answers BAD_INDEX");
    reg_op(0, GATES, 0, 0, rdata, err);
    check(err, "register above the gates answers SLVERR");
    reg_op(0, 0, REG_CLOSE_STATUS + 2, 0, rdata, err);
    check(err, "unaligned gate register answers SLVERR");
    gates_run(2000);

    test_first_change_reads();

    test_close();

    test_steps();

    $display("sgate: disable returns to the admin state");
    gates_pause(1);
    for (int n = 0; n < 4; n++) begin
      reg_write(n, REG_CTRL, 0);
      gates[n].running = 0;
      gates[n].pending = 0;
      gates[n].known = 0;
      gates[n].next_valid = 0;
      gates[n].hold = 0;
      gates[n].enable = 0;
      reg_read(n, REG_OPER_STATE, rdata);
      check(rdata[4:0] == gates[n].admin_state, "operational state shows the admin state");
    end
    gates_pause(0);
    gates_run(3000);
    gate_traffic = 0;
    gates_run(20);
    rate_wander = 0;
    $display("sgate: %0d headers, %0d closed, %0d with IPV, %0d cycles of gate states compared",
             gate_headers, gate_closed_seen, gate_ipv_seen, gate_compares);
    check(gate_closed_seen > 100 && gate_ipv_seen > 100, "both gate outcomes seen");
    check(octets_drops > 20 && octets_charged > 100, $sformatf(
          "octet limits met, %0d frames charged, %0d dropped", octets_charged, octets_drops));
    check(exp_end.size() == 0, $sformatf("%0d end records missing", exp_end.size()));
  endtask

  // A first change whose base time lies 20 s ahead. The time base runs at
  // 1 ms a cycle, so the far switch is loaded again at a change of the
  // seconds and must still take effect in the cycle the model gives.
  localparam int FAR_GATE = 9;
  localparam longint FAR_AHEAD = 64'd20_000_000_123;
  localparam longint FAST_ADDEND = 64'd1_000_000 << 32;

  task automatic test_sgate_far();
    longint base;
    int far_cycles = 0;
    int far_loads = 0;
    bit far_prev = 0;
    $display("sgate_far: first change of gate %0d with its base time 20 s ahead", FAR_GATE);
    reg_write(FAR_GATE, REG_ADMIN_STATE, 0);
    gates[FAR_GATE].admin_state = 0;
    gates_run(20);
    gate_compare = 1;

    // Write a list of two entries of 300 ms in a cycle of 900 ms
    for (int e = 0; e < 2; e++) begin
      entry_t en;
      bit [127:0] d = '0;
      en.open = (e == 0);
      en.ipv_valid = 0;
      en.ipv = 3'd0;
      en.interval = 300_000_000;
      en.octets = 0;
      d[4:0] = entry_state(en);
      d[32+:30] = 30'(en.interval);
      tbl_write(WTS_TBL_SGATE_LIST, FAR_GATE * ENTRIES + e, d);
      gates[FAR_GATE].admin_list[e] = en;
    end
    base = ns_of(ptp_time) + FAR_AHEAD;
    gates[FAR_GATE].admin_len   = 2;
    gates[FAR_GATE].admin_cycle = 900_000_000;
    gates[FAR_GATE].admin_base  = base;
    reg_write(FAR_GATE, REG_ADMIN_LIST_LEN, 2);
    reg_write(FAR_GATE, REG_ADMIN_CYCLE_TIME, 32'd900_000_000);
    reg_write(FAR_GATE, REG_ADMIN_BASE_NS, 32'(base % NS_PER_SEC));
    reg_write(FAR_GATE, REG_ADMIN_BASE_SEC_LO, 32'(base / NS_PER_SEC));
    reg_write(FAR_GATE, REG_ADMIN_BASE_SEC_HI, 0);
    gate_request(FAR_GATE);

    // Run the time base fast through the change and two list cycles
    @(negedge clk);
    addend = FAST_ADDEND;
    while (ns_of(ptp_time) < base + 64'd2_000_000_000) begin
      @(negedge clk);
      if (u_psfp.u_gate.far_q[FAR_GATE]) far_cycles++;
      if (far_prev && !u_psfp.u_gate.far_q[FAR_GATE]) far_loads++;
      far_prev = u_psfp.u_gate.far_q[FAR_GATE];
    end
    addend = 64'h2_AAAA_AAAB;
    gates_run(200);
    $display("sgate_far: far for %0d cycles, near after %0d reloads, %0d cycles compared",
             far_cycles, far_loads, gate_compares);
    check(far_cycles > 10000 && far_loads == 1, "far switch waited and was loaded near once");
    check(gates[FAR_GATE].running && !gates[FAR_GATE].pending, "far change took place");
  endtask

  // Steps closer together than one re-anchor pass, on idle gates
  task automatic step_series(int count, int spacing_min, int spacing_max);
    for (int k = 0; k < count; k++) begin
      time_step(1000);
      gates_run($urandom_range(spacing_max, spacing_min));
    end
  endtask

  task automatic test_sgate_steps();
    int steps_before = steps_seen;
    $display("sgate_steps: three steps of 1 us, 350 cycles apart, no gate enabled");
    step_series(3, 350, 350);
    gates_run(1000);
    check(u_psfp.u_gate.hold_q == '0, "every gate re-anchored after the last step");

    $display("sgate_steps: twenty steps 1 to 400 cycles apart");
    step_series(20, 1, 400);
    gates_run(1000);
    check(u_psfp.u_gate.hold_q == '0, "every gate re-anchored after the last step");
    check(steps_seen == steps_before + 23, $sformatf("%0d steps seen, 23 expected",
                                                     steps_seen - steps_before));
  endtask

  initial begin
    string test_name;
    int seed;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    if (!$value$plusargs("test=%s", test_name)) test_name = "sgate";
    void'($urandom(seed));
    $display("tb_wts_psfp: test %s, seed %0d", test_name, seed);
    addend = 64'h2_AAAA_AAAB;
    gate_compares = 0;
    start_time = '{64'h5EED_0000 + longint'($urandom_range(1000)), $urandom_range(999_000_000), 0};
    foreach (gates[n]) begin
      gates[n] = '{default: 0};
      gates[n].admin_state = 5'b00001;
    end
    repeat (5) @(negedge clk);
    rst_n <= 1'b1;
    wait (psfp_init_done);
    $display("init sweep done at cycle %0d", cycle);
    if (test_name == "sgate") test_sgate();
    if (test_name == "meter") test_meter();
    if (test_name == "sgate_far") test_sgate_far();
    if (test_name == "sgate_steps") test_sgate_steps();
    repeat (20) @(negedge clk);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  // Meter model: refreshes in the second cycle of every slot, and every frame
  // or table request placed after the refresh it follows
  typedef struct {
    longint cir;
    longint eir;
    longint cbs;
    longint ebs;
    bit coupling;
    bit aware;
    bit drop_yellow;
    bit mark_red_en;
    longint c;
    longint e;
    bit mark_red;
  } meter_t;

  typedef struct {
    int kind;
    int meter;
    int len;
    bit dei;
    bit metered;
    bit fcs;
    int handle;
    bit [127:0] data;
  } meter_op_t;

  localparam int OP_FRAME = 0;
  localparam int OP_READ_STATE = 1;
  localparam int OP_WRITE_CONFIG = 2;
  localparam int OP_WRITE_STATE = 3;
  localparam int MODEL_DELAY = 12;

  meter_t meters[METERS];
  int scan_count;
  int refresh_at[longint];
  meter_op_t op_at[longint];
  int handle_meter[1024];
  bit handle_metered[1024];
  bit [WTS_END_W-1:0] got_end[$];
  bit [WTS_PSFPS_W-1:0] got_stat[$];
  int colors[3];
  int meter_frames = 0;

  function automatic void meter_refresh(int m);
    longint cbs_units = meters[m].cbs << 10;
    longint ebs_units = meters[m].ebs << 10;
    longint c_sum = meters[m].c + meters[m].cir;
    longint overflow = 0;
    longint e_sum;
    if (c_sum > cbs_units) begin
      overflow = c_sum - cbs_units;
      c_sum = cbs_units;
    end
    e_sum = meters[m].e + meters[m].eir + (meters[m].coupling ? overflow : 0);
    meters[m].c = c_sum;
    meters[m].e = (e_sum > ebs_units) ? ebs_units : e_sum;
  endfunction

  // Color one frame, 0 green, 1 yellow, 2 red, and return whether it drops
  function automatic bit meter_frame(int m, int len, bit dei);
    longint length_units = longint'(len + 4) << 10;
    int color;
    if (meters[m].mark_red) color = 2;
    else if (!(meters[m].aware && dei) && length_units <= meters[m].c) color = 0;
    else if (length_units <= meters[m].e) color = 1;
    else color = 2;
    if (color == 0) meters[m].c -= length_units;
    if (color == 1) meters[m].e -= length_units;
    if (color == 2 && meters[m].mark_red_en) meters[m].mark_red = 1;
    colors[color]++;
    return color == 2 || (color == 1 && meters[m].drop_yellow);
  endfunction

  function automatic bit [127:0] meter_config_data(meter_t m);
    bit [127:0] d = '0;
    d[31:0] = 32'(m.cir);
    d[63:32] = 32'(m.eir);
    d[64+:24] = 24'(m.cbs);
    d[88] = m.coupling;
    d[89] = m.aware;
    d[90] = m.drop_yellow;
    d[91] = m.mark_red_en;
    d[96+:24] = 24'(m.ebs);
    return d;
  endfunction

  task automatic meter_apply(meter_op_t op);
    case (op.kind)
      OP_FRAME: begin
        bit [WTS_END_W-1:0] rec;
        bit [WTS_PSFPS_W-1:0] st;
        bit drop = 0;
        if (op.metered && !op.fcs) drop = meter_frame(op.meter, op.len, op.dei);
        meter_frames++;
        if (got_end.size() == 0 || got_stat.size() == 0) begin
          check(0, "psfp_end or psfp_stat missing");
          return;
        end
        rec = got_end.pop_front();
        st  = got_stat.pop_front();
        check(
            rec[WTS_END_GOOD_LSB] == !drop && rec[WTS_END_REASON_LSB+:5] ==
              (drop ? WTS_DROP_PSFP_METER : WTS_DROP_NONE),
            $sformatf(
            "meter %0d frame of %0d bytes: good %0d reason %0d, model drop %0d",
            op.meter,
            op.len,
            rec[WTS_END_GOOD_LSB],
            rec[WTS_END_REASON_LSB+:5],
            drop
            ));
        check(
            st[WTS_PSFPS_FILTER_LSB+:10] == op.handle && st[WTS_PSFPS_METER_DROP_LSB] == drop &&
              st[WTS_PSFPS_PASS_LSB] == (!drop && !op.fcs),
            $sformatf("statistics of handle %0d: %h", op.handle, st));
      end
      OP_READ_STATE: begin
        check(
            op.data[33:0] == 34'(meters[op.meter].c) &&
              op.data[64+:34] == 34'(meters[op.meter].e) &&
              op.data[127] == meters[op.meter].mark_red,
            $sformatf(
            "meter %0d state c %0d e %0d red %0d, model %0d %0d %0d",
            op.meter,
            op.data[33:0],
            op.data[64+:34],
            op.data[127],
            meters[op.meter].c,
            meters[op.meter].e,
            meters[op.meter].mark_red
            ));
      end
      OP_WRITE_CONFIG: begin
        meters[op.meter].c = meters[op.meter].cbs << 10;
        meters[op.meter].e = meters[op.meter].ebs << 10;
        meters[op.meter].mark_red = 0;
      end
      default: begin
        meters[op.meter].c = op.data[33:0];
        meters[op.meter].e = op.data[64+:34];
        meters[op.meter].mark_red = op.data[127];
      end
    endcase
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      automatic longint key = longint'(cycle) - MODEL_DELAY;
      if (!rx_slot_first) begin
        refresh_at[cycle] = scan_count % METERS;
        scan_count++;
      end
      if (psfp_end_valid) got_end.push_back(psfp_end);
      if (psfp_stat_valid) got_stat.push_back(psfp_stat);
      if (refresh_at.exists(key)) begin
        meter_refresh(refresh_at[key]);
        refresh_at.delete(key);
      end
      if (op_at.exists(key)) begin
        meter_apply(op_at[key]);
        op_at.delete(key);
      end
    end else begin
      scan_count = 0;
    end
  end

  // Meter traffic: headers in the first cycle of a slot, ends in the second
  int meter_handles[$];
  int header_load = 100;
  int end_load = 100;
  int meter_pending = 0;
  frame_t open_frames[$];
  bit stream_open[NUM_STREAMS];

  task automatic meter_drive();
    if (rst_n && psfp_init_done && meter_traffic) begin
      if (rx_slot_first) begin
        if (meter_pending > 0 && $urandom_range(99) < header_load) begin
          frame_t f;
          int tries = 0;
          do begin
            f.stream = $urandom_range(NUM_STREAMS - 1);
            tries++;
          end while (stream_open[f.stream] && tries < 50);
          if (!stream_open[f.stream]) begin
            f.handle = meter_handles[$urandom_range(meter_handles.size()-1)];
            f.pcp = 3'($urandom);
            f.dei = $urandom_range(1);
            f.len = ($urandom_range(3) == 0) ? $urandom_range(1500, 1000) : $urandom_range(400, 60);
            f.fcs = $urandom_range(19) == 0;
            prs_ph <= header(f);
            prs_ph_valid <= 1'b1;
            exp_sf.push_back(WTS_SF_W'(1 << WTS_SF_PASS_LSB));
            stream_open[f.stream] = 1;
            open_frames.push_back(f);
            meter_pending--;
          end
        end
      end else if (open_frames.size() != 0 && $urandom_range(99) < end_load) begin
        int pick = (open_frames.size() > 1 && $urandom_range(3) == 0) ? 1 : 0;
        frame_t f = open_frames[pick];
        meter_op_t op;
        open_frames.delete(pick);
        stream_open[f.stream] = 0;
        prs_end <= end_token(f);
        prs_end_valid <= 1'b1;
        stream_tag[f.stream]++;
        op.kind = OP_FRAME;
        op.meter = handle_meter[f.handle];
        op.len = f.len;
        op.dei = f.dei;
        op.metered = handle_metered[f.handle];
        op.fcs = f.fcs;
        op.handle = f.handle;
        op_at[cycle+2] = op;
      end
    end
  endtask

  // One token driver for both tests
  always @(negedge clk) begin
    prs_ph_valid  <= 1'b0;
    prs_end_valid <= 1'b0;
    gate_drive();
    meter_drive();
  end

  task automatic meter_write(int m, meter_t config_value);
    meter_op_t op;
    meters[m] = config_value;
    tbl_write(WTS_TBL_METER, m, meter_config_data(config_value));
    op.kind = OP_WRITE_CONFIG;
    op.meter = m;
    op_at[ack_cycle-3] = op;
  endtask

  task automatic meter_state_write(int m, longint c, longint e, bit mark_red);
    meter_op_t op;
    op.kind = OP_WRITE_STATE;
    op.meter = m;
    op.data = '0;
    op.data[33:0] = 34'(c);
    op.data[64+:34] = 34'(e);
    op.data[127] = mark_red;
    tbl_write(WTS_TBL_METER, 16'h8000 + m, op.data);
    op_at[ack_cycle-3] = op;
  endtask

  task automatic meter_state_check(int m);
    meter_op_t op;
    bit [127:0] rdata;
    tbl_read(WTS_TBL_METER, 16'h8000 + m, rdata);
    op.kind = OP_READ_STATE;
    op.meter = m;
    op.data = rdata;
    op_at[ack_cycle-3] = op;
  endtask

  task automatic meter_drain();
    int guard = 0;
    while ((meter_pending > 0 || open_frames.size() != 0) && guard < 200000) begin
      @(negedge clk);
      guard++;
    end
    repeat (MODEL_DELAY + 10) @(negedge clk);
    check(got_end.size() == 0 && got_stat.size() == 0, "every end record compared");
  endtask

  function automatic meter_t random_meter();
    meter_t m = '{default: 0};
    m.cir = longint'($urandom_range(40000, 2000)) * 1024;
    m.eir = ($urandom_range(3) == 0) ? 0 : longint'($urandom_range(30000, 1000)) * 1024;
    m.cbs = $urandom_range(20000, 1600);
    m.ebs = ($urandom_range(4) == 0) ? 0 : $urandom_range(20000, 1600);
    m.coupling = $urandom_range(1);
    m.aware = $urandom_range(1);
    m.drop_yellow = $urandom_range(3) == 0;
    return m;
  endfunction

  task automatic test_meter();
    bit [127:0] rdata;
    bit [3:0] status;
    meter_t m;
    $display("meter: 24 filters on 12 meters, blind and aware, coupled and not");
    for (int h = 0; h < 24; h++) begin
      handle_meter[100+h]   = 3 + 2 * (h % 12);
      handle_metered[100+h] = (h != 23);
      filter_install(100 + h, 0, 0, handle_metered[100+h], handle_meter[100+h]);
      meter_handles.push_back(100 + h);
    end
    for (int k = 0; k < 12; k++) meter_write(3 + 2 * k, random_meter());
    tbl_read(WTS_TBL_METER, 5, rdata);
    check(rdata == meter_config_data(meters[5]), "meter configuration reads back");

    $display("meter: random lengths and arrival times");
    header_load = 70;
    end_load = 60;
    meter_pending = 3000;
    meter_traffic = 1;
    meter_drain();
    for (int k = 0; k < 12; k++) meter_state_check(3 + 2 * k);
    repeat (MODEL_DELAY + 4) @(negedge clk);
    $display("meter: %0d frames so far, green %0d, yellow %0d, red %0d", meter_frames, colors[0],
             colors[1], colors[2]);
    check(colors[0] > 100 && colors[1] > 100 && colors[2] > 100, "all three colors seen");

    $display("meter: end tokens in every slot to one meter, with table reads between");
    meter_handles = '{100};
    header_load = 100;
    end_load = 100;
    meter_pending = 1500;
    for (int r = 0; r < 6; r++) begin
      repeat (200) @(negedge clk);
      meter_state_check(3);
    end
    meter_drain();
    meter_state_check(3);

    $display("meter: mark all frames red");
    m = random_meter();
    m.mark_red_en = 1;
    m.cir = 200 * 1024;
    m.eir = 0;
    m.cbs = 3000;
    meter_write(5, m);
    meter_handles = '{101, 113};
    header_load = 70;
    end_load = 60;
    meter_pending = 600;
    meter_drain();
    meter_state_check(5);
    repeat (MODEL_DELAY + 4) @(negedge clk);
    check(meters[5].mark_red, "the red latch was set");
    meter_state_write(5, 2000 << 10, 0, 0);
    meter_pending = 200;
    meter_drain();
    meter_state_check(5);

    $display("meter: bad requests");
    tbl_op(WTS_TBL_METER, WTS_TBL_OP_READ, 512, '0, rdata, status);
    check(status == WTS_TBL_BAD_INDEX, "meter index 512 answers BAD_INDEX");
    tbl_op(WTS_TBL_METER, WTS_TBL_OP_FLUSH, 3, '0, rdata, status);
    check(status == WTS_TBL_BAD_OP, "meter flush answers BAD_OP");
    meter_traffic = 0;
    repeat (MODEL_DELAY + 4) @(negedge clk);
    $display("meter: %0d frames, green %0d, yellow %0d, red %0d", meter_frames, colors[0],
             colors[1], colors[2]);
  endtask

endmodule

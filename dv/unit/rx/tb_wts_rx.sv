// rx unit testbench

module tb_wts_rx;

  `include "wts_defs.vh"
  `include "wts_regs.vh"

  localparam int NUM_PORTS = 12;
  localparam int NUM_STREAMS = 2 * NUM_PORTS;
  localparam int FAST_PORT_BASE = 8;
  localparam int WIRE_OVERHEAD = 20;
  localparam longint NS_PER_SEC = 64'd1_000_000_000;

  // Clock and reset
  logic clk;
  logic rst_n;
  logic csr_tbl_slot_req;
  always #1 clk = ~clk;

  // DUT ports
  logic [NUM_PORTS-1:0] rx_e_tvalid, rx_p_tvalid, rx_e_tready, rx_p_tready;
  logic [NUM_PORTS*64-1:0] rx_e_tdata, rx_p_tdata;
  logic [NUM_PORTS*8-1:0] rx_e_tkeep, rx_p_tkeep;
  logic [NUM_PORTS-1:0] rx_e_tlast, rx_p_tlast, rx_e_tuser, rx_p_tuser, rx_e_sof, rx_p_sof;
  logic [NUM_PORTS*8-1:0] rx_e_sof_offset, rx_p_sof_offset;
  logic [WTS_TIME_W-1:0] ptp_time;
  logic [WTS_RESID_W-1:0] ptp_resid;
  logic [WTS_ADDEND_W-1:0] ptp_addend;
  logic csr_init_done;
  logic [NUM_PORTS-1:0] csr_port_rx_en, csr_port_rst;
  logic [NUM_PORTS*WTS_LEN_W-1:0] csr_port_max_len;
  logic [NUM_PORTS*32-1:0] csr_port_rx_latency;
  wire rx_beat_valid, rx_hdr_valid, rx_end_valid, rx_slot_first, rx_stat_valid;
  wire [WTS_BEAT_W-1:0] rx_beat;
  wire [WTS_HDR_W-1:0] rx_hdr;
  wire [WTS_END_W-1:0] rx_end;
  wire [WTS_RXS_W-1:0] rx_stat;

  wts_rx #(.NUM_PORTS(NUM_PORTS)) dut (.*);

  // Frame record shared by the stimulus and the model
  class frame_t;
    byte unsigned data[$];
    int stream;
    bit bad_fcs;
    bit macerr;
    bit strobe;
    int strobe_lead;
    int offset;
    longint strobe_cycle;
    longint byte64_cycle;
    int accepted;
    bit cut;
    bit dropped;
    bit ended;
    int max_len;
  endclass

  // Time base model
  longint cycle;
  logic [47:0] tb_sec;
  logic [31:0] tb_ns;
  logic [31:0] tb_frac;
  logic [63:0] tb_resid;
  logic [39:0] tb_addend;
  logic [WTS_TIME_W-1:0] time_hist[longint];
  logic [63:0] resid_hist[longint];
  logic [39:0] addend_hist[longint];

  // Test bookkeeping
  int unsigned seed = 1;
  int passed = 0;
  int failed = 0;
  int errors_this_check = 0;

  task automatic check(input bit ok, input string what);
    if (ok) passed++;
    else begin
      failed++;
      if (failed < 40) $display("[%0d] FAIL %s", cycle, what);
    end
  endtask

  function automatic int rand_range(int lo, int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  // CRC-32 as appended by the MAC
  function automatic logic [31:0] crc32(input byte unsigned data[$], input int n);
    logic [31:0] crc = 32'hFFFF_FFFF;
    for (int i = 0; i < n; i++) begin
      crc ^= {24'h0, data[i]};
      for (int b = 0; b < 8; b++) crc = crc[0] ? (crc >> 1) ^ 32'hEDB8_8320 : crc >> 1;
    end
    return ~crc;
  endfunction

  // Expected timestamp from the strobe cycle
  function automatic logic [WTS_TIME_W-1:0] model_ts(longint c, int offset, logic [31:0] lat,
                                                     output logic [63:0] resid_out);
    logic [WTS_TIME_W-1:0] t = time_hist[c];
    logic [47:0] sec = t[111:64];
    longint signed nsfrac;
    logic [63:0] amount;
    logic [79:0] product = 80'(offset) * 80'(addend_hist[c]);
    amount = 64'(product >> 8) - {16'h0, lat, 16'h0};
    resid_out = resid_hist[c] + amount;
    nsfrac = longint'({t[63:32], t[31:0]}) + longint'(amount);
    if (nsfrac < 0) begin
      nsfrac += NS_PER_SEC << 32;
      sec -= 1;
    end else if (nsfrac >= (NS_PER_SEC << 32)) begin
      nsfrac -= NS_PER_SEC << 32;
      sec += 1;
    end
    return {sec, 64'(nsfrac)};
  endfunction

  // Per-stream stimulus and expectations
  frame_t tx_queue[NUM_STREAMS][$];
  frame_t exp_hdr[NUM_STREAMS][$];
  frame_t exp_end[NUM_STREAMS][$];
  frame_t exp_beats[NUM_STREAMS][$];
  byte unsigned beat_bytes[NUM_STREAMS][$];
  bit beat_in_frame[NUM_STREAMS];
  int hdr_tag[NUM_STREAMS];
  int end_tag[NUM_STREAMS];
  int hdr_issued[NUM_STREAMS];
  int first_beats[NUM_STREAMS];
  int exp_stat[NUM_STREAMS][7];
  int got_stat[NUM_STREAMS][7];
  int max_hdr_latency;
  longint last_hdr_cycle;

  // Port line rate, bytes per cycle in 1/1024 units
  int budget[NUM_PORTS];
  int rate[NUM_PORTS];
  bit port_paused[NUM_PORTS];
  bit unpaced = 0;

  // Words a stream sends at once, ahead of its port's line rate
  int burst_left[NUM_STREAMS];

  // Word-level sender state
  int cur_pos[NUM_STREAMS];
  bit cur_busy[NUM_STREAMS];
  int lead_wait[NUM_STREAMS];
  frame_t cur[NUM_STREAMS];

  function automatic frame_t make_frame(int s, int len, bit bad_fcs, bit macerr);
    frame_t f = new();
    logic [31:0] fcs;
    f.stream = s;
    for (int i = 0; i < len - 4; i++) f.data.push_back(8'($urandom));
    if (len >= 4) begin
      fcs = crc32(f.data, len - 4);
      if (bad_fcs) fcs ^= 32'h0000_0100;
      for (int i = 0; i < 4; i++) f.data.push_back(fcs[8*i+:8]);
    end else begin
      for (int i = 0; i < len; i++) f.data.push_back(8'($urandom));
    end
    f.bad_fcs = bad_fcs;
    f.macerr = macerr;
    f.strobe = ($urandom % 8) != 0;
    f.strobe_lead = ($urandom % 3 == 0) ? rand_range(1, 3) : 0;
    f.offset = $urandom % 256;
    return f;
  endfunction

  function automatic int random_len();
    int r = $urandom % 100;
    if (r < 4) return rand_range(1, 63);
    if (r < 7) return rand_range(1523, 1600);
    if (r < 70) return rand_range(64, 200);
    return rand_range(201, 1522);
  endfunction

  // Expect tokens and beats once a frame passes its 64th byte
  task automatic model_commit(input frame_t f);
    int s = f.stream;
    if (f.dropped) return;
    exp_hdr[s].push_back(f);
    exp_end[s].push_back(f);
    exp_beats[s].push_back(f);
  endtask

  // Expect the statistics event when the frame ends
  task automatic model_frame(input frame_t f);
    int s = f.stream;
    int len = f.accepted;
    f.ended = 1;
    if (f.dropped) begin
      exp_stat[s][6]++;
      return;
    end
    if (f.cut) begin
      exp_stat[s][4]++;
      return;
    end
    if (len < 64) begin
      exp_stat[s][2]++;
      return;
    end
    if (len > f.max_len) exp_stat[s][3]++;
    else begin
      if (f.bad_fcs) exp_stat[s][1]++;
      if (f.macerr) exp_stat[s][4]++;
      if (!f.bad_fcs && !f.macerr) exp_stat[s][0]++;
    end
  endtask

  function automatic int exp_stored(input frame_t f);
    if (f.cut) return -1;
    if (f.accepted > f.max_len) return f.max_len - 4;
    return f.accepted - 4;
  endfunction

  // Drive one cycle of MAC words
  task automatic drive_streams();
    for (int p = 0; p < NUM_PORTS; p++) begin
      bit sent = 0;
      if (!unpaced) begin
        budget[p] += rate[p];
        if (budget[p] > 64 * 1024) budget[p] = 64 * 1024;
      end
      for (int pm = 0; pm < 2; pm++) begin
        int s = 2 * p + pm;
        bit valid = 0, last = 0, sof = 0;
        logic [63:0] data = 'x;
        logic [7:0] keep = 0;
        if (!cur_busy[s] && tx_queue[s].size() > 0 && !port_paused[p] && rx_e_tready[p]) begin
          cur[s] = tx_queue[s].pop_front();
          cur[s].max_len = csr_port_max_len[p*WTS_LEN_W+:WTS_LEN_W];
          cur[s].dropped = !csr_port_rx_en[p];
          cur_busy[s] = 1;
          cur_pos[s] = 0;
          lead_wait[s] = cur[s].strobe ? cur[s].strobe_lead : 0;
          if (!unpaced) budget[p] -= WIRE_OVERHEAD * 1024;
          if (cur[s].strobe) begin
            sof = 1;
            cur[s].strobe_cycle = cycle + 1;
          end
        end
        if (cur_busy[s] && lead_wait[s] > 0) lead_wait[s]--;
        else if (cur_busy[s] && burst_left[s] > 0 || cur_busy[s] && !sent
                 && (unpaced || budget[p] >= 8 * 1024)) begin
          automatic bit burst = burst_left[s] > 0;
          int n = cur[s].data.size() - cur_pos[s];
          if (n > 8) n = 8;
          if (!cur[s].strobe && cur_pos[s] == 0) cur[s].strobe_cycle = cycle + 1;
          for (int i = 0; i < n; i++) begin
            data[8*i+:8] = cur[s].data[cur_pos[s]+i];
            keep[i] = 1'b1;
          end
          valid = 1;
          last = (cur_pos[s] + n == cur[s].data.size());
          cur_pos[s] += n;
          cur[s].accepted = cur_pos[s];
          if (cur_pos[s] >= 64 && cur_pos[s] - n < 64) begin
            cur[s].byte64_cycle = cycle + 1;
            model_commit(cur[s]);
          end
          if (!unpaced) budget[p] -= 8 * 1024;
          if (burst) burst_left[s]--;
          else sent = !unpaced;
        end
        if (pm == 0) begin
          rx_e_tvalid[p] = valid;
          rx_e_tdata[p*64+:64] = data;
          rx_e_tkeep[p*8+:8] = keep;
          rx_e_tlast[p] = last;
          rx_e_tuser[p] = last && (cur[s] != null) && cur[s].macerr;
          rx_e_sof[p] = sof;
          rx_e_sof_offset[p*8+:8] = 8'((cur[s] != null) ? cur[s].offset : 0);
        end else begin
          rx_p_tvalid[p] = valid;
          rx_p_tdata[p*64+:64] = data;
          rx_p_tkeep[p*8+:8] = keep;
          rx_p_tlast[p] = last;
          rx_p_tuser[p] = last && (cur[s] != null) && cur[s].macerr;
          rx_p_sof[p] = sof;
          rx_p_sof_offset[p*8+:8] = 8'((cur[s] != null) ? cur[s].offset : 0);
        end
        if (valid && last) begin
          cur[s].accepted = cur_pos[s];
          model_frame(cur[s]);
          cur_busy[s] = 0;
        end
      end
    end
  endtask

  // Abandon frames of a port whose tready fell
  task automatic cut_port(int p);
    for (int pm = 0; pm < 2; pm++) begin
      int s = 2 * p + pm;
      if (cur_busy[s] && cur_pos[s] > 0) begin
        cur[s].accepted = cur_pos[s];
        cur[s].cut = 1;
        model_frame(cur[s]);
      end
      cur_busy[s] = 0;
    end
  endtask

  // Advance the time base model
  task automatic advance_time();
    logic [63:0] nsfrac = {tb_ns, tb_frac} + {24'h0, tb_addend};
    tb_resid += {24'h0, tb_addend};
    if (nsfrac >= (NS_PER_SEC << 32)) begin
      nsfrac -= NS_PER_SEC << 32;
      tb_sec += 1;
    end
    {tb_ns, tb_frac} = nsfrac;
    ptp_time = {tb_sec, tb_ns, tb_frac};
    ptp_resid = tb_resid;
    ptp_addend = tb_addend;
  endtask

  // Monitor outputs
  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
      time_hist[cycle+1] = ptp_time;
      resid_hist[cycle+1] = ptp_resid;
      addend_hist[cycle+1] = ptp_addend;
    end
  end

  always @(posedge clk) begin
    if (rst_n && rx_beat_valid) begin
      automatic int s = int'(rx_beat[WTS_BEAT_STREAM_LSB+:WTS_STREAM_W]);
      automatic int n = int'(rx_beat[WTS_BEAT_BYTES_LSB+:WTS_BEAT_BYTES_W]);
      automatic bit first = rx_beat[WTS_BEAT_FIRST_LSB];
      automatic bit last = rx_beat[WTS_BEAT_LAST_LSB];
      check(first == !beat_in_frame[s], $sformatf("stream %0d first flag", s));
      check(last || n == 32, $sformatf("stream %0d short beat not last", s));
      if (first) first_beats[s]++;
      beat_in_frame[s] = !last;
      for (int i = 0; i < n; i++) beat_bytes[s].push_back(rx_beat[8*i+:8]);
      if (last) begin
        if (exp_beats[s].size() == 0) check(0, $sformatf("stream %0d unexpected frame", s));
        else begin
          automatic frame_t f = exp_beats[s].pop_front();
          automatic int stored = exp_stored(f);
          automatic bit err = rx_beat[WTS_BEAT_ERR_LSB];
          automatic bit exp_err = f.cut || f.bad_fcs || f.macerr || f.accepted > f.max_len;
          check(err == exp_err, $sformatf("stream %0d err %0b expected %0b len %0d", s, err,
                                          exp_err, f.accepted));
          if (stored >= 0) begin
            automatic bit same = (beat_bytes[s].size() == stored);
            for (int i = 0; same && i < stored; i++) same = (beat_bytes[s][i] == f.data[i]);
            check(same, $sformatf("stream %0d data of %0d bytes (got %0d)", s, stored,
                                  beat_bytes[s].size()));
          end
        end
        beat_bytes[s].delete();
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && rx_hdr_valid) begin
      automatic int s = int'(rx_hdr[WTS_HDR_STREAM_LSB+:WTS_STREAM_W]);
      check(rx_slot_first, "header outside the first slot cycle");
      check(first_beats[s] + ((rx_beat_valid && rx_beat[WTS_BEAT_FIRST_LSB]
          && int'(rx_beat[WTS_BEAT_STREAM_LSB+:WTS_STREAM_W]) == s) ? 1 : 0) > hdr_issued[s], $sformatf("stream %0d header before first beat", s));
      hdr_issued[s]++;
      last_hdr_cycle = cycle;
      if (exp_hdr[s].size() == 0) check(0, $sformatf("stream %0d unexpected header", s));
      else begin
        automatic frame_t f = exp_hdr[s].pop_front();
        automatic bit same = 1;
        automatic logic [63:0] exp_resid;
        automatic logic [WTS_TIME_W-1:0] exp_ts;
        automatic int p = s / 2;
        for (int i = 0; i < 64; i++) same &= (rx_hdr[8*i+:8] == f.data[i]);
        check(same, $sformatf("stream %0d header bytes", s));
        check(int'(rx_hdr[WTS_HDR_TAG_LSB+:4]) == hdr_tag[s] % 16, $sformatf("stream %0d tag", s));
        hdr_tag[s]++;
        exp_ts = model_ts(f.strobe_cycle, f.strobe ? f.offset : 0,
                          csr_port_rx_latency[p*32+:32], exp_resid);
        check(rx_hdr[WTS_HDR_TS_LSB+:WTS_TIME_W] == exp_ts,
              $sformatf("stream %0d ts %h expected %h", s, rx_hdr[WTS_HDR_TS_LSB+:WTS_TIME_W], exp_ts));
        check(rx_hdr[WTS_HDR_RESID_LSB+:64] == exp_resid, $sformatf("stream %0d resid", s));
        if (!f.cut && cycle - f.byte64_cycle > max_hdr_latency)
          max_hdr_latency = int'(cycle - f.byte64_cycle);
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && rx_end_valid) begin
      automatic int s = int'(rx_end[WTS_END_STREAM_LSB+:WTS_STREAM_W]);
      check(!rx_slot_first, "end token in the first slot cycle");
      check(end_tag[s] < hdr_tag[s], $sformatf("stream %0d end before header", s));
      if (exp_end[s].size() == 0) check(0, $sformatf("stream %0d unexpected end", s));
      else begin
        automatic frame_t f = exp_end[s].pop_front();
        automatic int stored = exp_stored(f);
        automatic bit over = !f.cut && f.accepted > f.max_len;
        check(int'(rx_end[WTS_END_TAG_LSB+:4]) == end_tag[s] % 16, $sformatf("stream %0d end tag", s));
        if (stored >= 0)
          check(int'(rx_end[WTS_END_LEN_LSB+:WTS_LEN_W]) == stored,
                $sformatf("stream %0d end len %0d expected %0d", s,
                          rx_end[WTS_END_LEN_LSB+:WTS_LEN_W], stored));
        check(rx_end[WTS_END_OVERSIZE_LSB] == over, $sformatf("stream %0d oversize flag", s));
        check(rx_end[WTS_END_FCS_LSB] == (!over && !f.cut && f.bad_fcs),
              $sformatf("stream %0d fcs flag", s));
        check(rx_end[WTS_END_MACERR_LSB] == (f.cut || (!over && f.macerr)),
              $sformatf("stream %0d macerr flag", s));
        check(!rx_end[WTS_END_OVERFLOW_LSB], $sformatf("stream %0d overflow", s));
        check(rx_end[WTS_END_GOOD_LSB+:6] == 0, "good and reason fields");
      end
      end_tag[s]++;
    end
  end

  always @(posedge clk) begin
    if (rst_n && rx_stat_valid) begin
      automatic int s = 2 * int'(rx_stat[WTS_RXS_PORT_LSB+:4]) + int'(rx_stat[WTS_RXS_PMAC_LSB]);
      if (rx_stat[WTS_RXS_GOOD_LSB]) got_stat[s][0]++;
      if (rx_stat[WTS_RXS_FCS_LSB]) got_stat[s][1]++;
      if (rx_stat[WTS_RXS_RUNT_LSB]) got_stat[s][2]++;
      if (rx_stat[WTS_RXS_OVERSIZE_LSB]) got_stat[s][3]++;
      if (rx_stat[WTS_RXS_MACERR_LSB]) got_stat[s][4]++;
      if (rx_stat[WTS_RXS_OVERFLOW_LSB]) got_stat[s][5]++;
      if (rx_stat[WTS_RXS_DOWN_LSB]) got_stat[s][6]++;
    end
  end

  // Count cycles in which a port in reset offers tready
  int ready_in_reset;

  always @(posedge clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (rst_n && csr_port_rst[p] && (rx_e_tready[p] || rx_p_tready[p])) ready_in_reset++;
    end
  end

  // Header arbitration model
  int arb_first_beats[NUM_STREAMS];
  int arb_headers[NUM_STREAMS];
  int arb_last_port[2];
  int arb_contested;
  int arb_wrapped;

  function automatic int arb_next_port(input bit eligible[NUM_STREAMS], input int group,
                                       input int last_port);
    for (int k = 1; k <= NUM_PORTS; k++) begin
      int port = (last_port + k) % NUM_PORTS;
      if (eligible[2*port+group]) return port;
    end
    return -1;
  endfunction

  // Raise the table slot request at random, never while aligned starts are measured
  bit mgmt_quiet;

  always @(negedge clk) begin
    if (!rst_n || mgmt_quiet) csr_tbl_slot_req <= 1'b0;
    else if ($urandom_range(63) == 0) csr_tbl_slot_req <= !csr_tbl_slot_req;
  end

  // While a table command waits, the first slot of every management period
  // carries no header
  int mgmt_phase_count;
  bit mgmt_slot_out;
  int mgmt_slots;

  always @(posedge clk) begin
    if (!rst_n) begin
      mgmt_phase_count <= 0;
      mgmt_slot_out <= 1'b0;
    end else if (!rx_slot_first) begin
      mgmt_phase_count <= mgmt_phase_count + 1;
      mgmt_slot_out <= (mgmt_phase_count % WTS_MGMT_SLOT_PERIOD == 0) && csr_tbl_slot_req;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      automatic bit eligible[NUM_STREAMS];
      automatic int candidates[2] = '{0, 0};
      automatic int beat_stream = int'(rx_beat[WTS_BEAT_STREAM_LSB+:WTS_STREAM_W]);
      automatic bit beat_first = rx_beat_valid && rx_beat[WTS_BEAT_FIRST_LSB];
      automatic int hdr_stream = int'(rx_hdr[WTS_HDR_STREAM_LSB+:WTS_STREAM_W]);

      // Find the streams whose first beat was out before this cycle and whose
      // header is not, because a header is chosen two cycles before it leaves
      for (int s = 0; s < NUM_STREAMS; s++) begin
        eligible[s] = arb_first_beats[s] > arb_headers[s];
        if (eligible[s]) candidates[s%2]++;
      end

      // Check the grant, express group first, round-robin from the port served last
      if (rx_slot_first && mgmt_slot_out) begin
        check(!rx_hdr_valid, "no header in the management slot");
        mgmt_slots++;
      end else if (rx_slot_first && candidates[0] + candidates[1] > 0) begin
        automatic int group = (candidates[0] > 0) ? 0 : 1;
        automatic int expected = arb_next_port(eligible, group, arb_last_port[group]);
        if (!rx_hdr_valid) begin
          check(0, $sformatf("header slot empty with %0d express and %0d preemptable eligible",
                             candidates[0], candidates[1]));
        end else if (arb_last_port[group] >= 0) begin
          check(hdr_stream == 2 * expected + group,
                $sformatf("header of stream %0d, round-robin after port %0d expects stream %0d",
                          hdr_stream, arb_last_port[group], 2 * expected + group));
          if (candidates[group] > 1) arb_contested++;
          if (candidates[group] > 1 && expected <= arb_last_port[group]) arb_wrapped++;
        end
      end

      // Count headers and first beats
      if (rx_hdr_valid) begin
        arb_headers[hdr_stream]++;
        arb_last_port[hdr_stream%2] = hdr_stream / 2;
      end
      if (beat_first) arb_first_beats[beat_stream]++;
    end
  end

  // Drive inputs between clock edges
  task automatic step(int n = 1);
    repeat (n) begin
      @(negedge clk);
      advance_time();
      drive_streams();
    end
  endtask

  function automatic bit all_idle();
    for (int s = 0; s < NUM_STREAMS; s++)
      if (cur_busy[s] || tx_queue[s].size() > 0) return 0;
    return 1;
  endfunction

  task automatic drain(int cycles);
    int guard = 0;
    while (!all_idle() && guard < 200000) begin
      step();
      guard++;
    end
    step(cycles);
  endtask

  task automatic check_drained(string phase);
    for (int s = 0; s < NUM_STREAMS; s++) begin
      check(exp_hdr[s].size() == 0, $sformatf("%s stream %0d headers left %0d", phase, s, exp_hdr[s].size()));
      check(exp_end[s].size() == 0, $sformatf("%s stream %0d ends left", phase, s));
      check(exp_beats[s].size() == 0, $sformatf("%s stream %0d frames left", phase, s));
      for (int k = 0; k < 7; k++)
        check(exp_stat[s][k] == got_stat[s][k], $sformatf("%s stream %0d stat %0d got %0d expected %0d",
                                                          phase, s, k, got_stat[s][k], exp_stat[s][k]));
    end
  endtask

  // Port rates in bytes per cycle, 1/1024 units, at 384 MHz
  localparam int RATE_1G = 333;
  localparam int RATE_2G5 = 833;
  localparam int RATE_5G = 1667;
  localparam int RATE_10G = 3333;

  // Set the rates of ports 0-3, 4-7, 8-9 and 10-11 and clear the budgets
  task automatic set_rates(int low, int middle, int fast, int fastest);
    for (int p = 0; p < NUM_PORTS; p++) begin
      rate[p] = (p < 4) ? low : (p < 8) ? middle : (p < 10) ? fast : fastest;
      budget[p] = 0;
    end
  endtask

  // Every stream completes its first beat in the same cycle, then sends at
  // its port's rate. The first five words of every stream come at once, so
  // beat 0 of all 24 streams completes with the fifth word.
  int max_hold;
  int max_hold_stream;
  wire [1:0] hold_seen[NUM_STREAMS];

  for (genvar g = 0; g < NUM_STREAMS; g++) begin : g_hold
    assign hold_seen[g] = dut.g_stream[g].u_stream.hold_count;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        automatic int held = int'(hold_seen[s]);
        if (held > max_hold) begin
          max_hold = held;
          max_hold_stream = s;
        end
      end
    end
  end

  // With preempt_port set, only that port's preemptable stream and the
  // express streams of the other ports carry frames after the first
  task automatic write_arbitration(string name, int low, int middle, int fast, int fastest,
                                   int frames, int preempt_port = -1);
    int aligned_cycles = 0;
    $display("[%0d] write arbitration, %s: 24 streams complete beat 0 in one cycle", cycle, name);
    for (int p = 0; p < NUM_PORTS; p++) port_paused[p] = 1;
    step(4);
    set_rates(low, middle, fast, fastest);
    max_hold = 0;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      automatic frame_t f = make_frame(s, rand_range(160, 400), 0, 0);
      f.strobe_lead = 0;
      tx_queue[s].push_back(f);
      burst_left[s] = 5;
      if (preempt_port >= 0 && (s % 2 == 1) != (s / 2 == preempt_port)) continue;
      for (int i = 0; i < frames; i++) begin
        automatic int r = $urandom % 4;
        tx_queue[s].push_back(make_frame(s, (r == 0) ? 65 : (r == 1) ? 64 : rand_range(66, 300),
                                         0, 0));
      end
    end
    for (int p = 0; p < NUM_PORTS; p++) port_paused[p] = 0;
    fork
      begin
        repeat (12) begin
          @(posedge clk);
          if ((dut.u_write.wr_req & ~dut.u_write.wr_grant) != 0
              && $countones(dut.u_write.wr_req) >= 20) aligned_cycles++;
        end
      end
    join_none
    drain(400);
    $display("[%0d] write arbitration, %s: %0d cycles with 20 or more streams waiting, at most %0d beats held (stream %0d)",
             cycle, name, aligned_cycles, max_hold, max_hold_stream);
    check(aligned_cycles > 0, $sformatf("%s: 24 streams wait for the write port together", name));
    set_rates(RATE_2G5, RATE_2G5, RATE_10G, RATE_10G);
  endtask

  // Send express bursts on six ports
  task automatic express_round_robin();
    int ports[6] = '{1, 3, 4, 8, 10, 11};
    int contested_prior = arb_contested;
    int wrapped_prior = arb_wrapped;
    $display("[%0d] express round-robin: ports 1, 3, 4, 8, 10 and 11 at 10 Gb/s, twice", cycle);
    set_rates(RATE_10G, RATE_10G, RATE_10G, RATE_10G);
    for (int round = 0; round < 2; round++) begin
      foreach (ports[i]) begin
        tx_queue[2*ports[i]].push_back(make_frame(2 * ports[i], 96 + 8 * i, 0, 0));
        tx_queue[2*ports[i]].push_back(make_frame(2 * ports[i], 64, 0, 0));
      end
      tx_queue[2*6+1].push_back(make_frame(2 * 6 + 1, 128, 0, 0));
      tx_queue[2*2+1].push_back(make_frame(2 * 2 + 1, 128, 0, 0));
      drain(100);
    end
    set_rates(RATE_2G5, RATE_2G5, RATE_10G, RATE_10G);
    $display("[%0d] express round-robin: %0d contested slots, %0d wrapped past port 11", cycle,
             arb_contested - contested_prior, arb_wrapped - wrapped_prior);
    check(arb_contested - contested_prior >= 6, "several express streams eligible in one slot");
    check(arb_wrapped - wrapped_prior >= 1, "round-robin wrapped with several streams eligible");
  endtask

  // Twelve express frames reach byte 64 in one cycle
  task automatic aligned_starts();
    longint first_hdr = -1, last_express = -1, first_preempt = -1;
    int express_seen = 0, preempt_seen = 0;
    longint start;
    $display("[%0d] aligned starts: 12 express and 12 preemptable frames at 10 Gb/s", cycle);
    set_rates(RATE_10G, RATE_10G, RATE_10G, RATE_10G);
    step(40);
    mgmt_quiet = 1;
    for (int p = 0; p < NUM_PORTS; p++) begin
      tx_queue[2*p].push_back(make_frame(2 * p, 128, 0, 0));
      tx_queue[2*p+1].push_back(make_frame(2 * p + 1, 128, 0, 0));
      tx_queue[2*p].push_back(make_frame(2 * p, 64, 0, 0));
      tx_queue[2*p][0].strobe_lead = 0;
      tx_queue[2*p+1][0].strobe_lead = 0;
      tx_queue[2*p][1].strobe_lead = 0;
    end
    start = cycle;
    fork
      begin
        while (express_seen < 24 || preempt_seen < 12) begin
          @(posedge clk);
          if (rx_hdr_valid) begin
            int s = int'(rx_hdr[WTS_HDR_STREAM_LSB+:WTS_STREAM_W]);
            if (first_hdr < 0) first_hdr = cycle;
            if (s % 2 == 0) begin
              express_seen++;
              if (express_seen == 12) last_express = cycle;
            end else begin
              preempt_seen++;
              if (first_preempt < 0) first_preempt = cycle;
            end
          end
        end
      end
      step(400);
    join_any
    disable fork;
    set_rates(RATE_2G5, RATE_2G5, RATE_10G, RATE_10G);
    mgmt_quiet = 0;
    $display("[%0d] aligned starts: first header %0d cycles after start, twelfth express %0d slots later",
             cycle, first_hdr - start, (last_express - first_hdr) / 2);
    check(last_express - first_hdr <= 22, "twelve aligned express headers within 11 slots");
    check(first_preempt > last_express, "aligned express headers ahead of preemptable ones");
    drain(200);
  endtask

  // Random traffic on every stream at line rate
  task automatic random_traffic(int frames_per_stream, int bad_percent);
    $display("[%0d] random traffic: %0d frames per stream", cycle, frames_per_stream);
    for (int s = 0; s < NUM_STREAMS; s++)
      for (int i = 0; i < frames_per_stream; i++)
        tx_queue[s].push_back(make_frame(s, random_len(), ($urandom % 100) < bad_percent,
                                         ($urandom % 100) < bad_percent / 2));
  endtask

  // Per-port reset in mid-frame
  task automatic port_reset_test();
    $display("[%0d] per-port reset of port 9 and 3 under traffic", cycle);
    random_traffic(30, 2);
    step(600);
    csr_port_rst[9] = 1'b1;
    csr_port_rst[3] = 1'b1;

    // Cut the model at once and keep stepping, because inputs held over an
    // idle cycle are accepted twice on the ports that stay up
    cut_port(9);
    cut_port(3);
    port_paused[9] = 1;
    port_paused[3] = 1;
    step(50);
    csr_port_rst[9] = 1'b0;
    csr_port_rst[3] = 1'b0;
    step(3);
    port_paused[9] = 0;
    port_paused[3] = 0;
    drain(300);
    check(ready_in_reset == 0, $sformatf("tready high in %0d cycles of a port reset", ready_in_reset));
  endtask

  // A disabled port drops whole frames with tready high
  task automatic disabled_port_test();
    $display("[%0d] port 10 disabled, port 2 max length 200", cycle);
    port_paused[10] = 1;
    step(60);
    csr_port_rx_en[10] = 1'b0;
    csr_port_max_len[2*WTS_LEN_W+:WTS_LEN_W] = 11'd200;
    step(4);
    port_paused[10] = 0;
    random_traffic(20, 3);
    drain(200);
    check(rx_e_tready[10] && rx_p_tready[10], "disabled port keeps tready high");
    port_paused[10] = 1;
    step(4);
    csr_port_rx_en[10] = 1'b1;
    csr_port_max_len[2*WTS_LEN_W+:WTS_LEN_W] = 11'd1522;
    step(4);
    port_paused[10] = 0;
  endtask

  initial begin
    clk = 1'b0;
    rst_n = 1'b0;
    cycle = 0;
    max_hdr_latency = 0;
    ready_in_reset = 0;
    arb_contested = 0;
    arb_last_port = '{-1, -1};
    arb_wrapped = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_wts_rx: seed %0d", seed);
    rx_e_tvalid = 0;
    rx_p_tvalid = 0;
    rx_e_sof = 0;
    rx_p_sof = 0;
    csr_init_done = 0;
    csr_port_rst = 0;
    csr_port_rx_en = '1;
    for (int p = 0; p < NUM_PORTS; p++) begin
      csr_port_max_len[p*WTS_LEN_W+:WTS_LEN_W] = 11'd1522;
      csr_port_rx_latency[p*32+:32] = 32'($urandom % 32'h0040_0000);
      rate[p] = (p >= FAST_PORT_BASE) ? 3333 : 833;
      budget[p] = 0;
    end
    for (int s = 0; s < NUM_STREAMS; s++) burst_left[s] = 0;
    tb_sec = 48'h0000_1234_5678;
    tb_ns = 32'd999_990_000;
    tb_frac = $urandom;
    tb_resid = {$urandom, $urandom};
    tb_addend = WTS_ADDEND_NOMINAL + 40'($urandom % 2000) - 40'd1000;
    advance_time();
    repeat (5) @(negedge clk);
    rst_n = 1;
    step(10);
    check(rx_e_tready == 0 && rx_p_tready == 0, "tready low before init done");
    csr_init_done = 1;
    step(3);
    check(rx_e_tready == '1, "tready high after init done");

    aligned_starts();
    check_drained("aligned");
    express_round_robin();
    check_drained("express round-robin");
    random_traffic(40, 6);
    drain(300);
    check_drained("random");
    $display("[%0d] random traffic done, largest header latency %0d cycles", cycle, max_hdr_latency);
    port_reset_test();
    check_drained("port reset");
    disabled_port_test();
    check_drained("disabled port");
    aligned_starts();
    check_drained("aligned again");
    write_arbitration("1, 2.5, 5 and 10 Gb/s", RATE_1G, RATE_2G5, RATE_5G, RATE_10G, 6);
    check_drained("write arbitration, mixed speeds");
    write_arbitration("every port at 2.5 Gb/s", RATE_2G5, RATE_2G5, RATE_2G5, RATE_2G5, 6);
    check_drained("write arbitration, 2.5 Gb/s");
    write_arbitration("ports 8-11 at 10 Gb/s", RATE_2G5, RATE_2G5, RATE_10G, RATE_10G, 10);
    check_drained("write arbitration, 60 Gb/s");
    write_arbitration("every port at 1 Gb/s", RATE_1G, RATE_1G, RATE_1G, RATE_1G, 4);
    check_drained("write arbitration, 1 Gb/s");
    write_arbitration("every port at 5 Gb/s", RATE_5G, RATE_5G, RATE_5G, RATE_5G, 6);
    check_drained("write arbitration, 5 Gb/s");
    write_arbitration("preemptable 10 Gb/s stream under express load", RATE_2G5, RATE_2G5,
                      RATE_10G, RATE_10G, 12, 11);
    check_drained("write arbitration, preemptable under express load");

    $display("[%0d] header order checked in %0d contested slots, %0d management slots", cycle,
             arb_contested, mgmt_slots);
    check(mgmt_slots > 0, "management slots left empty while a table command waited");
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  initial begin
    #4000000;
    $display("timeout");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule

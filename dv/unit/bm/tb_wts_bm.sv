// Buffer manager unit testbench

module tb_wts_bm;

  parameter integer NUM_PORTS = 4;
  parameter integer NUM_CELLS = 256;

  `include "wts_defs.vh"
  `include "wts_regs.vh"

  localparam int NS = 2 * NUM_PORTS;
  localparam int NQ = NUM_PORTS * WTS_NUM_TC;
  localparam int HEADROOM = 3 * NS;
  localparam int MAX_LEN = 1518;
  localparam int NEED = (MAX_LEN + 127) / 128;

  // Frame under test
  class Frame;
    int id;
    int stream;
    int len;
    int tag;
    bit [NUM_PORTS-1:0] dest;
    bit drop;
    int reason;
    int prio;
    bit good;
    int end_reason;
    bit [NUM_PORTS-1:0] untag;
    bit [NUM_PORTS-1:0] strip;
    bit [NUM_PORTS-1:0] insert;
    bit [WTS_FI_W-1:0] fi;
    byte data[];
    int beats_sent;
    int decide_at;
    bit decided;
    bit ended;
    bit [NUM_PORTS-1:0] flushed;
    bit [NUM_PORTS-1:0] delivered;
    bit ct_ok;
    bit ct_rule;
    bit ct_expect;
    bit end_hold;
    bit sched;
    bit model_cut;
    int cut_beats;
    int sent_cycle[$];
    int dec_cycle;
    int end_cycle;
    bit [NUM_PORTS-1:0] tx_discarded;
  endclass

  logic clk;
  logic rst_n = 1'b0;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // DUT ports
  logic rx_beat_valid;
  logic [WTS_BEAT_W-1:0] rx_beat;
  logic frer_dec_valid;
  logic [WTS_DEC_W-1:0] frer_dec;
  logic frer_end_valid;
  logic [WTS_END_W-1:0] frer_end;
  logic qm_deq_valid;
  logic [WTS_STREAM_W-1:0] qm_deq_stream;
  logic qm_deq_drop;
  logic [WTS_DESC_W-1:0] qm_deq_desc;
  logic [NS-1:0] tx_credit;
  logic [NUM_PORTS-1:0] csr_port_ct_mode;
  logic [NUM_PORTS*WTS_SPEED_W-1:0] csr_port_speed;
  logic [NUM_PORTS*WTS_LEN_W-1:0] csr_port_max_len;
  logic [NUM_PORTS*24-1:0] csr_port_pcp_map;
  logic [NUM_PORTS*WTS_NUM_TC-1:0] csr_port_sched_tc;
  logic [NUM_PORTS*14-1:0] csr_port_cell_limit;
  logic [NUM_PORTS*14-1:0] csr_port_desc_limit;
  logic [NQ*14-1:0] csr_class_cell_limit;
  logic [NQ*14-1:0] csr_class_desc_limit;
  logic [NQ*WTS_LEN_W-1:0] csr_class_max_sdu;
  logic [13:0] csr_sched_cell_reserve;
  logic [13:0] csr_sched_desc_reserve;
  logic [NUM_PORTS-1:0] csr_port_rst;
  logic [NUM_PORTS-1:0] csr_port_rst_req;
  logic bm_enq_valid;
  logic [WTS_DESC_W-1:0] bm_enq_desc;
  logic bm_rd_valid;
  logic [WTS_RD_W-1:0] bm_rd;
  logic [NS-1:0] bm_rd_mask;
  logic [NS-1:0] bm_rd_ctx_free;
  logic bm_drop_valid;
  logic [WTS_DROPS_W-1:0] bm_drop;
  logic bm_init_done;
  logic [NUM_PORTS-1:0] bm_port_flushed;
  logic [13:0] bm_free_count;
  logic [13:0] bm_used_count;
  logic [13:0] bm_inflight_count;

  // Cut-through copies are opened ahead of their dequeue and held. Express
  // prefetches are driven by the prefetch test only.
  /* verilator lint_off PROCASSINIT */
  logic qm_pf_valid = 1'b0;
  logic [WTS_DESC_W-1:0] qm_pf_desc = '0;
  logic [NUM_PORTS-1:0] tas_pf_valid = '0;
  logic [NUM_PORTS*WTS_TC_W-1:0] tas_pf_tc = '0;
  logic [NUM_PORTS-1:0] tas_pf_release = '0;
  /* verilator lint_on PROCASSINIT */
  wire [NS-1:0] bm_pf_hold;
  wire [NS-1:0] bm_pf_discard;
  wire [NUM_PORTS-1:0] bm_pf_busy;
  logic [NQ-1:0] qm_queue_busy;
  logic [NS-1:0] tx_stream_busy;
  logic [NUM_PORTS*WTS_NUM_TC-1:0] pre_tc_pmac;

  wts_bm #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_CELLS(NUM_CELLS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .rx_beat_valid(rx_beat_valid),
      .rx_beat(rx_beat),
      .frer_dec_valid(frer_dec_valid),
      .frer_dec(frer_dec),
      .frer_end_valid(frer_end_valid),
      .frer_end(frer_end),
      .qm_deq_valid(qm_deq_valid),
      .qm_deq_stream(qm_deq_stream),
      .qm_deq_drop(qm_deq_drop),
      .qm_deq_desc(qm_deq_desc),
      .qm_pf_valid(qm_pf_valid),
      .qm_pf_desc(qm_pf_desc),
      .qm_queue_busy(qm_queue_busy),
      .tas_pf_valid(tas_pf_valid),
      .tas_pf_tc(tas_pf_tc),
      .tas_pf_release(tas_pf_release),
      .tx_credit(tx_credit),
      .tx_stream_busy(tx_stream_busy),
      .pre_tc_pmac(pre_tc_pmac),
      .csr_port_ct_mode(csr_port_ct_mode),
      .csr_port_speed(csr_port_speed),
      .csr_port_max_len(csr_port_max_len),
      .csr_port_pcp_map(csr_port_pcp_map),
      .csr_port_sched_tc(csr_port_sched_tc),
      .csr_port_cell_limit(csr_port_cell_limit),
      .csr_port_desc_limit(csr_port_desc_limit),
      .csr_class_cell_limit(csr_class_cell_limit),
      .csr_class_desc_limit(csr_class_desc_limit),
      .csr_class_max_sdu(csr_class_max_sdu),
      .csr_sched_cell_reserve(csr_sched_cell_reserve),
      .csr_sched_desc_reserve(csr_sched_desc_reserve),
      .csr_port_rst_req(csr_port_rst_req),
      .csr_port_rst(csr_port_rst),
      .bm_enq_valid(bm_enq_valid),
      .bm_enq_desc(bm_enq_desc),
      .bm_rd_valid(bm_rd_valid),
      .bm_rd(bm_rd),
      .bm_rd_mask(bm_rd_mask),
      .bm_rd_ctx_free(bm_rd_ctx_free),
      .bm_pf_hold(bm_pf_hold),
      .bm_pf_discard(bm_pf_discard),
      .bm_pf_busy(bm_pf_busy),
      .bm_drop_valid(bm_drop_valid),
      .bm_drop(bm_drop),
      .bm_init_done(bm_init_done),
      .bm_port_flushed(bm_port_flushed),
      .bm_free_count(bm_free_count),
      .bm_used_count(bm_used_count),
      .bm_inflight_count(bm_inflight_count)
  );

  // Counters start at zero and are then kept by one process each
  /* verilator lint_off PROCASSINIT */
  // Results
  int passed = 0;
  int failed = 0;
  int cycle = 0;
  string test_name;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("[%0d] FAIL %s", cycle, what);
    end
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  // Traffic knobs
  int target_frames = 0;
  int beat_percent = 70;
  int start_percent = 30;
  int min_len = 64;
  int max_len = 600;
  int drop_percent = 0;
  int bad_percent = 0;
  int deq_drop_percent = 0;
  int multicast_percent = 50;
  bit uniform_edits = 1'b0;
  bit deq_enable = 1'b1;
  int credit_delay_max = 4;
  int stall_percent = 0;
  int fixed_dest = -1;
  int fixed_prio = -1;
  int fixed_stream = -1;
  int ct_percent = 0;
  int ct_stream_mod = 0;
  int decide_min = 1;
  int decide_max = 24;
  bit decide_hold = 1'b0;
  bit hold_next_end = 1'b0;
  int sched_port = -1;
  int sched_every = 0;
  int sched_min_len = 64;
  int sched_max_len = 300;
  bit [NUM_PORTS-1:0] deq_held = '0;
  int stream_count[NS];
  int drop_streams = 0;
  int model_cells = 0;

  Frame frames[$];
  Frame by_id[int];
  Frame stream_frames[NS][$];
  Frame current[NS];
  // Filled by the beat driver and emptied by the decision driver
  /* verilator lint_off MULTIDRIVENPROC */
  Frame decide_queue[$];
  /* verilator lint_on MULTIDRIVENPROC */
  Frame end_queue[$];
  int next_id = 0;
  int stream_tag[NS];

  // Create a frame on a stream
  function automatic Frame new_frame(int stream);
    Frame f = new();
    int   ingress = stream / 2;
    f.id = next_id++;
    f.stream = stream;
    f.len = min_len + $urandom_range(0, max_len - min_len);
    f.tag = stream_tag[stream];
    stream_tag[stream] = (stream_tag[stream] + 1) % 16;
    if (fixed_dest >= 0) begin
      f.dest = fixed_dest[NUM_PORTS-1:0];
    end else if ($urandom_range(0, 99) < multicast_percent) begin
      f.dest = $urandom();
    end else begin
      f.dest = '0;
      f.dest[$urandom_range(0, NUM_PORTS-1)] = 1'b1;
    end
    f.dest[ingress] = 1'b0;

    // Place a scheduled frame after every few bulk frames of an express stream
    if (sched_port >= 0) begin
      int bulk_port;
      do
      bulk_port = $urandom_range(0, NUM_PORTS - 1);
      while (bulk_port == ingress || bulk_port == sched_port);
      f.dest = '0;
      f.dest[bulk_port] = 1'b1;
      if (sched_every > 0 && stream % 2 == 0 && ingress != sched_port &&
          ++stream_count[stream]
          % sched_every == 0) begin
        f.dest = '0;
        f.dest[sched_port] = 1'b1;
        f.len = $urandom_range(sched_min_len, sched_max_len);
        f.sched = 1'b1;
      end
    end
    f.drop = (f.dest == '0) || ($urandom_range(0, 99) < drop_percent) || stream < drop_streams;
    f.reason = (f.dest == '0) ? WTS_DROP_NO_DEST : WTS_DROP_PSFP_GATE;
    f.prio = f.sched ? 7 : (fixed_prio >= 0) ? fixed_prio : $urandom_range(0, 7);
    f.good = !($urandom_range(0, 99) < bad_percent);
    f.end_reason = f.good ?
        0 : (($urandom_range(0, 1) == 0) ? WTS_DROP_RX_ERROR : WTS_DROP_PSFP_METER);
    f.untag = $urandom();
    f.strip = $urandom();
    f.insert = $urandom();
    if (uniform_edits) begin
      f.untag = {NUM_PORTS{f.untag[0]}};
      f.strip = {NUM_PORTS{f.strip[0]}};
      f.insert = {NUM_PORTS{f.insert[0]}};
    end
    for (int w = 0; w < WTS_FI_W; w += 32) f.fi[w+:32] = $urandom();
    f.data = new[f.len];
    foreach (f.data[i]) f.data[i] = byte'($urandom());
    f.data[0] = byte'(f.id);
    f.data[1] = byte'(f.id >> 8);
    f.data[2] = byte'(f.id >> 16);
    f.data[3] = byte'(stream);
    f.ct_ok = ($urandom_range(0, 99) < ct_percent) &&
        (ct_stream_mod == 0 || (stream / 2) % ct_stream_mod == 0);
    f.end_hold = hold_next_end;
    frames.push_back(f);
    by_id[f.id] = f;
    stream_frames[stream].push_back(f);
    return f;
  endfunction

  // Frames of a stream not yet ended
  function automatic int open_frames(int stream);
    int n = 0;
    foreach (stream_frames[stream][i]) if (!stream_frames[stream][i].ended) n++;
    return n;
  endfunction

  // Ingress beats
  bit traffic_on = 1'b0;

  always @(negedge clk) begin
    rx_beat_valid <= 1'b0;
    if (traffic_on) begin
      // Start frames
      for (int s = 0; s < NS; s++) begin
        if (current[s] == null && frames.size() < target_frames && open_frames(
                s
            ) < 3 && (fixed_stream < 0 || fixed_stream == s) && $urandom_range(
                0, 99
            ) < start_percent) begin
          current[s] = new_frame(s);
        end
      end
    end

    // Send one beat
    if ($urandom_range(0, 99) < beat_percent) begin
      automatic int first_stream = $urandom_range(0, NS - 1);
      for (int k = 0; k < NS; k++) begin
        automatic int s = (first_stream + k) % NS;
        if (current[s] != null) begin
          automatic Frame f = current[s];
          automatic int beats = (f.len + 31) / 32;
          automatic int b = f.beats_sent;
          automatic logic [WTS_BEAT_W-1:0] beat = '0;
          automatic int bytes = (b == beats - 1) ? f.len - 32 * b : 32;
          for (int i = 0; i < bytes; i++) beat[8*i+:8] = f.data[32*b+i];
          beat[WTS_BEAT_STREAM_LSB+:WTS_STREAM_W] = s[WTS_STREAM_W-1:0];
          beat[WTS_BEAT_FIRST_LSB] = (b == 0);
          beat[WTS_BEAT_LAST_LSB] = (b == beats - 1);
          beat[WTS_BEAT_BYTES_LSB+:WTS_BEAT_BYTES_W] = bytes[WTS_BEAT_BYTES_W-1:0];
          beat[WTS_BEAT_ERR_LSB] = (b == beats - 1) && !f.good;
          rx_beat_valid <= 1'b1;
          rx_beat <= beat;
          f.beats_sent++;
          f.sent_cycle.push_back(cycle);

          // Count cells while none is freed, and mark the frame that finds none
          if (b % WTS_BEATS_PER_CELL == 0 && !f.model_cut) begin
            if (model_cells < NUM_CELLS) model_cells++;
            else f.model_cut = 1'b1;
          end
          if (b == 0) begin
            f.decide_at = cycle + $urandom_range(decide_min, decide_max);
            decide_queue.push_back(f);
          end
          if (b == beats - 1) current[s] = null;
          break;
        end
      end
    end
  end

  // Decisions in the first cycle of a slot, end records in the second
  always @(negedge clk) begin
    frer_dec_valid <= 1'b0;
    frer_end_valid <= 1'b0;
    if (cycle % 2 == 0) begin
      if (decide_queue.size() > 0 && decide_queue[0].decide_at <= cycle && !decide_hold) begin
        automatic Frame f = decide_queue.pop_front();
        automatic logic [WTS_DEC_W-1:0] d = '0;
        d[WTS_DEC_STREAM_LSB+:WTS_STREAM_W] = f.stream[WTS_STREAM_W-1:0];
        d[WTS_DEC_TAG_LSB+:WTS_FRAME_TAG_W] = f.tag[WTS_FRAME_TAG_W-1:0];
        d[WTS_DEC_DROP_LSB] = f.drop;
        d[WTS_DEC_REASON_LSB+:WTS_REASON_W] = f.drop ? f.reason[WTS_REASON_W-1:0] : '0;
        d[WTS_DEC_DEST_LSB+:NUM_PORTS] = f.drop ? '0 : f.dest;
        d[WTS_DEC_PRIO_LSB+:WTS_PCP_W] = f.prio[WTS_PCP_W-1:0];
        d[WTS_DEC_UNTAG_LSB+:NUM_PORTS] = f.untag;
        d[WTS_DEC_RTAG_STRIP_LSB+:NUM_PORTS] = f.strip;
        d[WTS_DEC_RTAG_INSERT_LSB+:NUM_PORTS] = f.insert;
        d[WTS_DEC_FI_LSB+:WTS_FI_W] = f.fi;
        d[WTS_DEC_CT_OK_LSB] = f.ct_ok;
        f.flushed = csr_port_rst & f.dest;
        f.ct_rule = predict_ct(f);
        f.ct_expect = f.ct_rule && !stored_open(f);
        f.dec_cycle = cycle;
        f.decided = 1'b1;
        frer_dec_valid <= 1'b1;
        frer_dec <= d;
      end
    end else begin
      foreach (frames[i]) begin
        automatic Frame f = frames[i];
        if (f.decided && !f.ended && !f.end_hold && f.beats_sent == (f.len + 31) / 32 &&
            !end_queue_has(
                f
            ) && !older_end_due(
                f
            )) begin
          end_queue.push_back(f);
        end
      end
      if (end_queue.size() > 0) begin
        automatic Frame f = end_queue.pop_front();
        automatic logic [WTS_END_W-1:0] e = '0;
        e[WTS_END_STREAM_LSB+:WTS_STREAM_W] = f.stream[WTS_STREAM_W-1:0];
        e[WTS_END_TAG_LSB+:WTS_FRAME_TAG_W] = f.tag[WTS_FRAME_TAG_W-1:0];
        e[WTS_END_LEN_LSB+:WTS_LEN_W] = f.len[WTS_LEN_W-1:0];
        e[WTS_END_GOOD_LSB] = f.good;
        e[WTS_END_REASON_LSB+:WTS_REASON_W] = f.end_reason[WTS_REASON_W-1:0];
        f.ended = 1'b1;
        f.end_cycle = cycle;
        frer_end_valid <= 1'b1;
        frer_end <= e;
      end
    end
  end

  // Cut-through rule of the specification
  function automatic bit predict_ct(Frame f);
    int ingress = f.stream / 2;
    int in_speed = csr_port_speed[ingress*WTS_SPEED_W+:WTS_SPEED_W];
    int min_sdu = csr_port_max_len[ingress*WTS_LEN_W+:WTS_LEN_W] - 4;
    if (!f.ct_ok || f.stream % 2 == 1 || f.drop || (f.dest & ~f.flushed) == '0) return 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (f.dest[p]) begin
        int tc = csr_port_pcp_map[p*24+3*f.prio+:3];
        int sdu = csr_class_max_sdu[(p*WTS_NUM_TC+tc)*WTS_LEN_W+:WTS_LEN_W];
        if (!csr_port_ct_mode[p]) return 1'b0;
        if (csr_port_speed[p*WTS_SPEED_W+:WTS_SPEED_W] > in_speed) return 1'b0;
        if (sdu != 0 && sdu < min_sdu) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // An older stored frame of the stream whose end record is still out keeps
  // a later frame from cutting through
  function automatic bit stored_open(Frame f);
    foreach (stream_frames[f.stream][i]) begin
      Frame o = stream_frames[f.stream][i];
      if (o.id < f.id && o.decided && !o.drop && !o.ct_expect && !o.ended &&
          (o.dest & ~o.flushed) != '0)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // End records of a stream keep frame order, so a held one holds the later ones
  function automatic bit older_end_due(Frame f);
    foreach (stream_frames[f.stream][i]) begin
      Frame o = stream_frames[f.stream][i];
      if (o.id < f.id && !o.ended && !end_queue_has(o)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit end_queue_has(Frame f);
    foreach (end_queue[i]) if (end_queue[i] == f) return 1'b1;
    return 1'b0;
  endfunction

  // Queue manager model
  logic [WTS_DESC_W-1:0] queues[NQ][$];
  int enqueued = 0;
  int deq_dropped[NUM_PORTS];
  int deq_drop_events_expected[NQ];
  int blocked_until[NS];
  logic [WTS_DESC_W-1:0] deq_pipe_desc[3];
  logic [WTS_STREAM_W-1:0] deq_pipe_stream[3];
  logic deq_pipe_drop[3];
  logic deq_pipe_valid[3];
  int deq_rr = 0;
  // The class the selection requests on a port, or -1 for the highest
  int deq_only_tc[NUM_PORTS] = '{default: -1};
  // Cycles from the choice of a dequeue to its output, 1 to 3. The buffer
  // manager does not bound the time from an enqueue to its dequeue.
  int deq_latency = 3;
  int enq_cycle[$];
  bit enq_ct[$];
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk) begin
    if (bm_enq_valid) begin
      automatic int p = bm_enq_desc[WTS_DESC_PORT_LSB+:WTS_PORT_W];
      automatic int tc = bm_enq_desc[WTS_DESC_TC_LSB+:WTS_TC_W];
      queues[p*WTS_NUM_TC+tc].push_back(bm_enq_desc);
      enqueued++;
      enq_cycle.push_back(cycle);
      enq_ct.push_back(bm_enq_desc[WTS_DESC_CT_LSB]);
    end
  end

  // Egress stream of a class
  function automatic int class_stream(int p, int tc);
    return 2 * p + int'(deq_map[p][tc]);
  endfunction

  // Classes 0 to 3 on the preemptable stream, as the model dequeues them.
  // The queue state lets cut-through copies be opened ahead of their dequeue
  // unless a test turns that off.
  bit open_enable = 1'b1;

  // A test may change the map that bm sees and, apart from it, the one the
  // model dequeues with, as the selection takes a change only on an idle port
  /* verilator lint_off MULTIDRIVENPROC */
  logic [WTS_NUM_TC-1:0] pre_map[NUM_PORTS];
  logic [WTS_NUM_TC-1:0] deq_map[NUM_PORTS];
  /* verilator lint_on MULTIDRIVENPROC */

  initial begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      pre_map[p] = 8'h0F;
      deq_map[p] = 8'h0F;
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) pre_tc_pmac[p*WTS_NUM_TC+:WTS_NUM_TC] = pre_map[p];
  end

  always @(negedge clk) begin
    for (int q = 0; q < NQ; q++) qm_queue_busy[q] <= !open_enable || (queues[q].size() != 0);
  end

  always @(negedge clk) begin
    qm_deq_valid  <= deq_pipe_valid[deq_latency-1];
    qm_deq_stream <= deq_pipe_stream[deq_latency-1];
    qm_deq_drop   <= deq_pipe_drop[deq_latency-1];
    qm_deq_desc   <= deq_pipe_desc[deq_latency-1];
    for (int i = 2; i > 0; i--) begin
      deq_pipe_valid[i]  = deq_pipe_valid[i-1];
      deq_pipe_stream[i] = deq_pipe_stream[i-1];
      deq_pipe_drop[i]   = deq_pipe_drop[i-1];
      deq_pipe_desc[i]   = deq_pipe_desc[i-1];
    end
    deq_pipe_valid[0] = 1'b0;
    if (rst_n && (deq_enable || csr_port_rst != '0)) begin
      for (int k = 0; k < NS; k++) begin
        automatic int s = (deq_rr + k) % NS;
        automatic int p = s / 2;
        automatic int found = -1;
        if (!bm_rd_ctx_free[s] || blocked_until[s] > cycle) continue;
        if (!deq_enable && !csr_port_rst[p]) continue;
        if (deq_held[p] && !csr_port_rst[p]) continue;
        for (int tc = WTS_NUM_TC - 1; tc >= 0; tc--) begin
          if (deq_only_tc[p] >= 0 && tc != deq_only_tc[p]) continue;
          if (found < 0 && queues[p*WTS_NUM_TC+tc].size() > 0 && (csr_port_rst[p] || class_stream(
                  p, tc
              ) == s)) begin
            found = tc;
          end
        end
        if (found >= 0) begin
          automatic logic [WTS_DESC_W-1:0] desc = queues[p*WTS_NUM_TC+found].pop_front();
          automatic bit drop = csr_port_rst[p] || ($urandom_range(0, 99) < deq_drop_percent);
          deq_pipe_valid[0]  = 1'b1;
          deq_pipe_stream[0] = s[WTS_STREAM_W-1:0];
          deq_pipe_drop[0]   = drop;
          deq_pipe_desc[0]   = desc;
          blocked_until[s]   = cycle + 6;
          if (drop) begin
            if (desc[WTS_DESC_CT_LSB]) ct_deq_dropped++;
            deq_dropped[p]++;
            deq_drop_events_expected[p*WTS_NUM_TC+found]++;
          end
          deq_rr = s + 1;
          break;
        end
      end
    end
  end

  // Transmit model with credits
  int credit_due[NS][$];
  int stall_until[NS];
  int outstanding[NS];
  Frame rx_frame[NS];
  int rx_beat_index[NS];
  int delivered[NUM_PORTS];
  int last_read_id[NUM_PORTS][NS][WTS_NUM_TC];
  /* verilator lint_off PROCASSINIT */
  int beats_out = 0;
  int err_copies = 0;
  int marker_beats = 0;
  int ct_copies = 0;
  int ct_early = 0;
  int bad_early = 0;
  int ct_deq_dropped = 0;
  /* verilator lint_on PROCASSINIT */

  // Beats of a held frame keep their credits until the hold falls, as the
  // egress FIFO keeps them. A discard drops the frame and returns them.
  int held_credits[NS];
  bit rx_held[NS];
  bit rx_superseded[NS];
  int rx_held_last_id[NS];
  bit rx_mid[NS];
  logic [NS-1:0] hold_q;
  int held_frames;
  int held_discards;
  int held_merges;
  int opens_in_request;
  int pf_ct_loads;
  int opens_after_lookup;
  int opened[NS];
  // Streams that the egress reports busy whatever the model holds, as for a
  // frame on the MAC
  /* verilator lint_off PROCASSINIT */
  logic [NS-1:0] busy_force = '0;
  /* verilator lint_on PROCASSINIT */
  int shared_beats;
  int shared_copies;

  always_comb begin
    for (int s = 0; s < NS; s++)
      tx_stream_busy[s] = busy_force[s] || (!bm_pf_hold[s] && (outstanding[s] > 0 || rx_mid[s]));
  end

  always @(negedge clk) begin
    tx_credit <= '0;
    for (int s = 0; s < NS; s++) begin
      if (hold_q[s] && !bm_pf_hold[s]) begin
        repeat (held_credits[s]) credit_due[s].push_back(cycle + $urandom_range(1, credit_delay_max));
        held_credits[s] = 0;
      end
    end
    hold_q <= bm_pf_hold;
    for (int s = 0; s < NS; s++) begin
      if (stall_percent > 0 && stall_until[s] < cycle && $urandom_range(
              0, 9999
          ) < stall_percent) begin
        stall_until[s] = cycle + $urandom_range(50, 300);
      end
      if (credit_due[s].size() > 0 && credit_due[s][0] <= cycle && stall_until[s] <= cycle) begin
        void'(credit_due[s].pop_front());
        tx_credit[s] <= 1'b1;
        outstanding[s]--;
      end
    end
  end

  // A reset request empties the output queue of both streams of its port,
  // as wts_tx does from its rise. A frame read by a held copy while its hold
  // is still up is undone, to be read again from its head, and no beat of
  // that copy may come again before its first beat. Any other copy not yet
  // whole is counted as discarded, and the rest of its beats are dropped.
  /* verilator lint_off PROCASSINIT */
  bit tx_flushed[NS] = '{default: 1'b0};
  bit rx_read_held[NS] = '{default: 1'b0};
  int tx_discards[NUM_PORTS] = '{default: 0};
  int tx_orphans = 0;
  /* verilator lint_on PROCASSINIT */
  logic [NUM_PORTS-1:0] req_q;
  logic [NS-1:0] live_q;

  always @(posedge clk) req_q <= csr_port_rst_req;

  always @(posedge clk) begin
    for (int s = 0; s < NS; s++) begin
      automatic int p = s / 2;
      if (rst_n && csr_port_rst_req[p]) begin
        if (rx_frame[s] != null && !rx_superseded[s] && (rx_held[s] || rx_mid[s])) begin
          automatic Frame f = rx_frame[s];
          automatic int tc = csr_port_pcp_map[p*24+3*f.prio+:3];
          automatic bit held_now = rx_read_held[s] && bm_pf_hold[s];
          if (f.delivered[p]) begin
            f.delivered[p] = 1'b0;
            delivered[p]--;
          end
          if (held_now) begin
            last_read_id[p][f.stream][tc] = rx_held_last_id[s];
            if (f.ct_expect) ct_copies--;
            tx_flushed[s] = 1'b1;
          end else begin
            f.tx_discarded[p] = 1'b1;
            tx_discards[p]++;
          end
        end
        repeat (held_credits[s]) credit_due[s].push_back(cycle + $urandom_range(1, credit_delay_max));
        held_credits[s] = 0;
        rx_frame[s] = null;
        rx_held[s] = 1'b0;
        rx_superseded[s] = 1'b0;
        rx_mid[s] = 1'b0;
      end
    end

    // Undo the copy of a held frame that the buffer manager discards, ahead
    // of a beat of the next frame in the same cycle
    for (int s = 0; s < NS; s++) begin
      if (rst_n && bm_pf_discard[s]) begin
        held_discards++;
        check(bm_pf_hold[s], $sformatf("stream %0d discard with the hold up", s));
        if (rx_held[s] && rx_frame[s] != null && !rx_superseded[s]) begin
          automatic Frame f = rx_frame[s];
          automatic int p = s / 2;
          automatic int tc = csr_port_pcp_map[p*24+3*f.prio+:3];
          if (f.delivered[p]) begin
            f.delivered[p] = 1'b0;
            delivered[p]--;
          end
          last_read_id[p][f.stream][tc] = rx_held_last_id[s];
          if (f.ct_expect) ct_copies--;
        end
        if (rx_superseded[s] && rx_frame[s] != null && rx_frame[s].ct_expect) ct_copies--;
        rx_frame[s] = null;
        rx_held[s] = 1'b0;
        rx_superseded[s] = 1'b0;
        rx_mid[s] = 1'b0;
      end else if (rst_n && !bm_pf_hold[s]) begin
        rx_held[s] = 1'b0;
      end
    end
    if (bm_rd_valid && $countones(bm_rd_mask) > 1) begin
      shared_beats++;
      shared_copies += $countones(bm_rd_mask) - 1;
    end
    if (bm_rd_valid) check(bm_rd_mask[bm_rd[WTS_RD_STREAM_LSB+:WTS_STREAM_W]],
                           "beat's stream in its stream mask");
    for (int s = 0; s < NS; s++) begin
    if (bm_rd_valid && bm_rd_mask[s]) begin
      automatic int p = s / 2;
      automatic bit first = bm_rd[WTS_RD_FIRST_LSB];
      automatic bit last = bm_rd[WTS_RD_LAST_LSB];
      automatic int bytes = bm_rd[WTS_RD_BYTES_LSB+:WTS_BEAT_BYTES_W];
      automatic bit orphan = !first && rx_frame[s] == null;
      beats_out++;
      outstanding[s]++;
      if (outstanding[s] > WTS_TX_CREDITS) check(0, $sformatf("stream %0d over its credits", s));
      if (bm_pf_hold[s] && !orphan) held_credits[s]++;
      else credit_due[s].push_back(cycle + $urandom_range(1, credit_delay_max));

      // A beat that comes after the request without a first beat is dropped
      // by the egress unit, and the rest of its copy with it
      if (orphan && tx_flushed[s] && !csr_port_rst_req[p] && !req_q[p]) begin
        tx_orphans++;
        check(0, $sformatf("stream %0d: beat without its first beat after a reset request, copy lost",
                           s));
      end
      if (first) begin
        tx_flushed[s] = 1'b0;
        rx_read_held[s] = live_q[s];
      end
      rx_mid[s] = !last;
      if (first) begin
        automatic int id = {bm_rd[23:16], bm_rd[15:8], bm_rd[7:0]};
        rx_beat_index[s] = 0;
        rx_frame[s] = by_id.exists(id) ? by_id[id] : null;
        rx_held[s] = bm_pf_hold[s];
        if (bm_pf_hold[s]) held_frames++;
        if (rx_frame[s] == null) begin
          check(0, $sformatf("stream %0d: unknown frame id %0d", s, id));
        end else begin
          automatic Frame f = rx_frame[s];
          automatic int   tc = csr_port_pcp_map[p*24+3*f.prio+:3];
          check(f.dest[p] && !f.drop && (f.good || f.ct_expect) && !f.flushed[p] && !f.delivered[p],
                $sformatf("frame %0d is not due on port %0d", f.id, p));
          check(bm_rd[WTS_RD_LEN_LSB+:WTS_LEN_W] == (f.ct_expect ? 0 : f.len), $sformatf(
                "frame %0d length %0d, %s expected",
                f.id,
                bm_rd[WTS_RD_LEN_LSB+:WTS_LEN_W],
                mode_name(
                    f.ct_expect
                )
                ));
          // After a class map change the copy can be dequeued on the other
          // stream of its port while a held copy of it waits there to be
          // discarded
          if (rx_held[s^1] && rx_frame[s^1] == f) begin
            rx_superseded[s^1] = 1'b1;
            last_read_id[p][f.stream][tc] = rx_held_last_id[s^1];
          end
          rx_held_last_id[s] = last_read_id[p][f.stream][tc];
          check(f.id > last_read_id[p][f.stream][tc], $sformatf(
                "frame %0d after frame %0d of stream %0d in queue %0d",
                f.id,
                last_read_id[p][f.stream][tc],
                f.stream,
                p * WTS_NUM_TC + tc
                ));
          last_read_id[p][f.stream][tc] = f.id;
          if (f.ct_expect) begin
            ct_copies++;
            if (f.beats_sent < (f.len + 31) / 32) ct_early++;
            if (!f.good && !f.ended) bad_early++;
          end
          check(bm_rd[WTS_RD_FI_LSB+:WTS_FI_W] == f.fi, $sformatf("frame %0d frame info", f.id));
          check(bm_rd[WTS_RD_EDIT_LSB+:WTS_EDIT_W] == {f.insert[p], f.strip[p], f.untag[p]},
                $sformatf("frame %0d edit bits", f.id));
        end
      end
      if (rx_frame[s] != null) begin
        automatic Frame f = rx_frame[s];
        automatic int   b = rx_beat_index[s];
        automatic int   beats = (f.cut_beats > 0) ? f.cut_beats : (f.len + 31) / 32;
        // A cut frame ends on its last stored beat, or, if that beat was
        // read before the cut, on a marker beat of one zero byte after it
        automatic bit   mark = (f.cut_beats > 0) && (b == beats);
        automatic bit   cut_end = (f.cut_beats > 0) && (b == beats - 1);
        automatic int   want = mark ? 1 : (b == beats - 1 && f.cut_beats == 0) ? f.len - 32 * b : 32;
        automatic bit   same = (bytes == want) && (cut_end || last == (b >= beats - 1));
        automatic bit   err_due = last && f.ct_expect && (!f.good || f.cut_beats > 0);
        for (int i = 0; i < want && i < 32; i++)
          if (bm_rd[8*i+:8] != (mark ? 8'h00 : f.data[32*b+i])) same = 0;
        if (b < beats || mark)
          check(same && bm_rd[WTS_RD_ERR_LSB] == err_due, $sformatf(
                "frame %0d beat %0d on stream %0d: %0d bytes, last %0b, error %0b, expected %0d, %0b, %0b",
                f.id, b, s, bytes, last, bm_rd[WTS_RD_ERR_LSB], want, b >= beats - 1, err_due));
        else check(0, $sformatf("frame %0d: beat past its end", f.id));
        if (mark) marker_beats++;

        // The reader never passes the writer. Below 10 Gb/s a beat is read
        // once it is stored, at 10 Gb/s once the next one is, and the last
        // beat once the end record is in.
        if (last) begin
          if (f.cut_beats == 0)
            check(f.ended && f.end_cycle < cycle, $sformatf(
                  "frame %0d: last beat read before its end record", f.id));
        end else if (csr_port_speed[p*WTS_SPEED_W+:WTS_SPEED_W] == WTS_SPEED_10G) begin
          check(f.sent_cycle.size() > b + 1 && f.sent_cycle[b+1] < cycle, $sformatf(
                "frame %0d: beat %0d read before beat %0d was written", f.id, b, b + 1));
        end else begin
          check(f.sent_cycle.size() > b && f.sent_cycle[b] < cycle, $sformatf(
                "frame %0d: beat %0d read before it was written", f.id, b));
        end
        if (bm_rd[WTS_RD_ERR_LSB]) err_copies++;
        rx_beat_index[s]++;
        if (last) begin
          f.delivered[p] = 1'b1;
          delivered[p]++;
        end
      end
    end
    end

    // Note the held contexts of this cycle, whose reads are on bm_rd next
    live_q = dut.u_read.hs_live;
    if (rst_n && dut.u_read.deq_merge) held_merges++;
    if (rst_n && dut.u_read.u_open.op_try && dut.u_read.u_open.op_mask[1] && csr_port_rst_req[1])
      opens_in_request++;
    if (rst_n && dut.u_read.pf_load && qm_pf_desc[WTS_DESC_CT_LSB]) pf_ct_loads++;
    if (rst_n && dut.u_read.u_open.op_valid && qm_pf_valid && qm_pf_desc[WTS_DESC_CT_LSB])
      opens_after_lookup++;
    for (int s = 0; s < NS; s++) if (rst_n && dut.u_read.op_open[s]) opened[s]++;
  end

  // Drop events
  int frame_drops[WTS_NUM_REASONS];
  int copy_drops[WTS_NUM_REASONS];
  int copy_drop_queue[WTS_NUM_REASONS][NQ];

  always @(posedge clk) begin
    if (rst_n && bm_drop_valid) begin
      if (bm_drop[WTS_DROPS_FRAME_LSB]) frame_drops[bm_drop[WTS_DROPS_REASON_LSB+:WTS_REASON_W]]++;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (bm_drop[WTS_DROPS_QMASK_LSB+p]) begin
          automatic int reason = bm_drop[WTS_DROPS_QREASON_LSB+WTS_REASON_W*p+:WTS_REASON_W];
          automatic int q = p * WTS_NUM_TC + bm_drop[WTS_DROPS_QTC_LSB+WTS_TC_W*p+:WTS_TC_W];
          copy_drops[reason]++;
          copy_drop_queue[reason][q]++;
        end
      end
    end
  end

  // Register defaults
  task automatic set_defaults();
    csr_port_ct_mode = '0;
    csr_port_speed = '0;
    csr_port_max_len = '0;
    csr_port_pcp_map = '0;
    csr_port_sched_tc = '0;
    csr_port_cell_limit = '0;
    csr_port_desc_limit = '0;
    csr_class_cell_limit = '0;
    csr_class_desc_limit = '0;
    csr_class_max_sdu = '0;
    csr_sched_cell_reserve = '0;
    csr_sched_desc_reserve = '0;
    csr_port_rst = '0;
    csr_port_rst_req = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      csr_port_max_len[p*WTS_LEN_W+:WTS_LEN_W]   = MAX_LEN;
      csr_port_speed[p*WTS_SPEED_W+:WTS_SPEED_W] = p % 4;
      for (int i = 0; i < 8; i++) csr_port_pcp_map[p*24+3*i+:3] = i[2:0];
      csr_port_sched_tc[p*WTS_NUM_TC+7] = 1'b1;
    end
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  // Wait until every frame is ended and the buffer is idle
  task automatic drain(int limit);
    int waited = 0;
    while (waited < limit) begin
      bit idle = 1'b1;
      foreach (current[s]) if (current[s] != null) idle = 0;
      foreach (frames[i]) if (!frames[i].ended) idle = 0;
      if (idle && bm_free_count == NUM_CELLS && bm_rd_ctx_free == '1) break;
      @(posedge clk);
      waited++;
    end
  endtask

  // Check the ledger once everything has left
  task automatic check_ledger();
    int expect_port[NUM_PORTS];
    int expect_frame_drops[WTS_NUM_REASONS];
    int expect_flush = 0;
    int expect_err = 0;
    foreach (frames[i]) begin
      Frame f = frames[i];
      if (f.drop) begin
        expect_frame_drops[f.reason]++;
      end else begin
        expect_flush += $countones(f.flushed);
        if (f.dest & ~f.flushed) begin
          if (!f.good) expect_frame_drops[f.end_reason]++;
          if (!f.good && f.ct_expect) expect_err += $countones(f.dest & ~f.flushed);
          if (f.good || f.ct_expect)
            for (int p = 0; p < NUM_PORTS; p++) if (f.dest[p] && !f.flushed[p]) expect_port[p]++;
        end
      end
    end
    if (deq_drop_percent == 0) begin
      check(err_copies == expect_err, $sformatf(
            "%0d error-marked copies, %0d expected", err_copies, expect_err));
    end else begin
      check(err_copies <= expect_err, $sformatf(
            "%0d error-marked copies, at most %0d expected", err_copies, expect_err));
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      check(delivered[p] + deq_dropped[p] + tx_discards[p] == expect_port[p], $sformatf(
            "port %0d: %0d delivered + %0d dropped + %0d discarded in egress, %0d expected",
            p,
            delivered[p],
            deq_dropped[p],
            tx_discards[p],
            expect_port[p]
            ));
    end
    for (int r = 0; r < WTS_NUM_REASONS; r++) begin
      if (r == WTS_DROP_PORT_FLUSH || r == WTS_DROP_QUEUE_MAX_SDU) continue;
      check(frame_drops[r] == expect_frame_drops[r], $sformatf(
            "reason %0d: %0d frame drops, %0d expected", r, frame_drops[r], expect_frame_drops[r]));
      if (r != WTS_DROP_PORT_FLUSH)
        check(copy_drops[r] == 0, $sformatf("reason %0d: %0d copy drops", r, copy_drops[r]));
    end
    for (int q = 0; q < NQ; q++) begin
      check(
          copy_drop_queue[WTS_DROP_QUEUE_MAX_SDU][q] + copy_drop_queue[WTS_DROP_PORT_FLUSH][q] ==
            deq_drop_events_expected[q] + admit_flush_expected(
          q), $sformatf("queue %0d: copy drop events", q));
    end
    check(
        copy_drops[WTS_DROP_PORT_FLUSH] + copy_drops[WTS_DROP_QUEUE_MAX_SDU] ==
          expect_flush + deq_dropped.sum(),
        "copy drop total");
    check_idle();
    check_charges();
  endtask

  function automatic int admit_flush_expected(int q);
    int n = 0;
    foreach (frames[i]) begin
      Frame f = frames[i];
      if (!f.drop && f.flushed[q/WTS_NUM_TC] && f.prio == q % WTS_NUM_TC) n++;
    end
    return n;
  endfunction

  task automatic check_idle();
    check(bm_free_count == NUM_CELLS, $sformatf("free count %0d after drain", bm_free_count));
    check(bm_used_count == 0 && bm_inflight_count == 0, $sformatf(
          "used %0d in flight %0d after drain", bm_used_count, bm_inflight_count));
    check(bm_rd_ctx_free == '1, "read contexts idle");
    check(bm_port_flushed == '1, "no port holds a copy");
  endtask

  // Every admission charge is given back once the buffer is empty
  task automatic check_charges();
    check(
        dut.u_admit.pool_sched_cells == 0 && dut.u_admit.pool_bulk_cells == 0 &&
            dut.u_admit.pool_sched_descs == 0 && dut.u_admit.pool_bulk_descs == 0,
        $sformatf(
        "pools back to zero, cells %0d scheduled %0d bulk, descriptors %0d scheduled %0d bulk",
        dut.u_admit.pool_sched_cells,
        dut.u_admit.pool_bulk_cells,
        dut.u_admit.pool_sched_descs,
        dut.u_admit.pool_bulk_descs
        ));
    for (int p = 0; p < NUM_PORTS; p++) begin
      check(dut.u_admit.port_cells[p] == 0 && dut.u_admit.port_descs[p] == 0, $sformatf(
            "port %0d charges back to zero, %0d cells %0d descriptors",
            p,
            dut.u_admit.port_cells[p],
            dut.u_admit.port_descs[p]
            ));
    end
  endtask

  // Reset and wait for the count sweep
  task automatic reset_dut();
    rst_n = 1'b0;
    rx_beat_valid = 1'b0;
    frer_dec_valid = 1'b0;
    frer_end_valid = 1'b0;
    qm_deq_valid = 1'b0;
    tx_credit = '0;
    foreach (deq_pipe_valid[i]) deq_pipe_valid[i] = 1'b0;
    foreach (last_read_id[p, s, tc]) last_read_id[p][s][tc] = -1;
    set_defaults();
    wait_cycles(4);
    rst_n = 1'b1;
    while (!bm_init_done) @(posedge clk);
    check(bm_free_count == NUM_CELLS, "all cells free after reset");
    $display("[%0d] reset done, %0d cells", cycle, NUM_CELLS);
  endtask

  // Run random traffic until every frame is ended and drained
  task automatic run_traffic(int frames_wanted, int limit);
    target_frames = frames.size() + frames_wanted;
    traffic_on = 1'b1;
    while (frames.size() < target_frames && cycle < limit) begin
      wait_cycles(500);
      $display("[%0d] %0d frames started, %0d copies enqueued, %0d beats out, free %0d", cycle,
               frames.size(), enqueued, beats_out, bm_free_count);
    end
    drain(20000);
    traffic_on = 1'b0;
  endtask

  // Request lengths of the held reset test, the last one long enough to
  // meet the dequeue
  localparam int HELD_RESET_WIDTHS[3] = '{1, 3, 10};

  // Requests of the held-again test: length, cycles to a second request of
  // the same length (0 for none), and whether the prefetch choice falls and
  // rises again in the middle of the request
  localparam int AGAIN_CASES = 7;
  localparam int AGAIN_WIDTHS[AGAIN_CASES] = '{1, 2, 6, 40, 40, 3, 3};
  localparam int AGAIN_GAPS[AGAIN_CASES] = '{0, 0, 0, 0, 0, 1, 5};
  localparam bit AGAIN_RENEW[AGAIN_CASES] = '{0, 0, 0, 0, 1, 0, 0};
  // Beats a prefetch holds, and beats an opened copy holds, its credits
  localparam int PF_HELD_BEATS = 5;

  // Exact admission model
  int m_qcells[NQ];
  int m_qdescs[NQ];
  int m_pcells[NUM_PORTS];
  int m_pdescs[NUM_PORTS];
  int m_sched_cells;
  int m_bulk_cells;
  int m_sched_descs;
  int m_bulk_descs;

  function automatic int limit_of(logic [NQ*14-1:0] v, int i);
    return v[i*14+:14];
  endfunction

  // Predict the admitted copies of a frame; returns the admitted mask
  function automatic bit [NUM_PORTS-1:0] predict(Frame f, output int cell_refusals,
                                                 output int desc_refusals);
    bit [NUM_PORTS-1:0] cand = '0;
    bit [NUM_PORTS-1:0] sched = '0;
    bit [NUM_PORTS-1:0] desc_ok;
    int n_sched = 0;
    int n_bulk = 0;
    int cells = (f.len + 127) / 128;
    bit bulk_ok;
    bit sched_ok;
    bit frame_sched;
    bit cell_ok;
    cell_refusals = 0;
    desc_refusals = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      int q = p * WTS_NUM_TC + f.prio;
      int cl = limit_of(csr_class_cell_limit, q);
      int dl = limit_of(csr_class_desc_limit, q);
      int pl = csr_port_cell_limit[p*14+:14];
      int pdl = csr_port_desc_limit[p*14+:14];
      if (!f.dest[p] || f.flushed[p]) continue;
      sched[p] = csr_port_sched_tc[p*WTS_NUM_TC+f.prio];
      if (!((cl == 0 || m_qcells[q] + NEED <= cl) && (pl == 0 || m_pcells[p] + NEED <= pl)))
        cell_refusals++;
      else if (!((dl == 0 || m_qdescs[q] + 1 <= dl) && (pdl == 0 || m_pdescs[p] + 1 <= pdl)))
        desc_refusals++;
      else cand[p] = 1'b1;
    end
    n_sched = $countones(cand & sched);
    n_bulk = $countones(cand & ~sched);
    bulk_ok  = m_bulk_descs + n_bulk <= NUM_CELLS - csr_sched_desc_reserve &&
        m_sched_descs + m_bulk_descs + n_bulk <= NUM_CELLS;
    sched_ok = m_sched_descs + m_bulk_descs + (bulk_ok ? n_bulk : 0) + n_sched <= NUM_CELLS;
    desc_ok = (bulk_ok ? cand & ~sched : '0) | (sched_ok ? cand & sched : '0);
    desc_refusals += $countones(cand & ~desc_ok);
    frame_sched = |(desc_ok & sched);
    cell_ok = (m_sched_cells + m_bulk_cells + NEED <= NUM_CELLS - HEADROOM) &&
        (frame_sched || m_bulk_cells + NEED <= NUM_CELLS - HEADROOM - csr_sched_cell_reserve);
    if (!cell_ok) begin
      cell_refusals += $countones(desc_ok);
      return '0;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (desc_ok[p]) begin
        int q = p * WTS_NUM_TC + f.prio;
        m_qcells[q] += f.good ? cells : 0;
        m_pcells[p] += f.good ? cells : 0;
        m_qdescs[q] += f.good ? 1 : 0;
        m_pdescs[p] += f.good ? 1 : 0;
        if (f.good) begin
          if (sched[p]) m_sched_descs++;
          else m_bulk_descs++;
        end
      end
    end
    if (desc_ok != '0 && f.good) begin
      if (frame_sched) m_sched_cells += cells;
      else m_bulk_cells += cells;
    end
    return desc_ok;
  endfunction

  // Send one frame and compare the admission outcome with the model
  task automatic admit_one(int stream, int len, bit [NUM_PORTS-1:0] dest, int prio, string what);
    int before_enq = enqueued;
    int before_cells = copy_drops[WTS_DROP_ADMIT_CELLS];
    int before_descs = copy_drops[WTS_DROP_ADMIT_DESC];
    int cell_refusals;
    int desc_refusals;
    bit [NUM_PORTS-1:0] admitted;
    Frame f;
    fixed_dest = dest;
    fixed_prio = prio;
    fixed_stream = stream;
    min_len = len;
    max_len = len;
    start_percent = 100;
    beat_percent = 100;
    target_frames = frames.size() + 1;
    traffic_on = 1'b1;
    while (frames.size() < target_frames) @(posedge clk);
    traffic_on = 1'b0;
    f = frames[frames.size()-1];
    wait (f.ended);
    wait_cycles(30);
    admitted = predict(f, cell_refusals, desc_refusals);
    check(enqueued - before_enq == (f.good ? $countones(admitted) : 0), $sformatf(
          "%s: %0d copies enqueued, %0d predicted",
          what,
          enqueued - before_enq,
          f.good ? $countones(
              admitted
          ) : 0
          ));
    check(copy_drops[WTS_DROP_ADMIT_CELLS] - before_cells == cell_refusals, $sformatf(
          "%s: %0d cell refusals, %0d predicted",
          what,
          copy_drops[WTS_DROP_ADMIT_CELLS] - before_cells,
          cell_refusals
          ));
    check(copy_drops[WTS_DROP_ADMIT_DESC] - before_descs == desc_refusals, $sformatf(
          "%s: %0d descriptor refusals, %0d predicted",
          what,
          copy_drops[WTS_DROP_ADMIT_DESC] - before_descs,
          desc_refusals
          ));
    check(bm_free_count + bm_used_count + bm_inflight_count == NUM_CELLS, $sformatf(
          "%s: conservation", what));
  endtask

  task automatic clear_model();
    foreach (m_qcells[i]) m_qcells[i] = 0;
    foreach (m_qdescs[i]) m_qdescs[i] = 0;
    foreach (m_pcells[i]) m_pcells[i] = 0;
    foreach (m_pdescs[i]) m_pdescs[i] = 0;
    m_sched_cells = 0;
    m_bulk_cells  = 0;
    m_sched_descs = 0;
    m_bulk_descs  = 0;
  endtask

  // Release everything held in the queue model
  task automatic release_all();
    deq_enable = 1'b1;
    drain(20000);
    deq_enable = 1'b0;
    clear_model();
    check(bm_free_count == NUM_CELLS, $sformatf("released, free %0d", bm_free_count));
  endtask

  task automatic test_admission();
    deq_enable = 1'b0;
    multicast_percent = 0;
    clear_model();

    $display("[%0d] class cell limit and settle", cycle);
    csr_class_cell_limit[(1*WTS_NUM_TC+2)*14+:14] = 30;
    for (int i = 0; i < 12; i++)
      admit_one(0, 200, 4'b0010, 2, $sformatf("class cell limit %0d", i));
    release_all();

    $display("[%0d] port descriptor limit and multicast", cycle);
    csr_class_cell_limit = '0;
    csr_port_desc_limit[2*14+:14] = 3;
    for (int i = 0; i < 5; i++)
      admit_one(0, 100, 4'b0110, 1, $sformatf("port descriptor limit %0d", i));
    release_all();

    $display("[%0d] scheduled cell reserve", cycle);
    csr_port_desc_limit = '0;
    csr_sched_cell_reserve = 100;
    for (int i = 0; i < 13; i++)
      admit_one(2 * (i % 3), 1500, 4'b1000, 0, $sformatf("bulk fill %0d", i));
    for (int i = 0; i < 10; i++)
      admit_one(2 * (i % 3), 1500, 4'b1000, 7, $sformatf("scheduled fill %0d", i));
    release_all();

    $display("[%0d] scheduled descriptor reserve", cycle);
    csr_sched_cell_reserve = 0;
    csr_sched_desc_reserve = NUM_CELLS - 6;
    for (int i = 0; i < 5; i++) admit_one(0, 64, 4'b1110, 0, $sformatf("bulk descriptors %0d", i));
    for (int i = 0; i < 3; i++)
      admit_one(0, 64, 4'b1110, 7, $sformatf("scheduled descriptors %0d", i));
    release_all();
    csr_sched_desc_reserve = 0;

    $display("[%0d] bulk beside scheduled cells above the reserve", cycle);
    csr_sched_cell_reserve = 2 * NEED;
    for (int i = 0; i < 10; i++)
      admit_one(2 * (i % 3), 1500, 4'b1000, 7, $sformatf("scheduled above reserve %0d", i));
    for (int i = 0; i < 12; i++)
      admit_one(2 * (i % 3), 1500, 4'b1000, 0, $sformatf("bulk beside scheduled %0d", i));
    check(frame_drops[WTS_DROP_BUFFER_FULL] == 0, "no frame cut for lack of a cell");
    release_all();
    csr_sched_cell_reserve = 0;

    $display("[%0d] bad frames release their reservation", cycle);
    csr_class_cell_limit[(3*WTS_NUM_TC+5)*14+:14] = 2 * NEED;
    bad_percent = 100;
    for (int i = 0; i < 4; i++) admit_one(0, 300, 4'b1000, 5, $sformatf("bad frame %0d", i));
    bad_percent = 0;
    for (int i = 0; i < 2; i++) admit_one(0, 300, 4'b1000, 5, $sformatf("good after bad %0d", i));
    release_all();
    fixed_dest   = -1;
    fixed_prio   = -1;
    fixed_stream = -1;
    check_idle();
    check_charges();
  endtask

  // Scheduled frames to one port while bulk to the held ports fills the
  // shared pool from every stream
  task automatic test_headroom();
    int sched_queue;
    int sched_frames = 0;
    int sched_delivered = 0;
    int bulk_refused;
    sched_port = NUM_PORTS - 1;
    sched_queue = sched_port * WTS_NUM_TC + 7;
    sched_every = 4;
    multicast_percent = 0;
    fixed_prio = 0;
    min_len = 1400;
    max_len = 1514;
    beat_percent = 100;
    start_percent = 100;
    decide_min = 8;
    decide_max = 40;
    csr_sched_cell_reserve = 14'(NUM_CELLS / 8);
    deq_held = '1;
    deq_held[sched_port] = 1'b0;
    $display("[%0d] headroom: port %0d class 7 scheduled, reserve %0d cells, headroom %0d", cycle,
             sched_port, csr_sched_cell_reserve, HEADROOM);

    target_frames = 1200;
    traffic_on = 1'b1;
    while (frames.size() < target_frames && cycle < 300000) begin
      wait_cycles(2000);
      $display("[%0d] %0d frames started, %0d copies enqueued, free %0d, %0d cell refusals", cycle,
               frames.size(), enqueued, bm_free_count, copy_drops[WTS_DROP_ADMIT_CELLS]);
    end
    traffic_on = 1'b0;
    wait_cycles(3000);

    foreach (frames[i]) begin
      if (frames[i].sched) begin
        sched_frames++;
        if (frames[i].delivered[sched_port]) sched_delivered++;
      end
    end
    bulk_refused = copy_drops[WTS_DROP_ADMIT_CELLS] - copy_drop_queue[WTS_DROP_ADMIT_CELLS][sched_queue];
    $display("[%0d] headroom: %0d of %0d scheduled frames delivered, %0d bulk copies refused",
             cycle, sched_delivered, sched_frames, bulk_refused);
    check(bulk_refused > 0, "bulk filled its pool");
    check(
        copy_drop_queue[WTS_DROP_ADMIT_CELLS][sched_queue] == 0, $sformatf(
        "%0d scheduled copies refused for cells", copy_drop_queue[WTS_DROP_ADMIT_CELLS][sched_queue]
        ));
    check(frame_drops[WTS_DROP_BUFFER_FULL] == 0, $sformatf(
          "%0d frames cut for lack of a free cell", frame_drops[WTS_DROP_BUFFER_FULL]));
    check(sched_frames > 100 && sched_delivered == sched_frames, $sformatf(
          "%0d of %0d scheduled frames delivered", sched_delivered, sched_frames));

    $display("[%0d] headroom: releasing the held ports", cycle);
    deq_held = '0;
    drain(40000);
    check_idle();
    check_charges();
  endtask

  // Exhaust the free cells with decisions held, then cut a frame at its
  // reservation
  task automatic test_buffer_full();
    int decision_drops[WTS_NUM_REASONS];
    int victims = 0;
    int cut_victims = 0;
    int delivered_ok = 1;
    Frame f;

    $display("[%0d] buffer full: decisions held while 8 streams write 1,500-byte frames", cycle);
    multicast_percent = 0;
    fixed_dest = 1;
    drop_streams = 6;
    min_len = 1500;
    max_len = 1500;
    beat_percent = 100;
    start_percent = 100;
    decide_hold = 1'b1;
    model_cells = 0;
    target_frames = 3 * NS;
    traffic_on = 1'b1;
    while (frames.size() < target_frames) @(posedge clk);
    foreach (current[s]) while (current[s] != null) @(posedge clk);
    traffic_on = 1'b0;
    wait_cycles(10);
    $display("[%0d] %0d cells free with %0d decisions waiting", cycle, bm_free_count,
             decide_queue.size());
    check(bm_free_count == 0, $sformatf("free cells used up, %0d left", bm_free_count));
    foreach (frames[i]) begin
      if (frames[i].drop) decision_drops[frames[i].reason]++;
      else victims++;
      if (!frames[i].drop && frames[i].model_cut) cut_victims++;
    end
    check(cut_victims > 0 && cut_victims < victims, $sformatf(
          "model cuts %0d of %0d forwarded frames", cut_victims, victims));

    $display("[%0d] buffer full: decisions released", cycle);
    decide_hold = 1'b0;
    drain(20000);
    foreach (frames[i]) begin
      f = frames[i];
      if (!f.drop && f.delivered[0] == f.model_cut) delivered_ok = 0;
    end
    check(delivered_ok, "every uncut forwarded frame delivered, no cut one");
    check(
        frame_drops[WTS_DROP_BUFFER_FULL] == cut_victims, $sformatf(
        "%0d BUFFER_FULL frame drops, %0d expected", frame_drops[WTS_DROP_BUFFER_FULL], cut_victims
        ));
    foreach (decision_drops[r]) begin
      if (r != WTS_DROP_BUFFER_FULL) begin
        check(frame_drops[r] == decision_drops[r], $sformatf(
              "reason %0d: %0d frame drops, %0d expected", r, frame_drops[r], decision_drops[r]));
      end
    end
    check(copy_drops.sum() == 0, "no copy refused");
    check_idle();
    check_charges();

    // PORT_MAX_LEN of the ingress port rises after the decision, so the frame
    // grows past the two cells reserved for 256 bytes
    $display("[%0d] buffer full: 1,000-byte frame decided under a 256-byte PORT_MAX_LEN", cycle);
    drop_streams = 0;
    decide_min = 1;
    decide_max = 1;
    min_len = 1000;
    max_len = 1000;
    fixed_stream = 2;
    csr_port_max_len[1*WTS_LEN_W+:WTS_LEN_W] = 256;
    target_frames = frames.size() + 1;
    traffic_on = 1'b1;
    while (frames.size() < target_frames) @(posedge clk);
    traffic_on = 1'b0;
    f = frames[frames.size()-1];
    while (!f.decided) @(posedge clk);
    wait_cycles(1);
    csr_port_max_len[1*WTS_LEN_W+:WTS_LEN_W] = MAX_LEN;
    drain(20000);
    check(frame_drops[WTS_DROP_BUFFER_FULL] == cut_victims + 1, $sformatf(
          "frame cut at its reservation, %0d BUFFER_FULL drops", frame_drops[WTS_DROP_BUFFER_FULL]
          ));
    check(!f.delivered[0], "cut frame not delivered");
    check_idle();
    check_charges();
    fixed_dest   = -1;
    fixed_stream = -1;
  endtask

  // Cut-through mode on every port, all at one speed
  task automatic ct_setup(int speed);
    csr_port_ct_mode = '1;
    for (int p = 0; p < NUM_PORTS; p++) csr_port_speed[p*WTS_SPEED_W+:WTS_SPEED_W] = speed[1:0];
  endtask

  task automatic report_ct();
    $display(
        "[%0d] %0d cut-through copies, %0d started before their writer finished, %0d error-marked",
        cycle, ct_copies, ct_early, err_copies);
    $display("[%0d] %0d bad frames started before their end record, %0d cut-through copies dropped",
             cycle, bad_early, ct_deq_dropped);
    $display("[%0d] %0d copies held ahead of their dequeue, %0d discarded, %0d beats read once for several streams (%0d extra copies)",
             cycle, held_frames, held_discards, shared_beats, shared_copies);
  endtask

  // Send one frame, wait for its decision and check the predicted mode
  task automatic send_one(int stream, int len, bit [NUM_PORTS-1:0] dest, int prio, bit ct_ok,
                          bit ct_wanted, string what, output Frame f);
    fixed_dest = dest;
    fixed_prio = prio;
    fixed_stream = stream;
    min_len = len;
    max_len = len;
    start_percent = 100;
    ct_percent = ct_ok ? 100 : 0;
    target_frames = frames.size() + 1;
    traffic_on = 1'b1;
    while (frames.size() < target_frames) @(posedge clk);
    traffic_on = 1'b0;
    f = frames[frames.size()-1];
    while (!f.decided) @(posedge clk);
    check(f.ct_rule == ct_wanted, $sformatf("%s: rule gives %s", what, mode_name(f.ct_rule)));
    $display("[%0d] %s: %s expected", cycle, what, mode_name(f.ct_expect));
  endtask

  function automatic string mode_name(bit ct);
    string name;
    if (ct) name = "cut-through";
    else name = "store-and-forward";
    return name;
  endfunction

  task automatic rule_case(int stream, bit [NUM_PORTS-1:0] dest, bit ct_ok, bit ct_wanted,
                           string what);
    Frame f;
    send_one(stream, 700, dest, 3, ct_ok, ct_wanted, what, f);
    drain(20000);
    check(f.delivered == f.dest, $sformatf("%s: every copy delivered", what));
  endtask

  task automatic test_ct_rule();
    Frame first;
    Frame second;
    int   sdu_index = (1 * WTS_NUM_TC + 3) * WTS_LEN_W;
    multicast_percent = 0;
    beat_percent = 30;
    ct_setup(1);

    rule_case(0, 4'b0010, 1'b1, 1'b1, "all conditions hold");
    rule_case(0, 4'b0010, 1'b0, 1'b0, "ct_ok clear");
    rule_case(1, 4'b0010, 1'b1, 1'b0, "preemptable stream");

    csr_port_ct_mode[2] = 1'b0;
    rule_case(0, 4'b0110, 1'b1, 1'b0, "one destination in store-and-forward mode");
    csr_port_ct_mode[2] = 1'b1;
    rule_case(0, 4'b0110, 1'b1, 1'b1, "both destinations in cut-through mode");

    csr_port_speed[1*WTS_SPEED_W+:WTS_SPEED_W] = 2;
    rule_case(0, 4'b0010, 1'b1, 1'b0, "destination faster than ingress");
    csr_port_speed[1*WTS_SPEED_W+:WTS_SPEED_W] = 0;
    rule_case(0, 4'b0010, 1'b1, 1'b1, "destination slower than ingress");
    csr_port_speed[1*WTS_SPEED_W+:WTS_SPEED_W] = 1;

    csr_class_max_sdu[sdu_index+:WTS_LEN_W] = MAX_LEN - 5;
    rule_case(0, 4'b0010, 1'b1, 1'b0, "class maximum SDU below PORT_MAX_LEN - 4");
    csr_class_max_sdu[sdu_index+:WTS_LEN_W] = MAX_LEN - 4;
    rule_case(0, 4'b0010, 1'b1, 1'b1, "class maximum SDU at PORT_MAX_LEN - 4");
    csr_class_max_sdu[sdu_index+:WTS_LEN_W] = 0;

    $display("[%0d] older stored frame of the stream still open", cycle);
    csr_port_ct_mode[2] = 1'b0;
    hold_next_end = 1'b1;
    send_one(0, 300, 4'b0110, 3, 1'b1, 1'b0, "stored frame ahead", first);
    hold_next_end = 1'b0;
    while (first.beats_sent < (first.len + 31) / 32) @(posedge clk);
    send_one(0, 300, 4'b0010, 3, 1'b1, 1'b1, "eligible frame behind it", second);
    check(!second.ct_expect, "frame behind an open stored frame is stored");
    wait_cycles(40);
    first.end_hold = 1'b0;
    drain(20000);
    check(first.delivered == first.dest && second.delivered == second.dest,
          "both frames delivered");
    csr_port_ct_mode[2] = 1'b1;

    fixed_dest = -1;
    fixed_prio = -1;
    fixed_stream = -1;
    check_ledger();
  endtask

  // Twelve aligned express frames, the last a cut-through copy to every
  // other port while stored copies wait for the enqueue port
  task automatic test_r4();
    Frame ct_frame;
    int ct_at[$];
    int last_port = NUM_PORTS - 1;
    int first_delay;
    int spread;
    bit mixed = 1'b0;
    csr_port_ct_mode = '1;
    csr_port_ct_mode[last_port] = 1'b0;
    beat_percent = 100;
    decide_hold = 1'b1;
    ct_percent = 100;
    min_len = 64;
    max_len = 64;
    for (int j = 0; j < last_port; j++) begin
      fixed_dest = 0;
      fixed_dest[last_port] = 1'b1;
      fixed_dest[(j+1)%last_port] = 1'b1;
      fixed_prio = (j % 2 == 1) ? 7 : 0;
      current[2*j] = new_frame(2 * j);
    end
    foreach (frames[i]) while (frames[i].beats_sent == 0) @(posedge clk);

    fixed_dest = (1 << NUM_PORTS) - 1;
    fixed_prio = 5;
    min_len = 1500;
    max_len = 1500;
    ct_frame = new_frame(2 * last_port);
    current[2*last_port] = ct_frame;
    while (ct_frame.beats_sent == 0) @(posedge clk);
    $display("[%0d] %0d frames wait for their decisions", cycle, frames.size());
    decide_hold = 1'b0;
    while (!ct_frame.decided) @(posedge clk);
    wait_cycles(40);

    check(ct_frame.ct_expect, "broadcast frame is cut through");
    foreach (enq_cycle[i]) begin
      if (enq_ct[i] && enq_cycle[i] > ct_frame.dec_cycle) ct_at.push_back(i);
    end
    check(ct_at.size() == last_port, $sformatf("%0d cut-through copies enqueued", ct_at.size()));
    if (ct_at.size() == last_port) begin
      first_delay = enq_cycle[ct_at[0]] - ct_frame.dec_cycle;
      spread = enq_cycle[ct_at[last_port-1]] - enq_cycle[ct_at[0]];
      for (int i = ct_at[0]; i <= ct_at[last_port-1]; i++) if (!enq_ct[i]) mixed = 1'b1;
      $display("[%0d] frer_dec to first cut-through bm_enq %0d cycles, to copy %0d %0d cycles",
               cycle, first_delay, last_port, first_delay + spread);
      check(first_delay <= 6, $sformatf("first copy after %0d cycles", first_delay));
      check(spread <= 10, $sformatf("copy %0d %0d cycles after the first", last_port, spread));
      check(!mixed, "no stored copy between the cut-through copies");
      check(stored_after(enq_cycle[ct_at[0]]),
            "stored copies enqueued behind the cut-through copies");
    end

    fixed_dest = -1;
    fixed_prio = -1;
    drain(40000);
    check_ledger();
  endtask

  // Count the destinations below 10 Gb/s, whose copies read each beat once
  // it is stored
  function automatic int slow_copies(logic [NUM_PORTS-1:0] dest);
    slow_copies = 0;
    for (int p = 0; p < NUM_PORTS; p++)
      if (dest[p] && csr_port_speed[p*WTS_SPEED_W+:WTS_SPEED_W] != WTS_SPEED_10G) slow_copies++;
  endfunction

  // A cut-through frame that grows past its reservation is cut after its
  // second cell. Every copy ends with the error marker, on a full last beat
  // or on a marker beat, whatever the last beat of the frame stored before in
  // the same entry.
  task automatic test_ct_cut();
    Frame f;
    int   err_before;
    int   marker_before;
    ct_setup(3);
    ct_percent = 100;
    uniform_edits = 1'b1;
    multicast_percent = 0;
    fixed_stream = 0;
    fixed_prio = 5;
    decide_min = 1;
    decide_max = 1;
    beat_percent = 100;
    start_percent = 100;

    $display("[%0d] ct cut: four frames with a 5-byte last beat fill the frame entries", cycle);
    for (int i = 0; i < 4; i++) begin
      fixed_dest = 4'b0010;
      min_len = 101;
      max_len = 101;
      target_frames = frames.size() + 1;
      traffic_on = 1'b1;
      while (frames.size() < target_frames) @(posedge clk);
      traffic_on = 1'b0;
      drain(20000);
    end

    // Slow beats to ports below 10 Gb/s in the second half, so the copies
    // have read the last stored beat before the cut and end on the marker
    // beat
    for (int i = 0; i < 8; i++) begin
      fixed_dest = (i % 2 == 0) ? 4'b0010 : 4'b1010;
      beat_percent = (i < 4) ? 100 : 5;
      if (i == 4) begin
        csr_port_speed[1*WTS_SPEED_W+:WTS_SPEED_W] = WTS_SPEED_2G5;
        csr_port_speed[3*WTS_SPEED_W+:WTS_SPEED_W] = WTS_SPEED_5G;
      end
      marker_before = marker_beats;
      min_len = 1000;
      max_len = 1000;
      csr_port_max_len[0*WTS_LEN_W+:WTS_LEN_W] = 256;
      err_before = err_copies;
      target_frames = frames.size() + 1;
      traffic_on = 1'b1;
      while (frames.size() < target_frames) @(posedge clk);
      traffic_on = 1'b0;
      f = frames[frames.size()-1];
      f.cut_beats = 8;
      while (!f.decided) @(posedge clk);
      wait_cycles(1);
      csr_port_max_len[0*WTS_LEN_W+:WTS_LEN_W] = MAX_LEN;
      drain(20000);
      $display("[%0d] ct cut: frame %0d to ports %b, %0d copies error-marked, %0d on a marker beat",
               cycle, f.id, f.dest, err_copies - err_before, marker_beats - marker_before);
      if (i >= 4)
        check(marker_beats - marker_before == slow_copies(f.dest), $sformatf(
              "frame %0d: %0d copies end on a marker beat, %0d expected", f.id,
              marker_beats - marker_before, slow_copies(f.dest)));
      check(f.ct_expect, $sformatf("frame %0d cut through", f.id));
      check(f.delivered == f.dest, $sformatf("frame %0d: every copy ends", f.id));
      check(err_copies - err_before == $countones(f.dest), $sformatf(
            "frame %0d: %0d error-marked copies, %0d expected", f.id, err_copies - err_before,
            $countones(f.dest)));
    end
    csr_port_speed[1*WTS_SPEED_W+:WTS_SPEED_W] = WTS_SPEED_10G;
    csr_port_speed[3*WTS_SPEED_W+:WTS_SPEED_W] = WTS_SPEED_10G;
    check(frame_drops[WTS_DROP_BUFFER_FULL] == 8, $sformatf(
          "%0d frames cut at their reservation, 8 expected", frame_drops[WTS_DROP_BUFFER_FULL]));
    fixed_dest = -1;
    fixed_stream = -1;
    fixed_prio = -1;
    check_idle();
    check_charges();
  endtask

  // A stored copy of a higher class is dequeued on the stream of a held
  // cut-through copy while the held copy reads, at every offset across its
  // reads. The held copy is aborted, and the dequeued copy must read its own
  // cells even when the held read of that cycle crosses into a linked cell.
  task automatic test_ct_abort();
    Frame stored;
    Frame held;
    int   aborted = 0;
    ct_setup(3);
    uniform_edits = 1'b1;
    beat_percent = 100;
    decide_min = 1;
    decide_max = 1;
    for (int offset = 0; offset < 28; offset++) begin
      deq_held[1] = 1'b1;
      send_one(4, 200, 4'b0010, 6, 1'b0, 1'b0, "stored copy of class 6", stored);
      while (!stored.ended) @(posedge clk);
      wait_cycles(20);
      send_one(0, 600, 4'b0010, 5, 1'b1, 1'b1, "cut-through copy of class 5", held);
      while (cycle < held.sent_cycle[0] + offset) @(posedge clk);
      deq_held[1] = 1'b0;
      drain(20000);
      check(stored.delivered[1] && held.delivered[1], $sformatf(
            "offset %0d: both copies delivered", offset));
      check(bm_free_count == NUM_CELLS, $sformatf("offset %0d: free count %0d after drain", offset,
                                                 bm_free_count));
    end
    aborted = held_discards;
    $display("[%0d] ct abort: %0d held copies discarded", cycle, aborted);
    check(aborted > 0, "held copies aborted by the stored dequeue");
    fixed_dest = -1;
    fixed_stream = -1;
    fixed_prio = -1;
    check_ledger();
  endtask

  // Random class map changes. bm sees each at once, and the model dequeues
  // with it from the first cycle in which neither stream of the port holds a
  // beat or a context, as the selection takes a change only on an idle port.
  /* verilator lint_off PROCASSINIT */
  bit map_flip_on = 1'b0;
  int map_flips = 0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk) begin
    if (map_flip_on && $urandom_range(0, 19) == 0) begin
      automatic int p = $urandom_range(0, NUM_PORTS - 1);
      automatic int tc = $urandom_range(0, WTS_NUM_TC - 1);
      pre_map[p][tc] = !pre_map[p][tc];
      map_flips++;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (deq_map[p] != pre_map[p] && bm_rd_ctx_free[2*p+:2] == 2'b11 && outstanding[2*p] == 0 &&
          outstanding[2*p+1] == 0 && !rx_mid[2*p] && !rx_mid[2*p+1] &&
          deq_pipe_idle(p)) begin
        deq_map[p] = pre_map[p];
      end
    end
  end

  function automatic bit deq_pipe_idle(int p);
    for (int i = 0; i < 3; i++) begin
      if (deq_pipe_valid[i] && int'(deq_pipe_stream[i]) / 2 == p) return 1'b0;
    end
    return !(qm_deq_valid && int'(qm_deq_stream) / 2 == p);
  endfunction

  // Class 5 of port 1 moves to the other stream at every offset from the
  // decision of a cut-through copy to past its dequeue, with the selection
  // taking the new map 0 to 6 cycles after bm. No frame follows, so nothing
  // else can release a held copy. The copy must leave, and every hold,
  // context and cell be given back, within CT_MAP_BOUND cycles of its end
  // record.
  localparam int CT_MAP_BOUND = 120;

  task automatic test_ct_map();
    Frame f;
    int   worst = 0;
    int   cases = 0;
    int   held_before;
    int   held_cases = 0;
    ct_setup(3);
    uniform_edits = 1'b1;
    beat_percent = 100;
    decide_min = 1;
    decide_max = 1;
    for (int dir = 0; dir < 2; dir++) begin
      for (int lag = 0; lag <= 6; lag += 3) begin
        for (int offset = 0; offset <= 16; offset++) begin
          automatic int waited = 0;
          pre_map[1][5] = 1'(dir);
          deq_map[1][5] = 1'(dir);
          wait_cycles(8);
          held_before = held_frames;
          send_one(0, 300, 4'b0010, 5, 1'b1, 1'b1, $sformatf(
                   "class 5 from stream %0d, change at %0d, lag %0d", dir, offset, lag), f);
          fork
            begin
              while (cycle < f.dec_cycle + offset) @(posedge clk);
              pre_map[1][5] = 1'(!dir);
            end
            begin
              while (cycle < f.dec_cycle + offset + lag) @(posedge clk);
              deq_map[1][5] = 1'(!dir);
            end
          join
          while (!f.ended) @(posedge clk);
          while (!(f.delivered[1] && bm_pf_hold[3:2] == 2'b00 && bm_rd_ctx_free == '1 &&
                   bm_free_count == NUM_CELLS) && waited < 2000) begin
            @(posedge clk);
            waited++;
          end
          if (held_frames != held_before) held_cases++;
          check(waited <= CT_MAP_BOUND, $sformatf(
                "stream %0d, change at %0d, lag %0d: idle %0d cycles after the end record, bound %0d",
                dir, offset, lag, waited, CT_MAP_BOUND));
          if (waited > worst) worst = waited;
          cases++;
        end
      end
    end
    $display("[%0d] ct map: %0d cases, %0d with a held copy, worst %0d cycles from end record to idle",
             cycle, cases, held_cases, worst);
    check(held_cases > 0, "copies held ahead of their dequeue");

    // Random multicast cut-through traffic under random map changes, with
    // dequeues one cycle after they are chosen
    fixed_dest = -1;
    fixed_stream = -1;
    fixed_prio = -1;
    while (deq_pipe_valid[0] || deq_pipe_valid[1] || deq_pipe_valid[2]) @(negedge clk);
    deq_latency = 1;
    ct_percent = 100;
    multicast_percent = 100;
    beat_percent = 60;
    start_percent = 30;
    min_len = 64;
    max_len = 700;
    uniform_edits = 1'b0;
    held_before = held_frames;
    map_flip_on = 1'b1;
    run_traffic(300, 400000);
    map_flip_on = 1'b0;
    begin
      automatic int waited = 0;
      automatic bit idle = 1'b0;
      while (!idle && waited < 2000) begin
        idle = bm_pf_hold == '0 && bm_rd_ctx_free == '1 && bm_free_count == NUM_CELLS;
        foreach (frames[i]) if (!frames[i].ended) idle = 1'b0;
        @(posedge clk);
        waited++;
      end
      $display("[%0d] ct map: %0d map changes, %0d copies held, idle %0d cycles after the traffic",
               cycle, map_flips, held_frames - held_before, waited);
      check(idle, $sformatf("every held copy left after the traffic stopped, %b still held",
                            bm_pf_hold));
    end
    deq_latency = 3;
    for (int p = 0; p < NUM_PORTS; p++) begin
      pre_map[p] = 8'h0F;
      deq_map[p] = 8'h0F;
    end
    fixed_dest = -1;
    fixed_stream = -1;
    fixed_prio = -1;
    check_ledger();
  endtask

  // An express prefetch of class A on port 1 is held, and after a dwell of 0
  // to 8 cycles its choice falls. The dequeue follows 1 to 3 cycles after it
  // is chosen. At offset 0 the release of class A comes
  // with the fall, as when the gate of A opens. At offsets 2 to 10 the choice
  // rises with class B in the cycle after the fall and the release of class
  // B follows, before or after the prefetch of B is loaded. The released class
  // is then dequeued, and the other class after it. Every copy must leave
  // exactly once, every held frame be released or discarded once, and the
  // buffer be idle afterwards.
  task automatic pf_drive(int port, bit valid, int tc, bit rel);
    tas_pf_valid[port] = valid;
    tas_pf_tc[port*WTS_TC_W+:WTS_TC_W] = WTS_TC_W'(tc);
    tas_pf_release[port] = rel;
  endtask

  // Serve the prefetch read of the choice, as the queue manager does, in a
  // cycle without a dequeue
  /* verilator lint_off PROCASSINIT */
  bit pf_served = 1'b0;
  logic pf_choice_q = 1'b0;
  logic [WTS_TC_W-1:0] pf_choice_tc_q = '0;
  logic pf_busy_q = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk) begin
    pf_choice_q <= tas_pf_valid[1];
    pf_choice_tc_q <= tas_pf_tc[WTS_TC_W+:WTS_TC_W];
    pf_busy_q <= bm_pf_busy[1];
  end

  always @(negedge clk) begin
    automatic int q = WTS_NUM_TC + int'(pf_choice_tc_q);
    qm_pf_valid <= 1'b0;
    if (!pf_choice_q) begin
      pf_served = 1'b0;
    end else if (!pf_served && !pf_busy_q && queues[q].size() != 0 && !deq_pipe_valid[0] &&
                 !deq_pipe_valid[1] && !deq_pipe_valid[2] && !qm_deq_valid) begin
      qm_pf_valid <= 1'b1;
      qm_pf_desc  <= queues[q][0];
      pf_served = 1'b1;
    end
  end

  task automatic test_pf_window();
    Frame fa;
    Frame fb;
    int cases = 0;
    int before_held;
    int before_discards;
    int releases_taken = 0;
    int held_at_release = 0;
    beat_percent = 100;
    decide_min = 1;
    decide_max = 1;
    for (int latency = 1; latency <= 3; latency++) begin
    deq_latency = latency;
    for (int dwell = 0; dwell <= 8; dwell += 2) begin
      for (int k = 0; k <= 10; k++) begin
        automatic int ca = 6;
        automatic int cb = 5;
        automatic int released;
        automatic int waited = 0;
        if (k == 1) continue;
        deq_held[1] = 1'b1;
        send_one(0, 400, 4'b0010, ca, 1'b0, 1'b0, $sformatf("class %0d, dwell %0d, offset %0d", ca,
                 dwell, k), fa);
        send_one(4, 300, 4'b0010, cb, 1'b0, 1'b0, $sformatf("class %0d", cb), fb);
        while (queues[1*WTS_NUM_TC+ca].size() == 0 || queues[1*WTS_NUM_TC+cb].size() == 0)
          @(posedge clk);
        before_held = held_frames;
        before_discards = held_discards;

        // Choose class A and wait for its prefetch
        @(negedge clk);
        pf_drive(1, 1'b1, ca, 1'b0);
        while (!bm_pf_hold[2] && waited < 200) begin
          @(negedge clk);
          waited++;
        end
        check(bm_pf_hold[2], $sformatf("dwell %0d, offset %0d: class %0d prefetched", dwell, k, ca));
        repeat (dwell) @(negedge clk);

        // Drop the choice, with the release of A at offset 0
        pf_drive(1, 1'b0, ca, k == 0);
        released = ca;
        if (k != 0) begin
          @(negedge clk);
          pf_drive(1, 1'b1, cb, 1'b0);
          repeat (k - 2) @(negedge clk);
          @(negedge clk);
          pf_drive(1, 1'b0, cb, 1'b1);
          released = cb;
        end
        if (bm_pf_hold[2]) held_at_release++;

        // The request of the released class is granted and dequeued
        @(negedge clk);
        pf_drive(1, 1'b0, cb, 1'b0);
        deq_only_tc[1] = released;
        deq_held[1] = 1'b0;
        waited = 0;
        while (queues[1*WTS_NUM_TC+released].size() != 0 && waited < 200) begin
          @(negedge clk);
          waited++;
        end
        releases_taken++;
        deq_only_tc[1] = -1;
        drain(5000);
        check(fa.delivered[1] && fb.delivered[1] && bm_pf_hold == '0, $sformatf(
              "dwell %0d, offset %0d: both copies delivered once, holds %b", dwell, k, bm_pf_hold));
        check(bm_free_count == NUM_CELLS && bm_rd_ctx_free == '1, $sformatf(
              "dwell %0d, offset %0d: buffer idle, free %0d", dwell, k, bm_free_count));
        cases++;
      end
    end
    end
    deq_latency = 3;
    $display("[%0d] pf window: %0d cases, %0d held at their release, %0d held frames, %0d discarded",
             cycle, cases, held_at_release, held_frames, held_discards);
    check(held_at_release > 0 && held_discards > 0, "prefetches held at their release and discarded");
    fixed_dest = -1;
    fixed_stream = -1;
    fixed_prio = -1;
    check_ledger();
  endtask

  // Check that no copy is held and the buffer is empty
  task automatic check_held_idle(string name);
    check(bm_pf_hold == '0 && bm_rd_ctx_free == '1 && bm_free_count == NUM_CELLS, $sformatf(
          "%s: buffer idle, holds %b, free %0d", name, bm_pf_hold, bm_free_count));
  endtask

  // Take port 1 out of the reset it entered with a parked copy, and check
  // that the copy was released from its queue
  task automatic leave_port_reset(Frame f, int dropped, string name);
    while (!f.ended) @(posedge clk);
    while (!bm_port_flushed[1]) @(posedge clk);
    @(negedge clk);
    csr_port_rst[1] = 1'b0;
    csr_port_rst_req[1] = 1'b0;
    deq_held[1] = 1'b0;
    drain(5000);
    check(!f.delivered[1] && deq_dropped[1] == dropped + 1, $sformatf(
          "%s: copy released from its queue", name));
    check_held_idle(name);
  endtask

  // A copy held ahead of its dequeue, an express prefetch of class 6 or an
  // opened cut-through copy of class 5, sees a reset request at every offset
  // from 0 to 12 cycles after its hold, while the port enters no reset. A
  // request of 1 or 3 cycles ends before the dequeue, and the copy must
  // then leave whole, read again from its head. A request of 10 cycles
  // meets the dequeue, which comes a few cycles before its rise, in the
  // same cycle or after it, and the copy must then leave whole or be
  // discarded and counted once by the egress.
  task automatic test_held_reset();
    Frame f;
    int cases = 0;
    int left = 0;
    int discarded = 0;
    decide_min = 1;
    decide_max = 1;
    uniform_edits = 1'b1;
    for (int kind = 0; kind < 2; kind++) begin
      if (kind == 1) begin
        ct_setup(3);
        beat_percent = 30;
      end else begin
        beat_percent = 100;
      end
      foreach (HELD_RESET_WIDTHS[w]) begin
        for (int offset = 0; offset <= 12; offset++) begin
          automatic int width = HELD_RESET_WIDTHS[w];
          automatic bit meet = (width > 3);
          automatic string name = $sformatf("%s, request of %0d cycles %0d after the hold",
                                            (kind == 0) ? "prefetch" : "opened copy", width, offset);
          automatic int waited = 0;
          deq_held[1] = 1'b1;
          if (kind == 0) begin
            send_one(0, 400, 4'b0010, 6, 1'b0, 1'b0, name, f);
            while (queues[1*WTS_NUM_TC+6].size() == 0) @(posedge clk);
            @(negedge clk);
            pf_drive(1, 1'b1, 6, 1'b0);
          end else begin
            send_one(0, 600, 4'b0010, 5, 1'b1, 1'b1, name, f);
          end

          // Wait for the hold, then raise the request
          while (!bm_pf_hold[2] && waited < 200) begin
            @(negedge clk);
            waited++;
          end
          check(bm_pf_hold[2], $sformatf("%s: copy held", name));
          repeat (offset) @(negedge clk);

          // Release the copy after the request, or 0 to 5 cycles before a
          // long one, so that its dequeue comes before, with or after the rise
          if (meet) begin
            held_release(kind);
            repeat (offset % 6) @(negedge clk);
          end
          csr_port_rst_req[1] = 1'b1;
          repeat (width) @(negedge clk);
          csr_port_rst_req[1] = 1'b0;
          if (!meet) held_release(kind);
          while (!f.ended) @(posedge clk);
          drain(5000);
          if (meet)
            check(f.delivered[1] != f.tx_discarded[1], $sformatf(
                  "%s: copy left whole %0d times and was discarded %0d times", name,
                  f.delivered[1], f.tx_discarded[1]));
          else check(f.delivered[1], $sformatf("%s: copy left whole", name));
          check_held_idle(name);
          if (f.delivered[1]) left++;
          if (f.tx_discarded[1]) discarded++;
          cases++;
        end
      end
    end
    $display("[%0d] held reset: %0d cases, %0d copies left whole, %0d discarded, %0d beats without a first beat",
             cycle, cases, left, discarded, tx_orphans);
    fixed_dest = -1;
    fixed_stream = -1;
    fixed_prio = -1;
    check_ledger();
  endtask

  // Raise a reset request of port 1 for a number of cycles, optionally
  // twice with a gap, and let the prefetch choice fall for one cycle in the
  // middle when asked
  task automatic again_request(int width, int gap, bit renew);
    for (int n = 0; n < ((gap > 0) ? 2 : 1); n++) begin
      if (n > 0) repeat (gap) @(negedge clk);
      csr_port_rst_req[1] = 1'b1;
      for (int c = 0; c < width; c++) begin
        if (renew && c == width / 2) pf_drive(1, 1'b0, 6, 1'b0);
        if (renew && c == width / 2 + 1) pf_drive(1, 1'b1, 6, 1'b0);
        @(negedge clk);
      end
      csr_port_rst_req[1] = 1'b0;
    end
  endtask

  // A copy held ahead of its dequeue, an express prefetch of class 6 or an
  // opened cut-through copy of class 5 that its writer may still be
  // storing, sees a reset request of its port at every offset from 0 to 10
  // cycles after its hold. The port enters no reset. Once the request has
  // fallen the copy must be held again with as many beats as before, and
  // its dequeue must take it over. On odd offsets a second frame waits
  // behind it in its queue from before the request. Then the dequeue comes 0 to 8 cycles after the
  // request falls, on the restart or near it, and the copy must leave whole.
  // Last, the port enters reset after the request, and the copy must be
  // released from its queue.
  task automatic test_held_again();
    Frame f;
    Frame behind;
    int cases = 0;
    int worst = 0;
    decide_min = 1;
    decide_max = 1;
    uniform_edits = 1'b1;
    for (int kind = 0; kind < 2; kind++) begin
      automatic int tc = (kind == 0) ? 6 : 5;
      automatic int held_beats = (kind == 0) ? PF_HELD_BEATS : WTS_TX_CREDITS;
      if (kind == 1) begin
        ct_setup(3);
        beat_percent = 30;
      end else begin
        beat_percent = 100;
      end
      for (int k = 0; k < AGAIN_CASES; k++) begin
        if (kind == 1 && AGAIN_RENEW[k]) continue;
        for (int offset = 0; offset <= 10; offset++) begin
          automatic string twice = (AGAIN_GAPS[k] > 0) ? $sformatf(" twice %0d apart", AGAIN_GAPS[k]) : "";
          automatic string renew = AGAIN_RENEW[k] ? " with a new choice" : "";
          automatic string name = $sformatf("%s, request of %0d cycles%s%s %0d after the hold",
                                            (kind == 0) ? "prefetch" : "opened copy",
                                            AGAIN_WIDTHS[k], twice, renew, offset);
          automatic int waited = 0;
          automatic int merges;
          automatic bit second = (offset % 2 == 1);
          deq_held[1] = 1'b1;
          send_one(0, (kind == 0) ? 400 : 600, 4'b0010, tc, kind == 1, kind == 1, name, f);
          if (kind == 0) begin
            while (queues[1*WTS_NUM_TC+6].size() == 0) @(posedge clk);
            @(negedge clk);
            pf_drive(1, 1'b1, 6, 1'b0);
          end
          if (second) send_one(4, 300, 4'b0010, tc, kind == 1, kind == 1, "frame behind it", behind);

          // Wait for the hold, then raise the request
          while (!bm_pf_hold[2] && waited < 200) begin
            @(negedge clk);
            waited++;
          end
          check(bm_pf_hold[2], $sformatf("%s: copy held", name));
          repeat (offset) @(negedge clk);
          again_request(AGAIN_WIDTHS[k], AGAIN_GAPS[k], AGAIN_RENEW[k]);

          // Wait for the copy to be held again with its beats
          waited = 0;
          while (!(bm_pf_hold[2] && rx_held[2] && rx_frame[2] == f) && waited < 200) begin
            @(negedge clk);
            waited++;
          end
          check(bm_pf_hold[2] && rx_held[2] && rx_frame[2] == f, $sformatf(
                "%s: copy held again after the request", name));
          if (waited > worst) worst = waited;
          while (!f.ended) @(posedge clk);
          wait_cycles(40);
          check(bm_pf_hold[2] && rx_frame[2] == f && rx_beat_index[2] == held_beats, $sformatf(
                "%s: %0d beats held again, %0d expected", name, rx_beat_index[2], held_beats));

          // The dequeue takes over the held copy
          merges = held_merges;
          held_release(kind);
          while (queues[1*WTS_NUM_TC+tc].size() != 0) @(posedge clk);
          drain(5000);
          check(held_merges > merges, $sformatf("%s: dequeue took over the held copy", name));
          check(f.delivered[1] && (!second || behind.delivered[1]), $sformatf(
                "%s: copies left whole", name));
          check_held_idle(name);
          cases++;
        end
      end

      // Dequeue the copy 0 to 8 cycles after a request falls
      for (int width = 1; width <= 6; width += 5) begin
        for (int delay = 0; delay <= 8; delay++) begin
          automatic string name = $sformatf("%s, request of %0d cycles, dequeue %0d after it",
                                            (kind == 0) ? "prefetch" : "opened copy", width, delay);
          automatic int waited = 0;
          deq_held[1] = 1'b1;
          send_one(0, (kind == 0) ? 400 : 600, 4'b0010, tc, kind == 1, kind == 1, name, f);
          if (kind == 0) begin
            while (queues[1*WTS_NUM_TC+6].size() == 0) @(posedge clk);
            @(negedge clk);
            pf_drive(1, 1'b1, 6, 1'b0);
          end
          while (!bm_pf_hold[2] && waited < 200) begin
            @(negedge clk);
            waited++;
          end
          check(bm_pf_hold[2], $sformatf("%s: copy held", name));
          wait_cycles(8);
          @(negedge clk);
          again_request(width, 0, 1'b0);
          repeat (delay) @(negedge clk);
          held_release(kind);
          while (!f.ended) @(posedge clk);
          drain(5000);
          check(f.delivered[1], $sformatf("%s: copy left whole", name));
          check_held_idle(name);
          cases++;
        end
      end

      // Let the port enter reset after the request
      begin
        automatic string name = $sformatf("%s, port reset after the request",
                                          (kind == 0) ? "prefetch" : "opened copy");
        automatic int waited = 0;
        automatic int dropped = deq_dropped[1];
        deq_held[1] = 1'b1;
        send_one(0, (kind == 0) ? 400 : 600, 4'b0010, tc, kind == 1, kind == 1, name, f);
        if (kind == 0) begin
          while (queues[1*WTS_NUM_TC+6].size() == 0) @(posedge clk);
          @(negedge clk);
          pf_drive(1, 1'b1, 6, 1'b0);
        end
        while (!bm_pf_hold[2] && waited < 200) begin
          @(negedge clk);
          waited++;
        end
        check(bm_pf_hold[2], $sformatf("%s: copy held", name));
        @(negedge clk);
        csr_port_rst_req[1] = 1'b1;
        repeat (10) @(negedge clk);
        csr_port_rst[1] = 1'b1;
        pf_drive(1, 1'b0, 6, 1'b0);
        leave_port_reset(f, dropped, name);
        cases++;
      end
    end
    $display("[%0d] held again: %0d cases, held again at most %0d cycles after the request, %0d merges",
             cycle, cases, worst, held_merges);
    fixed_dest = -1;
    fixed_stream = -1;
    fixed_prio = -1;
    check_ledger();
  endtask

  // Wait for an opened copy of port 1 to be held with its frame
  task automatic wait_held(Frame f, string name);
    automatic int waited = 0;
    while (!(bm_pf_hold[2] && rx_held[2] && rx_frame[2] == f) && waited < 400) begin
      @(negedge clk);
      waited++;
    end
    check(bm_pf_hold[2] && rx_held[2] && rx_frame[2] == f, $sformatf("%s: copy held", name));
  endtask

  // Let the dequeue of port 1 take over its held copy, and check that the
  // copy left whole and the buffer is idle
  task automatic take_over(Frame f, string name);
    automatic int merges = held_merges;
    while (!f.ended) @(posedge clk);
    wait_cycles(40);
    check(bm_pf_hold[2] && rx_frame[2] == f && rx_beat_index[2] == WTS_TX_CREDITS, $sformatf(
          "%s: %0d beats held, %0d expected", name, rx_beat_index[2], WTS_TX_CREDITS));
    held_release(1);
    drain(5000);
    check(held_merges > merges, $sformatf("%s: dequeue took over the held copy", name));
    check(f.delivered[1], $sformatf("%s: copy left whole", name));
    check_held_idle(name);
  endtask

  // A cut-through copy of class 5 whose commit comes during a reset request
  // of its port, while its writer still stores it. The request rises before
  // the frame and falls 0 to 20 cycles after its decision, or rises 0 to 20
  // cycles after the decision and lasts 1 or 6 cycles, so that it rises and
  // falls before, at and after the opening. The port enters no reset, and
  // the copy must be held with its 8 beats before its dequeue takes it over.
  // Then the request falls after the opening and the dequeue comes 0 to 8
  // cycles later, and last the port enters reset with the copy parked.
  task automatic test_open_in_request();
    Frame f;
    int cases = 0;
    int met = 0;
    decide_min = 1;
    decide_max = 1;
    uniform_edits = 1'b1;
    ct_setup(3);
    beat_percent = 30;
    for (int mode = 0; mode < 3; mode++) begin
      for (int offset = 0; offset <= 20; offset++) begin
        automatic int width = (mode == 1) ? 1 : 6;
        automatic int opens = opens_in_request;
        automatic string name;
        if (mode == 0) name = $sformatf("opening in a request falling %0d after the decision", offset);
        else name = $sformatf("opening near a request of %0d, %0d after the decision", width, offset);
        deq_held[1] = 1'b1;
        if (mode == 0) csr_port_rst_req[1] = 1'b1;
        send_one(0, 600, 4'b0010, 5, 1'b1, 1'b1, name, f);
        @(negedge clk);
        repeat (offset) @(negedge clk);
        if (mode == 0) csr_port_rst_req[1] = 1'b0;
        else again_request(width, 0, 1'b0);
        if (opens_in_request > opens) met++;
        wait_held(f, name);
        take_over(f, name);
        cases++;
      end
    end

    // Dequeue the copy 0 to 8 cycles after the request falls
    for (int delay = 0; delay <= 8; delay++) begin
      automatic string name = $sformatf("opening in a request, dequeue %0d after it", delay);
      automatic int opens = opens_in_request;
      automatic int waited = 0;
      deq_held[1] = 1'b1;
      csr_port_rst_req[1] = 1'b1;
      send_one(0, 600, 4'b0010, 5, 1'b1, 1'b1, name, f);
      while (opens_in_request == opens && waited < 200) begin
        @(negedge clk);
        waited++;
      end
      check(opens_in_request > opens, $sformatf("%s: opening during the request", name));
      met++;
      repeat (delay % 3) @(negedge clk);
      csr_port_rst_req[1] = 1'b0;
      repeat (delay) @(negedge clk);
      held_release(1);
      while (!f.ended) @(posedge clk);
      drain(5000);
      check(f.delivered[1], $sformatf("%s: copy left whole", name));
      check_held_idle(name);
      cases++;
    end

    // Let the port enter reset with the copy opened during the request
    begin
      automatic string name = "opening in a request, port reset after it";
      automatic int dropped = deq_dropped[1];
      deq_held[1] = 1'b1;
      csr_port_rst_req[1] = 1'b1;
      send_one(0, 600, 4'b0010, 5, 1'b1, 1'b1, name, f);
      repeat (20) @(negedge clk);
      csr_port_rst[1] = 1'b1;
      leave_port_reset(f, dropped, name);
      cases++;
    end
    check(met >= 20, $sformatf("%0d openings met a request, 20 or more expected", met));
    $display("[%0d] opened in a request: %0d cases, %0d openings during the request", cycle, cases,
             met);
    fixed_dest = -1;
    fixed_stream = -1;
    fixed_prio = -1;
    check_ledger();
  endtask

  // Commit a cut-through copy of class 6 to port 1 while the egress reports
  // the express stream of port 1 busy, so that no opening holds it
  task automatic commit_on_busy(int len, string name, output Frame f);
    opened[2] = 0;
    busy_force[2] = 1'b1;
    deq_held[1] = 1'b1;
    send_one(0, len, 4'b0010, 6, 1'b1, 1'b1, name, f);
    wait_cycles(8);
    check(!bm_pf_hold[2] && opened[2] == 0, $sformatf("%s: not opened on a busy stream", name));
    busy_force[2] = 1'b0;
  endtask

  // Name class 6 as the prefetch choice of port 1 and wait for the hold
  task automatic choose_class6(string name);
    automatic int waited = 0;
    @(negedge clk);
    pf_drive(1, 1'b1, 6, 1'b0);
    while (!bm_pf_hold[2] && waited < 200) begin
      @(negedge clk);
      waited++;
    end
    check(bm_pf_hold[2], $sformatf("%s: copy held ahead of its dequeue", name));
  endtask

  // A cut-through copy of class 6 to port 1 is committed while the express
  // stream of port 1 is busy in the egress, with the gate of class 6 closed.
  // The stream then goes idle and the prefetch choice names class 6, after
  // the frame has retired or while its writer still stores it, at 10, 5 and
  // 2.5 Gb/s. The copy must be held with its first 8 beats, or all of a
  // shorter frame, before its release, and its dequeue must take it over. A
  // second cut-through frame to port 2 is decided 0 to 5 cycles before the
  // prefetch choice, so that its opening meets the writer lookup of the
  // prefetch.
  task automatic test_pf_ct();
    Frame f;
    Frame g;
    int cases = 0;
    decide_min = 1;
    decide_max = 1;
    uniform_edits = 1'b1;
    for (int speed = WTS_SPEED_10G; speed >= WTS_SPEED_2G5; speed--) begin
      ct_setup(speed);
      for (int mode = 0; mode < 2; mode++) begin
        for (int k = 0; k <= 5; k++) begin
          automatic bit writing = (mode == 1);
          automatic int len = writing ? 600 + 100 * k : 64 + 80 * k;
          automatic int held_beats;
          automatic int merges;
          automatic string state = writing ? "while stored" : "after its end";
          automatic string name = $sformatf("speed %0d, %0d bytes %s, offset %0d", speed, len,
                                            state, k);
          foreach (opened[s]) opened[s] = 0;
          beat_percent = writing ? 30 : 100;
          commit_on_busy(len, name, f);
          if (!writing) begin
            while (!f.ended) @(posedge clk);
            wait_cycles(20);
            send_one(6, 300, 4'b0100, 5, 1'b1, 1'b1, $sformatf("%s, frame to port 2", name), g);
            repeat (k) @(negedge clk);
          end
          choose_class6(name);
          check(writing == !f.ended, $sformatf("%s: frame ended %0d at the prefetch", name,
                                                f.ended));
          while (!f.ended) @(posedge clk);
          wait_cycles(40);
          if (!writing) check(opened[4] == 1, $sformatf("%s: copy to port 2 opened", name));
          held_beats = (f.len + 31) / 32;
          if (held_beats > WTS_TX_CREDITS) held_beats = WTS_TX_CREDITS;
          check(bm_pf_hold[2] && rx_held[2] && rx_frame[2] == f && rx_beat_index[2] == held_beats,
                $sformatf("%s: %0d beats held, %0d expected", name, rx_beat_index[2], held_beats));

          // Release the copy as its gate opens
          merges = held_merges;
          held_release(0);
          drain(5000);
          check(held_merges > merges, $sformatf("%s: dequeue took over the held copy", name));
          check(f.delivered[1] && (writing || g.delivered[2]), $sformatf("%s: copies left whole",
                                                                         name));
          check_held_idle(name);
          cases++;
        end
      end
    end
    $display("[%0d] pf ct: %0d cases, %0d cut-through prefetches, %0d cycles of an opening behind a prefetch lookup",
             cycle, cases, pf_ct_loads, opens_after_lookup);
    check(pf_ct_loads == cases, $sformatf("%0d cut-through prefetches, %0d expected", pf_ct_loads,
                                          cases));
    check(opens_after_lookup > 0, "an opening waited for the writer lookup of a prefetch");
    fixed_dest = -1;
    fixed_stream = -1;
    fixed_prio = -1;
    check_ledger();
  endtask

  // An express prefetch of class 6 on port 1, a stored copy of 400 bytes or
  // a cut-through copy of 600 bytes committed while the stream was busy, is
  // held with its first beats and then released with its choice. A reset
  // request of port 1 rises 2 cycles before to 4 cycles after the release,
  // and the port enters reset 1 or 2 cycles after the request. The dequeue
  // comes as a drop in the port reset, or before the request. The copy must
  // count exactly once: left whole, discarded by the egress, or dropped from
  // its queue with PORT_FLUSH, where the egress discards a released copy and
  // a copy held with its hold up is dropped from its queue.
  task automatic test_released_reset();
    Frame f;
    int cases = 0;
    int egress_counts = 0;
    int queue_counts = 0;
    int queue = 1 * WTS_NUM_TC + 6;
    decide_min = 1;
    decide_max = 1;
    uniform_edits = 1'b1;
    ct_setup(WTS_SPEED_10G);
    for (int kind = 0; kind < 2; kind++) begin
      for (int mode = 0; mode < 2; mode++) begin
        for (int offset = -2; offset <= 4; offset++) begin
          automatic int gap = 1 + (offset + 2) % 2;
          automatic int flush_before = copy_drop_queue[WTS_DROP_PORT_FLUSH][queue];
          automatic int dropped_before = deq_dropped[1];
          automatic int merges;
          automatic int waited = 0;
          automatic int flushes;
          automatic bit dropped;
          automatic string what = (kind == 0) ? "stored prefetch" : "cut-through prefetch";
          automatic string name = (mode == 0) ?
              $sformatf("%s, request %0d after the release, dequeue in the port reset", what,
                        offset) :
              $sformatf("%s, dequeue first, request %0d after it", what, offset + 2);
          beat_percent = 100;
          if (kind == 0) begin
            deq_held[1] = 1'b1;
            send_one(0, 400, 4'b0010, 6, 1'b0, 1'b0, name, f);
          end else begin
            commit_on_busy(600, name, f);
          end
          while (queues[queue].size() == 0) @(posedge clk);
          choose_class6(name);
          while (!f.ended) @(posedge clk);
          wait_cycles(40);
          merges = held_merges;

          // Release the copy with the choice falling after it, as the
          // selection does, and raise the request around the release or
          // 0 to 6 cycles after the dequeue
          if (mode == 0) begin
            for (int c = -2; c <= 6; c++) begin
              @(negedge clk);
              pf_drive(1, c <= 0, 6, c == 0);
              if (c == offset) csr_port_rst_req[1] = 1'b1;
              if (c == offset + gap) csr_port_rst[1] = 1'b1;
            end
          end else begin
            for (int c = -2; c <= 1; c++) begin
              @(negedge clk);
              pf_drive(1, c <= 0, 6, c == 0);
              if (c == 0) deq_held[1] = 1'b0;
            end
            while (held_merges == merges && waited < 50) begin
              @(negedge clk);
              waited++;
            end
            check(held_merges > merges, $sformatf("%s: dequeue took over the held copy", name));
            repeat (offset + 2) @(negedge clk);
            csr_port_rst_req[1] = 1'b1;
            repeat (gap) @(negedge clk);
            csr_port_rst[1] = 1'b1;
          end
          repeat (2) @(negedge clk);
          csr_port_rst_req[1] = 1'b0;
          waited = 0;
          while (!bm_port_flushed[1] && waited < 2000) begin
            @(negedge clk);
            waited++;
          end
          csr_port_rst[1] = 1'b0;
          deq_held[1] = 1'b0;
          drain(5000);

          // Take back the drop and its event that the model expects for a
          // copy that the egress has counted
          flushes = copy_drop_queue[WTS_DROP_PORT_FLUSH][queue] - flush_before;
          dropped = deq_dropped[1] != dropped_before;
          if (dropped && f.tx_discarded[1]) begin
            deq_dropped[1]--;
            deq_drop_events_expected[queue]--;
          end
          check(int'(f.delivered[1]) + int'(f.tx_discarded[1]) + flushes == 1, $sformatf(
                "%s: %0d whole, %0d discarded in the egress, %0d PORT_FLUSH drops", name,
                f.delivered[1], f.tx_discarded[1], flushes));
          check(flushes == int'(dropped && !f.tx_discarded[1]), $sformatf(
                "%s: %0d PORT_FLUSH drops, the copy discarded %0d times in the egress", name,
                flushes, f.tx_discarded[1]));
          check_held_idle(name);
          if (f.tx_discarded[1]) egress_counts++;
          if (flushes > 0) queue_counts++;
          cases++;
        end
      end
    end
    $display("[%0d] released reset: %0d cases, %0d copies counted by the egress, %0d dropped from their queue",
             cycle, cases, egress_counts, queue_counts);
    check(egress_counts > 0 && queue_counts > 0, "copies counted by the egress and by the queue");
    fixed_dest = -1;
    fixed_stream = -1;
    fixed_prio = -1;
    check_ledger();
  endtask

  // Release a held prefetch with its choice, and let the queue model
  // dequeue port 1
  task automatic held_release(int kind);
    if (kind == 0) begin
      pf_drive(1, 1'b0, 6, 1'b1);
      @(negedge clk);
      pf_drive(1, 1'b0, 6, 1'b0);
    end
    deq_held[1] = 1'b0;
  endtask

  // A stored copy was enqueued after the given cycle
  function automatic bit stored_after(int since);
    foreach (enq_cycle[i]) if (!enq_ct[i] && enq_cycle[i] > since) return 1'b1;
    return 1'b0;
  endfunction

  initial begin
    automatic int seed = 1;
    void'($value$plusargs("seed=%d", seed));
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    void'($urandom(seed));
    $display("bm unit test %s, seed %0d, %0d ports, %0d cells", test_name, seed, NUM_PORTS,
             NUM_CELLS);
    reset_dut();

    case (test_name)
      "lifecycle": begin
        multicast_percent = 0;
        min_len = 64;
        max_len = 1518;
        start_percent = 5;
        run_traffic(60, 200000);
        check_ledger();
      end
      "admission": begin
        test_admission();
      end
      "headroom": begin
        test_headroom();
      end
      "buffer_full": begin
        test_buffer_full();
      end
      "random": begin
        drop_percent = 10;
        bad_percent = 10;
        deq_drop_percent = 10;
        credit_delay_max = 12;
        stall_percent = 20;
        run_traffic(600, 400000);
        check_ledger();
      end
      "multicast": begin
        multicast_percent = 100;
        credit_delay_max = 30;
        stall_percent = 40;
        run_traffic(300, 400000);
        check_ledger();
      end
      "flush": begin
        deq_drop_percent = 5;
        credit_delay_max = 40;
        target_frames = 200;
        traffic_on = 1'b1;
        wait_cycles(1500);
        $display("[%0d] port 1 enters reset", cycle);
        csr_port_rst[1] = 1'b1;
        wait_cycles(1500);
        while (!bm_port_flushed[1]) @(posedge clk);
        check(1'b1, "port 1 flushed");
        $display("[%0d] port 1 flushed, leaves reset", cycle);
        csr_port_rst[1] = 1'b0;
        while (frames.size() < target_frames) wait_cycles(100);
        drain(20000);
        traffic_on = 1'b0;
        check_ledger();
      end
      "ct_flush": begin
        ct_setup(3);
        ct_percent = 100;
        multicast_percent = 100;
        bad_percent = 20;
        deq_drop_percent = 5;
        beat_percent = 15;
        start_percent = 20;
        min_len = 64;
        max_len = 1518;
        credit_delay_max = 6;
        stall_percent = 20;
        target_frames = 300;
        traffic_on = 1'b1;
        for (int r = 0; r < 6; r++) begin
          wait_cycles(700 + 97 * r);
          // Hold the port's dequeues so that its opened copies stay held
          deq_held[1+r%3] = 1'b1;
          wait_cycles(300);
          // Change the reset with no decision under way, as the model takes
          // the flushed ports when it sends a decision
          decide_hold = 1'b1;
          wait_cycles(8);
          $display("[%0d] port %0d enters reset", cycle, 1 + r % 3);
          csr_port_rst[1+r%3] = 1'b1;
          wait_cycles(2);
          decide_hold = 1'b0;
          wait_cycles(300);
          while (!bm_port_flushed[1+r%3]) @(posedge clk);
          decide_hold = 1'b1;
          wait_cycles(8);
          $display("[%0d] port %0d flushed, leaves reset", cycle, 1 + r % 3);
          csr_port_rst[1+r%3] = 1'b0;
          wait_cycles(2);
          decide_hold = 1'b0;
          deq_held[1+r%3] = 1'b0;
        end
        while (frames.size() < target_frames) wait_cycles(100);
        drain(20000);
        traffic_on = 1'b0;
        check_ledger();
        report_ct();
      end
      "ct_unicast": begin
        ct_setup(3);
        ct_percent = 100;
        multicast_percent = 0;
        beat_percent = 12;
        start_percent = 20;
        min_len = 64;
        max_len = 1518;
        credit_delay_max = 2;
        run_traffic(80, 300000);
        check_ledger();
        report_ct();
        check(ct_early > ct_copies / 2,
              "most cut-through copies started before the writer finished");
      end
      "ct_multicast": begin
        ct_setup(3);
        ct_percent = 100;
        multicast_percent = 100;
        beat_percent = 12;
        start_percent = 20;
        min_len = 64;
        max_len = 1518;
        credit_delay_max = 2;
        run_traffic(60, 300000);
        check_ledger();
        report_ct();
        check(ct_early > ct_copies / 2,
              "most cut-through copies started before the writer finished");
      end
      "ct_group": begin
        // Cut-through broadcasts to idle streams, one at a time: the copies
        // of a decision are opened together and read their beats once. The
        // copies of a frame have the same edits except in every fourth one.
        ct_setup(3);
        ct_percent = 100;
        beat_percent = 15;
        credit_delay_max = 3;
        for (int i = 0; i < 40; i++) begin
          automatic int src = 2 * $urandom_range(0, NUM_PORTS - 1);
          fixed_dest = (1 << NUM_PORTS) - 1;
          fixed_stream = src;
          fixed_prio = $urandom_range(0, 7);
          min_len = $urandom_range(64, 1000);
          max_len = min_len;
          uniform_edits = (i % 4 != 3);
          start_percent = 100;
          target_frames = frames.size() + 1;
          traffic_on = 1'b1;
          while (frames.size() < target_frames) @(posedge clk);
          traffic_on = 1'b0;
          drain(20000);
        end
        fixed_dest = -1;
        fixed_stream = -1;
        fixed_prio = -1;
        check_ledger();
        report_ct();
        check(held_frames >= ct_copies / 2, $sformatf("%0d of %0d cut-through copies held ahead",
                                                      held_frames, ct_copies));
        check(shared_copies >= beats_out / 3, $sformatf(
              "%0d of %0d beats delivered by reads for several streams", shared_copies, beats_out));
      end
      "ct_solo": begin
        // The same traffic with no copy opened ahead. Copies dequeued apart
        // still meet at the beat that their writer stores next and share the
        // reads from there on.
        open_enable = 1'b0;
        ct_setup(3);
        ct_percent = 100;
        multicast_percent = 100;
        beat_percent = 12;
        start_percent = 20;
        min_len = 64;
        max_len = 1518;
        credit_delay_max = 2;
        run_traffic(60, 300000);
        check_ledger();
        report_ct();
        check(held_frames == 0, "no copy held ahead of its dequeue");
        check(shared_beats > 0, $sformatf("copies met at their writer and shared %0d reads",
                                          shared_beats));
      end
      "ct_bad": begin
        ct_setup(3);
        ct_percent = 100;
        multicast_percent = 50;
        bad_percent = 50;
        beat_percent = 15;
        start_percent = 20;
        min_len = 200;
        max_len = 1518;
        run_traffic(80, 300000);
        check_ledger();
        report_ct();
        check(bad_early > 0, "bad frames whose copy started before the end record");
      end
      "ct_charges": begin
        ct_setup(3);
        ct_percent = 100;
        multicast_percent = 100;
        bad_percent = 20;
        deq_drop_percent = 10;
        beat_percent = 12;
        start_percent = 20;
        min_len = 64;
        max_len = 1518;
        credit_delay_max = 2;
        run_traffic(80, 300000);
        check_ledger();
        report_ct();
      end
      "ct_rule": begin
        test_ct_rule();
      end
      "ct_r4": begin
        test_r4();
      end
      "ct_abort": begin
        test_ct_abort();
        report_ct();
      end
      "pf_window": begin
        test_pf_window();
      end
      "held_reset": begin
        test_held_reset();
        report_ct();
      end
      "held_again": begin
        test_held_again();
        test_open_in_request();
        report_ct();
      end
      "ct_map": begin
        test_ct_map();
        report_ct();
      end
      "pf_ct": begin
        test_pf_ct();
        report_ct();
      end
      "released_reset": begin
        test_released_reset();
        report_ct();
      end
      "ct_cut": begin
        test_ct_cut();
        report_ct();
      end
      "ct_mixed": begin
        ct_setup(3);
        ct_percent = 100;
        ct_stream_mod = 2;
        drop_percent = 10;
        bad_percent = 10;
        deq_drop_percent = 10;
        credit_delay_max = 12;
        stall_percent = 20;
        beat_percent = 40;
        run_traffic(400, 400000);
        check_ledger();
        report_ct();
        check(ct_deq_dropped > 0, "dropped cut-through copies read out");
      end
      default: begin
        check(0, {"unknown test ", test_name});
      end
    endcase

    $display("%0d frames, %0d copies enqueued, %0d delivered", frames.size(), enqueued,
             delivered.sum());
    for (int r = 0; r < WTS_NUM_REASONS; r++) begin
      if (frame_drops[r] + copy_drops[r] > 0) begin
        $display("reason %0d: %0d frame drops, %0d copy drops", r, frame_drops[r], copy_drops[r]);
      end
    end
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  // Watchdog
  initial begin
    #4000000;
    $display("[%0d] FAIL watchdog", cycle);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule

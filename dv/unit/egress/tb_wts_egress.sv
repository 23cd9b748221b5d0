// Queue and selection testbench

module tb_wts_egress;

  parameter int NUM_PORTS = 4;
  parameter int NUM_CELLS = 64;

  `include "wts_defs.vh"
  `include "wts_regs.vh"
  `include "wts_tas.vh"

  localparam int NUM_STREAMS = 2 * NUM_PORTS;
  localparam int NUM_QUEUES = NUM_PORTS * WTS_NUM_TC;
  localparam int BEAT = WTS_BEAT_BYTES;

  // Queue timing from the specification
  localparam int ENQ_TO_HEAD = 1;
  localparam int GRANT_TO_HEAD = 3;
  localparam int GRANT_TO_DEQ = 1;

  typedef struct {
    int id;
    int len;
    bit ct;
    int enq_cycle;
    logic [WTS_DESC_W-1:0] desc;
  } entry_t;

  typedef struct {
    int cycle;
    int stream;
    bit drop;
    logic [WTS_DESC_W-1:0] desc;
  } expect_t;

  // Clock, reset and counters
  logic clk;
  logic rst_n;
  int   cycle;
  int   passed;
  int   failed;
  int   seed;

  always #1 clk = !clk;

  // Stimulus
  logic bm_enq_valid;
  logic [WTS_DESC_W-1:0] bm_enq_desc;
  logic [NUM_STREAMS-1:0] bm_rd_ctx_free;
  logic [NUM_STREAMS-1:0] tx_stream_busy;
  logic [NUM_PORTS-1:0] csr_port_rst;
  logic [NUM_PORTS-1:0] csr_port_tx_en;
  logic [NUM_PORTS-1:0] csr_port_preempt_en;
  logic [NUM_PORTS*WTS_NUM_TC-1:0] csr_port_preempt_class;
  logic [NUM_PORTS*WTS_VERIFY_W-1:0] mac_verify_status;
  logic [NUM_PORTS-1:0] pre_gate_hold;
  logic [NUM_PORTS*WTS_NUM_TC*WTS_LEN_W-1:0] csr_class_max_sdu;
  logic [NUM_PORTS*WTS_NUM_TC*32-1:0] csr_class_idle_slope;
  logic [NUM_PORTS*WTS_SPEED_W-1:0] csr_port_speed;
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

  // Unit outputs
  wire qm_deq_valid;
  wire [WTS_STREAM_W-1:0] qm_deq_stream;
  wire qm_deq_drop;
  wire [WTS_DESC_W-1:0] qm_deq_desc;
  wire [NUM_STREAMS-1:0] qm_deq_grant;
  wire [NUM_QUEUES-1:0] qm_head_valid;
  wire [NUM_QUEUES*WTS_LEN_W-1:0] qm_head_len;
  wire [NUM_QUEUES-1:0] qm_head_ct;
  wire qm_init_done;
  wire [NUM_STREAMS-1:0] tas_deq_req;
  wire [NUM_STREAMS*WTS_TC_W-1:0] tas_deq_tc;
  wire [NUM_STREAMS-1:0] tas_deq_drop;
  wire [NUM_QUEUES-1:0] tas_gate_state;
  wire [NUM_PORTS-1:0] tas_gate_hold;
  wire [NUM_PORTS-1:0] tas_pf_valid;
  wire [NUM_PORTS*WTS_TC_W-1:0] tas_pf_tc;
  wire [NUM_PORTS-1:0] tas_pf_release;
  wire qm_pf_valid;
  wire [NUM_QUEUES-1:0] qm_queue_busy;
  wire [WTS_DESC_W-1:0] qm_pf_desc;
  wire tas_init_done;
  wire tas_irq_change;
  wire tas_irq_error;
  wire tas_reg_ack;
  wire [WTS_AXI_DATA_W-1:0] tas_reg_rdata;
  wire tas_reg_err;
  wire tas_tbl_ack;
  wire [WTS_TBL_DATA_W-1:0] tas_tbl_rdata;
  wire [WTS_TBL_STATUS_W-1:0] tas_tbl_status;
  wire [NUM_QUEUES-1:0] pre_tc_pmac;
  wire [NUM_PORTS-1:0] pre_active;
  wire [NUM_PORTS-1:0] mac_hold_req;
  wire [NUM_STREAMS-1:0] tas_start_ok;
  wire [NUM_PORTS-1:0] tas_start_drop;
  wire tas_overrun_valid;
  wire [WTS_PORT_W-1:0] tas_overrun_port;
  wire [WTS_TC_W-1:0] tas_overrun_class;
  logic [NUM_STREAMS-1:0] tx_frame_start;
  logic [NUM_PORTS-1:0] tx_frame_drop;
  logic [NUM_PORTS-1:0] mac_e_accept;
  logic [NUM_PORTS-1:0] mac_e_last;
  logic [NUM_PORTS*WTS_WORD_KEEP_W-1:0] mac_e_keep;

  wts_qm #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_CELLS(NUM_CELLS)
  ) u_qm (
      .clk(clk),
      .rst_n(rst_n),
      .bm_enq_valid(bm_enq_valid),
      .bm_enq_desc(bm_enq_desc),
      .tas_deq_req(tas_deq_req),
      .tas_deq_tc(tas_deq_tc),
      .tas_deq_drop(tas_deq_drop),
      .bm_rd_ctx_free(bm_rd_ctx_free),
      .csr_port_rst(csr_port_rst),
      .tas_pf_valid(tas_pf_valid),
      .tas_pf_tc(tas_pf_tc),
      .bm_pf_busy('0),
      .qm_deq_valid(qm_deq_valid),
      .qm_deq_stream(qm_deq_stream),
      .qm_deq_drop(qm_deq_drop),
      .qm_deq_desc(qm_deq_desc),
      .qm_deq_grant(qm_deq_grant),
      .qm_head_valid(qm_head_valid),
      .qm_head_len(qm_head_len),
      .qm_head_ct(qm_head_ct),
      .qm_queue_busy(qm_queue_busy),
      .qm_pf_valid(qm_pf_valid),
      .qm_pf_desc(qm_pf_desc),
      .qm_init_done(qm_init_done)
  );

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
      .ptp_step(1'b0),
      .ptp_lead_step(1'b0),
      .qm_head_valid(qm_head_valid),
      .qm_head_len(qm_head_len),
      .qm_head_ct(qm_head_ct),
      .qm_deq_grant(qm_deq_grant),
      .bm_rd_ctx_free(bm_rd_ctx_free),
      .tx_stream_busy(tx_stream_busy),
      .tx_frame_start(tx_frame_start),
      .tx_frame_drop(tx_frame_drop),
      .mac_e_accept(mac_e_accept),
      .mac_e_last(mac_e_last),
      .mac_e_keep(mac_e_keep),
      .pre_tc_pmac(pre_tc_pmac),
      .csr_class_max_sdu(csr_class_max_sdu),
      .csr_class_idle_slope(csr_class_idle_slope),
      .csr_port_speed(csr_port_speed),
      .csr_port_hold_advance('0),
      .csr_port_release_advance('0),
      .csr_port_tx_en(csr_port_tx_en),
      .csr_port_rst(csr_port_rst),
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
      .csr_port_preempt_en(csr_port_preempt_en),
      .csr_port_preempt_class(csr_port_preempt_class),
      .mac_verify_status(mac_verify_status),
      .tas_gate_hold(pre_gate_hold),
      .tx_stream_busy(tx_stream_busy),
      .csr_port_rst(csr_port_rst),
      .pre_tc_pmac(pre_tc_pmac),
      .pre_active(pre_active),
      .mac_hold_req(mac_hold_req)
  );

  // Reference model

  entry_t model_queue[NUM_QUEUES][$];
  int last_grant[NUM_QUEUES];
  logic [WTS_DESC_W-1:0] last_popped[NUM_QUEUES];
  int count_pf;
  int pf_seen_cycle[NUM_QUEUES];
  int pf_seen_len[NUM_QUEUES];
  expect_t expected[$];
  int outstanding;
  int next_id;

  // Model view of the previous cycle
  logic [NUM_QUEUES-1:0] visible_prev;
  logic [NUM_QUEUES-1:0] pmac_model;
  logic [NUM_QUEUES-1:0] pmac_prev;
  logic [NUM_STREAMS-1:0] req_prev;
  logic [NUM_STREAMS-1:0] ctx_free_prev;
  logic [NUM_PORTS-1:0] rst_prev;
  logic [NUM_PORTS-1:0] active_model;
  logic [NUM_PORTS-1:0] hold_model;
  // Class map of the selectors, taken from the preemption map once every
  // stream that loses a class is idle
  logic [WTS_NUM_TC-1:0] sel_map_model[NUM_PORTS];
  logic [WTS_NUM_TC-1:0] sel_map_prev[NUM_PORTS];
  int sel_grant_cycle[NUM_STREAMS];
  bit wait_read_model[NUM_STREAMS];
  int flush_quiet[NUM_PORTS];

  // Shaper model
  bit shaper_check;
  longint credit[NUM_QUEUES];
  longint credit_prev[NUM_QUEUES];
  int charge_pending_cycle[NUM_QUEUES];
  int charge_pending_bytes[NUM_QUEUES];
  longint shaped_bytes[NUM_QUEUES];

  // Behavioural read contexts and transmit streams
  int read_left[NUM_STREAMS];
  int walk_left[NUM_STREAMS];
  int deq_count[NUM_STREAMS];
  int ctx_delay[NUM_STREAMS];
  int ctx_delay_max;
  int tx_left[NUM_STREAMS];
  bit inflight[NUM_STREAMS];
  bit awaiting[NUM_STREAMS];
  bit hold_ctx[NUM_STREAMS];
  int inflight_tc[NUM_STREAMS];
  int tx_hold_max;
  int walk_extra_max;
  int tx_fixed;
  int credit_compares;
  localparam int SHAPER_CYCLES = 60000;
  // Idle slopes of classes 4 to 6 in 2^-20 bytes per cycle (0.03, 0.05, 0.1 bytes)
  localparam longint shaper_slope[3] = '{31457, 52429, 104858};

  // Time base, running only while gate lists are tested
  bit time_on;
  bit lists_on;
  longint lead_ns;
  longint lead_frac;
  longint time_hist[WTS_PTP_LEAD+1];

  always @(negedge clk) begin
    if (time_on) begin
      automatic longint total = lead_frac + longint'(WTS_ADDEND_NOMINAL);
      lead_ns   = lead_ns + (total >>> 32);
      lead_frac = total & 64'hFFFF_FFFF;
      for (int i = WTS_PTP_LEAD; i > 0; i--) time_hist[i] = time_hist[i-1];
      time_hist[0] = lead_ns;
      ptp_lead_time = {48'(lead_ns / 1000000000), 32'(lead_ns % 1000000000), 32'(lead_frac)};
      ptp_time = {
        48'(time_hist[WTS_PTP_LEAD] / 1000000000), 32'(time_hist[WTS_PTP_LEAD] % 1000000000), 32'd0
      };
    end
  end

  // Stimulus knobs
  int enq_percent;
  bit directed_enq;
  int same_queue_percent;
  int ct_percent;
  int port_mask;
  int class_mask;
  int len_min;
  int len_max;

  // Counters for the summary
  int count_grants;
  int count_drops;
  int count_flush;
  int count_same;
  int count_same_one;
  int count_same_many;
  int count_pmac;
  int count_requests;
  int count_refill;
  logic [NUM_PORTS-1:0] tx_en_prev;
  int count_reset_grants;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) $display("FAIL cycle %0d: %s", cycle, what);
    end
  endfunction

  function automatic int queue_of(int port, int tc);
    return port * WTS_NUM_TC + tc;
  endfunction

  function automatic int max_sdu_of(int q);
    return int'(csr_class_max_sdu[q*WTS_LEN_W+:WTS_LEN_W]);
  endfunction

  // Window limit of each queue under the running list, 0 for none, set by
  // the tests that install lists with short windows
  int window_limit[NUM_QUEUES];

  // Maximum SDU of the previous cycle, in which the selector decided
  logic [NUM_QUEUES*WTS_LEN_W-1:0] max_sdu_prev;

  function automatic bit oversize(entry_t e, int q);
    automatic int sdu = int'(max_sdu_prev[q*WTS_LEN_W+:WTS_LEN_W]);
    automatic int planned = e.ct ? ((sdu != 0) ? sdu : 1996) : e.len;
    automatic bit express = !sel_map_model[q/WTS_NUM_TC][q%WTS_NUM_TC];
    return (!e.ct && sdu != 0 && e.len > sdu) ||
        (express && window_limit[q] != 0 && planned > window_limit[q]);
  endfunction

  function automatic longint slope_of(int q);
    return longint'(csr_class_idle_slope[q*32+:32]);
  endfunction

  // Bytes on the wire charged to the shaper
  function automatic int wire_bytes(entry_t e, int q);
    automatic int len;
    len = e.len;
    if (e.ct) len = (max_sdu_of(q) != 0) ? max_sdu_of(q) : 1518;
    return ((len + 4 < 64) ? 64 : len + 4) + 20;
  endfunction

  // A head is visible one cycle after its enqueue and three after the last grant
  function automatic bit visible(int q, int c);
    if (model_queue[q].size() == 0) return 0;
    return model_queue[q][0].enq_cycle <= c - ENQ_TO_HEAD && last_grant[q] <= c - GRANT_TO_HEAD;
  endfunction

  function automatic bit port_active(int p);
    return csr_port_preempt_en[p] &&
        (mac_verify_status[p*2+:2] == WTS_VERIFY_DISABLED ||
         mac_verify_status[p*2+:2] == WTS_VERIFY_SUCCEEDED);
  endfunction

  task automatic reset_model();
    for (int q = 0; q < NUM_QUEUES; q++) begin
      model_queue[q].delete();
      last_grant[q] = -100;
      pf_seen_cycle[q] = -1;
      credit[q] = 0;
      credit_prev[q] = 0;
      charge_pending_cycle[q] = -1;
      shaped_bytes[q] = 0;
    end
    for (int s = 0; s < NUM_STREAMS; s++) begin
      read_left[s] = 0;
      walk_left[s] = 0;
      ctx_delay[s] = 0;
      tx_left[s]   = 0;
      inflight[s]  = 0;
      awaiting[s]  = 0;
      hold_ctx[s]  = 0;
    end
    for (int p = 0; p < NUM_PORTS; p++) flush_quiet[p] = 0;
    expected.delete();
    outstanding = 0;
    visible_prev = '0;
    pmac_model = '0;
    pmac_prev = '0;
    req_prev = '0;
    rst_prev = '0;
    active_model = '0;
    hold_model = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      sel_map_model[p] = '0;
      sel_map_prev[p]  = '0;
    end
    for (int s = 0; s < NUM_STREAMS; s++) begin
      sel_grant_cycle[s] = -100;
      wait_read_model[s] = 0;
    end
  endtask

  // Check requests, grants, outputs and heads against the model each cycle
  always @(posedge clk) begin
    automatic logic [NUM_QUEUES-1:0] visible_now;
    cycle++;
    if (rst_n) begin
      // Head cache
      for (int q = 0; q < NUM_QUEUES; q++) begin
        visible_now[q] = visible(q, cycle);
        if (flush_quiet[q/WTS_NUM_TC] == 0) begin
          check(qm_head_valid[q] == visible_now[q], $sformatf(
                "queue %0d head valid %0b, model %0b", q, qm_head_valid[q], visible_now[q]));
          if (visible_now[q] && qm_head_valid[q]) begin
            check(
                int'(qm_head_len[q*WTS_LEN_W+:WTS_LEN_W]) == model_queue[q][0].len &&
                      qm_head_ct[q] == model_queue[q][0].ct,
                $sformatf(
                "queue %0d head length %0d, model %0d",
                q,
                qm_head_len[q*WTS_LEN_W+:WTS_LEN_W],
                model_queue[q][0].len
                ));
          end
        end
      end

      // Class map and preemption outputs
      check(pre_tc_pmac == pmac_model, $sformatf("class map %h, model %h", pre_tc_pmac, pmac_model
            ));
      check(pre_active == active_model, "preemption active");
      check(mac_hold_req == hold_model, "hold request");

      // New requests follow strict priority among the visible heads of the stream
      for (int s = 0; s < NUM_STREAMS; s++) begin
        if (tas_deq_req[s] && !req_prev[s]) begin
          automatic int p = s / 2;
          automatic int tc = int'(tas_deq_tc[s*WTS_TC_W+:WTS_TC_W]);
          automatic int best = -1;
          automatic logic [WTS_NUM_TC-1:0] moved = sel_map_prev[p] ^
              pmac_prev[p*WTS_NUM_TC+:WTS_NUM_TC];
          count_requests++;
          check((moved & (s[0] ? sel_map_prev[p] : ~sel_map_prev[p])) == '0, $sformatf(
                "stream %0d requests while it loses a class", s));
          for (int h = 0; h < WTS_NUM_TC; h++) begin
            automatic int q = queue_of(p, h);
            automatic bit shaper_ok = (slope_of(q) == 0) || credit_prev[q] >= 0;
            automatic bit eligible = visible_prev[q] && sel_map_prev[p][h] == s[0] && !moved[h];
            if (eligible && (shaper_ok || oversize(model_queue[q][0], q))) best = h;
          end
          if (!lists_on) begin
            check(tc == best, $sformatf("stream %0d requests class %0d, model %0d", s, tc, best));
          end
          check(ctx_free_prev[s] && !rst_prev[p] && tx_en_prev[p], $sformatf(
                "stream %0d request while busy, in reset or disabled", s));
          if (model_queue[queue_of(p, tc)].size() != 0) begin
            check(tas_deq_drop[s] == oversize(model_queue[queue_of(p, tc)][0], queue_of(p, tc)),
                  $sformatf("stream %0d drop flag %0b", s, tas_deq_drop[s]));
          end
          for (int o = 2 * p; o < 2 * p + 2; o++) begin
            if (inflight[o]) begin
              check(sel_map_prev[p][inflight_tc[o]] == o[0], $sformatf(
                    "port %0d class %0d moved with a frame in flight on stream %0d", p,
                    inflight_tc[o], o));
            end
          end
        end
      end

      // Outputs to bm come a fixed time after their grant, in grant order
      if (qm_deq_valid) begin
        automatic int s = int'(qm_deq_stream);
        deq_count[s]++;
        check(bm_rd_ctx_free[s], $sformatf("dequeue on stream %0d while its context is busy", s));
        if (expected.size() != 0 && expected[0].cycle == cycle) begin
          automatic expect_t e = expected.pop_front();
          check(e.stream == s && e.drop == qm_deq_drop && e.desc == qm_deq_desc, $sformatf(
                "dequeue stream %0d drop %0b head %0d, model stream %0d drop %0b head %0d",
                s,
                qm_deq_drop,
                qm_deq_desc[WTS_DESC_HEAD_LSB+:13],
                e.stream,
                e.drop,
                e.desc[WTS_DESC_HEAD_LSB+:13]
                ));
        end else begin
          // A flush dequeue of a port in reset takes the head of one of its queues
          automatic int p = s / 2;
          automatic bit found = 0;
          count_flush++;
          check(qm_deq_drop && flush_quiet[p] != 0, $sformatf("unexpected dequeue on stream %0d", s
                ));
          for (int tc = 0; tc < WTS_NUM_TC; tc++) begin
            automatic int q = queue_of(p, tc);
            if (!found && model_queue[q].size() != 0 && model_queue[q][0].desc == qm_deq_desc) begin
              void'(model_queue[q].pop_front());
              last_grant[q] = cycle - GRANT_TO_DEQ;
              // The flush grant took the head a cycle ago, which the
              // visibility of this cycle did not know yet
              visible_now[q] = visible(q, cycle);
              found = 1;
            end
          end
          check(found, $sformatf(
                "flush dequeue of head %0d is no queue head of port %0d",
                qm_deq_desc[WTS_DESC_HEAD_LSB+:13],
                p
                ));
        end
        outstanding--;
        awaiting[s] = 0;
        if (!qm_deq_drop) begin
          check(read_left[s] == 0, $sformatf("stream %0d dequeued while its read context is busy", s
                ));
          // Start some reads late, which the selector must wait for
          ctx_delay[s] = $urandom_range(ctx_delay_max);
          if (qm_deq_desc[WTS_DESC_CT_LSB]) read_left[s] = $urandom_range(50, 2);
          else
            read_left[s] = (int'(qm_deq_desc[WTS_DESC_LEN_LSB+:WTS_LEN_W]) + BEAT - 1) / BEAT + 1;
          tx_left[s] = (tx_fixed != 0) ? tx_fixed : 1 + $urandom_range(tx_hold_max);
        end else begin
          // The release walker keeps the context busy for about a cycle per cell
          count_drops++;
          if (qm_deq_desc[WTS_DESC_CT_LSB]) walk_left[s] = $urandom_range(40, 2);
          else
            walk_left[s] = (int'(qm_deq_desc[WTS_DESC_LEN_LSB+:WTS_LEN_W]) + 127) / 128 + 1 +
                $urandom_range(
                3
            );
          if (walk_extra_max != 0)
            walk_left[s] += $urandom_range(walk_extra_max, walk_extra_max / 4);
        end
      end
      if (expected.size() != 0) begin
        check(expected[0].cycle > cycle, "dequeue output missing");
        if (expected[0].cycle <= cycle) void'(expected.pop_front());
      end

      // A prefetch descriptor is the head of its queue, or the head that a
      // grant took after the read
      if (qm_pf_valid) begin
        automatic
        int
        q = queue_of(
            int'(qm_pf_desc[WTS_DESC_PORT_LSB+:4]), int'(qm_pf_desc[WTS_DESC_TC_LSB+:3])
        );
        automatic bit head_now = model_queue[q].size() != 0 && model_queue[q][0].desc == qm_pf_desc;
        automatic
        bit
        head_taken = last_grant[q] >= cycle - GRANT_TO_DEQ && last_popped[q] == qm_pf_desc;
        count_pf++;
        pf_seen_cycle[q] = cycle;
        pf_seen_len[q]   = int'(qm_pf_desc[WTS_DESC_LEN_LSB+:WTS_LEN_W]);
        check(head_now || head_taken, $sformatf(
              "prefetch descriptor of queue %0d is not its head", q));
        check(!qm_deq_valid, "prefetch descriptor in the cycle of a dequeue");
      end

      // Grants pop the model queue
      for (int s = 0; s < NUM_STREAMS; s++) begin
        if (qm_deq_grant[s]) begin
          automatic int p = s / 2;
          automatic int tc = int'(tas_deq_tc[s*WTS_TC_W+:WTS_TC_W]);
          automatic int q = queue_of(p, tc);
          check(model_queue[q].size() != 0, $sformatf("grant of empty queue %0d", q));
          if (model_queue[q].size() != 0) begin
            automatic entry_t e = model_queue[q].pop_front();
            automatic expect_t x;
            automatic bit drop = tas_deq_drop[s] || csr_port_rst[p];
            last_popped[q] = e.desc;
            x.cycle = cycle + GRANT_TO_DEQ;
            x.stream = s;
            x.drop = drop;
            x.desc = e.desc;
            expected.push_back(x);
            count_grants++;
            if (bm_enq_valid && int'(bm_enq_desc[WTS_DESC_PORT_LSB+:4]) == p &&
                int'(bm_enq_desc[WTS_DESC_TC_LSB+:3]) == tc) begin
              count_same++;
              if (model_queue[q].size() == 0) count_same_one++;
              else count_same_many++;
            end
            if (!drop) begin
              check(!(inflight[s^1] && inflight_tc[s^1] == tc), $sformatf(
                    "class %0d of port %0d served by both streams", tc, p));
              inflight[s] = 1;
              awaiting[s] = 1;
              inflight_tc[s] = tc;
              if (s[0]) count_pmac++;
              if (slope_of(q) != 0) begin
                charge_pending_cycle[q] = cycle + 3;
                charge_pending_bytes[q] = wire_bytes(e, q);
                shaped_bytes[q] += wire_bytes(e, q);
              end
            end
          end
          last_grant[q] = cycle;
        end
      end

      // Enqueues join the model queue
      if (bm_enq_valid) begin
        automatic entry_t e;
        automatic
        int
        q = queue_of(
            int'(bm_enq_desc[WTS_DESC_PORT_LSB+:4]), int'(bm_enq_desc[WTS_DESC_TC_LSB+:3])
        );
        e.id = int'(bm_enq_desc[WTS_DESC_HEAD_LSB+:13]);
        e.len = int'(bm_enq_desc[WTS_DESC_LEN_LSB+:WTS_LEN_W]);
        e.ct = bm_enq_desc[WTS_DESC_CT_LSB];
        e.enq_cycle = cycle;
        e.desc = bm_enq_desc;
        if (model_queue[q].size() == 0 && last_grant[q] >= cycle - 2) count_refill++;
        model_queue[q].push_back(e);
      end

      // Shaper credit as the specification defines it
      for (int q = 0; q < NUM_QUEUES; q++) begin
        automatic longint slope = slope_of(q);
        automatic
        bit
        backlog = qm_head_valid[q] || (last_grant[q] >= cycle - GRANT_TO_HEAD &&
                                          last_grant[q] < cycle);
        credit_prev[q] = credit[q];
        if (slope == 0 || csr_port_rst[q/WTS_NUM_TC]) begin
          credit[q] = 0;
        end else if (charge_pending_cycle[q] == cycle) begin
          credit[q] = credit[q] + slope - (longint'(charge_pending_bytes[q]) << 20);
        end else if (backlog) begin
          credit[q] = credit[q] + slope;
        end else if (credit[q] >= 0 || credit[q] + slope >= 0) begin
          credit[q] = 0;
        end else begin
          credit[q] = credit[q] + slope;
        end
      end

      // Shaper credits of port 0 against the model
      if (shaper_check) begin
        for (int tc = 0; tc < WTS_NUM_TC; tc++) begin
          automatic longint dut = longint'($signed(u_tas.g_port[0].u_cbs.cbs_credit_q[tc]));
          check(dut == credit_prev[tc], $sformatf(
                "class %0d credit %0d, model %0d", tc, dut, credit_prev[tc]));
          credit_compares++;
        end
      end

      // Quiet time for head checks around a port reset
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (csr_port_rst[p]) flush_quiet[p] = GRANT_TO_DEQ + 2;
        else if (flush_quiet[p] != 0) flush_quiet[p]--;
      end

      // Selector map for the next cycle
      for (int p = 0; p < NUM_PORTS; p++) begin
        automatic logic [WTS_NUM_TC-1:0] moved = sel_map_model[p] ^
            pmac_model[p*WTS_NUM_TC+:WTS_NUM_TC];
        automatic bit ready = 1;
        for (int o = 2 * p; o < 2 * p + 2; o++) begin
          automatic bit loses = (moved & (o[0] ? sel_map_model[p] : ~sel_map_model[p])) != '0;
          automatic int since = cycle - sel_grant_cycle[o];
          automatic bit busy = tas_deq_req[o] || (since >= 1 && since <= 3) || wait_read_model[o];
          if (loses && (busy || !bm_rd_ctx_free[o] || tx_stream_busy[o])) ready = 0;
        end
        sel_map_prev[p] = sel_map_model[p];
        if (ready) sel_map_model[p] = pmac_model[p*WTS_NUM_TC+:WTS_NUM_TC];
      end
      for (int o = 0; o < NUM_STREAMS; o++) begin
        if (qm_deq_grant[o]) begin
          sel_grant_cycle[o] = cycle;
          wait_read_model[o] = !tas_deq_drop[o] && !csr_port_rst[o/2];
        end else if (!bm_rd_ctx_free[o] || csr_port_rst[o/2]) begin
          wait_read_model[o] = 0;
        end
      end

      visible_prev = visible_now;
      pmac_prev = pmac_model;
      for (int p = 0; p < NUM_PORTS; p++) begin
        active_model[p] = port_active(p);
        pmac_model[p*WTS_NUM_TC+:WTS_NUM_TC] =
            csr_port_preempt_class[p*WTS_NUM_TC+:WTS_NUM_TC] & {WTS_NUM_TC{port_active(p)}};
      end
      hold_model = active_model & pre_gate_hold & ~csr_port_rst;
      req_prev = tas_deq_req;
      max_sdu_prev = csr_class_max_sdu;
      ctx_free_prev = bm_rd_ctx_free;
      rst_prev = csr_port_rst;
      tx_en_prev = csr_port_tx_en;
    end
  end

  // Behavioural bm and tx, and the enqueue driver

  function automatic logic [WTS_DESC_W-1:0] make_desc(int port, int tc);
    automatic logic [WTS_DESC_W-1:0] d = '0;
    automatic int len = $urandom_range(len_max, len_min);
    automatic bit ct = ($urandom_range(99) < ct_percent);
    d[WTS_DESC_PORT_LSB+:4] = 4'(port);
    d[WTS_DESC_TC_LSB+:3] = 3'(tc);
    d[WTS_DESC_HEAD_LSB+:13] = 13'(next_id);
    d[WTS_DESC_LEN_LSB+:WTS_LEN_W] = ct ? '0 : WTS_LEN_W'(len);
    d[WTS_DESC_CT_LSB] = ct;
    d[WTS_DESC_STREAM_LSB+:5] = 5'($urandom_range(2 * NUM_PORTS - 1));
    d[WTS_DESC_UNTAG_LSB] = 1'($urandom_range(1));
    next_id = (next_id + 1) % 8192;
    return d;
  endfunction

  function automatic bit pick_queue(output int port, output int tc);
    automatic int tries = 0;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (qm_deq_grant[s] && port_mask[s/2] && $urandom_range(99) < same_queue_percent) begin
        port = s / 2;
        tc   = int'(tas_deq_tc[s*WTS_TC_W+:WTS_TC_W]);
        return 1;
      end
    end
    while (tries < 32) begin
      port = $urandom_range(NUM_PORTS - 1);
      tc   = $urandom_range(WTS_NUM_TC - 1);
      if (port_mask[port] && class_mask[tc]) return 1;
      tries++;
    end
    return 0;
  endfunction

  always @(negedge clk) begin
    if (rst_n) begin
      automatic int port;
      automatic int tc;

      // Read contexts release after the frame's beats, tx after its drain time
      for (int s = 0; s < NUM_STREAMS; s++) begin
        if (walk_left[s] != 0) walk_left[s]--;
        if (ctx_delay[s] != 0) begin
          ctx_delay[s]--;
        end else if (read_left[s] != 0) begin
          read_left[s]--;
        end else if (tx_left[s] != 0) begin
          tx_left[s]--;
        end else if (!awaiting[s]) begin
          inflight[s] = 0;
        end
        bm_rd_ctx_free[s] = (read_left[s] == 0 || ctx_delay[s] != 0) && walk_left[s] == 0 &&
            !hold_ctx[s];
        tx_stream_busy[s] = (read_left[s] != 0) || (tx_left[s] != 0);
        if (gap_mode && s == 0) begin
          bm_rd_ctx_free[s] = bm_rd_ctx_free[s] && gap_ready.size() < 2;
          tx_stream_busy[s] = (read_left[s] != 0) || gap_sending || gap_ready.size() != 0;
        end
      end

      // Enqueue within the descriptor budget
      if (!directed_enq) bm_enq_valid = 1'b0;
      if (!directed_enq && enq_percent != 0 && outstanding < NUM_CELLS - 1 && $urandom_range(
              99
          ) < enq_percent) begin
        if (pick_queue(port, tc)) begin
          bm_enq_valid = 1'b1;
          bm_enq_desc  = make_desc(port, tc);
          outstanding++;
        end
      end
    end
  end

  // Frame starts and express MAC words. A read frame starts once the start
  // control allows it, and its express MAC takes it two cycles later. In gap
  // mode the express stream of port 0 has a MAC that takes one frame of
  // GAP_WORDS words every GAP_CYCLES cycles and holds the read context while
  // two read frames wait, as the egress credits would.
  localparam int GAP_CYCLES = 26;
  localparam int GAP_WORDS = 8;
  localparam int GAP_WORD_CYCLES = 3;
  localparam int GAP_READ_CYCLES = 6;
  int start_due[NUM_STREAMS];
  int end_due[NUM_PORTS];
  bit gap_mode;
  int gap_read_cycles;
  bit pmac_suspend;
  int pmac_hold_until;
  int pmac_starts[$];
  bit gate0_record;
  bit gate0_hist[int];
  int gap_ready[$];
  int express_drops;
  bit express_block[NUM_PORTS];
  int express_starts;
  int gap_starts[$];
  int gap_start_cycle;
  bit gap_sending;
  int gap_lens[$];

  // Burst MAC of port 0: a FIFO of 8 words in front of the line, which takes
  // each frame from its first accepted word or the end of the one before
  bit burst_mode;
  int burst_words;
  int burst_word;
  int burst_len;
  longint burst_wire_start;
  longint burst_wire_end;
  int burst_valid_cycle[$];
  longint burst_valid_ns[$];
  longint burst_end_ns[$];
  int burst_len_log[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < NUM_STREAMS; s++) start_due[s] = 0;
      for (int p = 0; p < NUM_PORTS; p++) end_due[p] = 0;
      gap_ready.delete();
      gap_lens.delete();
      gap_sending = 0;
    end else begin
      if (qm_deq_valid && !qm_deq_drop) begin
        if (gap_mode && qm_deq_stream == 0) begin
          gap_ready.push_back(cycle + gap_read_cycles);
          gap_lens.push_back(int'(qm_deq_desc[WTS_DESC_LEN_LSB+:WTS_LEN_W]));
        end else begin
          start_due[qm_deq_stream]++;
        end
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (csr_port_rst[p]) begin
          start_due[2*p] = 0;
          start_due[2*p+1] = 0;
          end_due[p] = 0;
        end
      end
    end
  end

  always @(negedge clk) begin
    if (gate0_record) gate0_hist[cycle] = tas_gate_state[0];
    tx_frame_start = '0;
    tx_frame_drop = '0;
    mac_e_accept = '0;
    mac_e_last = '0;
    mac_e_keep = '1;
    if (rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (end_due[p] != 0) begin
          end_due[p]--;
          if (end_due[p] == 0) begin
            mac_e_accept[p] = 1'b1;
            mac_e_last[p]   = 1'b1;
          end
        end
        if (start_due[2*p] != 0 && tas_start_drop[p] && end_due[p] == 0 && !mac_e_accept[p]) begin
          tx_frame_drop[p] = 1'b1;
          start_due[2*p]--;
          express_drops++;
        end else if (start_due[2*p] != 0 && tas_start_ok[2*p] && end_due[p] == 0 &&
                     !mac_e_accept[p] && !express_block[p]) begin
          tx_frame_start[2*p] = 1'b1;
          start_due[2*p]--;
          end_due[p] = 2;
          express_starts++;
        end
        if (start_due[2*p+1] != 0 && tas_start_ok[2*p+1] && !(pmac_suspend && p == 0) &&
            !(p == 0 && cycle < pmac_hold_until)) begin
          tx_frame_start[2*p+1] = 1'b1;
          start_due[2*p+1]--;
          if (p == 0) pmac_starts.push_back(cycle);
        end
      end

      if (gap_mode && burst_mode) begin
        burst_mac();
      end else if (gap_mode) begin
        if (gap_sending) begin
          automatic int age = cycle - gap_start_cycle;
          if (age % GAP_WORD_CYCLES == 0 && age / GAP_WORD_CYCLES < GAP_WORDS) begin
            mac_e_accept[0] = 1'b1;
            mac_e_last[0]   = (age / GAP_WORD_CYCLES == GAP_WORDS - 1);
          end
          if (age >= GAP_CYCLES - 1) gap_sending = 0;
        end else if (gap_ready.size() != 0 && gap_ready[0] <= cycle && tas_start_ok[0]) begin
          void'(gap_ready.pop_front());
          void'(gap_lens.pop_front());
          tx_frame_start[0] = 1'b1;
          gap_sending = 1;
          gap_start_cycle = cycle;
          gap_starts.push_back(cycle);
        end
      end
    end
  end

  // Take the next word of the burst MAC when its FIFO has room, and load the
  // next frame in the cycle of the last word
  function automatic void burst_mac();
    automatic longint now_ns = time_hist[WTS_PTP_LEAD];
    automatic longint rate = longint'(port_rate_mbps(0));
    if (gap_sending && cycle > gap_start_cycle && burst_word < burst_words) begin
      automatic bit take = 1'b1;
      if (burst_word != 0) begin
        automatic longint sent = (now_ns - burst_wire_start) * rate / 8000 - 8;
        take = 8 * burst_word < sent + 64;
      end
      if (take) begin
        mac_e_accept[0] = 1'b1;
        mac_e_last[0] = (burst_word == burst_words - 1);
        if (mac_e_last[0]) mac_e_keep[0+:8] = 8'hFF >> (8 * burst_words - burst_len);
        if (burst_word == 0) begin
          automatic longint line_bytes = (burst_len + 4 < 64) ? 84 : burst_len + 24;
          burst_wire_start = (burst_wire_end > now_ns) ? burst_wire_end : now_ns;
          burst_wire_end = burst_wire_start + (line_bytes * 8000 + rate - 1) / rate;
          burst_valid_cycle.push_back(cycle);
          burst_valid_ns.push_back(now_ns);
          burst_end_ns.push_back(burst_wire_end);
          burst_len_log.push_back(burst_len);
        end
        burst_word++;
        if (burst_word == burst_words) gap_sending = 0;
      end
    end
    if (!gap_sending && gap_ready.size() != 0 && gap_ready[0] <= cycle && tas_start_ok[0]) begin
      void'(gap_ready.pop_front());
      burst_len = gap_lens.pop_front();
      burst_words = (burst_len + 7) / 8;
      burst_word = 0;
      tx_frame_start[0] = 1'b1;
      gap_sending = 1;
      gap_start_cycle = cycle;
      gap_starts.push_back(cycle);
    end
  endfunction

  function automatic int port_rate_mbps(int p);
    case (csr_port_speed[p*WTS_SPEED_W+:WTS_SPEED_W])
      WTS_SPEED_1G: return 1000;
      WTS_SPEED_2G5: return 2500;
      WTS_SPEED_5G: return 5000;
      default: return 10000;
    endcase
  endfunction

  // Bytes held by the burst MAC after the rule of the start control, in 1/16
  // bytes. A word adds its bytes and the first word of a frame 24 more for
  // the FCS, preamble and gap. The word counts from the second cycle after it,
  // and R / 8 bytes drain for every ns that the distributed time advanced
  // three cycles earlier.
  longint held_model;
  longint held_time[6];
  int held_add[3];
  int held_words;
  bit held_checking;
  int held_checks;
  int held_worst;

  always @(posedge clk) begin
    if (!rst_n) begin
      held_model = 0;
      held_words = 0;
      foreach (held_add[i]) held_add[i] = 0;
    end else begin
      automatic longint rate16 = longint'(port_rate_mbps(0)) / 500;
      automatic longint step;
      automatic longint add;
      automatic int rtl = int'(u_tas.g_port[0].u_wire.held_bytes);
      automatic int model;
      for (int i = 5; i > 0; i--) held_time[i] = held_time[i-1];
      held_time[0] = time_hist[WTS_PTP_LEAD];
      for (int i = 2; i > 0; i--) held_add[i] = held_add[i-1];
      held_add[0] = mac_e_accept[0] ? held_word_bytes(held_words, mac_e_keep[7:0]) : 0;
      if (mac_e_accept[0]) held_words = mac_e_last[0] ? 0 : held_words + 1;

      // The value read here is the one before this edge
      step = held_time[4] - held_time[5];
      if (step > 15) step = 15;
      add = 16 * held_add[2];
      held_model = (held_model > step * rate16) ? held_model - step * rate16 : 0;
      held_model += add;
      model = int'((held_model + 15) / 16);
      if (held_checking) begin
        check(rtl <= model + 1 && model <= rtl + 1, $sformatf(
              "port 0 held bytes %0d, model %0d", rtl, model));
        held_checks++;
        if (rtl - model > held_worst) held_worst = rtl - model;
        if (model - rtl > held_worst) held_worst = model - rtl;
      end
    end
  end

  // Line bytes of an accepted word after the held count's rule
  function automatic int held_word_bytes(int words_before, logic [7:0] keep);
    return $countones(keep) + ((words_before == 0) ? 24 : 0);
  endfunction

  // Phases

  task automatic run(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic drain(string name);
    automatic int waited = 0;
    automatic int saved = enq_percent;
    enq_percent = 0;
    while ((outstanding != 0 || expected.size() != 0) && waited < 20000) begin
      @(negedge clk);
      waited++;
    end
    run(4);
    check(outstanding == 0, $sformatf("%s: %0d descriptors not drained", name, outstanding));
    if (outstanding != 0) begin
      $display(
          "egress: stalled with heads %b req %b free %b busy %b map %b sel0 req %b hold %b wait %b",
          qm_head_valid, tas_deq_req, bm_rd_ctx_free, tx_stream_busy, pre_tc_pmac,
          u_tas.g_port[0].u_sel.sel_req_q, u_tas.g_port[0].u_sel.sel_hold_q,
          u_tas.g_port[0].u_sel.sel_wait_read_q);
    end
    check(int'(u_qm.free_fifo_count) + NUM_CELLS - int'(u_qm.qm_fresh_count) == NUM_CELLS,
          $sformatf(
          "%s: %0d free descriptors after drain",
          name,
          int'(u_qm.free_fifo_count) + NUM_CELLS - int'(u_qm.qm_fresh_count)
          ));
    enq_percent = saved;
  endtask

  task automatic enqueue_now(int port, int tc, int len);
    directed_enq = 1;
    @(negedge clk);
    bm_enq_valid = 1'b1;
    bm_enq_desc = make_desc(port, tc);
    bm_enq_desc[WTS_DESC_LEN_LSB+:WTS_LEN_W] = WTS_LEN_W'(len);
    bm_enq_desc[WTS_DESC_CT_LSB] = 1'b0;
    outstanding++;
    @(negedge clk);
    bm_enq_valid = 1'b0;
    directed_enq = 0;
  endtask

  // Hold stream 2*port busy, queue frames, then enqueue in the grant cycle
  task automatic same_cycle_case(int port, int tc, int depth, string name);
    automatic int stream = 2 * port;
    automatic int before_one = count_same_one;
    automatic int before_many = count_same_many;
    automatic int waited = 0;
    hold_ctx[stream] = 1;
    for (int i = 0; i < depth; i++) enqueue_now(port, tc, 100 + i);
    run(4);
    hold_ctx[stream] = 0;
    directed_enq = 1;
    while (waited < 50) begin
      @(negedge clk);
      if (qm_deq_grant[stream]) begin
        bm_enq_valid = 1'b1;
        bm_enq_desc = make_desc(port, tc);
        bm_enq_desc[WTS_DESC_CT_LSB] = 1'b0;
        bm_enq_desc[WTS_DESC_LEN_LSB+:WTS_LEN_W] = WTS_LEN_W'(200);
        outstanding++;
        @(negedge clk);
        bm_enq_valid = 1'b0;
        break;
      end
      waited++;
    end
    directed_enq = 0;
    drain(name);
    if (depth == 1) check(count_same_one == before_one + 1, $sformatf("%s not exercised", name));
    else check(count_same_many == before_many + 1, $sformatf("%s not exercised", name));
  endtask

  function automatic int port_queued(int port);
    automatic int total = 0;
    for (int tc = 0; tc < WTS_NUM_TC; tc++) total += model_queue[queue_of(port, tc)].size();
    return total;
  endfunction

  // Take the enqueue port at a rising edge, so no random enqueue is driven twice
  task automatic fill_port(int port, int per_class);
    @(posedge clk);
    directed_enq = 1;
    for (int i = 0; i < per_class; i++) begin
      for (int tc = 0; tc < WTS_NUM_TC; tc++) begin
        @(negedge clk);
        bm_enq_valid = 1'b0;
        while (outstanding >= NUM_CELLS - 2) @(negedge clk);
        bm_enq_valid = 1'b1;
        bm_enq_desc = make_desc(port, tc);
        bm_enq_desc[WTS_DESC_LEN_LSB+:WTS_LEN_W] = WTS_LEN_W'($urandom_range(1518, 64));
        bm_enq_desc[WTS_DESC_CT_LSB] = 1'b0;
        outstanding++;
      end
    end
    @(negedge clk);
    bm_enq_valid = 1'b0;
    directed_enq = 0;
  endtask

  task automatic wait_port_empty(int port, int limit, output int waited);
    waited = 0;
    while (port_queued(
        port
    ) != 0 && waited < limit) begin
      @(negedge clk);
      waited++;
    end
  endtask

  // Flush a port whose read contexts are busy when its reset starts
  task automatic flush_held_case(int port);
    automatic int express = 2 * port;
    automatic int preemptable = 2 * port + 1;
    automatic int express_before;
    automatic int preemptable_before;
    automatic int waited = 0;
    automatic int saved = enq_percent;

    // Let the port go idle, then hold both contexts as if long reads ran
    enq_percent = 10;
    port_mask[port] = 1'b0;
    while ((port_queued(
        port
    ) != 0 || read_left[express] != 0 || read_left[preemptable] != 0 || walk_left[express] != 0 ||
        walk_left[preemptable] != 0 || expected.size() != 0) && waited < 5000) begin
      @(negedge clk);
      waited++;
    end
    check(port_queued(port) == 0, $sformatf("port %0d idle before the held flush", port));
    hold_ctx[express] = 1;
    hold_ctx[preemptable] = 1;
    fill_port(port, 3);
    run(4);
    csr_port_rst[port] = 1'b1;
    express_before = deq_count[express];
    preemptable_before = deq_count[preemptable];

    // Nothing may leave while both contexts are busy
    run(600);
    check(deq_count[express] == express_before && deq_count[preemptable] == preemptable_before,
          $sformatf("port %0d flushed through busy contexts", port));
    check(port_queued(port) == 3 * WTS_NUM_TC, $sformatf(
          "port %0d holds %0d copies during the hold, expected %0d",
          port,
          port_queued(
              port
          ),
          3 * WTS_NUM_TC
          ));

    // Free the preemptable context only, every class drains through it
    hold_ctx[preemptable] = 0;
    wait_port_empty(port, 4000, waited);
    check(port_queued(port) == 0, $sformatf(
          "port %0d keeps %0d copies with its preemptable context free", port, port_queued(port)));
    check(
        deq_count[express] == express_before &&
              deq_count[preemptable] == preemptable_before + 3 * WTS_NUM_TC,
        $sformatf(
        "flush of port %0d used express %0d and preemptable %0d times",
        port,
        deq_count[express] - express_before,
        deq_count[preemptable] - preemptable_before
        ));
    $display("egress: port %0d drained through its preemptable context in %0d cycles", port,
             waited);

    // The same with only the express context free, copies arriving in reset
    run(20);
    hold_ctx[preemptable] = 1;
    run(4);
    express_before = deq_count[express];
    preemptable_before = deq_count[preemptable];
    hold_ctx[express] = 0;
    fill_port(port, 2);
    wait_port_empty(port, 4000, waited);
    check(port_queued(port) == 0, $sformatf(
          "port %0d keeps %0d copies with its express context free", port, port_queued(port)));
    check(
        deq_count[preemptable] == preemptable_before &&
              deq_count[express] == express_before + 2 * WTS_NUM_TC,
        $sformatf(
        "flush of port %0d used express %0d and preemptable %0d times",
        port,
        deq_count[express] - express_before,
        deq_count[preemptable] - preemptable_before
        ));
    hold_ctx[preemptable] = 0;

    // Every flush dequeue keeps its context busy for a long stretch
    walk_extra_max = 400;
    express_before = deq_count[express];
    preemptable_before = deq_count[preemptable];
    fill_port(port, 4);
    wait_port_empty(port, 20000, waited);
    check(port_queued(port) == 0, $sformatf(
          "port %0d keeps %0d copies under long context holds", port, port_queued(port)));
    check(deq_count[express] != express_before && deq_count[preemptable] != preemptable_before,
          $sformatf("port %0d flush under long holds used both contexts", port));
    check(
        deq_count[express] + deq_count[preemptable] ==
              express_before + preemptable_before + 4 * WTS_NUM_TC,
        $sformatf(
        "port %0d flush under long holds took %0d dequeues",
        port,
        deq_count[express] + deq_count[preemptable] - express_before - preemptable_before
        ));
    $display("egress: port %0d drained under long context holds in %0d cycles", port, waited);
    while (walk_left[express] != 0 || walk_left[preemptable] != 0) @(negedge clk);
    walk_extra_max = 0;

    @(negedge clk);
    csr_port_rst[port] = 1'b0;
    port_mask[port] = 1'b1;
    enq_percent = saved;
    run(20);
  endtask

  // Register bus access with its answer
  task automatic reg_access(bit write, int port, int offset, int wdata, output int rdata,
                            output bit err);
    automatic int waited = 0;
    @(negedge clk);
    csr_reg_valid = 1'b1;
    csr_reg_write = write;
    csr_reg_addr  = WTS_AXI_ADDR_W'(WTS_WIN_TAS + port * WTS_TAS_PORT_STRIDE + offset);
    csr_reg_wdata = wdata;
    @(negedge clk);
    csr_reg_valid = 1'b0;
    while (!tas_reg_ack && waited < 10) begin
      @(negedge clk);
      waited++;
    end
    check(tas_reg_ack, "register access answered");
    rdata = int'(tas_reg_rdata);
    err   = tas_reg_err;
  endtask

  task automatic register_checks();
    automatic int rdata;
    automatic bit err;
    automatic int waited = 0;
    reg_access(0, 1, int'(WTS_TAS_REG_ADMIN_GATE_STATES), 0, rdata, err);
    check(!err && rdata == 32'hFF, $sformatf("admin gate states reset value %h", rdata));
    reg_access(1, 1, int'(WTS_TAS_REG_ADMIN_CYCLE_TIME), 32'd250000, rdata, err);
    check(!err, "cycle time write accepted");
    reg_access(0, 1, int'(WTS_TAS_REG_ADMIN_CYCLE_TIME), 0, rdata, err);
    check(!err && rdata == 250000, $sformatf("cycle time read back %0d", rdata));
    reg_access(0, 0, int'(WTS_TAS_REG_ADMIN_CYCLE_TIME), 0, rdata, err);
    check(!err && rdata == 0, "cycle time of another port unchanged");
    reg_access(0, 2, int'(WTS_TAS_REG_OPER_GATE_STATES), 0, rdata, err);
    check(!err && rdata == 32'hFF, $sformatf("operational gate states %h", rdata));
    reg_access(0, 2, 12'h800, 0, rdata, err);
    check(err, "unmapped offset answers SLVERR");
    reg_access(1, NUM_PORTS, int'(WTS_TAS_REG_GATE_CTRL), 1, rdata, err);
    check(err, "port beyond the build answers SLVERR");

    // Gate list table refuses unknown operations, other tables get no answer
    @(negedge clk);
    csr_tbl_valid = 1'b1;
    csr_tbl_id = WTS_TBL_GATE_LIST;
    csr_tbl_op = WTS_TBL_OP_LOOKUP;
    @(negedge clk);
    csr_tbl_valid = 1'b0;
    @(negedge clk);
    check(tas_tbl_ack && tas_tbl_status == WTS_TBL_BAD_OP, "gate list lookup answers BAD_OP");
    csr_tbl_valid = 1'b1;
    csr_tbl_id = WTS_TBL_METER;
    @(negedge clk);
    csr_tbl_valid = 1'b0;
    repeat (4) begin
      check(!tas_tbl_ack, "no answer for another unit's table");
      @(negedge clk);
      waited++;
    end
  endtask

  // Gate list table write
  task automatic write_gate_entry(int port, int entry, bit [7:0] gates, int interval);
    automatic int waited = 0;
    @(negedge clk);
    csr_tbl_valid = 1'b1;
    csr_tbl_id = WTS_TBL_GATE_LIST;
    csr_tbl_op = WTS_TBL_OP_WRITE;
    csr_tbl_index = WTS_TBL_INDEX_W'(port * WTS_TAS_LIST_DEPTH + entry);
    csr_tbl_wdata = '0;
    csr_tbl_wdata[7:0] = gates;
    csr_tbl_wdata[63:32] = 32'(interval);
    @(negedge clk);
    csr_tbl_valid = 1'b0;
    while (!tas_tbl_ack && waited < 2000) begin
      @(negedge clk);
      waited++;
    end
    check(tas_tbl_ack && tas_tbl_status == WTS_TBL_OK, $sformatf(
          "port %0d gate entry %0d written", port, entry));
  endtask

  task automatic reg_write(int port, int offset, int wdata);
    automatic int rdata;
    automatic bit err;
    reg_access(1, port, offset, wdata, rdata, err);
    check(!err, $sformatf("port %0d write of offset %h accepted", port, offset));
  endtask

  // Twelve ports send preemptable frames, and class 7 opens on all of them in
  // one cycle. A frame released from its prefetch starts when the buffer
  // manager drops the hold (1 cycle) and the egress unit starts the held frame
  // (1 cycle), but not before its held beats are in the output FIFO. The
  // prefetch reads share one read port, one beat per cycle in arrival order,
  // and a beat chosen in cycle r is in the FIFO in time for a first word in
  // cycle r + 5. A frame without a prefetch takes its grant plus the path of
  // the design document for an idle read port. The bound is 4 cycles.
  localparam int EXPRESS_BOUND = 4;
  localparam int EXPRESS_PATH = GRANT_TO_DEQ + 2 + 4 + 2;
  localparam int RELEASE_PATH = 2;
  localparam int HELD_PATH = 5;
  localparam int HELD_BEATS = 5;
  localparam int GATE_INTERVAL = 3000;

  task automatic express_all_ports();
    automatic longint base;
    automatic int open_cycle[NUM_PORTS];
    automatic int grant_cycle[NUM_PORTS];
    automatic int pf_cycle[NUM_PORTS];
    automatic int pf_beats[NUM_PORTS];
    automatic int release_cycle[NUM_PORTS];
    automatic int held_ready[NUM_PORTS];
    automatic int order[$];
    automatic int read_free = 0;
    automatic int waited = 0;
    automatic int worst = 0;

    // Preemptable classes 0 to 6, express class 7
    for (int p = 0; p < NUM_PORTS; p++) begin
      csr_port_preempt_en[p] = 1'b1;
      csr_port_preempt_class[p*WTS_NUM_TC+:WTS_NUM_TC] = 8'h7F;
      mac_verify_status[p*2+:2] = WTS_VERIFY_DISABLED;
      csr_port_speed[p*WTS_SPEED_W+:WTS_SPEED_W] = (p >= NUM_PORTS * 2 / 3) ? WTS_SPEED_10G :
          WTS_SPEED_2G5;
    end
    time_on = 1;
    run(20);

    // Same list on every port: class 7 closed, then open
    base = ((lead_ns + 40000) / (2 * GATE_INTERVAL) + 1) * (2 * GATE_INTERVAL);
    for (int p = 0; p < NUM_PORTS; p++) begin
      write_gate_entry(p, 0, 8'h7F, GATE_INTERVAL);
      write_gate_entry(p, 1, 8'hFF, GATE_INTERVAL);
      reg_write(p, int'(WTS_TAS_REG_ADMIN_LIST_LEN), 2);
      reg_write(p, int'(WTS_TAS_REG_ADMIN_CYCLE_TIME), 2 * GATE_INTERVAL);
      reg_write(p, int'(WTS_TAS_REG_ADMIN_BASE_NS), int'(base % 1000000000));
      reg_write(p, int'(WTS_TAS_REG_ADMIN_BASE_SEC_LO), int'(base / 1000000000));
    end
    lists_on = 1;
    for (int p = 0; p < NUM_PORTS; p++) reg_write(p, int'(WTS_TAS_REG_GATE_CTRL), 3);
    $display("egress: lists start at %0d ns, class 7 opens at %0d ns", base, base + GATE_INTERVAL);

    // Preemptable frames in flight on every port across the gate event
    tx_fixed = 1500;
    while (time_hist[WTS_PTP_LEAD] < base + 200) run(1);
    for (int p = 0; p < NUM_PORTS; p++) begin
      enqueue_now(p, 0, 1500);
      enqueue_now(p, 0, 1500);
    end
    while (time_hist[WTS_PTP_LEAD] < base + GATE_INTERVAL / 2) run(1);
    for (int p = 0; p < NUM_PORTS; p++) pf_seen_cycle[queue_of(p, 7)] = -1;
    for (int p = 0; p < NUM_PORTS; p++) enqueue_now(p, 7, 200 + 100 * (p % 4));
    for (int p = 0; p < NUM_PORTS; p++) begin
      open_cycle[p] = -1;
      grant_cycle[p] = -1;
      pf_cycle[p] = -1;
      release_cycle[p] = -1;
    end

    // Note the prefetch, the gate opening, the release and the grant of every port
    while (waited < 3000) begin
      @(negedge clk);
      waited++;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (open_cycle[p] < 0 && time_hist[WTS_PTP_LEAD] >= base &&
            tas_gate_state[p*WTS_NUM_TC+7]) begin
          open_cycle[p] = cycle;
          pf_cycle[p]   = pf_seen_cycle[queue_of(p, 7)];
          pf_beats[p]   = (pf_seen_len[queue_of(p, 7)] + BEAT - 1) / BEAT;
          if (pf_beats[p] > HELD_BEATS) pf_beats[p] = HELD_BEATS;
        end
        if (release_cycle[p] < 0 && pf_cycle[p] >= 0 && tas_pf_release[p]) begin
          release_cycle[p] = cycle;
          check(tas_deq_req[2*p] && int'(tas_deq_tc[2*p*WTS_TC_W+:WTS_TC_W]) == 7, $sformatf(
                "port %0d release comes with the request of class 7", p));
        end
        if (open_cycle[p] >= 0 && grant_cycle[p] < 0 && qm_deq_grant[2*p]) grant_cycle[p] = cycle;
      end
    end

    // Serve the prefetch reads on one read port in arrival order
    for (int c = 0; c <= cycle; c++) begin
      for (int p = 0; p < NUM_PORTS; p++) if (pf_cycle[p] == c) order.push_back(p);
    end
    foreach (order[i]) begin
      automatic int p = order[i];
      automatic int first_read = (pf_cycle[p] + 1 > read_free) ? pf_cycle[p] + 1 : read_free;
      read_free = first_read + pf_beats[p];
      held_ready[p] = read_free - 1 + HELD_PATH;
    end

    for (int p = 0; p < NUM_PORTS; p++) begin
      automatic int start;
      if (release_cycle[p] >= 0) begin
        start = release_cycle[p] + RELEASE_PATH;
        if (held_ready[p] > start) start = held_ready[p];
      end else begin
        start = grant_cycle[p] + EXPRESS_PATH;
      end
      check(open_cycle[p] >= 0 && open_cycle[p] == open_cycle[0], $sformatf(
            "port %0d class 7 opens in cycle %0d with port 0", p, open_cycle[p]));
      check(grant_cycle[p] >= 0, $sformatf("port %0d express frame granted", p));
      check(pf_cycle[p] >= 0 && release_cycle[p] >= 0, $sformatf(
            "port %0d express frame prefetched in cycle %0d and released in cycle %0d",
            p,
            pf_cycle[p],
            release_cycle[p]
            ));
      $display(
          "egress: port %0d prefetch %0d, class 7 open %0d, release %0d, grant %0d, express start %0d cycles after",
          p, pf_cycle[p], open_cycle[p], release_cycle[p], grant_cycle[p], start - open_cycle[p]);
      check(start - open_cycle[p] <= EXPRESS_BOUND, $sformatf(
            "port %0d express start %0d cycles after its gate opened, bound %0d",
            p,
            start - open_cycle[p],
            EXPRESS_BOUND
            ));
      if (start - open_cycle[p] > worst) worst = start - open_cycle[p];
    end
    $display("egress: worst express start %0d cycles after the gate opened", worst);

    // Stop the lists and drain
    for (int p = 0; p < NUM_PORTS; p++) reg_write(p, int'(WTS_TAS_REG_GATE_CTRL), 0);
    run(20);
    lists_on = 0;
    tx_fixed = 0;
    drain("express on all ports");
    csr_port_preempt_en = '0;
  endtask

  // Back-to-back express frames of 60 bytes on a 10 Gb/s port, once without a
  // list and once under a list whose gates stay open, so that the guard band
  // applies but never holds a frame back. The gaps between frame starts must
  // be the same in both runs.
  localparam int GAP_FRAMES = 40;
  localparam int GAP_SKIP = 4;
  localparam int GAP_INTERVAL = 50000;

  task automatic express_gap(bit with_list, output real mean_gap, output int max_gap);
    automatic longint base;
    automatic int waited = 0;
    automatic int rdata;
    automatic bit err;
    automatic longint sum = 0;
    csr_port_speed[0+:WTS_SPEED_W] = WTS_SPEED_10G;
    ct_percent = 0;
    time_on = 1;
    run(20);
    if (with_list) begin
      base = ((lead_ns + 40000) / (2 * GAP_INTERVAL) + 1) * (2 * GAP_INTERVAL);
      write_gate_entry(0, 0, 8'hFF, GAP_INTERVAL);
      write_gate_entry(0, 1, 8'hFF, GAP_INTERVAL);
      reg_write(0, int'(WTS_TAS_REG_ADMIN_LIST_LEN), 2);
      reg_write(0, int'(WTS_TAS_REG_ADMIN_CYCLE_TIME), 2 * GAP_INTERVAL);
      reg_write(0, int'(WTS_TAS_REG_ADMIN_BASE_NS), int'(base % 1000000000));
      reg_write(0, int'(WTS_TAS_REG_ADMIN_BASE_SEC_LO), int'(base / 1000000000));
      lists_on = 1;
      reg_write(0, int'(WTS_TAS_REG_GATE_CTRL), 3);
      while (time_hist[WTS_PTP_LEAD] < base + 1000) run(1);
      check(u_tas.tas_guard_active[0], "guard band applies on port 0");
    end

    gap_mode = 1;
    gap_starts.delete();
    for (int i = 0; i < GAP_FRAMES; i++) enqueue_now(0, 7, 60);
    while (gap_starts.size() < GAP_FRAMES && waited < 20000) begin
      run(1);
      waited++;
    end
    check(gap_starts.size() == GAP_FRAMES, $sformatf(
          "%0d of %0d express frames started", gap_starts.size(), GAP_FRAMES));
    max_gap = 0;
    for (int i = GAP_SKIP + 1; i < gap_starts.size(); i++) begin
      automatic int gap = gap_starts[i] - gap_starts[i-1];
      sum += gap;
      if (gap > max_gap) max_gap = gap;
    end
    mean_gap = (gap_starts.size() > GAP_SKIP + 1) ?
        real'(sum) / real'(gap_starts.size() - GAP_SKIP - 1) : 0.0;
    while (gap_sending || gap_ready.size() != 0) run(1);
    run(4);
    gap_mode = 0;

    if (with_list) begin
      reg_access(0, 0, int'(WTS_TAS_REG_LATE_FRAMES), 0, rdata, err);
      check(!err && rdata == 0, $sformatf("port 0 counts %0d late express frames", rdata));
      reg_write(0, int'(WTS_TAS_REG_GATE_CTRL), 0);
      run(20);
      lists_on = 0;
    end
    drain("express gap");
  endtask

  // A 1,500-byte express frame on a 2.5 Gb/s port is granted as class 7 opens
  // for 10 us, but its first word is ready only 2,500 cycles later, after its
  // latest start time. It must wait for the next opening, start there and be
  // counted once.
  localparam int LATE_OPEN = 10000;
  localparam int LATE_READ_CYCLES = 2500;
  localparam int LATE_LEN = 1500;

  task automatic late_start();
    automatic longint base;
    automatic longint start_ns;
    automatic int waited = 0;
    automatic int rdata;
    automatic bit err;
    csr_port_speed[0+:WTS_SPEED_W] = WTS_SPEED_2G5;
    ct_percent = 0;
    time_on = 1;
    run(20);
    base = ((lead_ns + 40000) / (2 * LATE_OPEN) + 1) * (2 * LATE_OPEN);
    write_gate_entry(0, 0, 8'hFF, LATE_OPEN);
    write_gate_entry(0, 1, 8'h7F, LATE_OPEN);
    reg_write(0, int'(WTS_TAS_REG_ADMIN_LIST_LEN), 2);
    reg_write(0, int'(WTS_TAS_REG_ADMIN_CYCLE_TIME), 2 * LATE_OPEN);
    reg_write(0, int'(WTS_TAS_REG_ADMIN_BASE_NS), int'(base % 1000000000));
    reg_write(0, int'(WTS_TAS_REG_ADMIN_BASE_SEC_LO), int'(base / 1000000000));
    lists_on = 1;
    reg_write(0, int'(WTS_TAS_REG_GATE_CTRL), 3);
    while (time_hist[WTS_PTP_LEAD] < base + 2 * LATE_OPEN) run(1);

    gap_mode = 1;
    gap_read_cycles = LATE_READ_CYCLES;
    gap_starts.delete();
    enqueue_now(0, 7, LATE_LEN);
    while (gap_starts.size() == 0 && waited < 40000) begin
      run(1);
      waited++;
    end
    check(gap_starts.size() == 1, "late express frame started");
    start_ns = time_hist[WTS_PTP_LEAD];
    $display("egress: late frame starts %0d ns into the list cycle",
             (start_ns - base) % (2 * LATE_OPEN));
    check((start_ns - base) % (2 * LATE_OPEN) < 200, $sformatf(
          "late frame starts %0d ns after class 7 opens again, expected within 200",
          (start_ns - base) % (2 * LATE_OPEN)
          ));
    check(start_ns - base >= 4 * LATE_OPEN, "late frame waits for the next opening");
    reg_access(0, 0, int'(WTS_TAS_REG_LATE_FRAMES), 0, rdata, err);
    check(!err && rdata == 1, $sformatf("port 0 counts %0d late express frames, expected 1", rdata
          ));
    while (gap_sending || gap_ready.size() != 0) run(1);
    run(4);
    gap_mode = 0;
    gap_read_cycles = GAP_READ_CYCLES;
    reg_write(0, int'(WTS_TAS_REG_GATE_CTRL), 0);
    run(20);
    lists_on = 0;
    drain("late start");
  endtask

  // Express frames of 60 to 300 bytes on a 1 Gb/s port whose MAC takes its
  // 8-word burst ahead of the line, under a list that opens class 7 for 6 us
  // of every 10 us. Every frame must end on the line before its gate closes.
  localparam int BURST_CLOSED = 4000;
  localparam int BURST_OPEN = 6000;
  localparam int BURST_WINDOWS = 24;

  task automatic mac_burst();
    automatic longint period = BURST_CLOSED + BURST_OPEN;
    automatic longint base;
    automatic longint worst = -period;
    automatic int overruns = 0;
    automatic int behind = 0;
    automatic int first = 0;
    automatic int waited = 0;
    automatic int rdata;
    automatic bit err;
    csr_port_speed[0+:WTS_SPEED_W] = WTS_SPEED_1G;
    ct_percent = 0;
    time_on = 1;
    run(20);
    base = ((lead_ns + 40000) / period + 1) * period;
    write_gate_entry(0, 0, 8'h7F, BURST_CLOSED);
    write_gate_entry(0, 1, 8'hFF, BURST_OPEN);
    reg_write(0, int'(WTS_TAS_REG_ADMIN_LIST_LEN), 2);
    reg_write(0, int'(WTS_TAS_REG_ADMIN_CYCLE_TIME), int'(period));
    reg_write(0, int'(WTS_TAS_REG_ADMIN_BASE_NS), int'(base % 1000000000));
    reg_write(0, int'(WTS_TAS_REG_ADMIN_BASE_SEC_LO), int'(base / 1000000000));
    lists_on = 1;
    reg_write(0, int'(WTS_TAS_REG_GATE_CTRL), 3);
    while (time_hist[WTS_PTP_LEAD] < base) run(1);

    // Keep up to six frames queued through the windows
    gap_mode = 1;
    burst_mode = 1;
    burst_wire_end = 0;
    gap_starts.delete();
    held_checking = 1;
    while (time_hist[WTS_PTP_LEAD] < base + BURST_WINDOWS * period) begin
      if (model_queue[queue_of(0, 7)].size() < 6) enqueue_now(0, 7, $urandom_range(60, 300));
      else run(1);
    end
    while ((model_queue[queue_of(0, 7)].size() != 0 || gap_sending || gap_ready.size() != 0) &&
           waited < 20000) begin
      run(1);
      waited++;
    end
    run(400);
    held_checking = 0;
    gap_mode = 0;
    burst_mode = 0;

    // Judge every frame on the line against the next close after its first valid word
    foreach (burst_valid_ns[i]) begin
      automatic longint phase = (burst_valid_ns[i] - base) % period;
      automatic longint close = base + ((burst_valid_ns[i] - base) / period + 1) * period;
      if (phase < BURST_CLOSED) close -= period;
      if (i > 0 && burst_valid_ns[i] < burst_end_ns[i-1]) behind++;
      else first++;
      if (burst_end_ns[i] > close) overruns++;
      if (burst_end_ns[i] - close > worst) worst = burst_end_ns[i] - close;
    end
    $display("egress: %0d frames, %0d first on an idle line, %0d behind a frame on the line",
             burst_valid_ns.size(), first, behind);
    $display("egress: %0d frames end after their gate closed, latest end %0d ns from the close",
             overruns, worst);
    $display("egress: held bytes checked in %0d cycles, largest difference to the rule %0d",
             held_checks, held_worst);
    check(overruns == 0, $sformatf("%0d frames end on the line after their gate closed, by up to %0d ns",
                                   overruns, worst));
    check(behind >= 40 && first >= BURST_WINDOWS / 2, $sformatf(
          "%0d frames behind a frame on the line, %0d first", behind, first));
    reg_access(0, 0, int'(WTS_TAS_REG_LATE_FRAMES), 0, rdata, err);
    check(!err && rdata == 0, $sformatf("port 0 counts %0d late express frames", rdata));
    reg_write(0, int'(WTS_TAS_REG_GATE_CTRL), 0);
    run(20);
    lists_on = 0;
    drain("MAC burst");
  endtask

  // Preemptable frames of class 0 are granted on port 0 while their gate is
  // open, but the preemptable stream is suspended until after the gate has
  // closed. None of them may start before the gate opens again.
  localparam int PMAC_OPEN = 3000;
  localparam int PMAC_FRAMES = 4;

  task automatic pmac_gate();
    automatic longint base;
    automatic int close_cycle = -1;
    automatic int reopen_cycle = -1;
    automatic int waited = 0;
    csr_port_speed[0+:WTS_SPEED_W] = WTS_SPEED_2G5;
    csr_port_preempt_en[0] = 1'b1;
    csr_port_preempt_class[7:0] = 8'h01;
    mac_verify_status[1:0] = WTS_VERIFY_SUCCEEDED;
    ct_percent = 0;
    time_on = 1;
    run(20);
    base = ((lead_ns + 40000) / (2 * PMAC_OPEN) + 1) * (2 * PMAC_OPEN);
    write_gate_entry(0, 0, 8'hFF, PMAC_OPEN);
    write_gate_entry(0, 1, 8'hFE, PMAC_OPEN);
    reg_write(0, int'(WTS_TAS_REG_ADMIN_LIST_LEN), 2);
    reg_write(0, int'(WTS_TAS_REG_ADMIN_CYCLE_TIME), 2 * PMAC_OPEN);
    reg_write(0, int'(WTS_TAS_REG_ADMIN_BASE_NS), int'(base % 1000000000));
    reg_write(0, int'(WTS_TAS_REG_ADMIN_BASE_SEC_LO), int'(base / 1000000000));
    lists_on = 1;
    reg_write(0, int'(WTS_TAS_REG_GATE_CTRL), 3);
    while (time_hist[WTS_PTP_LEAD] < base + 2 * PMAC_OPEN + 300) run(1);

    // Grant the frames while class 0 is open, with the stream suspended
    pmac_suspend = 1;
    pmac_starts.delete();
    for (int i = 0; i < PMAC_FRAMES; i++) enqueue_now(0, 0, 60 + 80 * i);
    while (tas_gate_state[0] && waited < 5000) begin
      run(1);
      waited++;
    end
    close_cycle = cycle;
    check(count_pmac != 0 && start_due[1] != 0, $sformatf(
          "%0d preemptable frames granted before class 0 closed", start_due[1]));
    run(50);
    pmac_suspend = 0;
    waited = 0;
    while (!tas_gate_state[0] && waited < 5000) begin
      run(1);
      waited++;
    end
    reopen_cycle = cycle;
    while (pmac_starts.size() < PMAC_FRAMES && waited < 10000) begin
      run(1);
      waited++;
    end
    $display("egress: class 0 closed in cycle %0d and opened again in cycle %0d", close_cycle,
             reopen_cycle);
    check(pmac_starts.size() == PMAC_FRAMES, $sformatf(
          "%0d of %0d preemptable frames started", pmac_starts.size(), PMAC_FRAMES));
    // A frame loaded in cycle c has its first word valid in cycle c + 1
    foreach (pmac_starts[i]) begin
      $display("egress: preemptable frame %0d starts in cycle %0d", i, pmac_starts[i]);
      check(pmac_starts[i] + 1 >= reopen_cycle, $sformatf(
            "preemptable frame %0d has its first word in cycle %0d, before class 0 opened again in cycle %0d",
            i,
            pmac_starts[i] + 1,
            reopen_cycle
            ));
    end
    reg_write(0, int'(WTS_TAS_REG_GATE_CTRL), 0);
    run(20);
    lists_on = 0;
    csr_port_preempt_en = '0;
    drain("preemptable gate");
  endtask

  // Frames of classes 5 (express) and 2 (preemptable) wait on port 0 behind
  // their closed gates. The maximum SDU of both classes is then lowered below
  // the first frame of each queue. That frame must be discarded within
  // OVERRUN_BOUND cycles, whatever its gate, and counted once as an overrun
  // of its class, and the frames behind it must start when their gate opens.
  // The open window carries a 1,000-byte frame at 2.5 Gb/s, so the long frames
  // are discarded only for the lowered maximum SDU and not for the window
  localparam int OVERRUN_CLOSED = 20000;
  localparam int OVERRUN_OPEN = 4000;
  localparam int OVERRUN_BOUND = 12;
  localparam int OVERRUN_BEHIND = 2;

  int overrun_events[$];
  int overrun_cycles[$];

  always @(posedge clk) begin
    if (rst_n && tas_overrun_valid) begin
      overrun_events.push_back(int'(tas_overrun_port) * WTS_NUM_TC + int'(tas_overrun_class));
      overrun_cycles.push_back(cycle);
    end
  end

  task automatic overrun_case();
    automatic longint base;
    automatic int lower_cycle;
    automatic int drop_cycle[2] = '{-1, -1};
    automatic int open_cycle = -1;
    automatic int sent[2] = '{0, 0};
    automatic int first_start[2] = '{-1, -1};
    automatic int waited = 0;
    automatic int classes[2] = '{5, 2};
    csr_port_speed[0+:WTS_SPEED_W] = WTS_SPEED_2G5;
    csr_port_preempt_en[0] = 1'b1;
    csr_port_preempt_class[7:0] = 8'h04;
    mac_verify_status[1:0] = WTS_VERIFY_SUCCEEDED;
    ct_percent = 0;
    time_on = 1;
    run(20);
    base = ((lead_ns + 40000) / (OVERRUN_CLOSED + OVERRUN_OPEN) + 1) *
        (OVERRUN_CLOSED + OVERRUN_OPEN);
    write_gate_entry(0, 0, 8'hDB, OVERRUN_CLOSED);
    write_gate_entry(0, 1, 8'hFF, OVERRUN_OPEN);
    reg_write(0, int'(WTS_TAS_REG_ADMIN_LIST_LEN), 2);
    reg_write(0, int'(WTS_TAS_REG_ADMIN_CYCLE_TIME), OVERRUN_CLOSED + OVERRUN_OPEN);
    reg_write(0, int'(WTS_TAS_REG_ADMIN_BASE_NS), int'(base % 1000000000));
    reg_write(0, int'(WTS_TAS_REG_ADMIN_BASE_SEC_LO), int'(base / 1000000000));
    lists_on = 1;
    reg_write(0, int'(WTS_TAS_REG_GATE_CTRL), 3);
    while (time_hist[WTS_PTP_LEAD] < base + OVERRUN_CLOSED + OVERRUN_OPEN + 500) run(1);
    check(!tas_gate_state[5] && !tas_gate_state[2], "classes 5 and 2 closed");

    // Queue one long frame and short ones behind it in both classes
    overrun_events.delete();
    overrun_cycles.delete();
    foreach (classes[i]) begin
      enqueue_now(0, classes[i], 1000);
      for (int k = 0; k < OVERRUN_BEHIND; k++) enqueue_now(0, classes[i], 100);
    end
    run(10);
    check(overrun_events.size() == 0, "no overrun before the maximum SDU is lowered");

    // Lower the maximum SDU of both classes below the first frames
    @(negedge clk);
    foreach (classes[i]) csr_class_max_sdu[queue_of(0, classes[i])*WTS_LEN_W+:WTS_LEN_W] = 500;
    lower_cycle = cycle;
    while ((sent[0] < OVERRUN_BEHIND || sent[1] < OVERRUN_BEHIND) && waited < 40000) begin
      @(posedge clk);
      waited++;
      if (open_cycle < 0 && tas_gate_state[5]) open_cycle = cycle;
      if (qm_deq_valid && qm_deq_stream < 2) begin
        automatic int s = int'(qm_deq_stream);
        if (qm_deq_drop) begin
          check(drop_cycle[s] < 0, $sformatf("stream %0d discards one frame", s));
          check(int'(qm_deq_desc[WTS_DESC_LEN_LSB+:WTS_LEN_W]) == 1000, $sformatf(
                "stream %0d discards the long frame", s));
          drop_cycle[s] = cycle;
        end else begin
          check(int'(qm_deq_desc[WTS_DESC_LEN_LSB+:WTS_LEN_W]) == 100, $sformatf(
                "stream %0d sends a short frame", s));
          check(open_cycle >= 0, $sformatf("stream %0d sends with its gate open", s));
          if (first_start[s] < 0) first_start[s] = cycle;
          sent[s]++;
        end
      end
    end
    foreach (classes[i]) begin
      $display("egress: class %0d discards its long frame %0d cycles after the lower, sends after %0d",
               classes[i], drop_cycle[i] - lower_cycle, first_start[i] - open_cycle);
      check(drop_cycle[i] >= 0 && drop_cycle[i] - lower_cycle <= OVERRUN_BOUND, $sformatf(
            "class %0d long frame discarded %0d cycles after the maximum SDU fell, bound %0d",
            classes[i],
            drop_cycle[i] - lower_cycle,
            OVERRUN_BOUND
            ));
      check(sent[i] == OVERRUN_BEHIND, $sformatf(
            "class %0d sends %0d of %0d frames behind the discarded one", classes[i], sent[i],
            OVERRUN_BEHIND));
    end
    check(open_cycle >= 0 && first_start[0] >= open_cycle && first_start[1] >= open_cycle,
          "frames behind start once the gates open");
    run(10);
    $display("egress: %0d overrun events", overrun_events.size());
    check(overrun_events.size() == 2, $sformatf("%0d overrun events, expected 2",
                                                overrun_events.size()));
    foreach (overrun_events[i]) begin
      check(overrun_events[i] == queue_of(0, 5) || overrun_events[i] == queue_of(0, 2), $sformatf(
            "overrun event of port %0d class %0d", overrun_events[i] / WTS_NUM_TC,
            overrun_events[i] % WTS_NUM_TC));
      check(i == 0 || overrun_events[i] != overrun_events[0], "one event per class");
    end
    reg_write(0, int'(WTS_TAS_REG_GATE_CTRL), 0);
    run(20);
    lists_on = 0;
    csr_class_max_sdu = '0;
    csr_port_preempt_en = '0;
    drain("overrun");
  endtask

  // Discards and sends of each length on the express stream of port 0
  bit mon_on;
  int mon_dropped[int];
  int mon_sent[int];

  always @(posedge clk) begin
    if (mon_on && qm_deq_valid && qm_deq_stream == 0) begin
      automatic int len = int'(qm_deq_desc[WTS_DESC_LEN_LSB+:WTS_LEN_W]);
      if (qm_deq_drop) mon_dropped[len] = mon_dropped.exists(len) ? mon_dropped[len] + 1 : 1;
      else mon_sent[len] = mon_sent.exists(len) ? mon_sent[len] + 1 : 1;
    end
  end

  // A prefetched express head of class 5 on port 0 is released when its gate
  // opens, and its maximum SDU falls below its length at every cycle offset
  // from 8 before to 8 after its request. The head is either discarded and
  // counted or sent and started, never both, and the frame behind it is sent.
  localparam int OFFSET_CLOSED = 4000;
  localparam int OFFSET_OPEN = 3000;
  localparam int OFFSET_SPAN = 8;

  task automatic discard_offsets();
    automatic longint base;
    automatic longint cycle_time = OFFSET_CLOSED + OFFSET_OPEN;
    automatic int request_offset = -1;
    csr_port_speed[0+:WTS_SPEED_W] = WTS_SPEED_2G5;
    ct_percent = 0;
    time_on = 1;
    run(20);
    base = ((lead_ns + 40000) / cycle_time + 1) * cycle_time;
    install_list(0, '{8'hDF, 8'hFF}, '{OFFSET_CLOSED, OFFSET_OPEN}, cycle_time, base);
    while (time_hist[WTS_PTP_LEAD] < base + cycle_time) run(1);

    for (int k = -OFFSET_SPAN - 1; k <= OFFSET_SPAN; k++) begin
      automatic longint phase;
      automatic longint open_ns;
      automatic int lead_cycle = -1;
      automatic int request_cycle = -1;
      automatic int lower_cycle = -1;
      automatic int released = 0;
      automatic int starts_before = express_starts;
      automatic int waited = 0;
      overrun_events.delete();
      mon_dropped.delete();
      mon_sent.delete();
      mon_on = 1;

      // Queue behind the closed gate, early in the cycle
      do begin
        run(1);
        phase = (time_hist[WTS_PTP_LEAD] - base) % cycle_time;
      end while (phase < 500 || phase > 1000);
      open_ns = time_hist[WTS_PTP_LEAD] - phase + OFFSET_CLOSED;
      enqueue_now(0, 5, 500);
      enqueue_now(0, 5, 100);

      // Lower the maximum SDU at the offset from the request that the first
      // pass measured, counted from the cycle in which the lead time reaches
      // the opening, then follow both frames
      while ((outstanding != 0 || start_due[0] != 0) && waited < 4 * int'(cycle_time)) begin
        @(negedge clk);
        waited++;
        if (lead_cycle < 0 && lead_ns >= open_ns) lead_cycle = cycle;
        if (k >= -OFFSET_SPAN && lead_cycle >= 0 && lower_cycle < 0 &&
            cycle == lead_cycle + request_offset + k) begin
          csr_class_max_sdu[queue_of(0, 5)*WTS_LEN_W+:WTS_LEN_W] = 200;
          lower_cycle = cycle;
        end
        if (tas_deq_req[0] && request_cycle < 0) request_cycle = cycle;
        if (tas_pf_release[0]) released++;
      end
      mon_on = 0;
      if (k == -OFFSET_SPAN - 1) begin
        request_offset = request_cycle - lead_cycle;
        $display("egress: first request %0d cycles after the lead time reaches the opening",
                 request_offset);
        check(released == 1, "the prefetched head is released with its request");
      end else begin
        $display("egress: offset %0d: maximum SDU lowered in cycle %0d of the request, %s", k,
                 lower_cycle - (lead_cycle + request_offset),
                 mon_dropped.exists(500) ? "discarded" : "sent");
      end
      check(outstanding == 0 && start_due[0] == 0, $sformatf(
            "offset %0d: %0d descriptors and %0d starts left", k, outstanding, start_due[0]));
      check(mon_dropped.exists(500) != mon_sent.exists(500), $sformatf(
            "offset %0d: the long head is either discarded or sent", k));
      check(mon_sent.exists(100), $sformatf("offset %0d: the frame behind is sent", k));
      run(10);
      check(overrun_events.size() == (mon_dropped.exists(500) ? 1 : 0), $sformatf(
            "offset %0d: %0d overrun events", k, overrun_events.size()));
      check(express_starts - starts_before == mon_sent.size(), $sformatf(
            "offset %0d: %0d express starts for %0d frames sent", k,
            express_starts - starts_before, mon_sent.size()));
      if (k >= -OFFSET_SPAN && k <= -2)
        check(mon_dropped.exists(500), $sformatf("offset %0d: lowered early, discarded", k));
      if (k >= 0) check(mon_sent.exists(500), $sformatf("offset %0d: lowered with the request, sent", k));
      csr_class_max_sdu = '0;
    end

    reg_write(0, int'(WTS_TAS_REG_GATE_CTRL), 0);
    run(20);
    lists_on = 0;
    drain("discard offsets");
  endtask

  // Window limit of a class after the specification: the longest open span
  // of one cycle, with the span at the cycle end joined to the one at its start
  function automatic int window_sdu(bit [7:0] gates[$], int intervals[$], longint cycle_time,
                                    int tc, int mbps);
    automatic longint starts[$];
    automatic longint t = 0;
    automatic longint best = 0;
    automatic longint open_run = 0;
    automatic longint first = 0;
    automatic bit lead = 1;
    automatic bit any_open = 0;
    automatic bit all_open = 1;
    automatic longint bytes;
    automatic longint sdu;
    foreach (gates[i]) begin
      if (t >= cycle_time) break;
      starts.push_back(t);
      t += (intervals[i] < 64) ? 64 : intervals[i];
    end
    foreach (starts[i]) begin
      automatic longint span = (i + 1 < starts.size()) ? starts[i+1] - starts[i] :
          cycle_time - starts[i];
      if (gates[i][tc]) begin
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
    bytes = (best > 103) ? ((best - 103) * mbps) / 8000 : 0;
    if (bytes > 4095) bytes = 4095;
    sdu = bytes - 34;
    if (sdu < 1) sdu = 1;
    if (sdu > 2047) sdu = 2047;
    return int'(sdu);
  endfunction

  task automatic install_list(int port, bit [7:0] gates[$], int intervals[$], longint cycle_time,
                              longint base);
    foreach (gates[i]) write_gate_entry(port, i, gates[i], intervals[i]);
    reg_write(port, int'(WTS_TAS_REG_ADMIN_LIST_LEN), gates.size());
    reg_write(port, int'(WTS_TAS_REG_ADMIN_CYCLE_TIME), int'(cycle_time));
    reg_write(port, int'(WTS_TAS_REG_ADMIN_BASE_NS), int'(base % 1000000000));
    reg_write(port, int'(WTS_TAS_REG_ADMIN_BASE_SEC_LO), int'(base / 1000000000));
    lists_on = 1;
    reg_write(port, int'(WTS_TAS_REG_GATE_CTRL), 3);
  endtask

  task automatic expect_max_sdu(int port, int tc, int value, string what);
    automatic int rdata;
    automatic bit err;
    reg_access(0, port, int'(WTS_TAS_REG_OPER_MAX_SDU) + 4 * tc, 0, rdata, err);
    check(!err && rdata == value, $sformatf("%s: port %0d OPER_MAX_SDU[%0d] %0d, expected %0d",
                                            what, port, tc, rdata, value));
  endtask

  // Wait until every descriptor of port 0 has left and started
  task automatic follow_port0(int limit);
    automatic int waited = 0;
    while ((outstanding != 0 || start_due[0] != 0) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    check(outstanding == 0 && start_due[0] == 0, $sformatf(
          "port 0: %0d descriptors and %0d express starts left after %0d cycles", outstanding,
          start_due[0], waited));
  endtask

  function automatic int events_of(int port, int tc);
    automatic int n = 0;
    foreach (overrun_events[i]) if (overrun_events[i] == queue_of(port, tc)) n++;
    return n;
  endfunction

  // Class 6 of port 0 at 10 Gb/s is open in windows shorter than some of its
  // heads. A head above the window limit is discarded at the head and counted,
  // the heads at the limit and below and the other classes are sent, a window
  // that runs across the cycle end counts whole, and a late frame that fits no
  // window of a list installed after its decision is dropped by the start control.
  localparam longint WINDOW_CYCLE = 10000;
  localparam int WINDOW_MBPS = 10000;

  task automatic window_case(int kind);
    automatic bit [7:0] narrow_gates[$] = '{8'hBF, 8'hFF, 8'hBF};
    automatic int narrow_intervals[$] = '{9400, 300, 300};
    automatic bit [7:0] wrap_gates[$] = '{8'hFF, 8'hBF, 8'hFF};
    automatic int wrap_intervals[$] = '{400, 9200, 400};
    automatic bit [7:0] open_gates[$] = '{8'hFF, 8'h7F};
    automatic int open_intervals[$] = '{5000, 5000};
    automatic int narrow_sdu = window_sdu(narrow_gates, narrow_intervals, WINDOW_CYCLE, 6,
                                          WINDOW_MBPS);
    automatic int wrap_sdu = window_sdu(wrap_gates, wrap_intervals, WINDOW_CYCLE, 6, WINDOW_MBPS);
    automatic longint base;
    automatic int rdata;
    automatic bit err;
    automatic int late_before;
    automatic int drops_before;
    automatic int starts_before;
    automatic int waited = 0;
    csr_port_speed[0+:WTS_SPEED_W] = WTS_SPEED_10G;
    ct_percent = 0;
    time_on = 1;
    run(20);
    overrun_events.delete();
    overrun_cycles.delete();
    $display("egress: window limits of class 6, narrow list %0d bytes, wrapping list %0d bytes",
             narrow_sdu, wrap_sdu);
    expect_max_sdu(0, 6, 0, "no list");
    base = ((lead_ns + 40000) / WINDOW_CYCLE + 1) * WINDOW_CYCLE;

    if (kind == 0) begin
      // Heads above, at and below the window limit, and another class
      install_list(0, narrow_gates, narrow_intervals, WINDOW_CYCLE, base);
      while (time_hist[WTS_PTP_LEAD] < base + 100) run(1);
      run(4);
      window_limit[queue_of(0, 6)] = narrow_sdu;
      expect_max_sdu(0, 6, narrow_sdu, "narrow list");
      expect_max_sdu(0, 5, 0, "class open in every entry");
      csr_class_max_sdu[queue_of(0, 5)*WTS_LEN_W+:WTS_LEN_W] = 700;
      csr_class_max_sdu[queue_of(0, 6)*WTS_LEN_W+:WTS_LEN_W] = 150;
      expect_max_sdu(0, 5, 700, "class maximum SDU alone");
      expect_max_sdu(0, 6, 150, "class maximum SDU below the window limit");
      csr_class_max_sdu = '0;
      expect_max_sdu(0, 6, narrow_sdu, "window limit again");
      mon_dropped.delete();
      mon_sent.delete();
      mon_on = 1;
      for (int i = 0; i < 3; i++) enqueue_now(0, 5, 500);
      run(200);
      enqueue_now(0, 6, 1000);
      enqueue_now(0, 6, narrow_sdu + 1);
      enqueue_now(0, 6, narrow_sdu);
      enqueue_now(0, 6, 100);
      follow_port0(6 * int'(WINDOW_CYCLE));
      mon_on = 0;
      check(mon_dropped.size() == 2 && mon_dropped.exists(1000) && mon_dropped.exists(narrow_sdu + 1),
            $sformatf("%0d lengths discarded, expected 1000 and %0d", mon_dropped.size(),
                      narrow_sdu + 1));
      check(mon_sent.exists(narrow_sdu) && mon_sent.exists(100) && mon_sent.exists(500) && mon_sent[500] == 3,
            $sformatf("heads at and below the limit and class 5 sent (%0d lengths)", mon_sent.size()));
      run(10);
      check(events_of(0, 6) == 2 && overrun_events.size() == 2, $sformatf(
            "%0d overrun events of class 6 and %0d in all, expected 2", events_of(0, 6),
            overrun_events.size()));
    end else if (kind == 1) begin
      // A window across the cycle end carries what neither half does
      install_list(0, wrap_gates, wrap_intervals, WINDOW_CYCLE, base);
      while (time_hist[WTS_PTP_LEAD] < base + 100) run(1);
      run(4);
      window_limit[queue_of(0, 6)] = wrap_sdu;
      expect_max_sdu(0, 6, wrap_sdu, "wrapping list");
      check(wrap_sdu > window_sdu('{8'hFF, 8'hBF}, '{400, 9600}, WINDOW_CYCLE, 6, WINDOW_MBPS),
            "the joined window is longer than either half");
      mon_dropped.delete();
      mon_sent.delete();
      mon_on = 1;
      enqueue_now(0, 6, wrap_sdu + 1);
      enqueue_now(0, 6, wrap_sdu);
      enqueue_now(0, 6, 600);
      follow_port0(6 * int'(WINDOW_CYCLE));
      mon_on = 0;
      check(mon_dropped.size() == 1 && mon_dropped.exists(wrap_sdu + 1), $sformatf(
            "%0d lengths discarded, expected %0d only", mon_dropped.size(), wrap_sdu + 1));
      check(mon_sent.exists(wrap_sdu) && mon_sent.exists(600), "heads that fit the joined window sent");
      run(10);
      check(events_of(0, 6) == 1 && overrun_events.size() == 1, $sformatf(
            "%0d overrun events of class 6 and %0d in all, expected 1", events_of(0, 6),
            overrun_events.size()));
    end else begin
      // Frames decided while class 6 never closes wait on a blocked MAC, then
      // a list with a short class 6 window starts
      install_list(0, open_gates, open_intervals, WINDOW_CYCLE, base);
      while (time_hist[WTS_PTP_LEAD] < base + 100) run(1);
      run(4);
      expect_max_sdu(0, 6, 0, "class 6 never closes");
      reg_access(0, 0, int'(WTS_TAS_REG_LATE_FRAMES), 0, rdata, err);
      late_before = rdata;
      drops_before = express_drops;
      starts_before = express_starts;
      express_block[0] = 1;
      enqueue_now(0, 6, 60);
      enqueue_now(0, 6, 1000);
      enqueue_now(0, 6, 60);
      while (outstanding != 0 && waited < 4000) begin
        run(1);
        waited++;
      end
      check(outstanding == 0 && start_due[0] == 3, $sformatf(
            "three class 6 frames granted on the blocked MAC (%0d)", start_due[0]));
      run(2000);
      base = ((lead_ns + 8000) / WINDOW_CYCLE + 1) * WINDOW_CYCLE;
      install_list(0, narrow_gates, narrow_intervals, WINDOW_CYCLE, base);
      while (time_hist[WTS_PTP_LEAD] < base + 1000) run(1);
      expect_max_sdu(0, 6, narrow_sdu, "list installed after the decision");
      express_block[0] = 0;
      waited = 0;
      while ((start_due[0] != 0) && waited < 8 * int'(WINDOW_CYCLE)) begin
        run(1);
        waited++;
      end
      run(10);
      check(start_due[0] == 0, $sformatf("%0d class 6 frames still wait", start_due[0]));
      check(express_drops - drops_before == 1, $sformatf(
            "%0d late frames dropped by the start control, expected 1",
            express_drops - drops_before));
      check(express_starts - starts_before == 2, $sformatf(
            "%0d short frames started, expected 2", express_starts - starts_before));
      check(events_of(0, 6) == 1 && overrun_events.size() == 1, $sformatf(
            "%0d overrun events of class 6 and %0d in all, expected 1", events_of(0, 6),
            overrun_events.size()));
      reg_access(0, 0, int'(WTS_TAS_REG_LATE_FRAMES), 0, rdata, err);
      // The first frame may start in time on a latest start renewed just
      // before the switchover, the two behind it are late whatever the timing
      check(rdata - late_before >= 2 && rdata - late_before <= 3, $sformatf(
            "%0d late frames counted, expected 2 or 3", rdata - late_before));
    end

    reg_write(0, int'(WTS_TAS_REG_GATE_CTRL), 0);
    run(20);
    lists_on = 0;
    window_limit[queue_of(0, 6)] = 0;
    expect_max_sdu(0, 6, 0, "list switched off");
    drain("window limit");
  endtask

  // Port 0 sends preemptable frames of class 0 while class 7 waits for its
  // gate, and its class map changes shortly before class 7 opens, once through
  // PORT_PREEMPT (class 3 moves to the express stream) and once through the
  // verify status (preemption stops, every class is express). The express
  // frame must still start within EXPRESS_BOUND cycles of the opening.
  localparam int MAP_CHANGE_BEFORE = 300;

  task automatic map_change_case(int kind, output int latency);
    automatic longint base;
    automatic int open_cycle = -1;
    automatic int grant_cycle = -1;
    automatic int release_cycle = -1;
    automatic int pf_cycle = -1;
    automatic int waited = 0;
    automatic int start;
    automatic string how = (kind == 0) ? "PORT_PREEMPT" : "the verify status";
    csr_port_preempt_en[0] = 1'b1;
    csr_port_preempt_class[7:0] = 8'h7F;
    mac_verify_status[1:0] = WTS_VERIFY_SUCCEEDED;
    csr_port_speed[0+:WTS_SPEED_W] = WTS_SPEED_2G5;
    ct_percent = 0;
    time_on = 1;
    run(20);
    base = ((lead_ns + 40000) / (2 * GATE_INTERVAL) + 1) * (2 * GATE_INTERVAL);
    write_gate_entry(0, 0, 8'h7F, GATE_INTERVAL);
    write_gate_entry(0, 1, 8'hFF, GATE_INTERVAL);
    reg_write(0, int'(WTS_TAS_REG_ADMIN_LIST_LEN), 2);
    reg_write(0, int'(WTS_TAS_REG_ADMIN_CYCLE_TIME), 2 * GATE_INTERVAL);
    reg_write(0, int'(WTS_TAS_REG_ADMIN_BASE_NS), int'(base % 1000000000));
    reg_write(0, int'(WTS_TAS_REG_ADMIN_BASE_SEC_LO), int'(base / 1000000000));
    lists_on = 1;
    reg_write(0, int'(WTS_TAS_REG_GATE_CTRL), 3);

    // A preemptable frame is on the MAC across the opening
    tx_fixed = 1500;
    while (time_hist[WTS_PTP_LEAD] < base + 200) run(1);
    enqueue_now(0, 0, 1500);
    enqueue_now(0, 0, 1500);
    while (time_hist[WTS_PTP_LEAD] < base + GATE_INTERVAL / 2) run(1);
    pf_seen_cycle[queue_of(0, 7)] = -1;
    enqueue_now(0, 7, 200);
    while (time_hist[WTS_PTP_LEAD] < base + GATE_INTERVAL - MAP_CHANGE_BEFORE) run(1);
    @(negedge clk);
    if (kind == 0) csr_port_preempt_class[3] = 1'b0;
    else mac_verify_status[1:0] = WTS_VERIFY_ACTIVE;

    while (grant_cycle < 0 && waited < 20000) begin
      @(negedge clk);
      waited++;
      if (open_cycle < 0 && time_hist[WTS_PTP_LEAD] >= base && tas_gate_state[7]) begin
        open_cycle = cycle;
        pf_cycle   = pf_seen_cycle[queue_of(0, 7)];
      end
      if (release_cycle < 0 && open_cycle >= 0 && tas_pf_release[0]) release_cycle = cycle;
      if (open_cycle >= 0 && qm_deq_grant[0]) grant_cycle = cycle;
    end
    if (release_cycle >= 0) start = release_cycle + RELEASE_PATH;
    else start = grant_cycle + EXPRESS_PATH;
    latency = start - open_cycle;
    $display("egress: map change by %s, prefetch %0d, open %0d, release %0d, grant %0d, express start %0d cycles after",
             how, pf_cycle, open_cycle,
             release_cycle, grant_cycle, latency);
    check(grant_cycle >= 0, "express frame granted");
    check(latency <= EXPRESS_BOUND, $sformatf(
          "express start %0d cycles after its gate opened under a class map change, bound %0d",
          latency,
          EXPRESS_BOUND
          ));
    reg_write(0, int'(WTS_TAS_REG_GATE_CTRL), 0);
    run(20);
    lists_on = 0;
    tx_fixed = 0;
    drain("class map change");
    csr_port_preempt_en = '0;
    mac_verify_status = '0;
    csr_port_preempt_class = '0;
    run(20);
  endtask

  // Release one preemptable frame at every cycle offset from 6 before to 2
  // after a close of its gate. Its first word is valid in the cycle after
  // its load and must not fall on the closed gate.
  localparam int CLOSE_FIRST = -6;
  localparam int CLOSE_LAST = 2;

  task automatic pmac_close();
    automatic longint base;
    automatic int shift = -1;
    csr_port_speed[0+:WTS_SPEED_W] = WTS_SPEED_2G5;
    csr_port_preempt_en[0] = 1'b1;
    csr_port_preempt_class[7:0] = 8'h01;
    mac_verify_status[1:0] = WTS_VERIFY_SUCCEEDED;
    ct_percent = 0;
    time_on = 1;
    run(20);
    base = ((lead_ns + 40000) / (2 * PMAC_OPEN) + 1) * (2 * PMAC_OPEN);
    write_gate_entry(0, 0, 8'hFF, PMAC_OPEN);
    write_gate_entry(0, 1, 8'hFE, PMAC_OPEN);
    reg_write(0, int'(WTS_TAS_REG_ADMIN_LIST_LEN), 2);
    reg_write(0, int'(WTS_TAS_REG_ADMIN_CYCLE_TIME), 2 * PMAC_OPEN);
    reg_write(0, int'(WTS_TAS_REG_ADMIN_BASE_NS), int'(base % 1000000000));
    reg_write(0, int'(WTS_TAS_REG_ADMIN_BASE_SEC_LO), int'(base / 1000000000));
    lists_on = 1;
    reg_write(0, int'(WTS_TAS_REG_GATE_CTRL), 3);
    while (time_hist[WTS_PTP_LEAD] < base + 2 * PMAC_OPEN + 300) run(1);
    gate0_record = 1;

    // Calibrate once: lead time crossing to gate_state, then one round per offset
    for (int offset = CLOSE_FIRST - 1; offset <= CLOSE_LAST; offset++) begin
      automatic longint cycle_start = (time_hist[WTS_PTP_LEAD] - base) / (2 * PMAC_OPEN);
      automatic longint close_ns = base + (cycle_start + 1) * (2 * PMAC_OPEN) + PMAC_OPEN;
      automatic int lead_cycle;
      automatic int close_cycle;
      automatic int start_cycle;
      automatic int waited = 0;
      while (time_hist[0] < close_ns - 1500) run(1);
      pmac_hold_until = 32'h7FFF_FFFF;
      pmac_starts.delete();
      enqueue_now(0, 0, 200);
      while (start_due[1] == 0 && waited < 200) begin
        run(1);
        waited++;
      end
      check(start_due[1] != 0, "preemptable frame granted before the close");
      while (time_hist[0] < close_ns) run(1);
      lead_cycle = cycle;
      if (offset >= CLOSE_FIRST) begin
        check(shift + CLOSE_FIRST > 0, $sformatf("close follows the lead time by %0d cycles", shift));
        pmac_hold_until = lead_cycle + shift + offset;
      end
      waited = 0;
      while (tas_gate_state[0] && waited < 100) begin
        run(1);
        waited++;
      end
      close_cycle = cycle;
      if (offset < CLOSE_FIRST) begin
        shift = close_cycle - lead_cycle;
        pmac_hold_until = 0;
      end
      waited = 0;
      while (pmac_starts.size() == 0 && waited < 5000) begin
        run(1);
        waited++;
      end
      check(pmac_starts.size() == 1, "preemptable frame started");
      if (offset < CLOSE_FIRST || pmac_starts.size() == 0) continue;
      start_cycle = pmac_starts[0];
      run(2);
      check(close_cycle == lead_cycle + shift, $sformatf(
            "close in cycle %0d, %0d after the lead time crossing, calibrated %0d", close_cycle,
            close_cycle - lead_cycle, shift));
      $display("egress: released %0d cycles from the close, loaded %0d cycles from it",
               offset, start_cycle - close_cycle);
      check(gate0_hist.exists(start_cycle + 1) && gate0_hist[start_cycle + 1], $sformatf(
            "first word of a frame released %0d cycles from the close valid on an open gate",
            offset));
    end
    gate0_record = 0;
    reg_write(0, int'(WTS_TAS_REG_GATE_CTRL), 0);
    run(20);
    lists_on = 0;
    csr_port_preempt_en = '0;
    drain("preemptable close");
  endtask

  task automatic apply_reset(bit mid_traffic);
    automatic int saved = enq_percent;
    enq_percent  = 0;
    directed_enq = 1;
    @(negedge clk);
    rst_n = 1'b0;
    bm_enq_valid = 1'b0;
    run(3);
    reset_model();
    @(negedge clk);
    rst_n = 1'b1;
    if (mid_traffic) begin
      // Enqueue in the first cycle after reset
      bm_enq_valid = 1'b1;
      bm_enq_desc  = make_desc(1, 3);
      outstanding++;
    end
    @(negedge clk);
    bm_enq_valid = 1'b0;
    check(qm_init_done, "queue init done right after reset");
    while (!tas_init_done) @(negedge clk);
    directed_enq = 0;
    enq_percent  = saved;
  endtask

  initial begin
    // Start values
    clk = 1'b0;
    rst_n = 1'b0;
    cycle = 0;
    passed = 0;
    failed = 0;
    seed = 1;
    bm_enq_valid = 1'b0;
    bm_enq_desc = '0;
    bm_rd_ctx_free = '1;
    tx_stream_busy = '0;
    csr_port_rst = '0;
    csr_port_tx_en = '1;
    csr_port_preempt_en = '0;
    csr_port_preempt_class = '0;
    mac_verify_status = '0;
    pre_gate_hold = '0;
    csr_class_max_sdu = '0;
    csr_class_idle_slope = '0;
    csr_port_speed = '0;
    csr_reg_valid = 1'b0;
    csr_reg_write = 1'b0;
    csr_reg_addr = '0;
    csr_reg_wdata = '0;
    csr_tbl_valid = 1'b0;
    csr_tbl_id = '0;
    csr_tbl_op = '0;
    csr_tbl_index = '0;
    csr_tbl_wdata = '0;
    ptp_time = '0;
    ptp_lead_time = '0;
    time_on = 0;
    lists_on = 0;
    lead_ns = 1000000;
    lead_frac = 0;
    for (int i = 0; i <= WTS_PTP_LEAD; i++) time_hist[i] = lead_ns;
    outstanding = 0;
    next_id = 0;
    visible_prev = '0;
    pmac_model = '0;
    pmac_prev = '0;
    req_prev = '0;
    ctx_free_prev = '1;
    rst_prev = '0;
    active_model = '0;
    hold_model = '0;
    shaper_check = 0;
    tx_hold_max = 12;
    walk_extra_max = 0;
    tx_fixed = 0;
    credit_compares = 0;
    ctx_delay_max = 0;
    enq_percent = 0;
    directed_enq = 0;
    same_queue_percent = 30;
    ct_percent = 10;
    port_mask = '1;
    class_mask = 8'hFF;
    len_min = 64;
    len_max = 1518;
    count_grants = 0;
    count_drops = 0;
    count_flush = 0;
    count_same = 0;
    count_same_one = 0;
    count_same_many = 0;
    count_pmac = 0;
    count_requests = 0;
    count_refill = 0;
    count_reset_grants = 0;
    count_pf = 0;
    gap_mode = 0;
    gap_sending = 0;
    gap_read_cycles = GAP_READ_CYCLES;
    pmac_suspend = 0;
    void'($value$plusargs("seed=%d", seed));
    process::self().srandom(seed);
    reset_model();
    $display("egress: seed %0d, %0d ports, %0d descriptors", seed, NUM_PORTS, NUM_CELLS);
    run(3);
    rst_n = 1'b1;
    run(2);
    while (!tas_init_done) run(1);

    if ($test$plusargs("express_test")) begin
      $display("egress: class 7 opens on every port during preemptable frames");
      express_all_ports();
    end else if ($test$plusargs("pmac_gate_test")) begin
      $display("egress: preemptable frames granted before their gate closes");
      pmac_gate();
    end else if ($test$plusargs("pmac_close_test")) begin
      $display("egress: preemptable frames released around a close of their gate");
      pmac_close();
    end else if ($test$plusargs("map_change_test")) begin
      automatic int latency[2];
      $display("egress: class map changes while a preemptable frame is on the MAC");
      map_change_case(0, latency[0]);
      map_change_case(1, latency[1]);
      $display("egress: express start %0d and %0d cycles after the opening", latency[0],
               latency[1]);
    end else if ($test$plusargs("overrun_test")) begin
      $display("egress: frames above a lowered maximum SDU behind closed gates");
      overrun_case();
    end else if ($test$plusargs("discard_offset_test")) begin
      $display("egress: maximum SDU lowered around the release of a prefetched head");
      discard_offsets();
    end else if ($test$plusargs("window_short_test")) begin
      $display("egress: heads longer than every window of their class");
      window_case(0);
    end else if ($test$plusargs("window_wrap_test")) begin
      $display("egress: a window that runs across the cycle end");
      window_case(1);
    end else if ($test$plusargs("window_late_test")) begin
      $display("egress: a late frame that fits no window of a new list");
      window_case(2);
    end else if ($test$plusargs("burst_test")) begin
      $display("egress: express frames under a MAC that takes its burst ahead of the line");
      mac_burst();
    end else if ($test$plusargs("late_test")) begin
      $display("egress: express frame ready after its latest start time");
      late_start();
    end else if ($test$plusargs("gap_test")) begin
      automatic real gap_free;
      automatic real gap_list;
      automatic int  max_free;
      automatic int  max_list;
      $display("egress: back-to-back express frames at 10 Gb/s without a list");
      express_gap(0, gap_free, max_free);
      $display("egress: mean gap %0.2f cycles, largest %0d", gap_free, max_free);
      $display("egress: back-to-back express frames at 10 Gb/s under a running list");
      express_gap(1, gap_list, max_list);
      $display("egress: mean gap %0.2f cycles, largest %0d", gap_list, max_list);
      check(gap_free == real'(GAP_CYCLES) && max_free == GAP_CYCLES, $sformatf(
            "frames without a list follow the MAC, mean gap %0.2f, largest %0d, MAC %0d",
            gap_free,
            max_free,
            GAP_CYCLES
            ));
      check(gap_list == gap_free && max_list == max_free, $sformatf(
            "gap under a list %0.2f (largest %0d), without %0.2f (largest %0d)",
            gap_list,
            max_list,
            gap_free,
            max_free
            ));
    end else begin
      $display("egress: registers");
      register_checks();

      $display("egress: same-queue enqueue and dequeue in one cycle");
      same_cycle_case(0, 5, 1, "one queued");
      same_cycle_case(0, 5, 3, "three queued");
      same_cycle_case(1, 2, 1, "one queued, second port");

      $display("egress: random traffic, strict priority, no preemption");
      enq_percent = 60;
      run(4000);
      drain("strict priority");

      ctx_delay_max = 3;
      $display("egress: queueMaxSDU drops");
      begin
        automatic int drops_before = count_drops;
        enq_percent = 0;
        csr_class_max_sdu[queue_of(1, 3)*WTS_LEN_W+:WTS_LEN_W] = WTS_LEN_W'(300);
        enqueue_now(1, 3, 299);
        enqueue_now(1, 3, 300);
        enqueue_now(1, 3, 301);
        enqueue_now(1, 3, 1518);
        drain("queueMaxSDU boundary");
        check(count_drops == drops_before + 2, $sformatf(
              "%0d of 4 boundary frames dropped, expected 2", count_drops - drops_before));
        enq_percent = 60;
      end
      for (int q = 0; q < NUM_QUEUES; q++) begin
        csr_class_max_sdu[q*WTS_LEN_W+:WTS_LEN_W] = ($urandom_range(1) == 1) ?
            WTS_LEN_W'($urandom_range(1400, 100)) : '0;
      end
      run(3000);
      drain("queueMaxSDU");
      csr_class_max_sdu = '0;

      $display("egress: preemption on, classes split over two streams");
      for (int p = 0; p < NUM_PORTS; p++) begin
        csr_port_preempt_en[p] = 1'b1;
        csr_port_preempt_class[p*WTS_NUM_TC+:WTS_NUM_TC] = 8'($urandom_range(255));
        mac_verify_status[p*2+:2] = (p % 2 == 0) ? WTS_VERIFY_SUCCEEDED : WTS_VERIFY_DISABLED;
      end
      run(3000);

      $display("egress: mode changes under traffic");
      for (int i = 0; i < 40; i++) begin
        automatic int p = $urandom_range(NUM_PORTS - 1);
        automatic int change = $urandom_range(4);
        case (change)
          0: csr_port_preempt_en[p] = !csr_port_preempt_en[p];
          1: mac_verify_status[p*2+:2] = 2'($urandom_range(3));
          2: csr_port_preempt_class[p*WTS_NUM_TC+:WTS_NUM_TC] = 8'($urandom_range(255));
          3: pre_gate_hold = NUM_PORTS'($urandom());
          default: csr_port_tx_en[p] = !csr_port_tx_en[p];
        endcase
        run($urandom_range(200, 20));
      end
      csr_port_tx_en = '1;
      drain("mode changes");
      check(count_pmac != 0, "preemptable stream used");

      $display("egress: port flush");
      run(500);
      for (int i = 0; i < 4; i++) begin
        automatic int p = $urandom_range(NUM_PORTS - 1);
        automatic int waited = 0;

        // Enter reset in the cycle of a grant, which turns it into a drop
        @(negedge clk);
        while (!(|qm_deq_grant[2*p+:2]) && waited < 2000) begin
          @(negedge clk);
          waited++;
        end
        if (|qm_deq_grant[2*p+:2]) count_reset_grants++;
        csr_port_rst[p] = 1'b1;
        port_mask[p] = 1'b0;
        run($urandom_range(300, 100));
        @(negedge clk);
        csr_port_rst[p] = 1'b0;
        port_mask[p] = 1'b1;
        run(200);
      end
      drain("port flush");
      check(count_flush != 0, "flush dequeues seen");
      check(count_reset_grants != 0, "reset met a grant");

      $display("egress: port flush waits for free read contexts");
      flush_held_case(1);
      flush_held_case(NUM_PORTS - 1);
      drain("held flush");
      csr_port_preempt_en = '0;

      $display("egress: credit-based shapers on a 1 Gb/s port");
      shaper_check = 1;
      len_min = 60;
      len_max = 300;
      ct_percent = 10;
      port_mask = 1;
      class_mask = 8'h70;
      csr_class_max_sdu[queue_of(0, 5)*WTS_LEN_W+:WTS_LEN_W] = WTS_LEN_W'(300);
      tx_fixed = 688;
      csr_port_preempt_en[0] = 1'b1;
      mac_verify_status[1:0] = WTS_VERIFY_SUCCEEDED;
      csr_port_preempt_class[7:0] = 8'h20;
      for (int tc = 4; tc < 7; tc++) begin
        csr_class_idle_slope[queue_of(0, tc)*32+:32] = 32'(shaper_slope[tc-4]);
      end
      for (int q = 0; q < NUM_QUEUES; q++) shaped_bytes[q] = 0;
      run(SHAPER_CYCLES);
      for (int tc = 4; tc < 7; tc++) begin
        automatic longint target = longint'(SHAPER_CYCLES) * shaper_slope[tc-4] / 1048576;
        automatic longint sent = shaped_bytes[queue_of(0, tc)];
        $display("egress: class %0d sent %0d bytes, idle slope allows %0d", tc, sent, target);
        // The last charge may be a cut-through copy at its class maximum
        check(sent <= target + 1542 + 324 && sent >= target - 2 * 1542, $sformatf(
              "class %0d shaped to its idle slope", tc));
      end
      check(credit_compares != 0, "credits compared");

      // Drain unshaped, then send single frames so credits return to zero
      enq_percent = 0;
      csr_class_idle_slope = '0;
      drain("shaper backlog");
      for (int tc = 4; tc < 7; tc++) begin
        csr_class_idle_slope[queue_of(0, tc)*32+:32] = 32'(shaper_slope[tc-4]);
      end
      for (int i = 0; i < 15; i++) begin
        enqueue_now(0, $urandom_range(6, 4), $urandom_range(300, 60));
        run(4000);
      end
      drain("shaper, light load");
      csr_class_idle_slope = '0;
      csr_port_preempt_en = '0;
      csr_class_max_sdu = '0;
      drain("shaper");
      shaper_check = 0;
      tx_fixed = 0;
      port_mask = '1;
      class_mask = 8'hFF;
      len_min = 64;
      len_max = 1518;
      ct_percent = 10;

      $display("egress: reset in mid-traffic");
      enq_percent = 60;
      run(700);
      apply_reset(1);
      run(1000);
      drain("after reset");

      $display(
          "egress: %0d requests checked, %0d enqueues into a queue emptied one or two cycles before",
          count_requests, count_refill);
      check(count_refill != 0, "enqueue right after a queue emptied");
      $display(
          "egress: %0d grants, %0d drops, %0d flush, %0d same-cycle (%0d one, %0d many), %0d preemptable",
          count_grants, count_drops, count_flush, count_same, count_same_one, count_same_many,
          count_pmac);
    end
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule

// Transmission selection of one port

module wts_tas_sel (
    clk,
    rst_n,
    head_valid,
    head_len,
    head_ct,
    gate_open,
    class_pmac,
    class_max_sdu,
    window_limit,
    shaper_ok,
    guard_on,
    guard_room_ok,
    guard_limit,
    next_gates,
    pf_allowed,
    reserve,
    start_waiting,
    start_full,
    deq_grant,
    ctx_free,
    stream_busy,
    port_rst,
    tx_en,
    deq_req,
    deq_tc,
    deq_drop,
    charge_valid,
    charge_tc,
    charge_len,
    charge_ct,
    backlog,
    pf_valid,
    pf_tc,
    pf_release,
    push_valid,
    push_tc,
    push_len,
    push_bounded,
    push_slack,
    overrun_valid,
    overrun_tc,
    oper_max_sdu
);

  `include "wts_defs.vh"
  `include "wts_tas.vh"

  localparam integer NUM_SEL = 2;

  input wire clk;
  input wire rst_n;
  input wire [WTS_NUM_TC-1:0] head_valid;
  input wire [WTS_NUM_TC*WTS_LEN_W-1:0] head_len;
  input wire [WTS_NUM_TC-1:0] head_ct;
  input wire [WTS_NUM_TC-1:0] gate_open;
  input wire [WTS_NUM_TC-1:0] class_pmac;
  input wire [WTS_NUM_TC*WTS_LEN_W-1:0] class_max_sdu;
  input wire [WTS_NUM_TC*WTS_LEN_W-1:0] window_limit;
  input wire [WTS_NUM_TC-1:0] shaper_ok;
  input wire guard_on;
  input wire [WTS_NUM_TC-1:0] guard_room_ok;
  input wire [WTS_NUM_TC*WTS_TAS_ROOM_W-1:0] guard_limit;
  input wire [WTS_NUM_TC-1:0] next_gates;
  input wire pf_allowed;
  input wire [WTS_TAS_PEND_W-1:0] reserve;
  input wire start_waiting;
  input wire [NUM_SEL-1:0] start_full;
  input wire [NUM_SEL-1:0] deq_grant;
  input wire [NUM_SEL-1:0] ctx_free;
  input wire [NUM_SEL-1:0] stream_busy;
  input wire port_rst;
  input wire tx_en;
  output wire [NUM_SEL-1:0] deq_req;
  output wire [NUM_SEL*WTS_TC_W-1:0] deq_tc;
  output wire [NUM_SEL-1:0] deq_drop;
  output wire charge_valid;
  output wire [WTS_TC_W-1:0] charge_tc;
  output wire [WTS_LEN_W-1:0] charge_len;
  output wire charge_ct;
  output wire [WTS_NUM_TC-1:0] backlog;
  output wire pf_valid;
  output wire [WTS_TC_W-1:0] pf_tc;
  output wire pf_release;
  output wire [NUM_SEL-1:0] push_valid;
  output wire [NUM_SEL*WTS_TC_W-1:0] push_tc;
  output wire [WTS_LEN_W-1:0] push_len;
  output wire push_bounded;
  output wire [WTS_TAS_ROOM_W-1:0] push_slack;
  output wire overrun_valid;
  output wire [WTS_TC_W-1:0] overrun_tc;
  output wire [WTS_NUM_TC*WTS_LEN_W-1:0] oper_max_sdu;

  // Class map in use
  reg [WTS_NUM_TC-1:0] sel_map_q;

  // Request and dequeue bookkeeping per stream
  reg [NUM_SEL-1:0] sel_req_q;
  reg [NUM_SEL*WTS_TC_W-1:0] sel_tc_q;
  reg [NUM_SEL-1:0] sel_drop_q;
  reg [NUM_SEL*WTS_LEN_W-1:0] sel_len_q;
  reg [NUM_SEL-1:0] sel_ct_q;
  reg [NUM_SEL-1:0] sel_hold_q;
  reg [NUM_SEL*WTS_TAS_HOLD_COUNT_W-1:0] sel_hold_count_q;
  reg [NUM_SEL-1:0] sel_wait_read_q;

  // Shaper charge for the last granted frame
  reg sel_charge_valid_q;
  reg [WTS_TC_W-1:0] sel_charge_tc_q;
  reg [WTS_LEN_W-1:0] sel_charge_len_q;
  reg sel_charge_ct_q;

  reg [WTS_NUM_TC-1:0] sel_oversize;
  reg [WTS_NUM_TC-1:0] sel_window_on;
  reg [WTS_NUM_TC*WTS_LEN_W-1:0] sel_max_sdu;
  reg [WTS_NUM_TC*WTS_LEN_W-1:0] sel_guard_len;
  reg [WTS_NUM_TC-1:0] sel_fits;
  reg [WTS_NUM_TC-1:0] sel_fits_queued;
  reg [WTS_TAS_PEND_W-1:0] sel_need;
  reg [NUM_SEL-1:0] sel_start_ok;
  reg [NUM_SEL*WTS_NUM_TC-1:0] sel_eligible;
  reg [NUM_SEL*WTS_NUM_TC-1:0] sel_candidate;
  reg [NUM_SEL*WTS_TC_W-1:0] sel_winner_tc;
  reg [NUM_SEL-1:0] sel_any;
  reg [NUM_SEL-1:0] sel_start;
  reg [NUM_SEL-1:0] sel_busy;
  reg [WTS_NUM_TC-1:0] sel_backlog;
  integer tc;
  integer s;

  // Flag heads above the class maximum SDU or, on the express stream, above
  // the longest window of the running list. A cut-through head is judged by
  // its planned length, which never exceeds the class maximum SDU.
  always @(*) begin
    for (tc = 0; tc < WTS_NUM_TC; tc = tc + 1) begin
      sel_window_on[tc] = !sel_map_q[tc] &&
          (window_limit[tc*WTS_LEN_W+:WTS_LEN_W] != {WTS_LEN_W{1'b0}});
      sel_oversize[tc] = (!head_ct[tc] &&
          (class_max_sdu[tc*WTS_LEN_W+:WTS_LEN_W] != {WTS_LEN_W{1'b0}}) &&
          (head_len[tc*WTS_LEN_W+:WTS_LEN_W] > class_max_sdu[tc*WTS_LEN_W+:WTS_LEN_W])) ||
          (sel_window_on[tc] &&
          (sel_guard_len[tc*WTS_LEN_W+:WTS_LEN_W] > window_limit[tc*WTS_LEN_W+:WTS_LEN_W]));
    end
  end

  // Operational maximum SDU, 0 for no limit
  always @(*) begin
    for (tc = 0; tc < WTS_NUM_TC; tc = tc + 1) begin
      if (sel_window_on[tc] && ((class_max_sdu[tc*WTS_LEN_W+:WTS_LEN_W] == {WTS_LEN_W{1'b0}}) ||
          (window_limit[tc*WTS_LEN_W+:WTS_LEN_W] < class_max_sdu[tc*WTS_LEN_W+:WTS_LEN_W]))) begin
        sel_max_sdu[tc*WTS_LEN_W+:WTS_LEN_W] = window_limit[tc*WTS_LEN_W+:WTS_LEN_W];
      end else begin
        sel_max_sdu[tc*WTS_LEN_W+:WTS_LEN_W] = class_max_sdu[tc*WTS_LEN_W+:WTS_LEN_W];
      end
    end
  end

  // Check each head against the time left before its gate closes, alone and,
  // lengthened by the largest edit, behind the express bytes that the MAC has
  // not taken yet
  always @(*) begin
    for (tc = 0; tc < WTS_NUM_TC; tc = tc + 1) begin
      if (!head_ct[tc]) begin
        sel_guard_len[tc*WTS_LEN_W+:WTS_LEN_W] = head_len[tc*WTS_LEN_W+:WTS_LEN_W];
      end else if (class_max_sdu[tc*WTS_LEN_W+:WTS_LEN_W] != {WTS_LEN_W{1'b0}}) begin
        sel_guard_len[tc*WTS_LEN_W+:WTS_LEN_W] = class_max_sdu[tc*WTS_LEN_W+:WTS_LEN_W];
      end else begin
        sel_guard_len[tc*WTS_LEN_W+:WTS_LEN_W] = WTS_TAS_CT_GUARD_LEN;
      end
      sel_need = {{(WTS_TAS_PEND_W - WTS_LEN_W) {1'b0}}, sel_guard_len[tc*WTS_LEN_W+:WTS_LEN_W]} +
          reserve;
      sel_fits[tc] = !guard_on || (guard_room_ok[tc] &&
          ({{(WTS_TAS_ROOM_W - WTS_LEN_W) {1'b0}}, sel_guard_len[tc*WTS_LEN_W+:WTS_LEN_W]} <=
           guard_limit[tc*WTS_TAS_ROOM_W+:WTS_TAS_ROOM_W]));
      sel_fits_queued[tc] = sel_fits[tc] && (!guard_on ||
          (sel_need <= {{(WTS_TAS_PEND_W - WTS_TAS_ROOM_W) {1'b0}},
                        guard_limit[tc*WTS_TAS_ROOM_W+:WTS_TAS_ROOM_W]}));
    end
  end

  // A stream takes no new frame while its start list is full, and the express
  // stream none while its head waits for room again
  always @(*) begin
    sel_start_ok[0] = !start_full[0] && !start_waiting;
    sel_start_ok[1] = !start_full[1];
  end

  // A map change moves classes between the streams. A stream that loses a
  // class drains and takes no new frame, the moved classes wait on both, and
  // the other classes go on. The new map is taken once every losing stream is
  // idle, so a class is never in flight on both streams.
  wire [WTS_NUM_TC-1:0] sel_moved = sel_map_q ^ class_pmac;
  reg [NUM_SEL-1:0] sel_loses;
  reg [NUM_SEL-1:0] sel_stream_idle;

  always @(*) begin
    for (s = 0; s < NUM_SEL; s = s + 1) begin
      sel_loses[s] = |(sel_moved & (s[0] ? sel_map_q : ~sel_map_q));
      sel_stream_idle[s] = !sel_busy[s] && ctx_free[s] && !stream_busy[s];
    end
  end

  wire sel_map_ready = &(~sel_loses | sel_stream_idle);

  // Pick the highest candidate class of each stream
  always @(*) begin
    for (s = 0; s < NUM_SEL; s = s + 1) begin
      sel_busy[s] = sel_req_q[s] || sel_hold_q[s] || sel_wait_read_q[s];
      sel_winner_tc[s*WTS_TC_W+:WTS_TC_W] = {WTS_TC_W{1'b0}};
      for (tc = 0; tc < WTS_NUM_TC; tc = tc + 1) begin
        // A head above its class maximum SDU is discarded at once, whatever
        // its gate, its shaper and the frames waiting in the start list,
        // because it would otherwise hold its queue for as long as these last
        sel_eligible[s*WTS_NUM_TC+tc] = head_valid[tc] && (sel_map_q[tc] == s[0]) &&
            !sel_moved[tc] && (sel_oversize[tc] || (gate_open[tc] && shaper_ok[tc] &&
            (s[0] || sel_fits_queued[tc])));
        sel_candidate[s*WTS_NUM_TC+tc] = sel_eligible[s*WTS_NUM_TC+tc] &&
            (sel_oversize[tc] || sel_start_ok[s]);
        if (sel_candidate[s*WTS_NUM_TC+tc]) begin
          sel_winner_tc[s*WTS_TC_W+:WTS_TC_W] = tc[WTS_TC_W-1:0];
        end
      end
      sel_any[s] = |sel_candidate[s*WTS_NUM_TC+:WTS_NUM_TC];
      sel_start[s] = sel_any[s] && !sel_busy[s] && ctx_free[s] && !port_rst && tx_en &&
          !sel_loses[s];
    end
  end

  wire sel_express_eligible = |sel_eligible[0+:WTS_NUM_TC];

  // Raise requests and follow each grant until bm has taken it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_map_q <= {WTS_NUM_TC{1'b0}};
      sel_req_q <= {NUM_SEL{1'b0}};
      sel_hold_q <= {NUM_SEL{1'b0}};
      sel_wait_read_q <= {NUM_SEL{1'b0}};
      sel_hold_count_q <= {NUM_SEL * WTS_TAS_HOLD_COUNT_W{1'b0}};
      sel_charge_valid_q <= 1'b0;
    end else begin
      if (sel_map_ready) begin
        sel_map_q <= class_pmac;
      end

      sel_charge_valid_q <= 1'b0;
      for (s = 0; s < NUM_SEL; s = s + 1) begin
        if (deq_grant[s]) begin
          sel_req_q[s] <= 1'b0;
          sel_hold_q[s] <= 1'b1;
          sel_hold_count_q[s*WTS_TAS_HOLD_COUNT_W+:WTS_TAS_HOLD_COUNT_W] <= WTS_TAS_HOLD_COUNT_INIT;
          sel_wait_read_q[s] <= !sel_drop_q[s] && !port_rst;
          sel_charge_valid_q <= !sel_drop_q[s] && !port_rst;
        end else begin
          if (sel_start[s]) begin
            sel_req_q[s] <= 1'b1;
          end
          if (sel_hold_q[s]) begin
            if (sel_hold_count_q[s*WTS_TAS_HOLD_COUNT_W+:WTS_TAS_HOLD_COUNT_W] ==
                {WTS_TAS_HOLD_COUNT_W{1'b0}}) begin
              sel_hold_q[s] <= 1'b0;
            end else begin
              sel_hold_count_q[s*WTS_TAS_HOLD_COUNT_W+:WTS_TAS_HOLD_COUNT_W] <=
                  sel_hold_count_q[s*WTS_TAS_HOLD_COUNT_W+:WTS_TAS_HOLD_COUNT_W] - 1'b1;
            end
          end
          if (!ctx_free[s] || port_rst) begin
            sel_wait_read_q[s] <= 1'b0;
          end
        end
      end
    end
  end

  // Latch the chosen head with its request
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_tc_q <= {NUM_SEL * WTS_TC_W{1'b0}};
      sel_drop_q <= {NUM_SEL{1'b0}};
      sel_len_q <= {NUM_SEL * WTS_LEN_W{1'b0}};
      sel_ct_q <= {NUM_SEL{1'b0}};
      sel_charge_tc_q <= {WTS_TC_W{1'b0}};
      sel_charge_len_q <= {WTS_LEN_W{1'b0}};
      sel_charge_ct_q <= 1'b0;
    end else begin
      for (s = 0; s < NUM_SEL; s = s + 1) begin
        if (sel_start[s]) begin
          sel_tc_q[s*WTS_TC_W+:WTS_TC_W] <= sel_winner_tc[s*WTS_TC_W+:WTS_TC_W];
          sel_drop_q[s] <= sel_oversize[sel_winner_tc[s*WTS_TC_W+:WTS_TC_W]];
          sel_len_q[s*WTS_LEN_W+:WTS_LEN_W] <=
            head_len[sel_winner_tc[s*WTS_TC_W+:WTS_TC_W]*WTS_LEN_W+:WTS_LEN_W];
          sel_ct_q[s] <= head_ct[sel_winner_tc[s*WTS_TC_W+:WTS_TC_W]];
        end
        if (deq_grant[s]) begin
          sel_charge_tc_q  <= sel_tc_q[s*WTS_TC_W+:WTS_TC_W];
          sel_charge_len_q <= sel_len_q[s*WTS_LEN_W+:WTS_LEN_W];
          sel_charge_ct_q  <= sel_ct_q[s];
        end
      end
    end
  end

  // Report each discard for length once its dequeue is out, unless the port
  // has entered reset by then, which makes it a flush
  reg sel_overrun_pend_q;
  reg [WTS_TC_W-1:0] sel_overrun_pend_tc_q;
  reg sel_overrun_valid_q;
  reg [WTS_TC_W-1:0] sel_overrun_tc_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_overrun_pend_q <= 1'b0;
      sel_overrun_pend_tc_q <= {WTS_TC_W{1'b0}};
      sel_overrun_valid_q <= 1'b0;
      sel_overrun_tc_q <= {WTS_TC_W{1'b0}};
    end else begin
      sel_overrun_pend_q <= 1'b0;
      for (s = NUM_SEL - 1; s >= 0; s = s - 1) begin
        if (deq_grant[s] && sel_drop_q[s]) begin
          sel_overrun_pend_q <= 1'b1;
          sel_overrun_pend_tc_q <= sel_tc_q[s*WTS_TC_W+:WTS_TC_W];
        end
      end
      sel_overrun_valid_q <= sel_overrun_pend_q && !port_rst;
      sel_overrun_tc_q <= sel_overrun_pend_tc_q;
    end
  end

  assign overrun_valid = sel_overrun_valid_q;
  assign oper_max_sdu = sel_max_sdu;
  assign overrun_tc = sel_overrun_tc_q;

  // Keep a granted class backlogged while its next head loads
  always @(*) begin
    sel_backlog = head_valid;
    for (s = 0; s < NUM_SEL; s = s + 1) begin
      if (sel_hold_q[s]) begin
        sel_backlog[sel_tc_q[s*WTS_TC_W+:WTS_TC_W]] = 1'b1;
      end
    end
  end

  // Prefetch choice: the express class that the coming gate event opens
  reg [WTS_NUM_TC-1:0] pf_candidate;
  reg [WTS_TC_W-1:0] pf_winner_tc;
  reg pf_valid_q;
  reg [WTS_TC_W-1:0] pf_tc_q;
  reg pf_release_q;

  always @(*) begin
    pf_winner_tc = {WTS_TC_W{1'b0}};
    for (tc = 0; tc < WTS_NUM_TC; tc = tc + 1) begin
      pf_candidate[tc] = head_valid[tc] && !sel_oversize[tc] && next_gates[tc] && !sel_map_q[tc] &&
          !sel_moved[tc];
      if (pf_candidate[tc]) begin
        pf_winner_tc = tc[WTS_TC_W-1:0];
      end
    end
  end

  wire pf_ok = (|pf_candidate) && !gate_open[pf_winner_tc] && pf_allowed &&
      !sel_express_eligible && !sel_busy[0] && ctx_free[0] && !stream_busy[0] && !port_rst &&
      tx_en && !sel_loses[0];

  // A new class takes one cycle without a choice, so the buffer manager sees every change
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pf_valid_q <= 1'b0;
      pf_tc_q <= {WTS_TC_W{1'b0}};
      pf_release_q <= 1'b0;
    end else begin
      pf_valid_q <= pf_ok && (!pf_valid_q || (pf_tc_q == pf_winner_tc));
      if (pf_ok) begin
        pf_tc_q <= pf_winner_tc;
      end
      pf_release_q <= sel_start[0] && pf_valid_q && (sel_winner_tc[0+:WTS_TC_W] == pf_tc_q) &&
          !sel_oversize[pf_tc_q];
    end
  end

  assign pf_valid = pf_valid_q;
  assign pf_tc = pf_tc_q;
  assign pf_release = pf_release_q;

  // Hand each frame that will be sent to the start control
  wire [WTS_TC_W-1:0] push_express_tc = sel_winner_tc[0+:WTS_TC_W];
  wire [WTS_TAS_ROOM_W-1:0] push_limit =
      guard_limit[push_express_tc*WTS_TAS_ROOM_W+:WTS_TAS_ROOM_W];

  assign push_valid[0] = sel_start[0] && !sel_oversize[push_express_tc];
  assign push_valid[1] = sel_start[1] && !sel_oversize[sel_winner_tc[WTS_TC_W+:WTS_TC_W]];
  assign push_tc = sel_winner_tc;
  assign push_len = sel_guard_len[push_express_tc*WTS_LEN_W+:WTS_LEN_W];
  assign push_bounded = guard_on;
  assign push_slack = push_limit - {{(WTS_TAS_ROOM_W - WTS_LEN_W) {1'b0}}, push_len} -
      {{(WTS_TAS_ROOM_W - WTS_LEN_W) {1'b0}}, WTS_TAS_EDIT_MAX};

  assign deq_req = sel_req_q;
  assign deq_tc = sel_tc_q;
  assign deq_drop = sel_drop_q;
  assign charge_valid = sel_charge_valid_q;
  assign charge_tc = sel_charge_tc_q;
  assign charge_len = sel_charge_len_q;
  assign charge_ct = sel_charge_ct_q;
  assign backlog = sel_backlog;

endmodule

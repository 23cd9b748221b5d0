// Frame start control of one port

module wts_tas_start (
    clk,
    rst_n,
    time_lin,
    lead_lin,
    speed,
    port_rst,
    guard_on,
    gate_open,
    gate_ahead,
    guard_room_ok,
    guard_limit,
    max_sdu,
    push_valid,
    push_tc,
    push_len,
    push_bounded,
    push_slack,
    frame_start,
    frame_drop,
    drop_busy,
    mac_accept,
    mac_last,
    held_bytes,
    start_ok,
    start_drop,
    reserve,
    waiting,
    full,
    late_count,
    drop_valid,
    drop_tc
);

  `include "wts_defs.vh"
  `include "wts_tas.vh"

  localparam integer NUM_SEL = 2;
  localparam integer DEPTH = WTS_TAS_START_DEPTH;
  localparam integer PTR_W = WTS_TAS_START_PTR_W;
  localparam integer COUNT_W = PTR_W + 1;
  localparam integer LIN_W = WTS_TAS_LIN_W;
  localparam integer PEND_W = WTS_TAS_PEND_W;
  localparam integer ROOM_W = WTS_TAS_ROOM_W;
  localparam integer SCALE_W = WTS_TAS_NS_SCALE_W;
  localparam integer PROD_W = ROOM_W + SCALE_W;
  // The line time of 4,095 bytes at 1 Gb/s, rounded up, fits the product's ns
  localparam integer AHEAD_W = PROD_W - WTS_TAS_NS_SCALE_SHIFT;
  localparam [COUNT_W-1:0] FULL_LEVEL = DEPTH[COUNT_W-1:0] - 1'b1;

  input wire clk;
  input wire rst_n;
  input wire [LIN_W-1:0] time_lin;
  input wire [LIN_W-1:0] lead_lin;
  input wire [WTS_SPEED_W-1:0] speed;
  input wire port_rst;
  input wire guard_on;
  input wire [WTS_NUM_TC-1:0] gate_open;
  input wire [WTS_NUM_TC-1:0] gate_ahead;
  input wire [WTS_NUM_TC-1:0] guard_room_ok;
  input wire [WTS_NUM_TC*ROOM_W-1:0] guard_limit;
  input wire [WTS_NUM_TC*WTS_LEN_W-1:0] max_sdu;
  input wire [NUM_SEL-1:0] push_valid;
  input wire [NUM_SEL*WTS_TC_W-1:0] push_tc;
  input wire [WTS_LEN_W-1:0] push_len;
  input wire push_bounded;
  input wire [ROOM_W-1:0] push_slack;
  input wire [NUM_SEL-1:0] frame_start;
  input wire frame_drop;
  input wire drop_busy;
  input wire mac_accept;
  input wire mac_last;
  input wire [WTS_TAS_HELD_W-1:0] held_bytes;
  output wire [NUM_SEL-1:0] start_ok;
  output wire start_drop;
  output wire [PEND_W-1:0] reserve;
  output wire waiting;
  output wire [NUM_SEL-1:0] full;
  output wire [WTS_TAS_COUNT_W-1:0] late_count;
  output wire drop_valid;
  output wire [WTS_TC_W-1:0] drop_tc;

  function [PTR_W-1:0] next_ptr;
    input [PTR_W-1:0] ptr;
    begin
      next_ptr = ptr + 1'b1;
    end
  endfunction

  // Wire bytes of a frame after the largest edit, max(L + 14, 64) + 20
  function [PEND_W-1:0] wire_bytes;
    input [WTS_LEN_W-1:0] len;
    reg [PEND_W-1:0] sum;
    begin
      sum = {{(PEND_W - WTS_LEN_W) {1'b0}}, len} + {{(PEND_W - WTS_LEN_W) {1'b0}}, WTS_TAS_EDIT_MAX} +
          {{(PEND_W - ROOM_W) {1'b0}}, WTS_TAS_GUARD_OVERHEAD};
      wire_bytes = (sum < {{(PEND_W - ROOM_W) {1'b0}}, WTS_TAS_GUARD_MIN_WIRE}) ?
          {{(PEND_W - ROOM_W) {1'b0}}, WTS_TAS_GUARD_MIN_WIRE} : sum;
    end
  endfunction

  // Register the transmit side, which sits far away
  reg [NUM_SEL-1:0] start_q;
  reg drop_q;
  reg accept_q;
  reg last_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q  <= {NUM_SEL{1'b0}};
      drop_q   <= 1'b0;
      accept_q <= 1'b0;
      last_q   <= 1'b0;
    end else begin
      start_q  <= frame_start;
      drop_q   <= frame_drop && !port_rst;
      accept_q <= mac_accept;
      last_q   <= mac_accept && mac_last;
    end
  end

  // Register the pushes, which come at the end of the selection
  reg [NUM_SEL-1:0] push_valid_q;
  reg [NUM_SEL*WTS_TC_W-1:0] push_tc_q;
  reg [WTS_LEN_W-1:0] push_len_q;
  reg push_bounded_q;
  reg [ROOM_W-1:0] push_slack_q;
  reg [LIN_W-1:0] push_time_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_valid_q <= {NUM_SEL{1'b0}};
    end else begin
      push_valid_q <= port_rst ? {NUM_SEL{1'b0}} : push_valid;
    end
  end

  always @(posedge clk) begin
    push_tc_q <= push_tc;
    push_len_q <= push_len;
    push_bounded_q <= push_bounded;
    push_slack_q <= push_slack;
    push_time_q <= time_lin;
  end

  // Express entries in grant order
  reg [WTS_TC_W-1:0] exp_tc[0:DEPTH-1];
  reg [WTS_LEN_W-1:0] exp_len[0:DEPTH-1];
  reg [LIN_W-1:0] exp_lst[0:DEPTH-1];
  reg [DEPTH-1:0] exp_bounded;
  reg [DEPTH-1:0] exp_lst_valid;
  reg [DEPTH-1:0] exp_counted;
  reg [PTR_W-1:0] exp_wr_ptr;
  reg [PTR_W-1:0] exp_rd_ptr;
  reg [COUNT_W-1:0] exp_count;

  // Preemptable entries in grant order
  reg [WTS_TC_W-1:0] pre_tc[0:DEPTH-1];
  reg [PTR_W-1:0] pre_wr_ptr;
  reg [PTR_W-1:0] pre_rd_ptr;
  reg [COUNT_W-1:0] pre_count;

  wire exp_empty = (exp_count == {COUNT_W{1'b0}});
  wire pre_empty = (pre_count == {COUNT_W{1'b0}});
  wire [WTS_TC_W-1:0] head_tc = exp_tc[exp_rd_ptr];
  wire [WTS_LEN_W-1:0] head_len = exp_len[exp_rd_ptr];
  wire [LIN_W-1:0] head_lst = exp_lst[exp_rd_ptr];
  wire exp_pop = (start_q[0] || drop_q) && !exp_empty;
  wire pre_pop = start_q[1] && !pre_empty;

  // A bounded head is late once the lead time, plus the line time of the
  // bytes ahead of it, has passed its latest start
  reg [AHEAD_W-1:0] ahead_ns_q;
  wire [LIN_W-1:0] head_margin = head_lst - lead_lin - {{(LIN_W - AHEAD_W) {1'b0}}, ahead_ns_q};
  wire head_late = !exp_empty && guard_on && exp_bounded[exp_rd_ptr] &&
      exp_lst_valid[exp_rd_ptr] && head_margin[LIN_W-1] && !start_q[0] && !drop_q;
  reg head_late_q;

  // Take a late head again once its class fits from now
  wire [ROOM_W-1:0] head_limit = guard_limit[head_tc*ROOM_W+:ROOM_W];
  wire [ROOM_W-1:0] head_len_wide = {{(ROOM_W - WTS_LEN_W) {1'b0}}, head_len} +
      {{(ROOM_W - WTS_LEN_W) {1'b0}}, WTS_TAS_EDIT_MAX};
  wire rearm = head_late_q && head_late && !push_valid_q[0] && gate_open[head_tc] &&
      guard_room_ok[head_tc] && (head_len_wide <= head_limit);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_late_q <= 1'b0;
    end else begin
      head_late_q <= head_late && !rearm && !frame_start[0] && !frame_drop && !port_rst;
    end
  end

  // Give up a waiting head that is longer than its class now allows, and
  // ask the transmit side to drop it once the last drop has been reported
  wire [WTS_LEN_W-1:0] head_max_sdu = max_sdu[head_tc*WTS_LEN_W+:WTS_LEN_W];
  wire head_too_long = (head_max_sdu != {WTS_LEN_W{1'b0}}) && (head_len > head_max_sdu);
  reg start_drop_q;
  reg drop_valid_q;
  reg [WTS_TC_W-1:0] drop_tc_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_drop_q <= 1'b0;
      drop_valid_q <= 1'b0;
      drop_tc_q <= {WTS_TC_W{1'b0}};
    end else begin
      start_drop_q <= !port_rst && !frame_drop && !drop_q &&
          (start_drop_q || (head_late_q && head_late && !rearm && head_too_long && !drop_busy));
      drop_valid_q <= drop_q && !exp_empty && !port_rst;
      drop_tc_q <= head_tc;
    end
  end

  // Latest start pipeline: slack in bytes to ns, then onto the decision time
  reg lst_valid_s1;
  reg [PTR_W-1:0] lst_index_s1;
  reg [ROOM_W-1:0] lst_slack_s1;
  reg [LIN_W-1:0] lst_base_s1;
  reg lst_valid_s2;
  reg [PTR_W-1:0] lst_index_s2;
  // The low bits of the product are the fraction of a nanosecond
  /* verilator lint_off UNUSEDSIGNAL */
  reg [PROD_W-1:0] lst_product_s2;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [LIN_W-1:0] lst_base_s2;
  reg [SCALE_W-1:0] ns_scale;

  wire lst_push = push_valid_q[0] && push_bounded_q;

  always @(*) begin
    case (speed)
      WTS_SPEED_1G: ns_scale = WTS_TAS_NS_SCALE_1G;
      WTS_SPEED_2G5: ns_scale = WTS_TAS_NS_SCALE_2G5;
      WTS_SPEED_5G: ns_scale = WTS_TAS_NS_SCALE_5G;
      default: ns_scale = WTS_TAS_NS_SCALE_10G;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lst_valid_s1 <= 1'b0;
      lst_valid_s2 <= 1'b0;
    end else begin
      lst_valid_s1 <= !port_rst && (lst_push || rearm);
      lst_valid_s2 <= !port_rst && lst_valid_s1;
    end
  end

  always @(posedge clk) begin
    lst_index_s1 <= rearm ? exp_rd_ptr : exp_wr_ptr;
    lst_slack_s1 <= rearm ? head_limit - head_len_wide : push_slack_q;
    lst_base_s1 <= (rearm ? time_lin : push_time_q) + WTS_TAS_START_NS[LIN_W-1:0];
    lst_index_s2 <= lst_index_s1;
    lst_product_s2 <= lst_slack_s1 * ns_scale;
    lst_base_s2 <= lst_base_s1;
  end

  wire [LIN_W-1:0] lst_value = lst_base_s2 +
      {{(LIN_W - (PROD_W - WTS_TAS_NS_SCALE_SHIFT)) {1'b0}},
       lst_product_s2[PROD_W-1:WTS_TAS_NS_SCALE_SHIFT]};

  // Keep the entries
  always @(posedge clk) begin
    if (push_valid_q[0]) begin
      exp_tc[exp_wr_ptr]  <= push_tc_q[0+:WTS_TC_W];
      exp_len[exp_wr_ptr] <= push_len_q;
    end
    if (lst_valid_s2) begin
      exp_lst[lst_index_s2] <= lst_value;
    end
    if (push_valid_q[1]) begin
      pre_tc[pre_wr_ptr] <= push_tc_q[WTS_TC_W+:WTS_TC_W];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exp_bounded <= {DEPTH{1'b0}};
      exp_lst_valid <= {DEPTH{1'b0}};
      exp_counted <= {DEPTH{1'b0}};
      exp_wr_ptr <= {PTR_W{1'b0}};
      exp_rd_ptr <= {PTR_W{1'b0}};
      exp_count <= {COUNT_W{1'b0}};
      pre_wr_ptr <= {PTR_W{1'b0}};
      pre_rd_ptr <= {PTR_W{1'b0}};
      pre_count <= {COUNT_W{1'b0}};
    end else if (port_rst) begin
      exp_bounded <= {DEPTH{1'b0}};
      exp_lst_valid <= {DEPTH{1'b0}};
      exp_counted <= {DEPTH{1'b0}};
      exp_wr_ptr <= {PTR_W{1'b0}};
      exp_rd_ptr <= {PTR_W{1'b0}};
      exp_count <= {COUNT_W{1'b0}};
      pre_wr_ptr <= {PTR_W{1'b0}};
      pre_rd_ptr <= {PTR_W{1'b0}};
      pre_count <= {COUNT_W{1'b0}};
    end else begin
      if (push_valid_q[0]) begin
        exp_bounded[exp_wr_ptr] <= lst_push;
        exp_lst_valid[exp_wr_ptr] <= 1'b0;
        exp_counted[exp_wr_ptr] <= 1'b0;
        exp_wr_ptr <= next_ptr(exp_wr_ptr);
      end
      if (rearm) begin
        exp_lst_valid[exp_rd_ptr] <= 1'b0;
      end else if (head_late_q) begin
        exp_counted[exp_rd_ptr] <= 1'b1;
      end
      if (lst_valid_s2) begin
        exp_lst_valid[lst_index_s2] <= 1'b1;
      end
      if (exp_pop) begin
        exp_rd_ptr <= next_ptr(exp_rd_ptr);
      end
      exp_count <= exp_count + {{(COUNT_W - 1) {1'b0}}, push_valid_q[0]} -
          {{(COUNT_W - 1) {1'b0}}, exp_pop};

      if (push_valid_q[1]) begin
        pre_wr_ptr <= next_ptr(pre_wr_ptr);
      end
      if (pre_pop) begin
        pre_rd_ptr <= next_ptr(pre_rd_ptr);
      end
      pre_count <= pre_count + {{(COUNT_W - 1) {1'b0}}, push_valid_q[1]} -
          {{(COUNT_W - 1) {1'b0}}, pre_pop};
    end
  end

  // Count each late frame once
  reg [WTS_TAS_COUNT_W-1:0] late_count_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_count_q <= {WTS_TAS_COUNT_W{1'b0}};
    end else if (head_late_q && !rearm && !exp_counted[exp_rd_ptr] && !port_rst) begin
      late_count_q <= late_count_q + 1'b1;
    end
  end

  // Allow the next start of each stream. A preemptable start is judged by
  // its gate in the cycle of its first word, two cycles after this one. The
  // express stream waits a cycle after a drop, until the next head is judged.
  reg [NUM_SEL-1:0] start_ok_q;
  wire pre_head_open = gate_ahead[pre_tc[pre_rd_ptr]];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_ok_q <= {NUM_SEL{1'b1}};
    end else begin
      start_ok_q[0] <= (exp_empty || !(head_late || head_late_q)) && !drop_q;
      start_ok_q[1] <= pre_empty || pre_head_open;
    end
  end

  // Wire bytes granted on the express stream and not yet taken by the MAC
  reg  [PEND_W-1:0] pend_sum;
  reg  [PEND_W-1:0] pend_frame;
  reg  [PEND_W-1:0] pend_taken;
  reg  [PEND_W-1:0] reserve_q;
  wire [PEND_W-1:0] pend_add = push_valid_q[0] ? wire_bytes(push_len_q) : {PEND_W{1'b0}};
  wire [PEND_W-1:0] pend_left = (pend_taken > pend_sum) ? {PEND_W{1'b0}} : pend_sum - pend_taken;
  wire [PEND_W-1:0] pend_sub = last_q ? pend_frame : {PEND_W{1'b0}};
  wire [PEND_W-1:0] pend_drop = (drop_q && !exp_empty) ? wire_bytes(head_len) : {PEND_W{1'b0}};
  wire [PEND_W-1:0] held_wide = {{(PEND_W - WTS_TAS_HELD_W) {1'b0}}, held_bytes};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_sum   <= {PEND_W{1'b0}};
      pend_frame <= {PEND_W{1'b0}};
      pend_taken <= {PEND_W{1'b0}};
      reserve_q  <= {PEND_W{1'b0}};
    end else if (port_rst) begin
      pend_sum   <= {PEND_W{1'b0}};
      pend_frame <= {PEND_W{1'b0}};
      pend_taken <= {PEND_W{1'b0}};
      reserve_q  <= {PEND_W{1'b0}};
    end else begin
      pend_sum <= pend_sum + pend_add - pend_sub - pend_drop;
      if (start_q[0] && !exp_empty) begin
        pend_frame <= wire_bytes(head_len);
      end
      // Move the FCS, preamble and gap over with the first word, which the
      // held count takes them with
      if (last_q) begin
        pend_taken <= {PEND_W{1'b0}};
      end else if (accept_q) begin
        pend_taken <= pend_taken + WTS_TAS_WORD_BYTES +
            ((pend_taken == {PEND_W{1'b0}}) ? {{(PEND_W - ROOM_W) {1'b0}}, WTS_TAS_GUARD_OVERHEAD} :
                                              {PEND_W{1'b0}});
      end
      reserve_q <= pend_left + {{(PEND_W - WTS_LEN_W) {1'b0}}, WTS_TAS_EDIT_MAX} + held_wide;
    end
  end

  // Bytes ahead of the oldest express frame: the rest of the frame on the MAC
  // and what the MAC holds. The sum rises only at a frame start and its first
  // accepted word, at least 7 cycles before the next frame can load, so the
  // conversion below may lag by 3 cycles.
  reg on_mac_q;
  reg [ROOM_W-1:0] ahead_q;
  reg [PROD_W-1:0] ahead_product_q;
  wire [PEND_W-1:0] mac_left = (on_mac_q && pend_frame > pend_taken) ? pend_frame - pend_taken :
      {PEND_W{1'b0}};
  wire [PEND_W-1:0] ahead_sum = mac_left + held_wide;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      on_mac_q <= 1'b0;
      ahead_q <= {ROOM_W{1'b0}};
      ahead_product_q <= {PROD_W{1'b0}};
      ahead_ns_q <= {AHEAD_W{1'b0}};
    end else begin
      if (port_rst || (last_q && !(start_q[0] && !exp_empty))) begin
        on_mac_q <= 1'b0;
      end else if (start_q[0] && !exp_empty) begin
        on_mac_q <= 1'b1;
      end
      ahead_q <= (|ahead_sum[PEND_W-1:ROOM_W]) ? {ROOM_W{1'b1}} : ahead_sum[ROOM_W-1:0];
      ahead_product_q <= ahead_q * ns_scale;

      // Round up. The exact time is a whole ns or lies at least 0.2 ns above
      // one, which the rounded-down scale never loses.
      ahead_ns_q <= ahead_product_q[PROD_W-1:WTS_TAS_NS_SCALE_SHIFT] +
          {{(AHEAD_W - 1) {1'b0}}, |ahead_product_q[WTS_TAS_NS_SCALE_SHIFT-1:0]};
    end
  end

  assign start_ok = start_ok_q;
  assign start_drop = start_drop_q;
  assign drop_valid = drop_valid_q;
  assign drop_tc = drop_tc_q;
  assign reserve = reserve_q;
  assign waiting = head_late_q;
  assign full = {pre_count >= FULL_LEVEL, exp_count >= FULL_LEVEL};
  assign late_count = late_count_q;

endmodule

// Transmission selection

module wts_tas (
    clk,
    rst_n,
    csr_reg_valid,
    csr_reg_write,
    csr_reg_addr,
    csr_reg_wdata,
    csr_reg_sel,
    csr_tbl_valid,
    csr_tbl_id,
    csr_tbl_op,
    csr_tbl_index,
    csr_tbl_wdata,
    ptp_time,
    ptp_lead_time,
    ptp_step,
    ptp_lead_step,
    qm_head_valid,
    qm_head_len,
    qm_head_ct,
    qm_deq_grant,
    bm_rd_ctx_free,
    tx_stream_busy,
    tx_frame_start,
    tx_frame_drop,
    mac_e_accept,
    mac_e_last,
    mac_e_keep,
    pre_tc_pmac,
    csr_class_max_sdu,
    csr_class_idle_slope,
    csr_port_speed,
    csr_port_hold_advance,
    csr_port_release_advance,
    csr_port_tx_en,
    csr_port_rst,
    tas_reg_ack,
    tas_reg_rdata,
    tas_reg_err,
    tas_tbl_ack,
    tas_tbl_rdata,
    tas_tbl_status,
    tas_deq_req,
    tas_deq_tc,
    tas_deq_drop,
    tas_gate_state,
    tas_gate_hold,
    tas_pf_valid,
    tas_pf_tc,
    tas_pf_release,
    tas_start_ok,
    tas_start_drop,
    tas_overrun_valid,
    tas_overrun_port,
    tas_overrun_class,
    tas_init_done,
    tas_irq_change,
    tas_irq_error
);

  parameter integer NUM_PORTS = 12;

  `include "wts_defs.vh"
  `include "wts_regs.vh"
  `include "wts_tas.vh"

  input wire clk;
  input wire rst_n;
  input wire csr_reg_valid;
  input wire csr_reg_write;
  input wire [WTS_AXI_ADDR_W-1:0] csr_reg_addr;
  input wire [WTS_AXI_DATA_W-1:0] csr_reg_wdata;
  input wire csr_reg_sel;
  input wire csr_tbl_valid;
  input wire [WTS_TBL_ID_W-1:0] csr_tbl_id;
  input wire [WTS_TBL_OP_W-1:0] csr_tbl_op;
  input wire [WTS_TBL_INDEX_W-1:0] csr_tbl_index;
  input wire [WTS_TBL_DATA_W-1:0] csr_tbl_wdata;
  // The schedule runs on the lead time, and the fraction is below its resolution
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [WTS_TIME_W-1:0] ptp_time;
  input wire [WTS_TIME_W-1:0] ptp_lead_time;
  /* verilator lint_on UNUSEDSIGNAL */
  // The step is taken on the lead time, and the bound checker reads this one
  /* verilator lint_off UNUSEDSIGNAL */
  input wire ptp_step;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire ptp_lead_step;
  input wire [NUM_PORTS * WTS_NUM_TC-1:0] qm_head_valid;
  input wire [NUM_PORTS * WTS_NUM_TC * WTS_LEN_W-1:0] qm_head_len;
  input wire [NUM_PORTS * WTS_NUM_TC-1:0] qm_head_ct;
  input wire [2 * NUM_PORTS-1:0] qm_deq_grant;
  input wire [2 * NUM_PORTS-1:0] bm_rd_ctx_free;
  input wire [2 * NUM_PORTS-1:0] tx_stream_busy;
  input wire [2 * NUM_PORTS-1:0] tx_frame_start;
  input wire [NUM_PORTS-1:0] tx_frame_drop;
  input wire [NUM_PORTS-1:0] mac_e_accept;
  input wire [NUM_PORTS-1:0] mac_e_last;
  input wire [NUM_PORTS * WTS_WORD_KEEP_W-1:0] mac_e_keep;
  input wire [NUM_PORTS * WTS_NUM_TC-1:0] pre_tc_pmac;
  input wire [NUM_PORTS * WTS_NUM_TC * WTS_LEN_W-1:0] csr_class_max_sdu;
  input wire [NUM_PORTS * WTS_NUM_TC * 32-1:0] csr_class_idle_slope;
  input wire [NUM_PORTS * WTS_SPEED_W-1:0] csr_port_speed;
  input wire [NUM_PORTS * 16-1:0] csr_port_hold_advance;
  input wire [NUM_PORTS * 16-1:0] csr_port_release_advance;
  input wire [NUM_PORTS-1:0] csr_port_tx_en;
  input wire [NUM_PORTS-1:0] csr_port_rst;
  output wire tas_reg_ack;
  output wire [WTS_AXI_DATA_W-1:0] tas_reg_rdata;
  output wire tas_reg_err;
  output wire tas_tbl_ack;
  output wire [WTS_TBL_DATA_W-1:0] tas_tbl_rdata;
  output wire [WTS_TBL_STATUS_W-1:0] tas_tbl_status;
  output wire [2 * NUM_PORTS-1:0] tas_deq_req;
  output wire [2 * NUM_PORTS * WTS_TC_W-1:0] tas_deq_tc;
  output wire [2 * NUM_PORTS-1:0] tas_deq_drop;
  output wire [NUM_PORTS * WTS_NUM_TC-1:0] tas_gate_state;
  output wire [NUM_PORTS-1:0] tas_gate_hold;
  output wire [NUM_PORTS-1:0] tas_pf_valid;
  output wire [NUM_PORTS * WTS_TC_W-1:0] tas_pf_tc;
  output wire [NUM_PORTS-1:0] tas_pf_release;
  output wire [2 * NUM_PORTS-1:0] tas_start_ok;
  output wire [NUM_PORTS-1:0] tas_start_drop;
  output reg tas_overrun_valid;
  output reg [WTS_PORT_W-1:0] tas_overrun_port;
  output reg [WTS_TC_W-1:0] tas_overrun_class;
  output wire tas_init_done;
  output wire tas_irq_change;
  output wire tas_irq_error;

  localparam integer PORT_INDEX_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;
  // Cycles from the pop of a lookahead event to its gates on tas_gate_state,
  // with margin
  localparam integer PF_KEEP_W = 4;
  localparam [PF_KEEP_W-1:0] PF_KEEP = 4'd8;

  wire [NUM_PORTS*WTS_NUM_TC-1:0] tas_gate_open;
  wire [NUM_PORTS-1:0] tas_sel_overrun_valid;
  wire [NUM_PORTS*WTS_TC_W-1:0] tas_sel_overrun_tc;
  wire [NUM_PORTS-1:0] tas_drop_valid;
  reg [NUM_PORTS-1:0] drop_pend_q;
  wire [NUM_PORTS*WTS_TC_W-1:0] tas_drop_tc;
  wire [NUM_PORTS*WTS_NUM_TC*WTS_TAS_WINDOW_W-1:0] tas_oper_window;
  wire [NUM_PORTS*WTS_NUM_TC*WTS_LEN_W-1:0] tas_window_limit;
  wire [NUM_PORTS*WTS_NUM_TC*WTS_LEN_W-1:0] tas_oper_max_sdu;
  wire [NUM_PORTS*WTS_NUM_TC-1:0] tas_gate_ahead;
  wire [NUM_PORTS*WTS_NUM_TC-1:0] tas_shaper_ok;
  wire [NUM_PORTS*WTS_NUM_TC-1:0] tas_backlog;
  wire [NUM_PORTS-1:0] tas_charge_valid;
  wire [NUM_PORTS*WTS_TC_W-1:0] tas_charge_tc;
  wire [NUM_PORTS*WTS_LEN_W-1:0] tas_charge_len;
  wire [NUM_PORTS-1:0] tas_charge_ct;
  wire [NUM_PORTS-1:0] tas_guard_on;
  wire [NUM_PORTS*WTS_NUM_TC-1:0] tas_never_close;
  wire [NUM_PORTS-1:0] tas_guard_active;
  wire [NUM_PORTS*WTS_NUM_TC-1:0] tas_guard_room_ok;
  wire [NUM_PORTS*WTS_NUM_TC*WTS_TAS_ROOM_W-1:0] tas_guard_limit;
  wire [NUM_PORTS-1:0] tas_close_valid;
  wire [NUM_PORTS*WTS_NUM_TC*WTS_TAS_REPORT_W-1:0] tas_close_report;
  wire [NUM_PORTS-1:0] tas_next_valid;
  wire [NUM_PORTS*WTS_TAS_NS_W-1:0] tas_next_ns;
  wire [NUM_PORTS*WTS_NUM_TC-1:0] tas_event_gates;
  wire [NUM_PORTS-1:0] tas_hold;
  wire [NUM_PORTS*WTS_NUM_TC-1:0] tas_next_gates;
  wire [2*NUM_PORTS-1:0] tas_push_valid;
  wire [2*NUM_PORTS*WTS_TC_W-1:0] tas_push_tc;
  wire [NUM_PORTS*WTS_LEN_W-1:0] tas_push_len;
  wire [NUM_PORTS-1:0] tas_push_bounded;
  wire [NUM_PORTS*WTS_TAS_ROOM_W-1:0] tas_push_slack;
  wire [NUM_PORTS*WTS_TAS_PEND_W-1:0] tas_reserve;
  wire [NUM_PORTS*WTS_TAS_HELD_W-1:0] tas_held_bytes;
  reg [WTS_TAS_LIN_W-1:0] tas_held_time_q;
  reg [WTS_TAS_HELD_STEP_W-1:0] tas_held_step_q;
  wire [NUM_PORTS-1:0] tas_start_waiting;
  wire [2*NUM_PORTS-1:0] tas_start_full;
  wire [NUM_PORTS*WTS_TAS_COUNT_W-1:0] tas_late_count;
  wire [WTS_TAS_LIN_W-1:0] tas_time_lin;
  wire [WTS_TAS_LIN_W-1:0] tas_lead_lin;
  reg tas_init_done_q;
  genvar p;

  // Gates of the coming event. A popped event reaches tas_gate_state a few
  // cycles after it leaves the window, so its gates are kept for PF_KEEP
  // cycles to hold the prefetch choice steady across the gate change.
  generate
    for (p = 0; p < NUM_PORTS; p = p + 1) begin : g_next
      wire [WTS_TAS_NS_W-1:0] event_ns = tas_next_ns[p*WTS_TAS_NS_W+:WTS_TAS_NS_W];
      wire [WTS_NUM_TC-1:0] event_gates = tas_event_gates[p*WTS_NUM_TC+:WTS_NUM_TC];
      reg [WTS_TAS_NS_W-1:0] event_ns_q;
      reg [WTS_NUM_TC-1:0] event_gates_q;
      reg [WTS_NUM_TC-1:0] popped_gates_q;
      reg [PF_KEEP_W-1:0] popped_count_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          event_ns_q <= {WTS_TAS_NS_W{1'b0}};
          event_gates_q <= {WTS_NUM_TC{1'b0}};
          popped_gates_q <= {WTS_NUM_TC{1'b0}};
          popped_count_q <= {PF_KEEP_W{1'b0}};
        end else begin
          event_ns_q <= event_ns;
          event_gates_q <= event_gates;
          if (event_ns != event_ns_q) begin
            popped_gates_q <= event_gates_q;
            popped_count_q <= PF_KEEP;
          end else if (popped_count_q != {PF_KEEP_W{1'b0}}) begin
            popped_count_q <= popped_count_q - 1'b1;
          end
        end
      end

      // The previous event's gates cover the cycle in which the window moves
      wire popped_live = (popped_count_q != {PF_KEEP_W{1'b0}});
      assign tas_next_gates[p*WTS_NUM_TC+:WTS_NUM_TC] = event_gates | event_gates_q |
          (popped_live ? popped_gates_q : {WTS_NUM_TC{1'b0}});
    end
  endgenerate

  // Selection and shapers per port
  generate
    for (p = 0; p < NUM_PORTS; p = p + 1) begin : g_port
      localparam integer CLASS_LSB = p * WTS_NUM_TC;

      wts_tas_sel u_sel (
          .clk(clk),
          .rst_n(rst_n),
          .head_valid(qm_head_valid[CLASS_LSB+:WTS_NUM_TC]),
          .head_len(qm_head_len[CLASS_LSB*WTS_LEN_W+:WTS_NUM_TC*WTS_LEN_W]),
          .head_ct(qm_head_ct[CLASS_LSB+:WTS_NUM_TC]),
          .gate_open(tas_gate_open[CLASS_LSB+:WTS_NUM_TC]),
          .class_pmac(pre_tc_pmac[CLASS_LSB+:WTS_NUM_TC]),
          .class_max_sdu(csr_class_max_sdu[CLASS_LSB*WTS_LEN_W+:WTS_NUM_TC*WTS_LEN_W]),
          .window_limit(tas_window_limit[CLASS_LSB*WTS_LEN_W+:WTS_NUM_TC*WTS_LEN_W]),
          .shaper_ok(tas_shaper_ok[CLASS_LSB+:WTS_NUM_TC]),
          .guard_on(tas_guard_active[p]),
          .guard_room_ok(tas_guard_room_ok[CLASS_LSB+:WTS_NUM_TC]),
          .guard_limit(tas_guard_limit[CLASS_LSB*WTS_TAS_ROOM_W+:WTS_NUM_TC*WTS_TAS_ROOM_W]),
          .next_gates(tas_next_gates[CLASS_LSB+:WTS_NUM_TC]),
          .pf_allowed(tas_guard_on[p] && tas_next_valid[p]),
          .reserve(tas_reserve[p*WTS_TAS_PEND_W+:WTS_TAS_PEND_W]),
          .start_waiting(tas_start_waiting[p]),
          .start_full(tas_start_full[2*p+:2]),
          .deq_grant(qm_deq_grant[2*p+:2]),
          .ctx_free(bm_rd_ctx_free[2*p+:2]),
          .stream_busy(tx_stream_busy[2*p+:2]),
          .port_rst(csr_port_rst[p]),
          .tx_en(csr_port_tx_en[p]),
          .deq_req(tas_deq_req[2*p+:2]),
          .deq_tc(tas_deq_tc[2*p*WTS_TC_W+:2*WTS_TC_W]),
          .deq_drop(tas_deq_drop[2*p+:2]),
          .charge_valid(tas_charge_valid[p]),
          .charge_tc(tas_charge_tc[p*WTS_TC_W+:WTS_TC_W]),
          .charge_len(tas_charge_len[p*WTS_LEN_W+:WTS_LEN_W]),
          .charge_ct(tas_charge_ct[p]),
          .backlog(tas_backlog[CLASS_LSB+:WTS_NUM_TC]),
          .pf_valid(tas_pf_valid[p]),
          .pf_tc(tas_pf_tc[p*WTS_TC_W+:WTS_TC_W]),
          .pf_release(tas_pf_release[p]),
          .push_valid(tas_push_valid[2*p+:2]),
          .push_tc(tas_push_tc[2*p*WTS_TC_W+:2*WTS_TC_W]),
          .push_len(tas_push_len[p*WTS_LEN_W+:WTS_LEN_W]),
          .push_bounded(tas_push_bounded[p]),
          .push_slack(tas_push_slack[p*WTS_TAS_ROOM_W+:WTS_TAS_ROOM_W]),
          .overrun_valid(tas_sel_overrun_valid[p]),
          .overrun_tc(tas_sel_overrun_tc[p*WTS_TC_W+:WTS_TC_W]),
          .oper_max_sdu(tas_oper_max_sdu[CLASS_LSB*WTS_LEN_W+:WTS_NUM_TC*WTS_LEN_W])
      );

      wts_tas_sdu u_sdu (
          .clk(clk),
          .rst_n(rst_n),
          .speed(csr_port_speed[p*WTS_SPEED_W+:WTS_SPEED_W]),
          .window(tas_oper_window[CLASS_LSB*WTS_TAS_WINDOW_W+:WTS_NUM_TC*WTS_TAS_WINDOW_W]),
          .limit(tas_window_limit[CLASS_LSB*WTS_LEN_W+:WTS_NUM_TC*WTS_LEN_W])
      );

      wts_tas_wire u_wire (
          .clk(clk),
          .rst_n(rst_n),
          .time_step(tas_held_step_q),
          .speed(csr_port_speed[p*WTS_SPEED_W+:WTS_SPEED_W]),
          .mac_accept(mac_e_accept[p]),
          .mac_last(mac_e_last[p]),
          .mac_keep(mac_e_keep[p*WTS_WORD_KEEP_W+:WTS_WORD_KEEP_W]),
          .held_bytes(tas_held_bytes[p*WTS_TAS_HELD_W+:WTS_TAS_HELD_W])
      );

      wts_tas_start u_start (
          .clk(clk),
          .rst_n(rst_n),
          .time_lin(tas_time_lin),
          .lead_lin(tas_lead_lin),
          .speed(csr_port_speed[p*WTS_SPEED_W+:WTS_SPEED_W]),
          .port_rst(csr_port_rst[p]),
          .guard_on(tas_guard_active[p]),
          .gate_open(tas_gate_open[CLASS_LSB+:WTS_NUM_TC]),
          .gate_ahead(tas_gate_ahead[CLASS_LSB+:WTS_NUM_TC]),
          .guard_room_ok(tas_guard_room_ok[CLASS_LSB+:WTS_NUM_TC]),
          .guard_limit(tas_guard_limit[CLASS_LSB*WTS_TAS_ROOM_W+:WTS_NUM_TC*WTS_TAS_ROOM_W]),
          .max_sdu(tas_oper_max_sdu[CLASS_LSB*WTS_LEN_W+:WTS_NUM_TC*WTS_LEN_W]),
          .push_valid(tas_push_valid[2*p+:2]),
          .push_tc(tas_push_tc[2*p*WTS_TC_W+:2*WTS_TC_W]),
          .push_len(tas_push_len[p*WTS_LEN_W+:WTS_LEN_W]),
          .push_bounded(tas_push_bounded[p]),
          .push_slack(tas_push_slack[p*WTS_TAS_ROOM_W+:WTS_TAS_ROOM_W]),
          .frame_start(tx_frame_start[2*p+:2]),
          .frame_drop(tx_frame_drop[p]),
          .drop_busy(drop_pend_q[p] || tas_drop_valid[p]),
          .mac_accept(mac_e_accept[p]),
          .mac_last(mac_e_last[p]),
          .held_bytes(tas_held_bytes[p*WTS_TAS_HELD_W+:WTS_TAS_HELD_W]),
          .start_ok(tas_start_ok[2*p+:2]),
          .start_drop(tas_start_drop[p]),
          .reserve(tas_reserve[p*WTS_TAS_PEND_W+:WTS_TAS_PEND_W]),
          .waiting(tas_start_waiting[p]),
          .full(tas_start_full[2*p+:2]),
          .late_count(tas_late_count[p*WTS_TAS_COUNT_W+:WTS_TAS_COUNT_W]),
          .drop_valid(tas_drop_valid[p]),
          .drop_tc(tas_drop_tc[p*WTS_TC_W+:WTS_TC_W])
      );

      wts_tas_cbs u_cbs (
          .clk(clk),
          .rst_n(rst_n),
          .idle_slope(csr_class_idle_slope[CLASS_LSB*WTS_TAS_SLOPE_W+:WTS_NUM_TC*WTS_TAS_SLOPE_W]),
          .class_max_sdu(csr_class_max_sdu[CLASS_LSB*WTS_LEN_W+:WTS_NUM_TC*WTS_LEN_W]),
          .gate_open(tas_gate_open[CLASS_LSB+:WTS_NUM_TC]),
          .backlog(tas_backlog[CLASS_LSB+:WTS_NUM_TC]),
          .charge_valid(tas_charge_valid[p]),
          .charge_tc(tas_charge_tc[p*WTS_TC_W+:WTS_TC_W]),
          .charge_len(tas_charge_len[p*WTS_LEN_W+:WTS_LEN_W]),
          .charge_ct(tas_charge_ct[p]),
          .port_rst(csr_port_rst[p]),
          .shaper_ok(tas_shaper_ok[CLASS_LSB+:WTS_NUM_TC])
      );
    end
  endgenerate

  // Merge the discards for length of all ports. One dequeue is granted per
  // cycle, so at most one port reports a discard at the head in a cycle. The
  // late frames that the start control drops wait for a cycle without one.
  reg [NUM_PORTS*WTS_TC_W-1:0] drop_pend_tc_q;
  reg [NUM_PORTS-1:0] drop_serve;
  wire [NUM_PORTS-1:0] drop_want = drop_pend_q | tas_drop_valid;
  integer overrun_port;

  always @(*) begin
    tas_overrun_valid = |tas_sel_overrun_valid;
    tas_overrun_port = {WTS_PORT_W{1'b0}};
    tas_overrun_class = {WTS_TC_W{1'b0}};
    drop_serve = {NUM_PORTS{1'b0}};
    for (overrun_port = NUM_PORTS - 1; overrun_port >= 0; overrun_port = overrun_port - 1) begin
      if (tas_sel_overrun_valid[overrun_port]) begin
        tas_overrun_port  = overrun_port[WTS_PORT_W-1:0];
        tas_overrun_class = tas_sel_overrun_tc[overrun_port*WTS_TC_W+:WTS_TC_W];
      end
    end
    if (!(|tas_sel_overrun_valid)) begin
      for (overrun_port = NUM_PORTS - 1; overrun_port >= 0; overrun_port = overrun_port - 1) begin
        if (drop_want[overrun_port]) begin
          tas_overrun_valid = 1'b1;
          tas_overrun_port = overrun_port[WTS_PORT_W-1:0];
          tas_overrun_class = drop_pend_q[overrun_port] ?
              drop_pend_tc_q[overrun_port*WTS_TC_W+:WTS_TC_W] :
              tas_drop_tc[overrun_port*WTS_TC_W+:WTS_TC_W];
          drop_serve = {NUM_PORTS{1'b0}};
          drop_serve[overrun_port] = 1'b1;
        end
      end
    end
  end

  // Keep each drop until it is reported, unless its port enters reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_pend_q <= {NUM_PORTS{1'b0}};
      drop_pend_tc_q <= {NUM_PORTS * WTS_TC_W{1'b0}};
    end else begin
      for (overrun_port = 0; overrun_port < NUM_PORTS; overrun_port = overrun_port + 1) begin
        drop_pend_q[overrun_port] <= drop_want[overrun_port] && !drop_serve[overrun_port] &&
            !csr_port_rst[overrun_port];
        if (tas_drop_valid[overrun_port]) begin
          drop_pend_tc_q[overrun_port*WTS_TC_W+:WTS_TC_W] <=
              tas_drop_tc[overrun_port*WTS_TC_W+:WTS_TC_W];
        end
      end
    end
  end

  // Lead time as one ordered number, registered once for every port
  reg [WTS_TAS_TIME_W-1:0] tas_lead_q;
  reg tas_lead_step_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tas_lead_q <= {WTS_TAS_TIME_W{1'b0}};
      tas_lead_step_q <= 1'b0;
    end else begin
      tas_lead_step_q <= ptp_lead_step;
      tas_lead_q <= {
        ptp_lead_time[WTS_TIME_SEC_LSB+:WTS_TAS_SEC_W], ptp_lead_time[WTS_TIME_NS_LSB+:WTS_TAS_NS_W]
      };
    end
  end

  // Count whole nanoseconds of the lead time as one linear number. A wrap into
  // the next second adds 10^9, and a time step adds nothing.
  reg [WTS_TAS_NS_W-1:0] lin_ns_prev_q;
  reg [WTS_TAS_NS_W:0] lin_diff_q;
  reg lin_skip_q;
  reg [WTS_TAS_NS_W-1:0] lin_step_q;
  reg [WTS_TAS_LIN_W-1:0] lin_lead_q;
  reg [WTS_TAS_LIN_W-1:0] lin_delay_q[0:WTS_TAS_LIN_LEAD-1];
  wire [WTS_TAS_NS_W-1:0] lin_wrapped = lin_diff_q[WTS_TAS_NS_W-1:0] + WTS_TAS_NS_PER_SEC;
  wire [WTS_TAS_NS_W-1:0] lin_step = lin_diff_q[WTS_TAS_NS_W] ? lin_wrapped : lin_diff_q[WTS_TAS_NS_W-1:0];
  integer lin_stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lin_ns_prev_q <= {WTS_TAS_NS_W{1'b0}};
      lin_diff_q <= {(WTS_TAS_NS_W + 1) {1'b0}};
      lin_skip_q <= 1'b0;
      lin_step_q <= {WTS_TAS_NS_W{1'b0}};
      lin_lead_q <= {WTS_TAS_LIN_W{1'b0}};
      for (lin_stage = 0; lin_stage < WTS_TAS_LIN_LEAD; lin_stage = lin_stage + 1) begin
        lin_delay_q[lin_stage] <= {WTS_TAS_LIN_W{1'b0}};
      end
    end else begin
      lin_ns_prev_q <= tas_lead_q[WTS_TAS_NS_W-1:0];
      lin_diff_q <= {1'b0, tas_lead_q[WTS_TAS_NS_W-1:0]} - {1'b0, lin_ns_prev_q};
      lin_skip_q <= tas_lead_step_q;
      lin_step_q <= lin_skip_q ? {WTS_TAS_NS_W{1'b0}} : lin_step;
      lin_lead_q <= lin_lead_q + {{(WTS_TAS_LIN_W - WTS_TAS_NS_W) {1'b0}}, lin_step_q};
      lin_delay_q[0] <= lin_lead_q;
      for (lin_stage = 1; lin_stage < WTS_TAS_LIN_LEAD; lin_stage = lin_stage + 1) begin
        lin_delay_q[lin_stage] <= lin_delay_q[lin_stage-1];
      end
    end
  end

  // The count of ptp_time(c + 4) leads, and the count of ptp_time(c) is its
  // copy four cycles later
  assign tas_lead_lin = lin_lead_q;
  assign tas_time_lin = lin_delay_q[WTS_TAS_LIN_LEAD-1];

  // Take the advance of the distributed time in the cycle before for the held
  // counts. A larger advance than 15 ns saturates, which drains less and only
  // overstates.
  wire [WTS_TAS_LIN_W-1:0] tas_held_advance = tas_time_lin - tas_held_time_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tas_held_time_q <= {WTS_TAS_LIN_W{1'b0}};
      tas_held_step_q <= {WTS_TAS_HELD_STEP_W{1'b0}};
    end else begin
      tas_held_time_q <= tas_time_lin;
      tas_held_step_q <= (|tas_held_advance[WTS_TAS_LIN_W-1:WTS_TAS_HELD_STEP_W]) ?
          {WTS_TAS_HELD_STEP_W{1'b1}} : tas_held_advance[WTS_TAS_HELD_STEP_W-1:0];
    end
  end

  // Lead time as a schedule offset. A wrap of the nanoseconds into the next
  // second adds 10^9, so a step moves the offset by an arbitrary amount, which
  // is harmless because every port re-anchors its schedule after a step. The
  // sums with and without the wrap are formed in parallel.
  localparam [WTS_TAS_OFF_W-1:0] OFF_PER_SEC = {
    {(WTS_TAS_OFF_W - WTS_TAS_NS_W) {1'b0}}, WTS_TAS_NS_PER_SEC
  };
  reg [WTS_TAS_OFF_W-1:0] off_base_q;
  reg [WTS_TAS_OFF_W-1:0] off_base_next_q;
  reg [WTS_TAS_OFF_W-1:0] off_lead_q;
  wire [WTS_TAS_NS_W-1:0] off_early_ns = ptp_lead_time[WTS_TIME_NS_LSB+:WTS_TAS_NS_W];
  wire off_wrap = off_early_ns < tas_lead_q[WTS_TAS_NS_W-1:0];
  wire [WTS_TAS_OFF_W-1:0] off_early_wide = {{(WTS_TAS_OFF_W - WTS_TAS_NS_W) {1'b0}}, off_early_ns};
  wire [WTS_TAS_OFF_W-1:0] off_plain = off_base_q + off_early_wide;
  wire [WTS_TAS_OFF_W-1:0] off_wrapped = off_base_next_q + off_early_wide;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      off_base_q <= {WTS_TAS_OFF_W{1'b0}};
      off_base_next_q <= OFF_PER_SEC;
      off_lead_q <= {WTS_TAS_OFF_W{1'b0}};
    end else begin
      off_base_q <= off_wrap ? off_base_next_q : off_base_q;
      off_base_next_q <= off_base_q + OFF_PER_SEC;
      off_lead_q <= off_wrap ? off_wrapped : off_plain;
    end
  end

  // Offsets of the distributed time of the decision cycle, delayed to the
  // guard band's first stage
  reg [WTS_TAS_OFF_W-1:0] guard_off_s1;
  reg [WTS_TAS_OFF_W-1:0] guard_off_s2;
  reg [WTS_TAS_OFF_W-1:0] guard_off_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      guard_off_s1 <= {WTS_TAS_OFF_W{1'b0}};
      guard_off_s2 <= {WTS_TAS_OFF_W{1'b0}};
      guard_off_s3 <= {WTS_TAS_OFF_W{1'b0}};
    end else begin
      guard_off_s1 <= off_lead_q;
      guard_off_s2 <= guard_off_s1;
      guard_off_s3 <= guard_off_s2;
    end
  end

  // Per-port gate control
  wire [NUM_PORTS-1:0] admin_enable;
  wire [NUM_PORTS*WTS_NUM_TC-1:0] admin_gates;
  wire [NUM_PORTS*WTS_TAS_LIST_LEN_W-1:0] admin_len;
  wire [NUM_PORTS*WTS_TAS_INTERVAL_W-1:0] admin_cycle;
  wire [NUM_PORTS*WTS_TAS_INTERVAL_W-1:0] admin_ext;
  wire [NUM_PORTS*WTS_TAS_TIME_W-1:0] admin_base;
  wire [NUM_PORTS-1:0] change_req;
  wire [NUM_PORTS-1:0] tbl_valid;
  wire tbl_write;
  wire tbl_oper;
  wire [WTS_TAS_ENTRY_INDEX_W-1:0] tbl_entry;
  wire [WTS_TAS_WORD_W-1:0] tbl_wdata;
  wire [NUM_PORTS-1:0] port_tbl_done;
  wire [NUM_PORTS*WTS_TAS_WORD_W-1:0] port_tbl_rdata;
  wire [NUM_PORTS*WTS_TBL_STATUS_W-1:0] port_tbl_status;
  wire [NUM_PORTS*WTS_TAS_STATUS_W-1:0] port_status;
  wire [NUM_PORTS*WTS_TAS_LIST_LEN_W-1:0] port_oper_len;
  wire [NUM_PORTS*WTS_TAS_INTERVAL_W-1:0] port_oper_cycle;
  wire [NUM_PORTS*WTS_TAS_INTERVAL_W-1:0] port_oper_ext;
  wire [NUM_PORTS*WTS_TAS_TIME_W-1:0] port_oper_base;
  wire [NUM_PORTS*WTS_TAS_TIME_W-1:0] port_change_time;
  wire [NUM_PORTS*WTS_TAS_COUNT_W-1:0] port_change_errors;
  wire [NUM_PORTS-1:0] port_init_done;
  wire [NUM_PORTS-1:0] port_irq_change;
  wire [NUM_PORTS-1:0] port_irq_error;
  wire [NUM_PORTS-1:0] job_req;
  wire [NUM_PORTS*WTS_TAS_TIME_W-1:0] job_request;
  wire [NUM_PORTS*WTS_TAS_TIME_W-1:0] job_base;
  wire [NUM_PORTS*WTS_TAS_INTERVAL_W-1:0] job_cycle;
  wire [NUM_PORTS*WTS_TAS_INTERVAL_W-1:0] job_ext;

  // Shared divider
  wire div_ready;
  wire div_result_valid;
  wire [WTS_TAS_TIME_W-1:0] div_result_change;
  wire [WTS_TAS_TIME_W-1:0] div_result_skip;
  wire div_result_past;
  wire [NUM_PORTS-1:0] div_grant;
  wire [PORT_INDEX_W-1:0] div_grant_index;
  wire div_take = div_ready && (|job_req);
  reg [PORT_INDEX_W-1:0] div_port_q;

  generate
    for (p = 0; p < NUM_PORTS; p = p + 1) begin : g_gcl
      wts_tas_gcl u_gcl (
          .clk(clk),
          .rst_n(rst_n),
          .lead_time(tas_lead_q),
          .lead_off(off_lead_q),
          .lead_off_prev(guard_off_s1),
          .lead_step(tas_lead_step_q),
          .guard_off(guard_off_s3),
          .admin_enable(admin_enable[p]),
          .admin_gates(admin_gates[p*WTS_NUM_TC+:WTS_NUM_TC]),
          .admin_len(admin_len[p*WTS_TAS_LIST_LEN_W+:WTS_TAS_LIST_LEN_W]),
          .admin_cycle(admin_cycle[p*WTS_TAS_INTERVAL_W+:WTS_TAS_INTERVAL_W]),
          .admin_ext(admin_ext[p*WTS_TAS_INTERVAL_W+:WTS_TAS_INTERVAL_W]),
          .admin_base(admin_base[p*WTS_TAS_TIME_W+:WTS_TAS_TIME_W]),
          .change_req(change_req[p]),
          .hold_advance(csr_port_hold_advance[p*WTS_TAS_ADVANCE_W+:WTS_TAS_ADVANCE_W]),
          .release_advance(csr_port_release_advance[p*WTS_TAS_ADVANCE_W+:WTS_TAS_ADVANCE_W]),
          .job_req(job_req[p]),
          .job_request(job_request[p*WTS_TAS_TIME_W+:WTS_TAS_TIME_W]),
          .job_base(job_base[p*WTS_TAS_TIME_W+:WTS_TAS_TIME_W]),
          .job_cycle(job_cycle[p*WTS_TAS_INTERVAL_W+:WTS_TAS_INTERVAL_W]),
          .job_ext(job_ext[p*WTS_TAS_INTERVAL_W+:WTS_TAS_INTERVAL_W]),
          .job_taken(div_take && div_grant[p]),
          .result_valid(div_result_valid && (div_port_q == p[PORT_INDEX_W-1:0])),
          .result_change(div_result_change),
          .result_skip(div_result_skip),
          .result_past(div_result_past),
          .tbl_valid(tbl_valid[p]),
          .tbl_write(tbl_write),
          .tbl_oper(tbl_oper),
          .tbl_entry(tbl_entry),
          .tbl_wdata(tbl_wdata),
          .tbl_done(port_tbl_done[p]),
          .tbl_rdata(port_tbl_rdata[p*WTS_TAS_WORD_W+:WTS_TAS_WORD_W]),
          .tbl_status(port_tbl_status[p*WTS_TBL_STATUS_W+:WTS_TBL_STATUS_W]),
          .gate_state(tas_gate_open[p*WTS_NUM_TC+:WTS_NUM_TC]),
          .gate_ahead(tas_gate_ahead[p*WTS_NUM_TC+:WTS_NUM_TC]),
          .gate_hold(tas_hold[p]),
          .guard_on(tas_guard_on[p]),
          .never_close(tas_never_close[p*WTS_NUM_TC+:WTS_NUM_TC]),
          .oper_window(tas_oper_window[p*WTS_NUM_TC*WTS_TAS_WINDOW_W+:WTS_NUM_TC*WTS_TAS_WINDOW_W]),
          .close_valid(tas_close_valid[p]),
          .close_report(tas_close_report[p*WTS_NUM_TC*WTS_TAS_REPORT_W+:WTS_NUM_TC*WTS_TAS_REPORT_W]),
          .next_valid(tas_next_valid[p]),
          .next_ns(tas_next_ns[p*WTS_TAS_NS_W+:WTS_TAS_NS_W]),
          .next_gates(tas_event_gates[p*WTS_NUM_TC+:WTS_NUM_TC]),
          .irq_change(port_irq_change[p]),
          .irq_error(port_irq_error[p]),
          .status(port_status[p*WTS_TAS_STATUS_W+:WTS_TAS_STATUS_W]),
          .oper_len(port_oper_len[p*WTS_TAS_LIST_LEN_W+:WTS_TAS_LIST_LEN_W]),
          .oper_cycle(port_oper_cycle[p*WTS_TAS_INTERVAL_W+:WTS_TAS_INTERVAL_W]),
          .oper_ext(port_oper_ext[p*WTS_TAS_INTERVAL_W+:WTS_TAS_INTERVAL_W]),
          .oper_base(port_oper_base[p*WTS_TAS_TIME_W+:WTS_TAS_TIME_W]),
          .change_time(port_change_time[p*WTS_TAS_TIME_W+:WTS_TAS_TIME_W]),
          .change_errors(port_change_errors[p*WTS_TAS_COUNT_W+:WTS_TAS_COUNT_W]),
          .init_done(port_init_done[p])
      );

      wts_tas_guard u_guard (
          .clk(clk),
          .rst_n(rst_n),
          .now_off(guard_off_s3[WTS_TAS_CLOSE_W-1:0]),
          .speed(csr_port_speed[p*WTS_SPEED_W+:WTS_SPEED_W]),
          .guard_on(tas_guard_on[p]),
          .never_close(tas_never_close[p*WTS_NUM_TC+:WTS_NUM_TC]),
          .close_valid(tas_close_valid[p]),
          .close_report(tas_close_report[p*WTS_NUM_TC*WTS_TAS_REPORT_W+:WTS_NUM_TC*WTS_TAS_REPORT_W]),
          .guard_active(tas_guard_active[p]),
          .room_ok(tas_guard_room_ok[p*WTS_NUM_TC+:WTS_NUM_TC]),
          .room_limit(tas_guard_limit[p*WTS_NUM_TC*WTS_TAS_ROOM_W+:WTS_NUM_TC*WTS_TAS_ROOM_W])
      );
    end
  endgenerate

  wts_rr_arb #(
      .N(NUM_PORTS)
  ) u_div_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(job_req),
      .advance(div_take),
      .grant(div_grant),
      .grant_index(div_grant_index)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      div_port_q <= {PORT_INDEX_W{1'b0}};
    end else if (div_take) begin
      div_port_q <= div_grant_index;
    end
  end

  wts_tas_div u_div (
      .clk(clk),
      .rst_n(rst_n),
      .job_valid(div_take),
      .job_ready(div_ready),
      .job_request(job_request[div_grant_index*WTS_TAS_TIME_W+:WTS_TAS_TIME_W]),
      .job_base(job_base[div_grant_index*WTS_TAS_TIME_W+:WTS_TAS_TIME_W]),
      .job_cycle(job_cycle[div_grant_index*WTS_TAS_INTERVAL_W+:WTS_TAS_INTERVAL_W]),
      .job_ext(job_ext[div_grant_index*WTS_TAS_INTERVAL_W+:WTS_TAS_INTERVAL_W]),
      .result_valid(div_result_valid),
      .result_change(div_result_change),
      .result_skip(div_result_skip),
      .result_past(div_result_past)
  );

  wts_tas_regs #(
      .NUM_PORTS(NUM_PORTS)
  ) u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .csr_reg_valid(csr_reg_valid),
      .csr_reg_write(csr_reg_write),
      .csr_reg_addr(csr_reg_addr),
      .csr_reg_wdata(csr_reg_wdata),
      .csr_reg_sel(csr_reg_sel),
      .csr_tbl_valid(csr_tbl_valid),
      .csr_tbl_id(csr_tbl_id),
      .csr_tbl_op(csr_tbl_op),
      .csr_tbl_index(csr_tbl_index),
      .csr_tbl_wdata(csr_tbl_wdata),
      .oper_gate_state(tas_gate_open),
      .port_status(port_status),
      .port_oper_len(port_oper_len),
      .port_oper_cycle(port_oper_cycle),
      .port_oper_ext(port_oper_ext),
      .port_oper_base(port_oper_base),
      .port_change_time(port_change_time),
      .port_change_errors(port_change_errors),
      .port_late_frames(tas_late_count),
      .port_oper_max_sdu(tas_oper_max_sdu),
      .port_init_done(&port_init_done),
      .port_tbl_done(port_tbl_done),
      .port_tbl_rdata(port_tbl_rdata),
      .port_tbl_status(port_tbl_status),
      .admin_enable(admin_enable),
      .admin_gates(admin_gates),
      .admin_len(admin_len),
      .admin_cycle(admin_cycle),
      .admin_ext(admin_ext),
      .admin_base(admin_base),
      .change_req(change_req),
      .tbl_valid(tbl_valid),
      .tbl_write(tbl_write),
      .tbl_oper(tbl_oper),
      .tbl_entry(tbl_entry),
      .tbl_wdata(tbl_wdata),
      .tas_reg_ack(tas_reg_ack),
      .tas_reg_rdata(tas_reg_rdata),
      .tas_reg_err(tas_reg_err),
      .tas_tbl_ack(tas_tbl_ack),
      .tas_tbl_rdata(tas_tbl_rdata),
      .tas_tbl_status(tas_tbl_status)
  );

  // Init is done when every list RAM is cleared
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tas_init_done_q <= 1'b0;
    end else begin
      tas_init_done_q <= &port_init_done;
    end
  end

  assign tas_gate_state = tas_gate_open;
  assign tas_gate_hold  = tas_hold;
  assign tas_init_done  = tas_init_done_q;
  assign tas_irq_change = |port_irq_change;
  assign tas_irq_error  = |port_irq_error;

endmodule

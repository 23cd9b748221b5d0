// Stream gate sequencer

module wts_psfp_gate (
    clk,
    rst_n,
    ptp_time,
    ptp_lead_time,
    ptp_lead_step,
    gate_reg_valid,
    csr_reg_write,
    csr_reg_addr,
    csr_reg_wdata,
    gate_reg_ack,
    gate_reg_rdata,
    gate_reg_err,
    gate_tbl_valid,
    csr_tbl_op,
    csr_tbl_index,
    csr_tbl_wdata,
    gate_tbl_ack,
    gate_tbl_rdata,
    gate_tbl_status,
    gate_state,
    gate_latched,
    gate_restart,
    gate_restart_octets,
    gate_init_done
);

  `include "wts_defs.vh"
  `include "wts_regs.vh"
  `include "wts_psfp.vh"

  localparam integer GATES = WTS_NUM_SGATES;
  localparam integer TW = WTS_SGATE_TIME_W;
  localparam integer NSW = WTS_SGATE_NS_W;
  localparam integer SECW = WTS_SGATE_SEC_W;
  localparam integer LOW_W = WTS_SGATE_SEC_LOW_W;
  localparam integer NEXT_W = WTS_SGATE_NEXT_W;
  localparam [5:0] LAST_REG = WTS_SGATE_REG_STATUS;

  input wire clk;
  input wire rst_n;
  input wire [WTS_TIME_W-1:0] ptp_time;
  input wire [WTS_TIME_W-1:0] ptp_lead_time;
  input wire ptp_lead_step;
  input wire gate_reg_valid;
  input wire csr_reg_write;
  input wire [WTS_AXI_ADDR_W-1:0] csr_reg_addr;
  input wire [WTS_AXI_DATA_W-1:0] csr_reg_wdata;
  output reg gate_reg_ack;
  output reg [WTS_AXI_DATA_W-1:0] gate_reg_rdata;
  output reg gate_reg_err;
  input wire gate_tbl_valid;
  input wire [WTS_TBL_OP_W-1:0] csr_tbl_op;
  input wire [WTS_TBL_INDEX_W-1:0] csr_tbl_index;
  input wire [WTS_TBL_DATA_W-1:0] csr_tbl_wdata;
  output reg gate_tbl_ack;
  output reg [WTS_TBL_DATA_W-1:0] gate_tbl_rdata;
  output reg [WTS_TBL_STATUS_W-1:0] gate_tbl_status;
  output wire [GATES*WTS_SGATE_STATE_W-1:0] gate_state;
  input wire [GATES-1:0] gate_latched;
  output reg [GATES-1:0] gate_restart;
  output reg [GATES*WTS_SGATE_OCTETS_W-1:0] gate_restart_octets;
  output wire gate_init_done;

  // Per-gate event registers. A far event waits for a reload before it can fire.
  reg [NEXT_W-1:0] next_time[0:GATES-1];
  reg [GATES-1:0] far_q;
  reg [GATES-1:0] reload_req;
  reg [WTS_SGATE_STATE_W-1:0] next_state[0:GATES-1];
  reg [WTS_SGATE_STATE_W-1:0] state_q[0:GATES-1];
  reg [WTS_SGATE_OCTETS_W-1:0] next_octets[0:GATES-1];
  reg [GATES-1:0] next_valid;
  reg [GATES-1:0] fire_q;
  reg [GATES-1:0] refill_req;
  reg [GATES-1:0] copy_req;
  reg [GATES-1:0] bank_q;
  reg [GATES-1:0] step_req;
  reg [GATES-1:0] hold_q;

  genvar gi;
  generate
    for (gi = 0; gi < GATES; gi = gi + 1) begin : g_out
      assign gate_state[gi*WTS_SGATE_STATE_W+:WTS_SGATE_STATE_W] = state_q[gi];
    end
  endgenerate

  // Event compare against the distributed time, fraction ignored
  wire [LOW_W-1:0] now_sec_low = ptp_time[WTS_TIME_SEC_LSB+:LOW_W];
  wire [NSW-1:0] now_ns = ptp_time[WTS_TIME_NS_LSB+:NSW];
  reg [GATES-1:0] fire;
  integer k;

  // An event within 4 s of the time base is reached once its seconds lie
  // behind, or they match and its nanoseconds are reached
  function event_reached;
    input [NEXT_W-1:0] next;
    input [LOW_W-1:0] sec_low;
    input [NSW-1:0] ns;
    reg [LOW_W-1:0] sec_behind;
    begin
      sec_behind = sec_low - next[NSW+:LOW_W];
      if (sec_behind == {LOW_W{1'b0}}) begin
        event_reached = (ns >= next[NSW-1:0]);
      end else begin
        event_reached = !sec_behind[LOW_W-1];
      end
    end
  endfunction

  // Seconds of the time base, registered, for the full time of an event and
  // the far check
  reg [ SECW-1:0] now_sec_q;
  reg [LOW_W-1:0] now_sec_prev_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_sec_q <= {SECW{1'b0}};
      now_sec_prev_q <= {LOW_W{1'b0}};
    end else begin
      now_sec_q <= ptp_time[WTS_TIME_SEC_LSB+:SECW];
      now_sec_prev_q <= now_sec_q[LOW_W-1:0];
    end
  end

  wire sec_tick = (now_sec_q[LOW_W-1:0] != now_sec_prev_q);

  wire unused_time = &{
    1'b0,
    ptp_time[WTS_TIME_NS_LSB+NSW+:2],
    ptp_time[WTS_TIME_FRAC_W-1:0],
    ptp_lead_time[WTS_TIME_NS_LSB+NSW+:2],
    ptp_lead_time[WTS_TIME_FRAC_W-1:0]
  };

  // Delay the signalled step to the cycle before and the cycle of ptp_time
  reg [WTS_PTP_LEAD-1:0] step_line_q;
  reg [TW-1:0] step_time;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_line_q <= {WTS_PTP_LEAD{1'b0}};
    end else begin
      step_line_q <= {step_line_q[WTS_PTP_LEAD-2:0], ptp_lead_step};
    end
  end

  wire step_next = step_line_q[WTS_PTP_LEAD-2];
  wire step_seen = step_line_q[WTS_PTP_LEAD-1];

  // Keep the lead time of the step cycle as the request time of the re-anchor
  always @(posedge clk) begin
    if (step_seen) begin
      step_time <= {
        ptp_lead_time[WTS_TIME_SEC_LSB+:WTS_SGATE_SEC_W], ptp_lead_time[WTS_TIME_NS_LSB+:NSW]
      };
    end
  end

  // A held gate waits for its re-anchor and fires nothing
  always @(*) begin
    for (k = 0; k < GATES; k = k + 1) begin
      fire[k] = next_valid[k] && !hold_q[k] && !far_q[k] &&
          event_reached(next_time[k], now_sec_low, now_ns);
    end
  end

  // Request capture
  reg reg_pending;
  reg reg_write;
  reg [WTS_AXI_ADDR_W-1:0] reg_addr;
  reg [WTS_AXI_DATA_W-1:0] reg_wdata;
  reg [TW-1:0] reg_request_time;
  reg tbl_pending;
  reg [WTS_TBL_OP_W-1:0] tbl_op;
  reg [WTS_TBL_INDEX_W-1:0] tbl_index;
  reg [WTS_TBL_DATA_W-1:0] tbl_wdata;

  wire [WTS_SGATE_W-1:0] reg_gate = reg_addr[WTS_SGATE_STRIDE_SHIFT+:WTS_SGATE_W];
  wire [5:0] reg_offset = reg_addr[5:0];
  wire reg_mapped = (reg_addr[15:12] == 4'd0) && (reg_offset[1:0] == 2'd0) &&
      (reg_offset <= LAST_REG);
  wire [WTS_SGATE_W-1:0] tbl_gate = tbl_index[WTS_SGATE_ENTRY_W+:WTS_SGATE_W];
  wire [WTS_SGATE_ENTRY_W-1:0] tbl_entry = tbl_index[WTS_SGATE_ENTRY_W-1:0];
  wire tbl_oper = tbl_index[WTS_SGATE_TBL_OPER_BIT];
  wire tbl_index_ok = (tbl_index[WTS_SGATE_TBL_OPER_BIT-1:WTS_SGATE_ENTRY_W+WTS_SGATE_W] == 0);
  wire unused_request = &{
    1'b0,
    reg_addr[WTS_AXI_ADDR_W-1:16],
    tbl_wdata[WTS_TBL_DATA_W-1:WTS_SGATE_T_OCTETS_LSB+WTS_SGATE_OCTETS_W],
    tbl_wdata[WTS_SGATE_T_INTERVAL_LSB-1:WTS_SGATE_STATE_W]
  };
  wire tbl_op_ok = (tbl_op == WTS_TBL_OP_READ) || ((tbl_op == WTS_TBL_OP_WRITE) && !tbl_oper);

  // Engine
  reg [2:0] eng_state;
  reg [WTS_SGATE_JOB_W-1:0] eng_job;
  reg [WTS_SGATE_W-1:0] eng_gate;
  reg [WTS_SGATE_C_W-1:0] eng_word;
  reg [TW-1:0] eng_time;
  reg [TW-1:0] eng_event;
  reg eng_reload;
  reg [1:0] eng_kind;
  reg eng_load;
  reg eng_err;
  reg [WTS_AXI_DATA_W-1:0] eng_rdata;
  reg [WTS_SGATE_ENTRY_W-1:0] copy_entry;

  // Lowest requesting gate
  reg [WTS_SGATE_W-1:0] refill_gate;
  reg [WTS_SGATE_W-1:0] copy_lowest;
  reg [WTS_SGATE_W-1:0] step_gate;
  reg [WTS_SGATE_W-1:0] copy_current;
  integer j;

  always @(*) begin
    refill_gate = {WTS_SGATE_W{1'b0}};
    copy_lowest = {WTS_SGATE_W{1'b0}};
    step_gate   = {WTS_SGATE_W{1'b0}};
    for (j = GATES - 1; j >= 0; j = j - 1) begin
      if (refill_req[j]) refill_gate = j[WTS_SGATE_W-1:0];
      if (copy_req[j]) copy_lowest = j[WTS_SGATE_W-1:0];
      if (step_req[j] || reload_req[j]) step_gate = j[WTS_SGATE_W-1:0];
    end
  end

  // Finish a copy-back once started, because the entry counter is shared
  wire [WTS_SGATE_W-1:0] copy_gate = (copy_entry != {WTS_SGATE_ENTRY_W{1'b0}}) ? copy_current :
      copy_lowest;

  wire eng_idle = gate_init_done && (eng_state == WTS_SGATE_ENG_IDLE);
  wire pick_refill = eng_idle && (|refill_req);
  wire pick_step = eng_idle && !pick_refill && (|(step_req | reload_req));
  wire pick_reg = eng_idle && !pick_refill && !pick_step && reg_pending && reg_mapped &&
      !copy_req[reg_gate];
  wire pick_copy = eng_idle && !pick_refill && !pick_step && !pick_reg && (|copy_req);
  wire pick_table = eng_idle && !pick_refill && !pick_step && !pick_reg && !pick_copy &&
      tbl_pending && tbl_index_ok && tbl_op_ok && !copy_req[tbl_gate];
  wire [WTS_SGATE_W-1:0] pick_gate = pick_refill ? refill_gate : pick_step ? step_gate :
      pick_reg ? reg_gate : tbl_gate;

  // Context fields of the job, with a switch applied when the fired event was one
  wire word_running = eng_word[WTS_SGATE_C_RUNNING_LSB];
  wire word_pending = eng_word[WTS_SGATE_C_PENDING_LSB];
  wire word_known = eng_word[WTS_SGATE_C_KNOWN_LSB];
  wire [1:0] word_kind = eng_word[WTS_SGATE_C_KIND_LSB+:WTS_SGATE_KIND_W];
  wire [TW-1:0] word_change = eng_word[WTS_SGATE_C_CHANGE_LSB+:TW];
  wire [TW-1:0] word_base = eng_word[WTS_SGATE_C_ADMIN_BASE_LSB+:TW];
  wire [WTS_SGATE_LEN_W-1:0] admin_len = eng_word[WTS_SGATE_C_ADMIN_LEN_LSB+:WTS_SGATE_LEN_W];
  wire [NSW-1:0] admin_cycle = eng_word[WTS_SGATE_C_ADMIN_CYCLE_LSB+:NSW];
  wire [WTS_SGATE_ENTRY_W-1:0] word_index = eng_word[WTS_SGATE_C_INDEX_LSB+:WTS_SGATE_ENTRY_W];
  wire [WTS_SGATE_LEN_W-1:0] next_index = {1'b0, word_index} + 1'b1;

  // List RAM port
  reg list_en;
  reg list_we;
  reg [WTS_SGATE_LIST_ADDR_W-1:0] list_addr;
  reg [WTS_SGATE_WORD_W-1:0] list_wdata;
  wire [WTS_SGATE_WORD_W-1:0] list_rdata;
  wire [WTS_SGATE_STATE_W-1:0] list_state = list_rdata[WTS_SGATE_STATE_W-1:0];
  wire [NSW-1:0] list_interval = list_rdata[WTS_SGATE_STATE_W+:NSW];
  wire [WTS_SGATE_OCTETS_W-1:0] list_octets =
      list_rdata[WTS_SGATE_WORD_OCTETS_LSB+:WTS_SGATE_OCTETS_W];

  // Context RAM port
  reg ctx_en;
  reg ctx_we;
  reg [WTS_SGATE_W-1:0] ctx_addr;
  reg [WTS_SGATE_C_W-1:0] ctx_wdata;
  wire [WTS_SGATE_C_W-1:0] ctx_rdata;

  // Event time operands, straight from the context RAM
  wire refill_job = (eng_job == WTS_SGATE_JOB_REFILL);
  wire step_job = (eng_job == WTS_SGATE_JOB_STEP);
  wire ctx_switch = (ctx_rdata[WTS_SGATE_C_KIND_LSB+:WTS_SGATE_KIND_W] == WTS_SGATE_KIND_SWITCH) &&
      ctx_rdata[WTS_SGATE_C_PENDING_LSB];
  wire [NSW-1:0] ctx_interval = ctx_rdata[WTS_SGATE_C_INTERVAL_LSB+:NSW];
  wire [NSW-1:0] ctx_step = (ctx_interval < WTS_SGATE_MIN_INTERVAL) ? WTS_SGATE_MIN_INTERVAL :
      ctx_interval;
  wire [NSW-1:0] next_delta = refill_job ? ctx_step : {NSW{1'b0}};
  wire [TW-1:0] end_base = step_job ? step_time : !refill_job ? reg_request_time :
      ctx_switch ? ctx_rdata[WTS_SGATE_C_CHANGE_LSB+:TW] : ctx_rdata[WTS_SGATE_C_START_LSB+:TW];
  wire [NSW-1:0] end_delta = !refill_job ? WTS_SGATE_SETUP_NS :
      ctx_switch ? ctx_rdata[WTS_SGATE_C_ADMIN_CYCLE_LSB+:NSW] :
      ctx_rdata[WTS_SGATE_C_OPER_CYCLE_LSB+:NSW];

  // Next entry time and cycle end, and both plus the minimum interval. The
  // nanoseconds are added in the context cycle, so every value is ready when
  // the job reaches the decide state.
  wire [TW-1:0] eng_next;
  wire [TW-1:0] eng_end;
  wire [TW-1:0] eng_next_min;
  wire [TW-1:0] eng_end_min;

  // Full time of the picked gate's event, which lies within 4 s of the time
  // base unless it is far
  wire [LOW_W-1:0] eng_sec_apart = eng_time[NSW+:LOW_W] - now_sec_q[LOW_W-1:0];
  wire [TW-1:0] eng_full = {
    now_sec_q + {{(SECW - LOW_W) {eng_sec_apart[LOW_W-1]}}, eng_sec_apart}, eng_time[NSW-1:0]
  };

  // Far check of a loaded event
  wire [SECW-1:0] event_ahead = eng_event[NSW+:SECW] - now_sec_q;
  wire event_far = !event_ahead[SECW-1] && (event_ahead >= WTS_SGATE_FAR_SEC);

  wts_psfp_gate_time u_time (
      .clk(clk),
      .time_add_ns(eng_state == WTS_SGATE_ENG_CONTEXT),
      .time_add_carry(eng_state == WTS_SGATE_ENG_ADD),
      .time_add_min(eng_state == WTS_SGATE_ENG_ADD_MIN),
      .next_base(eng_full),
      .next_delta(next_delta),
      .end_base(end_base),
      .end_delta(end_delta),
      .time_next(eng_next),
      .time_end(eng_end),
      .time_next_min(eng_next_min),
      .time_end_min(eng_end_min)
  );

  // Job decisions
  wire change_known = word_pending && word_known;
  wire entry_ok = (next_index < eng_word[WTS_SGATE_C_OPER_LEN_LSB+:WTS_SGATE_LEN_W]) &&
      (eng_next_min <= eng_end) && (!change_known || (eng_next_min <= word_change));
  wire switch_known = change_known && ((word_change <= eng_end) || (eng_end_min > word_change));
  wire switch_boundary = word_pending && !word_known && (eng_end >= word_change);
  wire ctrl_write = reg_write && (reg_offset == WTS_SGATE_REG_CTRL);
  wire change_refused = word_pending || (admin_len == 0) ||
      (admin_len > WTS_SGATE_ENTRIES[WTS_SGATE_LEN_W-1:0]) ||
      (admin_cycle < WTS_SGATE_MIN_INTERVAL);
  wire change_request = ctrl_write && reg_wdata[WTS_SGATE_CTRL_ENABLE] &&
      reg_wdata[WTS_SGATE_CTRL_CONFIG_CHANGE];
  wire base_ahead = (word_base >= eng_end);
  wire [TW-1:0] change_time = base_ahead ? word_base : eng_end;
  wire change_fixed = base_ahead || !word_running;
  wire replace_known = !word_running || (eng_next_min > change_time);
  wire replace_boundary = (word_kind == WTS_SGATE_KIND_CYCLE) && (eng_time >= eng_end);

  // Register view of the context word, a closed latch clears the open bit
  wire [WTS_SGATE_STATE_W-1:0] oper_shown = state_q[eng_gate] &
      ~{{(WTS_SGATE_STATE_W - 1) {1'b0}}, gate_latched[eng_gate]};
  wire [WTS_AXI_DATA_W-1:0] read_value;
  wire [WTS_SGATE_C_W-1:0] written_word;

  wts_psfp_gate_regs u_regs (
      .reg_write(reg_write),
      .reg_offset(reg_offset),
      .reg_wdata(reg_wdata),
      .eng_word(eng_word),
      .oper_state(oper_shown),
      .copy_back(copy_req[eng_gate]),
      .read_value(read_value),
      .written_word(written_word)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_state <= WTS_SGATE_ENG_IDLE;
      eng_job <= WTS_SGATE_JOB_REFILL;
      eng_gate <= {WTS_SGATE_W{1'b0}};
      eng_load <= 1'b0;
      eng_err <= 1'b0;
      copy_entry <= {WTS_SGATE_ENTRY_W{1'b0}};
      copy_current <= {WTS_SGATE_W{1'b0}};
      refill_req <= {GATES{1'b0}};
      copy_req <= {GATES{1'b0}};
      bank_q <= {GATES{1'b0}};
      step_req <= {GATES{1'b0}};
      reload_req <= {GATES{1'b0}};
      far_q <= {GATES{1'b0}};
      eng_reload <= 1'b0;
      hold_q <= {GATES{1'b0}};
      next_valid <= {GATES{1'b0}};
      fire_q <= {GATES{1'b0}};
      reg_pending <= 1'b0;
      tbl_pending <= 1'b0;
      gate_reg_ack <= 1'b0;
      gate_reg_err <= 1'b0;
      gate_reg_rdata <= {WTS_AXI_DATA_W{1'b0}};
      gate_tbl_ack <= 1'b0;
      gate_tbl_status <= WTS_TBL_OK;
      eng_word <= {WTS_SGATE_C_W{1'b0}};
      eng_time <= {TW{1'b0}};
      eng_event <= {TW{1'b0}};
      eng_kind <= WTS_SGATE_KIND_ENTRY;
      eng_rdata <= {WTS_AXI_DATA_W{1'b0}};
      for (k = 0; k < GATES; k = k + 1) begin
        state_q[k] <= WTS_SGATE_STATE_RESET;
        next_state[k] <= WTS_SGATE_STATE_RESET;
        next_octets[k] <= {WTS_SGATE_OCTETS_W{1'b0}};
        next_time[k] <= {NEXT_W{1'b0}};
      end
    end else begin
      gate_reg_ack <= 1'b0;
      gate_tbl_ack <= 1'b0;

      // Fire the gates whose event time is reached, and reload the far ones
      // whose seconds come near
      fire_q <= fire;
      for (k = 0; k < GATES; k = k + 1) begin
        if (sec_tick && far_q[k] &&
            (next_time[k][NSW+:LOW_W] - now_sec_q[LOW_W-1:0] == WTS_SGATE_RELOAD_SEC)) begin
          reload_req[k] <= 1'b1;
        end
      end
      next_valid <= next_valid & ~fire;
      refill_req <= refill_req | fire;
      for (k = 0; k < GATES; k = k + 1) begin
        if (fire_q[k]) begin
          state_q[k] <= next_state[k];
        end
      end

      // Take requests
      if (gate_reg_valid) begin
        reg_pending <= 1'b1;
      end
      if (gate_tbl_valid) begin
        tbl_pending <= 1'b1;
      end

      // Answer unmapped registers and bad table requests at once
      if (reg_pending && !reg_mapped) begin
        reg_pending <= 1'b0;
        gate_reg_ack <= 1'b1;
        gate_reg_err <= 1'b1;
        gate_reg_rdata <= {WTS_AXI_DATA_W{1'b0}};
      end
      if (tbl_pending && gate_init_done && !(tbl_index_ok && tbl_op_ok)) begin
        tbl_pending <= 1'b0;
        gate_tbl_ack <= 1'b1;
        gate_tbl_status <= tbl_index_ok ? WTS_TBL_BAD_OP : WTS_TBL_BAD_INDEX;
      end

      case (eng_state)
        WTS_SGATE_ENG_IDLE: begin
          eng_load <= 1'b0;
          eng_err  <= 1'b0;
          if (pick_refill) begin
            eng_job <= WTS_SGATE_JOB_REFILL;
            eng_gate <= refill_gate;
            eng_time <= {{(TW - NEXT_W) {1'b0}}, next_time[refill_gate]};
            refill_req[refill_gate] <= 1'b0;
            eng_state <= WTS_SGATE_ENG_CONTEXT;
          end else if (pick_step) begin
            eng_job <= WTS_SGATE_JOB_STEP;
            eng_gate <= step_gate;
            eng_time <= {{(TW - NEXT_W) {1'b0}}, next_time[step_gate]};
            eng_reload <= !step_req[step_gate];
            step_req[step_gate] <= 1'b0;
            reload_req[step_gate] <= 1'b0;
            eng_state <= WTS_SGATE_ENG_CONTEXT;
          end else if (pick_reg) begin
            eng_job   <= WTS_SGATE_JOB_REG;
            eng_gate  <= reg_gate;
            eng_time  <= {{(TW - NEXT_W) {1'b0}}, next_time[reg_gate]};
            eng_state <= WTS_SGATE_ENG_CONTEXT;
          end else if (pick_copy) begin
            eng_job <= WTS_SGATE_JOB_COPY;
            eng_gate <= copy_gate;
            copy_current <= copy_gate;
            eng_state <= WTS_SGATE_ENG_COPY;
          end else if (pick_table) begin
            eng_job   <= WTS_SGATE_JOB_TABLE;
            eng_gate  <= tbl_gate;
            eng_state <= WTS_SGATE_ENG_CONTEXT;
          end
        end

        WTS_SGATE_ENG_CONTEXT: begin
          eng_word  <= ctx_rdata;
          eng_time  <= eng_full;
          eng_state <= (eng_job == WTS_SGATE_JOB_TABLE) ? WTS_SGATE_ENG_TABLE : WTS_SGATE_ENG_ADD;
        end

        // Apply a fired switch while the event times form
        WTS_SGATE_ENG_ADD: begin
          if (refill_job && word_kind == WTS_SGATE_KIND_SWITCH && word_pending) begin
            eng_word[WTS_SGATE_C_START_LSB+:TW] <= word_change;
            eng_word[WTS_SGATE_C_INDEX_LSB+:WTS_SGATE_ENTRY_W] <= {WTS_SGATE_ENTRY_W{1'b0}};
            eng_word[WTS_SGATE_C_OPER_LEN_LSB+:WTS_SGATE_LEN_W] <= admin_len;
            eng_word[WTS_SGATE_C_OPER_CYCLE_LSB+:NSW] <= admin_cycle;
            eng_word[WTS_SGATE_C_RUNNING_LSB] <= 1'b1;
            eng_word[WTS_SGATE_C_PENDING_LSB] <= 1'b0;
            eng_word[WTS_SGATE_C_KNOWN_LSB] <= 1'b0;
            bank_q[eng_gate] <= !bank_q[eng_gate];
            copy_req[eng_gate] <= 1'b1;
          end
          eng_state <= WTS_SGATE_ENG_ADD_MIN;
        end

        WTS_SGATE_ENG_ADD_MIN: begin
          eng_state <= WTS_SGATE_ENG_DECIDE;
        end

        // Choose the next event and read its list entry
        WTS_SGATE_ENG_DECIDE: begin
          eng_state <= WTS_SGATE_ENG_LOAD;
          if (eng_job == WTS_SGATE_JOB_REFILL) begin
            eng_load <= word_running || (word_kind == WTS_SGATE_KIND_SWITCH && word_pending);
            eng_word[WTS_SGATE_C_HOLD_LSB] <= 1'b0;
            if (entry_ok) begin
              eng_kind  <= WTS_SGATE_KIND_ENTRY;
              eng_event <= eng_next;
            end else if (switch_known) begin
              eng_kind  <= WTS_SGATE_KIND_SWITCH;
              eng_event <= word_change;
            end else if (switch_boundary) begin
              eng_kind <= WTS_SGATE_KIND_SWITCH;
              eng_event <= eng_end;
              eng_word[WTS_SGATE_C_CHANGE_LSB+:TW] <= eng_end;
              eng_word[WTS_SGATE_C_KNOWN_LSB] <= 1'b1;
            end else begin
              eng_kind <= WTS_SGATE_KIND_CYCLE;
              eng_event <= eng_end;
              eng_word[WTS_SGATE_C_START_LSB+:TW] <= eng_end;
            end
          end else if (step_job && eng_reload) begin
            // Load a far switch again, now that its seconds are near
            if (word_pending) begin
              eng_load  <= 1'b1;
              eng_kind  <= WTS_SGATE_KIND_SWITCH;
              eng_event <= word_change;
            end
          end else if (step_job) begin
            // A pending change moves to the new time, a running list starts over
            if (word_pending) begin
              eng_load <= 1'b1;
              eng_kind <= WTS_SGATE_KIND_SWITCH;
              eng_event <= change_time;
              eng_word[WTS_SGATE_C_CHANGE_LSB+:TW] <= change_time;
              eng_word[WTS_SGATE_C_KNOWN_LSB] <= 1'b1;
              eng_word[WTS_SGATE_C_HOLD_LSB] <= 1'b1;
            end else if (word_running) begin
              eng_load <= 1'b1;
              eng_kind <= WTS_SGATE_KIND_CYCLE;
              eng_event <= eng_end;
              eng_word[WTS_SGATE_C_START_LSB+:TW] <= eng_end;
              eng_word[WTS_SGATE_C_CHANGE_LSB+:TW] <= eng_end;
              eng_word[WTS_SGATE_C_HOLD_LSB] <= 1'b1;
            end
          end else if (ctrl_write && !reg_wdata[WTS_SGATE_CTRL_ENABLE]) begin
            eng_word[WTS_SGATE_C_ENABLE_LSB]  <= 1'b0;
            eng_word[WTS_SGATE_C_RUNNING_LSB] <= 1'b0;
            eng_word[WTS_SGATE_C_PENDING_LSB] <= 1'b0;
            eng_word[WTS_SGATE_C_KNOWN_LSB]   <= 1'b0;
            eng_word[WTS_SGATE_C_HOLD_LSB]    <= 1'b0;
          end else if (change_request) begin
            if (change_refused) begin
              eng_err <= 1'b1;
            end else begin
              eng_word[WTS_SGATE_C_ENABLE_LSB] <= 1'b1;
              eng_word[WTS_SGATE_C_PENDING_LSB] <= 1'b1;
              eng_word[WTS_SGATE_C_KNOWN_LSB] <= change_fixed;
              eng_word[WTS_SGATE_C_CHANGE_LSB+:TW] <= change_time;
              eng_kind <= WTS_SGATE_KIND_SWITCH;
              if (change_fixed && replace_known) begin
                eng_load  <= 1'b1;
                eng_event <= change_time;
              end else if (!change_fixed && replace_boundary) begin
                eng_load <= 1'b1;
                eng_event <= eng_time;
                eng_word[WTS_SGATE_C_CHANGE_LSB+:TW] <= eng_time;
                eng_word[WTS_SGATE_C_KNOWN_LSB] <= 1'b1;
              end
            end
          end else if (ctrl_write) begin
            eng_word[WTS_SGATE_C_ENABLE_LSB] <= 1'b1;
          end else begin
            eng_word <= written_word;
          end
          eng_rdata <= read_value;
        end

        // Load the event, write the context back and answer
        WTS_SGATE_ENG_LOAD: begin
          eng_state <= WTS_SGATE_ENG_IDLE;
          if (eng_load) begin
            next_time[eng_gate] <= {eng_event[NSW+:LOW_W], eng_event[NSW-1:0]};
            far_q[eng_gate] <= event_far;
            next_state[eng_gate] <= list_state;
            next_octets[eng_gate] <= list_octets;
            next_valid[eng_gate] <= 1'b1;
            fire_q[eng_gate] <= 1'b0;
          end
          if (step_job && !step_req[eng_gate]) begin
            hold_q[eng_gate] <= 1'b0;
          end
          if (eng_job == WTS_SGATE_JOB_TABLE) begin
            gate_tbl_ack <= 1'b1;
            gate_tbl_status <= (tbl_op == WTS_TBL_OP_WRITE && word_pending) ? WTS_TBL_BAD_OP :
                WTS_TBL_OK;
            tbl_pending <= 1'b0;
          end
          if (eng_job == WTS_SGATE_JOB_REG) begin
            gate_reg_ack <= 1'b1;
            gate_reg_err <= eng_err;
            gate_reg_rdata <= eng_rdata;
            reg_pending <= 1'b0;
            // Keep the switch of a pending first change loaded. Once it has
            // fired, its refill shows the new list, so the admin state must
            // not overwrite it.
            if (!word_running && (eng_load || !word_pending)) begin
              state_q[eng_gate] <= eng_word[WTS_SGATE_C_ADMIN_STATE_LSB+:WTS_SGATE_STATE_W];
              fire_q[eng_gate]  <= 1'b0;
              if (!eng_load) begin
                next_valid[eng_gate] <= 1'b0;
              end
            end else if (!word_running && next_valid[eng_gate] && !fire_q[eng_gate]) begin
              state_q[eng_gate] <= eng_word[WTS_SGATE_C_ADMIN_STATE_LSB+:WTS_SGATE_STATE_W];
            end
          end
        end

        WTS_SGATE_ENG_COPY: begin
          copy_entry <= copy_entry + 1'b1;
          if (copy_entry == WTS_SGATE_ENTRIES[WTS_SGATE_ENTRY_W-1:0] - 1'b1) begin
            copy_req[eng_gate] <= 1'b0;
          end
          eng_state <= WTS_SGATE_ENG_IDLE;
        end

        default: begin
          eng_state <= WTS_SGATE_ENG_LOAD;
        end
      endcase

      // Hold every gate from the step cycle until its re-anchor job
      if (step_next) begin
        step_req <= {GATES{1'b1}};
        hold_q   <= {GATES{1'b1}};
      end
    end
  end

  // Captured requests and the context of a loaded event
  always @(posedge clk) begin
    if (gate_reg_valid) begin
      reg_write <= csr_reg_write;
      reg_addr  <= csr_reg_addr;
      reg_wdata <= csr_reg_wdata;
    end

    // A request that still waits at a step takes the request time of the step
    if (gate_reg_valid || (step_seen && reg_pending)) begin
      reg_request_time <= {
        ptp_lead_time[WTS_TIME_SEC_LSB+:WTS_SGATE_SEC_W], ptp_lead_time[WTS_TIME_NS_LSB+:NSW]
      };
    end
    if (gate_tbl_valid) begin
      tbl_op <= csr_tbl_op;
      tbl_index <= csr_tbl_index;
      tbl_wdata <= csr_tbl_wdata;
    end
    if ((eng_state == WTS_SGATE_ENG_LOAD && eng_job == WTS_SGATE_JOB_TABLE) ||
        (tbl_pending && gate_init_done && !(tbl_index_ok && tbl_op_ok))) begin
      gate_tbl_rdata <= {WTS_TBL_DATA_W{1'b0}};
      if (eng_state == WTS_SGATE_ENG_LOAD && tbl_op == WTS_TBL_OP_READ) begin
        gate_tbl_rdata[WTS_SGATE_T_STATE_LSB+:WTS_SGATE_STATE_W] <= list_state;
        gate_tbl_rdata[WTS_SGATE_T_INTERVAL_LSB+:NSW] <= list_interval;
        gate_tbl_rdata[WTS_SGATE_T_OCTETS_LSB+:WTS_SGATE_OCTETS_W] <= list_octets;
      end
    end
  end

  // Interval restarts, in the cycle that writes the shown state. The admin
  // state has no octet limit.
  wire admin_apply = (eng_state == WTS_SGATE_ENG_LOAD) && (eng_job == WTS_SGATE_JOB_REG) &&
      !word_running && ((eng_load || !word_pending) || (next_valid[eng_gate] && !fire_q[eng_gate]));

  integer r;

  always @(*) begin
    gate_restart = fire_q;
    for (r = 0; r < GATES; r = r + 1) begin
      gate_restart_octets[r*WTS_SGATE_OCTETS_W+:WTS_SGATE_OCTETS_W] = next_octets[r];
    end
    if (admin_apply) begin
      gate_restart[eng_gate] = 1'b1;
      gate_restart_octets[eng_gate*WTS_SGATE_OCTETS_W+:WTS_SGATE_OCTETS_W] =
          {WTS_SGATE_OCTETS_W{1'b0}};
    end
  end

  // Context word written back: the loaded event's entry interval and kind
  reg [WTS_SGATE_C_W-1:0] load_word;

  always @(*) begin
    load_word = eng_word;
    if (eng_load) begin
      load_word[WTS_SGATE_C_KIND_LSB+:WTS_SGATE_KIND_W] = eng_kind;
      load_word[WTS_SGATE_C_INTERVAL_LSB+:NSW] = list_interval;
      if (eng_kind == WTS_SGATE_KIND_ENTRY) begin
        load_word[WTS_SGATE_C_INDEX_LSB+:WTS_SGATE_ENTRY_W] = next_index[WTS_SGATE_ENTRY_W-1:0];
      end else if (eng_kind == WTS_SGATE_KIND_CYCLE) begin
        load_word[WTS_SGATE_C_INDEX_LSB+:WTS_SGATE_ENTRY_W] = {WTS_SGATE_ENTRY_W{1'b0}};
      end
    end
  end

  // RAM ports per engine state
  wire [WTS_SGATE_W-1:0] list_gate = (eng_state == WTS_SGATE_ENG_IDLE) ? copy_gate : eng_gate;
  wire pending_bank = bank_q[eng_gate];
  wire running_bank = (word_kind == WTS_SGATE_KIND_SWITCH && word_pending &&
      eng_job == WTS_SGATE_JOB_REFILL) ? !bank_q[eng_gate] : bank_q[eng_gate];

  always @(*) begin
    ctx_en = 1'b0;
    ctx_we = 1'b0;
    ctx_addr = pick_gate;
    ctx_wdata = load_word;
    list_en = 1'b0;
    list_we = 1'b0;
    list_addr = {1'b0, list_gate, copy_entry};
    list_wdata = {WTS_SGATE_WORD_W{1'b0}};
    case (eng_state)
      WTS_SGATE_ENG_IDLE: begin
        ctx_en = pick_refill || pick_step || pick_reg || pick_table;
        if (pick_copy) begin
          list_en   = 1'b1;
          list_addr = {bank_q[copy_gate], copy_gate, copy_entry};
        end
      end
      WTS_SGATE_ENG_DECIDE: begin
        list_en = 1'b1;
        if (eng_job == WTS_SGATE_JOB_REFILL) begin
          if (entry_ok) begin
            list_addr = {running_bank, eng_gate, next_index[WTS_SGATE_ENTRY_W-1:0]};
          end else if (switch_known || switch_boundary) begin
            list_addr = {!running_bank, eng_gate, {WTS_SGATE_ENTRY_W{1'b0}}};
          end else begin
            list_addr = {running_bank, eng_gate, {WTS_SGATE_ENTRY_W{1'b0}}};
          end
        end else if (step_job && !word_pending) begin
          list_addr = {pending_bank, eng_gate, {WTS_SGATE_ENTRY_W{1'b0}}};
        end else begin
          list_addr = {!pending_bank, eng_gate, {WTS_SGATE_ENTRY_W{1'b0}}};
        end
      end
      WTS_SGATE_ENG_LOAD: begin
        ctx_en   = 1'b1;
        ctx_we   = 1'b1;
        ctx_addr = eng_gate;
      end
      WTS_SGATE_ENG_COPY: begin
        list_en = 1'b1;
        list_we = 1'b1;
        list_addr = {!bank_q[eng_gate], eng_gate, copy_entry};
        list_wdata = list_rdata;
      end
      WTS_SGATE_ENG_TABLE: begin
        list_en = !(tbl_op == WTS_TBL_OP_WRITE && word_pending);
        list_we = (tbl_op == WTS_TBL_OP_WRITE);
        list_addr = {tbl_oper ? bank_q[eng_gate] : !bank_q[eng_gate], eng_gate, tbl_entry};
        list_wdata[WTS_SGATE_STATE_W-1:0] = tbl_wdata[WTS_SGATE_T_STATE_LSB+:WTS_SGATE_STATE_W];
        list_wdata[WTS_SGATE_STATE_W+:NSW] =
            (tbl_wdata[WTS_SGATE_T_INTERVAL_LSB+:32] > {2'b00, WTS_SGATE_NS_MAX}) ?
            WTS_SGATE_NS_MAX : tbl_wdata[WTS_SGATE_T_INTERVAL_LSB+:NSW];
        list_wdata[WTS_SGATE_WORD_OCTETS_LSB+:WTS_SGATE_OCTETS_W] =
            tbl_wdata[WTS_SGATE_T_OCTETS_LSB+:WTS_SGATE_OCTETS_W];
      end
      default: begin
      end
    endcase
  end

  wts_psfp_gate_store u_store (
      .clk(clk),
      .rst_n(rst_n),
      .ctx_en(ctx_en),
      .ctx_we(ctx_we),
      .ctx_addr(ctx_addr),
      .ctx_wdata(ctx_wdata),
      .ctx_rdata(ctx_rdata),
      .list_en(list_en),
      .list_we(list_we),
      .list_addr(list_addr),
      .list_wdata(list_wdata),
      .list_rdata(list_rdata),
      .store_init_done(gate_init_done)
  );

endmodule

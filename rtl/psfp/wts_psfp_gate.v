// Stream gate sequencer

module wts_psfp_gate (
    clk,
    rst_n,
    ptp_time,
    ptp_lead_time,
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
    gate_init_done
);

  `include "wts_defs.vh"
  `include "wts_regs.vh"
  `include "wts_psfp.vh"

  localparam integer GATES = WTS_NUM_SGATES;
  localparam integer TW = WTS_SGATE_TIME_W;
  localparam integer NSW = WTS_SGATE_NS_W;
  localparam integer ROW_W = WTS_SGATE_LIST_ROW_W;
  localparam [ROW_W-1:0] LAST_ROW = WTS_SGATE_LIST_ROWS[ROW_W-1:0] - 1'b1;
  localparam [5:0] LAST_REG = WTS_SGATE_REG_STATUS;

  input wire clk;
  input wire rst_n;
  input wire [WTS_TIME_W-1:0] ptp_time;
  input wire [WTS_TIME_W-1:0] ptp_lead_time;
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
  output reg gate_init_done;

  // Time sum {sec, ns} + d for d below one second
  function [TW-1:0] time_add;
    input [TW-1:0] base;
    input [NSW-1:0] delta;
    reg [NSW:0] sum;
    reg [NSW:0] wrapped;
    reg unused_carry;
    begin
      sum = {1'b0, base[NSW-1:0]} + {1'b0, delta};
      wrapped = sum - {1'b0, WTS_SGATE_NS_PER_SEC};
      unused_carry = wrapped[NSW];
      if (sum >= {1'b0, WTS_SGATE_NS_PER_SEC}) begin
        time_add = {base[TW-1:NSW] + 1'b1, wrapped[NSW-1:0]};
      end else begin
        time_add = {base[TW-1:NSW], sum[NSW-1:0]};
      end
    end
  endfunction

  // Per-gate event registers
  reg [TW-1:0] next_time[0:GATES-1];
  reg [WTS_SGATE_STATE_W-1:0] next_state[0:GATES-1];
  reg [WTS_SGATE_STATE_W-1:0] state_q[0:GATES-1];
  reg [GATES-1:0] next_valid;
  reg [GATES-1:0] fire_q;
  reg [GATES-1:0] refill_req;
  reg [GATES-1:0] copy_req;
  reg [GATES-1:0] bank_q;

  genvar gi;
  generate
    for (gi = 0; gi < GATES; gi = gi + 1) begin : g_out
      assign gate_state[gi*WTS_SGATE_STATE_W+:WTS_SGATE_STATE_W] = state_q[gi];
    end
  endgenerate

  // Event compare against the distributed time, fraction ignored
  wire [TW-1:0] now = {ptp_time[WTS_TIME_SEC_LSB+:WTS_SGATE_SEC_W], ptp_time[WTS_TIME_NS_LSB+:NSW]};
  reg [GATES-1:0] fire;
  integer k;

  wire unused_time = &{
    1'b0,
    ptp_time[WTS_TIME_NS_LSB+NSW+:2],
    ptp_time[WTS_TIME_FRAC_W-1:0],
    ptp_lead_time[WTS_TIME_NS_LSB+NSW+:2],
    ptp_lead_time[WTS_TIME_FRAC_W-1:0]
  };

  always @(*) begin
    for (k = 0; k < GATES; k = k + 1) begin
      fire[k] = next_valid[k] && (next_time[k] <= now);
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
    tbl_wdata[WTS_TBL_DATA_W-1:WTS_SGATE_T_INTERVAL_LSB+32],
    tbl_wdata[WTS_SGATE_T_INTERVAL_LSB-1:WTS_SGATE_STATE_W]
  };
  wire tbl_op_ok = (tbl_op == WTS_TBL_OP_READ) || ((tbl_op == WTS_TBL_OP_WRITE) && !tbl_oper);

  // Engine
  reg [2:0] eng_state;
  reg [1:0] eng_job;
  reg [WTS_SGATE_W-1:0] eng_gate;
  reg [WTS_SGATE_C_W-1:0] eng_word;
  reg [TW-1:0] eng_time;
  reg [TW-1:0] eng_next;
  reg [TW-1:0] eng_end;
  reg [TW-1:0] eng_next_min;
  reg [TW-1:0] eng_end_min;
  reg [TW-1:0] eng_event;
  reg [1:0] eng_kind;
  reg eng_load;
  reg eng_err;
  reg [WTS_AXI_DATA_W-1:0] eng_rdata;
  reg [WTS_SGATE_ENTRY_W-1:0] copy_entry;

  // Lowest requesting gate
  reg [WTS_SGATE_W-1:0] refill_gate;
  reg [WTS_SGATE_W-1:0] copy_gate;
  integer j;

  always @(*) begin
    refill_gate = {WTS_SGATE_W{1'b0}};
    copy_gate   = {WTS_SGATE_W{1'b0}};
    for (j = GATES - 1; j >= 0; j = j - 1) begin
      if (refill_req[j]) refill_gate = j[WTS_SGATE_W-1:0];
      if (copy_req[j]) copy_gate = j[WTS_SGATE_W-1:0];
    end
  end

  wire eng_idle = gate_init_done && (eng_state == WTS_SGATE_ENG_IDLE);
  wire pick_refill = eng_idle && (|refill_req);
  wire pick_reg = eng_idle && !pick_refill && reg_pending && reg_mapped && !copy_req[reg_gate];
  wire pick_copy = eng_idle && !pick_refill && !pick_reg && (|copy_req);
  wire pick_table = eng_idle && !pick_refill && !pick_reg && !pick_copy && tbl_pending &&
      tbl_index_ok && tbl_op_ok && !copy_req[tbl_gate];
  wire [WTS_SGATE_W-1:0] pick_gate = pick_refill ? refill_gate : pick_reg ? reg_gate : tbl_gate;

  // Context fields of the job, with a switch applied when the fired event was one
  wire word_running = eng_word[WTS_SGATE_C_RUNNING_LSB];
  wire word_pending = eng_word[WTS_SGATE_C_PENDING_LSB];
  wire word_known = eng_word[WTS_SGATE_C_KNOWN_LSB];
  wire [1:0] word_kind = eng_word[WTS_SGATE_C_KIND_LSB+:WTS_SGATE_KIND_W];
  wire [TW-1:0] word_change = eng_word[WTS_SGATE_C_CHANGE_LSB+:TW];
  wire [TW-1:0] word_base = eng_word[WTS_SGATE_C_ADMIN_BASE_LSB+:TW];
  wire [WTS_SGATE_LEN_W-1:0] admin_len = eng_word[WTS_SGATE_C_ADMIN_LEN_LSB+:WTS_SGATE_LEN_W];
  wire [NSW-1:0] admin_cycle = eng_word[WTS_SGATE_C_ADMIN_CYCLE_LSB+:NSW];
  wire [NSW-1:0] word_interval = eng_word[WTS_SGATE_C_INTERVAL_LSB+:NSW];
  wire [NSW-1:0] step = (word_interval < WTS_SGATE_MIN_INTERVAL) ? WTS_SGATE_MIN_INTERVAL :
      word_interval;
  wire [WTS_SGATE_ENTRY_W-1:0] word_index = eng_word[WTS_SGATE_C_INDEX_LSB+:WTS_SGATE_ENTRY_W];
  wire [WTS_SGATE_LEN_W-1:0] next_index = {1'b0, word_index} + 1'b1;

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

  // List RAM port
  reg list_en;
  reg list_we;
  reg [WTS_SGATE_LIST_ADDR_W-1:0] list_addr;
  reg [WTS_SGATE_WORD_W-1:0] list_wdata;
  wire [WTS_SGATE_WORD_W-1:0] list_rdata;
  wire [WTS_SGATE_STATE_W-1:0] list_state = list_rdata[WTS_SGATE_STATE_W-1:0];
  wire [NSW-1:0] list_interval = list_rdata[WTS_SGATE_STATE_W+:NSW];

  // Context RAM port
  reg ctx_en;
  reg ctx_we;
  reg [WTS_SGATE_W-1:0] ctx_addr;
  reg [WTS_SGATE_C_W-1:0] ctx_wdata;
  wire [WTS_SGATE_C_W-1:0] ctx_rdata;
  reg [ROW_W-1:0] sweep_row;
  wire sweep = !gate_init_done;

  reg [WTS_SGATE_C_W-1:0] reset_word;

  always @(*) begin
    reset_word = {WTS_SGATE_C_W{1'b0}};
    reset_word[WTS_SGATE_C_ADMIN_STATE_LSB+:WTS_SGATE_STATE_W] = WTS_SGATE_STATE_RESET;
  end

  // Register read data from the context
  reg [WTS_AXI_DATA_W-1:0] read_value;

  always @(*) begin
    read_value = {WTS_AXI_DATA_W{1'b0}};
    case (reg_offset)
      WTS_SGATE_REG_CTRL: read_value[WTS_SGATE_CTRL_ENABLE] = eng_word[WTS_SGATE_C_ENABLE_LSB];
      WTS_SGATE_REG_ADMIN_STATE:
      read_value[WTS_SGATE_STATE_W-1:0] = eng_word[WTS_SGATE_C_ADMIN_STATE_LSB+:WTS_SGATE_STATE_W];
      WTS_SGATE_REG_ADMIN_LIST_LEN: read_value[WTS_SGATE_LEN_W-1:0] = admin_len;
      WTS_SGATE_REG_ADMIN_CYCLE_TIME: read_value[NSW-1:0] = admin_cycle;
      WTS_SGATE_REG_ADMIN_BASE_NS: read_value[NSW-1:0] = word_base[NSW-1:0];
      WTS_SGATE_REG_ADMIN_BASE_SEC_LO: read_value = word_base[NSW+:32];
      WTS_SGATE_REG_ADMIN_BASE_SEC_HI: read_value[15:0] = word_base[TW-1-:16];
      WTS_SGATE_REG_OPER_STATE: read_value[WTS_SGATE_STATE_W-1:0] = state_q[eng_gate];
      WTS_SGATE_REG_OPER_LIST_LEN:
      read_value[WTS_SGATE_LEN_W-1:0] = eng_word[WTS_SGATE_C_OPER_LEN_LSB+:WTS_SGATE_LEN_W];
      WTS_SGATE_REG_OPER_CYCLE_TIME:
      read_value[NSW-1:0] = eng_word[WTS_SGATE_C_OPER_CYCLE_LSB+:NSW];
      WTS_SGATE_REG_CHANGE_TIME_NS: read_value[NSW-1:0] = word_change[NSW-1:0];
      WTS_SGATE_REG_CHANGE_TIME_SEC_LO: read_value = word_change[NSW+:32];
      WTS_SGATE_REG_CHANGE_TIME_SEC_HI: read_value[15:0] = word_change[TW-1-:16];
      WTS_SGATE_REG_STATUS: begin
        read_value[WTS_SGATE_STATUS_PENDING] = word_pending;
        read_value[WTS_SGATE_STATUS_RUNNING] = word_running;
        read_value[WTS_SGATE_STATUS_KNOWN] = word_pending && word_known;
        read_value[WTS_SGATE_STATUS_COPY_BACK] = copy_req[eng_gate];
      end
      default: read_value = {WTS_AXI_DATA_W{1'b0}};
    endcase
  end

  // Register writes into the context word
  wire [NSW-1:0] wdata_ns = (reg_wdata[NSW-1:0] > WTS_SGATE_NS_MAX) ? WTS_SGATE_NS_MAX :
      reg_wdata[NSW-1:0];
  wire wdata_ns_high = (reg_wdata[31:NSW] != 0);
  wire [NSW-1:0] write_ns = wdata_ns_high ? WTS_SGATE_NS_MAX : wdata_ns;
  reg [WTS_SGATE_C_W-1:0] written_word;

  always @(*) begin
    written_word = eng_word;
    if (reg_write) begin
      case (reg_offset)
        WTS_SGATE_REG_ADMIN_STATE:
        written_word[WTS_SGATE_C_ADMIN_STATE_LSB+:WTS_SGATE_STATE_W] =
            reg_wdata[WTS_SGATE_STATE_W-1:0];
        WTS_SGATE_REG_ADMIN_LIST_LEN:
        written_word[WTS_SGATE_C_ADMIN_LEN_LSB+:WTS_SGATE_LEN_W] = reg_wdata[WTS_SGATE_LEN_W-1:0];
        WTS_SGATE_REG_ADMIN_CYCLE_TIME: written_word[WTS_SGATE_C_ADMIN_CYCLE_LSB+:NSW] = write_ns;
        WTS_SGATE_REG_ADMIN_BASE_NS: written_word[WTS_SGATE_C_ADMIN_BASE_LSB+:NSW] = write_ns;
        WTS_SGATE_REG_ADMIN_BASE_SEC_LO:
        written_word[WTS_SGATE_C_ADMIN_BASE_LSB+NSW+:32] = reg_wdata;
        WTS_SGATE_REG_ADMIN_BASE_SEC_HI:
        written_word[WTS_SGATE_C_ADMIN_BASE_LSB+TW-16+:16] = reg_wdata[15:0];
        default: begin
        end
      endcase
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_state <= WTS_SGATE_ENG_IDLE;
      eng_job <= WTS_SGATE_JOB_REFILL;
      eng_gate <= {WTS_SGATE_W{1'b0}};
      eng_load <= 1'b0;
      eng_err <= 1'b0;
      copy_entry <= {WTS_SGATE_ENTRY_W{1'b0}};
      refill_req <= {GATES{1'b0}};
      copy_req <= {GATES{1'b0}};
      bank_q <= {GATES{1'b0}};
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
      eng_next <= {TW{1'b0}};
      eng_end <= {TW{1'b0}};
      eng_next_min <= {TW{1'b0}};
      eng_end_min <= {TW{1'b0}};
      eng_event <= {TW{1'b0}};
      eng_kind <= WTS_SGATE_KIND_ENTRY;
      eng_rdata <= {WTS_AXI_DATA_W{1'b0}};
      for (k = 0; k < GATES; k = k + 1) begin
        state_q[k] <= WTS_SGATE_STATE_RESET;
        next_state[k] <= WTS_SGATE_STATE_RESET;
        next_time[k] <= {TW{1'b0}};
      end
    end else begin
      gate_reg_ack <= 1'b0;
      gate_tbl_ack <= 1'b0;

      // Fire the gates whose event time is reached
      fire_q <= fire;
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
            eng_time <= next_time[refill_gate];
            refill_req[refill_gate] <= 1'b0;
            eng_state <= WTS_SGATE_ENG_CONTEXT;
          end else if (pick_reg) begin
            eng_job   <= WTS_SGATE_JOB_REG;
            eng_gate  <= reg_gate;
            eng_time  <= next_time[reg_gate];
            eng_state <= WTS_SGATE_ENG_CONTEXT;
          end else if (pick_copy) begin
            eng_job   <= WTS_SGATE_JOB_COPY;
            eng_gate  <= copy_gate;
            eng_state <= WTS_SGATE_ENG_COPY;
          end else if (pick_table) begin
            eng_job   <= WTS_SGATE_JOB_TABLE;
            eng_gate  <= tbl_gate;
            eng_state <= WTS_SGATE_ENG_CONTEXT;
          end
        end

        WTS_SGATE_ENG_CONTEXT: begin
          eng_word  <= ctx_rdata;
          eng_state <= (eng_job == WTS_SGATE_JOB_TABLE) ? WTS_SGATE_ENG_TABLE : WTS_SGATE_ENG_ADD;
        end

        // Apply a fired switch, then form the next entry time and the cycle end
        WTS_SGATE_ENG_ADD: begin
          if (eng_job == WTS_SGATE_JOB_REFILL) begin
            if (word_kind == WTS_SGATE_KIND_SWITCH && word_pending) begin
              eng_word[WTS_SGATE_C_START_LSB+:TW] <= word_change;
              eng_word[WTS_SGATE_C_INDEX_LSB+:WTS_SGATE_ENTRY_W] <= {WTS_SGATE_ENTRY_W{1'b0}};
              eng_word[WTS_SGATE_C_OPER_LEN_LSB+:WTS_SGATE_LEN_W] <= admin_len;
              eng_word[WTS_SGATE_C_OPER_CYCLE_LSB+:NSW] <= admin_cycle;
              eng_word[WTS_SGATE_C_RUNNING_LSB] <= 1'b1;
              eng_word[WTS_SGATE_C_PENDING_LSB] <= 1'b0;
              eng_word[WTS_SGATE_C_KNOWN_LSB] <= 1'b0;
              eng_end <= time_add(word_change, admin_cycle);
              bank_q[eng_gate] <= !bank_q[eng_gate];
              copy_req[eng_gate] <= 1'b1;
            end else begin
              eng_end <= time_add(eng_word[WTS_SGATE_C_START_LSB+:TW],
                                  eng_word[WTS_SGATE_C_OPER_CYCLE_LSB+:NSW]);
            end
            eng_next <= time_add(eng_time, step);
          end else begin
            eng_end  <= time_add(reg_request_time, WTS_SGATE_SETUP_NS);
            eng_next <= eng_time;
          end
          eng_state <= WTS_SGATE_ENG_ADD_MIN;
        end

        WTS_SGATE_ENG_ADD_MIN: begin
          eng_next_min <= time_add(eng_next, WTS_SGATE_MIN_INTERVAL);
          eng_end_min <= time_add(eng_end, WTS_SGATE_MIN_INTERVAL);
          eng_state <= WTS_SGATE_ENG_DECIDE;
        end

        // Choose the next event and read its list entry
        WTS_SGATE_ENG_DECIDE: begin
          eng_state <= WTS_SGATE_ENG_LOAD;
          if (eng_job == WTS_SGATE_JOB_REFILL) begin
            eng_load <= word_running || (word_kind == WTS_SGATE_KIND_SWITCH && word_pending);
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
          end else if (ctrl_write && !reg_wdata[WTS_SGATE_CTRL_ENABLE]) begin
            eng_word[WTS_SGATE_C_ENABLE_LSB]  <= 1'b0;
            eng_word[WTS_SGATE_C_RUNNING_LSB] <= 1'b0;
            eng_word[WTS_SGATE_C_PENDING_LSB] <= 1'b0;
            eng_word[WTS_SGATE_C_KNOWN_LSB]   <= 1'b0;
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
            next_time[eng_gate] <= eng_event;
            next_state[eng_gate] <= list_state;
            next_valid[eng_gate] <= 1'b1;
            fire_q[eng_gate] <= 1'b0;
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
            if (!word_running) begin
              state_q[eng_gate] <= eng_word[WTS_SGATE_C_ADMIN_STATE_LSB+:WTS_SGATE_STATE_W];
              fire_q[eng_gate]  <= 1'b0;
              if (!eng_load) begin
                next_valid[eng_gate] <= 1'b0;
              end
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
    end
  end

  // Captured requests and the context of a loaded event
  always @(posedge clk) begin
    if (gate_reg_valid) begin
      reg_write <= csr_reg_write;
      reg_addr <= csr_reg_addr;
      reg_wdata <= csr_reg_wdata;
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
      end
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
    ctx_en = sweep;
    ctx_we = sweep;
    ctx_addr = sweep_row[WTS_SGATE_W-1:0];
    ctx_wdata = reset_word;
    list_en = 1'b0;
    list_we = 1'b0;
    list_addr = {1'b0, list_gate, copy_entry};
    list_wdata = {WTS_SGATE_WORD_W{1'b0}};
    case (eng_state)
      WTS_SGATE_ENG_IDLE: begin
        ctx_en = sweep || pick_refill || pick_reg || pick_table;
        if (!sweep) begin
          ctx_addr = pick_gate;
        end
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
        end else begin
          list_addr = {!pending_bank, eng_gate, {WTS_SGATE_ENTRY_W{1'b0}}};
        end
      end
      WTS_SGATE_ENG_LOAD: begin
        ctx_en = 1'b1;
        ctx_we = 1'b1;
        ctx_addr = eng_gate;
        ctx_wdata = load_word;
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
      end
      default: begin
      end
    endcase
  end

  wts_ram_1rw #(
      .WIDTH(WTS_SGATE_C_W),
      .DEPTH(GATES)
  ) u_context (
      .clk  (clk),
      .en   (ctx_en),
      .we   (ctx_we),
      .addr (ctx_addr),
      .wdata(ctx_wdata),
      .rdata(ctx_rdata)
  );

  // List banks, four ways by the low entry bits
  wire [1:0] list_way = list_addr[1:0];
  wire [ROW_W-1:0] list_row = list_addr[WTS_SGATE_LIST_ADDR_W-1:2];
  reg [1:0] list_way_q;
  wire [WTS_SGATE_LIST_WAYS*WTS_SGATE_WORD_W-1:0] way_rdata;

  always @(posedge clk) begin
    if (list_en) begin
      list_way_q <= list_way;
    end
  end

  generate
    for (gi = 0; gi < WTS_SGATE_LIST_WAYS; gi = gi + 1) begin : g_list
      wire way_sel = list_en && (list_way == gi);
      wts_ram_1rw #(
          .WIDTH(WTS_SGATE_WORD_W),
          .DEPTH(WTS_SGATE_LIST_ROWS)
      ) u_list (
          .clk  (clk),
          .en   (sweep || way_sel),
          .we   (sweep || (way_sel && list_we)),
          .addr (sweep ? sweep_row : list_row),
          .wdata(sweep ? {WTS_SGATE_WORD_W{1'b0}} : list_wdata),
          .rdata(way_rdata[gi*WTS_SGATE_WORD_W+:WTS_SGATE_WORD_W])
      );
    end
  endgenerate

  assign list_rdata = way_rdata[list_way_q*WTS_SGATE_WORD_W+:WTS_SGATE_WORD_W];

  // Init sweep
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_row <= {ROW_W{1'b0}};
      gate_init_done <= 1'b0;
    end else if (sweep) begin
      sweep_row <= sweep_row + 1'b1;
      if (sweep_row == LAST_ROW) begin
        gate_init_done <= 1'b1;
      end
    end
  end

endmodule

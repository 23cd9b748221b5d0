// Gate event generator and lookahead of one port

module wts_tas_gen #(
    parameter integer GATE_OUTPUTS = 1,
    parameter integer HOLD_ACTIONS = 1,
    parameter integer RELEASE_ACTIONS = 1
) (
    clk,
    rst_n,
    lead_off,
    flush,
    change_arm,
    change_time,
    change_skip,
    change_bank,
    change_len,
    change_cycle,
    restart,
    run_len,
    run_cycle,
    ram_rd_grant,
    ram_rd_req,
    ram_rd_addr,
    ram_rd_data,
    pop_valid,
    pop_gates,
    pop_change,
    hold_set,
    hold_set_time,
    hold_clear,
    hold_clear_time,
    next_valid,
    next_ns,
    next_gates
);

  `include "wts_defs.vh"
  `include "wts_tas.vh"

  localparam integer INDEX_W = WTS_TAS_ENTRY_INDEX_W;
  localparam integer STATE_W = 3;
  localparam [2:0] G_COMPARE = 3'd0;
  localparam [2:0] G_DECIDE = 3'd1;
  localparam [2:0] G_DATA = 3'd2;
  localparam [2:0] G_ADD = 3'd3;
  localparam [2:0] G_NORM = 3'd4;
  localparam [2:0] G_TRIM = 3'd5;
  localparam integer OFF_W = WTS_TAS_OFF_W;
  localparam integer CLOSE_W = WTS_TAS_CLOSE_W;
  localparam integer SLOTS = WTS_TAS_SLOTS;
  localparam integer SLOT_W = WTS_TAS_SLOT_W;

  input wire clk;
  input wire rst_n;
  input wire [OFF_W-1:0] lead_off;
  input wire flush;
  input wire change_arm;
  input wire [OFF_W-1:0] change_time;
  input wire [OFF_W-1:0] change_skip;
  input wire change_bank;
  input wire [WTS_TAS_LIST_LEN_W-1:0] change_len;
  input wire [WTS_TAS_INTERVAL_W-1:0] change_cycle;
  input wire restart;
  input wire [WTS_TAS_LIST_LEN_W-1:0] run_len;
  input wire [WTS_TAS_INTERVAL_W-1:0] run_cycle;
  input wire ram_rd_grant;
  output wire ram_rd_req;
  output wire [WTS_TAS_RAM_ADDR_W-1:0] ram_rd_addr;
  // The hold and release runs do not read the gates
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [WTS_TAS_WORD_W-1:0] ram_rd_data;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire pop_valid;
  output wire [WTS_NUM_TC-1:0] pop_gates;
  output wire pop_change;
  output wire hold_set;
  output wire [CLOSE_W-1:0] hold_set_time;
  output wire hold_clear;
  output wire [CLOSE_W-1:0] hold_clear_time;
  output wire next_valid;
  output wire [WTS_TAS_NS_W-1:0] next_ns;
  output wire [WTS_NUM_TC-1:0] next_gates;

  // Running schedule. A walk that has taken the change reads the length and
  // cycle time of the pending list, and otherwise those of the operational
  // list. Both stay put until the next restart, which comes after the switch.
  reg [STATE_W-1:0] gen_state_q;
  reg gen_run_q;
  reg gen_armed_q;
  reg gen_trim_q;
  reg gen_bank_q;
  reg gen_new_q;
  reg [WTS_TAS_LIST_LEN_W-1:0] gen_index_q;
  reg [OFF_W-1:0] gen_time_q;
  reg [OFF_W-1:0] gen_end_q;

  // Event under construction
  reg [1:0] gen_kind_q;
  reg [OFF_W-1:0] gen_event_time_q;
  reg gen_entry_before_end_q;
  reg gen_entry_at_change_q;
  reg gen_end_at_skip_q;

  // Lookahead slots, kept in time order from the head. An entry event shares
  // the cycle end of the walk behind it, so a slot keeps no end of its own.
  reg [SLOTS-1:0] slot_valid_q;
  reg [SLOTS-1:0] slot_written_q;
  reg [OFF_W-1:0] slot_time_q[0:SLOTS-1];
  reg [1:0] slot_kind_q[0:SLOTS-1];
  reg [WTS_TAS_LIST_LEN_W-1:0] slot_index_q[0:SLOTS-1];
  reg [SLOT_W-1:0] slot_head_q;
  reg [SLOT_W-1:0] slot_tail_q;

  // Hold and release of each slot, acting when the slot is due. wts_tas_hold
  // runs its copies on the advanced lead time, each keeping one kind.
  wire [SLOTS-1:0] slot_set;
  wire [SLOTS-1:0] slot_clear;
  wire [SLOTS-1:0] slot_fired;

  // Due compare, first stage
  reg [SLOTS-1:0] due_time_q;

  reg [SLOTS-1:0] due;
  reg [SLOTS-1:0] fire;
  reg [SLOT_W:0] pop_count;
  // Each instance keeps only the outputs it serves, so it reads part of these
  /* verilator lint_off UNUSEDSIGNAL */
  reg fire_set;
  reg fire_clear;
  reg [SLOT_W-1:0] fire_set_slot;
  reg [SLOT_W-1:0] fire_clear_slot;
  reg [SLOT_W-1:0] pop_last;
  reg pop_any_change;
  wire [WTS_TAS_ENTRY_OP_W-1:0] data_op = ram_rd_data[WTS_TAS_WORD_OP_LSB+:WTS_TAS_ENTRY_OP_W];
  /* verilator lint_on UNUSEDSIGNAL */
  integer k;

  // Offsets compare through the sign of their difference
  function offset_before;
    input [OFF_W-1:0] first;
    input [OFF_W-1:0] second;
    reg [OFF_W-1:0] difference;
    begin
      difference = first - second;
      offset_before = difference[OFF_W-1];
    end
  endfunction

  // Entry fields
  wire [WTS_TAS_INTERVAL_W-1:0] data_interval =
      ram_rd_data[WTS_TAS_WORD_INTERVAL_LSB+:WTS_TAS_INTERVAL_W];
  wire [WTS_TAS_INTERVAL_W-1:0] data_step =
      (data_interval < WTS_TAS_MIN_INTERVAL) ? WTS_TAS_MIN_INTERVAL : data_interval;

  wire [WTS_TAS_LIST_LEN_W-1:0] gen_len = gen_new_q ? change_len : run_len;
  wire [WTS_TAS_INTERVAL_W-1:0] gen_cycle = gen_new_q ? change_cycle : run_cycle;

  wire [SLOT_W-1:0] slot_last = slot_tail_q - 1'b1;
  wire slot_free = !slot_valid_q[slot_tail_q];
  wire trim_tail = slot_valid_q[slot_last] && !offset_before(slot_time_q[slot_last], change_skip);
  wire entry_left = (gen_index_q < gen_len) && gen_entry_before_end_q;
  wire take_change = gen_armed_q && (!gen_run_q ||
      (entry_left ? gen_entry_at_change_q : gen_end_at_skip_q));
  wire want_event = gen_armed_q || gen_run_q;
  wire trim_request = gen_trim_q || change_arm;
  wire trim_step = (gen_state_q == G_TRIM) && gen_run_q && trim_tail && !change_arm && !flush;
  wire issue_want = (gen_state_q == G_DECIDE) && slot_free && want_event && !trim_request && !flush;
  wire issue = issue_want && ram_rd_grant;
  wire [1:0] issue_kind = take_change ? WTS_TAS_EVENT_CHANGE :
      entry_left ? WTS_TAS_EVENT_ENTRY : WTS_TAS_EVENT_CYCLE;
  wire issue_bank = take_change ? change_bank : gen_bank_q;
  wire [INDEX_W-1:0] issue_index =
      (issue_kind == WTS_TAS_EVENT_ENTRY) ? gen_index_q[INDEX_W-1:0] : {INDEX_W{1'b0}};
  wire [OFF_W-1:0] decide_time = take_change ? change_time : entry_left ? gen_time_q : gen_end_q;

  // Generator steps
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_state_q <= G_COMPARE;
      gen_run_q   <= 1'b0;
      gen_armed_q <= 1'b0;
      gen_trim_q  <= 1'b0;
      gen_bank_q  <= 1'b0;
      gen_new_q   <= 1'b0;
      gen_index_q <= {WTS_TAS_LIST_LEN_W{1'b0}};
      gen_kind_q  <= WTS_TAS_EVENT_ENTRY;
    end else if (flush) begin
      gen_state_q <= G_COMPARE;
      gen_run_q   <= 1'b0;
      gen_armed_q <= 1'b0;
      gen_trim_q  <= 1'b0;
      gen_new_q   <= 1'b0;
    end else begin
      if (restart) begin
        gen_new_q <= 1'b0;
      end
      if (change_arm) begin
        gen_armed_q <= 1'b1;
        gen_trim_q  <= 1'b1;
      end
      case (gen_state_q)
        G_COMPARE: gen_state_q <= trim_request ? G_TRIM : G_DECIDE;
        G_DECIDE: begin
          if (trim_request) begin
            gen_state_q <= G_TRIM;
          end else if (issue) begin
            gen_kind_q  <= issue_kind;
            gen_state_q <= G_DATA;
          end
        end
        G_DATA: gen_state_q <= G_ADD;
        G_ADD: gen_state_q <= G_NORM;
        G_NORM: begin
          if (gen_kind_q == WTS_TAS_EVENT_CHANGE) begin
            gen_run_q   <= 1'b1;
            gen_armed_q <= change_arm;
            gen_bank_q  <= change_bank;
            gen_new_q   <= 1'b1;
          end
          gen_index_q <= (gen_kind_q == WTS_TAS_EVENT_ENTRY) ?
              gen_index_q + 1'b1 : {{(WTS_TAS_LIST_LEN_W - 1) {1'b0}}, 1'b1};
          gen_state_q <= trim_request ? G_TRIM : G_COMPARE;
        end

        // Drop events at or after the skip point and step back to the first
        G_TRIM: begin
          if (trim_step) begin
            if (slot_kind_q[slot_last] == WTS_TAS_EVENT_CYCLE) begin
              gen_index_q <= gen_len;
            end else begin
              gen_index_q <= slot_index_q[slot_last];
            end
          end else if (!change_arm) begin
            gen_trim_q  <= 1'b0;
            gen_state_q <= G_COMPARE;
          end
        end
        default: gen_state_q <= G_COMPARE;
      endcase
    end
  end

  // Generator datapath
  always @(posedge clk) begin
    case (gen_state_q)
      G_COMPARE: begin
        gen_entry_before_end_q <= offset_before(gen_time_q, gen_end_q);
        gen_entry_at_change_q <= !offset_before(gen_time_q, change_time);
        gen_end_at_skip_q <= !offset_before(gen_end_q, change_skip);
      end
      G_DECIDE: begin
        gen_event_time_q <= decide_time;
      end
      G_DATA: begin
        gen_time_q <= gen_event_time_q + {{(OFF_W - WTS_TAS_INTERVAL_W) {1'b0}}, data_step};
        if (gen_kind_q != WTS_TAS_EVENT_ENTRY) begin
          gen_end_q <= gen_event_time_q + {{(OFF_W - WTS_TAS_INTERVAL_W) {1'b0}},
              (gen_kind_q == WTS_TAS_EVENT_CHANGE) ? change_cycle : gen_cycle};
        end
      end
      G_TRIM: begin
        if (trim_step) begin
          gen_time_q <= slot_time_q[slot_last];
          if (slot_kind_q[slot_last] == WTS_TAS_EVENT_CYCLE) begin
            gen_end_q <= slot_time_q[slot_last];
          end
        end
      end
      default: begin
      end
    endcase
  end

  // Compare every slot with the lead time
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      due_time_q <= {SLOTS{1'b0}};
    end else begin
      for (k = 0; k < SLOTS; k = k + 1) begin
        due_time_q[k] <= !offset_before(lead_off, slot_time_q[k]);
      end
    end
  end

  // Pop the due events from the head
  always @(*) begin
    for (k = 0; k < SLOTS; k = k + 1) begin
      due[k] = slot_valid_q[k] && !slot_written_q[k] && due_time_q[k];
    end
    pop_count = {(SLOT_W + 1) {1'b0}};
    pop_last = slot_head_q;
    pop_any_change = 1'b0;
    for (k = 0; k < SLOTS; k = k + 1) begin
      if (pop_count == k[SLOT_W:0] && due[slot_head_q+k[SLOT_W-1:0]]) begin
        pop_count = pop_count + 1'b1;
        pop_last  = slot_head_q + k[SLOT_W-1:0];
        if (slot_kind_q[slot_head_q+k[SLOT_W-1:0]] == WTS_TAS_EVENT_CHANGE) begin
          pop_any_change = 1'b1;
        end
      end
    end
  end

  // Hold and release actions due now, with the last of each kind in schedule
  // order
  always @(*) begin
    for (k = 0; k < SLOTS; k = k + 1) begin
      fire[k] = slot_valid_q[k] && (slot_set[k] || slot_clear[k]) && !slot_fired[k] &&
          !slot_written_q[k] && due[k];
    end
    fire_set = 1'b0;
    fire_clear = 1'b0;
    fire_set_slot = slot_head_q;
    fire_clear_slot = slot_head_q;
    for (k = 0; k < SLOTS; k = k + 1) begin
      if (fire[slot_head_q+k[SLOT_W-1:0]]) begin
        if (slot_set[slot_head_q+k[SLOT_W-1:0]]) begin
          fire_set = 1'b1;
          fire_set_slot = slot_head_q + k[SLOT_W-1:0];
        end else begin
          fire_clear = 1'b1;
          fire_clear_slot = slot_head_q + k[SLOT_W-1:0];
        end
      end
    end
  end

  // Slot bookkeeping
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q <= {SLOTS{1'b0}};
      slot_written_q <= {SLOTS{1'b0}};
      slot_head_q <= {SLOT_W{1'b0}};
      slot_tail_q <= {SLOT_W{1'b0}};
    end else begin
      slot_written_q <= {SLOTS{1'b0}};
      if (flush) begin
        slot_valid_q <= {SLOTS{1'b0}};
        slot_head_q  <= {SLOT_W{1'b0}};
        slot_tail_q  <= {SLOT_W{1'b0}};
      end else begin
        for (k = 0; k < SLOTS; k = k + 1) begin
          if (k[SLOT_W:0] < pop_count) begin
            slot_valid_q[slot_head_q+k[SLOT_W-1:0]] <= 1'b0;
          end
        end
        slot_head_q <= slot_head_q + pop_count[SLOT_W-1:0];
        if (gen_state_q == G_DATA) begin
          slot_valid_q[slot_tail_q] <= 1'b1;
          slot_written_q[slot_tail_q] <= 1'b1;
          slot_tail_q <= slot_tail_q + 1'b1;
        end else if (trim_step) begin
          slot_valid_q[slot_last] <= 1'b0;
          slot_tail_q <= slot_last;
        end
      end
    end
  end

  // Slot contents, written before they become valid
  always @(posedge clk) begin
    if (gen_state_q == G_DATA && !flush) begin
      slot_time_q[slot_tail_q]  <= gen_event_time_q;
      slot_kind_q[slot_tail_q]  <= gen_kind_q;
      slot_index_q[slot_tail_q] <= gen_index_q;
    end
  end

  // Only the outputs that an instance serves keep registers, so that no flop
  // is left for synthesis to remove
  generate
    if (GATE_OUTPUTS != 0) begin : g_gates
      reg [WTS_NUM_TC-1:0] slot_gates_q[0:SLOTS-1];
      reg pop_valid_q;
      reg [WTS_NUM_TC-1:0] pop_gates_q;
      reg pop_change_q;
      reg next_valid_q;
      reg [WTS_TAS_NS_W-1:0] next_ns_q;
      reg [WTS_NUM_TC-1:0] next_gates_q;

      wire slot_any = |slot_valid_q;

      // Event the generator is about to write, known before its slot is
      wire next_known = !flush && (gen_state_q == G_DATA ||
          (gen_state_q == G_DECIDE && want_event && !trim_request));
      wire [WTS_TAS_NS_W-1:0] next_time_ns = (gen_state_q == G_DATA) ?
          gen_event_time_q[WTS_TAS_NS_W-1:0] : decide_time[WTS_TAS_NS_W-1:0];

      always @(posedge clk) begin
        if (gen_state_q == G_DATA && !flush) begin
          slot_gates_q[slot_tail_q] <= ram_rd_data[WTS_TAS_WORD_GATES_LSB+:WTS_NUM_TC];
        end
      end

      // Pop result
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pop_valid_q  <= 1'b0;
          pop_gates_q  <= {WTS_NUM_TC{1'b0}};
          pop_change_q <= 1'b0;
        end else begin
          pop_valid_q  <= !flush && (pop_count != {(SLOT_W + 1) {1'b0}});
          pop_gates_q  <= slot_gates_q[pop_last];
          pop_change_q <= !flush && pop_any_change;
        end
      end

      // Coming event, seen by the prefetch choice: the head slot, else the
      // event being made
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          next_valid_q <= 1'b0;
        end else begin
          // Slots past the change time may still be dropped
          next_valid_q <= !flush && !trim_request && (gen_state_q != G_TRIM) &&
              (slot_any || next_known);
        end
      end

      always @(posedge clk) begin
        next_ns_q <= slot_any ? slot_time_q[slot_head_q][WTS_TAS_NS_W-1:0] : next_time_ns;
        next_gates_q <= slot_gates_q[slot_head_q];
      end

      assign pop_valid = pop_valid_q;
      assign pop_gates = pop_gates_q;
      assign pop_change = pop_change_q;
      assign next_valid = next_valid_q;
      assign next_ns = next_ns_q;
      assign next_gates = next_gates_q;
    end else begin : g_no_gates
      assign pop_valid = 1'b0;
      assign pop_gates = {WTS_NUM_TC{1'b0}};
      assign pop_change = 1'b0;
      assign next_valid = 1'b0;
      assign next_ns = {WTS_TAS_NS_W{1'b0}};
      assign next_gates = {WTS_NUM_TC{1'b0}};
    end

    // Set-hold actions and the entry time of the last one fired
    if (HOLD_ACTIONS != 0) begin : g_set
      reg [SLOTS-1:0] slot_set_q;
      reg hold_set_q;
      reg [CLOSE_W-1:0] hold_set_time_q;

      always @(posedge clk) begin
        if (gen_state_q == G_DATA && !flush) begin
          slot_set_q[slot_tail_q] <= (data_op == WTS_TAS_OP_SET_HOLD);
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          hold_set_q <= 1'b0;
        end else begin
          hold_set_q <= !flush && fire_set;
        end
      end

      always @(posedge clk) begin
        hold_set_time_q <= slot_time_q[fire_set_slot][CLOSE_W-1:0];
      end

      assign slot_set = slot_set_q;
      assign hold_set = hold_set_q;
      assign hold_set_time = hold_set_time_q;
    end else begin : g_no_set
      assign slot_set = {SLOTS{1'b0}};
      assign hold_set = 1'b0;
      assign hold_set_time = {CLOSE_W{1'b0}};
    end

    // Set-release actions, the same way
    if (RELEASE_ACTIONS != 0) begin : g_clear
      reg [SLOTS-1:0] slot_clear_q;
      reg hold_clear_q;
      reg [CLOSE_W-1:0] hold_clear_time_q;

      always @(posedge clk) begin
        if (gen_state_q == G_DATA && !flush) begin
          slot_clear_q[slot_tail_q] <= (data_op == WTS_TAS_OP_SET_RELEASE);
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          hold_clear_q <= 1'b0;
        end else begin
          hold_clear_q <= !flush && fire_clear;
        end
      end

      always @(posedge clk) begin
        hold_clear_time_q <= slot_time_q[fire_clear_slot][CLOSE_W-1:0];
      end

      assign slot_clear = slot_clear_q;
      assign hold_clear = hold_clear_q;
      assign hold_clear_time = hold_clear_time_q;
    end else begin : g_no_clear
      assign slot_clear = {SLOTS{1'b0}};
      assign hold_clear = 1'b0;
      assign hold_clear_time = {CLOSE_W{1'b0}};
    end

    // Mark a fired action so that it acts once
    if (HOLD_ACTIONS != 0 || RELEASE_ACTIONS != 0) begin : g_fired
      reg [SLOTS-1:0] slot_fired_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          slot_fired_q <= {SLOTS{1'b0}};
        end else begin
          slot_fired_q <= slot_fired_q | fire;
          if (gen_state_q == G_DATA && !flush) begin
            slot_fired_q[slot_tail_q] <= 1'b0;
          end
        end
      end

      assign slot_fired = slot_fired_q;
    end else begin : g_no_fired
      assign slot_fired = {SLOTS{1'b0}};
    end
  endgenerate

  assign ram_rd_req  = issue_want;
  assign ram_rd_addr = {issue_bank, issue_index};

endmodule

// Next close tracker of one port

module wts_tas_track (
    clk,
    rst_n,
    lead_off,
    now_off,
    flush,
    restart,
    change_arm,
    change_time,
    change_skip,
    change_bank,
    change_len,
    change_cycle,
    change_far,
    never_close,
    ram_grant,
    ram_rd_data,
    ram_rd_req,
    ram_rd_addr,
    close_valid,
    close_report
);

  `include "wts_defs.vh"
  `include "wts_tas.vh"

  localparam integer CONTEXTS = WTS_NUM_TC + 1;
  localparam integer ANCHOR = WTS_NUM_TC;
  localparam integer CTX_W = 4;
  localparam integer OFF_W = WTS_TAS_OFF_W;
  localparam integer CLOSE_W = WTS_TAS_CLOSE_W;
  localparam integer REPORT_W = WTS_TAS_REPORT_W;
  localparam integer LEN_W = WTS_TAS_LIST_LEN_W;
  localparam integer INDEX_W = WTS_TAS_ENTRY_INDEX_W;
  localparam integer WAIT_W = 2;
  localparam [WAIT_W-1:0] WAIT_WRITE = 2'd2;
  localparam integer SETTLE_W = 3;
  localparam [SETTLE_W-1:0] SETTLE_INIT = 3'd5;
  localparam [LEN_W-1:0] FIRST_NEXT = {{(LEN_W - 1) {1'b0}}, 1'b1};
  localparam [OFF_W-1:0] SETUP_OFF = {{(OFF_W - 32) {1'b0}}, WTS_TAS_SETUP_NS};
  localparam [OFF_W-1:0] HORIZON_OFF = {{(OFF_W - 32) {1'b0}}, WTS_TAS_HORIZON_NS};

  input wire clk;
  input wire rst_n;
  input wire [OFF_W-1:0] lead_off;
  input wire [OFF_W-1:0] now_off;
  input wire flush;
  input wire restart;
  input wire change_arm;
  input wire [OFF_W-1:0] change_time;
  input wire [OFF_W-1:0] change_skip;
  input wire change_bank;
  input wire [LEN_W-1:0] change_len;
  input wire [WTS_TAS_INTERVAL_W-1:0] change_cycle;
  input wire change_far;
  input wire [WTS_NUM_TC-1:0] never_close;
  input wire ram_grant;
  // Only the gates and the interval of an entry are read
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [WTS_TAS_WORD_W-1:0] ram_rd_data;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire ram_rd_req;
  output wire [WTS_TAS_RAM_ADDR_W-1:0] ram_rd_addr;
  output wire close_valid;
  output wire [WTS_NUM_TC*REPORT_W-1:0] close_report;

  // Walk position, the next event not read. A context that has taken the
  // change walks the new list, the others the list of the last restart.
  reg [CONTEXTS-1:0] ctx_run_q;
  reg [CONTEXTS-1:0] ctx_armed_q;
  reg [CONTEXTS-1:0] ctx_bank_q;
  reg [CONTEXTS-1:0] ctx_new_q;
  reg [LEN_W-1:0] run_len_q;
  reg [WTS_TAS_INTERVAL_W-1:0] run_cycle_q;
  reg [LEN_W-1:0] ctx_index_q[0:CONTEXTS-1];
  reg [OFF_W-1:0] ctx_time_q[0:CONTEXTS-1];
  reg [OFF_W-1:0] ctx_end_q[0:CONTEXTS-1];

  // Class state and held close. A held close is read within the horizon and
  // let go once passed, so its low bits place it, and a passed flag keeps it
  // in the past however long it is held.
  reg [CONTEXTS-1:0] ctx_open_q;
  reg [CONTEXTS-1:0] ctx_pending_q;
  reg [CLOSE_W-1:0] ctx_close_q[0:CONTEXTS-1];
  reg [CONTEXTS-1:0] ctx_passed_q;
  reg [WTS_NUM_TC-1:0] anchor_gates_q;

  // Pipeline occupancy
  reg [CONTEXTS-1:0] ctx_busy_q;
  reg [WAIT_W-1:0] ctx_wait_q[0:CONTEXTS-1];

  // Registered compares
  reg [CONTEXTS-1:0] before_end_q;
  reg [CONTEXTS-1:0] at_change_q;
  reg [CONTEXTS-1:0] end_skip_q;
  reg [CONTEXTS-1:0] ahead_q;
  reg [CONTEXTS-1:0] passed_q;
  reg anchor_due_q;

  // Barrier and horizon
  reg barrier_q;
  reg [SETTLE_W-1:0] settle_q;
  reg [OFF_W-1:0] barrier_off_q;
  reg [OFF_W-1:0] horizon_off_q;
  reg [OFF_W-1:0] limit_q;

  // Read pipeline
  reg s1_valid_q;
  reg [CTX_W-1:0] s1_ctx_q;
  reg [1:0] s1_kind_q;
  reg [OFF_W-1:0] s1_time_q;
  reg s2_valid_q;
  reg [CTX_W-1:0] s2_ctx_q;
  reg [1:0] s2_kind_q;
  reg [OFF_W-1:0] s2_time_q;
  reg [WTS_NUM_TC-1:0] s2_gates_q;
  reg [WTS_TAS_INTERVAL_W-1:0] s2_step_q;
  reg s3_valid_q;
  reg [CTX_W-1:0] s3_ctx_q;
  reg [1:0] s3_kind_q;
  reg [CLOSE_W-1:0] s3_time_q;
  reg [WTS_NUM_TC-1:0] s3_gates_q;
  reg [OFF_W-1:0] s3_next_q;
  reg [OFF_W-1:0] s3_end_q;
  reg s3_passed_q;

  // Reported closes
  reg [REPORT_W-1:0] report_q[0:WTS_NUM_TC-1];
  reg close_valid_q;

  reg [CONTEXTS-1:0] entry_left;
  reg [CONTEXTS-1:0] take_change;
  reg [CONTEXTS-1:0] change_later;
  reg [1:0] event_kind[0:CONTEXTS-1];
  reg [OFF_W-1:0] event_time[0:CONTEXTS-1];
  reg [CONTEXTS-1:0] fresh;
  reg [CONTEXTS-1:0] want;
  reg [1:0] pick_kind;
  reg [OFF_W-1:0] pick_time;
  reg pick_bank;
  reg [INDEX_W-1:0] pick_index;
  reg [REPORT_W-1:0] report_next[0:WTS_NUM_TC-1];
  reg [OFF_W-1:0] report_distance;
  integer c;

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

  function close_passed;
    input [CLOSE_W-1:0] now;
    input [CLOSE_W-1:0] close;
    reg [CLOSE_W-1:0] difference;
    begin
      difference   = now - close;
      close_passed = !difference[CLOSE_W-1];
    end
  endfunction

  wire [LEN_W-1:0] ctx_len[0:CONTEXTS-1];
  wire [WTS_TAS_INTERVAL_W-1:0] ctx_cycle[0:CONTEXTS-1];

  genvar g;
  generate
    for (g = 0; g < CONTEXTS; g = g + 1) begin : g_params
      assign ctx_len[g]   = ctx_new_q[g] ? change_len : run_len_q;
      assign ctx_cycle[g] = ctx_new_q[g] ? change_cycle : run_cycle_q;
    end
  endgenerate

  // The index alone picks the context
  /* verilator lint_off UNUSEDSIGNAL */
  wire [WTS_NUM_TC-1:0] class_grant;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [2:0] class_grant_index;
  wire drop = flush || restart;
  wire anchor_pick = want[ANCHOR];
  wire [CTX_W-1:0] pick = anchor_pick ? ANCHOR[CTX_W-1:0] : {1'b0, class_grant_index};
  wire issue = (|want) && ram_grant && !drop;

  // Decide the next event of each context
  always @(*) begin
    for (c = 0; c < CONTEXTS; c = c + 1) begin
      entry_left[c] = (ctx_index_q[c] < ctx_len[c]) && before_end_q[c];
      take_change[c] = ctx_armed_q[c] &&
          (!ctx_run_q[c] || (entry_left[c] ? at_change_q[c] : end_skip_q[c]));
      change_later[c] = take_change[c] && change_far;
      if (take_change[c]) begin
        event_kind[c] = WTS_TAS_EVENT_CHANGE;
        event_time[c] = change_time;
      end else if (entry_left[c]) begin
        event_kind[c] = WTS_TAS_EVENT_ENTRY;
        event_time[c] = ctx_time_q[c];
      end else begin
        event_kind[c] = WTS_TAS_EVENT_CYCLE;
        event_time[c] = ctx_end_q[c];
      end
      fresh[c] = !ctx_busy_q[c] && (ctx_wait_q[c] == {WAIT_W{1'b0}}) &&
          (settle_q == {SETTLE_W{1'b0}});
    end
  end

  // Pick a context to read. A class stops at an open entry behind a held
  // close, and the anchor reads an event only once the lead time reaches it.
  always @(*) begin
    for (c = 0; c < WTS_NUM_TC; c = c + 1) begin
      want[c] = fresh[c] && (ctx_run_q[c] || ctx_armed_q[c]) && ahead_q[c] && !never_close[c] &&
          !(ctx_open_q[c] && ctx_pending_q[c]);
    end
    want[ANCHOR] = fresh[ANCHOR] && (ctx_run_q[ANCHOR] || ctx_armed_q[ANCHOR]) &&
        ahead_q[ANCHOR] && anchor_due_q;
  end

  wts_rr_arb #(
      .N(WTS_NUM_TC)
  ) u_class_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(want[WTS_NUM_TC-1:0]),
      .advance(issue && !anchor_pick),
      .grant(class_grant),
      .grant_index(class_grant_index)
  );

  // Select the picked event
  always @(*) begin
    pick_kind = event_kind[pick];
    pick_time = event_time[pick];
    pick_bank = (pick_kind == WTS_TAS_EVENT_CHANGE) ? change_bank : ctx_bank_q[pick];
    pick_index = (pick_kind == WTS_TAS_EVENT_ENTRY) ? ctx_index_q[pick][INDEX_W-1:0] :
        {INDEX_W{1'b0}};
  end

  // Compute the barrier and the read limit. Until a new change time is known,
  // no context reads an event at or after the request time plus the setup
  // time, because the change or its extension can replace any later event.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      barrier_q <= 1'b0;
      settle_q <= {SETTLE_W{1'b0}};
      barrier_off_q <= {OFF_W{1'b0}};
      horizon_off_q <= {OFF_W{1'b0}};
      limit_q <= {OFF_W{1'b0}};
    end else begin
      if (settle_q != {SETTLE_W{1'b0}}) begin
        settle_q <= settle_q - 1'b1;
      end
      if (flush) begin
        barrier_q <= 1'b0;
        settle_q  <= SETTLE_INIT;
      end else if (restart) begin
        barrier_q <= 1'b1;
        settle_q <= SETTLE_INIT;
        barrier_off_q <= lead_off + SETUP_OFF;
      end else if (change_arm) begin
        barrier_q <= 1'b0;
        settle_q  <= SETTLE_INIT;
      end
      horizon_off_q <= lead_off + HORIZON_OFF;
      limit_q <= barrier_q ? barrier_off_q : horizon_off_q;
    end
  end

  // Compare each context. A change that the generators do not know yet lies
  // beyond everything that a context can read.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      before_end_q <= {CONTEXTS{1'b0}};
      at_change_q <= {CONTEXTS{1'b0}};
      end_skip_q <= {CONTEXTS{1'b0}};
      ahead_q <= {CONTEXTS{1'b0}};
      passed_q <= {CONTEXTS{1'b0}};
      anchor_due_q <= 1'b0;
    end else begin
      for (c = 0; c < CONTEXTS; c = c + 1) begin
        before_end_q[c] <= offset_before(ctx_time_q[c], ctx_end_q[c]);
        at_change_q[c] <= !change_far && !offset_before(ctx_time_q[c], change_time);
        end_skip_q[c] <= !change_far && !offset_before(ctx_end_q[c], change_skip);
        ahead_q[c] <= !change_later[c] && offset_before(event_time[c], limit_q);
        passed_q[c] <= close_passed(now_off[CLOSE_W-1:0], ctx_close_q[c]);
      end
      anchor_due_q <= !change_later[ANCHOR] && !offset_before(lead_off, event_time[ANCHOR]);
    end
  end

  // Add the interval and the cycle time
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= issue;
      s2_valid_q <= s1_valid_q && !drop;
      s3_valid_q <= s2_valid_q && !drop;
    end
  end

  // The cycle time of a context stays until its own write-back
  wire [WTS_TAS_INTERVAL_W-1:0] s2_cycle = (s2_kind_q == WTS_TAS_EVENT_CHANGE) ?
      change_cycle : ctx_cycle[s2_ctx_q];
  wire [WTS_TAS_INTERVAL_W-1:0] data_interval =
      ram_rd_data[WTS_TAS_WORD_INTERVAL_LSB+:WTS_TAS_INTERVAL_W];

  always @(posedge clk) begin
    s1_ctx_q <= pick;
    s1_kind_q <= pick_kind;
    s1_time_q <= pick_time;

    s2_ctx_q <= s1_ctx_q;
    s2_kind_q <= s1_kind_q;
    s2_time_q <= s1_time_q;
    s2_gates_q <= ram_rd_data[WTS_TAS_WORD_GATES_LSB+:WTS_NUM_TC];
    s2_step_q <= (data_interval < WTS_TAS_MIN_INTERVAL) ? WTS_TAS_MIN_INTERVAL : data_interval;

    s3_ctx_q <= s2_ctx_q;
    s3_kind_q <= s2_kind_q;
    s3_time_q <= s2_time_q[CLOSE_W-1:0];
    s3_gates_q <= s2_gates_q;
    s3_next_q <= s2_time_q + {{(OFF_W - WTS_TAS_INTERVAL_W) {1'b0}}, s2_step_q};
    s3_end_q <= s2_time_q + {{(OFF_W - WTS_TAS_INTERVAL_W) {1'b0}}, s2_cycle};
    s3_passed_q <= !offset_before(now_off, s2_time_q);
  end

  wire write_back = s3_valid_q && !drop;

  // Update the context state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_run_q <= {CONTEXTS{1'b0}};
      ctx_armed_q <= {CONTEXTS{1'b0}};
      ctx_bank_q <= {CONTEXTS{1'b0}};
      ctx_new_q <= {CONTEXTS{1'b0}};
      run_len_q <= {LEN_W{1'b0}};
      run_cycle_q <= {WTS_TAS_INTERVAL_W{1'b0}};
      ctx_open_q <= {CONTEXTS{1'b1}};
      ctx_pending_q <= {CONTEXTS{1'b0}};
      ctx_busy_q <= {CONTEXTS{1'b0}};
      anchor_gates_q <= {WTS_NUM_TC{1'b1}};
      for (c = 0; c < CONTEXTS; c = c + 1) begin
        ctx_index_q[c] <= {LEN_W{1'b0}};
        ctx_wait_q[c]  <= {WAIT_W{1'b0}};
      end
    end else if (flush) begin
      ctx_run_q <= {CONTEXTS{1'b0}};
      ctx_armed_q <= {CONTEXTS{1'b0}};
      ctx_open_q <= {CONTEXTS{1'b1}};
      ctx_pending_q <= {CONTEXTS{1'b0}};
      ctx_busy_q <= {CONTEXTS{1'b0}};
      anchor_gates_q <= {WTS_NUM_TC{1'b1}};
      for (c = 0; c < CONTEXTS; c = c + 1) begin
        ctx_wait_q[c] <= {WAIT_W{1'b0}};
      end
    end else if (restart) begin
      // Restart every class from the anchor, which lies before the barrier.
      // The change parameters are still those of the list the anchor walks.
      ctx_busy_q  <= {CONTEXTS{1'b0}};
      ctx_new_q   <= {CONTEXTS{1'b0}};
      run_len_q   <= ctx_len[ANCHOR];
      run_cycle_q <= ctx_cycle[ANCHOR];
      for (c = 0; c < WTS_NUM_TC; c = c + 1) begin
        ctx_run_q[c] <= ctx_run_q[ANCHOR];
        ctx_armed_q[c] <= ctx_armed_q[ANCHOR];
        ctx_bank_q[c] <= ctx_bank_q[ANCHOR];
        ctx_index_q[c] <= ctx_index_q[ANCHOR];
        ctx_open_q[c] <= anchor_gates_q[c];
        ctx_pending_q[c] <= !anchor_gates_q[c];
        ctx_wait_q[c] <= {WAIT_W{1'b0}};
      end
      ctx_wait_q[ANCHOR] <= {WAIT_W{1'b0}};
    end else begin
      for (c = 0; c < CONTEXTS; c = c + 1) begin
        if (ctx_wait_q[c] != {WAIT_W{1'b0}}) begin
          ctx_wait_q[c] <= ctx_wait_q[c] - 1'b1;
        end

        // Release a held close once passed
        if (fresh[c] && ctx_pending_q[c] && (passed_q[c] || ctx_passed_q[c])) begin
          ctx_pending_q[c] <= 1'b0;
        end
        if (change_arm) begin
          ctx_armed_q[c] <= 1'b1;
        end
      end
      if (issue) begin
        ctx_busy_q[pick] <= 1'b1;
      end

      // Step past the event read
      if (write_back) begin
        ctx_busy_q[s3_ctx_q] <= 1'b0;
        ctx_wait_q[s3_ctx_q] <= WAIT_WRITE;
        ctx_index_q[s3_ctx_q] <= (s3_kind_q == WTS_TAS_EVENT_ENTRY) ?
            ctx_index_q[s3_ctx_q] + 1'b1 : FIRST_NEXT;
        if (s3_kind_q == WTS_TAS_EVENT_CHANGE) begin
          ctx_run_q[s3_ctx_q]   <= 1'b1;
          ctx_armed_q[s3_ctx_q] <= change_arm;
          ctx_bank_q[s3_ctx_q]  <= change_bank;
          ctx_new_q[s3_ctx_q]   <= 1'b1;
        end
        if (s3_ctx_q == ANCHOR[CTX_W-1:0]) begin
          anchor_gates_q <= s3_gates_q;
        end else if (ctx_open_q[s3_ctx_q] && !s3_gates_q[s3_ctx_q[2:0]]) begin
          ctx_open_q[s3_ctx_q] <= 1'b0;
          ctx_pending_q[s3_ctx_q] <= 1'b1;
        end else if (!ctx_open_q[s3_ctx_q] && s3_gates_q[s3_ctx_q[2:0]]) begin
          ctx_open_q[s3_ctx_q] <= 1'b1;
        end
      end
    end
  end

  // Update the context times
  always @(posedge clk) begin
    if (restart && !flush) begin
      for (c = 0; c < WTS_NUM_TC; c = c + 1) begin
        ctx_time_q[c]  <= ctx_time_q[ANCHOR];
        ctx_end_q[c]   <= ctx_end_q[ANCHOR];
        ctx_close_q[c] <= ctx_close_q[ANCHOR];
      end
    end else if (write_back && !flush) begin
      ctx_time_q[s3_ctx_q] <= s3_next_q;
      if (s3_kind_q != WTS_TAS_EVENT_ENTRY) begin
        ctx_end_q[s3_ctx_q] <= s3_end_q;
      end
      if (s3_ctx_q == ANCHOR[CTX_W-1:0] ||
          (ctx_open_q[s3_ctx_q] && !s3_gates_q[s3_ctx_q[2:0]])) begin
        ctx_close_q[s3_ctx_q] <= s3_time_q;
      end
    end
  end

  // Mark every held close once the distributed time passes it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_passed_q <= {CONTEXTS{1'b1}};
    end else if (flush) begin
      ctx_passed_q <= {CONTEXTS{1'b1}};
    end else if (restart) begin
      ctx_passed_q <= {CONTEXTS{ctx_passed_q[ANCHOR]}};
    end else begin
      // The compare follows a written close once the context is fresh again
      for (c = 0; c < CONTEXTS; c = c + 1) begin
        if (fresh[c] && passed_q[c]) begin
          ctx_passed_q[c] <= 1'b1;
        end
      end
      if (write_back && (s3_ctx_q == ANCHOR[CTX_W-1:0] ||
          (ctx_open_q[s3_ctx_q] && !s3_gates_q[s3_ctx_q[2:0]]))) begin
        ctx_passed_q[s3_ctx_q] <= s3_passed_q;
      end
    end
  end

  // Report the held close, else the next event, as its low offset bits with
  // a flag for a close already passed and one for a close at or beyond the
  // horizon
  always @(*) begin
    for (c = 0; c < WTS_NUM_TC; c = c + 1) begin
      report_distance = event_time[c] - lead_off;
      report_next[c]  = {2'b00, event_time[c][CLOSE_W-1:0]};
      if (ctx_pending_q[c] || !ctx_open_q[c]) begin
        report_next[c] = {2'b00, ctx_close_q[c]};
        if (ctx_passed_q[c] || passed_q[c]) begin
          report_next[c][WTS_TAS_REPORT_PAST] = 1'b1;
        end
      end else if (change_later[c]) begin
        report_next[c][WTS_TAS_REPORT_BEYOND] = 1'b1;
      end else if (report_distance[OFF_W-1]) begin
        report_next[c][WTS_TAS_REPORT_PAST] = 1'b1;
      end else if (report_distance >= HORIZON_OFF) begin
        report_next[c][WTS_TAS_REPORT_BEYOND] = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    for (c = 0; c < WTS_NUM_TC; c = c + 1) begin
      if (fresh[c]) begin
        report_q[c] <= report_next[c];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_valid_q <= 1'b0;
    end else begin
      close_valid_q <= !drop && !change_arm && (settle_q == {SETTLE_W{1'b0}}) &&
          (ctx_run_q[ANCHOR] || ctx_armed_q[ANCHOR]);
    end
  end

  assign ram_rd_req  = (|want) && !drop;
  assign ram_rd_addr = {pick_bank, pick_index};
  assign close_valid = close_valid_q;

  generate
    for (g = 0; g < WTS_NUM_TC; g = g + 1) begin : g_report
      assign close_report[g*REPORT_W+:REPORT_W] = report_q[g];
    end
  endgenerate

endmodule

// Next close tracker of one port

module wts_tas_track (
    clk,
    rst_n,
    lead_time,
    now_time,
    flush,
    restart,
    change_arm,
    change_time,
    change_skip,
    change_bank,
    change_len,
    change_cycle,
    never_close,
    ram_grant,
    ram_rd_data,
    ram_rd_req,
    ram_rd_addr,
    close_valid,
    close_time
);

  `include "wts_defs.vh"
  `include "wts_tas.vh"
  `include "wts_tas_time.vh"

  localparam integer CONTEXTS = WTS_NUM_TC + 1;
  localparam integer ANCHOR = WTS_NUM_TC;
  localparam integer CTX_W = 4;
  localparam integer TIME_W = WTS_TAS_TIME_W;
  localparam integer NS_W = WTS_TAS_NS_W;
  localparam integer SEC_W = WTS_TAS_SEC_W;
  localparam integer SEC_LSB = WTS_TAS_NS_W;
  localparam integer LEN_W = WTS_TAS_LIST_LEN_W;
  localparam integer INDEX_W = WTS_TAS_ENTRY_INDEX_W;
  localparam integer SUM_W = WTS_TAS_NS_SUM_W;
  localparam integer WAIT_W = 2;
  localparam [WAIT_W-1:0] WAIT_WRITE = 2'd2;
  localparam integer SETTLE_W = 3;
  localparam [SETTLE_W-1:0] SETTLE_INIT = 3'd5;
  localparam [LEN_W-1:0] FIRST_NEXT = {{(LEN_W - 1) {1'b0}}, 1'b1};

  input wire clk;
  input wire rst_n;
  input wire [TIME_W-1:0] lead_time;
  input wire [TIME_W-1:0] now_time;
  input wire flush;
  input wire restart;
  input wire change_arm;
  input wire [TIME_W-1:0] change_time;
  input wire [TIME_W-1:0] change_skip;
  input wire change_bank;
  input wire [LEN_W-1:0] change_len;
  input wire [WTS_TAS_INTERVAL_W-1:0] change_cycle;
  input wire [WTS_NUM_TC-1:0] never_close;
  input wire ram_grant;
  // Only the gates and the interval of an entry are read
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [WTS_TAS_WORD_W-1:0] ram_rd_data;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire ram_rd_req;
  output wire [WTS_TAS_RAM_ADDR_W-1:0] ram_rd_addr;
  output wire close_valid;
  output wire [WTS_NUM_TC*TIME_W-1:0] close_time;

  // Walk position, the next event not read
  reg [CONTEXTS-1:0] ctx_run_q;
  reg [CONTEXTS-1:0] ctx_armed_q;
  reg [CONTEXTS-1:0] ctx_bank_q;
  reg [LEN_W-1:0] ctx_len_q[0:CONTEXTS-1];
  reg [WTS_TAS_INTERVAL_W-1:0] ctx_cycle_q[0:CONTEXTS-1];
  reg [LEN_W-1:0] ctx_index_q[0:CONTEXTS-1];
  reg [TIME_W-1:0] ctx_time_q[0:CONTEXTS-1];
  reg [TIME_W-1:0] ctx_end_q[0:CONTEXTS-1];

  // Class state and held close
  reg [CONTEXTS-1:0] ctx_open_q;
  reg [CONTEXTS-1:0] ctx_pending_q;
  reg [TIME_W-1:0] ctx_close_q[0:CONTEXTS-1];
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
  reg [SEC_W-1:0] barrier_sec_q;
  reg [NS_W:0] barrier_sum_q;
  reg [TIME_W-1:0] barrier_time_q;
  reg [SEC_W-1:0] horizon_sec_q;
  reg [NS_W:0] horizon_sum_q;
  reg [TIME_W-1:0] horizon_time_q;
  reg [TIME_W-1:0] limit_q;

  // Read pipeline
  reg s1_valid_q;
  reg [CTX_W-1:0] s1_ctx_q;
  reg [1:0] s1_kind_q;
  reg [TIME_W-1:0] s1_time_q;
  reg [WTS_TAS_INTERVAL_W-1:0] s1_cycle_q;
  reg s2_valid_q;
  reg [CTX_W-1:0] s2_ctx_q;
  reg [1:0] s2_kind_q;
  reg [TIME_W-1:0] s2_time_q;
  reg [WTS_NUM_TC-1:0] s2_gates_q;
  reg [SUM_W-1:0] s2_next_sum_q;
  reg [SUM_W-1:0] s2_end_sum_q;
  reg s3_valid_q;
  reg [CTX_W-1:0] s3_ctx_q;
  reg [1:0] s3_kind_q;
  reg [TIME_W-1:0] s3_time_q;
  reg [WTS_NUM_TC-1:0] s3_gates_q;
  reg [TIME_W-1:0] s3_next_q;
  reg [TIME_W-1:0] s3_end_q;

  // Reported closes
  reg [TIME_W-1:0] report_q[0:WTS_NUM_TC-1];
  reg close_valid_q;

  reg [CONTEXTS-1:0] entry_left;
  reg [CONTEXTS-1:0] take_change;
  reg [1:0] event_kind[0:CONTEXTS-1];
  reg [TIME_W-1:0] event_time[0:CONTEXTS-1];
  reg [CONTEXTS-1:0] fresh;
  reg [CONTEXTS-1:0] want;
  reg [1:0] pick_kind;
  reg [TIME_W-1:0] pick_time;
  reg [WTS_TAS_INTERVAL_W-1:0] pick_cycle;
  reg pick_bank;
  reg [INDEX_W-1:0] pick_index;
  integer c;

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
      entry_left[c] = (ctx_index_q[c] < ctx_len_q[c]) && before_end_q[c];
      take_change[c] = ctx_armed_q[c] &&
          (!ctx_run_q[c] || (entry_left[c] ? at_change_q[c] : end_skip_q[c]));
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
    pick_cycle = (pick_kind == WTS_TAS_EVENT_CHANGE) ? change_cycle : ctx_cycle_q[pick];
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
      barrier_sec_q <= {SEC_W{1'b0}};
      barrier_sum_q <= {(NS_W + 1) {1'b0}};
      barrier_time_q <= {TIME_W{1'b0}};
      horizon_sec_q <= {SEC_W{1'b0}};
      horizon_sum_q <= {(NS_W + 1) {1'b0}};
      horizon_time_q <= {TIME_W{1'b0}};
      limit_q <= {TIME_W{1'b0}};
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
        barrier_sec_q <= lead_time[SEC_LSB+:SEC_W];
        barrier_sum_q <= {1'b0, lead_time[NS_W-1:0]} + WTS_TAS_SETUP_NS[NS_W:0];
      end else if (change_arm) begin
        barrier_q <= 1'b0;
        settle_q  <= SETTLE_INIT;
      end
      barrier_time_q <= (barrier_sum_q >= {1'b0, WTS_TAS_NS_PER_SEC}) ?
          {barrier_sec_q + 1'b1, barrier_sum_q[NS_W-1:0] - WTS_TAS_NS_PER_SEC} :
          {barrier_sec_q, barrier_sum_q[NS_W-1:0]};
      horizon_sec_q <= lead_time[SEC_LSB+:SEC_W];
      horizon_sum_q <= {1'b0, lead_time[NS_W-1:0]} + WTS_TAS_HORIZON_NS[NS_W:0];
      horizon_time_q <= (horizon_sum_q >= {1'b0, WTS_TAS_NS_PER_SEC}) ?
          {horizon_sec_q + 1'b1, horizon_sum_q[NS_W-1:0] - WTS_TAS_NS_PER_SEC} :
          {horizon_sec_q, horizon_sum_q[NS_W-1:0]};
      limit_q <= barrier_q ? barrier_time_q : horizon_time_q;
    end
  end

  // Compare each context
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
        before_end_q[c] <= ctx_time_q[c] < ctx_end_q[c];
        at_change_q[c] <= ctx_time_q[c] >= change_time;
        end_skip_q[c] <= ctx_end_q[c] >= change_skip;
        ahead_q[c] <= event_time[c] < limit_q;
        passed_q[c] <= now_time >= ctx_close_q[c];
      end
      anchor_due_q <= lead_time >= event_time[ANCHOR];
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

  always @(posedge clk) begin
    s1_ctx_q   <= pick;
    s1_kind_q  <= pick_kind;
    s1_time_q  <= pick_time;
    s1_cycle_q <= pick_cycle;

    s2_ctx_q <= s1_ctx_q;
    s2_kind_q <= s1_kind_q;
    s2_time_q <= s1_time_q;
    s2_gates_q <= ram_rd_data[WTS_TAS_WORD_GATES_LSB+:WTS_NUM_TC];
    s2_next_sum_q <= {4'd0, s1_time_q[NS_W-1:0]} + {2'd0, (ram_rd_data[WTS_TAS_WORD_INTERVAL_LSB+:
        WTS_TAS_INTERVAL_W] < WTS_TAS_MIN_INTERVAL) ? WTS_TAS_MIN_INTERVAL :
        ram_rd_data[WTS_TAS_WORD_INTERVAL_LSB+:WTS_TAS_INTERVAL_W]};
    s2_end_sum_q <= {4'd0, s1_time_q[NS_W-1:0]} + {2'd0, s1_cycle_q};

    s3_ctx_q <= s2_ctx_q;
    s3_kind_q <= s2_kind_q;
    s3_time_q <= s2_time_q;
    s3_gates_q <= s2_gates_q;
    s3_next_q <= wts_tas_time_norm(s2_time_q[SEC_LSB+:SEC_W], s2_next_sum_q);
    s3_end_q <= wts_tas_time_norm(s2_time_q[SEC_LSB+:SEC_W], s2_end_sum_q);
  end

  wire write_back = s3_valid_q && !drop;

  // Update the context state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_run_q <= {CONTEXTS{1'b0}};
      ctx_armed_q <= {CONTEXTS{1'b0}};
      ctx_bank_q <= {CONTEXTS{1'b0}};
      ctx_open_q <= {CONTEXTS{1'b1}};
      ctx_pending_q <= {CONTEXTS{1'b0}};
      ctx_busy_q <= {CONTEXTS{1'b0}};
      anchor_gates_q <= {WTS_NUM_TC{1'b1}};
      for (c = 0; c < CONTEXTS; c = c + 1) begin
        ctx_len_q[c] <= {LEN_W{1'b0}};
        ctx_cycle_q[c] <= {WTS_TAS_INTERVAL_W{1'b0}};
        ctx_index_q[c] <= {LEN_W{1'b0}};
        ctx_wait_q[c] <= {WAIT_W{1'b0}};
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
      // Restart every class from the anchor, which lies before the barrier
      ctx_busy_q <= {CONTEXTS{1'b0}};
      for (c = 0; c < WTS_NUM_TC; c = c + 1) begin
        ctx_run_q[c] <= ctx_run_q[ANCHOR];
        ctx_armed_q[c] <= ctx_armed_q[ANCHOR];
        ctx_bank_q[c] <= ctx_bank_q[ANCHOR];
        ctx_len_q[c] <= ctx_len_q[ANCHOR];
        ctx_cycle_q[c] <= ctx_cycle_q[ANCHOR];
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
        if (fresh[c] && ctx_pending_q[c] && passed_q[c]) begin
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
          ctx_run_q[s3_ctx_q] <= 1'b1;
          ctx_armed_q[s3_ctx_q] <= change_arm;
          ctx_bank_q[s3_ctx_q] <= change_bank;
          ctx_len_q[s3_ctx_q] <= change_len;
          ctx_cycle_q[s3_ctx_q] <= change_cycle;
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

  // Report the held close, else the next event
  always @(posedge clk) begin
    for (c = 0; c < WTS_NUM_TC; c = c + 1) begin
      if (fresh[c]) begin
        report_q[c] <= (ctx_pending_q[c] || !ctx_open_q[c]) ? ctx_close_q[c] : event_time[c];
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

  assign ram_rd_req = (|want) && !drop;
  assign ram_rd_addr = {pick_bank, pick_index};
  assign close_valid = close_valid_q;

  genvar g;
  generate
    for (g = 0; g < WTS_NUM_TC; g = g + 1) begin : g_report
      assign close_time[g*TIME_W+:TIME_W] = report_q[g];
    end
  endgenerate

endmodule

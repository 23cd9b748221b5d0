// Drop event merge

module wts_bm_drop (
    clk,
    rst_n,
    copy_valid,
    copy_port,
    copy_mask,
    copy_outcome,
    copy_tc,
    decision_valid,
    decision_port,
    decision_reason,
    retire_valid,
    retire_port,
    retire_reason,
    queue_valid,
    queue_port,
    queue_reason,
    queue_egress_port,
    queue_tc,
    bm_drop_valid,
    bm_drop,
    overflow
);

  parameter integer NUM_PORTS = 12;

  `include "wts_defs.vh"
  `include "wts_bm.vh"

  localparam integer OW = WTS_BM_OUTCOME_W;
  localparam integer TCS_W = NUM_PORTS * WTS_TC_W;
  localparam integer COPY_JOB_W = WTS_PORT_W + NUM_PORTS + NUM_PORTS * OW + TCS_W;
  localparam integer SOURCES = 4;
  localparam integer SOURCE_COPY = 0;
  localparam integer SOURCE_DECISION = 1;
  localparam integer SOURCE_RETIRE = 2;
  localparam integer SOURCE_QUEUE = 3;
  localparam integer EVENT_COUNT_W = $clog2(WTS_BM_EVENT_DEPTH + 1);
  localparam integer COPY_COUNT_W = $clog2(WTS_BM_COPY_DROP_DEPTH + 1);

  input wire clk;
  input wire rst_n;
  input wire copy_valid;
  input wire [WTS_PORT_W-1:0] copy_port;
  input wire [NUM_PORTS-1:0] copy_mask;
  input wire [NUM_PORTS * OW-1:0] copy_outcome;
  input wire [TCS_W-1:0] copy_tc;
  input wire decision_valid;
  input wire [WTS_PORT_W-1:0] decision_port;
  input wire [WTS_REASON_W-1:0] decision_reason;
  input wire retire_valid;
  input wire [WTS_PORT_W-1:0] retire_port;
  input wire [WTS_REASON_W-1:0] retire_reason;
  input wire queue_valid;
  input wire [WTS_PORT_W-1:0] queue_port;
  input wire [WTS_REASON_W-1:0] queue_reason;
  input wire [WTS_PORT_W-1:0] queue_egress_port;
  input wire [WTS_TC_W-1:0] queue_tc;
  output reg bm_drop_valid;
  output reg [WTS_DROPS_W-1:0] bm_drop;
  output wire overflow;

  // Build a drop record
  function [WTS_DROPS_W-1:0] drop_record;
    input [WTS_PORT_W-1:0] port;
    input [WTS_REASON_W-1:0] reason;
    input queued;
    input [WTS_PORT_W-1:0] egress_port;
    input [WTS_TC_W-1:0] tc;
    begin
      drop_record = {WTS_DROPS_W{1'b0}};
      drop_record[WTS_DROPS_PORT_LSB+:WTS_PORT_W] = port;
      drop_record[WTS_DROPS_REASON_LSB+:WTS_REASON_W] = reason;
      drop_record[WTS_DROPS_QVALID_LSB] = queued;
      drop_record[WTS_DROPS_QPORT_LSB+:WTS_PORT_W] = egress_port;
      drop_record[WTS_DROPS_QTC_LSB+:WTS_TC_W] = tc;
    end
  endfunction

  wire [SOURCES-1:0] src_full;
  wire [SOURCES-1:0] src_empty;
  wire [SOURCES-1:0] src_pop;
  wire [SOURCES*WTS_DROPS_W-1:0] src_record;
  wire [SOURCES-1:0] src_grant;
  wire [1:0] src_index;

  // Copy drops of one decision, serialized
  wire copy_full;
  wire copy_empty;
  wire [COPY_JOB_W-1:0] copy_job;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [COPY_COUNT_W-1:0] copy_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire copy_pop;

  wts_fifo #(
      .WIDTH(COPY_JOB_W),
      .DEPTH(WTS_BM_COPY_DROP_DEPTH)
  ) u_copy_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(copy_valid),
      .push_data({copy_port, copy_mask, copy_outcome, copy_tc}),
      .full(copy_full),
      .pop(copy_pop),
      .pop_data(copy_job),
      .empty(copy_empty),
      .count(copy_count)
  );

  reg copy_started;
  reg [NUM_PORTS-1:0] copy_left;

  wire [TCS_W-1:0] job_tc = copy_job[0+:TCS_W];
  wire [NUM_PORTS*OW-1:0] job_outcome = copy_job[TCS_W+:NUM_PORTS*OW];
  wire [NUM_PORTS-1:0] job_mask = copy_job[TCS_W+NUM_PORTS*OW+:NUM_PORTS];
  wire [WTS_PORT_W-1:0] job_port = copy_job[COPY_JOB_W-1-:WTS_PORT_W];
  wire [NUM_PORTS-1:0] job_pending = copy_started ? copy_left : job_mask;
  wire [NUM_PORTS-1:0] job_low = job_pending & (~job_pending + 1'b1);
  wire [NUM_PORTS-1:0] job_rest = job_pending & ~job_low;

  reg [WTS_PORT_W-1:0] job_egress;
  integer p;

  always @(*) begin
    job_egress = {WTS_PORT_W{1'b0}};
    for (p = 0; p < NUM_PORTS; p = p + 1) begin
      if (job_low[p]) begin
        job_egress = p[WTS_PORT_W-1:0];
      end
    end
  end

  wire [OW-1:0] job_kind = job_outcome[job_egress*OW+:OW];
  wire [WTS_REASON_W-1:0] job_reason = (job_kind == WTS_BM_OUTCOME_FLUSH) ? WTS_DROP_PORT_FLUSH :
      ((job_kind == WTS_BM_OUTCOME_CELLS) ? WTS_DROP_ADMIT_CELLS : WTS_DROP_ADMIT_DESC);

  assign src_empty[SOURCE_COPY] = copy_empty;
  assign src_full[SOURCE_COPY] = copy_full;
  assign src_record[SOURCE_COPY*WTS_DROPS_W+:WTS_DROPS_W] = drop_record(
      job_port, job_reason, 1'b1, job_egress, job_tc[job_egress*WTS_TC_W+:WTS_TC_W]
  );
  assign copy_pop = src_pop[SOURCE_COPY] && (job_rest == {NUM_PORTS{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_started <= 1'b0;
    end else if (src_pop[SOURCE_COPY]) begin
      copy_started <= (job_rest != {NUM_PORTS{1'b0}});
    end
  end

  always @(posedge clk) begin
    if (src_pop[SOURCE_COPY]) begin
      copy_left <= job_rest;
    end
  end

  // Single events
  wire [WTS_DROPS_W-1:0] single_record[1:SOURCES-1];
  wire [SOURCES-1:1] single_push;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [EVENT_COUNT_W-1:0] single_count[1:SOURCES-1];
  /* verilator lint_on UNUSEDSIGNAL */

  assign single_push[SOURCE_DECISION] = decision_valid;
  assign single_record[SOURCE_DECISION] = drop_record(
      decision_port, decision_reason, 1'b0, {WTS_PORT_W{1'b0}}, {WTS_TC_W{1'b0}}
  );
  assign single_push[SOURCE_RETIRE] = retire_valid;
  assign single_record[SOURCE_RETIRE] = drop_record(
      retire_port, retire_reason, 1'b0, {WTS_PORT_W{1'b0}}, {WTS_TC_W{1'b0}}
  );
  assign single_push[SOURCE_QUEUE] = queue_valid;
  assign single_record[SOURCE_QUEUE] = drop_record(
      queue_port, queue_reason, 1'b1, queue_egress_port, queue_tc
  );

  genvar g;
  generate
    for (g = 1; g < SOURCES; g = g + 1) begin : g_single
      wts_fifo #(
          .WIDTH(WTS_DROPS_W),
          .DEPTH(WTS_BM_EVENT_DEPTH)
      ) u_event_fifo (
          .clk(clk),
          .rst_n(rst_n),
          .push(single_push[g]),
          .push_data(single_record[g]),
          .full(src_full[g]),
          .pop(src_pop[g]),
          .pop_data(src_record[g*WTS_DROPS_W+:WTS_DROPS_W]),
          .empty(src_empty[g]),
          .count(single_count[g])
      );
    end
  endgenerate

  // Send one event per cycle
  wts_rr_arb #(
      .N(SOURCES)
  ) u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(~src_empty),
      .advance(1'b1),
      .grant(src_grant),
      .grant_index(src_index)
  );

  assign src_pop = src_grant;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bm_drop_valid <= 1'b0;
    end else begin
      bm_drop_valid <= |src_grant;
    end
  end

  always @(posedge clk) begin
    bm_drop <= src_record[src_index*WTS_DROPS_W+:WTS_DROPS_W];
  end

  assign overflow = (copy_valid && copy_full) || (decision_valid && src_full[SOURCE_DECISION]) ||
      (retire_valid && src_full[SOURCE_RETIRE]) || (queue_valid && src_full[SOURCE_QUEUE]);

endmodule

// Drop event merge

module wts_bm_drop (
    clk,
    rst_n,
    copy_valid,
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
    queue_stream,
    queue_reason,
    queue_tc,
    queue_pending,
    bm_drop_valid,
    bm_drop,
    overflow
);

  parameter integer NUM_PORTS = 12;

  `include "wts_defs.vh"
  `include "wts_bm.vh"

  localparam integer OW = WTS_BM_OUTCOME_W;
  localparam integer NUM_STREAMS = 2 * NUM_PORTS;
  localparam integer SIDX_W = $clog2(NUM_STREAMS);

  input wire clk;
  input wire rst_n;
  input wire copy_valid;
  input wire [NUM_PORTS-1:0] copy_mask;
  input wire [NUM_PORTS * OW-1:0] copy_outcome;
  input wire [NUM_PORTS * WTS_TC_W-1:0] copy_tc;
  input wire decision_valid;
  input wire [WTS_PORT_W-1:0] decision_port;
  input wire [WTS_REASON_W-1:0] decision_reason;
  input wire retire_valid;
  input wire [WTS_PORT_W-1:0] retire_port;
  input wire [WTS_REASON_W-1:0] retire_reason;
  input wire queue_valid;
  input wire [WTS_STREAM_W-1:0] queue_stream;
  input wire [WTS_REASON_W-1:0] queue_reason;
  input wire [WTS_TC_W-1:0] queue_tc;
  output wire [NUM_STREAMS-1:0] queue_pending;
  output reg bm_drop_valid;
  output reg [WTS_DROPS_W-1:0] bm_drop;
  output wire overflow;

  // Held queue drops, one per egress stream at most, because the stream's
  // read context stays busy until its event has left
  reg [NUM_STREAMS-1:0] held_valid;
  reg [NUM_STREAMS*WTS_TC_W-1:0] held_tc;
  reg [NUM_STREAMS*WTS_REASON_W-1:0] held_reason;
  wire [NUM_STREAMS-1:0] held_send;
  wire [SIDX_W-1:0] queue_index = queue_stream[SIDX_W-1:0];

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_stream_bits = ^queue_stream;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar g;
  generate
    for (g = 0; g < NUM_STREAMS; g = g + 1) begin : g_held
      wire hit = queue_valid && (queue_index == g[SIDX_W-1:0]);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          held_valid[g] <= 1'b0;
        end else begin
          held_valid[g] <= hit || (held_valid[g] && !held_send[g]);
        end
      end

      always @(posedge clk) begin
        if (hit) begin
          held_tc[g*WTS_TC_W+:WTS_TC_W] <= queue_tc;
          held_reason[g*WTS_REASON_W+:WTS_REASON_W] <= queue_reason;
        end
      end
    end
  endgenerate

  assign queue_pending = held_valid;

  // Give each egress port one copy drop per cycle, admission refusals first
  reg [NUM_PORTS-1:0] out_mask;
  reg [NUM_PORTS*WTS_TC_W-1:0] out_tc;
  reg [NUM_PORTS*WTS_REASON_W-1:0] out_reason;
  reg [NUM_STREAMS-1:0] send;
  reg [OW-1:0] outcome;
  integer p;

  always @(*) begin
    out_mask = {NUM_PORTS{1'b0}};
    out_tc = {NUM_PORTS * WTS_TC_W{1'b0}};
    out_reason = {NUM_PORTS * WTS_REASON_W{1'b0}};
    send = {NUM_STREAMS{1'b0}};
    outcome = WTS_BM_OUTCOME_ADMIT;
    for (p = 0; p < NUM_PORTS; p = p + 1) begin
      outcome = copy_outcome[p*OW+:OW];
      if (copy_valid && copy_mask[p]) begin
        out_mask[p] = 1'b1;
        out_tc[p*WTS_TC_W+:WTS_TC_W] = copy_tc[p*WTS_TC_W+:WTS_TC_W];
        if (outcome == WTS_BM_OUTCOME_FLUSH) begin
          out_reason[p*WTS_REASON_W+:WTS_REASON_W] = WTS_DROP_PORT_FLUSH;
        end else if (outcome == WTS_BM_OUTCOME_CELLS) begin
          out_reason[p*WTS_REASON_W+:WTS_REASON_W] = WTS_DROP_ADMIT_CELLS;
        end else begin
          out_reason[p*WTS_REASON_W+:WTS_REASON_W] = WTS_DROP_ADMIT_DESC;
        end
      end else if (held_valid[2*p]) begin
        out_mask[p] = 1'b1;
        send[2*p] = 1'b1;
        out_tc[p*WTS_TC_W+:WTS_TC_W] = held_tc[2*p*WTS_TC_W+:WTS_TC_W];
        out_reason[p*WTS_REASON_W+:WTS_REASON_W] = held_reason[2*p*WTS_REASON_W+:WTS_REASON_W];
      end else if (held_valid[2*p+1]) begin
        out_mask[p] = 1'b1;
        send[2*p+1] = 1'b1;
        out_tc[p*WTS_TC_W+:WTS_TC_W] = held_tc[(2*p+1)*WTS_TC_W+:WTS_TC_W];
        out_reason[p*WTS_REASON_W+:WTS_REASON_W] = held_reason[(2*p+1)*WTS_REASON_W+:WTS_REASON_W];
      end
    end
  end

  assign held_send = send;

  // Frame drops of the decision and of retirement never meet, because
  // retirement pauses for a decision that drops its frame
  wire frame_valid = decision_valid || retire_valid;
  wire [WTS_PORT_W-1:0] frame_port = decision_valid ? decision_port : retire_port;
  wire [WTS_REASON_W-1:0] frame_reason = decision_valid ? decision_reason : retire_reason;

  // Build the event
  reg [WTS_DROPS_W-1:0] record;
  always @(*) begin
    record = {WTS_DROPS_W{1'b0}};
    if (frame_valid) begin
      record[WTS_DROPS_PORT_LSB+:WTS_PORT_W] = frame_port;
      record[WTS_DROPS_REASON_LSB+:WTS_REASON_W] = frame_reason;
      record[WTS_DROPS_FRAME_LSB] = 1'b1;
    end
    record[WTS_DROPS_QMASK_LSB+:NUM_PORTS] = out_mask;
    record[WTS_DROPS_QTC_LSB+:NUM_PORTS*WTS_TC_W] = out_tc;
    record[WTS_DROPS_QREASON_LSB+:NUM_PORTS*WTS_REASON_W] = out_reason;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bm_drop_valid <= 1'b0;
    end else begin
      bm_drop_valid <= frame_valid || (|out_mask);
    end
  end

  always @(posedge clk) begin
    bm_drop <= record;
  end

  assign overflow = (decision_valid && retire_valid) ||
      (queue_valid && held_valid[queue_index] && !held_send[queue_index]);

endmodule

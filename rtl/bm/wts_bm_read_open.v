// Buffer read cut-through opening

module wts_bm_read_open (
    clk,
    rst_n,
    open_valid,
    open_stream,
    open_head,
    open_mask,
    open_tc,
    open_sched,
    open_untag,
    open_rtag_strip,
    open_rtag_insert,
    open_copies,
    open_pool,
    qm_queue_busy,
    qm_deq_valid,
    deq_ct,
    deq_head,
    deq_port,
    look_valid,
    look_stream,
    look_head,
    pre_tc_pmac,
    port_rst,
    tx_stream_busy,
    probe_hit,
    ctx_active,
    ctx_dropping,
    ctx_rend,
    hs_idle,
    hs_hold,
    hs_owed,
    hs_owed_next,
    hs_merged,
    load_here,
    probe_stream,
    probe_head,
    op_head,
    op_tc,
    op_sched,
    op_edit,
    op_copies,
    op_pool,
    op_open
);

  parameter integer NUM_PORTS = 12;
  parameter integer NUM_CELLS = 8192;

  `include "wts_defs.vh"
  `include "wts_bm.vh"

  localparam integer NUM_STREAMS = 2 * NUM_PORTS;
  localparam integer NUM_QUEUES = NUM_PORTS * WTS_NUM_TC;
  localparam integer CELL_W = (NUM_CELLS > 1) ? $clog2(NUM_CELLS) : 1;
  localparam integer KW = WTS_BM_COPIES_W;
  localparam integer TCS_W = NUM_PORTS * WTS_TC_W;

  // Cycles an opening may wait for the writer lookup
  localparam integer OPEN_TRY_W = 2;
  localparam [OPEN_TRY_W-1:0] OPEN_TRIES = 2'd3;

  input wire clk;
  input wire rst_n;
  input wire open_valid;
  input wire [WTS_STREAM_W-1:0] open_stream;
  input wire [CELL_W-1:0] open_head;
  input wire [NUM_PORTS-1:0] open_mask;
  input wire [TCS_W-1:0] open_tc;
  input wire [NUM_PORTS-1:0] open_sched;
  input wire [NUM_PORTS-1:0] open_untag;
  input wire [NUM_PORTS-1:0] open_rtag_strip;
  input wire [NUM_PORTS-1:0] open_rtag_insert;
  input wire [KW-1:0] open_copies;
  input wire open_pool;
  input wire [NUM_QUEUES-1:0] qm_queue_busy;
  input wire qm_deq_valid;
  input wire deq_ct;
  input wire [CELL_W-1:0] deq_head;
  input wire [WTS_PORT_W-1:0] deq_port;
  input wire look_valid;
  input wire [WTS_STREAM_W-1:0] look_stream;
  input wire [CELL_W-1:0] look_head;
  input wire [NUM_PORTS * WTS_NUM_TC-1:0] pre_tc_pmac;
  input wire [NUM_PORTS-1:0] port_rst;
  input wire [NUM_STREAMS-1:0] tx_stream_busy;
  input wire probe_hit;
  input wire [NUM_STREAMS-1:0] ctx_active;
  input wire [NUM_STREAMS-1:0] ctx_dropping;
  input wire [NUM_STREAMS-1:0] ctx_rend;
  input wire [NUM_STREAMS-1:0] hs_idle;
  input wire [NUM_STREAMS-1:0] hs_hold;
  input wire [NUM_STREAMS-1:0] hs_owed;
  input wire [NUM_STREAMS-1:0] hs_owed_next;
  input wire [NUM_STREAMS-1:0] hs_merged;
  input wire [NUM_STREAMS-1:0] load_here;
  output wire [WTS_STREAM_W-1:0] probe_stream;
  output wire [CELL_W-1:0] probe_head;
  output reg [CELL_W-1:0] op_head;
  output reg [TCS_W-1:0] op_tc;
  output reg [NUM_PORTS-1:0] op_sched;
  output reg [NUM_STREAMS * WTS_EDIT_W-1:0] op_edit;
  output reg [KW-1:0] op_copies;
  output reg op_pool;
  output reg [NUM_STREAMS-1:0] op_open;

  integer s;
  integer p;

  // The decision waits here for a cycle in which no cut-through dequeue or
  // prefetch uses the writer lookup. Each copy whose queue held nothing at
  // the decision and whose egress stream is idle is opened as a held copy.
  // The opened copies all wait for the first beat, so those with the same
  // edits read the frame together.
  reg op_valid;
  reg [OPEN_TRY_W-1:0] op_tries;
  reg [WTS_STREAM_W-1:0] op_stream;
  reg [NUM_PORTS-1:0] op_mask;
  reg [NUM_PORTS-1:0] op_untag;
  reg [NUM_PORTS-1:0] op_rtag_strip;
  reg [NUM_PORTS-1:0] op_rtag_insert;
  reg [NUM_PORTS-1:0] open_queue_free;
  reg [WTS_NUM_TC-1:0] open_port_busy;

  always @(*) begin
    open_port_busy = {WTS_NUM_TC{1'b0}};
    for (p = 0; p < NUM_PORTS; p = p + 1) begin
      open_port_busy = qm_queue_busy[p*WTS_NUM_TC+:WTS_NUM_TC];
      open_queue_free[p] = !open_port_busy[open_tc[p*WTS_TC_W+:WTS_TC_W]];
    end
  end

  wire op_try = op_valid && !look_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid <= 1'b0;
      op_tries <= {OPEN_TRY_W{1'b0}};
    end else if (open_valid && (|(open_mask & open_queue_free))) begin
      op_valid <= 1'b1;
      op_tries <= OPEN_TRIES;
    end else if (op_try || (op_tries == {OPEN_TRY_W{1'b0}})) begin
      op_valid <= 1'b0;
    end else if (op_valid) begin
      op_tries <= op_tries - 1'b1;
    end
  end

  // Drop the copy of a port that is dequeued while the opening waits. On a
  // class map change it may leave on the other stream of its port, and a copy
  // opened after its own dequeue would be held until the next dequeue there.
  wire op_deq_own = op_valid && qm_deq_valid && deq_ct && (deq_head == op_head);
  reg [NUM_PORTS-1:0] op_deq_mask;

  always @(*) begin
    for (p = 0; p < NUM_PORTS; p = p + 1) begin
      op_deq_mask[p] = op_deq_own && (deq_port == p[WTS_PORT_W-1:0]);
    end
  end

  always @(posedge clk) begin
    if (open_valid) begin
      op_stream <= open_stream;
      op_head <= open_head;
      op_mask <= open_mask & open_queue_free;
      op_tc <= open_tc;
      op_sched <= open_sched;
      op_untag <= open_untag;
      op_rtag_strip <= open_rtag_strip;
      op_rtag_insert <= open_rtag_insert;
      op_copies <= open_copies;
      op_pool <= open_pool;
    end else begin
      op_mask <= op_mask & ~op_deq_mask;
    end
  end

  // Look up the writer of a cut-through copy, or its end record if done
  assign probe_stream = op_try ? op_stream : look_stream;
  assign probe_head   = op_try ? op_head : look_head;

  // Streams the copies go to and those that are idle. A copy of a port with
  // a reset request is opened all the same and parked, because nothing
  // opens it after its commit.
  reg [NUM_STREAMS-1:0] op_stream_of;
  reg [WTS_TC_W-1:0] op_port_tc;
  reg [WTS_NUM_TC-1:0] op_port_pmac;
  reg op_pmac;

  always @(*) begin
    op_stream_of = {NUM_STREAMS{1'b0}};
    op_edit = {(NUM_STREAMS * WTS_EDIT_W) {1'b0}};
    op_port_tc = {WTS_TC_W{1'b0}};
    op_port_pmac = {WTS_NUM_TC{1'b0}};
    op_pmac = 1'b0;
    for (p = 0; p < NUM_PORTS; p = p + 1) begin
      op_port_tc = op_tc[p*WTS_TC_W+:WTS_TC_W];
      op_port_pmac = pre_tc_pmac[p*WTS_NUM_TC+:WTS_NUM_TC];
      op_pmac = op_port_pmac[op_port_tc];
      op_stream_of[2*p] = op_mask[p] && !port_rst[p] && !op_pmac;
      op_stream_of[2*p+1] = op_mask[p] && !port_rst[p] && op_pmac;
      op_edit[2*p*WTS_EDIT_W+:WTS_EDIT_W] = {op_rtag_insert[p], op_rtag_strip[p], op_untag[p]};
      op_edit[(2*p+1)*WTS_EDIT_W+:WTS_EDIT_W] = {op_rtag_insert[p], op_rtag_strip[p], op_untag[p]};
    end
    for (s = 0; s < NUM_STREAMS; s = s + 1) begin
      op_open[s] = op_try && probe_hit && op_stream_of[s] && !ctx_active[s] && !ctx_dropping[s] &&
          hs_idle[s] && !hs_hold[s] && !hs_owed[s] && !hs_owed_next[s] && !hs_merged[s] &&
          !ctx_rend[s] && !tx_stream_busy[s] && !load_here[s];
    end
  end

endmodule

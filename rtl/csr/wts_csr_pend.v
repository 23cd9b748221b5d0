// Counter pending store

module wts_csr_pend (
    clk,
    rst_n,
    event_valid,
    event_addr,
    event_inc,
    issue,
    issue_ready,
    issue_addr,
    issue_inc
);

  parameter integer DEPTH = 16;
  parameter integer INC_W = 1;
  parameter integer PEND_W = 8;

  localparam integer ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam integer COUNT_W = $clog2(DEPTH + 1);

  input wire clk;
  input wire rst_n;
  input wire event_valid;
  input wire [ADDR_W-1:0] event_addr;
  input wire [INC_W-1:0] event_inc;
  input wire issue;
  output wire issue_ready;
  output wire [ADDR_W-1:0] issue_addr;
  output wire [PEND_W-1:0] issue_inc;

  // Fullness and level are watched by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire queue_full;
  wire [COUNT_W-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire queue_empty;
  wire [ADDR_W-1:0] head_addr;

  reg [DEPTH-1:0] pend_valid;
  // Counts stay in flops, because an event and the issue read them in the
  // same cycle
  reg [PEND_W-1:0] pend_count[0:DEPTH-1];

  wire [PEND_W:0] event_inc_wide = {{(PEND_W + 1 - INC_W) {1'b0}}, event_inc};

  // Merge an event for the counter leaving in this cycle into its update
  wire merge_head = issue && event_valid && (event_addr == head_addr);
  wire event_queued = pend_valid[event_addr];
  wire event_store = event_valid && !merge_head;
  wire queue_push = event_store && !event_queued;

  // Add the event to the count of its counter. The carries are watched by
  // the bound checker only.
  wire [PEND_W:0] event_base = event_queued ? {1'b0, pend_count[event_addr]} : {(PEND_W + 1) {1'b0}};
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PEND_W:0] event_sum = event_base + event_inc_wide;
  wire [PEND_W:0] issue_sum = {1'b0, pend_count[head_addr]} +
      (merge_head ? event_inc_wide : {(PEND_W + 1) {1'b0}});
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (event_store) begin
      pend_count[event_addr] <= event_sum[PEND_W-1:0];
    end
  end

  // Mark counters with a count
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_valid <= {DEPTH{1'b0}};
    end else begin
      if (issue) begin
        pend_valid[head_addr] <= 1'b0;
      end
      if (event_store) begin
        pend_valid[event_addr] <= 1'b1;
      end
    end
  end

  // Queue counters in the order their counts left zero
  wts_fifo #(
      .WIDTH(ADDR_W),
      .DEPTH(DEPTH)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push(queue_push),
      .push_data(event_addr),
      .full(queue_full),
      .pop(issue),
      .pop_data(head_addr),
      .empty(queue_empty),
      .count(queue_count)
  );

  assign issue_ready = !queue_empty;
  assign issue_addr  = head_addr;
  assign issue_inc   = issue_sum[PEND_W-1:0];

endmodule

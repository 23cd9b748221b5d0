// Counter pending store checker

module wts_csr_pend_chk #(
    parameter  int DEPTH   = 16,
    parameter  int INC_W   = 1,
    parameter  int PEND_W  = 8,
    localparam int ADDR_W  = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic event_valid,
    input logic [INC_W-1:0] event_inc,
    input logic event_store,
    input logic merge_head,
    input logic queue_push,
    input logic queue_full,
    input logic [COUNT_W-1:0] queue_count,
    input logic issue,
    input logic issue_ready,
    input logic [PEND_W:0] event_sum,
    input logic [PEND_W:0] issue_sum,
    input logic [DEPTH-1:0] pend_valid,
    input logic [PEND_W-1:0] pend_count[DEPTH]
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Nothing is lost
  a_queue_room :
  assert property (queue_push |-> !queue_full)
  else $error("wts_csr_pend: counter queued with the queue full, event lost");

  a_count_fits :
  assert property (event_store |-> !event_sum[PEND_W])
  else $error("wts_csr_pend: pending count wrapped");

  a_issue_fits :
  assert property (issue |-> !issue_sum[PEND_W])
  else $error("wts_csr_pend: merged update wrapped");

  a_issue_has_entry :
  assert property (issue |-> issue_ready)
  else $error("wts_csr_pend: update issued from an empty queue");

  // One queue entry per counter with a count
  a_queue_matches_counts :
  assert property (queue_count == COUNT_W'($countones(pend_valid)))
  else $error("wts_csr_pend: %0d queued, %0d counts held", queue_count, $countones(pend_valid));

  // Increments taken, issued and held add up
  longint unsigned taken_total;
  longint unsigned issued_total;
  longint unsigned held_total;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_total  <= 0;
      issued_total <= 0;
    end else begin
      if (event_valid) taken_total <= taken_total + longint'(event_inc);
      if (issue) issued_total <= issued_total + longint'(issue_sum[PEND_W-1:0]);
    end
  end

  always_comb begin
    held_total = 0;
    for (int i = 0; i < DEPTH; i++) begin
      if (pend_valid[i]) held_total += longint'(pend_count[i]);
    end
  end

  a_increments_kept :
  assert property (taken_total == issued_total + held_total)
  else
    $error(
        "wts_csr_pend: %0d taken, %0d issued and %0d held", taken_total, issued_total, held_total
    );

  c_merge_head :
  cover property (merge_head);

  c_queue_full :
  cover property (queue_full);

endmodule

bind wts_csr_pend wts_csr_pend_chk #(
    .DEPTH (DEPTH),
    .INC_W (INC_W),
    .PEND_W(PEND_W)
) u_wts_csr_pend_chk (
    .clk(clk),
    .rst_n(rst_n),
    .event_valid(event_valid),
    .event_inc(event_inc),
    .event_store(event_store),
    .merge_head(merge_head),
    .queue_push(queue_push),
    .queue_full(queue_full),
    .queue_count(queue_count),
    .issue(issue),
    .issue_ready(issue_ready),
    .event_sum(event_sum),
    .issue_sum(issue_sum),
    .pend_valid(pend_valid),
    .pend_count(pend_count)
);

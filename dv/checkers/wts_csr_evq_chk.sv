// Counter event FIFO checker

module wts_csr_evq_chk #(
    parameter  int INC_W   = 1,
    parameter  int ENTRIES = 8,
    parameter  int MERGE_W = 6,
    localparam int PTR_W   = (ENTRIES > 1) ? $clog2(ENTRIES) : 1,
    localparam int COUNT_W = $clog2(ENTRIES + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic event_valid,
    input logic [INC_W-1:0] event_inc,
    input logic event_lost,
    input logic merge_tail,
    input logic [MERGE_W:0] merge_sum,
    input logic issue,
    input logic issue_ready,
    input logic [MERGE_W-1:0] issue_inc,
    input logic [PTR_W-1:0] rd_ptr,
    input logic [COUNT_W-1:0] entry_count,
    input logic [MERGE_W-1:0] entry_inc[ENTRIES]
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Nothing is lost
  a_no_event_lost :
  assert property (event_valid |-> !event_lost)
  else $error("wts_csr_evq: event lost, FIFO full");

  a_merge_fits :
  assert property (merge_tail |-> !merge_sum[MERGE_W])
  else $error("wts_csr_evq: merged increment wrapped");

  a_issue_has_entry :
  assert property (issue |-> issue_ready)
  else $error("wts_csr_evq: update issued from an empty FIFO");

  // Increments taken, issued and held add up
  longint unsigned taken_total;
  longint unsigned issued_total;
  longint unsigned held_total;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_total  <= 0;
      issued_total <= 0;
    end else begin
      if (event_valid && !event_lost) taken_total <= taken_total + longint'(event_inc);
      if (issue) issued_total <= issued_total + longint'(issue_inc);
    end
  end

  always_comb begin
    held_total = 0;
    for (int i = 0; i < ENTRIES; i++) begin
      if (i < int'(entry_count)) held_total += longint'(entry_inc[(int'(rd_ptr)+i)%ENTRIES]);
    end
  end

  a_increments_kept :
  assert property (taken_total == issued_total + held_total)
  else
    $error(
        "wts_csr_evq: %0d taken, %0d issued and %0d held", taken_total, issued_total, held_total
    );

  c_merge_tail :
  cover property (merge_tail);

endmodule

bind wts_csr_evq wts_csr_evq_chk #(
    .INC_W  (INC_W),
    .ENTRIES(ENTRIES),
    .MERGE_W(MERGE_W)
) u_wts_csr_evq_chk (
    .clk(clk),
    .rst_n(rst_n),
    .event_valid(event_valid),
    .event_inc(event_inc),
    .event_lost(event_lost),
    .merge_tail(merge_tail),
    .merge_sum(merge_sum),
    .issue(issue),
    .issue_ready(issue_ready),
    .issue_inc(issue_inc),
    .rd_ptr(rd_ptr),
    .entry_count(entry_count),
    .entry_inc(entry_inc)
);

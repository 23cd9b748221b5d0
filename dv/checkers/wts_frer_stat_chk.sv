// Recovery event queue checker

module wts_frer_stat_chk (
    input logic clk,
    input logic rst_n,
    input logic rcv_event_valid,
    input logic queue_full
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Record queue never overflows
  a_no_push_when_full :
  assert property (rcv_event_valid |-> !queue_full)
  else $error("wts_frer_stat: recovery record pushed into a full queue");

  c_queue_full :
  cover property (queue_full);

endmodule

bind wts_frer_stat wts_frer_stat_chk u_wts_frer_stat_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rcv_event_valid(rcv_event_valid),
    .queue_full(queue_full)
);

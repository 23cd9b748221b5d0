// Egress stream checker

module wts_tx_stream_chk (
    input logic clk,
    input logic rst_n,
    input logic push0,
    input logic push1,
    input logic fifo_pop,
    input logic [3:0] fifo_count,
    input logic [3:0] fifo_last_count,
    input logic stat_full,
    input logic out_valid,
    input logic out_last,
    input logic tready,
    input logic [3:0] credit_pending
);

  `include "wts_defs.vh"
  `include "wts_tx.vh"

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // FIFO levels
  a_no_overflow :
  assert property (int'(fifo_count) + int'(push0) + int'(push1) - int'(fifo_pop) <= WTS_TX_FIFO_DEPTH)
  else $error("wts_tx_stream: output FIFO overflow at level %0d", fifo_count);

  a_push_order :
  assert property (push1 |-> push0)
  else $error("wts_tx_stream: second entry pushed without the first");

  a_last_count :
  assert property (fifo_last_count <= fifo_count)
  else $error("wts_tx_stream: %0d frame ends counted in %0d entries", fifo_last_count, fifo_count);

  // Statistics queue and credits
  a_stat_room :
  assert property (out_valid && tready && out_last |-> !stat_full)
  else $error("wts_tx_stream: statistics queue full at a frame end");

  a_credit_pending :
  assert property (credit_pending <= WTS_TX_CREDITS)
  else $error("wts_tx_stream: %0d credits pending", credit_pending);

endmodule

bind wts_tx_stream wts_tx_stream_chk u_wts_tx_stream_chk (
    .clk(clk),
    .rst_n(rst_n),
    .push0(push0),
    .push1(push1),
    .fifo_pop(fifo_pop),
    .fifo_count(fifo_count),
    .fifo_last_count(fifo_last_count),
    .stat_full(stat_full),
    .out_valid(out_valid),
    .out_last(out_last),
    .tready(tready),
    .credit_pending(credit_pending)
);

// FIFO checker

module wts_fifo_chk #(
    parameter  int WIDTH   = 8,
    parameter  int DEPTH   = 4,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic push,
    input logic full,
    input logic pop,
    input logic empty,
    input logic [COUNT_W-1:0] count
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Handshake rules
  a_no_push_when_full :
  assert property (push |-> !full)
  else $error("wts_fifo: push while full");

  a_no_pop_when_empty :
  assert property (pop |-> !empty)
  else $error("wts_fifo: pop while empty");

  // Level and flags
  a_count_bound :
  assert property (count <= DEPTH)
  else $error("wts_fifo: count %0d above depth %0d", count, DEPTH);

  a_empty_flag :
  assert property (empty == (count == 0))
  else $error("wts_fifo: empty %0b with count %0d", empty, count);

  a_full_flag :
  assert property (full == (count == DEPTH))
  else $error("wts_fifo: full %0b with count %0d", full, count);

  a_count_step :
  assert property (1'b1 |=> count == $past(count) + $past(push) - $past(pop))
  else $error("wts_fifo: count %0d does not follow push and pop", count);

  // Fill and drain
  c_full :
  cover property (push ##1 full);
  c_drained :
  cover property (pop ##1 empty);

endmodule

bind wts_fifo wts_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_wts_fifo_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .push (push),
    .full (full),
    .pop  (pop),
    .empty(empty),
    .count(count)
);

// Synchronizer checker

module wts_sync_chk #(
    parameter int WIDTH = 1,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input logic clk,
    input logic rst_n,
    input logic [WIDTH-1:0] d,
    input logic [WIDTH-1:0] q
);

  default clocking @(posedge clk);
  endclocking

  // Reset value
  a_reset_value :
  assert property (!rst_n |-> q == RESET_VALUE)
  else $error("wts_sync: q %h in reset, expected %h", q, RESET_VALUE);

  // Two-cycle latency in the receiving clock
  a_latency :
  assert property (disable iff (!rst_n) $past(rst_n, 2) && $past(rst_n) |-> q == $past(d, 2))
  else $error("wts_sync: q %h is not d from two cycles back", q);

endmodule

bind wts_sync wts_sync_chk #(
    .WIDTH(WIDTH),
    .RESET_VALUE(RESET_VALUE)
) u_wts_sync_chk (
    .clk(clk),
    .rst_n(rst_n),
    .d(d),
    .q(q)
);

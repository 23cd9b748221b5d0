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

  // Count edges since reset was released
  // A reset pulse between two edges is never sampled, so the count is cleared
  // by rst_n itself rather than judged from past samples of it.
  int release_edges;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) release_edges <= 0;
    else if (release_edges < 2) release_edges <= release_edges + 1;
  end

  // Two-cycle latency in the receiving clock
  a_latency :
  assert property (disable iff (!rst_n) release_edges == 2 |-> q == $past(d, 2))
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

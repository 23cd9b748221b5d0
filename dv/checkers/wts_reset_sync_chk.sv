// Reset synchronizer checker

module wts_reset_sync_chk (
    input logic clk,
    input logic rst_n,
    input logic rst_sync_n
);

  default clocking @(posedge clk);
  endclocking

  // Asserted with the input
  a_assert_with_input :
  assert property (!rst_n |-> !rst_sync_n)
  else $error("wts_reset_sync: output released while reset is asserted");

  // Count edges since the input rose
  // A reset pulse between two edges is never sampled, so the count is cleared
  // by rst_n itself rather than judged from past samples of it.
  int release_edges;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) release_edges <= 0;
    else if (release_edges < 2) release_edges <= release_edges + 1;
  end

  // Released two edges after the input
  a_release_delay :
  assert property ($rose(rst_sync_n) |-> release_edges == 2)
  else $error("wts_reset_sync: released too early");

  a_release_not_late :
  assert property (release_edges == 2 |-> rst_sync_n)
  else $error("wts_reset_sync: released too late");

endmodule

bind wts_reset_sync wts_reset_sync_chk u_wts_reset_sync_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rst_sync_n(rst_sync_n)
);

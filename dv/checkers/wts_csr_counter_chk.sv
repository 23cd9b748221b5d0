// Counter engine checker

module wts_csr_counter_chk #(
    parameter  int DEPTH     = 16,
    parameter  int READ_PORT = 0,
    localparam int ADDR_W    = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic event_valid,
    input logic [ADDR_W-1:0] event_addr,
    input logic read_valid,
    input logic read_ack,
    input logic issue_event,
    input logic issue_ready,
    input logic sweep_done
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Events name a counter of the engine
  a_event_in_range :
  assert property (event_valid |-> event_addr < DEPTH)
  else $error("wts_csr_counter: event address %0d out of range", event_addr);

  // Fixed read latency
  a_read_answered :
  assert property (read_valid && sweep_done |=> read_ack)
  else $error("wts_csr_counter: read not answered in the next cycle");

  a_ack_has_read :
  assert property (read_ack |-> $past(read_valid))
  else $error("wts_csr_counter: read answered without a request");

  // A read has a shared RAM port to itself
  a_read_holds_event :
  assert property (READ_PORT == 0 && read_valid |-> !issue_event)
  else $error("wts_csr_counter: event issued in the cycle of a read");

  // Every free cycle applies an update, and a read copy frees every cycle
  a_issue_when_free :
  assert property (sweep_done && issue_ready && (READ_PORT != 0 || !read_valid) |-> issue_event)
  else $error("wts_csr_counter: update held in a free cycle");

  c_read_under_load :
  cover property (read_valid && event_valid);

  c_read_with_backlog :
  cover property (read_valid && issue_ready);

  a_ack_after_sweep :
  assert property (read_ack |-> sweep_done)
  else $error("wts_csr_counter: read answered during the sweep");

endmodule

bind wts_csr_counter wts_csr_counter_chk #(
    .DEPTH(DEPTH),
    .READ_PORT(READ_PORT)
) u_wts_csr_counter_chk (
    .clk(clk),
    .rst_n(rst_n),
    .event_valid(event_valid),
    .event_addr(event_addr),
    .read_valid(read_valid),
    .read_ack(read_ack),
    .issue_event(issue_event),
    .issue_ready(issue_ready),
    .sweep_done(sweep_done)
);

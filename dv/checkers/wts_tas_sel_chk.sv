// Transmission selection checker

module wts_tas_sel_chk (
    input logic clk,
    input logic rst_n,
    input logic [7:0] head_valid,
    input logic [1:0] deq_grant,
    input logic [1:0] ctx_free,
    input logic port_rst,
    input logic [1:0] deq_req,
    input logic [5:0] deq_tc,
    input logic [1:0] deq_drop,
    input logic [7:0] sel_oversize,
    input logic [7:0] sel_map_q,
    input logic [7:0] sel_moved,
    input logic sel_map_ready,
    input logic pf_valid,
    input logic [2:0] pf_tc,
    input logic pf_release,
    input logic overrun_valid,
    input logic [2:0] overrun_tc
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  for (genvar s = 0; s < 2; s++) begin : g_stream
    // Requests
    a_request_held :
    assert property (deq_req[s] && !deq_grant[s] |=> deq_req[s] && deq_tc[s*3+:3] == $past(
        deq_tc[s*3+:3]
    ) && deq_drop[s] == $past(
        deq_drop[s]
    ))
    else $error("wts_tas_sel: stream %0d request changed before its grant", s);

    a_request_head_valid :
    assert property (deq_req[s] |-> head_valid[deq_tc[s*3+:3]])
    else $error("wts_tas_sel: stream %0d requests class %0d without a head", s, deq_tc[s*3+:3]);

    a_request_context_free :
    assert property ($rose(deq_req[s]) |-> $past(ctx_free[s]) && !$past(port_rst))
    else $error("wts_tas_sel: stream %0d request raised while busy or in reset", s);

    a_request_class_stream :
    assert property (deq_req[s] |-> sel_map_q[deq_tc[s*3+:3]] == 1'(s))
    else
      $error("wts_tas_sel: stream %0d requests class %0d of the other stream", s, deq_tc[s*3+:3]);

    a_grant_requested :
    assert property (deq_grant[s] |-> deq_req[s])
    else $error("wts_tas_sel: grant without request on stream %0d", s);

    a_gap_after_grant :
    assert property (deq_grant[s] |=> !deq_req[s] [* 4])
    else $error("wts_tas_sel: stream %0d requested again within the hold-off", s);
  end

  // Prefetch choice and release
  logic [7:0] head_valid_q;
  logic [7:0] map_q;

  always_ff @(posedge clk) begin
    head_valid_q <= head_valid;
    map_q <= sel_map_q;
  end

  a_pf_head_valid :
  assert property (pf_valid |-> head_valid_q[pf_tc] && !map_q[pf_tc])
  else $error("wts_tas_sel: prefetch of class %0d without an express head", pf_tc);

  a_pf_change_gap :
  assert property (pf_valid && $past(pf_valid) |-> pf_tc == $past(pf_tc))
  else $error("wts_tas_sel: prefetch class changed without a gap");

  a_release_request :
  assert property (pf_release |-> $rose(deq_req[0]) && deq_tc[2:0] == $past(pf_tc))
  else $error("wts_tas_sel: release without the request of the prefetched class");

  // A prefetched frame is released only to be sent
  a_release_sends :
  assert property (pf_release |-> !deq_drop[0])
  else $error("wts_tas_sel: prefetch released for a discard");

  // Every overrun event follows a grant that discards for length, with its class
  logic [1:0] drop_grant_q1;
  logic [1:0] drop_grant_q2;
  logic [5:0] drop_tc_q1;
  logic [5:0] drop_tc_q2;
  logic port_rst_q1;

  always_ff @(posedge clk) begin
    drop_grant_q1 <= deq_grant & deq_drop;
    drop_grant_q2 <= drop_grant_q1;
    drop_tc_q1 <= deq_tc;
    drop_tc_q2 <= drop_tc_q1;
    port_rst_q1 <= port_rst;
  end

  a_overrun_after_drop :
  assert property (overrun_valid |-> (drop_grant_q2[0] && overrun_tc == drop_tc_q2[2:0]) ||
                   (drop_grant_q2[1] && overrun_tc == drop_tc_q2[5:3]))
  else $error("wts_tas_sel: overrun event of class %0d without its discard", overrun_tc);

  a_drop_reported :
  assert property (|drop_grant_q2 && !port_rst_q1 |-> overrun_valid)
  else $error("wts_tas_sel: discard for length not reported");

  // Class map changes only when the streams that lose a class are idle
  a_map_change_idle :
  assert property (sel_map_q != $past(sel_map_q) |-> $past(sel_map_ready))
  else $error("wts_tas_sel: class map changed while a losing stream was busy");

  logic [7:0] moved_q;

  always_ff @(posedge clk) moved_q <= sel_moved;

  for (genvar s = 0; s < 2; s++) begin : g_moved
    a_request_not_moved :
    assert property ($rose(deq_req[s]) |-> !moved_q[deq_tc[s*3+:3]])
    else $error("wts_tas_sel: stream %0d requests class %0d before its move", s, deq_tc[s*3+:3]);
  end

endmodule

bind wts_tas_sel wts_tas_sel_chk u_wts_tas_sel_chk (
    .clk(clk),
    .rst_n(rst_n),
    .head_valid(head_valid),
    .deq_grant(deq_grant),
    .ctx_free(ctx_free),
    .port_rst(port_rst),
    .deq_req(deq_req),
    .deq_tc(deq_tc),
    .deq_drop(deq_drop),
    .sel_oversize(sel_oversize),
    .sel_map_q(sel_map_q),
    .sel_moved(sel_moved),
    .sel_map_ready(sel_map_ready),
    .pf_valid(pf_valid),
    .pf_tc(pf_tc),
    .pf_release(pf_release),
    .overrun_valid(overrun_valid),
    .overrun_tc(overrun_tc)
);

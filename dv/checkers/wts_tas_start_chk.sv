// Frame start control checker

module wts_tas_start_chk (
    input logic clk,
    input logic rst_n,
    input logic port_rst,
    input logic guard_on,
    input logic [1:0] push_valid,
    input logic [1:0] frame_start,
    input logic [1:0] start_q,
    input logic frame_drop,
    input logic drop_q,
    input logic start_drop,
    input logic [3:0] exp_count,
    input logic [3:0] pre_count,
    input logic exp_head_bounded,
    input logic exp_head_lst_valid,
    input logic [31:0] head_lst,
    input logic [31:0] lead_lin,
    input logic [15:0] ahead_ns,
    input logic pre_head_open,
    input logic [2:0] pre_head_tc,
    input logic [7:0] gate_open,
    input logic rearm,
    input logic head_late_q
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || port_rst);

  // Entries
  a_express_room :
  assert property (push_valid[0] |-> exp_count < 4'd8)
  else $error("wts_tas_start: express start list overflows");

  a_preemptable_room :
  assert property (push_valid[1] |-> pre_count < 4'd8)
  else $error("wts_tas_start: preemptable start list overflows");

  a_express_start_entry :
  assert property (start_q[0] |-> exp_count != 4'd0)
  else $error("wts_tas_start: express frame started without a granted entry");

  a_express_drop_entry :
  assert property (drop_q |-> exp_count != 4'd0)
  else $error("wts_tas_start: express frame dropped without a granted entry");

  a_drop_requested :
  assert property (frame_drop |-> start_drop)
  else $error("wts_tas_start: express frame dropped without a request");

  a_drop_late :
  assert property ($rose(start_drop) |-> $past(head_late_q))
  else $error("wts_tas_start: drop requested for a head that does not wait");

  a_preemptable_start_entry :
  assert property (start_q[1] |-> pre_count != 4'd0)
  else $error("wts_tas_start: preemptable frame started without a granted entry");

  // Starts, with the line time of the express bytes ahead
  a_express_in_time :
  assert property (frame_start[0] && $past(
      guard_on && exp_count != 4'd0 && exp_head_bounded && exp_head_lst_valid
  ) |-> $signed(
      $past(head_lst) - $past(lead_lin) - {16'd0, $past(ahead_ns)}
  ) >= 0)
  else $error("wts_tas_start: express frame started after its latest start");

  a_preemptable_gate_open :
  assert property (frame_start[1] && pre_count != 4'd0 |-> $past(pre_head_open))
  else $error("wts_tas_start: preemptable frame started on a closed gate");

  // The first word of a preemptable frame is valid in the cycle after its load
  a_preemptable_first_word_open :
  assert property (frame_start[1] && pre_count != 4'd0 |=> gate_open[$past(pre_head_tc)])
  else $error("wts_tas_start: preemptable first word valid on a closed gate");

  c_late :
  cover property (head_late_q);

  c_rearm :
  cover property (rearm);

  c_drop :
  cover property (frame_drop);

endmodule

bind wts_tas_start wts_tas_start_chk u_wts_tas_start_chk (
    .clk(clk),
    .rst_n(rst_n),
    .port_rst(port_rst),
    .guard_on(guard_on),
    .push_valid(push_valid_q),
    .frame_start(frame_start),
    .start_q(start_q),
    .frame_drop(frame_drop),
    .drop_q(drop_q),
    .start_drop(start_drop_q),
    .exp_count(exp_count),
    .pre_count(pre_count),
    .exp_head_bounded(exp_bounded[exp_rd_ptr]),
    .exp_head_lst_valid(exp_lst_valid[exp_rd_ptr]),
    .head_lst(head_lst),
    .lead_lin(lead_lin),
    .ahead_ns(ahead_ns_q),
    .pre_head_open(pre_head_open),
    .pre_head_tc(pre_tc[pre_rd_ptr]),
    .gate_open(gate_open),
    .rearm(rearm),
    .head_late_q(head_late_q)
);

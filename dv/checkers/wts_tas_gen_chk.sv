// Gate event generator checker

module wts_tas_gen_chk (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic [2:0] gen_state_q,
    input logic [3:0] slot_valid_q,
    input logic [1:0] slot_tail_q,
    input logic [1:0] slot_last,
    input logic [35:0] gen_event_time_q,
    input logic [35:0] last_time,
    input logic trim_step,
    input logic [1:0] last_kind,
    input logic [2:0] pop_count,
    input logic [3:0] due,
    input logic [1:0] slot_head_q,
    input logic pop_change,
    input logic gen_run_q,
    input logic gen_new_q,
    input logic [8:0] change_len,
    input logic [31:0] change_cycle,
    input logic [8:0] run_len,
    input logic [31:0] run_cycle
);

  localparam logic [2:0] G_DATA = 3'd2;

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Slots
  a_write_free_slot :
  assert property (gen_state_q == G_DATA && !flush |-> !slot_valid_q[slot_tail_q])
  else $error("wts_tas_gen: event written over a waiting one");

  // Offsets compare through the sign of their difference
  wire [35:0] order_difference = gen_event_time_q - last_time;

  a_time_order :
  assert property (gen_state_q == G_DATA && !flush && slot_valid_q[slot_last] |->
                   !order_difference[35])
  else $error("wts_tas_gen: event earlier than the one before it");

  // A trim restores the cycle end only of entry and cycle events
  a_trim_no_change :
  assert property (trim_step |-> last_kind != 2'd2)
  else $error("wts_tas_gen: trim dropped a change event");

  // Due events leave from the head in order
  a_pop_in_order :
  assert property (pop_count != 0 |-> due[slot_head_q])
  else $error("wts_tas_gen: pop without a due head");

  a_change_alone :
  assert property (pop_change |=> !pop_change)
  else $error("wts_tas_gen: two switchovers in consecutive cycles");

  // The walk keeps no copy of its list's length and cycle time
  a_pending_list_steady :
  assert property (gen_new_q && $past(
      gen_new_q
  ) |-> change_len == $past(
      change_len
  ) && change_cycle == $past(
      change_cycle
  ))
  else $error("wts_tas_gen: pending list changed under a walk that took it");

  a_running_list_steady :
  assert property (gen_run_q && !gen_new_q && $past(
      gen_run_q && !gen_new_q
  ) |-> run_len == $past(
      run_len
  ) && run_cycle == $past(
      run_cycle
  ))
  else $error("wts_tas_gen: operational list changed under a walk that has not switched");

endmodule

bind wts_tas_gen wts_tas_gen_chk u_wts_tas_gen_chk (
    .clk(clk),
    .rst_n(rst_n),
    .flush(flush),
    .gen_state_q(gen_state_q),
    .slot_valid_q(slot_valid_q),
    .slot_tail_q(slot_tail_q),
    .slot_last(slot_last),
    .gen_event_time_q(gen_event_time_q),
    .last_time(slot_time_q[slot_last]),
    .trim_step(trim_step),
    .last_kind(slot_kind_q[slot_last]),
    .pop_count(pop_count),
    .due(due),
    .slot_head_q(slot_head_q),
    .pop_change(pop_change),
    .gen_run_q(gen_run_q),
    .gen_new_q(gen_new_q),
    .change_len(change_len),
    .change_cycle(change_cycle),
    .run_len(run_len),
    .run_cycle(run_cycle)
);

// Update engine checks

module wts_fdb_update_chk (
    input logic clk,
    input logic rst_n,
    input logic [1:0] state,
    input logic shadow_valid,
    input logic mgmt_start,
    input logic mgmt_pending,
    input logic learn_push,
    input logic learn_push_fail,
    input logic [1:0] fail_owed,
    input logic learn_fail
);

  `include "wts_defs.vh"
  `include "wts_fdb.vh"

a_shadow_only_while_writing :
  assert property (@(posedge clk) disable iff (!rst_n)
      shadow_valid == (state == WTS_FDB_ENG_WRITE));

  a_one_request_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) mgmt_start |-> !mgmt_pending);

  a_fail_only_on_push :
  assert property (@(posedge clk) disable iff (!rst_n) learn_push_fail |-> learn_push);

  a_fail_count_fits :
  assert property (@(posedge clk) disable iff (!rst_n) fail_owed != 2'd3);

  a_fail_pulse_owed :
  assert property (@(posedge clk) disable iff (!rst_n) learn_fail == (fail_owed != 0));

endmodule

bind wts_fdb_update wts_fdb_update_chk u_wts_fdb_update_chk (
    .clk(clk),
    .rst_n(rst_n),
    .state(state),
    .shadow_valid(shadow_valid),
    .mgmt_start(mgmt_start),
    .mgmt_pending(mgmt_pending),
    .learn_push(learn_push),
    .learn_push_fail(learn_push_fail),
    .fail_owed(fail_owed),
    .learn_fail(learn_fail)
);

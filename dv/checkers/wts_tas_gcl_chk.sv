// Gate control list checker

module wts_tas_gcl_chk #(
    parameter int LIST_DEPTH = 256
) (
    input logic clk,
    input logic rst_n,
    input logic gcl_init_done_q,
    input logic oper_bank_q,
    input logic pend_active_q,
    input logic pend_swap_q,
    input logic switch_now,
    input logic copy_active_q,
    input logic copy_write,
    input logic tbl_serve,
    input logic tbl_write_q,
    input logic tbl_oper_q,
    input logic tbl_pending_q,
    input logic tbl_valid,
    input logic tbl_done,
    input logic gen_rd_req,
    input logic ram_en,
    input logic ram_we,
    input logic [$clog2(2*LIST_DEPTH)-1:0] ram_addr,
    input logic job_req,
    input logic job_taken,
    input logic job_busy_q,
    input logic hold_now,
    input logic [7:0] gate_state,
    input logic [7:0] out_held_q
);

  localparam int ADDR_W = $clog2(2 * LIST_DEPTH);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Banks
  a_bank_only_at_switch :
  assert property (oper_bank_q != $past(oper_bank_q) |-> $past(switch_now && pend_swap_q))
  else $error("wts_tas_gcl: operational bank changed outside a switchover");

  a_copy_into_admin_bank :
  assert property (copy_write && !gen_rd_req && !tbl_serve |->
                   ram_we && ram_addr[ADDR_W-1] == !oper_bank_q)
  else $error("wts_tas_gcl: copy-back wrote outside the admin bank");

  a_copy_waits_for_nothing_written :
  assert property (tbl_serve && tbl_write_q |-> !tbl_oper_q && !copy_active_q && !pend_active_q)
  else $error("wts_tas_gcl: table wrote the list during a change or copy-back");

  a_admin_write_bank :
  assert property (tbl_serve && tbl_write_q |-> ram_we && ram_addr[ADDR_W-1] == !oper_bank_q)
  else $error("wts_tas_gcl: table write reached the operational bank");

  a_no_change_during_copy :
  assert property ($rose(pend_active_q) && pend_swap_q |-> !$past(copy_active_q))
  else $error("wts_tas_gcl: configuration change started during the copy-back");

  // Generator reads always win the RAM
  a_generator_read :
  assert property (gen_rd_req |-> ram_en && !ram_we)
  else $error("wts_tas_gcl: generator read not granted");

  a_no_access_before_init :
  assert property (!gcl_init_done_q |-> !gen_rd_req && !tbl_serve)
  else $error("wts_tas_gcl: RAM used before the sweep ended");

  // Table handshake
  a_one_table_request :
  assert property (tbl_valid |-> !tbl_pending_q)
  else $error("wts_tas_gcl: second table request before the answer");

  a_table_answer_once :
  assert property (tbl_done |=> !tbl_done)
  else $error("wts_tas_gcl: table answered twice");

  // Divider queue
  a_job_taken_requested :
  assert property (job_taken |-> job_req && !job_busy_q)
  else $error("wts_tas_gcl: divider took a job that was not requested");

  // Held gates after a time step
  a_hold_keeps_gates :
  assert property (hold_now |-> gate_state == out_held_q)
  else $error("wts_tas_gcl: gates moved during a hold");

endmodule

bind wts_tas_gcl wts_tas_gcl_chk #(
    .LIST_DEPTH(LIST_DEPTH)
) u_wts_tas_gcl_chk (
    .clk(clk),
    .rst_n(rst_n),
    .gcl_init_done_q(gcl_init_done_q),
    .oper_bank_q(oper_bank_q),
    .pend_active_q(pend_active_q),
    .pend_swap_q(pend_swap_q),
    .switch_now(switch_now),
    .copy_active_q(copy_active_q),
    .copy_write(copy_write),
    .tbl_serve(tbl_serve),
    .tbl_write_q(tbl_write_q),
    .tbl_oper_q(tbl_oper_q),
    .tbl_pending_q(tbl_pending_q),
    .tbl_valid(tbl_valid),
    .tbl_done(tbl_done),
    .gen_rd_req(gen_rd_req),
    .ram_en(ram_en),
    .ram_we(ram_we),
    .ram_addr(ram_addr),
    .job_req(job_req),
    .job_taken(job_taken),
    .job_busy_q(job_busy_q),
    .hold_now(hold_now),
    .gate_state(gate_state),
    .out_held_q(out_held_q)
);

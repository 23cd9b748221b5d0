// Flow meter checker

module wts_psfp_meter_chk (
    clk,
    rst_n,
    rx_slot_first,
    op_p0,
    op_p1,
    op_p2,
    meter_p1,
    meter_p2,
    refreshed_p1,
    meter_tbl_valid,
    meter_tbl_ack,
    meter_init_done
);

  `include "wts_defs.vh"
  `include "wts_regs.vh"
  `include "wts_psfp.vh"

  input logic clk;
  input logic rst_n;
  input logic rx_slot_first;
  input logic [WTS_METER_OP_W-1:0] op_p0;
  input logic [WTS_METER_OP_W-1:0] op_p1;
  input logic [WTS_METER_OP_W-1:0] op_p2;
  input logic [WTS_METER_W-1:0] meter_p1;
  input logic [WTS_METER_W-1:0] meter_p2;
  input logic [WTS_METER_E_W-1:0] refreshed_p1;
  input logic meter_tbl_valid;
  input logic meter_tbl_ack;
  input logic meter_init_done;

  logic tbl_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) tbl_open <= 1'b0;
    else if (meter_tbl_valid) tbl_open <= 1'b1;
    else if (meter_tbl_ack) tbl_open <= 1'b0;
  end

  // Refreshes in the second cycle of a slot, frames and requests in the first
  a_refresh_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_p0 == WTS_METER_OP_REFRESH |-> !rx_slot_first);
  a_frame_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_p0 inside {WTS_METER_OP_FRAME, WTS_METER_OP_READ, WTS_METER_OP_WRITE_CONFIG,
          WTS_METER_OP_WRITE_STATE} |-> rx_slot_first);

  // A refresh right after an operation on the same meter has been folded away
  a_no_late_forward :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_p2 != WTS_METER_OP_NONE && op_p2 != WTS_METER_OP_REFRESH && op_p1 != WTS_METER_OP_NONE
      |-> meter_p1 != meter_p2);

  // A refreshed bucket never holds more than its burst size
  a_bucket_limit :
  assert property (@(posedge clk) disable iff (!rst_n) op_p1 == WTS_METER_OP_REFRESH |->
      refreshed_p1[WTS_METER_E_C_LSB+:WTS_METER_BUCKET_W] <=
          {refreshed_p1[WTS_METER_E_CBS_LSB+:WTS_METER_BURST_W], {WTS_METER_FRAC_W{1'b0}}} &&
      refreshed_p1[WTS_METER_E_E_LSB+:WTS_METER_BUCKET_W] <=
          {refreshed_p1[WTS_METER_E_EBS_LSB+:WTS_METER_BURST_W], {WTS_METER_FRAC_W{1'b0}}});

  // One answer per request, none before the sweep
  a_tbl_ack :
  assert property (@(posedge clk) disable iff (!rst_n)
      meter_tbl_ack |-> tbl_open && meter_init_done);

endmodule

bind wts_psfp_meter wts_psfp_meter_chk u_psfp_meter_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rx_slot_first(rx_slot_first),
    .op_p0(op_p0),
    .op_p1(op_p1),
    .op_p2(op_p2),
    .meter_p1(meter_p1),
    .meter_p2(meter_p2),
    .refreshed_p1(refreshed_p1),
    .meter_tbl_valid(meter_tbl_valid),
    .meter_tbl_ack(meter_tbl_ack),
    .meter_init_done(meter_init_done)
);

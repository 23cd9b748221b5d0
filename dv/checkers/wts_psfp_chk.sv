// Stream filter checker

module wts_psfp_chk #(
    parameter int NUM_PORTS = 12
) (
    clk,
    rst_n,
    rx_slot_first,
    prs_ph_valid,
    prs_ph,
    prs_end_valid,
    prs_end,
    psfp_sf_valid,
    psfp_sf,
    psfp_end_valid,
    psfp_end,
    psfp_stat_valid,
    psfp_stat,
    psfp_irq_blocked,
    csr_reg_valid,
    csr_reg_sel,
    psfp_reg_ack,
    csr_tbl_valid,
    csr_tbl_id,
    psfp_tbl_ack,
    psfp_init_done,
    gate_reg_ack,
    close_reg_ack,
    gate_latched,
    filter_gate_state,
    charge_valid,
    charge_exceeded
);

  `include "wts_defs.vh"
  `include "wts_regs.vh"
  `include "wts_psfp.vh"

  input logic clk;
  input logic rst_n;
  input logic rx_slot_first;
  input logic prs_ph_valid;
  input logic [WTS_PH_W-1:0] prs_ph;
  input logic prs_end_valid;
  input logic [WTS_END_W-1:0] prs_end;
  input logic psfp_sf_valid;
  input logic [WTS_SF_W-1:0] psfp_sf;
  input logic psfp_end_valid;
  input logic [WTS_END_W-1:0] psfp_end;
  input logic psfp_stat_valid;
  input logic [WTS_PSFPS_W-1:0] psfp_stat;
  input logic psfp_irq_blocked;
  input logic csr_reg_valid;
  input logic csr_reg_sel;
  input logic psfp_reg_ack;
  input logic csr_tbl_valid;
  input logic [WTS_TBL_ID_W-1:0] csr_tbl_id;
  input logic psfp_tbl_ack;
  input logic psfp_init_done;
  input logic gate_reg_ack;
  input logic close_reg_ack;
  input logic [WTS_NUM_SGATES-1:0] gate_latched;
  input logic [WTS_NUM_SGATES*WTS_SGATE_STATE_W-1:0] filter_gate_state;
  input logic charge_valid;
  input logic charge_exceeded;

  localparam int NUM_STREAMS = 2 * NUM_PORTS;

  logic [3:0] warm;
  logic tbl_pending;
  logic reg_pending;
  logic [NUM_STREAMS-1:0] frame_open;
  logic order_error;

  // Track requests and open frames per stream
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      warm <= '0;
      tbl_pending <= 1'b0;
      reg_pending <= 1'b0;
      frame_open <= '0;
      order_error <= 1'b0;
    end else begin
      if (warm != 4'hF) warm <= warm + 1'b1;
      if (csr_tbl_valid && (csr_tbl_id == WTS_TBL_FILTER || csr_tbl_id == WTS_TBL_SGATE_LIST ||
                            csr_tbl_id == WTS_TBL_METER))
        tbl_pending <= 1'b1;
      else if (psfp_tbl_ack) tbl_pending <= 1'b0;
      if (csr_reg_valid && csr_reg_sel) reg_pending <= 1'b1;
      else if (psfp_reg_ack) reg_pending <= 1'b0;
      order_error <= 1'b0;
      if (prs_ph_valid) begin
        if (frame_open[prs_ph[WTS_PH_STREAM_LSB+:WTS_STREAM_W]]) order_error <= 1'b1;
        frame_open[prs_ph[WTS_PH_STREAM_LSB+:WTS_STREAM_W]] <= 1'b1;
      end
      if (prs_end_valid) begin
        if (!frame_open[prs_end[WTS_END_STREAM_LSB+:WTS_STREAM_W]]) order_error <= 1'b1;
        frame_open[prs_end[WTS_END_STREAM_LSB+:WTS_STREAM_W]] <= 1'b0;
      end
    end
  end

  wire ready = (warm > WTS_PSFP_LATENCY);

  // Header and end alternate on every stream
  a_stream_order :
  assert property (@(posedge clk) disable iff (!rst_n) !order_error);

  // Fixed latencies and slot phases
  a_sf_latency :
  assert property (@(posedge clk) disable iff (!rst_n || !ready) psfp_sf_valid == $past(
      prs_ph_valid, WTS_PSFP_LATENCY
  ));
  a_end_latency :
  assert property (@(posedge clk) disable iff (!rst_n || !ready) psfp_end_valid == $past(
      prs_end_valid, WTS_PSFP_LATENCY
  ));
  a_sf_phase :
  assert property (@(posedge clk) disable iff (!rst_n) psfp_sf_valid |-> rx_slot_first);
  a_end_phase :
  assert property (@(posedge clk) disable iff (!rst_n) psfp_end_valid |-> !rx_slot_first);

  // End fields other than the verdict pass through
  a_end_fields :
  assert property (@(posedge clk) disable iff (!rst_n || !ready)
      psfp_end_valid |-> psfp_end[WTS_END_GOOD_LSB-1:0] ==
          $past(
      prs_end[WTS_END_GOOD_LSB-1:0], WTS_PSFP_LATENCY
  ));
  a_end_reason :
  assert property (@(posedge clk) disable iff (!rst_n)
      psfp_end_valid |-> psfp_end[WTS_END_GOOD_LSB] ==
          (psfp_end[WTS_END_REASON_LSB+:WTS_REASON_W] == WTS_DROP_NONE));

  // Statistics and interrupt follow an end token
  a_stat_slot :
  assert property (@(posedge clk) disable iff (!rst_n || !ready) psfp_stat_valid |-> $past(
      prs_end_valid, WTS_PSFP_LATENCY
  ));
  a_stat_one_drop :
  assert property (@(posedge clk) disable iff (!rst_n) psfp_stat_valid |-> $onehot0(
      {
        psfp_stat[WTS_PSFPS_GATE_DROP_LSB],
        psfp_stat[WTS_PSFPS_SDU_DROP_LSB],
        psfp_stat[WTS_PSFPS_METER_DROP_LSB],
        psfp_stat[WTS_PSFPS_PASS_LSB]
      }
  ));

  // Header verdicts: only blocking and the gate drop, an IPV only on a pass
  a_sf_reason :
  assert property (@(posedge clk) disable iff (!rst_n) psfp_sf_valid |->
      (psfp_sf[WTS_SF_PASS_LSB] ? psfp_sf[WTS_SF_REASON_LSB+:WTS_REASON_W] == WTS_DROP_NONE :
       psfp_sf[WTS_SF_REASON_LSB+:WTS_REASON_W] inside {WTS_DROP_PSFP_BLOCKED, WTS_DROP_PSFP_GATE}));
  a_sf_ipv :
  assert property (@(posedge clk) disable iff (!rst_n)
      psfp_sf_valid && psfp_sf[WTS_SF_IPV_VALID_LSB] |-> psfp_sf[WTS_SF_PASS_LSB]);
  a_end_reason_set :
  assert property (@(posedge clk) disable iff (!rst_n) psfp_end_valid |->
      psfp_end[WTS_END_REASON_LSB+:WTS_REASON_W] inside {WTS_DROP_NONE, WTS_DROP_PSFP_SDU,
          WTS_DROP_PSFP_BLOCKED, WTS_DROP_PSFP_GATE, WTS_DROP_PSFP_METER});
  a_irq_sdu :
  assert property (@(posedge clk) disable iff (!rst_n)
      psfp_irq_blocked |-> psfp_stat_valid && psfp_stat[WTS_PSFPS_SDU_DROP_LSB]);

  // One answer per request
  a_tbl_ack :
  assert property (@(posedge clk) disable iff (!rst_n) psfp_tbl_ack |-> tbl_pending && psfp_init_done);
  a_reg_ack :
  assert property (@(posedge clk) disable iff (!rst_n) psfp_reg_ack |-> reg_pending);

  // Answer a register from one source only
  a_reg_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(gate_reg_ack && close_reg_ack));

  // Show a latched gate closed to the filters
  logic [WTS_NUM_SGATES-1:0] latched_open;

  always_comb begin
    for (int g = 0; g < WTS_NUM_SGATES; g++) begin
      latched_open[g] = gate_latched[g] && filter_gate_state[g*WTS_SGATE_STATE_W+WTS_SGATE_OPEN];
    end
  end

  a_latched_closed :
  assert property (@(posedge clk) disable iff (!rst_n) latched_open == '0);

  // Exceed only on a charged frame
  a_exceed_charged :
  assert property (@(posedge clk) disable iff (!rst_n) charge_exceeded |-> charge_valid);

endmodule

bind wts_psfp wts_psfp_chk #(
    .NUM_PORTS(NUM_PORTS)
) u_psfp_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rx_slot_first(rx_slot_first),
    .prs_ph_valid(prs_ph_valid),
    .prs_ph(prs_ph),
    .prs_end_valid(prs_end_valid),
    .prs_end(prs_end),
    .psfp_sf_valid(psfp_sf_valid),
    .psfp_sf(psfp_sf),
    .psfp_end_valid(psfp_end_valid),
    .psfp_end(psfp_end),
    .psfp_stat_valid(psfp_stat_valid),
    .psfp_stat(psfp_stat),
    .psfp_irq_blocked(psfp_irq_blocked),
    .csr_reg_valid(csr_reg_valid),
    .csr_reg_sel(csr_reg_sel),
    .psfp_reg_ack(psfp_reg_ack),
    .csr_tbl_valid(csr_tbl_valid),
    .csr_tbl_id(csr_tbl_id),
    .psfp_tbl_ack(psfp_tbl_ack),
    .psfp_init_done(psfp_init_done),
    .gate_reg_ack(gate_reg_ack),
    .close_reg_ack(close_reg_ack),
    .gate_latched(gate_latched),
    .filter_gate_state(filter_gate_state),
    .charge_valid(charge_valid),
    .charge_exceeded(charge_exceeded)
);

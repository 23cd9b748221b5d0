// fdb port checks

module wts_fdb_chk #(
    parameter int NUM_PORTS = 12
) (
    input logic clk,
    input logic rst_n,
    input logic prs_ph_valid,
    input logic [398:0] prs_ph,
    input logic rx_slot_first,
    input logic csr_tbl_valid,
    input logic [3:0] csr_tbl_id,
    input logic fdb_fr_valid,
    input logic [30:0] fdb_fr,
    input logic fdb_tbl_ack,
    input logic fdb_init_done,
    input logic fdb_learn_fail
);

  `include "wts_defs.vh"
  `include "wts_regs.vh"

  localparam int LATENCY = WTS_FDB_LATENCY;

  logic request_open;
  logic [WTS_PORT_W-1:0] port_pipe[LATENCY];

  // Track the open table request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_open <= 1'b0;
    end else if (csr_tbl_valid && (csr_tbl_id == WTS_TBL_MAC || csr_tbl_id == WTS_TBL_VLAN)) begin
      request_open <= 1'b1;
    end else if (fdb_tbl_ack) begin
      request_open <= 1'b0;
    end
  end

  // Delay the ingress port to the result
  always_ff @(posedge clk) begin
    port_pipe[0] <= prs_ph[WTS_PH_STREAM_LSB+1+:WTS_PORT_W];
    for (int stage = 1; stage < LATENCY; stage++) begin
      port_pipe[stage] <= port_pipe[stage-1];
    end
  end

  wire [WTS_MAX_PORTS-1:0] dest = fdb_fr[WTS_FR_DEST_LSB+:WTS_MAX_PORTS];

  a_header_in_slot_first :
  assert property (@(posedge clk) disable iff (!rst_n) prs_ph_valid |-> rx_slot_first);

  a_fixed_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      prs_ph_valid && fdb_init_done |-> ##LATENCY fdb_fr_valid);

  a_no_result_without_header :
  assert property (@(posedge clk) disable iff (!rst_n) fdb_fr_valid |-> $past(
      prs_ph_valid && fdb_init_done, LATENCY
  ));

  a_never_to_ingress :
  assert property (@(posedge clk) disable iff (!rst_n)
      fdb_fr_valid |-> !dest[port_pipe[LATENCY-1]]);

  a_drop_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      fdb_fr_valid && fdb_fr[WTS_FR_DROP_LSB] |-> dest == 0 && !fdb_fr[WTS_FR_FLOOD_LSB]);

  a_dest_in_ports :
  assert property (@(posedge clk) disable iff (!rst_n) fdb_fr_valid |-> (dest >> NUM_PORTS) == 0);

  a_ack_answers_request :
  assert property (@(posedge clk) disable iff (!rst_n) fdb_tbl_ack |-> request_open);

  a_no_ack_during_init :
  assert property (@(posedge clk) disable iff (!rst_n) fdb_tbl_ack |-> fdb_init_done);

  a_init_done_stays :
  assert property (@(posedge clk) disable iff (!rst_n) fdb_init_done |=> fdb_init_done);

  // Learning and sweep events
  c_learn_fail :
  cover property (@(posedge clk) disable iff (!rst_n) fdb_learn_fail);
  wire sweep_wait = request_open && !fdb_init_done;

  c_table_waits_for_sweep :
  cover property (@(posedge clk) disable iff (!rst_n) sweep_wait);

endmodule

bind wts_fdb wts_fdb_chk #(
    .NUM_PORTS(NUM_PORTS)
) u_wts_fdb_chk (
    .clk(clk),
    .rst_n(rst_n),
    .prs_ph_valid(prs_ph_valid),
    .prs_ph(prs_ph),
    .rx_slot_first(rx_slot_first),
    .csr_tbl_valid(csr_tbl_valid),
    .csr_tbl_id(csr_tbl_id),
    .fdb_fr_valid(fdb_fr_valid),
    .fdb_fr(fdb_fr),
    .fdb_tbl_ack(fdb_tbl_ack),
    .fdb_init_done(fdb_init_done),
    .fdb_learn_fail(fdb_learn_fail)
);

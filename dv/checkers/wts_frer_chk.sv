// Replication and decision checker

module wts_frer_chk #(
    parameter int NUM_PORTS = 12
) (
    clk,
    rst_n,
    rx_slot_first,
    prs_ph_valid,
    prs_ph,
    psfp_sf_valid,
    fdb_fr_valid,
    psfp_end_valid,
    psfp_end,
    frer_dec_valid,
    frer_dec,
    frer_end_valid,
    frer_end,
    csr_tbl_valid,
    csr_tbl_id,
    frer_tbl_ack,
    frer_init_done,
    gen_rd_valid,
    gen_wb_valid
);

  `include "wts_defs.vh"
  `include "wts_regs.vh"

  input logic clk;
  input logic rst_n;
  input logic rx_slot_first;
  input logic prs_ph_valid;
  input logic [WTS_PH_W-1:0] prs_ph;
  input logic psfp_sf_valid;
  input logic fdb_fr_valid;
  input logic psfp_end_valid;
  input logic [WTS_END_W-1:0] psfp_end;
  input logic frer_dec_valid;
  input logic [WTS_DEC_W-1:0] frer_dec;
  input logic frer_end_valid;
  input logic [WTS_END_W-1:0] frer_end;
  input logic csr_tbl_valid;
  input logic [WTS_TBL_ID_W-1:0] csr_tbl_id;
  input logic frer_tbl_ack;
  input logic frer_init_done;
  input logic gen_rd_valid;
  input logic gen_wb_valid;

  localparam int NUM_STREAMS = 2 * NUM_PORTS;

  logic [3:0] warm;
  logic tbl_pending;
  logic [NUM_STREAMS-1:0] decided;
  logic order_error;

  wire [WTS_STREAM_W-1:0] dec_stream = frer_dec[WTS_DEC_STREAM_LSB+:WTS_STREAM_W];
  wire [WTS_STREAM_W-1:0] end_stream = frer_end[WTS_END_STREAM_LSB+:WTS_STREAM_W];

  // Every end record needs an earlier decision of its stream
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      warm <= '0;
      tbl_pending <= 1'b0;
      decided <= '0;
      order_error <= 1'b0;
    end else begin
      if (warm != 4'hF) warm <= warm + 1'b1;
      if (csr_tbl_valid && (csr_tbl_id == WTS_TBL_GEN || csr_tbl_id == WTS_TBL_RECOVERY))
        tbl_pending <= 1'b1;
      else if (frer_tbl_ack) tbl_pending <= 1'b0;
      order_error <= 1'b0;
      if (frer_dec_valid) decided[dec_stream] <= 1'b1;
      if (frer_end_valid) begin
        if (!decided[end_stream]) order_error <= 1'b1;
        decided[end_stream] <= 1'b0;
      end
    end
  end

  wire ready = (warm > WTS_FRER_LATENCY);

  a_end_after_decision :
  assert property (@(posedge clk) disable iff (!rst_n) !order_error);

  // Inputs arrive at their fixed latencies
  a_sf_arrival :
  assert property (@(posedge clk) disable iff (!rst_n || !ready) psfp_sf_valid == $past(
      prs_ph_valid, WTS_PSFP_LATENCY
  ));
  a_fr_arrival :
  assert property (@(posedge clk) disable iff (!rst_n || !ready) fdb_fr_valid == $past(
      prs_ph_valid, WTS_FDB_LATENCY
  ));

  // Outputs leave at their fixed latencies
  a_dec_latency :
  assert property (@(posedge clk) disable iff (!rst_n || !ready) frer_dec_valid == $past(
      prs_ph_valid, WTS_FRER_LATENCY
  ));
  a_end_latency :
  assert property (@(posedge clk) disable iff (!rst_n || !ready) frer_end_valid == $past(
      psfp_end_valid, WTS_FRER_LATENCY - WTS_PSFP_LATENCY
  ));
  a_dec_phase :
  assert property (@(posedge clk) disable iff (!rst_n) frer_dec_valid |-> rx_slot_first);
  a_end_phase :
  assert property (@(posedge clk) disable iff (!rst_n) frer_end_valid |-> !rx_slot_first);

  // Record consistency
  a_drop_no_copies :
  assert property (@(posedge clk) disable iff (!rst_n)
      frer_dec_valid && frer_dec[WTS_DEC_DROP_LSB] |-> frer_dec[WTS_DEC_DEST_LSB+:WTS_MAX_PORTS] == 0 &&
          frer_dec[WTS_DEC_RTAG_INSERT_LSB+:WTS_MAX_PORTS] == 0);
  a_drop_reason :
  assert property (@(posedge clk) disable iff (!rst_n)
      frer_dec_valid |-> frer_dec[WTS_DEC_DROP_LSB] ==
          (frer_dec[WTS_DEC_REASON_LSB+:WTS_REASON_W] != WTS_DROP_NONE));
  a_insert_in_dest :
  assert property (@(posedge clk) disable iff (!rst_n)
      frer_dec_valid |-> (frer_dec[WTS_DEC_RTAG_INSERT_LSB+:WTS_MAX_PORTS] &
          ~frer_dec[WTS_DEC_DEST_LSB+:WTS_MAX_PORTS]) == 0);
  a_untag_in_dest :
  assert property (@(posedge clk) disable iff (!rst_n)
      frer_dec_valid |-> (frer_dec[WTS_DEC_UNTAG_LSB+:WTS_MAX_PORTS] &
          ~frer_dec[WTS_DEC_DEST_LSB+:WTS_MAX_PORTS]) == 0);
  a_end_good :
  assert property (@(posedge clk) disable iff (!rst_n)
      frer_end_valid |-> frer_end[WTS_END_GOOD_LSB] ==
          (frer_end[WTS_END_REASON_LSB+:WTS_REASON_W] == WTS_DROP_NONE));

  // Generation read and write-back never share a cycle
  a_gen_ports :
  assert property (@(posedge clk) disable iff (!rst_n) !(gen_rd_valid && gen_wb_valid));

  a_tbl_ack :
  assert property (@(posedge clk) disable iff (!rst_n) frer_tbl_ack |-> tbl_pending && frer_init_done);

  // Table request held by the init sweep
  wire sweep_wait = tbl_pending && !frer_init_done;

  c_table_waits_for_sweep :
  cover property (@(posedge clk) disable iff (!rst_n) sweep_wait);

endmodule

bind wts_frer wts_frer_chk #(
    .NUM_PORTS(NUM_PORTS)
) u_frer_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rx_slot_first(rx_slot_first),
    .prs_ph_valid(prs_ph_valid),
    .prs_ph(prs_ph),
    .psfp_sf_valid(psfp_sf_valid),
    .fdb_fr_valid(fdb_fr_valid),
    .psfp_end_valid(psfp_end_valid),
    .psfp_end(psfp_end),
    .frer_dec_valid(frer_dec_valid),
    .frer_dec(frer_dec),
    .frer_end_valid(frer_end_valid),
    .frer_end(frer_end),
    .csr_tbl_valid(csr_tbl_valid),
    .csr_tbl_id(csr_tbl_id),
    .frer_tbl_ack(frer_tbl_ack),
    .frer_init_done(frer_init_done),
    .gen_rd_valid(u_gen.gen_rd_valid),
    .gen_wb_valid(u_gen.gen_wb_valid)
);

// Parser checker

module wts_prs_chk (
    clk,
    rst_n,
    rx_hdr_valid,
    rx_hdr,
    rx_end_valid,
    rx_end,
    rx_slot_first,
    prs_ph_valid,
    prs_ph,
    prs_end_valid,
    prs_end,
    csr_tbl_valid,
    csr_tbl_id,
    prs_tbl_ack,
    prs_init_done,
    lookup_null,
    lookup_smac
);

  `include "wts_defs.vh"
  `include "wts_regs.vh"

  input logic clk;
  input logic rst_n;
  input logic rx_hdr_valid;
  input logic [WTS_HDR_W-1:0] rx_hdr;
  input logic rx_end_valid;
  input logic [WTS_END_W-1:0] rx_end;
  input logic rx_slot_first;
  input logic prs_ph_valid;
  input logic [WTS_PH_W-1:0] prs_ph;
  input logic prs_end_valid;
  input logic [WTS_END_W-1:0] prs_end;
  input logic csr_tbl_valid;
  input logic [WTS_TBL_ID_W-1:0] csr_tbl_id;
  input logic prs_tbl_ack;
  input logic prs_init_done;
  input logic lookup_null;
  input logic lookup_smac;

  // Count cycles since reset so that $past stays inside the run
  logic [3:0] warm;
  logic tbl_pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      warm <= '0;
      tbl_pending <= 1'b0;
    end else begin
      if (warm != 4'hF) warm <= warm + 1'b1;
      if (csr_tbl_valid && csr_tbl_id == WTS_TBL_SID) tbl_pending <= 1'b1;
      else if (prs_tbl_ack) tbl_pending <= 1'b0;
    end
  end

  wire ready = (warm > WTS_PRS_LATENCY);

  // Token phases
  a_hdr_phase :
  assert property (@(posedge clk) disable iff (!rst_n) rx_hdr_valid |-> rx_slot_first);
  a_end_phase :
  assert property (@(posedge clk) disable iff (!rst_n) rx_end_valid |-> !rx_slot_first);
  a_ph_phase :
  assert property (@(posedge clk) disable iff (!rst_n) prs_ph_valid |-> rx_slot_first);
  a_prs_end_phase :
  assert property (@(posedge clk) disable iff (!rst_n) prs_end_valid |-> !rx_slot_first);

  // Fixed latencies
  a_ph_latency :
  assert property (@(posedge clk) disable iff (!rst_n || !ready) prs_ph_valid == $past(
      rx_hdr_valid, WTS_PRS_LATENCY
  ));
  a_end_latency :
  assert property (@(posedge clk) disable iff (!rst_n || !ready) prs_end_valid == $past(
      rx_end_valid, WTS_PRS_LATENCY
  ));
  a_end_unchanged :
  assert property (@(posedge clk) disable iff (!rst_n || !ready) prs_end_valid |-> prs_end == $past(
      rx_end, WTS_PRS_LATENCY
  ));
  a_ph_identity :
  assert property (@(posedge clk) disable iff (!rst_n || !ready)
      prs_ph_valid |-> prs_ph[WTS_PH_STREAM_LSB+:WTS_STREAM_W+WTS_FRAME_TAG_W] ==
          $past(
      rx_hdr[WTS_HDR_STREAM_LSB+:WTS_STREAM_W+WTS_FRAME_TAG_W], WTS_PRS_LATENCY
  ));

  // A miss carries handle zero
  a_miss_handle :
  assert property (@(posedge clk) disable iff (!rst_n)
      prs_ph_valid && !prs_ph[WTS_PH_SID_HIT_LSB] |-> prs_ph[WTS_PH_HANDLE_LSB+:WTS_HANDLE_W] == 0);

  // One RAM lookup per cycle
  a_one_lookup :
  assert property (@(posedge clk) disable iff (!rst_n) !(lookup_null && lookup_smac));

  // One answer per table request, never before init
  a_tbl_ack :
  assert property (@(posedge clk) disable iff (!rst_n) prs_tbl_ack |-> tbl_pending && prs_init_done);
  a_init_stays :
  assert property (@(posedge clk) disable iff (!rst_n) prs_init_done |=> prs_init_done);

endmodule

bind wts_prs wts_prs_chk u_prs_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rx_hdr_valid(rx_hdr_valid),
    .rx_hdr(rx_hdr),
    .rx_end_valid(rx_end_valid),
    .rx_end(rx_end),
    .rx_slot_first(rx_slot_first),
    .prs_ph_valid(prs_ph_valid),
    .prs_ph(prs_ph),
    .prs_end_valid(prs_end_valid),
    .prs_end(prs_end),
    .csr_tbl_valid(csr_tbl_valid),
    .csr_tbl_id(csr_tbl_id),
    .prs_tbl_ack(prs_tbl_ack),
    .prs_init_done(prs_init_done),
    .lookup_null(u_sid.prs_lookup_valid_s2),
    .lookup_smac(u_sid.lookup_valid_s3)
);

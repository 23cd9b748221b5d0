// Replication and recovery event checker

module wts_frer_stat_chk #(
    parameter int HANDLE_W = 10,
    parameter int EVENT_W  = 22,
    parameter int STAT_W   = 34
) (
    input logic clk,
    input logic rst_n,
    input logic gen_stat_valid,
    input logic [HANDLE_W-1:0] gen_stat,
    input logic rcv_event_valid,
    input logic [EVENT_W-1:0] rcv_event,
    input logic frer_stat_valid,
    input logic [STAT_W-1:0] frer_stat
);

  `include "wts_defs.vh"
  `include "wts_frer.vh"

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Every event leaves in the next cycle
  a_gen_passed :
  assert property (gen_stat_valid |=> frer_stat_valid && frer_stat[WTS_FRERS_GEN_LSB] &&
      frer_stat[WTS_FRERS_HANDLE_LSB+:WTS_FRERS_HANDLE_W] == $past(gen_stat))
  else $error("wts_frer_stat: generation event lost or changed");

  a_record_passed :
  assert property (rcv_event_valid |=> frer_stat_valid && frer_stat[WTS_FRERS_RCV_LSB] &&
      frer_stat[WTS_FRERS_INDEX_LSB+:WTS_FRERS_INDEX_W] ==
      $past(rcv_event[WTS_RCV_EV_INDEX_LSB+:WTS_RECOVERY_W]) &&
      frer_stat[WTS_FRERS_RESET_LSB] == $past(rcv_event[WTS_RCV_EV_RESET_LSB]) &&
      frer_stat[WTS_FRERS_KIND_LSB+:4] == $past(rcv_event[WTS_RCV_EV_KIND_LSB+:4]) &&
      frer_stat[WTS_FRERS_OOO_LSB] == $past(rcv_event[WTS_RCV_EV_OOO_LSB]) &&
      frer_stat[WTS_FRERS_LOST_LSB+:WTS_FRERS_LOST_W] ==
      $past(rcv_event[WTS_RCV_EV_LOST_LSB+:WTS_RCV_LOST_W]) &&
      frer_stat[WTS_FRERS_LATENT_LSB] == $past(rcv_event[WTS_RCV_EV_LATENT_LSB]) &&
      frer_stat[WTS_FRERS_LATENT_RESET_LSB] == $past(rcv_event[WTS_RCV_EV_LATENT_RESET_LSB]))
  else $error("wts_frer_stat: recovery record lost or changed");

  a_no_spurious_event :
  assert property (!gen_stat_valid && !rcv_event_valid |=> !frer_stat_valid)
  else $error("wts_frer_stat: event without a source");

  // Record contents the counters rely on
  a_lost_run_bound :
  assert property (rcv_event_valid |->
      rcv_event[WTS_RCV_EV_LOST_LSB+:WTS_RCV_LOST_W] <= WTS_RCV_HIST_MAX)
  else $error("wts_frer_stat: LOST run of %0d", rcv_event[WTS_RCV_EV_LOST_LSB+:WTS_RCV_LOST_W]);

  a_record_kind_known :
  assert property (rcv_event_valid |-> rcv_event[WTS_RCV_EV_KIND_LSB+:4] inside {
      WTS_FRER_GEN_FRAME, WTS_FRER_PASSED, WTS_FRER_DISCARDED, WTS_FRER_ROGUE, WTS_FRER_TAGLESS})
  else $error("wts_frer_stat: record kind %0d", rcv_event[WTS_RCV_EV_KIND_LSB+:4]);

  c_both_events :
  cover property (gen_stat_valid && rcv_event_valid);

endmodule

bind wts_frer_stat wts_frer_stat_chk #(
    .HANDLE_W(WTS_FRERS_HANDLE_W),
    .EVENT_W (WTS_RCV_EV_W),
    .STAT_W  (WTS_FRERS_W)
) u_wts_frer_stat_chk (
    .clk(clk),
    .rst_n(rst_n),
    .gen_stat_valid(gen_stat_valid),
    .gen_stat(gen_stat),
    .rcv_event_valid(rcv_event_valid),
    .rcv_event(rcv_event),
    .frer_stat_valid(frer_stat_valid),
    .frer_stat(frer_stat)
);

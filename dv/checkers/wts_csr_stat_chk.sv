// Statistics event checker

module wts_csr_stat_chk #(
    parameter  int FIFO_ENGINES   = 16,
    parameter  int FIFO_BACKLOG   = 1,
    parameter  int READ_GAP       = 7,
    localparam int COUNT_W        = 5
) (
    input logic clk,
    input logic rst_n,
    input logic stat_init_done,
    input logic engine_read,
    input logic psfp_stat_valid,
    input logic frer_stat_valid,
    input logic frer_stat_record,
    input logic [3:0] frer_stat_kind,
    input logic [FIFO_ENGINES*COUNT_W-1:0] fifo_count
);

  `include "wts_defs.vh"

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // The filter FIFO bound rests on this spacing of psfp_stat
  a_filter_event_spacing :
  assert property (psfp_stat_valid |=> !psfp_stat_valid)
  else $error("wts_csr_stat: psfp_stat events in two consecutive cycles");

  // So does the spacing of the reads that reach the engines
  int read_age;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_age <= READ_GAP;
    end else if (engine_read) begin
      read_age <= 1;
    end else if (read_age < READ_GAP) begin
      read_age <= read_age + 1;
    end
  end

  a_engine_read_spacing :
  assert property (engine_read |-> read_age >= READ_GAP)
  else $error("wts_csr_stat: engine reads %0d cycles apart", read_age);

  // Record kinds outside these four would reach no counter
  a_frer_kind_known :
  assert property (frer_stat_valid && frer_stat_record |-> frer_stat_kind inside {
      WTS_FRER_GEN_FRAME, WTS_FRER_PASSED, WTS_FRER_DISCARDED, WTS_FRER_ROGUE, WTS_FRER_TAGLESS})
  else $error("wts_csr_stat: frer_stat kind %0d has no counter", frer_stat_kind);

  // Once an event FIFO has drained after the sweep, it never holds more than
  // one entry. Events sent during the sweep may fill it before.
  logic [FIFO_ENGINES-1:0] fifo_drained;

  for (genvar e = 0; e < FIFO_ENGINES; e++) begin : g_fifo
    wire [COUNT_W-1:0] count = fifo_count[e*COUNT_W+:COUNT_W];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fifo_drained[e] <= 1'b0;
      end else if (stat_init_done && count == '0) begin
        fifo_drained[e] <= 1'b1;
      end
    end

    a_fifo_backlog :
    assert property (fifo_drained[e] |-> count <= COUNT_W'(FIFO_BACKLOG))
    else $error("wts_csr_stat: event FIFO %0d holds %0d entries", e, count);

    c_fifo_backlog :
    cover property (fifo_drained[e] && count == COUNT_W'(FIFO_BACKLOG));
  end

endmodule

bind wts_csr_stat wts_csr_stat_chk u_wts_csr_stat_chk (
    .clk(clk),
    .rst_n(rst_n),
    .stat_init_done(stat_init_done),
    .engine_read(read_start && init_done_q),
    .psfp_stat_valid(psfp_stat_valid),
    .frer_stat_valid(frer_stat_valid),
    .frer_stat_record(frer_stat[WTS_FRERS_RCV_LSB]),
    .frer_stat_kind(frer_stat[WTS_FRERS_KIND_LSB+:4]),
    .fifo_count({
      g_frer[9].g_recovery.u_frer.g_fifo.u_store.entry_count,
      g_frer[8].g_recovery.u_frer.g_fifo.u_store.entry_count,
      g_frer[7].g_recovery.u_frer.g_fifo.u_store.entry_count,
      g_frer[6].g_recovery.u_frer.g_fifo.u_store.entry_count,
      g_frer[5].g_lost.u_frer.g_fifo.u_store.entry_count,
      g_frer[4].g_recovery.u_frer.g_fifo.u_store.entry_count,
      g_frer[3].g_recovery.u_frer.g_fifo.u_store.entry_count,
      g_frer[2].g_recovery.u_frer.g_fifo.u_store.entry_count,
      g_frer[1].g_recovery.u_frer.g_fifo.u_store.entry_count,
      g_frer[0].g_gen.u_frer.g_fifo.u_store.entry_count,
      u_drops.g_fifo.u_store.entry_count,
      1'b0,
      u_filter_meter_drop.g_fifo.u_store.entry_count,
      1'b0,
      u_filter_sdu_drop.g_fifo.u_store.entry_count,
      1'b0,
      u_filter_gate_drop.g_fifo.u_store.entry_count,
      1'b0,
      u_filter_passing.g_fifo.u_store.entry_count,
      1'b0,
      u_filter_matching.g_fifo.u_store.entry_count
    })
);

// Statistics event checker

module wts_csr_stat_chk #(
    parameter  int FIFO_ENGINES   = 7,
    parameter  int FIFO_BACKLOG   = 1,
    parameter  int READ_GAP       = 7,
    parameter  int FRER_KINDS     = 10,
    localparam int COUNT_W        = 5
) (
    input logic clk,
    input logic rst_n,
    input logic stat_init_done,
    input logic engine_read,
    input logic psfp_stat_valid,
    input logic frer_stat_valid,
    input logic [3:0] frer_stat_kind,
    input logic [FIFO_ENGINES*COUNT_W-1:0] fifo_count
);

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

  a_frer_kind_known :
  assert property (frer_stat_valid |-> frer_stat_kind < FRER_KINDS)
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
    .frer_stat_kind(frer_stat[WTS_FRERS_KIND_LSB+:4]),
    .fifo_count({
      u_frer.g_fifo.u_store.entry_count,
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

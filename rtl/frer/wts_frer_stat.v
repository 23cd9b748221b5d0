// Replication and recovery events

module wts_frer_stat (
    clk,
    rst_n,
    gen_stat_valid,
    gen_stat,
    rcv_event_valid,
    rcv_event,
    frer_stat_valid,
    frer_stat
);

  `include "wts_defs.vh"
  `include "wts_frer.vh"

  input wire clk;
  input wire rst_n;
  input wire gen_stat_valid;
  input wire [WTS_FRERS_HANDLE_W-1:0] gen_stat;
  input wire rcv_event_valid;
  input wire [WTS_RCV_EV_W-1:0] rcv_event;
  output reg frer_stat_valid;
  output reg [WTS_FRERS_W-1:0] frer_stat;

  // Place the generation event and the record side by side
  reg [WTS_FRERS_W-1:0] stat_word;

  always @(*) begin
    stat_word = {WTS_FRERS_W{1'b0}};
    stat_word[WTS_FRERS_GEN_LSB] = gen_stat_valid;
    if (gen_stat_valid) begin
      stat_word[WTS_FRERS_HANDLE_LSB+:WTS_FRERS_HANDLE_W] = gen_stat;
    end

    stat_word[WTS_FRERS_RCV_LSB] = rcv_event_valid;
    if (rcv_event_valid) begin
      stat_word[WTS_FRERS_INDEX_LSB+:WTS_FRERS_INDEX_W] =
          rcv_event[WTS_RCV_EV_INDEX_LSB+:WTS_RECOVERY_W];
      stat_word[WTS_FRERS_RESET_LSB] = rcv_event[WTS_RCV_EV_RESET_LSB];
      stat_word[WTS_FRERS_KIND_LSB+:4] = rcv_event[WTS_RCV_EV_KIND_LSB+:4];
      stat_word[WTS_FRERS_OOO_LSB] = rcv_event[WTS_RCV_EV_OOO_LSB];
      stat_word[WTS_FRERS_LOST_LSB+:WTS_FRERS_LOST_W] =
          rcv_event[WTS_RCV_EV_LOST_LSB+:WTS_RCV_LOST_W];
      stat_word[WTS_FRERS_LATENT_LSB] = rcv_event[WTS_RCV_EV_LATENT_LSB];
      stat_word[WTS_FRERS_LATENT_RESET_LSB] = rcv_event[WTS_RCV_EV_LATENT_RESET_LSB];
    end
  end

  // Register towards the counters
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frer_stat_valid <= 1'b0;
    end else begin
      frer_stat_valid <= gen_stat_valid || rcv_event_valid;
    end
  end

  always @(posedge clk) begin
    frer_stat <= stat_word;
  end

endmodule

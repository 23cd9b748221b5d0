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

  localparam integer COUNT_W = $clog2(WTS_RCV_EV_DEPTH + 1);

  input wire clk;
  input wire rst_n;
  input wire gen_stat_valid;
  input wire [WTS_FRERS_W-1:0] gen_stat;
  input wire rcv_event_valid;
  input wire [WTS_RCV_EV_W-1:0] rcv_event;
  output reg frer_stat_valid;
  output reg [WTS_FRERS_W-1:0] frer_stat;

  // Queue of recovery event records
  wire queue_full;
  wire queue_empty;
  wire queue_pop;
  wire [WTS_RCV_EV_W-1:0] queue_head;
  wire [COUNT_W-1:0] queue_count;

  wts_fifo #(
      .WIDTH(WTS_RCV_EV_W),
      .DEPTH(WTS_RCV_EV_DEPTH)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push(rcv_event_valid),
      .push_data(rcv_event),
      .full(queue_full),
      .pop(queue_pop),
      .pop_data(queue_head),
      .empty(queue_empty),
      .count(queue_count)
  );

  wire unused_count = &{1'b0, queue_count, queue_full};

  // Record being sent, one event per cycle that generation leaves free
  reg work_valid;
  reg [WTS_RCV_EV_W-1:0] work;

  wire work_reset = work[WTS_RCV_EV_RESET_LSB];
  wire [3:0] work_kind = work[WTS_RCV_EV_KIND_LSB+:4];
  wire work_ooo = work[WTS_RCV_EV_OOO_LSB];
  wire [WTS_RCV_LOST_W-1:0] work_lost = work[WTS_RCV_EV_LOST_LSB+:WTS_RCV_LOST_W];
  wire send = work_valid && !gen_stat_valid;

  // Order: reset, frame kind, out of order, lost, latent error, latent reset
  reg [3:0] send_kind;
  reg [WTS_RCV_EV_W-1:0] work_after;

  always @(*) begin
    work_after = work;
    if (work_reset) begin
      send_kind = WTS_FRER_RESET;
      work_after[WTS_RCV_EV_RESET_LSB] = 1'b0;
    end else if (work_kind != WTS_FRER_GEN_FRAME) begin
      send_kind = work_kind;
      work_after[WTS_RCV_EV_KIND_LSB+:4] = WTS_FRER_GEN_FRAME;
    end else if (work_ooo) begin
      send_kind = WTS_FRER_OUT_OF_ORDER;
      work_after[WTS_RCV_EV_OOO_LSB] = 1'b0;
    end else if (work_lost != {WTS_RCV_LOST_W{1'b0}}) begin
      send_kind = WTS_FRER_LOST;
      work_after[WTS_RCV_EV_LOST_LSB+:WTS_RCV_LOST_W] = work_lost - 1'b1;
    end else if (work[WTS_RCV_EV_LATENT_LSB]) begin
      send_kind = WTS_FRER_LATENT_ERROR;
      work_after[WTS_RCV_EV_LATENT_LSB] = 1'b0;
    end else begin
      send_kind = WTS_FRER_LATENT_RESET;
      work_after[WTS_RCV_EV_LATENT_RESET_LSB] = 1'b0;
    end
  end

  wire work_left = work_after[WTS_RCV_EV_RESET_LSB] ||
      (work_after[WTS_RCV_EV_KIND_LSB+:4] != WTS_FRER_GEN_FRAME) ||
      work_after[WTS_RCV_EV_OOO_LSB] ||
      (work_after[WTS_RCV_EV_LOST_LSB+:WTS_RCV_LOST_W] != {WTS_RCV_LOST_W{1'b0}}) ||
      work_after[WTS_RCV_EV_LATENT_LSB] || work_after[WTS_RCV_EV_LATENT_RESET_LSB];
  wire work_free = !work_valid || (send && !work_left);

  assign queue_pop = work_free && !queue_empty;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      work_valid <= 1'b0;
    end else if (work_free) begin
      work_valid <= !queue_empty;
    end
  end

  always @(posedge clk) begin
    if (work_free) begin
      work <= queue_head;
    end else if (send) begin
      work <= work_after;
    end
  end

  // Merge with the generation events
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frer_stat_valid <= 1'b0;
    end else begin
      frer_stat_valid <= gen_stat_valid || send;
    end
  end

  always @(posedge clk) begin
    if (gen_stat_valid) begin
      frer_stat <= gen_stat;
    end else begin
      frer_stat <= {WTS_FRERS_W{1'b0}};
      frer_stat[WTS_FRERS_INDEX_LSB+:WTS_FRERS_INDEX_W] <= {
        {(WTS_FRERS_INDEX_W - WTS_RECOVERY_W) {1'b0}}, work[WTS_RCV_EV_INDEX_LSB+:WTS_RECOVERY_W]
      };
      frer_stat[WTS_FRERS_RECOVERY_LSB] <= 1'b1;
      frer_stat[WTS_FRERS_KIND_LSB+:4] <= send_kind;
    end
  end

endmodule

// Recovery pipeline checker

module wts_frer_rcv_chk (
    clk,
    rst_n,
    rx_slot_first,
    rcv_init_done,
    end_valid_e1,
    tag_match_e1,
    op_o1,
    op_o2,
    frame_o3,
    scrub_o3,
    mgmt_write_o3,
    index_o3,
    rtag_o3,
    seq_o3,
    cfg_en_o3,
    cfg_match_o3,
    pass_o3,
    event_reset_o3,
    cfg_latent_en_o3,
    cfg_paths_o3,
    cfg_limit_o3,
    diff_o3,
    next_diff_o3,
    test_due_o3,
    reset_due_o3,
    event_kind_o3,
    event_latent_o3,
    event_latent_reset_o3,
    rcv_event_valid,
    rcv_event,
    rcv_irq_latent
);

  `include "wts_defs.vh"
  `include "wts_frer.vh"

  input logic clk;
  input logic rst_n;
  input logic rx_slot_first;
  input logic rcv_init_done;
  input logic end_valid_e1;
  input logic tag_match_e1;
  input logic [1:0] op_o1;
  input logic [1:0] op_o2;
  input logic frame_o3;
  input logic scrub_o3;
  input logic mgmt_write_o3;
  input logic [WTS_RECOVERY_W-1:0] index_o3;
  input logic rtag_o3;
  input logic [WTS_SEQ_W-1:0] seq_o3;
  input logic cfg_en_o3;
  input logic cfg_match_o3;
  input logic pass_o3;
  input logic event_reset_o3;
  input logic cfg_latent_en_o3;
  input logic [WTS_RCV_PATHS_W-1:0] cfg_paths_o3;
  input logic [WTS_RCV_LIMIT_W-1:0] cfg_limit_o3;
  input logic [WTS_RCV_DIFF_W-1:0] diff_o3;
  input logic [WTS_RCV_DIFF_W-1:0] next_diff_o3;
  input logic test_due_o3;
  input logic reset_due_o3;
  input logic [3:0] event_kind_o3;
  input logic event_latent_o3;
  input logic event_latent_reset_o3;
  input logic rcv_event_valid;
  input logic [WTS_RCV_EV_W-1:0] rcv_event;
  input logic rcv_irq_latent;

  localparam int HIST = WTS_RCV_HIST_MAX;

  // Operations use one phase of the slot, so a read never meets two writes
  a_op_phase :
  assert property (@(posedge clk) disable iff (!rst_n) op_o1 != 2'd0 |-> rx_slot_first);
  a_op_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) op_o2 != 2'd0 |-> op_o1 == 2'd0);
  a_op_after_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) op_o1 != 2'd0 |-> rcv_init_done);

  // Every end token finds the context of its own frame
  a_context_tag :
  assert property (@(posedge clk) disable iff (!rst_n) end_valid_e1 |-> tag_match_e1);

  // Shadow of the numbers delivered since the last reset of each function:
  // the newest number and a bitmap of the ones behind it.
  logic [WTS_SEQ_W-1:0] shadow_head[WTS_NUM_RECOVERY];
  logic [HIST-1:0] shadow_seen[WTS_NUM_RECOVERY];
  logic [WTS_NUM_RECOVERY-1:0] shadow_empty;

  wire deliver = frame_o3 && cfg_en_o3 && rtag_o3 && pass_o3;
  wire restart = mgmt_write_o3 || ((frame_o3 || scrub_o3) && event_reset_o3);
  wire empty = shadow_empty[index_o3] || restart;
  wire [WTS_SEQ_W-1:0] head = shadow_head[index_o3];
  wire [HIST-1:0] seen = shadow_seen[index_o3];
  wire [WTS_SEQ_W-1:0] ahead = seq_o3 - head;
  wire [WTS_SEQ_W-1:0] behind = head - seq_o3;
  wire is_ahead = (ahead != 0) && !ahead[WTS_SEQ_W-1];
  wire [WTS_SEQ_W-1:0] window = cfg_match_o3 ? WTS_SEQ_W'(1) : WTS_SEQ_W'(HIST);
  wire duplicate = deliver && !empty && !is_ahead && (behind < window) && seen[behind[4:0]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_empty <= '1;
    end else if (deliver) begin
      shadow_empty[index_o3] <= 1'b0;
      if (empty || is_ahead || cfg_match_o3) begin
        shadow_head[index_o3] <= seq_o3;
        shadow_seen[index_o3] <= (empty || cfg_match_o3 || ahead >= HIST) ? HIST'(1) :
            (seen << ahead) | HIST'(1);
      end else if (behind < HIST) begin
        shadow_seen[index_o3] <= seen | (HIST'(1) << behind);
      end
    end else if (restart) begin
      shadow_empty[index_o3] <= 1'b1;
    end
  end

  a_no_duplicate :
  assert property (@(posedge clk) disable iff (!rst_n) !duplicate);

  // Latent errors only where enabled, one interrupt pulse with each event record
  a_latent_enabled :
  assert property (@(posedge clk) disable iff (!rst_n)
      (frame_o3 || scrub_o3) && event_latent_o3 |-> cfg_en_o3 && cfg_latent_en_o3);
  a_latent_irq :
  assert property (@(posedge clk) disable iff (!rst_n)
      rcv_irq_latent == (rcv_event_valid && rcv_event[WTS_RCV_EV_LATENT_LSB]));

  // Latent error test on the difference before the reset and the frame, and
  // the difference of the frame counted after the reset
  wire operation = (frame_o3 || scrub_o3) && cfg_en_o3;
  wire signed [16:0] diff_now = 17'($signed(diff_o3));
  wire [16:0] diff_size = (diff_now < 0) ? 17'(-diff_now) : 17'(diff_now);
  wire signed [16:0] diff_base = reset_due_o3 ? 17'sd0 : diff_now;
  wire duplicate_discard = frame_o3 && rtag_o3 && (event_kind_o3 == WTS_FRER_DISCARDED);
  wire signed [16:0] paths_less_one = 17'({1'b0, cfg_paths_o3}) - 17'sd1;
  wire signed [16:0] diff_step = deliver ? diff_base + paths_less_one :
      duplicate_discard ? diff_base - 17'sd1 : diff_base;
  wire signed [16:0] diff_expected = (diff_step > 17'sd32767) ? 17'sd32767 :
      (diff_step < -17'sd32768) ? -17'sd32768 : diff_step;

  a_latent_test :
  assert property (@(posedge clk) disable iff (!rst_n)
      operation |-> event_latent_o3 == (test_due_o3 && diff_size > 17'(cfg_limit_o3)));
  a_latent_reset_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      (frame_o3 || scrub_o3) |-> event_latent_reset_o3 == (operation && reset_due_o3));

  a_latent_difference :
  assert property (@(posedge clk) disable iff (!rst_n)
      operation |-> next_diff_o3 == diff_expected[WTS_RCV_DIFF_W-1:0]);

  // Recovery events
  wire discard = frame_o3 && cfg_en_o3 && rtag_o3 && !pass_o3;
  wire timed_reset = (frame_o3 || scrub_o3) && event_reset_o3;

  c_recovery_discard :
  cover property (@(posedge clk) disable iff (!rst_n) discard);
  c_recovery_reset :
  cover property (@(posedge clk) disable iff (!rst_n) timed_reset);

endmodule

bind wts_frer_rcv wts_frer_rcv_chk u_frer_rcv_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rx_slot_first(rx_slot_first),
    .rcv_init_done(rcv_init_done),
    .end_valid_e1(end_valid_e1),
    .tag_match_e1(tag_match_e1),
    .op_o1(op_o1),
    .op_o2(op_o2),
    .frame_o3(frame_o3),
    .scrub_o3(scrub_o3),
    .mgmt_write_o3(mgmt_o3 && mgmt_is_write),
    .index_o3(index_o3),
    .rtag_o3(rtag_o3),
    .seq_o3(seq_o3),
    .cfg_en_o3(entry_o3[WTS_RCV_E_EN_LSB]),
    .cfg_match_o3(entry_o3[WTS_RCV_E_MATCH_LSB]),
    .pass_o3(pass_o3),
    .event_reset_o3(event_reset_o3),
    .cfg_latent_en_o3(entry_o3[WTS_RCV_E_LATENT_EN_LSB]),
    .cfg_paths_o3(entry_o3[WTS_RCV_E_PATHS_LSB+:WTS_RCV_PATHS_W]),
    .cfg_limit_o3(entry_o3[WTS_RCV_E_LIMIT_LSB+:WTS_RCV_LIMIT_W]),
    .diff_o3(entry_o3[WTS_RCV_E_DIFF_LSB+:WTS_RCV_DIFF_W]),
    .next_diff_o3(next_diff_o3),
    .test_due_o3(u_alg.test_due),
    .reset_due_o3(u_alg.reset_due),
    .event_kind_o3(event_kind_o3),
    .event_latent_o3(event_latent_o3),
    .event_latent_reset_o3(event_latent_reset_o3),
    .rcv_event_valid(rcv_event_valid),
    .rcv_event(rcv_event),
    .rcv_irq_latent(rcv_irq_latent)
);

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
    event_reset_o3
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
    .event_reset_o3(event_reset_o3)
);

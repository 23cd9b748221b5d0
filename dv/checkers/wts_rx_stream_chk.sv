// rx stream checker

module wts_rx_stream_chk (
    input logic clk,
    input logic rst_n,
    input logic in_valid_s1,
    input logic [7:0] in_keep_s1,
    input logic in_last_s1,
    input logic overflow_now,
    input logic commit_now,
    input logic stamp_launch,
    input logic stamp_clash,
    input logic stamp_accept,
    input logic stamp_owe,
    input logic [1:0] stamp_owed_next_slot,
    input logic stamp_grant,
    input logic stamp_req,
    input logic hdr_stamp_wait,
    input logic bq_push,
    input logic [3:0] bq_count,
    input logic [3:0] bq_rewind,
    input logic beat_pop,
    input logic beat_req,
    input logic hdr_pop,
    input logic [2:0] hq_count,
    input logic [3:0] ea_count,
    input logic end_pop,
    input logic end_req,
    input logic stat_push,
    input logic stat_full,
    input logic [1:0] hold_count,
    input logic wr_grant,
    input logic wr_req,
    input logic [3:0] bq_uncommitted
);

  bit allow_overflow;
  initial allow_overflow = $test$plusargs("rx_allow_overflow");

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || allow_overflow) !overflow_now);
  // Cycles that the request has waited, below the ring depth less the strobe
  // cycle and the cycle that registers the request
  int stamp_age;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) stamp_age <= 0;
    else if (stamp_accept) stamp_age <= 0;
    else if (stamp_req) stamp_age <= stamp_age + 1;
  end

  a_stamp_ring_age :
  assert property (@(posedge clk) disable iff (!rst_n) stamp_grant |-> stamp_age < 30);
  a_stamp_owed_bound :
  assert property (@(posedge clk) disable iff (!rst_n) stamp_owe |-> stamp_owed_next_slot != 2'd3);
  a_stamp_accepted :
  assert property (@(posedge clk) disable iff (!rst_n || allow_overflow) !stamp_clash);
  a_stamp_launch_between_frames :
  assert property (@(posedge clk) disable iff (!rst_n) stamp_launch |-> !commit_now);
  a_stamp_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) stamp_grant |-> stamp_req);
  a_stamp_before_header :
  assert property (@(posedge clk) disable iff (!rst_n) hdr_pop |-> !hdr_stamp_wait);
  a_beat_room :
  assert property (@(posedge clk) disable iff (!rst_n) bq_push |-> bq_count < 4'd8 || beat_pop);
  a_beat_count :
  assert property (@(posedge clk) disable iff (!rst_n) bq_count <= 4'd8);
  a_hdr_count :
  assert property (@(posedge clk) disable iff (!rst_n) hq_count <= 3'd4);
  a_end_count :
  assert property (@(posedge clk) disable iff (!rst_n) ea_count <= 4'd8);
  a_push_not_rewind :
  assert property (@(posedge clk) disable iff (!rst_n) bq_push |-> bq_rewind == '0);
  a_pop_requested :
  assert property (@(posedge clk) disable iff (!rst_n) beat_pop |-> beat_req);
  a_hdr_pop_pending :
  assert property (@(posedge clk) disable iff (!rst_n) hdr_pop |-> hq_count != '0);
  a_end_pop_ready :
  assert property (@(posedge clk) disable iff (!rst_n) end_pop |-> end_req);
  a_stat_never_lost :
  assert property (@(posedge clk) disable iff (!rst_n) stat_push |-> !stat_full);
  a_full_words :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid_s1 && !in_last_s1 |-> in_keep_s1 == 8'hFF);
  a_hold_room :
  assert property (@(posedge clk) disable iff (!rst_n) bq_push |-> hold_count < 2'd3 || wr_grant);
  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) wr_grant |-> wr_req);
  a_one_uncommitted :
  assert property (@(posedge clk) disable iff (!rst_n) bq_uncommitted <= 4'd1);
  a_keep_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid_s1 |-> ((in_keep_s1 + 8'd1) & in_keep_s1) == 8'h00);

endmodule

bind wts_rx_stream wts_rx_stream_chk u_wts_rx_stream_chk (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid_s1(in_valid_s1),
    .in_keep_s1(in_keep_s1),
    .in_last_s1(in_last_s1),
    .overflow_now(overflow_now),
    .commit_now(commit_now),
    .stamp_launch(stamp_launch),
    .stamp_clash(stamp_clash),
    .stamp_accept(stamp_accept),
    .stamp_owe(stamp_owe),
    .stamp_owed_next_slot(stamp_owed[hq_wr]),
    .stamp_grant(stamp_grant),
    .stamp_req(stamp_req),
    .hdr_stamp_wait(stamp_owed[hq_rd] != '0),
    .bq_push(bq_push),
    .bq_count(bq_count),
    .bq_rewind(bq_rewind),
    .beat_pop(beat_pop),
    .beat_req(beat_req),
    .hdr_pop(hdr_pop),
    .hq_count(hq_count),
    .ea_count(ea_count),
    .end_pop(end_pop),
    .end_req(end_req),
    .stat_push(e2_valid && e2_stat),
    .stat_full(stat_full),
    .hold_count(hold_count),
    .wr_grant(wr_grant),
    .wr_req(wr_req),
    .bq_uncommitted(bq_uncommitted)
);

// rx stream checker

module wts_rx_stream_chk (
    input logic clk,
    input logic rst_n,
    input logic in_valid_s1,
    input logic [7:0] in_keep_s1,
    input logic in_last_s1,
    input logic overflow_now,
    input logic commit_now,
    input logic [5:0] stamp_pending,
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
    input logic stat_full
);

  bit allow_overflow;
  initial allow_overflow = $test$plusargs("rx_allow_overflow");

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || allow_overflow) !overflow_now);
  a_stamp_ready_at_commit :
  assert property (@(posedge clk) disable iff (!rst_n) commit_now |-> stamp_pending == '0);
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
    .stamp_pending(u_stamp.stamp_valid_pipe),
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
    .stat_full(stat_full)
);

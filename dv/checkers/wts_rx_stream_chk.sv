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
    input logic stat_full,
    input logic [1:0] hold_count,
    input logic wr_grant,
    input logic wr_req,
    input logic [3:0] bq_uncommitted,
    input logic stamp_valid,
    input logic stamp_clash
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
  a_hold_room :
  assert property (@(posedge clk) disable iff (!rst_n) bq_push |-> hold_count < 2'd3 || wr_grant);
  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) wr_grant |-> wr_req);
  a_one_uncommitted :
  assert property (@(posedge clk) disable iff (!rst_n) bq_uncommitted <= 4'd1);
  a_stamp_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) stamp_valid |-> !stamp_clash);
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
    .stat_full(stat_full),
    .hold_count(hold_count),
    .wr_grant(wr_grant),
    .wr_req(wr_req),
    .bq_uncommitted(bq_uncommitted),
    .stamp_valid(stamp_valid || stamp_resid_valid),
    .stamp_clash((hold_valid[0] && hold_hdr[0] && hold_hdr_row[0][1:0] == {hq_wr[0], 1'b1})
        || (hold_valid[1] && hold_hdr[1] && hold_hdr_row[1][1:0] == {hq_wr[0], 1'b1})
        || (hold_valid[2] && hold_hdr[2] && hold_hdr_row[2][1:0] == {hq_wr[0], 1'b1})
        || (frm_active && frm_committed && !frm_discard && frm_stored == 11'd32
            && frm_pack_words == 2'd3 && frm_hdr_slot[0] == hq_wr[0]))
);

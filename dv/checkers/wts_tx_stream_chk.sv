// Egress stream checker

module wts_tx_stream_chk (
    input logic clk,
    input logic rst_n,
    input logic push0,
    input logic push1,
    input logic fifo_pop,
    input logic [3:0] fifo_count,
    input logic [3:0] fifo_last_count,
    input logic stat_full,
    input logic out_valid,
    input logic out_last,
    input logic tready,
    input logic gear_end,
    input logic [3:0] credit_pending,
    input logic port_reset,
    input logic rec_push,
    input logic recq_pop,
    input logic [2:0] recq_count,
    input logic rec_req,
    input logic rec_grant,
    input logic one_step_pop,
    input logic two_step_start,
    input logic ts_capture,
    input logic ts_captured,
    input logic capture_pop,
    input logic first_accept,
    input logic out_event,
    input logic discard_first,
    input logic discard_head,
    input logic [4:0] discard_count,
    input logic read_beat,
    input logic [3:0] beats_inflight,
    input logic [3:0] beats_landed,
    input logic [1:0] fetch_count,
    input logic [1:0] stage_valid,
    input logic head_ready,
    input logic fetch_req,
    input logic fetch_grant,
    input logic land_pending,
    input logic [1:0] gear_state,
    input logic gear_load,
    input logic [1:0] word_index,
    input logic out_free,
    input logic head_first,
    input logic head_started,
    input logic hold,
    input logic discard_held,
    input logic drop_late,
    input logic reset_cut,
    input logic flush,
    input logic [3:0] flush_count,
    input logic frame_start,
    input logic frame_ct,
    input logic [1:0] speed
);

  `include "wts_defs.vh"
  `include "wts_tx.vh"

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // FIFO levels
  a_no_overflow :
  assert property (int'(fifo_count) + int'(push0) + int'(push1) - int'(fifo_pop) <= WTS_TX_FIFO_DEPTH)
  else $error("wts_tx_stream: output FIFO overflow at level %0d", fifo_count);

  a_push_order :
  assert property (push1 |-> push0)
  else $error("wts_tx_stream: second entry pushed without the first");

  a_last_count :
  assert property (fifo_last_count <= fifo_count)
  else $error("wts_tx_stream: %0d frame ends counted in %0d entries", fifo_last_count, fifo_count);

  // Staged entries
  a_stage_level :
  assert property (fetch_count <= WTS_TX_STAGE_DEPTH && fetch_count <= fifo_count)
  else $error("wts_tx_stream: %0d entries staged of %0d", fetch_count, fifo_count);

  a_stage_valid :
  assert property ($countones(stage_valid) + int'(land_pending) == int'(fetch_count))
  else $error("wts_tx_stream: stage slots %b and a landing %b for %0d staged entries",
              stage_valid, land_pending, fetch_count);

  a_pop_staged :
  assert property (fifo_pop |-> head_ready || (fetch_grant && fetch_count == 2'd0))
  else $error("wts_tx_stream: entry left the queue neither staged nor dropped at the store");

  c_drop_unfetched :
  cover property (fifo_pop && fetch_grant && fetch_count == 2'd0);

  c_land_at_head :
  cover property (land_pending && head_ready && fetch_count == 2'd1);

  a_grant_request :
  assert property (fetch_grant |-> fetch_req)
  else $error("wts_tx_stream: beat store read without a request");

  // Reset requests in mid-frame
  wire cut_pending = (gear_state == WTS_TXG_SEND) && (port_reset || reset_cut);

  a_continuation_not_first :
  assert property (gear_load && gear_state == WTS_TXG_SEND && word_index == 2'd0 |-> !head_first)
  else $error("wts_tx_stream: first entry of another frame loaded as a continuation");

  a_cut_no_load :
  assert property (cut_pending |-> !gear_load)
  else $error("wts_tx_stream: word loaded into a frame cut by a reset request");

  a_cut_ends :
  assert property (cut_pending && out_free |-> gear_end)
  else $error("wts_tx_stream: frame cut by a reset request not ended with the error word");

  a_cut_kept :
  assert property ((gear_state == WTS_TXG_SEND) && port_reset && !gear_end |=> reset_cut)
  else $error("wts_tx_stream: reset request in mid-frame forgotten");

  a_flush_level :
  assert property (flush_count <= fifo_count)
  else $error("wts_tx_stream: %0d entries to flush in a queue of %0d", flush_count, fifo_count);

  a_first_accounted :
  assert property (fifo_pop && head_first && !head_started && !gear_load |->
                   discard_head || discard_held || drop_late || (hold && flush))
  else $error("wts_tx_stream: unstarted frame left the queue neither sent nor counted");

  // Frames end early only at a port reset. A bench that starves the read
  // beats on purpose gives +tx_allow_underrun.
  bit allow_underrun;
  initial allow_underrun = $test$plusargs("tx_allow_underrun");

  a_no_underrun :
  assert property (gear_end && !allow_underrun |-> port_reset || reset_cut)
  else $error("wts_tx_stream: frame ended early with the error word, its next beat missing");

  // A cut-through frame below 10 Gb/s starts whole or with 3 beats banked
  a_ct_start_banked :
  assert property (frame_start && frame_ct && speed != 2'd3 |-> fifo_last_count != '0 || fifo_count >= 4'd3)
  else $error("wts_tx_stream: cut-through frame started with %0d beats", fifo_count);

  c_ct_start_waited :
  cover property (frame_start && frame_ct && speed != 2'd3 && fifo_last_count == '0 && fifo_count == 4'd3);

  // Statistics queue and credits
  a_stat_room :
  assert property (out_valid && tready && out_last |-> !stat_full)
  else $error("wts_tx_stream: statistics queue full at a frame end");

  a_credit_pending :
  assert property (credit_pending <= WTS_TX_CREDITS)
  else $error("wts_tx_stream: %0d credits pending", credit_pending);

  // Timestamp record pointers
  a_tsq_room :
  assert property (rec_push |-> recq_count < WTS_TX_TSQ_DEPTH || recq_pop)
  else $error("wts_tx_stream: timestamp record pushed into a full queue");

  a_tsq_count :
  assert property (recq_count <= WTS_TX_TSQ_DEPTH && (!recq_pop || recq_count != 3'd0))
  else $error("wts_tx_stream: %0d timestamp records", recq_count);

  a_event_has_record :
  assert property (first_accept && out_event && !port_reset |-> one_step_pop || two_step_start)
  else $error("wts_tx_stream: event frame started without its timestamp record");

  a_record_grant :
  assert property (rec_grant |-> rec_req)
  else $error("wts_tx_stream: record store read without a request");

  a_discard_count :
  assert property ((discard_first || discard_head) |-> discard_count < 5'd30)
  else $error("wts_tx_stream: discard count %0d about to wrap", discard_count);

  // Beats between the read port and the FIFO
  a_inflight_range :
  assert property (int'(beats_inflight) + int'(read_beat) - int'(beats_landed) inside {[0 : WTS_TX_CREDITS]})
  else $error("wts_tx_stream: %0d read beats in flight", beats_inflight);

  a_capture_free :
  assert property (ts_capture |-> !ts_captured)
  else $error("wts_tx_stream: strobe captured over an unread capture");

  // A capture is read from the time history before its entry is written again
  int capture_age;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_age <= 0;
    end else begin
      capture_age <= (ts_captured && !capture_pop) ? capture_age + 1 : 0;
    end
  end

  a_capture_age :
  assert property (ts_captured |-> capture_age < WTS_TX_STAMP_HISTORY - 1)
  else $error("wts_tx_stream: strobe capture waited %0d cycles for the two-step FIFO",
              capture_age);

endmodule

bind wts_tx_stream wts_tx_stream_chk u_wts_tx_stream_chk (
    .clk(clk),
    .rst_n(rst_n),
    .push0(push0),
    .push1(push1),
    .fifo_pop(fifo_pop),
    .fifo_count(fifo_count),
    .fifo_last_count(fifo_last_count),
    .stat_full(stat_full),
    .out_valid(out_valid),
    .out_last(out_last),
    .tready(tready),
    .gear_end(gear_end),
    .credit_pending(credit_pending),
    .port_reset(port_reset),
    .rec_push(rec_push),
    .recq_pop(recq_pop),
    .recq_count(recq_count),
    .rec_req(rec_req),
    .rec_grant(rec_grant),
    .one_step_pop(one_step_pop),
    .two_step_start(two_step_start),
    .ts_capture(ts_capture),
    .ts_captured(ts_captured),
    .capture_pop(capture_pop),
    .first_accept(first_accept),
    .out_event(out_event),
    .discard_first(discard_first),
    .discard_head(discard_head),
    .discard_count(discard_count),
    .read_beat(read_beat),
    .beats_inflight(beats_inflight),
    .beats_landed(beats_landed),
    .fetch_count(fetch_count),
    .stage_valid(stage_valid),
    .head_ready(head_ready),
    .fetch_req(fetch_req),
    .fetch_grant(fetch_grant),
    .land_pending(land_pending),
    .gear_state(gear_state),
    .gear_load(gear_load),
    .word_index(word_index),
    .out_free(out_free),
    .head_first(head_first),
    .head_started(head_started),
    .hold(hold),
    .discard_held(discard_held),
    .drop_late(drop_late),
    .reset_cut(reset_cut),
    .flush(flush),
    .flush_count(flush_count),
    .frame_start(frame_start),
    .frame_ct(frame_ct),
    .speed(speed)
);

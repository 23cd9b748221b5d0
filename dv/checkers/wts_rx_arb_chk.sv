// rx arbitration checker

module wts_rx_arb_chk #(
    parameter int NUM_STREAMS = 24
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_STREAMS-1:0] beat_req,
    input logic [NUM_STREAMS-1:0] beat_backlog,
    input logic [NUM_STREAMS-1:0] beat_head_first,
    input logic [NUM_STREAMS-1:0] hdr_ready,
    input logic [NUM_STREAMS-1:0] end_req,
    input logic [NUM_STREAMS-1:0] stat_req,
    input logic [NUM_STREAMS-1:0] beat_pop,
    input logic [NUM_STREAMS-1:0] hdr_pop,
    input logic [NUM_STREAMS-1:0] end_pop,
    input logic [NUM_STREAMS-1:0] stat_pop,
    input logic rx_slot_first,
    input logic rx_hdr_valid,
    input logic rx_end_valid,
    input logic rx_beat_valid,
    input logic [269:0] rx_beat
);

  localparam logic [NUM_STREAMS-1:0] EXPRESS = {(NUM_STREAMS / 2) {2'b01}};

  int hdr_count  [NUM_STREAMS];
  int end_count  [NUM_STREAMS];
  int first_count[NUM_STREAMS];

  // Count tokens and first beats per stream
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        hdr_count[s]   <= 0;
        end_count[s]   <= 0;
        first_count[s] <= 0;
      end
    end else begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        if (hdr_pop[s]) hdr_count[s] <= hdr_count[s] + 1;
        if (end_pop[s]) end_count[s] <= end_count[s] + 1;
        if (beat_pop[s] && beat_head_first[s]) first_count[s] <= first_count[s] + 1;
      end
    end
  end

  a_slot_toggles :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> rx_slot_first != $past(
      rx_slot_first
  ));
  a_hdr_first_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) rx_hdr_valid |-> rx_slot_first);
  a_end_second_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) rx_end_valid |-> !rx_slot_first);
  a_one_beat :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(beat_pop));
  a_one_hdr :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(hdr_pop));
  a_one_end :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(end_pop));
  a_one_stat :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(stat_pop));
  a_beat_granted_req :
  assert property (@(posedge clk) disable iff (!rst_n) (beat_pop & ~beat_req) == '0);
  a_end_granted_req :
  assert property (@(posedge clk) disable iff (!rst_n) (end_pop & ~end_req) == '0);
  a_stat_granted_req :
  assert property (@(posedge clk) disable iff (!rst_n) (stat_pop & ~stat_req) == '0);
  a_express_beats_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      (beat_pop & ~EXPRESS & ~beat_backlog) != '0 |-> (beat_req & EXPRESS) == '0);
  a_backlog_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      (beat_backlog & ~EXPRESS) != '0 && (beat_req & EXPRESS & (beat_head_first | beat_backlog)) == '0
      |-> (beat_pop & beat_backlog) != '0);
  a_full_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_beat_valid && !rx_beat[262] |-> rx_beat[268:263] == 6'd32);
  a_beat_bytes :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_beat_valid |-> rx_beat[268:263] != 6'd0 && rx_beat[268:263] <= 6'd32);

  // Tokens in frame order and the first beat ahead of the header
  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_order
    a_end_after_hdr :
    assert property (@(posedge clk) disable iff (!rst_n)
        end_pop[s] |-> end_count[s] < hdr_count[s]);
    a_hdr_after_end :
    assert property (@(posedge clk) disable iff (!rst_n)
        hdr_pop[s] |-> end_count[s] == hdr_count[s]);
    a_hdr_after_first_beat :
    assert property (@(posedge clk) disable iff (!rst_n)
        hdr_pop[s] |-> first_count[s] + int'(beat_pop[s] && beat_head_first[s]) > hdr_count[s]);
    a_hdr_granted_ready :
    assert property (@(posedge clk) disable iff (!rst_n)
        hdr_pop[s] |-> hdr_ready[s] || (beat_pop[s] && beat_head_first[s]));
  end

endmodule

bind wts_rx_arb wts_rx_arb_chk #(.NUM_STREAMS(NUM_STREAMS)) u_wts_rx_arb_chk (.*);

// Queue order checker

module wts_qm_order_chk #(
    parameter  int NUM_PORTS   = 12,
    localparam int NUM_STREAMS = 2 * NUM_PORTS,
    localparam int NUM_QUEUES  = NUM_PORTS * 8
) (
    input logic clk,
    input logic rst_n,
    input logic bm_enq_valid,
    input logic [40:0] bm_enq_desc,
    input logic [NUM_STREAMS-1:0] qm_deq_grant,
    input logic [NUM_STREAMS*3-1:0] tas_deq_tc,
    input logic qm_deq_valid,
    input logic [4:0] qm_deq_stream,
    input logic [40:0] qm_deq_desc,
    input logic [NUM_QUEUES-1:0] qm_head_valid,
    input logic [NUM_QUEUES*11-1:0] qm_head_len,
    input logic [NUM_QUEUES-1:0] qm_head_ct
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  `include "wts_defs.vh"

  function automatic int queue_of(input logic [40:0] desc);
    queue_of = int'(desc[WTS_DESC_PORT_LSB+:WTS_PORT_W]) * 8 + int'(desc[WTS_DESC_TC_LSB+:WTS_TC_W]);
  endfunction

  // Descriptors in enqueue order, per queue, as seen at the ports
  logic [40:0] order[NUM_QUEUES][$];
  logic [NUM_QUEUES-1:0] left_now;
  logic [NUM_QUEUES-1:0] left_1;
  bit enq_ok;
  int deq_queue;
  bit deq_known;
  logic [40:0] deq_expect;
  logic [NUM_QUEUES-1:0] head_wrong;
  logic [NUM_QUEUES-1:0] head_missing;

  assign enq_ok = bm_enq_valid && int'(bm_enq_desc[WTS_DESC_PORT_LSB+:WTS_PORT_W]) < NUM_PORTS;

  always_comb begin
    deq_queue = queue_of(qm_deq_desc);
    left_now  = '0;
    if (qm_deq_valid && deq_queue < NUM_QUEUES) left_now[deq_queue] = 1'b1;
    deq_known  = qm_deq_valid && deq_queue < NUM_QUEUES && order[deq_queue].size() != 0;
    deq_expect = deq_known ? order[deq_queue][0] : '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int q = 0; q < NUM_QUEUES; q++) order[q].delete();
      left_1 <= '0;
    end else begin
      if (deq_known) void'(order[deq_queue].pop_front());
      if (enq_ok) order[queue_of(bm_enq_desc)].push_back(bm_enq_desc);
      left_1 <= left_now;
    end
  end

  // Compare each head with the oldest descriptor of its queue. A head is due
  // one cycle after its enqueue and three cycles after the last grant.
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      head_wrong[q] = qm_head_valid[q] && order[q].size() != 0 &&
          {order[q][0][WTS_DESC_CT_LSB], order[q][0][WTS_DESC_LEN_LSB+:WTS_LEN_W]} !=
          {qm_head_ct[q], qm_head_len[q*WTS_LEN_W+:WTS_LEN_W]};
      head_missing[q] = order[q].size() != 0 && !left_now[q] && !left_1[q] && !qm_head_valid[q];
    end
  end

  // Hand out every descriptor once, in enqueue order, and nothing else
  a_deq_in_order :
  assert property (qm_deq_valid |-> deq_known && qm_deq_desc == deq_expect)
  else
    $error(
        "wts_qm: queue %0d handed out %h, oldest enqueued is %h (%0d queued)",
        deq_queue,
        qm_deq_desc,
        deq_expect,
        deq_queue < NUM_QUEUES ? order[deq_queue].size() : 0
    );

  // A grant hands out the head of the requested class in the next cycle
  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_stream
    a_grant_hands_out :
    assert property (qm_deq_grant[s] |=> qm_deq_valid && qm_deq_stream == 5'(s) && queue_of(
        qm_deq_desc
    ) == (s / 2) * 8 + int'($past(
        tas_deq_tc[s*3+:3]
    )))
    else $error("wts_qm: grant of stream %0d not handed out in the next cycle", s);
  end

  a_head_in_order :
  assert property (head_wrong == '0)
  else $error("wts_qm: head differs from the oldest descriptor in queues %b", head_wrong);

  a_head_due :
  assert property (head_missing == '0)
  else $error("wts_qm: queues %b hold a descriptor without a valid head", head_missing);

endmodule

bind wts_qm wts_qm_order_chk #(
    .NUM_PORTS(NUM_PORTS)
) u_wts_qm_order_chk (
    .clk(clk),
    .rst_n(rst_n),
    .bm_enq_valid(bm_enq_valid),
    .bm_enq_desc(bm_enq_desc),
    .qm_deq_grant(qm_deq_grant),
    .tas_deq_tc(tas_deq_tc),
    .qm_deq_valid(qm_deq_valid),
    .qm_deq_stream(qm_deq_stream),
    .qm_deq_desc(qm_deq_desc),
    .qm_head_valid(qm_head_valid),
    .qm_head_len(qm_head_len),
    .qm_head_ct(qm_head_ct)
);

// Queue order formal harness

module wts_qm_fv #(
    parameter  int NUM_PORTS   = 2,
    parameter  int NUM_CELLS   = 4,
    localparam int NUM_STREAMS = 2 * NUM_PORTS,
    localparam int NUM_QUEUES  = NUM_PORTS * 8,
    localparam int DESC_W      = 41,
    localparam int OCC_W       = $clog2(NUM_CELLS + 1)
) (
    input logic clk,
    input logic want_reset,
    input logic enq_valid,
    input logic [DESC_W-1:0] enq_desc,
    input logic [NUM_STREAMS-1:0] deq_req,
    input logic [NUM_STREAMS*3-1:0] deq_tc,
    input logic [NUM_STREAMS-1:0] deq_drop,
    input logic [NUM_STREAMS-1:0] ctx_free,
    input logic [NUM_PORTS-1:0] port_rst,
    input logic [NUM_PORTS-1:0] pf_valid,
    input logic [NUM_PORTS*3-1:0] pf_tc,
    input logic [NUM_PORTS-1:0] pf_busy,
    input logic [DESC_W-1:0] pick_first,
    input logic [DESC_W-1:0] pick_second
);

  `include "wts_defs.vh"

  // Keep the queue fields and two bits of the head fields, which tell the
  // tracked descriptors from the others. wts_qm only moves the other bits,
  // so they are tied to zero to keep the state small.
  localparam logic [DESC_W-1:0] KEEP = (DESC_W'(1) << WTS_DESC_PORT_LSB) |
      (DESC_W'(7) << WTS_DESC_TC_LSB) | (DESC_W'(1) << WTS_DESC_LEN_LSB) |
      (DESC_W'(1) << WTS_DESC_CT_LSB);

  wire [DESC_W-1:0] enq_word = enq_desc & KEEP;

  logic rst_n;
  logic [DESC_W-1:0] first;
  logic [DESC_W-1:0] second;

  // Pick two descriptors of one queue during reset. The front end ignores
  // the anyconst attribute, so the picks are held in flops instead.
  always @(posedge clk) begin
    if (!rst_n) begin
      first  <= pick_first & KEEP;
      second <= pick_second & KEEP;
    end
  end

  wire [WTS_PORT_W-1:0] track_port = first[WTS_DESC_PORT_LSB+:WTS_PORT_W];
  wire [WTS_TC_W-1:0] track_tc = first[WTS_DESC_TC_LSB+:WTS_TC_W];
  wire [$clog2(NUM_QUEUES)-1:0] track_queue = $clog2(NUM_QUEUES)'({track_port, track_tc});

  always @* begin
    if (rst_n) begin
      assume (first != second);
      assume (second[WTS_DESC_PORT_LSB+:WTS_PORT_W] == track_port);
      assume (second[WTS_DESC_TC_LSB+:WTS_TC_W] == track_tc);
      assume (int'(track_port) < NUM_PORTS);
    end
  end
  logic deq_valid;
  logic [WTS_STREAM_W-1:0] deq_stream;
  logic deq_drop_out;
  logic [DESC_W-1:0] deq_desc;
  logic [NUM_STREAMS-1:0] deq_grant;
  logic [NUM_QUEUES-1:0] head_valid;
  logic [NUM_QUEUES*WTS_LEN_W-1:0] head_len;
  logic [NUM_QUEUES-1:0] head_ct;
  logic [NUM_QUEUES-1:0] queue_busy;
  logic pf_out_valid;
  logic [DESC_W-1:0] pf_out_desc;
  logic init_done;

  // Start in reset, and reset again at any time
  initial rst_n = 1'b0;

  always @(posedge clk) rst_n <= !want_reset;

  wts_qm #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_CELLS(NUM_CELLS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .bm_enq_valid(enq_valid),
      .bm_enq_desc(enq_word),
      .tas_deq_req(deq_req),
      .tas_deq_tc(deq_tc),
      .tas_deq_drop(deq_drop),
      .bm_rd_ctx_free(ctx_free),
      .csr_port_rst(port_rst),
      .tas_pf_valid(pf_valid),
      .tas_pf_tc(pf_tc),
      .bm_pf_busy(pf_busy),
      .qm_deq_valid(deq_valid),
      .qm_deq_stream(deq_stream),
      .qm_deq_drop(deq_drop_out),
      .qm_deq_desc(deq_desc),
      .qm_deq_grant(deq_grant),
      .qm_head_valid(head_valid),
      .qm_head_len(head_len),
      .qm_head_ct(head_ct),
      .qm_queue_busy(queue_busy),
      .qm_pf_valid(pf_out_valid),
      .qm_pf_desc(pf_out_desc),
      .qm_init_done(init_done)
  );

  // Decode the enqueue and the dequeue
  wire enq_port_ok = int'(enq_word[WTS_DESC_PORT_LSB+:WTS_PORT_W]) < NUM_PORTS;
  wire enq_here = enq_valid && enq_word[WTS_DESC_PORT_LSB+:WTS_PORT_W] == track_port &&
      enq_word[WTS_DESC_TC_LSB+:WTS_TC_W] == track_tc;
  wire deq_here = deq_valid && deq_desc[WTS_DESC_PORT_LSB+:WTS_PORT_W] == track_port &&
      deq_desc[WTS_DESC_TC_LSB+:WTS_TC_W] == track_tc;
  wire enq_first = enq_valid && enq_word == first;
  wire enq_second = enq_valid && enq_word == second;
  wire deq_first = deq_valid && deq_desc == first;
  wire deq_second = deq_valid && deq_desc == second;

  // Count the descriptors held over all queues and in the tracked queue
  logic [OCC_W-1:0] held;
  logic [OCC_W-1:0] occupancy;
  logic [OCC_W-1:0] ahead;
  logic first_in;
  logic first_out;
  logic second_in;
  logic second_out;
  logic [1:0] since_deq;

  wire first_queued = first_in && !first_out;
  wire [OCC_W-1:0] held_after_deq = held - OCC_W'(deq_valid);

  always @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
      occupancy <= '0;
      ahead <= '0;
      first_in <= 1'b0;
      first_out <= 1'b0;
      second_in <= 1'b0;
      second_out <= 1'b0;
      since_deq <= 2'd3;
    end else begin
      held <= held_after_deq + OCC_W'(enq_valid);
      occupancy <= occupancy - OCC_W'(deq_here) + OCC_W'(enq_here);
      if (enq_first) begin
        ahead <= occupancy - OCC_W'(deq_here);
      end else if (first_queued && deq_here && ahead != '0) begin
        ahead <= ahead - 1'b1;
      end
      first_in   <= first_in || enq_first;
      first_out  <= first_out || deq_first;
      second_in  <= second_in || enq_second;
      second_out <= second_out || deq_second;
      since_deq  <= deq_here ? 2'd0 : (since_deq == 2'd3 ? 2'd3 : since_deq + 1'b1);
    end
  end

  // Enqueue only with a free descriptor, each tracked value once, in order
  always @* begin
    if (rst_n) begin
      assume (!enq_valid || (enq_port_ok && held_after_deq != OCC_W'(NUM_CELLS)));
      assume (!(enq_first && first_in));
      assume (!(enq_second && (second_in || !first_in)));
    end
  end

  // Request only a class whose head is valid
  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_request
    wire [$clog2(NUM_QUEUES)-1:0] queue = $clog2(NUM_QUEUES)'({s / 2, deq_tc[s*3+:3]});

    always @* begin
      if (rst_n) begin
        assume (!deq_req[s] || head_valid[queue]);
      end
    end
  end

  // Grants of the tracked queue by the selection
  logic grant_here;
  logic [WTS_STREAM_W-1:0] grant_stream;
  logic grant_here_1;
  logic [WTS_STREAM_W-1:0] grant_stream_1;

  always_comb begin
    grant_here   = 1'b0;
    grant_stream = '0;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (deq_grant[s] && s / 2 == int'(track_port) && deq_tc[s*3+:3] == track_tc) begin
        grant_here   = 1'b1;
        grant_stream = WTS_STREAM_W'(s);
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      grant_here_1   <= 1'b0;
      grant_stream_1 <= '0;
    end else begin
      grant_here_1   <= grant_here;
      grant_stream_1 <= grant_stream;
    end
  end

  wire [WTS_LEN_W-1:0] track_head_len = head_len[track_queue*WTS_LEN_W+:WTS_LEN_W];
  wire track_head_ct = head_ct[track_queue];

  // Check order, loss, duplication and the head cache
  always @(posedge clk) begin
    if (rst_n) begin
      a_first_once : assert (!deq_first || first_queued);
      a_first_in_turn : assert (!deq_first || ahead == '0);
      a_first_not_skipped :
      assert (!(deq_here && first_queued && ahead == '0) || deq_desc == first);
      a_second_once : assert (!deq_second || (second_in && !second_out));
      a_second_after_first : assert (!deq_second || first_out);
      a_grant_hands_out : assert (!grant_here_1 || (deq_here && deq_stream == grant_stream_1));
      a_head_shows_first :
      assert (!(first_queued && ahead == '0 && head_valid[track_queue]) ||
          {track_head_ct, track_head_len} ==
          {first[WTS_DESC_CT_LSB], first[WTS_DESC_LEN_LSB+:WTS_LEN_W]});
      a_head_loaded :
      assert (!(first_queued && ahead == '0 && !deq_here && since_deq != 2'd0) ||
          head_valid[track_queue]);
    end
  end

  // Reach the second descriptor leaving, a full list and a flush
  always @(posedge clk) begin
    if (rst_n) begin
      c_second_out : cover (deq_second);
      c_full : cover (held == OCC_W'(NUM_CELLS));
      c_flush_first : cover (deq_first && deq_grant == '0);
    end
  end

endmodule

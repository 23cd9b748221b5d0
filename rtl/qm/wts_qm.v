// Queue manager

module wts_qm (
    clk,
    rst_n,
    bm_enq_valid,
    bm_enq_desc,
    tas_deq_req,
    tas_deq_tc,
    tas_deq_drop,
    bm_rd_ctx_free,
    csr_port_rst,
    tas_pf_valid,
    tas_pf_tc,
    bm_pf_busy,
    qm_deq_valid,
    qm_deq_stream,
    qm_deq_drop,
    qm_deq_desc,
    qm_deq_grant,
    qm_head_valid,
    qm_head_len,
    qm_head_ct,
    qm_queue_busy,
    qm_pf_valid,
    qm_pf_desc,
    qm_init_done
);

  parameter integer NUM_PORTS = 12;
  parameter integer NUM_CELLS = 8192;

  `include "wts_defs.vh"
  `include "wts_regs.vh"
  `include "wts_qm.vh"

  localparam integer NUM_STREAMS = 2 * NUM_PORTS;
  localparam integer NUM_QUEUES = NUM_PORTS * WTS_NUM_TC;
  localparam integer INDEX_W = $clog2(NUM_CELLS);
  localparam integer FRESH_W = $clog2(NUM_CELLS + 1);
  localparam integer ARB_INDEX_W = (NUM_STREAMS > 1) ? $clog2(NUM_STREAMS) : 1;
  localparam [FRESH_W-1:0] FRESH_LIMIT = NUM_CELLS[FRESH_W-1:0];
  localparam [WTS_PORT_W-1:0] LAST_PORT = NUM_PORTS[WTS_PORT_W-1:0] - 1'b1;
  localparam integer PORT_INDEX_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;
  localparam integer QUEUE_INDEX_W = PORT_INDEX_W + WTS_TC_W;

  // Link entry with the index of the next descriptor and the descriptor
  // itself, so that the head cache holds whole descriptors and a dequeue
  // needs no descriptor read
  localparam integer LINK_NEXT_LSB = 0;
  localparam integer LINK_DESC_LSB = INDEX_W;
  localparam integer LINK_W = INDEX_W + WTS_DESC_W;

  input wire clk;
  input wire rst_n;
  input wire bm_enq_valid;
  input wire [WTS_DESC_W-1:0] bm_enq_desc;
  input wire [2 * NUM_PORTS-1:0] tas_deq_req;
  input wire [2 * NUM_PORTS * WTS_TC_W-1:0] tas_deq_tc;
  input wire [2 * NUM_PORTS-1:0] tas_deq_drop;
  input wire [2 * NUM_PORTS-1:0] bm_rd_ctx_free;
  input wire [NUM_PORTS-1:0] csr_port_rst;
  input wire [NUM_PORTS-1:0] tas_pf_valid;
  input wire [NUM_PORTS * WTS_TC_W-1:0] tas_pf_tc;
  input wire [NUM_PORTS-1:0] bm_pf_busy;
  output wire qm_deq_valid;
  output wire [WTS_STREAM_W-1:0] qm_deq_stream;
  output wire qm_deq_drop;
  output wire [WTS_DESC_W-1:0] qm_deq_desc;
  output wire [2 * NUM_PORTS-1:0] qm_deq_grant;
  output wire [NUM_PORTS * WTS_NUM_TC-1:0] qm_head_valid;
  output wire [NUM_PORTS * WTS_NUM_TC * WTS_LEN_W-1:0] qm_head_len;
  output wire [NUM_PORTS * WTS_NUM_TC-1:0] qm_head_ct;
  output wire [NUM_PORTS * WTS_NUM_TC-1:0] qm_queue_busy;
  output wire qm_pf_valid;
  output wire [WTS_DESC_W-1:0] qm_pf_desc;
  output wire qm_init_done;

  // Queue state and head cache of whole descriptors
  reg [NUM_QUEUES-1:0] qm_nonempty;
  reg [NUM_QUEUES-1:0] qm_head_valid_q;
  reg [WTS_DESC_W-1:0] qm_head_desc[0:NUM_QUEUES-1];
  reg [INDEX_W-1:0] qm_head_index[0:NUM_QUEUES-1];
  reg [INDEX_W-1:0] qm_tail_index[0:NUM_QUEUES-1];

  // Descriptors never handed out since reset
  reg [FRESH_W-1:0] qm_fresh_count;
  reg qm_init_done_q;

  // Dequeue request decode
  wire [NUM_STREAMS-1:0] stream_ready_s0;
  reg [NUM_STREAMS-1:0] deq_req_ok_s0;
  reg [NUM_PORTS-1:0] flush_req_s0;
  reg [WTS_TC_W-1:0] flush_tc_s0[0:NUM_PORTS-1];
  reg [NUM_STREAMS-1:0] arb_req_s0;
  wire [NUM_STREAMS-1:0] arb_grant_s0;
  wire [ARB_INDEX_W-1:0] arb_index_s0;
  reg deq_valid_s0;
  reg [WTS_STREAM_W-1:0] deq_stream_s0;
  reg [WTS_TC_W-1:0] deq_tc_s0;
  reg deq_drop_s0;
  wire [QUEUE_INDEX_W-1:0] deq_queue_s0 = {arb_index_s0[ARB_INDEX_W-1:1], deq_tc_s0};

  // Grants not yet visible in bm_rd_ctx_free
  reg [NUM_STREAMS-1:0] grant_s1;

  // Stage 1 list update and RAM access
  reg deq_valid_s1;
  reg [QUEUE_INDEX_W-1:0] deq_queue_s1;
  reg enq_valid_s1;
  reg [WTS_DESC_W-1:0] enq_desc_s1;

  // Stage 1 output registers, loaded from the head cache with the grant
  reg out_valid_s1;
  reg [WTS_STREAM_W-1:0] out_stream_s1;
  reg out_drop_s1;
  reg [WTS_DESC_W-1:0] out_desc_s1;

  // Stage 2 head load
  reg load_valid_s2;
  reg [QUEUE_INDEX_W-1:0] load_queue_s2;
  reg load_forward_s2;
  reg [WTS_DESC_W-1:0] forward_desc_s2;
  wire [LINK_W-1:0] link_rd_data_s2;

  integer stream;
  integer port;
  integer tc;
  genvar q;

  // A grant reaches bm_rd_ctx_free WTS_QM_DEQ_LATENCY + 1 cycles later, so a
  // stream with a grant in the last WTS_QM_DEQ_LATENCY cycles is held off even
  // though its context still reads free.
  assign stream_ready_s0 = bm_rd_ctx_free & ~grant_s1;

  // Pass a request while its context is free. The head is not looked up
  // here, to keep tas_deq_tc off the grant path. tas only requests a valid
  // head, and that head stays valid until the request is granted, which the
  // bound checker asserts.
  always @(*) begin
    for (stream = 0; stream < NUM_STREAMS; stream = stream + 1) begin
      deq_req_ok_s0[stream] = tas_deq_req[stream] && stream_ready_s0[stream];
    end
  end

  // Flush a port in reset through either of its streams when tas leaves both
  // unused. Both contexts serve the flush, so one busy context never holds
  // it up.
  always @(*) begin
    for (port = 0; port < NUM_PORTS; port = port + 1) begin
      flush_tc_s0[port] = {WTS_TC_W{1'b0}};
      for (tc = 0; tc < WTS_NUM_TC; tc = tc + 1) begin
        if (qm_head_valid_q[port*WTS_NUM_TC+tc]) begin
          flush_tc_s0[port] = tc[WTS_TC_W-1:0];
        end
      end
      flush_req_s0[port] = csr_port_rst[port] && (|qm_head_valid_q[port*WTS_NUM_TC+:WTS_NUM_TC]) &&
          !tas_deq_req[2*port] && !tas_deq_req[2*port+1];
      arb_req_s0[2*port] = deq_req_ok_s0[2*port] || (flush_req_s0[port] && stream_ready_s0[2*port]);
      arb_req_s0[2*port+1] = deq_req_ok_s0[2*port+1] ||
          (flush_req_s0[port] && stream_ready_s0[2*port+1]);
    end
  end

  wts_rr_arb #(
      .N(NUM_STREAMS)
  ) u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(arb_req_s0),
      .advance(1'b1),
      .grant(arb_grant_s0),
      .grant_index(arb_index_s0)
  );

  assign qm_deq_grant = arb_grant_s0 & deq_req_ok_s0;

  // Pre-select the head each stream would take, by the class it requests or
  // the class it flushes, so the grant only picks one of NUM_STREAMS heads
  reg [WTS_TC_W-1:0] stream_tc_s0[0:NUM_STREAMS-1];
  reg [NUM_STREAMS-1:0] stream_drop_s0;
  reg [WTS_DESC_W-1:0] stream_head_s0[0:NUM_STREAMS-1];
  reg [QUEUE_INDEX_W-1:0] stream_queue_s0;

  always @(*) begin
    stream_queue_s0 = {QUEUE_INDEX_W{1'b0}};
    for (stream = 0; stream < NUM_STREAMS; stream = stream + 1) begin
      if (deq_req_ok_s0[stream]) begin
        stream_tc_s0[stream]   = tas_deq_tc[stream*WTS_TC_W+:WTS_TC_W];
        stream_drop_s0[stream] = tas_deq_drop[stream] || csr_port_rst[stream/2];
      end else begin
        stream_tc_s0[stream]   = flush_tc_s0[stream/2];
        stream_drop_s0[stream] = 1'b1;
      end
      stream_queue_s0 = {stream[ARB_INDEX_W-1:1], stream_tc_s0[stream]};
      stream_head_s0[stream] = qm_head_desc[stream_queue_s0];
    end
  end

  // Select the granted stream with a one-hot AND-OR
  reg [WTS_DESC_W-1:0] deq_desc_s0;

  always @(*) begin
    deq_valid_s0 = |arb_grant_s0;
    deq_stream_s0 = {WTS_STREAM_W{1'b0}};
    deq_stream_s0[ARB_INDEX_W-1:0] = arb_index_s0;
    deq_tc_s0 = {WTS_TC_W{1'b0}};
    deq_drop_s0 = 1'b0;
    deq_desc_s0 = {WTS_DESC_W{1'b0}};
    for (stream = 0; stream < NUM_STREAMS; stream = stream + 1) begin
      deq_tc_s0   = deq_tc_s0 | (stream_tc_s0[stream] & {WTS_TC_W{arb_grant_s0[stream]}});
      deq_drop_s0 = deq_drop_s0 | (stream_drop_s0[stream] && arb_grant_s0[stream]);
      deq_desc_s0 = deq_desc_s0 | (stream_head_s0[stream] & {WTS_DESC_W{arb_grant_s0[stream]}});
    end
  end

  // Prefetch reads of a head descriptor from the head cache, one port per
  // cycle. A read goes only into a cycle without a grant, so its result
  // never meets a dequeue on the way out.
  reg [NUM_PORTS-1:0] pf_sent_q;
  reg [NUM_PORTS-1:0] pf_req_s0;
  wire [NUM_PORTS-1:0] pf_grant_s0;
  wire [PORT_INDEX_W-1:0] pf_index_s0;
  wire pf_take_s0 = (|pf_req_s0) && !deq_valid_s0;
  reg pf_valid_s1;
  reg [WTS_DESC_W-1:0] pf_desc_s1;
  wire [QUEUE_INDEX_W-1:0] pf_queue_s0 = {pf_index_s0, tas_pf_tc[pf_index_s0*WTS_TC_W+:WTS_TC_W]};

  // Ask for a read while the chosen head is valid
  reg [WTS_NUM_TC-1:0] pf_port_heads;

  always @(*) begin
    pf_port_heads = {WTS_NUM_TC{1'b0}};
    for (port = 0; port < NUM_PORTS; port = port + 1) begin
      pf_port_heads = qm_head_valid_q[port*WTS_NUM_TC+:WTS_NUM_TC];
      pf_req_s0[port] = tas_pf_valid[port] && !pf_sent_q[port] && !bm_pf_busy[port] &&
          pf_port_heads[tas_pf_tc[port*WTS_TC_W+:WTS_TC_W]];
    end
  end

  wts_rr_arb #(
      .N(NUM_PORTS)
  ) u_pf_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(pf_req_s0),
      .advance(pf_take_s0),
      .grant(pf_grant_s0),
      .grant_index(pf_index_s0)
  );

  // Send each choice once, and again once the choice drops and returns
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pf_sent_q <= {NUM_PORTS{1'b0}};
    end else begin
      pf_sent_q <= (pf_sent_q | (pf_grant_s0 & {NUM_PORTS{pf_take_s0}})) & tas_pf_valid;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pf_valid_s1 <= 1'b0;
    end else begin
      pf_valid_s1 <= pf_take_s0;
    end
  end

  always @(posedge clk) begin
    if (pf_take_s0) begin
      pf_desc_s1 <= qm_head_desc[pf_queue_s0];
    end
  end

  // Register the grant and the enqueue
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deq_valid_s1 <= 1'b0;
      enq_valid_s1 <= 1'b0;
      grant_s1 <= {NUM_STREAMS{1'b0}};
      out_valid_s1 <= 1'b0;
    end else begin
      deq_valid_s1 <= deq_valid_s0;
      enq_valid_s1 <= bm_enq_valid;
      grant_s1 <= arb_grant_s0;
      out_valid_s1 <= deq_valid_s0;
    end
  end

  // The granted head leaves from the head cache at once
  always @(posedge clk) begin
    deq_queue_s1  <= deq_queue_s0;
    enq_desc_s1   <= bm_enq_desc;
    out_stream_s1 <= deq_stream_s0;
    out_drop_s1   <= deq_drop_s0;
    if (deq_valid_s0) begin
      out_desc_s1 <= deq_desc_s0;
    end
  end

  // Stage 1 decode
  wire [WTS_PORT_W-1:0] enq_port_s1 = enq_desc_s1[WTS_DESC_PORT_LSB+:WTS_PORT_W];
  wire [QUEUE_INDEX_W-1:0] enq_queue_s1 = {
    enq_port_s1[PORT_INDEX_W-1:0], enq_desc_s1[WTS_DESC_TC_LSB+:WTS_TC_W]
  };
  wire [INDEX_W-1:0] deq_head_s1 = qm_head_index[deq_queue_s1];
  wire deq_last_s1 = (deq_head_s1 == qm_tail_index[deq_queue_s1]);
  wire [INDEX_W-1:0] enq_tail_s1 = qm_tail_index[enq_queue_s1];
  wire enq_nonempty_s1 = qm_nonempty[enq_queue_s1];

  // Take a recycled descriptor first, then a fresh one
  wire free_fifo_empty;
  wire [INDEX_W-1:0] free_fifo_data;
  // Full and count are read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire free_fifo_full;
  wire [FRESH_W-1:0] free_fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire fresh_left_s1 = (qm_fresh_count != FRESH_LIMIT);
  wire enq_accept_s1 = enq_valid_s1 && (enq_port_s1 <= LAST_PORT) &&
      (!free_fifo_empty || fresh_left_s1);
  wire [INDEX_W-1:0] enq_index_s1 = free_fifo_empty ? qm_fresh_count[INDEX_W-1:0] : free_fifo_data;

  // Show a descriptor that enters an empty queue in the head cache one cycle
  // ahead of the list update. A queue that the list update of this cycle
  // empties or fills takes the normal path instead.
  wire [WTS_PORT_W-1:0] enq_port_s0 = bm_enq_desc[WTS_DESC_PORT_LSB+:WTS_PORT_W];
  wire [QUEUE_INDEX_W-1:0] enq_queue_s0 = {
    enq_port_s0[PORT_INDEX_W-1:0], bm_enq_desc[WTS_DESC_TC_LSB+:WTS_TC_W]
  };
  wire enq_early_s0 = bm_enq_valid && (enq_port_s0 <= LAST_PORT) && !qm_nonempty[enq_queue_s0] &&
      !(enq_accept_s1 && (enq_queue_s1 == enq_queue_s0));

  // Resolve an enqueue and a dequeue of one queue in the same cycle
  wire enq_same_s1 = deq_valid_s1 && enq_accept_s1 && (enq_queue_s1 == deq_queue_s1);
  wire enq_forward_s1 = enq_same_s1 && deq_last_s1;
  wire deq_empties_s1 = deq_valid_s1 && deq_last_s1 && !enq_same_s1;
  wire enq_to_empty_s1 = enq_accept_s1 && !enq_nonempty_s1;
  wire enq_append_s1 = enq_accept_s1 && enq_nonempty_s1 && !enq_forward_s1;

  wts_fifo_ram #(
      .WIDTH(INDEX_W),
      .DEPTH(NUM_CELLS)
  ) u_free_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(deq_valid_s1),
      .push_data(deq_head_s1),
      .full(free_fifo_full),
      .pop(enq_accept_s1 && !free_fifo_empty),
      .pop_data(free_fifo_data),
      .empty(free_fifo_empty),
      .count(free_fifo_count)
  );

  wts_ram_1r1w #(
      .WIDTH(LINK_W),
      .DEPTH(NUM_CELLS)
  ) u_link_ram (
      .clk(clk),
      .rd_en(deq_valid_s1),
      .rd_addr(deq_head_s1),
      .rd_data(link_rd_data_s2),
      .wr_en(enq_append_s1),
      .wr_addr(enq_tail_s1),
      .wr_data({enq_desc_s1, enq_index_s1})
  );

  // Count out fresh descriptors
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qm_fresh_count <= {FRESH_W{1'b0}};
      qm_init_done_q <= 1'b0;
    end else begin
      if (enq_accept_s1 && free_fifo_empty) begin
        qm_fresh_count <= qm_fresh_count + 1'b1;
      end
      qm_init_done_q <= 1'b1;
    end
  end

  // Carry the dequeue to the head load
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_valid_s2 <= 1'b0;
    end else begin
      load_valid_s2 <= deq_valid_s1 && !deq_empties_s1;
    end
  end

  always @(posedge clk) begin
    load_queue_s2   <= deq_queue_s1;
    load_forward_s2 <= enq_forward_s1;
    forward_desc_s2 <= enq_desc_s1;
  end

  // Next head from the link entry or from the forwarded enqueue
  wire [INDEX_W-1:0] load_next_s2 = link_rd_data_s2[LINK_NEXT_LSB+:INDEX_W];
  wire [WTS_DESC_W-1:0] load_desc_s2 =
      load_forward_s2 ? forward_desc_s2 : link_rd_data_s2[LINK_DESC_LSB+:WTS_DESC_W];

  // Per-queue state
  generate
    for (q = 0; q < NUM_QUEUES; q = q + 1) begin : g_queue
      localparam [QUEUE_INDEX_W-1:0] QUEUE = q;
      localparam integer QUEUE_PORT = q / WTS_NUM_TC;
      localparam [WTS_TC_W-1:0] QUEUE_TC = QUEUE[WTS_TC_W-1:0];
      wire grant_here_s0 =
          (arb_grant_s0[2*QUEUE_PORT] && (stream_tc_s0[2*QUEUE_PORT] == QUEUE_TC)) ||
          (arb_grant_s0[2*QUEUE_PORT+1] && (stream_tc_s0[2*QUEUE_PORT+1] == QUEUE_TC));
      wire enq_here_s1 = enq_accept_s1 && (enq_queue_s1 == QUEUE);
      wire empties_here_s1 = deq_empties_s1 && (deq_queue_s1 == QUEUE);
      wire load_here_s2 = load_valid_s2 && (load_queue_s2 == QUEUE);
      wire early_here_s0 = enq_early_s0 && (enq_queue_s0 == QUEUE);

      // The queue holds a copy or takes one now
      assign qm_queue_busy[q] = qm_nonempty[q] || qm_head_valid_q[q] || enq_here_s1 ||
          (bm_enq_valid && (enq_port_s0 <= LAST_PORT) && (enq_queue_s0 == QUEUE));

      // List occupancy and head cache
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          qm_nonempty[q] <= 1'b0;
          qm_head_valid_q[q] <= 1'b0;
          qm_head_desc[q] <= {WTS_DESC_W{1'b0}};
        end else begin
          if (enq_here_s1) begin
            qm_nonempty[q] <= 1'b1;
          end else if (empties_here_s1) begin
            qm_nonempty[q] <= 1'b0;
          end

          if (grant_here_s0) begin
            qm_head_valid_q[q] <= 1'b0;
          end else if (early_here_s0 || (enq_here_s1 && enq_to_empty_s1) || load_here_s2) begin
            qm_head_valid_q[q] <= 1'b1;
          end

          if (early_here_s0) begin
            qm_head_desc[q] <= bm_enq_desc;
          end else if (enq_here_s1 && enq_to_empty_s1) begin
            qm_head_desc[q] <= enq_desc_s1;
          end else if (load_here_s2) begin
            qm_head_desc[q] <= load_desc_s2;
          end
        end
      end

      // Head and tail pointers
      always @(posedge clk) begin
        if (enq_here_s1) begin
          qm_tail_index[q] <= enq_index_s1;
        end
        if (enq_here_s1 && (enq_to_empty_s1 || enq_forward_s1)) begin
          qm_head_index[q] <= enq_index_s1;
        end else if (load_here_s2 && !load_forward_s2) begin
          qm_head_index[q] <= load_next_s2;
        end
      end
    end
  endgenerate

  assign qm_deq_valid = out_valid_s1;
  assign qm_deq_stream = out_stream_s1;
  assign qm_deq_drop = out_drop_s1;
  assign qm_deq_desc = out_desc_s1;
  assign qm_pf_valid = pf_valid_s1;
  assign qm_pf_desc = pf_desc_s1;
  assign qm_head_valid = qm_head_valid_q;

  genvar hq;
  generate
    for (hq = 0; hq < NUM_QUEUES; hq = hq + 1) begin : g_head_fields
      assign qm_head_len[hq*WTS_LEN_W+:WTS_LEN_W] = qm_head_desc[hq][WTS_DESC_LEN_LSB+:WTS_LEN_W];
      assign qm_head_ct[hq] = qm_head_desc[hq][WTS_DESC_CT_LSB];
    end
  endgenerate
  assign qm_init_done = qm_init_done_q;

endmodule

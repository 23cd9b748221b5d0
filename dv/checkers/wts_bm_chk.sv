// Buffer manager checker

module wts_bm_chk #(
    parameter int NUM_PORTS = 12,
    parameter int NUM_CELLS = 8192,
    localparam int NUM_STREAMS = 2 * NUM_PORTS,
    localparam int CELL_W = (NUM_CELLS > 1) ? $clog2(NUM_CELLS) : 1,
    localparam int SLOTS = 4 * NUM_CELLS,
    localparam int ENTRIES = NUM_STREAMS * 4
) (
    input logic clk,
    input logic rst_n,
    input logic bm_init_done,
    input logic [13:0] bm_free_count,
    input logic [13:0] bm_used_count,
    input logic [13:0] bm_inflight_count,
    input logic frer_dec_valid,
    input logic frer_end_valid,
    input logic qm_deq_valid,
    input logic [4:0] qm_deq_stream,
    input logic [NUM_PORTS-1:0] held_port_reset,
    input logic [NUM_STREAMS-1:0] hs_live,
    input logic [NUM_STREAMS-1:0] bm_pf_hold,
    input logic [NUM_PORTS-1:0] port_rst_req,
    input logic [NUM_PORTS-1:0] port_rst,
    input logic [NUM_STREAMS-1:0] hs_parked,
    input logic [NUM_STREAMS-1:0] hs_restart,
    input logic [NUM_STREAMS-1:0] ctx_active,
    input logic [NUM_STREAMS-1:0] ctx_dropping,
    input logic [NUM_STREAMS-1:0] ctx_rend,
    input logic [NUM_STREAMS-1:0] ctx_ct,
    input logic [NUM_STREAMS-1:0] hs_pf,
    input logic [NUM_PORTS-1:0] tas_pf_valid,
    input logic [3*NUM_PORTS-1:0] tas_pf_tc,
    input logic [NUM_PORTS-1:0] tas_pf_release,
    input logic [NUM_PORTS-1:0] bm_pf_busy,
    input logic qm_pf_valid,
    input logic [3:0] qm_pf_port,
    input logic [2:0] qm_pf_tc,
    input logic qm_pf_ct,
    input logic qm_deq_drop,
    input logic qm_deq_ct,
    input logic [3:0] qm_deq_port,
    input logic [CELL_W-1:0] qm_deq_head,
    input logic pf_ct_load,
    input logic probe_hit,
    input logic open_waiting,
    input logic [NUM_STREAMS-1:0] queue_drop_pending,
    input logic [NUM_STREAMS-1:0] tx_stream_busy,
    input logic pf_park_load,
    input logic deq_merge,
    input logic [NUM_STREAMS-1:0] bm_rd_ctx_free,
    input logic bm_rd_valid,
    input logic [4:0] bm_rd_stream,
    input logic [NUM_STREAMS-1:0] bm_rd_mask,
    input logic rd_fire,
    input logic rd_silent,
    input logic [NUM_STREAMS-1:0] rd_take,
    input logic [NUM_STREAMS-1:0] ctx_first,
    input logic [CELL_W-1:0] ctx_cell[NUM_STREAMS],
    input logic [1:0] ctx_slot[NUM_STREAMS],
    input logic [NUM_STREAMS-1:0] ctx_link_defer,
    input logic [NUM_STREAMS-1:0] ctx_cut,
    input logic rd_mark,
    input logic [5:0] bm_rd_bytes,
    input logic [255:0] bm_rd_data,
    input logic load_valid,
    input logic [4:0] load_stream,
    input logic [CELL_W-1:0] load_head,
    input logic [NUM_STREAMS-1:0] open_mask,
    input logic [CELL_W-1:0] open_head,
    input logic link_wr_en,
    input logic [CELL_W-1:0] link_wr_addr,
    input logic [CELL_W-1:0] link_wr_data,
    input logic walker_busy,
    input logic [NUM_STREAMS-1:0] tx_credit,
    input logic alloc_take,
    input logic [CELL_W-1:0] alloc_cell,
    input logic free_valid,
    input logic [CELL_W-1:0] free_cell,
    input logic free_direct,
    input logic count_request,
    input logic count_request_direct,
    input logic [CELL_W-1:0] count_request_cell,
    input logic [3:0] free_copies,
    input logic [3:0] count_request_count,
    input logic frame_overflow,
    input logic drop_overflow,
    input logic data_wr_en,
    input logic [CELL_W+1:0] data_wr_addr,
    input logic data_rd_en,
    input logic [CELL_W+1:0] data_rd_addr,
    input logic bm_enq_valid,
    input logic bm_enq_ct,
    input logic [10:0] bm_enq_len,
    input logic bm_rd_err,
    input logic bm_rd_last,
    input logic ct_early_start,
    input logic [ENTRIES-1:0] frame_live,
    input logic [CELL_W-1:0] frame_head[ENTRIES],
    input logic [4:0] frame_cells[ENTRIES]
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Cell conservation
  a_conservation :
  assert property (bm_free_count + bm_used_count + bm_inflight_count == 14'(NUM_CELLS))
  else
    $error(
        "wts_bm: free %0d + used %0d + in flight %0d is not %0d",
        bm_free_count,
        bm_used_count,
        bm_inflight_count,
        NUM_CELLS
    );

  a_free_bound :
  assert property (bm_free_count <= 14'(NUM_CELLS))
  else $error("wts_bm: free count %0d above %0d", bm_free_count, NUM_CELLS);

  // Header slot phases
  a_dec_end_apart :
  assert property (!(frer_dec_valid && frer_end_valid))
  else $error("wts_bm: decision and end record in one cycle");

  a_dec_spacing :
  assert property (frer_dec_valid |=> !frer_dec_valid)
  else $error("wts_bm: decisions in consecutive cycles");

  // Dequeue only into a free read context
  a_deq_ctx_free :
  assert property (qm_deq_valid |-> bm_rd_ctx_free[qm_deq_stream])
  else $error("wts_bm: dequeue for busy stream %0d", qm_deq_stream);

  a_ctx_busy_after_deq :
  assert property (qm_deq_valid |=> !bm_rd_ctx_free[$past(qm_deq_stream)])
  else $error("wts_bm: stream %0d free right after its dequeue", $past(qm_deq_stream));

  // A copy held with the hold up ends at a reset request of its port,
  // because the egress queue that holds its beats is emptied from the rise,
  // and no copy is held while the request stands
  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_held
    a_held_reset_abort :
    assert property (held_port_reset[s/2] && bm_pf_hold[s] |=> !hs_live[s])
    else $error("wts_bm: stream %0d keeps a held copy after a reset request of its port", s);

    a_held_reset_no_load :
    assert property (held_port_reset[s/2] && !hs_live[s] |=> !hs_live[s])
    else $error("wts_bm: stream %0d holds a new copy during a reset request of its port", s);
  end

  // A copy aborted by a reset request alone, or a prefetch or an opening
  // taken during one, is parked on an idle context. It is held again from
  // its head in the cycle after the first one in which its port has neither
  // request nor reset, its hold is down, its stream is idle in wts_tx and
  // nothing ends it: no dequeue on the port and, for a prefetch, a standing
  // choice without a release.
  logic [NUM_STREAMS-1:0] open_in_request;

  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_parked
    assign open_in_request[s] = open_mask[s] && port_rst_req[s/2];

    a_parked_after_request :
    assert property ($rose(hs_parked[s]) |-> $past(port_rst_req[s/2]))
    else $error("wts_bm: stream %0d parks a copy without a reset request", s);

    a_parked_idle_context :
    assert property (hs_parked[s] |-> !ctx_active[s] && !ctx_dropping[s] && !ctx_rend[s] &&
                     !rd_take[s])
    else $error("wts_bm: parked copy of stream %0d shares its context", s);

    a_parked_at_open :
    assert property (open_in_request[s] |=> hs_parked[s] && !bm_pf_hold[s])
    else $error("wts_bm: stream %0d opens a copy during a reset request without parking it", s);

    a_parked_ends_at_reset :
    assert property (hs_parked[s] && port_rst[s/2] |=> !hs_parked[s])
    else $error("wts_bm: stream %0d keeps a parked copy in port reset", s);

    a_held_again :
    assert property (hs_parked[s] && !bm_pf_hold[s] && !held_port_reset[s/2] &&
                     !tx_stream_busy[s] && !(qm_deq_valid && (qm_deq_stream[4:1] == 4'(s / 2))) &&
                     (!hs_pf[s] || (tas_pf_valid[s/2] && !tas_pf_release[s/2]))
                     |=> bm_pf_hold[s] && hs_live[s] && !hs_parked[s])
    else $error("wts_bm: parked copy of stream %0d not held again after the reset request", s);
  end

  c_held_again :
  cover property (|(hs_restart & ~ctx_ct));
  c_held_again_ct :
  cover property (|(hs_restart & ctx_ct));
  c_parked_prefetch :
  cover property (pf_park_load);
  c_parked_open :
  cover property (|open_in_request);

  a_held_reset_merge :
  assert property (deq_merge |-> !(held_port_reset[qm_deq_stream/2] && bm_pf_hold[qm_deq_stream]))
  else $error("wts_bm: stream %0d took over a held copy during a port reset", qm_deq_stream);

  // Internal queues never overflow
  a_frame_fifo :
  assert property (!frame_overflow)
  else $error("wts_bm: frame FIFO of a stream overflowed");

  a_drop_events :
  assert property (!drop_overflow)
  else $error("wts_bm: two drop events met in one field");

  // Credits per egress stream
  int credits[NUM_STREAMS];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (credits[s]) credits[s] <= 8;
    end else begin
      foreach (credits[s]) begin
        credits[s] <= credits[s] + int'(tx_credit[s]) - int'(bm_rd_valid && bm_rd_mask[s]);
      end
    end
  end

  bit credit_ok;
  int credit_stream;

  always_comb begin
    credit_ok = 1'b1;
    credit_stream = 0;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (bm_rd_valid && bm_rd_mask[s] && credits[s] <= 0) begin
        credit_ok = 1'b0;
        credit_stream = s;
      end
    end
  end

  a_credit :
  assert property (credit_ok)
  else $error("wts_bm: read beat on stream %0d without credit", credit_stream);

  a_mask_names_stream :
  assert property (bm_rd_valid |-> bm_rd_mask[bm_rd_stream])
  else $error("wts_bm: beat for stream %0d outside its stream mask", bm_rd_stream);

  // Shared reads: every context that takes a beat waits for exactly the beat
  // read, so each copy gets each beat once and in order. A context's next
  // beat follows its last one in the cell, or opens the linked cell.
  logic [CELL_W-1:0] link_shadow[NUM_CELLS];
  logic [CELL_W-1:0] last_cell[NUM_STREAMS];
  logic [CELL_W-1:0] next_cell[NUM_STREAMS];
  logic [1:0] last_slot[NUM_STREAMS];
  bit take_ok;
  bit order_ok;
  int take_stream;

  // A context that read the last slot of a cell before its link was written
  // takes the link as the writer stores it
  always_ff @(posedge clk) begin
    if (link_wr_en) link_shadow[link_wr_addr] <= link_wr_data;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (rd_take[s]) begin
        last_cell[s] <= data_rd_addr[CELL_W+1:2];
        last_slot[s] <= data_rd_addr[1:0];
        next_cell[s] <= (link_wr_en && link_wr_addr == data_rd_addr[CELL_W+1:2]) ?
            link_wr_data : link_shadow[data_rd_addr[CELL_W+1:2]];
      end
      if (link_wr_en && ctx_link_defer[s] && link_wr_addr == last_cell[s]) begin
        next_cell[s] <= link_wr_data;
      end
    end
  end

  always_comb begin
    take_ok = 1'b1;
    order_ok = 1'b1;
    take_stream = 0;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (rd_take[s]) begin
        if ({ctx_cell[s], ctx_slot[s]} != data_rd_addr || (rd_silent && rd_take != (1 << s))) begin
          take_ok = 1'b0;
          take_stream = s;
        end
        if (!ctx_first[s] && !ctx_link_defer[s] && ((last_slot[s] == 2'd3) ?
            (ctx_slot[s] != 2'd0 || ctx_cell[s] != next_cell[s]) :
            (ctx_slot[s] != last_slot[s] + 2'd1 || ctx_cell[s] != last_cell[s]))) begin
          order_ok = 1'b0;
          take_stream = s;
        end
        if (ctx_first[s] && ctx_slot[s] != 2'd0) begin
          order_ok = 1'b0;
          take_stream = s;
        end
      end
    end
  end

  a_take_same_beat :
  assert property (take_ok)
  else $error("wts_bm: stream %0d takes a beat it does not wait for", take_stream);

  a_take_in_order :
  assert property (order_ok)
  else
    $error(
        "wts_bm: stream %0d takes beat %0d.%0d out of order after %0d.%0d",
        take_stream,
        ctx_cell[take_stream],
        ctx_slot[take_stream],
        last_cell[take_stream],
        last_slot[take_stream]
    );

  // The first beat a context takes is at the head cell it was loaded with
  logic [CELL_W-1:0] head_loaded[NUM_STREAMS];
  bit first_ok;
  int first_stream;

  always_ff @(posedge clk) begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (open_mask[s]) head_loaded[s] <= open_head;
    end
    if (load_valid) head_loaded[load_stream] <= load_head;
  end

  always_comb begin
    first_ok = 1'b1;
    first_stream = 0;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (rd_take[s] && ctx_first[s] && ctx_cell[s] != head_loaded[s]) begin
        first_ok = 1'b0;
        first_stream = s;
      end
    end
  end

  a_first_take_at_head :
  assert property (first_ok)
  else $error("wts_bm: stream %0d takes its first beat in cell %0d, loaded with head %0d",
              first_stream, ctx_cell[first_stream], head_loaded[first_stream]);

  // A deferred context reads only the marker of a frame cut at its next
  // cell, alone, and the marker is a last beat of one zero byte with the
  // error marker
  a_mark_cut :
  assert property (rd_fire && rd_mark |-> (ctx_cut & rd_take) == rd_take && $countones(rd_take) == 1)
  else $error("wts_bm: marker read for a frame that was not cut, or shared");

  a_defer_mark :
  assert property (rd_fire && (rd_take & ctx_link_defer) != '0 |-> rd_mark)
  else $error("wts_bm: deferred context takes a beat other than the marker");

  a_mark_beat :
  assert property (rd_fire && rd_mark && !rd_silent |=> bm_rd_valid && bm_rd_last && bm_rd_err &&
                   bm_rd_bytes == 6'd1 && bm_rd_data == '0)
  else $error("wts_bm: marker beat is not one zero byte with the error marker");

  c_ct_mark :
  cover property (rd_fire && rd_mark && !rd_silent);

  a_take_on_read :
  assert property (rd_take != '0 |-> rd_fire)
  else $error("wts_bm: beat taken without a read");

  c_shared_read :
  cover property (rd_fire && $countones(rd_take) > 1);

  // Busy share of the release walker, for tests that measure it
  longint walker_busy_cycles;
  longint walker_cycles;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walker_busy_cycles <= 0;
      walker_cycles <= 0;
    end else if (bm_init_done) begin
      walker_cycles <= walker_cycles + 1;
      if (walker_busy) walker_busy_cycles <= walker_busy_cycles + 1;
    end
  end

  // Shadow cell states: allocated, and decrements since allocation
  bit held[NUM_CELLS];
  int decrements[NUM_CELLS];
  bit alloc_ok;
  bit free_ok;
  bit count_ok;
  bit decrement_ok;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (held[c]) held[c] <= 1'b0;
      foreach (decrements[c]) decrements[c] <= 0;
    end else begin
      if (count_request && !count_request_direct) begin
        decrements[count_request_cell] <= decrements[count_request_cell] +
            int'(count_request_count);
      end
      if (free_valid) begin
        held[free_cell] <= 1'b0;
        decrements[free_cell] <= 0;
      end
      if (alloc_take) begin
        held[alloc_cell] <= 1'b1;
      end
    end
  end

  always_comb begin
    alloc_ok = !alloc_take || !held[alloc_cell];
    free_ok = !free_valid || held[free_cell];
    count_ok = !free_valid || free_direct || (decrements[free_cell] == int'(free_copies));
    decrement_ok = !count_request || count_request_direct || held[count_request_cell];
  end

  a_no_double_alloc :
  assert property (alloc_ok)
  else $error("wts_bm: cell %0d allocated while held", alloc_cell);

  a_no_double_free :
  assert property (free_ok)
  else $error("wts_bm: cell %0d freed while free", free_cell);

  a_free_at_zero :
  assert property (count_ok)
  else
    $error(
        "wts_bm: cell %0d freed after %0d of %0d copies",
        free_cell,
        decrements[free_cell],
        free_copies
    );

  a_decrement_held :
  assert property (decrement_ok)
  else $error("wts_bm: count of free cell %0d decremented", count_request_cell);

  // Every beat read was written since its cell was allocated, in an earlier
  // cycle. The RAM returns old data for a read and write of one address.
  bit written [SLOTS];
  bit read_ok;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (written[i]) written[i] <= 1'b0;
    end else begin
      if (free_valid) begin
        for (int i = 0; i < 4; i++) written[{free_cell, 2'(i)}] <= 1'b0;
      end
      if (alloc_take) begin
        for (int i = 0; i < 4; i++) written[{alloc_cell, 2'(i)}] <= 1'b0;
      end
      if (data_wr_en) written[data_wr_addr] <= 1'b1;
    end
  end

  always_comb read_ok = !data_rd_en || written[data_rd_addr];

  a_read_after_write :
  assert property (read_ok)
  else $error("wts_bm: beat %0d read before it was written", data_rd_addr);

  // The head cell of a frame holds its records until the frame retires
  bit head_ok;

  always_comb begin
    head_ok = 1'b1;
    for (int e = 0; e < ENTRIES; e++) begin
      if (free_valid && frame_live[e] && frame_cells[e] != 0 && frame_head[e] == free_cell)
        head_ok = 1'b0;
    end
  end

  a_head_held :
  assert property (head_ok)
  else $error("wts_bm: head cell %0d of a frame not yet retired freed", free_cell);

  // Cut-through descriptors carry no length, stored ones always do
  a_ct_len :
  assert property (bm_enq_valid |-> (bm_enq_ct == (bm_enq_len == 11'd0)))
  else $error("wts_bm: enqueue with ct %0d and length %0d", bm_enq_ct, bm_enq_len);

  // The error marker sits on a last beat
  a_err_last :
  assert property (bm_rd_valid && bm_rd_err |-> bm_rd_last)
  else $error("wts_bm: error marker on a beat that is not the last");

  // Cut-through and error events
  c_ct_start_before_end :
  cover property (ct_early_start);
  c_ct_enqueue :
  cover property (bm_enq_valid && bm_enq_ct);
  c_error_marker :
  cover property (bm_rd_valid && bm_rd_err);

  // A prefetch descriptor is taken, cut-through or stored, whenever its
  // port's choice names its class, the port is not in reset, its prefetch
  // is idle and its express stream reads, releases and sends nothing
  logic pf_express_idle;

  always_comb begin
    pf_express_idle = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (int'(qm_pf_port) == p) begin
        pf_express_idle = tas_pf_valid[p] && tas_pf_tc[3*p+:3] == qm_pf_tc && !port_rst[p] &&
            !bm_pf_busy[p] && !ctx_active[2*p] && !ctx_dropping[2*p] && !ctx_rend[2*p] &&
            !tx_stream_busy[2*p];
      end
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_prefetch
    a_pf_taken :
    assert property (qm_pf_valid && int'(qm_pf_port) == p && pf_express_idle
                     |=> hs_pf[2*p] && (bm_pf_hold[2*p] || hs_parked[2*p]))
    else $error("wts_bm: prefetch descriptor of port %0d not taken on an idle express stream", p);
  end

  // An opening never takes the writer lookup that a cut-through dequeue or
  // prefetch needs in its cycle
  a_lookup_once :
  assert property (open_mask != '0 |-> !(qm_deq_valid && qm_deq_ct) && !(qm_pf_valid && qm_pf_ct))
  else $error("wts_bm: an opening shares the writer lookup with a cut-through load");

  c_pf_ct :
  cover property (pf_ct_load && probe_hit);
  c_pf_ct_retired :
  cover property (pf_ct_load && !probe_hit);
  c_open_waits_prefetch :
  cover property (open_waiting && qm_pf_valid && qm_pf_ct);

  // A prefetch released by the selection belongs to wts_tx, which counts it
  // once it has its first beat. Only its dequeue ends it, and a drop dequeue
  // of it in a port reset adds a copy drop only when no beat was read.
  logic [NUM_STREAMS-1:0] released;
  logic [NUM_STREAMS-1:0] read_since_load;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      released <= '0;
      read_since_load <= '0;
    end else begin
      for (int s = 0; s < NUM_STREAMS; s += 2) begin
        if (qm_deq_valid && int'(qm_deq_port) == s / 2) begin
          released[s] <= 1'b0;
        end else if (tas_pf_release[s/2] && hs_live[s] && hs_pf[s] && bm_pf_hold[s] &&
                     !held_port_reset[s/2]) begin
          released[s] <= 1'b1;
        end
      end
      for (int s = 0; s < NUM_STREAMS; s++) begin
        if ((load_valid && int'(load_stream) == s) || open_mask[s] || hs_restart[s]) begin
          read_since_load[s] <= 1'b0;
        end else if (rd_take[s]) begin
          read_since_load[s] <= 1'b1;
        end
      end
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_released
    logic drop_of_released;
    logic dropped_q;
    logic read_q;
    logic [4:0] stream_q;

    assign drop_of_released = released[2*p] && qm_deq_valid && qm_deq_drop &&
        int'(qm_deq_port) == p && qm_deq_head == head_loaded[2*p];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) dropped_q <= 1'b0;
      else dropped_q <= drop_of_released;
    end

    always_ff @(posedge clk) begin
      read_q   <= read_since_load[2*p] || rd_take[2*p];
      stream_q <= qm_deq_stream;
    end

    a_released_kept :
    assert property (released[2*p] |-> hs_live[2*p] && !bm_pf_hold[2*p])
    else $error("wts_bm: released prefetch of port %0d ended before its dequeue", p);

    a_released_counted_once :
    assert property (dropped_q && read_q |-> !queue_drop_pending[stream_q])
    else $error("wts_bm: released prefetch of port %0d counted in wts_tx and as a drop", p);

    a_released_unread_dropped :
    assert property (dropped_q && !read_q |-> queue_drop_pending[stream_q])
    else $error("wts_bm: drop dequeue of the unread released prefetch of port %0d not counted", p);
  end

  c_released_drop :
  cover property (released != '0 && qm_deq_valid && qm_deq_drop);

endmodule

bind wts_bm wts_bm_chk #(
    .NUM_PORTS(NUM_PORTS),
    .NUM_CELLS(NUM_CELLS)
) u_wts_bm_chk (
    .clk(clk),
    .rst_n(rst_n),
    .bm_init_done(bm_init_done),
    .bm_free_count(bm_free_count),
    .bm_used_count(bm_used_count),
    .bm_inflight_count(bm_inflight_count),
    .frer_dec_valid(frer_dec_valid),
    .frer_end_valid(frer_end_valid),
    .qm_deq_valid(qm_deq_valid),
    .qm_deq_stream(qm_deq_stream),
    .held_port_reset(csr_port_rst_req | csr_port_rst),
    .hs_live(u_read.hs_live),
    .bm_pf_hold(bm_pf_hold),
    .port_rst_req(csr_port_rst_req),
    .port_rst(csr_port_rst),
    .hs_parked(u_read.hs_parked),
    .hs_restart(u_read.hs_restart),
    .ctx_active(u_read.ctx_active),
    .ctx_dropping(u_read.ctx_dropping),
    .ctx_rend(u_read.ctx_rend),
    .ctx_ct(u_read.ctx_ct),
    .hs_pf(u_read.u_held.hs_pf),
    .tas_pf_valid(tas_pf_valid),
    .tas_pf_tc(tas_pf_tc),
    .tas_pf_release(tas_pf_release),
    .bm_pf_busy(bm_pf_busy),
    .qm_pf_valid(qm_pf_valid),
    .qm_pf_port(qm_pf_desc[WTS_DESC_PORT_LSB+:WTS_PORT_W]),
    .qm_pf_tc(qm_pf_desc[WTS_DESC_TC_LSB+:WTS_TC_W]),
    .qm_pf_ct(qm_pf_desc[WTS_DESC_CT_LSB]),
    .qm_deq_drop(qm_deq_drop),
    .qm_deq_ct(qm_deq_desc[WTS_DESC_CT_LSB]),
    .qm_deq_port(qm_deq_desc[WTS_DESC_PORT_LSB+:WTS_PORT_W]),
    .qm_deq_head(qm_deq_desc[WTS_DESC_HEAD_LSB+:CELL_W]),
    .pf_ct_load(u_read.pf_load && u_read.pf_in_ct),
    .probe_hit(probe_hit),
    .open_waiting(u_read.u_open.op_valid),
    .queue_drop_pending(queue_drop_pending),
    .tx_stream_busy(tx_stream_busy),
    .pf_park_load(u_read.pf_load && u_read.pf_park),
    .deq_merge(u_read.deq_merge),
    .bm_rd_ctx_free(bm_rd_ctx_free),
    .bm_rd_valid(bm_rd_valid),
    .bm_rd_stream(bm_rd[WTS_RD_STREAM_LSB+:WTS_STREAM_W]),
    .bm_rd_mask(bm_rd_mask),
    .rd_fire(u_read.rd_fire),
    .rd_silent(u_read.rd_silent),
    .rd_take(u_read.rd_take),
    .ctx_first(u_read.ctx_first),
    .ctx_cell(u_read.ctx_cell),
    .ctx_slot(u_read.ctx_slot),
    .ctx_link_defer(u_read.ctx_link_defer),
    .ctx_cut(u_read.ctx_cut),
    .rd_mark(u_read.rd_mark),
    .bm_rd_bytes(bm_rd[WTS_RD_BYTES_LSB+:WTS_BEAT_BYTES_W]),
    .bm_rd_data(bm_rd[WTS_BEAT_DATA_W-1:0]),
    .load_valid(u_read.deq_load),
    .load_stream(5'(u_read.load_sidx)),
    .load_head(u_read.load_head),
    .open_mask(u_read.op_open),
    .open_head(u_read.op_head),
    .link_wr_en(link_wr_en),
    .link_wr_addr(link_wr_addr),
    .link_wr_data(link_wr_data),
    .walker_busy(walker_busy),
    .tx_credit(tx_credit),
    .alloc_take(alloc_take),
    .alloc_cell(alloc_cell),
    .free_valid(free_valid),
    .free_cell(free_cell),
    .free_direct(free_direct),
    .count_request(u_release.c0_valid),
    .count_request_direct(u_release.c0_direct),
    .count_request_cell(u_release.c0_cell),
    .free_copies(u_release.c1_copies),
    .count_request_count(u_release.c0_count),
    .frame_overflow(frame_overflow),
    .drop_overflow(drop_overflow),
    .data_wr_en(data_wr_en),
    .data_wr_addr(data_wr_addr),
    .data_rd_en(data_rd_en),
    .data_rd_addr(data_rd_addr),
    .bm_enq_valid(bm_enq_valid),
    .bm_enq_ct(bm_enq_desc[WTS_DESC_CT_LSB]),
    .bm_enq_len(bm_enq_desc[WTS_DESC_LEN_LSB+:WTS_LEN_W]),
    .bm_rd_err(bm_rd[WTS_RD_ERR_LSB]),
    .bm_rd_last(bm_rd[WTS_RD_LAST_LSB]),
    .ct_early_start(u_read.rd_fire && u_read.rd_first && u_read.ctx_tracking[u_read.rd_stream]),
    .frame_live(u_write.ent_live),
    .frame_head(u_write.ent_head),
    .frame_cells(u_write.ent_cells)
);

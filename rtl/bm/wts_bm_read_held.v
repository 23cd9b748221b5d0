// Buffer read held copies

module wts_bm_read_held (
    clk,
    rst_n,
    qm_deq_valid,
    deq_read,
    deq_sidx,
    deq_ct,
    deq_head,
    deq_port,
    pf_load,
    pf_in_sidx,
    pf_in_head,
    pf_in_ct,
    op_open,
    op_head,
    port_rst_req,
    port_rst,
    tas_pf_valid,
    tas_pf_release,
    rd_take,
    rd_cell_end,
    rd_last,
    rd_cell,
    done_ready,
    restart_free,
    deq_merge,
    hs_live,
    hs_wait,
    hs_idle,
    hs_hold,
    hs_discard,
    hs_owed,
    hs_owed_next,
    hs_merged,
    hs_block,
    hs_abort_now,
    hs_rend_now,
    hs_parked,
    hs_restart,
    deq_tx_counted,
    hs_reads,
    hs_heads,
    owed_any,
    owed_serve,
    owed_sidx,
    owed_cell,
    bm_pf_busy
);

  parameter integer NUM_PORTS = 12;
  parameter integer NUM_CELLS = 8192;

  `include "wts_defs.vh"
  `include "wts_bm.vh"

  localparam integer NUM_STREAMS = 2 * NUM_PORTS;
  localparam integer CELL_W = (NUM_CELLS > 1) ? $clog2(NUM_CELLS) : 1;
  localparam integer SIDX_W = $clog2(NUM_STREAMS);

  // States of a held copy: an express prefetch, or a cut-through copy opened
  // at its decision ahead of its dequeue. A parked copy waits with its
  // context loaded but stopped for a reset request of its port to fall.
  localparam integer HS_STATE_W = 3;
  localparam [2:0] HS_IDLE = 3'd0;
  localparam [2:0] HS_HELD = 3'd1;
  localparam [2:0] HS_RELEASED = 3'd2;
  localparam [2:0] HS_ABORT = 3'd3;
  localparam [2:0] HS_PARKED = 3'd4;
  // Beats a prefetch reads, whatever the edits remove, and beats a held
  // cut-through copy reads, its credits, two cells at most
  localparam integer HS_COUNT_W = WTS_BM_HELD_COUNT_W;
  localparam [HS_COUNT_W-1:0] PF_BEATS = WTS_BM_PF_BEATS[HS_COUNT_W-1:0];
  localparam [HS_COUNT_W-1:0] CT_BEATS = WTS_TX_CREDITS[HS_COUNT_W-1:0];
  // Cycles since the last held read of a stream, saturating. A beat read in
  // cycle t is in the egress output FIFO from cycle t + 4, so the discard
  // pulse may be raised once HS_AGE_DONE cycles have passed.
  localparam integer HS_AGE_W = 2;
  localparam [HS_AGE_W-1:0] HS_AGE_DONE = 2'd2;

  input wire clk;
  input wire rst_n;
  input wire qm_deq_valid;
  input wire deq_read;
  input wire [SIDX_W-1:0] deq_sidx;
  input wire deq_ct;
  input wire [CELL_W-1:0] deq_head;
  input wire [WTS_PORT_W-1:0] deq_port;
  input wire pf_load;
  input wire [SIDX_W-1:0] pf_in_sidx;
  input wire [CELL_W-1:0] pf_in_head;
  input wire pf_in_ct;
  input wire [NUM_STREAMS-1:0] op_open;
  input wire [CELL_W-1:0] op_head;
  input wire [NUM_PORTS-1:0] port_rst_req;
  input wire [NUM_PORTS-1:0] port_rst;
  input wire [NUM_PORTS-1:0] tas_pf_valid;
  input wire [NUM_PORTS-1:0] tas_pf_release;
  input wire [NUM_STREAMS-1:0] rd_take;
  input wire rd_cell_end;
  input wire rd_last;
  input wire [CELL_W-1:0] rd_cell;
  input wire done_ready;
  input wire [NUM_STREAMS-1:0] restart_free;
  output wire deq_merge;
  output reg [NUM_STREAMS-1:0] hs_live;
  output reg [NUM_STREAMS-1:0] hs_wait;
  output reg [NUM_STREAMS-1:0] hs_idle;
  output reg [NUM_STREAMS-1:0] hs_hold;
  output reg [NUM_STREAMS-1:0] hs_discard;
  output reg [NUM_STREAMS-1:0] hs_owed;
  output reg [NUM_STREAMS-1:0] hs_owed_next;
  output reg [NUM_STREAMS-1:0] hs_merged;
  output reg [NUM_STREAMS-1:0] hs_block;
  output reg [NUM_STREAMS-1:0] hs_abort_now;
  output reg [NUM_STREAMS-1:0] hs_rend_now;
  output reg [NUM_STREAMS-1:0] hs_parked;
  output reg [NUM_STREAMS-1:0] hs_restart;
  output wire deq_tx_counted;
  output wire [NUM_STREAMS * HS_COUNT_W-1:0] hs_reads;
  output wire [NUM_STREAMS * CELL_W-1:0] hs_heads;
  output wire owed_any;
  output wire owed_serve;
  output reg [SIDX_W-1:0] owed_sidx;
  output wire [CELL_W-1:0] owed_cell;
  output wire [NUM_PORTS-1:0] bm_pf_busy;

  integer s;

  // Held copies per stream. A copy is held by a prefetch choice (hs_pf) or
  // opened at its decision, and it is stored or cut through (hs_ct).
  reg [HS_STATE_W-1:0] hs_state[0:NUM_STREAMS-1];
  reg [NUM_STREAMS-1:0] hs_pf;
  reg [NUM_STREAMS-1:0] hs_ct;
  reg [CELL_W-1:0] hs_head[0:NUM_STREAMS-1];
  reg [HS_COUNT_W-1:0] hs_count[0:NUM_STREAMS-1];
  // Cells whose last beat a held copy has read: the head cell, then the
  // second cell. A held copy reads at most 8 beats, two cells.
  reg [NUM_STREAMS-1:0] hs_head_end;
  reg [NUM_STREAMS-1:0] hs_next_end;
  reg [CELL_W-1:0] hs_next_cell[0:NUM_STREAMS-1];
  // The last beat of a held cut-through copy has been read
  reg [NUM_STREAMS-1:0] hs_last;
  reg [HS_AGE_W-1:0] hs_age[0:NUM_STREAMS-1];

  // The copy aborted by a reset request is to be held again once the
  // request falls
  reg [NUM_STREAMS-1:0] hs_again;

  always @(*) begin
    for (s = 0; s < NUM_STREAMS; s = s + 1) begin
      hs_live[s] = (hs_state[s] == HS_HELD) || (hs_state[s] == HS_RELEASED);
      hs_wait[s] = (hs_state[s] == HS_ABORT);
      hs_idle[s] = (hs_state[s] == HS_IDLE);
      hs_parked[s] = (hs_wait[s] && hs_again[s]) || (hs_state[s] == HS_PARKED);
      hs_block[s] = hs_wait[s] || (hs_live[s] && (hs_count[s] == (hs_ct[s] ? CT_BEATS : PF_BEATS)));
    end
  end

  // The egress unit empties its queue from the rise of a reset request,
  // and held beats go with it while the hold is up. The held copy is then
  // aborted, so that its dequeue reads it again from its head.
  reg [NUM_STREAMS-1:0] hs_flushed;

  always @(*) begin
    for (s = 0; s < NUM_STREAMS; s = s + 1) begin
      hs_flushed[s] = hs_hold[s] && (port_rst_req[s/2] || port_rst[s/2]);
    end
  end

  // A dequeue of the held copy on its stream continues it
  assign deq_merge = deq_read && hs_live[deq_sidx] && (deq_ct == hs_ct[deq_sidx]) &&
      (deq_head == hs_head[deq_sidx]) && !hs_flushed[deq_sidx];

  // Cell finishes owed by held copies that their dequeue took over, the head
  // cell first
  always @(*) begin
    owed_sidx = {SIDX_W{1'b0}};
    for (s = NUM_STREAMS - 1; s >= 0; s = s - 1) begin
      if (hs_owed[s] || hs_owed_next[s]) begin
        owed_sidx = s[SIDX_W-1:0];
      end
    end
  end

  wire owed_head = hs_owed[owed_sidx];

  assign owed_any   = |(hs_owed | hs_owed_next);
  assign owed_serve = owed_any && done_ready;
  assign owed_cell  = owed_head ? hs_head[owed_sidx] : hs_next_cell[owed_sidx];

  // Decode the events of each stream
  reg [NUM_STREAMS-1:0] hs_merge_here;
  reg [NUM_STREAMS-1:0] hs_read_now;
  reg [NUM_STREAMS-1:0] hs_end_now;
  reg [NUM_STREAMS-1:0] hs_last_now;
  reg [NUM_STREAMS-1:0] pf_load_here;
  reg [WTS_PORT_W-1:0] s_port[0:NUM_STREAMS-1];

  always @(*) begin
    for (s = 0; s < NUM_STREAMS; s = s + 1) begin
      s_port[s] = s[WTS_PORT_W:1];
    end
  end

  // A copy is read from its dequeue, and never held again, after a port
  // reset, a dequeue on its stream or of its head, or the end of its
  // prefetch choice
  reg [NUM_STREAMS-1:0] hs_dequeued;
  reg [NUM_STREAMS-1:0] hs_cancel;

  always @(*) begin
    for (s = 0; s < NUM_STREAMS; s = s + 1) begin
      hs_merge_here[s] = deq_merge && (deq_sidx == s[SIDX_W-1:0]);
      hs_read_now[s] = rd_take[s] && hs_live[s];
      hs_end_now[s] = hs_read_now[s] && rd_cell_end;
      hs_last_now[s] = hs_read_now[s] && rd_last;
      pf_load_here[s] = pf_load && (pf_in_sidx == s[SIDX_W-1:0]);
      hs_dequeued[s] = qm_deq_valid && ((deq_sidx == s[SIDX_W-1:0]) ||
          ((deq_port == s_port[s]) && (deq_head == hs_head[s])));
      hs_cancel[s] = port_rst[s/2] || hs_dequeued[s] ||
          (hs_pf[s] && (tas_pf_release[s/2] || !tas_pf_valid[s/2]));
      // A port reset ends a copy whose hold is up through hs_flushed. A
      // released prefetch belongs to the egress, which discards or cuts it at
      // a reset request, so only a dequeue ends it.
      hs_abort_now[s] = hs_live[s] && !hs_merge_here[s] && (hs_flushed[s] || hs_dequeued[s] ||
          (hs_pf[s] && (hs_state[s] == HS_HELD) && !tas_pf_release[s/2] && !tas_pf_valid[s/2]));
      hs_restart[s] = (hs_state[s] == HS_PARKED) && !hs_cancel[s] && !port_rst_req[s/2] &&
          !hs_hold[s] && restart_free[s];
      // A held cut-through copy that has read its last beat reports the
      // read end when its dequeue takes it over
      hs_rend_now[s] = hs_merge_here[s] && hs_ct[s] && (hs_last[s] || hs_last_now[s]);
    end
  end

  // The egress counts a released prefetch once its first beat is read, so
  // the drop dequeue of that copy in a port reset reports no drop of its own
  reg [NUM_STREAMS-1:0] hs_tx_owns;

  always @(*) begin
    for (s = 0; s < NUM_STREAMS; s = s + 1) begin
      hs_tx_owns[s] = (hs_state[s] == HS_RELEASED) && ((hs_count[s] != {HS_COUNT_W{1'b0}}) ||
          hs_read_now[s]) && (deq_port == s_port[s]) && (deq_head == hs_head[s]);
    end
  end

  assign deq_tx_counted = qm_deq_valid && !deq_read && (|hs_tx_owns);

  // Step the held copies
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hs_ct <= {NUM_STREAMS{1'b0}};
      hs_pf <= {NUM_STREAMS{1'b0}};
      hs_head_end <= {NUM_STREAMS{1'b0}};
      hs_next_end <= {NUM_STREAMS{1'b0}};
      hs_last <= {NUM_STREAMS{1'b0}};
      hs_owed <= {NUM_STREAMS{1'b0}};
      hs_owed_next <= {NUM_STREAMS{1'b0}};
      hs_merged <= {NUM_STREAMS{1'b0}};
      hs_hold <= {NUM_STREAMS{1'b0}};
      hs_discard <= {NUM_STREAMS{1'b0}};
      hs_again <= {NUM_STREAMS{1'b0}};
      for (s = 0; s < NUM_STREAMS; s = s + 1) begin
        hs_state[s] <= HS_IDLE;
        hs_count[s] <= {HS_COUNT_W{1'b0}};
        hs_age[s]   <= HS_AGE_DONE;
      end
    end else begin
      hs_merged  <= hs_merge_here;
      hs_discard <= {NUM_STREAMS{1'b0}};
      if (owed_serve) begin
        if (owed_head) begin
          hs_owed[owed_sidx] <= 1'b0;
        end else begin
          hs_owed_next[owed_sidx] <= 1'b0;
        end
      end
      for (s = 0; s < NUM_STREAMS; s = s + 1) begin
        // Count the held reads and the cells they end
        if (hs_read_now[s]) begin
          hs_count[s] <= hs_count[s] + 1'b1;
          hs_age[s]   <= {HS_AGE_W{1'b0}};
        end else if (hs_age[s] != HS_AGE_DONE) begin
          hs_age[s] <= hs_age[s] + 1'b1;
        end
        if (hs_end_now[s]) begin
          if (hs_head_end[s]) begin
            hs_next_end[s] <= 1'b1;
          end else begin
            hs_head_end[s] <= 1'b1;
          end
        end
        if (hs_last_now[s]) begin
          hs_last[s] <= 1'b1;
        end
        case (hs_state[s])
          // A copy taken during a reset request is parked until the
          // request falls
          HS_IDLE: begin
            hs_hold[s] <= 1'b0;
            if (pf_load_here[s] || op_open[s]) begin
              hs_state[s] <= port_rst_req[s/2] ? HS_PARKED : HS_HELD;
              hs_ct[s] <= op_open[s] || pf_in_ct;
              hs_pf[s] <= pf_load_here[s];
              hs_hold[s] <= !port_rst_req[s/2];
              hs_count[s] <= {HS_COUNT_W{1'b0}};
              hs_head_end[s] <= 1'b0;
              hs_next_end[s] <= 1'b0;
              hs_last[s] <= 1'b0;
            end
          end
          HS_HELD, HS_RELEASED: begin
            if (hs_merge_here[s]) begin
              // The dequeue takes over the copy, and with it the finish of
              // every cell the held reads have ended
              hs_state[s] <= HS_IDLE;
              hs_hold[s] <= 1'b0;
              hs_owed[s] <= hs_head_end[s] || hs_end_now[s];
              hs_owed_next[s] <= hs_next_end[s] || (hs_end_now[s] && hs_head_end[s]);
            end else if (hs_abort_now[s]) begin
              hs_state[s] <= HS_ABORT;
              hs_again[s] <= hs_flushed[s] && !hs_cancel[s];
            end else if (hs_pf[s] && (hs_state[s] == HS_HELD) && tas_pf_release[s/2]) begin
              hs_state[s] <= HS_RELEASED;
              hs_hold[s]  <= 1'b0;
            end
          end

          // Restart the parked copy from its head
          HS_PARKED: begin
            hs_hold[s] <= 1'b0;
            if (hs_cancel[s]) begin
              hs_state[s] <= HS_IDLE;
            end else if (hs_restart[s]) begin
              hs_state[s] <= HS_HELD;
              hs_hold[s] <= 1'b1;
              hs_count[s] <= {HS_COUNT_W{1'b0}};
              hs_head_end[s] <= 1'b0;
              hs_next_end[s] <= 1'b0;
              hs_last[s] <= 1'b0;
            end
          end

          // Drop the held frame once its first beats are in the egress FIFO.
          // The hold stays up for the cycle of the discard pulse.
          default: begin
            if (hs_cancel[s]) begin
              hs_again[s] <= 1'b0;
            end
            if (hs_age[s] == HS_AGE_DONE) begin
              hs_state[s]   <= (hs_again[s] && !hs_cancel[s]) ? HS_PARKED : HS_IDLE;
              hs_again[s]   <= 1'b0;
              hs_discard[s] <= hs_hold[s];
            end
          end
        endcase
      end
    end
  end

  always @(posedge clk) begin
    for (s = 0; s < NUM_STREAMS; s = s + 1) begin
      if (pf_load_here[s]) begin
        hs_head[s] <= pf_in_head;
      end else if (op_open[s]) begin
        hs_head[s] <= op_head;
      end
      if (hs_end_now[s] && hs_head_end[s]) begin
        hs_next_cell[s] <= rd_cell;
      end
    end
  end

  // Give the read side the held reads and the head of each copy
  genvar gs;
  generate
    for (gs = 0; gs < NUM_STREAMS; gs = gs + 1) begin : g_restart
      assign hs_reads[gs*HS_COUNT_W+:HS_COUNT_W] = hs_count[gs];
      assign hs_heads[gs*CELL_W+:CELL_W] = hs_head[gs];
    end
  endgenerate

  // A port prefetches only while its express stream holds nothing
  genvar gp;
  generate
    for (gp = 0; gp < NUM_PORTS; gp = gp + 1) begin : g_pf_busy
      assign bm_pf_busy[gp] = !hs_idle[2*gp] || hs_owed[2*gp] || hs_owed_next[2*gp];
    end
  endgenerate

endmodule

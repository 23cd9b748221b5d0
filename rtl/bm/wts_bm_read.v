// Buffer read side

module wts_bm_read (
    clk,
    rst_n,
    qm_deq_valid,
    qm_deq_stream,
    qm_deq_drop,
    qm_deq_desc,
    qm_pf_valid,
    qm_pf_desc,
    qm_queue_busy,
    tas_pf_valid,
    tas_pf_tc,
    tas_pf_release,
    open_valid,
    open_stream,
    open_head,
    open_mask,
    open_tc,
    open_sched,
    open_untag,
    open_rtag_strip,
    open_rtag_insert,
    open_copies,
    open_pool,
    pre_tc_pmac,
    tx_stream_busy,
    port_rst,
    tx_credit,
    csr_port_speed,
    share_rd_en,
    share_rd_addr,
    share_rd_data,
    data_rd_en,
    data_rd_addr,
    data_rd_data,
    fi_rd_en,
    fi_rd_addr,
    fi_rd_data,
    link_rd_en,
    link_rd_addr,
    link_rd_data,
    end_rd_en,
    end_rd_addr,
    end_rd_data,
    probe_stream,
    probe_head,
    probe_hit,
    probe_entry,
    probe_beats,
    probe_written,
    probe_cut,
    probe_last_bytes,
    probe_ended,
    probe_good,
    track_beat_valid,
    track_beat_entry,
    track_beat_last,
    track_beat_cut,
    track_beat_bytes,
    track_end_valid,
    track_end_entry,
    track_end_good,
    done_ready,
    done_valid,
    done_cell,
    done_copies,
    done_num,
    done_pool,
    drop_job_valid,
    drop_job_head,
    drop_job_cells,
    drop_job_stream,
    drop_job_done,
    drop_job_done_stream,
    deq_release_valid,
    deq_release_port,
    deq_release_tc,
    deq_release_sched,
    deq_release_cells,
    read_end_valid,
    read_end_port,
    read_end_tc,
    read_end_sched,
    read_end_cells,
    bm_rd_valid,
    bm_rd,
    bm_rd_mask,
    bm_rd_ctx_free,
    ctx_busy,
    bm_pf_hold,
    bm_pf_discard,
    bm_pf_busy
);

  parameter integer NUM_PORTS = 12;
  parameter integer NUM_CELLS = 8192;

  `include "wts_defs.vh"
  `include "wts_bm.vh"

  localparam integer NUM_STREAMS = 2 * NUM_PORTS;
  localparam integer NUM_QUEUES = NUM_PORTS * WTS_NUM_TC;
  localparam integer CELL_W = (NUM_CELLS > 1) ? $clog2(NUM_CELLS) : 1;
  localparam integer DATA_ADDR_W = CELL_W + WTS_BM_BEAT_IDX_W;
  localparam integer SHARE_W = WTS_BM_COPIES_W + 1;
  localparam integer KW = WTS_BM_COPIES_W;
  localparam integer BW = WTS_BM_FRAME_BEATS_W;
  localparam integer CREDIT_W = 4;
  localparam integer SIDX_W = $clog2(NUM_STREAMS);
  localparam [CREDIT_W-1:0] CREDITS_RESET = WTS_TX_CREDITS[CREDIT_W-1:0];
  localparam [WTS_BM_BEAT_IDX_W-1:0] LAST_SLOT = {WTS_BM_BEAT_IDX_W{1'b1}};
  localparam [BW-1:0] ONE_BEAT = {{(BW - 1) {1'b0}}, 1'b1};
  localparam integer FW = WTS_BM_FRAME_CELLS_W;
  localparam [FW-1:0] ONE_CELL = {{(FW - 1) {1'b0}}, 1'b1};
  localparam integer ENTRY_W = SIDX_W + WTS_BM_FRAME_PTR_W;
  localparam integer END_W = 1 + BW + WTS_BEAT_BYTES_W;
  localparam [WTS_BEAT_BYTES_W-1:0] FULL_BEAT = WTS_BEAT_BYTES[WTS_BEAT_BYTES_W-1:0];
  localparam integer PIDX_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;
  localparam integer TCS_W = NUM_PORTS * WTS_TC_W;

  // States of a held copy: an express prefetch, or a cut-through copy opened
  // at its decision ahead of its dequeue
  localparam integer HS_STATE_W = 2;
  localparam [1:0] HS_IDLE = 2'd0;
  localparam [1:0] HS_HELD = 2'd1;
  localparam [1:0] HS_RELEASED = 2'd2;
  localparam [1:0] HS_ABORT = 2'd3;
  // Beats a prefetch reads, whatever the edits remove, and beats a held
  // cut-through copy reads, its credits, two cells at most
  localparam integer HS_COUNT_W = 4;
  localparam [HS_COUNT_W-1:0] PF_BEATS = WTS_BM_PF_BEATS[HS_COUNT_W-1:0];
  localparam [HS_COUNT_W-1:0] CT_BEATS = WTS_TX_CREDITS[HS_COUNT_W-1:0];
  // Cycles since the last held read of a stream, saturating. A beat read in
  // cycle t is in the egress output FIFO from cycle t + 4, so the discard
  // pulse may be raised once HS_AGE_DONE cycles have passed.
  localparam integer HS_AGE_W = 2;
  localparam [HS_AGE_W-1:0] HS_AGE_DONE = 2'd2;
  // Cycles an opening may wait for the writer lookup
  localparam integer OPEN_TRY_W = 2;
  localparam [OPEN_TRY_W-1:0] OPEN_TRIES = 2'd3;

  input wire clk;
  input wire rst_n;
  input wire qm_deq_valid;
  input wire [WTS_STREAM_W-1:0] qm_deq_stream;
  input wire qm_deq_drop;
  input wire [WTS_DESC_W-1:0] qm_deq_desc;
  input wire qm_pf_valid;
  input wire [WTS_DESC_W-1:0] qm_pf_desc;
  input wire [NUM_QUEUES-1:0] qm_queue_busy;
  input wire [NUM_PORTS-1:0] tas_pf_valid;
  input wire [NUM_PORTS * WTS_TC_W-1:0] tas_pf_tc;
  input wire [NUM_PORTS-1:0] tas_pf_release;
  input wire open_valid;
  input wire [WTS_STREAM_W-1:0] open_stream;
  input wire [CELL_W-1:0] open_head;
  input wire [NUM_PORTS-1:0] open_mask;
  input wire [TCS_W-1:0] open_tc;
  input wire [NUM_PORTS-1:0] open_sched;
  input wire [NUM_PORTS-1:0] open_untag;
  input wire [NUM_PORTS-1:0] open_rtag_strip;
  input wire [NUM_PORTS-1:0] open_rtag_insert;
  input wire [KW-1:0] open_copies;
  input wire open_pool;
  input wire [NUM_PORTS * WTS_NUM_TC-1:0] pre_tc_pmac;
  input wire [NUM_STREAMS-1:0] tx_stream_busy;
  input wire [NUM_PORTS-1:0] port_rst;
  input wire [NUM_STREAMS-1:0] tx_credit;
  input wire [NUM_PORTS * WTS_SPEED_W-1:0] csr_port_speed;
  output wire share_rd_en;
  output wire [CELL_W-1:0] share_rd_addr;
  input wire [SHARE_W-1:0] share_rd_data;
  output wire data_rd_en;
  output wire [DATA_ADDR_W-1:0] data_rd_addr;
  input wire [WTS_BEAT_DATA_W-1:0] data_rd_data;
  output wire fi_rd_en;
  output wire [CELL_W-1:0] fi_rd_addr;
  input wire [WTS_FI_W-1:0] fi_rd_data;
  output wire link_rd_en;
  output wire [CELL_W-1:0] link_rd_addr;
  input wire [CELL_W-1:0] link_rd_data;
  output wire end_rd_en;
  output wire [CELL_W-1:0] end_rd_addr;
  input wire [END_W-1:0] end_rd_data;
  output wire [WTS_STREAM_W-1:0] probe_stream;
  output wire [CELL_W-1:0] probe_head;
  input wire probe_hit;
  input wire [ENTRY_W-1:0] probe_entry;
  input wire [BW-1:0] probe_beats;
  input wire probe_written;
  input wire probe_cut;
  input wire [WTS_BEAT_BYTES_W-1:0] probe_last_bytes;
  input wire probe_ended;
  input wire probe_good;
  input wire track_beat_valid;
  input wire [ENTRY_W-1:0] track_beat_entry;
  input wire track_beat_last;
  input wire track_beat_cut;
  input wire [WTS_BEAT_BYTES_W-1:0] track_beat_bytes;
  input wire track_end_valid;
  input wire [ENTRY_W-1:0] track_end_entry;
  input wire track_end_good;
  input wire done_ready;
  output wire done_valid;
  output wire [CELL_W-1:0] done_cell;
  output wire [KW-1:0] done_copies;
  output wire [KW-1:0] done_num;
  output wire done_pool;
  output wire drop_job_valid;
  output wire [CELL_W-1:0] drop_job_head;
  output wire [WTS_BM_FRAME_CELLS_W-1:0] drop_job_cells;
  output wire [WTS_STREAM_W-1:0] drop_job_stream;
  input wire drop_job_done;
  input wire [WTS_STREAM_W-1:0] drop_job_done_stream;
  output wire deq_release_valid;
  output wire [WTS_PORT_W-1:0] deq_release_port;
  output wire [WTS_TC_W-1:0] deq_release_tc;
  output wire deq_release_sched;
  output wire [WTS_BM_FRAME_CELLS_W-1:0] deq_release_cells;
  output reg read_end_valid;
  output wire [WTS_PORT_W-1:0] read_end_port;
  output reg [WTS_TC_W-1:0] read_end_tc;
  output reg read_end_sched;
  output reg [FW-1:0] read_end_cells;
  output wire bm_rd_valid;
  output wire [WTS_RD_W-1:0] bm_rd;
  output wire [NUM_STREAMS-1:0] bm_rd_mask;
  output wire [NUM_STREAMS-1:0] bm_rd_ctx_free;
  output wire [NUM_STREAMS-1:0] ctx_busy;
  output wire [NUM_STREAMS-1:0] bm_pf_hold;
  output wire [NUM_STREAMS-1:0] bm_pf_discard;
  output wire [NUM_PORTS-1:0] bm_pf_busy;

  integer s;
  integer t;
  integer p;

  // Read contexts
  reg [NUM_STREAMS-1:0] ctx_active;
  reg [NUM_STREAMS-1:0] ctx_ready;
  reg [NUM_STREAMS-1:0] ctx_link_wait;
  reg [NUM_STREAMS-1:0] ctx_first;
  reg [NUM_STREAMS-1:0] ctx_dropping;
  reg [NUM_STREAMS-1:0] ctx_pool;
  reg [CELL_W-1:0] ctx_cell[0:NUM_STREAMS-1];
  reg [WTS_BM_BEAT_IDX_W-1:0] ctx_slot[0:NUM_STREAMS-1];
  reg [BW-1:0] ctx_lead[0:NUM_STREAMS-1];
  reg [NUM_STREAMS-1:0] ctx_ct;
  reg [NUM_STREAMS-1:0] ctx_silent;
  reg [NUM_STREAMS-1:0] ctx_written;
  reg [NUM_STREAMS-1:0] ctx_cut;
  reg [NUM_STREAMS-1:0] ctx_ended;
  reg [NUM_STREAMS-1:0] ctx_bad;
  reg [NUM_STREAMS-1:0] ctx_from_ram;
  reg [WTS_BEAT_BYTES_W-1:0] ctx_last_bytes[0:NUM_STREAMS-1];
  reg [ENTRY_W-1:0] ctx_entry[0:NUM_STREAMS-1];
  reg [FW-1:0] ctx_cells[0:NUM_STREAMS-1];
  reg [WTS_TC_W-1:0] ctx_tc[0:NUM_STREAMS-1];
  reg [NUM_STREAMS-1:0] ctx_sched;
  reg [WTS_LEN_W-1:0] ctx_len[0:NUM_STREAMS-1];
  reg [WTS_EDIT_W-1:0] ctx_edit[0:NUM_STREAMS-1];
  reg [KW-1:0] ctx_copies[0:NUM_STREAMS-1];
  reg [CREDIT_W-1:0] ctx_credits[0:NUM_STREAMS-1];
  // Read end of a cut-through copy not yet reported to admission
  reg [NUM_STREAMS-1:0] ctx_rend;

  // Contexts that wait for the same beat: the same cell and beat index, so
  // the same frame, with the same edit bits, both reading with output
  reg [NUM_STREAMS-1:0] ctx_same[0:NUM_STREAMS-1];

  // Held copies per stream
  reg [HS_STATE_W-1:0] hs_state[0:NUM_STREAMS-1];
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
  reg [NUM_STREAMS-1:0] hs_owed;
  reg [NUM_STREAMS-1:0] hs_owed_next;
  reg [NUM_STREAMS-1:0] hs_merged;
  reg [NUM_STREAMS-1:0] hs_hold;
  reg [NUM_STREAMS-1:0] hs_discard;
  reg [HS_AGE_W-1:0] hs_age[0:NUM_STREAMS-1];

  reg [NUM_STREAMS-1:0] hs_live;
  reg [NUM_STREAMS-1:0] hs_wait;
  reg [NUM_STREAMS-1:0] hs_idle;

  always @(*) begin
    for (s = 0; s < NUM_STREAMS; s = s + 1) begin
      hs_live[s] = (hs_state[s] == HS_HELD) || (hs_state[s] == HS_RELEASED);
      hs_wait[s] = (hs_state[s] == HS_ABORT);
      hs_idle[s] = (hs_state[s] == HS_IDLE);
    end
  end

  // Decode the dequeued copy
  wire [CELL_W-1:0] deq_head = qm_deq_desc[WTS_DESC_HEAD_LSB+:CELL_W];
  wire deq_ct = qm_deq_desc[WTS_DESC_CT_LSB];
  wire deq_read = qm_deq_valid && !qm_deq_drop;

  // Streams are numbered below NUM_STREAMS, so the upper bits are zero
  wire [SIDX_W-1:0] deq_sidx = qm_deq_stream[SIDX_W-1:0];
  wire [SIDX_W-1:0] done_sidx = drop_job_done_stream[SIDX_W-1:0];
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_stream_bits = ^{qm_deq_stream, drop_job_done_stream, qm_pf_desc, open_stream};
  /* verilator lint_on UNUSEDSIGNAL */

  // Decode the prefetched copy, taken only for an idle express context of a
  // port whose choice still stands and whose express stream is idle in
  // wts_tx
  wire [PIDX_W-1:0] pf_in_pidx = qm_pf_desc[WTS_DESC_PORT_LSB+:PIDX_W];
  wire [SIDX_W-1:0] pf_in_sidx = {pf_in_pidx, 1'b0};
  wire [CELL_W-1:0] pf_in_head = qm_pf_desc[WTS_DESC_HEAD_LSB+:CELL_W];
  wire pf_in_fits = tas_pf_valid[pf_in_pidx] && !port_rst[pf_in_pidx] &&
      (tas_pf_tc[pf_in_pidx*WTS_TC_W+:WTS_TC_W] == qm_pf_desc[WTS_DESC_TC_LSB+:WTS_TC_W]) &&
      !qm_pf_desc[WTS_DESC_CT_LSB] && hs_idle[pf_in_sidx] && !hs_owed[pf_in_sidx] &&
      !hs_owed_next[pf_in_sidx] && !ctx_active[pf_in_sidx] && !ctx_dropping[pf_in_sidx] &&
      !ctx_rend[pf_in_sidx] && !tx_stream_busy[pf_in_sidx];
  wire pf_load = qm_pf_valid && pf_in_fits;

  // A dequeue of the held copy on its stream continues it
  wire deq_merge = deq_read && hs_live[deq_sidx] && (deq_ct == hs_ct[deq_sidx]) &&
      (deq_head == hs_head[deq_sidx]);
  wire [WTS_PORT_W-1:0] deq_port = qm_deq_desc[WTS_DESC_PORT_LSB+:WTS_PORT_W];

  // Copy loaded into a context, from a dequeue or a prefetch. The two never
  // come in one cycle.
  wire [WTS_DESC_W-1:0] load_desc = qm_pf_valid ? qm_pf_desc : qm_deq_desc;
  wire [WTS_LEN_W-1:0] deq_len = load_desc[WTS_DESC_LEN_LSB+:WTS_LEN_W];
  wire [CELL_W-1:0] load_head = load_desc[WTS_DESC_HEAD_LSB+:CELL_W];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [WTS_LEN_W:0] deq_beat_round = {1'b0, deq_len} + {{(WTS_LEN_W + 1 - WTS_BM_BEAT_SHIFT) {1'b0}}, {WTS_BM_BEAT_SHIFT{1'b1}}};
  wire [WTS_LEN_W:0] deq_cell_round = {1'b0, deq_len} + {{(WTS_LEN_W + 1 - WTS_BM_CELL_SHIFT) {1'b0}}, {WTS_BM_CELL_SHIFT{1'b1}}};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [BW-1:0] deq_beats = deq_beat_round[WTS_LEN_W:WTS_BM_BEAT_SHIFT];
  wire [WTS_BM_FRAME_CELLS_W-1:0] deq_cells = deq_cell_round[WTS_LEN_W:WTS_BM_CELL_SHIFT];

  // A dropped cut-through copy may still be written, so it is read without
  // output instead of walked
  wire deq_silent = qm_deq_valid && qm_deq_drop && deq_ct;
  wire load_ct = !qm_pf_valid && deq_ct;
  wire deq_load = ((deq_read && !deq_merge) || deq_silent || pf_load);
  wire [SIDX_W-1:0] load_sidx = qm_pf_valid ? pf_in_sidx : deq_sidx;
  wire deq_walk = qm_deq_valid && qm_deq_drop && !deq_ct;
  wire [WTS_BEAT_BYTES_W-1:0] deq_last_bytes =
      (deq_len[WTS_BM_BEAT_SHIFT-1:0] == {WTS_BM_BEAT_SHIFT{1'b0}}) ? FULL_BEAT :
      {{(WTS_BEAT_BYTES_W - WTS_BM_BEAT_SHIFT) {1'b0}}, deq_len[WTS_BM_BEAT_SHIFT-1:0]};

  assign share_rd_en = deq_load;
  assign share_rd_addr = load_head;

  assign end_rd_en = deq_load && deq_ct;
  assign end_rd_addr = deq_head;

  assign drop_job_valid = deq_walk;
  assign drop_job_head = deq_head;
  assign drop_job_cells = deq_cells;
  assign drop_job_stream = qm_deq_stream;

  // Cut-through copies settle their queue when the read ends
  assign deq_release_valid = qm_deq_valid && !deq_ct;
  assign deq_release_port = qm_deq_desc[WTS_DESC_PORT_LSB+:WTS_PORT_W];
  assign deq_release_tc = qm_deq_desc[WTS_DESC_TC_LSB+:WTS_TC_W];
  assign deq_release_sched = qm_deq_desc[WTS_DESC_SCHED_LSB];
  assign deq_release_cells = deq_cells;

  // Dequeue of the last cycle, whose share record is read now
  reg deq_r1_valid;
  reg [SIDX_W-1:0] deq_r1_stream;

  // ---------------------------------------------------------------------
  // Opening of the copies of a cut-through decision

  // The decision waits here for a cycle in which no cut-through dequeue uses
  // the writer lookup. Each copy whose queue held nothing at the decision
  // and whose egress stream is idle is opened as a held copy. The opened
  // copies all wait for the first beat, so those with the same edits read
  // the frame together.
  reg op_valid;
  reg [OPEN_TRY_W-1:0] op_tries;
  reg [WTS_STREAM_W-1:0] op_stream;
  reg [CELL_W-1:0] op_head;
  reg [NUM_PORTS-1:0] op_mask;
  reg [TCS_W-1:0] op_tc;
  reg [NUM_PORTS-1:0] op_sched;
  reg [NUM_PORTS-1:0] op_untag;
  reg [NUM_PORTS-1:0] op_rtag_strip;
  reg [NUM_PORTS-1:0] op_rtag_insert;
  reg [KW-1:0] op_copies;
  reg op_pool;
  reg [NUM_PORTS-1:0] open_queue_free;

  always @(*) begin
    for (p = 0; p < NUM_PORTS; p = p + 1) begin
      open_queue_free[p] = !qm_queue_busy[p*WTS_NUM_TC+int'(open_tc[p*WTS_TC_W+:WTS_TC_W])];
    end
  end

  wire op_try = op_valid && !(qm_deq_valid && deq_ct);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid <= 1'b0;
      op_tries <= {OPEN_TRY_W{1'b0}};
    end else if (open_valid && (|(open_mask & open_queue_free))) begin
      op_valid <= 1'b1;
      op_tries <= OPEN_TRIES;
    end else if (op_try || (op_tries == {OPEN_TRY_W{1'b0}})) begin
      op_valid <= 1'b0;
    end else if (op_valid) begin
      op_tries <= op_tries - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (open_valid) begin
      op_stream <= open_stream;
      op_head <= open_head;
      op_mask <= open_mask & open_queue_free;
      op_tc <= open_tc;
      op_sched <= open_sched;
      op_untag <= open_untag;
      op_rtag_strip <= open_rtag_strip;
      op_rtag_insert <= open_rtag_insert;
      op_copies <= open_copies;
      op_pool <= open_pool;
    end
  end

  // Look up the writer of a cut-through copy, or its end record if done
  assign probe_stream = op_try ? op_stream : qm_deq_desc[WTS_DESC_STREAM_LSB+:WTS_STREAM_W];
  assign probe_head = op_try ? op_head : deq_head;

  // Streams the copies go to and those that are idle
  reg [NUM_STREAMS-1:0] op_stream_of;
  reg [NUM_STREAMS-1:0] op_open;
  reg [WTS_EDIT_W-1:0] op_edit[0:NUM_STREAMS-1];
  reg [WTS_TC_W-1:0] op_port_tc;
  reg op_pmac;

  always @(*) begin
    for (s = 0; s < NUM_STREAMS; s = s + 1) begin
      op_stream_of[s] = 1'b0;
      op_edit[s] = {WTS_EDIT_W{1'b0}};
    end
    op_port_tc = {WTS_TC_W{1'b0}};
    op_pmac = 1'b0;
    for (p = 0; p < NUM_PORTS; p = p + 1) begin
      op_port_tc = op_tc[p*WTS_TC_W+:WTS_TC_W];
      op_pmac = pre_tc_pmac[p*WTS_NUM_TC+int'(op_port_tc)];
      op_stream_of[2*p] = op_mask[p] && !port_rst[p] && !op_pmac;
      op_stream_of[2*p+1] = op_mask[p] && !port_rst[p] && op_pmac;
      op_edit[2*p] = {op_rtag_insert[p], op_rtag_strip[p], op_untag[p]};
      op_edit[2*p+1] = {op_rtag_insert[p], op_rtag_strip[p], op_untag[p]};
    end
    for (s = 0; s < NUM_STREAMS; s = s + 1) begin
      op_open[s] = op_try && probe_hit && op_stream_of[s] && !ctx_active[s] && !ctx_dropping[s] &&
          hs_idle[s] && !hs_hold[s] && !hs_owed[s] && !hs_owed_next[s] && !hs_merged[s] &&
          !ctx_rend[s] && !tx_stream_busy[s] && !(deq_load && (load_sidx == s[SIDX_W-1:0]));
    end
  end

  // ---------------------------------------------------------------------
  // Read selection

  // Pick a context, urgent ones first. A cut-through context holds back the
  // newest beat of its writer until the next one is stored or the frame
  // ends, because the beat that turns out to be the last must carry the
  // error marker. The last beat also waits for the end record unless the
  // frame was cut. A held read never finishes a cell, and a prefetch stops
  // after PF_BEATS beats until the dequeue arrives. A cell finish owed by a
  // held copy goes first, so no other read may finish a cell while one is
  // owed.
  reg [NUM_STREAMS-1:0] rd_eligible;
  reg [NUM_STREAMS-1:0] rd_urgent;
  reg [NUM_STREAMS-1:0] rd_beat_ready;
  reg [NUM_STREAMS-1:0] rd_would_done;
  reg [NUM_STREAMS-1:0] hs_block;
  reg [CREDIT_W-1:0] rd_level;
  reg [WTS_SPEED_W-1:0] rd_speed;
  wire owed_any = |(hs_owed | hs_owed_next);

  always @(*) begin
    rd_level = {CREDIT_W{1'b0}};
    rd_speed = {WTS_SPEED_W{1'b0}};
    for (s = 0; s < NUM_STREAMS; s = s + 1) begin
      hs_block[s] = hs_wait[s] ||
          (hs_live[s] && (hs_count[s] == (hs_ct[s] ? CT_BEATS : PF_BEATS)));
      rd_would_done[s] = (ctx_slot[s] == LAST_SLOT) || (ctx_lead[s] == ONE_BEAT);
      rd_level = CREDITS_RESET - ctx_credits[s];
      rd_speed = csr_port_speed[(s/2)*WTS_SPEED_W+:WTS_SPEED_W];
      rd_beat_ready[s] = (ctx_lead[s] > ONE_BEAT) || ((ctx_lead[s] == ONE_BEAT) &&
          ctx_written[s] && (ctx_ended[s] || ctx_cut[s]));
      rd_eligible[s] = ctx_active[s] && ctx_ready[s] && !ctx_link_wait[s] && rd_beat_ready[s] &&
          (ctx_silent[s] || ctx_credits[s] != {CREDIT_W{1'b0}}) && done_ready && !hs_block[s] &&
          !(owed_any && rd_would_done[s] && !hs_live[s]);
      rd_urgent[s] = rd_eligible[s] && !ctx_silent[s] &&
          (rd_level <= {{(CREDIT_W - WTS_SPEED_W) {1'b0}}, rd_speed});
    end
  end

  wire [NUM_STREAMS-1:0] urgent_grant;
  wire [SIDX_W-1:0] urgent_index;
  wire [NUM_STREAMS-1:0] any_grant;
  wire [SIDX_W-1:0] any_index;
  wire rd_use_urgent = |rd_urgent;

  wts_rr_arb #(
      .N(NUM_STREAMS)
  ) u_urgent_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(rd_urgent),
      .advance(rd_use_urgent),
      .grant(urgent_grant),
      .grant_index(urgent_index)
  );

  wts_rr_arb #(
      .N(NUM_STREAMS)
  ) u_any_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(rd_eligible),
      .advance(!rd_use_urgent),
      .grant(any_grant),
      .grant_index(any_index)
  );

  wire rd_fire = |rd_eligible;
  wire [NUM_STREAMS-1:0] rd_grant = rd_use_urgent ? urgent_grant : any_grant;
  wire [SIDX_W-1:0] rd_stream = rd_use_urgent ? urgent_index : any_index;

  // Every context that waits for the beat of the granted context and may
  // read now takes the beat too. The comparisons run on the registered
  // positions beside the arbitration, so the grant only selects a row. A
  // context that may not read now (no credit, waiting for a link, held at
  // its limit) stays where it is and reads on with reads of its own, and
  // meets the others again only if they stand at its beat.
  always @(*) begin
    for (s = 0; s < NUM_STREAMS; s = s + 1) begin
      for (t = 0; t < NUM_STREAMS; t = t + 1) begin
        ctx_same[s][t] = (s != t) && ctx_active[s] && ctx_active[t] && !ctx_silent[s] &&
            !ctx_silent[t] && (ctx_cell[s] == ctx_cell[t]) && (ctx_slot[s] == ctx_slot[t]) &&
            (ctx_edit[s] == ctx_edit[t]);
      end
    end
  end

  reg [NUM_STREAMS-1:0] rd_match;
  reg [NUM_STREAMS-1:0] rd_take;

  always @(*) begin
    for (s = 0; s < NUM_STREAMS; s = s + 1) begin
      rd_match[s] = |(ctx_same[s] & rd_grant);
      rd_take[s]  = rd_fire && (rd_grant[s] || (rd_match[s] && rd_eligible[s]));
    end
  end

  // Issue the beat read
  wire [CELL_W-1:0] rd_cell = ctx_cell[rd_stream];
  wire [WTS_BM_BEAT_IDX_W-1:0] rd_slot = ctx_slot[rd_stream];
  wire rd_last = (ctx_lead[rd_stream] == ONE_BEAT);
  wire rd_cross = (rd_slot == LAST_SLOT) && !rd_last;
  wire rd_first = ctx_first[rd_stream];
  wire rd_silent = ctx_silent[rd_stream];

  assign data_rd_en = rd_fire && !rd_silent;
  assign data_rd_addr = {rd_cell, rd_slot};
  assign fi_rd_en = rd_fire && rd_first && !rd_silent;
  assign fi_rd_addr = rd_cell;
  assign link_rd_en = rd_fire && rd_cross;
  assign link_rd_addr = rd_cell;

  // Take the share record from the RAM while it is being loaded, because a
  // context can read in the cycle after its dequeue
  wire rd_share_bypass = deq_r1_valid && (deq_r1_stream == rd_stream);

  // Finish the cell once its last beat is read, for every taker that is not
  // held, in one count
  wire rd_cell_end = (rd_slot == LAST_SLOT) || rd_last;
  wire [NUM_STREAMS-1:0] rd_finishers = rd_take & ~hs_live;
  wire rd_done = rd_cell_end && (rd_finishers != {NUM_STREAMS{1'b0}});
  reg [KW-1:0] rd_done_count;

  always @(*) begin
    rd_done_count = {KW{1'b0}};
    for (s = 0; s < NUM_STREAMS; s = s + 1) begin
      rd_done_count = rd_done_count + {{(KW - 1) {1'b0}}, rd_finishers[s]};
    end
  end

  // Cell finishes owed by held copies that their dequeue took over, the head
  // cell first
  reg [SIDX_W-1:0] owed_sidx;

  always @(*) begin
    owed_sidx = {SIDX_W{1'b0}};
    for (s = NUM_STREAMS - 1; s >= 0; s = s - 1) begin
      if (hs_owed[s] || hs_owed_next[s]) begin
        owed_sidx = s[SIDX_W-1:0];
      end
    end
  end

  wire owed_serve = owed_any && done_ready;
  wire owed_head = hs_owed[owed_sidx];
  assign done_valid = rd_done || owed_serve;
  assign done_cell = !owed_serve ? rd_cell : owed_head ? hs_head[owed_sidx] : hs_next_cell[owed_sidx];
  assign done_num = owed_serve ? {{(KW - 1) {1'b0}}, 1'b1} : rd_done_count;
  assign done_copies = owed_serve ? ctx_copies[owed_sidx] :
      rd_share_bypass ? share_rd_data[KW-1:0] : ctx_copies[rd_stream];
  assign done_pool = owed_serve ? ctx_pool[owed_sidx] :
      rd_share_bypass ? share_rd_data[KW] : ctx_pool[rd_stream];

  // ---------------------------------------------------------------------
  // Held copies

  reg [NUM_STREAMS-1:0] hs_merge_here;
  reg [NUM_STREAMS-1:0] hs_abort_now;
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

  always @(*) begin
    for (s = 0; s < NUM_STREAMS; s = s + 1) begin
      hs_merge_here[s] = deq_merge && (deq_sidx == s[SIDX_W-1:0]);
      hs_read_now[s] = rd_take[s] && hs_live[s];
      hs_end_now[s] = hs_read_now[s] && rd_cell_end;
      hs_last_now[s] = hs_read_now[s] && rd_last;
      pf_load_here[s] = pf_load && (pf_in_sidx == s[SIDX_W-1:0]);
      hs_abort_now[s] = hs_live[s] && !hs_merge_here[s] && (port_rst[s/2] ||
          (qm_deq_valid && ((deq_sidx == s[SIDX_W-1:0]) ||
          ((deq_port == s_port[s]) && (deq_head == hs_head[s])))) ||
          (!hs_ct[s] && (hs_state[s] == HS_HELD) && !tas_pf_release[s/2] && !tas_pf_valid[s/2]));
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hs_ct <= {NUM_STREAMS{1'b0}};
      hs_head_end <= {NUM_STREAMS{1'b0}};
      hs_next_end <= {NUM_STREAMS{1'b0}};
      hs_last <= {NUM_STREAMS{1'b0}};
      hs_owed <= {NUM_STREAMS{1'b0}};
      hs_owed_next <= {NUM_STREAMS{1'b0}};
      hs_merged <= {NUM_STREAMS{1'b0}};
      hs_hold <= {NUM_STREAMS{1'b0}};
      hs_discard <= {NUM_STREAMS{1'b0}};
      for (s = 0; s < NUM_STREAMS; s = s + 1) begin
        hs_state[s] <= HS_IDLE;
        hs_count[s] <= {HS_COUNT_W{1'b0}};
        hs_age[s] <= HS_AGE_DONE;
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
          hs_age[s] <= {HS_AGE_W{1'b0}};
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
          HS_IDLE: begin
            hs_hold[s] <= 1'b0;
            if (pf_load_here[s] || op_open[s]) begin
              hs_state[s] <= HS_HELD;
              hs_ct[s] <= op_open[s];
              hs_hold[s] <= 1'b1;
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
            end else if (!hs_ct[s] && (hs_state[s] == HS_HELD) && tas_pf_release[s/2]) begin
              hs_state[s] <= HS_RELEASED;
              hs_hold[s] <= 1'b0;
            end
          end

          // Drop the held frame once its first beats are in the egress FIFO.
          // The hold stays up for the cycle of the discard pulse.
          default: begin
            if (hs_age[s] == HS_AGE_DONE) begin
              hs_state[s] <= HS_IDLE;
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

  // ---------------------------------------------------------------------
  // Beat in flight

  // An aborted held copy can read a beat in the cycle its stream is loaded
  // with the next copy. Its beat still goes out to be discarded, but the
  // link it fetched must not replace the head cell of the new copy.
  reg [NUM_STREAMS-1:0] load_here;

  always @(*) begin
    for (s = 0; s < NUM_STREAMS; s = s + 1) begin
      load_here[s] = deq_load && (load_sidx == s[SIDX_W-1:0]);
    end
  end

  reg r1_valid;
  reg [SIDX_W-1:0] r1_stream;
  reg [NUM_STREAMS-1:0] r1_take;
  reg [NUM_STREAMS-1:0] r1_follow;
  reg r1_first;
  reg r1_last;
  reg r1_cross;
  reg [WTS_LEN_W-1:0] r1_len;
  reg [WTS_EDIT_W-1:0] r1_edit;
  reg r1_silent;
  reg r1_err;
  reg [WTS_BEAT_BYTES_W-1:0] r1_last_bytes;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r1_valid <= 1'b0;
      r1_cross <= 1'b0;
      r1_silent <= 1'b0;
      r1_take <= {NUM_STREAMS{1'b0}};
      r1_follow <= {NUM_STREAMS{1'b0}};
    end else begin
      r1_valid <= rd_fire;
      r1_cross <= rd_fire && rd_cross;
      r1_silent <= rd_fire && rd_silent;
      r1_take <= rd_take;
      r1_follow <= rd_take & ~load_here;
    end
  end

  always @(posedge clk) begin
    if (rd_fire) begin
      r1_stream <= rd_stream;
      r1_first <= rd_first;
      r1_last <= rd_last;
      r1_len <= ctx_len[rd_stream];
      r1_edit <= ctx_edit[rd_stream];
      r1_err <= ctx_cut[rd_stream] || ctx_bad[rd_stream];
      // A cut frame ends on a full beat. Its entry never recorded a last
      // beat, so the recorded count belongs to an older frame.
      r1_last_bytes <= ctx_cut[rd_stream] ? FULL_BEAT : ctx_last_bytes[rd_stream];
    end
  end

  // Report the read end of each cut-through copy to admission, one per
  // cycle. A held copy reports it when its dequeue takes it over.
  reg [SIDX_W-1:0] rend_sidx;

  always @(*) begin
    rend_sidx = {SIDX_W{1'b0}};
    for (s = NUM_STREAMS - 1; s >= 0; s = s - 1) begin
      if (ctx_rend[s]) begin
        rend_sidx = s[SIDX_W-1:0];
      end
    end
  end

  wire rend_any = |ctx_rend;
  reg [PIDX_W-1:0] read_end_pidx;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_end_valid <= 1'b0;
    end else begin
      read_end_valid <= rend_any;
    end
  end

  always @(posedge clk) begin
    if (rend_any) begin
      read_end_pidx <= rend_sidx[SIDX_W-1:1];
      read_end_tc <= ctx_tc[rend_sidx];
      read_end_sched <= ctx_sched[rend_sidx];
      read_end_cells <= ctx_cells[rend_sidx];
    end
  end

  assign read_end_port = {{(WTS_PORT_W - PIDX_W) {1'b0}}, read_end_pidx};

  // Remember which context waits for its share record
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deq_r1_valid  <= 1'b0;
      deq_r1_stream <= {SIDX_W{1'b0}};
    end else begin
      deq_r1_valid  <= deq_load;
      deq_r1_stream <= load_sidx;
    end
  end

  // Follow the writer until the frame's end and verdict are known
  reg [NUM_STREAMS-1:0] ctx_tracking;
  reg [NUM_STREAMS-1:0] beat_hit;
  reg [NUM_STREAMS-1:0] end_hit;

  always @(*) begin
    for (s = 0; s < NUM_STREAMS; s = s + 1) begin
      ctx_tracking[s] = ctx_active[s] && ctx_ct[s] && !(ctx_written[s] && (ctx_ended[s] || ctx_cut[s]));
      beat_hit[s] = ctx_tracking[s] && track_beat_valid && (ctx_entry[s] == track_beat_entry);
      end_hit[s] = ctx_tracking[s] && track_end_valid && (ctx_entry[s] == track_end_entry);
    end
  end

  wire [END_W-1:0] end_record = end_rd_data;
  wire end_err = end_record[END_W-1];
  wire [BW-1:0] end_beats = end_record[WTS_BEAT_BYTES_W+:BW];
  wire [WTS_BEAT_BYTES_W-1:0] end_last_bytes = end_record[WTS_BEAT_BYTES_W-1:0];

  // Update contexts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_active <= {NUM_STREAMS{1'b0}};
      ctx_ready <= {NUM_STREAMS{1'b0}};
      ctx_link_wait <= {NUM_STREAMS{1'b0}};
      ctx_first <= {NUM_STREAMS{1'b0}};
      ctx_dropping <= {NUM_STREAMS{1'b0}};
      ctx_ct <= {NUM_STREAMS{1'b0}};
      ctx_silent <= {NUM_STREAMS{1'b0}};
      ctx_written <= {NUM_STREAMS{1'b0}};
      ctx_cut <= {NUM_STREAMS{1'b0}};
      ctx_ended <= {NUM_STREAMS{1'b0}};
      ctx_bad <= {NUM_STREAMS{1'b0}};
      ctx_from_ram <= {NUM_STREAMS{1'b0}};
      ctx_rend <= {NUM_STREAMS{1'b0}};
      for (s = 0; s < NUM_STREAMS; s = s + 1) begin
        ctx_credits[s] <= CREDITS_RESET;
        ctx_lead[s] <= {BW{1'b0}};
      end
    end else begin
      for (s = 0; s < NUM_STREAMS; s = s + 1) begin
        ctx_credits[s] <= ctx_credits[s] -
            {{(CREDIT_W - 1) {1'b0}}, rd_take[s] && !ctx_silent[s]} +
            {{(CREDIT_W - 1) {1'b0}}, tx_credit[s]};
        ctx_lead[s] <= ctx_lead[s] + {{(BW - 1) {1'b0}}, beat_hit[s] && !track_beat_cut} -
            {{(BW - 1) {1'b0}}, rd_take[s]};
        if (beat_hit[s] && (track_beat_last || track_beat_cut)) begin
          ctx_written[s] <= 1'b1;
        end
        if (beat_hit[s] && track_beat_cut) begin
          ctx_cut[s] <= 1'b1;
        end
        if (end_hit[s]) begin
          ctx_ended[s] <= 1'b1;
          ctx_bad[s]   <= !track_end_good;
        end
        if (rd_take[s]) begin
          ctx_first[s] <= 1'b0;
          if (rd_last) begin
            ctx_active[s] <= 1'b0;
            if (ctx_ct[s] && !hs_live[s]) begin
              ctx_rend[s] <= 1'b1;
            end
          end
          if (rd_cross) begin
            ctx_link_wait[s] <= 1'b1;
          end
        end
        if (r1_cross && r1_follow[s]) begin
          ctx_link_wait[s] <= 1'b0;
        end
        if (hs_abort_now[s]) begin
          ctx_active[s] <= 1'b0;
        end
        // A held cut-through copy that has read its last beat reports the
        // read end when its dequeue takes it over
        if (hs_merge_here[s] && hs_ct[s] && (hs_last[s] || hs_last_now[s])) begin
          ctx_rend[s] <= 1'b1;
        end
        if (op_open[s]) begin
          ctx_active[s] <= 1'b1;
          ctx_ready[s] <= 1'b1;
          ctx_first[s] <= 1'b1;
          ctx_link_wait[s] <= 1'b0;
          ctx_ct[s] <= 1'b1;
          ctx_silent[s] <= 1'b0;
          ctx_lead[s] <= probe_beats;
          ctx_written[s] <= probe_written;
          ctx_cut[s] <= probe_cut;
          ctx_ended[s] <= probe_ended;
          ctx_bad[s] <= !probe_good;
          ctx_from_ram[s] <= 1'b0;
        end
      end
      if (rend_any) begin
        ctx_rend[rend_sidx] <= 1'b0;
      end
      if (deq_r1_valid) begin
        ctx_ready[deq_r1_stream] <= 1'b1;
        ctx_from_ram[deq_r1_stream] <= 1'b0;
        if (ctx_from_ram[deq_r1_stream]) begin
          ctx_lead[deq_r1_stream] <= end_beats;
          ctx_bad[deq_r1_stream]  <= end_err;
        end
      end
      if (deq_load) begin
        ctx_active[load_sidx] <= 1'b1;
        ctx_ready[load_sidx] <= !load_ct || probe_hit;
        ctx_first[load_sidx] <= 1'b1;
        ctx_link_wait[load_sidx] <= 1'b0;
        ctx_ct[load_sidx] <= load_ct;
        ctx_silent[load_sidx] <= deq_silent;
        if (!load_ct) begin
          ctx_lead[load_sidx] <= deq_beats;
          ctx_written[load_sidx] <= 1'b1;
          ctx_cut[load_sidx] <= 1'b0;
          ctx_ended[load_sidx] <= 1'b1;
          ctx_bad[load_sidx] <= 1'b0;
          ctx_from_ram[load_sidx] <= 1'b0;
        end else if (probe_hit) begin
          ctx_lead[load_sidx] <= probe_beats;
          ctx_written[load_sidx] <= probe_written;
          ctx_cut[load_sidx] <= probe_cut;
          ctx_ended[load_sidx] <= probe_ended;
          ctx_bad[load_sidx] <= !probe_good;
          ctx_from_ram[load_sidx] <= 1'b0;
        end else begin
          ctx_written[load_sidx] <= 1'b1;
          ctx_cut[load_sidx] <= 1'b0;
          ctx_ended[load_sidx] <= 1'b1;
          ctx_from_ram[load_sidx] <= 1'b1;
        end
      end
      if (drop_job_done) begin
        ctx_dropping[done_sidx] <= 1'b0;
      end
      if (drop_job_valid) begin
        ctx_dropping[deq_sidx] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    for (s = 0; s < NUM_STREAMS; s = s + 1) begin
      if (rd_take[s]) begin
        ctx_slot[s] <= rd_slot + 1'b1;
        if (rd_cell_end) begin
          ctx_cells[s] <= ctx_cells[s] + ONE_CELL;
        end
      end
      if (beat_hit[s] && track_beat_last && !track_beat_cut) begin
        ctx_last_bytes[s] <= track_beat_bytes;
      end
      if (r1_cross && r1_follow[s]) begin
        ctx_cell[s] <= link_rd_data;
      end
      if (op_open[s]) begin
        ctx_cell[s] <= op_head;
        ctx_slot[s] <= {WTS_BM_BEAT_IDX_W{1'b0}};
        ctx_cells[s] <= {FW{1'b0}};
        ctx_entry[s] <= probe_entry;
        ctx_tc[s] <= op_tc[(s/2)*WTS_TC_W+:WTS_TC_W];
        ctx_sched[s] <= op_sched[s/2];
        ctx_last_bytes[s] <= probe_last_bytes;
        ctx_len[s] <= {WTS_LEN_W{1'b0}};
        ctx_edit[s] <= op_edit[s];
        ctx_copies[s] <= op_copies;
        ctx_pool[s] <= op_pool;
      end
    end
    if (deq_r1_valid && ctx_from_ram[deq_r1_stream]) begin
      ctx_last_bytes[deq_r1_stream] <= end_last_bytes;
    end
    if (deq_r1_valid) begin
      ctx_copies[deq_r1_stream] <= share_rd_data[KW-1:0];
      ctx_pool[deq_r1_stream]   <= share_rd_data[KW];
    end
    if (deq_load) begin
      ctx_cell[load_sidx] <= load_head;
      ctx_slot[load_sidx] <= {WTS_BM_BEAT_IDX_W{1'b0}};
      ctx_cells[load_sidx] <= {FW{1'b0}};
      ctx_entry[load_sidx] <= probe_entry;
      ctx_tc[load_sidx] <= load_desc[WTS_DESC_TC_LSB+:WTS_TC_W];
      ctx_sched[load_sidx] <= load_desc[WTS_DESC_SCHED_LSB];
      ctx_last_bytes[load_sidx] <= load_ct ? probe_last_bytes : deq_last_bytes;
      ctx_len[load_sidx] <= deq_len;
      ctx_edit[load_sidx] <= {
        load_desc[WTS_DESC_RTAG_INSERT_LSB],
        load_desc[WTS_DESC_RTAG_STRIP_LSB],
        load_desc[WTS_DESC_UNTAG_LSB]
      };
    end
  end

  // A held copy leaves its stream free, so the selection can release it
  assign bm_rd_ctx_free = ~((ctx_active & ~hs_live) | ctx_dropping | hs_owed | hs_owed_next |
      hs_merged | ctx_rend);
  assign ctx_busy = ctx_active | ctx_dropping | hs_live | hs_wait | hs_owed | hs_owed_next |
      ctx_rend;
  assign bm_pf_hold = hs_hold;
  assign bm_pf_discard = hs_discard;

  genvar gp;
  generate
    for (gp = 0; gp < NUM_PORTS; gp = gp + 1) begin : g_pf_busy
      assign bm_pf_busy[gp] = !hs_idle[2*gp] || hs_owed[2*gp] || hs_owed_next[2*gp];
    end
  endgenerate

  // Present the beat with the frame info on the first one, to every stream
  // that takes it
  wire [WTS_BEAT_BYTES_W-1:0] r1_bytes = r1_last ? r1_last_bytes : FULL_BEAT;
  wire r1_err_mark = r1_last && r1_err;

  wire [WTS_STREAM_W-1:0] r1_stream_number;

  generate
    if (SIDX_W < WTS_STREAM_W) begin : g_stream_pad
      assign r1_stream_number = {{(WTS_STREAM_W - SIDX_W) {1'b0}}, r1_stream};
    end else begin : g_stream
      assign r1_stream_number = r1_stream;
    end
  endgenerate

  assign bm_rd_valid = r1_valid && !r1_silent;
  assign bm_rd_mask = (r1_valid && !r1_silent) ? r1_take : {NUM_STREAMS{1'b0}};
  assign bm_rd = {
    fi_rd_data,
    r1_len,
    r1_edit,
    r1_err_mark,
    r1_bytes,
    r1_last,
    r1_first,
    r1_stream_number,
    data_rd_data
  };

endmodule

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
    port_rst_req,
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
    track_beat_cell,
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
    deq_tx_counted,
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
  localparam [WTS_BEAT_BYTES_W-1:0] MARK_BYTES = {{(WTS_BEAT_BYTES_W - 1) {1'b0}}, 1'b1};
  localparam integer PIDX_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;
  localparam integer TCS_W = NUM_PORTS * WTS_TC_W;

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
  input wire [NUM_PORTS-1:0] port_rst_req;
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
  input wire [CELL_W-1:0] track_beat_cell;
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
  output wire deq_tx_counted;
  output wire [NUM_STREAMS-1:0] bm_pf_hold;
  output wire [NUM_STREAMS-1:0] bm_pf_discard;
  output wire [NUM_PORTS-1:0] bm_pf_busy;

  integer s;

  // Read contexts
  reg [NUM_STREAMS-1:0] ctx_active;
  reg [NUM_STREAMS-1:0] ctx_ready;
  reg [NUM_STREAMS-1:0] ctx_link_wait;
  reg [NUM_STREAMS-1:0] ctx_link_defer;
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

  // Held copies
  wire deq_merge;
  wire [NUM_STREAMS-1:0] hs_live;
  wire [NUM_STREAMS-1:0] hs_wait;
  wire [NUM_STREAMS-1:0] hs_idle;
  wire [NUM_STREAMS-1:0] hs_hold;
  wire [NUM_STREAMS-1:0] hs_owed;
  wire [NUM_STREAMS-1:0] hs_owed_next;
  wire [NUM_STREAMS-1:0] hs_merged;
  wire [NUM_STREAMS-1:0] hs_block;
  wire [NUM_STREAMS-1:0] hs_abort_now;
  wire [NUM_STREAMS-1:0] hs_rend_now;
  wire [NUM_STREAMS-1:0] hs_parked;
  wire [NUM_STREAMS-1:0] hs_restart;
  wire [NUM_STREAMS * WTS_BM_HELD_COUNT_W-1:0] hs_reads;
  wire [NUM_STREAMS * CELL_W-1:0] hs_heads;
  wire owed_any;
  wire owed_serve;
  wire [SIDX_W-1:0] owed_sidx;
  wire [CELL_W-1:0] owed_cell;

  // Copies opened at a cut-through decision
  wire [CELL_W-1:0] op_head;
  wire [TCS_W-1:0] op_tc;
  wire [NUM_PORTS-1:0] op_sched;
  wire [NUM_STREAMS * WTS_EDIT_W-1:0] op_edit;
  wire [KW-1:0] op_copies;
  wire op_pool;
  wire [NUM_STREAMS-1:0] op_open;

  // Shared reads and the beat in flight
  wire [NUM_STREAMS-1:0] rd_take;
  wire rd_done;
  wire [KW-1:0] rd_done_count;
  wire r1_cross;
  wire [NUM_STREAMS-1:0] r1_follow;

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
  // wts_tx. A cut-through copy follows its writer as its dequeue would.
  wire [PIDX_W-1:0] pf_in_pidx = qm_pf_desc[WTS_DESC_PORT_LSB+:PIDX_W];
  wire [SIDX_W-1:0] pf_in_sidx = {pf_in_pidx, 1'b0};
  wire [CELL_W-1:0] pf_in_head = qm_pf_desc[WTS_DESC_HEAD_LSB+:CELL_W];
  wire pf_in_ct = qm_pf_desc[WTS_DESC_CT_LSB];
  wire pf_in_fits = tas_pf_valid[pf_in_pidx] && !port_rst[pf_in_pidx] &&
      (tas_pf_tc[pf_in_pidx*WTS_TC_W+:WTS_TC_W] == qm_pf_desc[WTS_DESC_TC_LSB+:WTS_TC_W]) &&
      hs_idle[pf_in_sidx] && !hs_owed[pf_in_sidx] && !hs_owed_next[pf_in_sidx] &&
      !ctx_active[pf_in_sidx] && !ctx_dropping[pf_in_sidx] && !ctx_rend[pf_in_sidx] &&
      !tx_stream_busy[pf_in_sidx];
  wire pf_load = qm_pf_valid && pf_in_fits;

  // Park a prefetch taken during a reset request. The queue manager sends a
  // choice only once, so a descriptor refused now would not come again.
  wire pf_park = port_rst_req[pf_in_pidx];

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
  wire load_ct = qm_pf_valid ? pf_in_ct : deq_ct;
  wire deq_load = ((deq_read && !deq_merge) || deq_silent || pf_load);

  // A cut-through dequeue or prefetch takes the writer lookup from an opening
  wire look_valid = (qm_deq_valid && deq_ct) || (qm_pf_valid && pf_in_ct);
  wire [SIDX_W-1:0] load_sidx = qm_pf_valid ? pf_in_sidx : deq_sidx;
  wire deq_walk = qm_deq_valid && qm_deq_drop && !deq_ct;
  wire [WTS_BEAT_BYTES_W-1:0] deq_last_bytes =
      (deq_len[WTS_BM_BEAT_SHIFT-1:0] == {WTS_BM_BEAT_SHIFT{1'b0}}) ? FULL_BEAT :
      {{(WTS_BEAT_BYTES_W - WTS_BM_BEAT_SHIFT) {1'b0}}, deq_len[WTS_BM_BEAT_SHIFT-1:0]};

  assign share_rd_en = deq_load;
  assign share_rd_addr = load_head;

  assign end_rd_en = deq_load && load_ct;
  assign end_rd_addr = load_head;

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

  // An aborted held copy can read a beat in the cycle its stream is loaded
  // with the next copy. Its beat still goes out to be discarded, but the
  // link it fetched must not replace the head cell of the new copy.
  reg [NUM_STREAMS-1:0] load_here;

  always @(*) begin
    for (s = 0; s < NUM_STREAMS; s = s + 1) begin
      load_here[s] = deq_load && (load_sidx == s[SIDX_W-1:0]);
    end
  end

  // Open the copies of a cut-through decision
  wts_bm_read_open #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_CELLS(NUM_CELLS)
  ) u_open (
      .clk(clk),
      .rst_n(rst_n),
      .open_valid(open_valid),
      .open_stream(open_stream),
      .open_head(open_head),
      .open_mask(open_mask),
      .open_tc(open_tc),
      .open_sched(open_sched),
      .open_untag(open_untag),
      .open_rtag_strip(open_rtag_strip),
      .open_rtag_insert(open_rtag_insert),
      .open_copies(open_copies),
      .open_pool(open_pool),
      .qm_queue_busy(qm_queue_busy),
      .qm_deq_valid(qm_deq_valid),
      .deq_ct(deq_ct),
      .deq_head(deq_head),
      .deq_port(deq_port),
      .look_valid(look_valid),
      .look_stream(load_desc[WTS_DESC_STREAM_LSB+:WTS_STREAM_W]),
      .look_head(load_head),
      .pre_tc_pmac(pre_tc_pmac),
      .port_rst(port_rst),
      .tx_stream_busy(tx_stream_busy),
      .probe_hit(probe_hit),
      .ctx_active(ctx_active),
      .ctx_dropping(ctx_dropping),
      .ctx_rend(ctx_rend),
      .hs_idle(hs_idle),
      .hs_hold(hs_hold),
      .hs_owed(hs_owed),
      .hs_owed_next(hs_owed_next),
      .hs_merged(hs_merged),
      .load_here(load_here),
      .probe_stream(probe_stream),
      .probe_head(probe_head),
      .op_head(op_head),
      .op_tc(op_tc),
      .op_sched(op_sched),
      .op_edit(op_edit),
      .op_copies(op_copies),
      .op_pool(op_pool),
      .op_open(op_open)
  );

  // ---------------------------------------------------------------------
  // Read selection

  // Pick a context, urgent ones first. A cut-through context for a port below
  // 10 Gb/s reads each beat as soon as its writer has stored it, and is
  // urgent, because its frame runs with little more than the ingress rate
  // banked. It reads no faster than its ingress delivers. At 10 Gb/s
  // it holds back the newest beat until the next one is stored or the frame
  // ends, which banks the wait for the end record in wts_tx. The last beat
  // waits for the end record unless the frame was cut. A context that has
  // read the last slot of a cell before the writer stored the next beat
  // defers its link and stands still until the writer names the next cell,
  // or, if the writer cuts the frame there, reads a one-byte marker beat that
  // carries the error marker.
  // A held read never finishes a cell, and a prefetch stops after PF_BEATS
  // beats until the dequeue arrives. A cell finish owed by a held copy goes
  // first, so no other read may finish a cell while one is owed.
  reg [NUM_STREAMS-1:0] rd_eligible;
  reg [NUM_STREAMS-1:0] rd_urgent;
  reg [NUM_STREAMS-1:0] rd_beat_ready;
  reg [NUM_STREAMS-1:0] rd_would_done;
  reg [CREDIT_W-1:0] rd_level;
  reg [WTS_SPEED_W-1:0] rd_speed;
  reg rd_forward;

  always @(*) begin
    rd_level   = {CREDIT_W{1'b0}};
    rd_speed   = {WTS_SPEED_W{1'b0}};
    rd_forward = 1'b0;
    for (s = 0; s < NUM_STREAMS; s = s + 1) begin
      rd_would_done[s] = (ctx_slot[s] == LAST_SLOT) || ((ctx_lead[s] == ONE_BEAT) && ctx_written[s]);
      rd_level = CREDITS_RESET - ctx_credits[s];
      rd_speed = csr_port_speed[(s/2)*WTS_SPEED_W+:WTS_SPEED_W];
      rd_forward = (rd_speed != WTS_SPEED_10G);
      rd_beat_ready[s] = ctx_link_defer[s] ? ctx_cut[s] : ((ctx_lead[s] > ONE_BEAT) ||
          ((ctx_lead[s] == ONE_BEAT) && (ctx_written[s] ? (ctx_ended[s] || ctx_cut[s]) :
          rd_forward)));
      rd_eligible[s] = ctx_active[s] && ctx_ready[s] && !ctx_link_wait[s] && rd_beat_ready[s] &&
          (ctx_silent[s] || ctx_credits[s] != {CREDIT_W{1'b0}}) && done_ready && !hs_block[s] &&
          !(owed_any && rd_would_done[s] && !hs_live[s]);
      rd_urgent[s] = rd_eligible[s] && !ctx_silent[s] && ((ctx_ct[s] && rd_forward) ||
          (rd_level <= {{(CREDIT_W - WTS_SPEED_W) {1'b0}}, rd_speed}));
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

  // Issue the beat read
  wire [CELL_W-1:0] rd_cell = ctx_cell[rd_stream];
  wire [WTS_BM_BEAT_IDX_W-1:0] rd_slot = ctx_slot[rd_stream];
  wire rd_mark = ctx_link_defer[rd_stream];
  wire rd_last = ((ctx_lead[rd_stream] == ONE_BEAT) && ctx_written[rd_stream]) || rd_mark;
  wire rd_cross = (rd_slot == LAST_SLOT) && (ctx_lead[rd_stream] > ONE_BEAT);
  wire rd_defer = (rd_slot == LAST_SLOT) && !rd_last && !rd_cross;
  wire rd_first = ctx_first[rd_stream];
  wire rd_silent = ctx_silent[rd_stream];
  wire rd_cell_end = !rd_mark && ((rd_slot == LAST_SLOT) || rd_last);

  assign data_rd_en = rd_fire && !rd_silent && !rd_mark;
  assign data_rd_addr = {rd_cell, rd_slot};
  assign fi_rd_en = rd_fire && rd_first && !rd_silent;
  assign fi_rd_addr = rd_cell;
  assign link_rd_en = rd_fire && rd_cross;
  assign link_rd_addr = rd_cell;

  // Gather the positions the shared-read group compares
  wire [NUM_STREAMS * CELL_W-1:0] ctx_cell_bus;
  wire [NUM_STREAMS * WTS_BM_BEAT_IDX_W-1:0] ctx_slot_bus;
  wire [NUM_STREAMS * WTS_EDIT_W-1:0] ctx_edit_bus;

  genvar gs;
  generate
    for (gs = 0; gs < NUM_STREAMS; gs = gs + 1) begin : g_ctx_bus
      assign ctx_cell_bus[gs*CELL_W+:CELL_W] = ctx_cell[gs];
      assign ctx_slot_bus[gs*WTS_BM_BEAT_IDX_W+:WTS_BM_BEAT_IDX_W] = ctx_slot[gs];
      assign ctx_edit_bus[gs*WTS_EDIT_W+:WTS_EDIT_W] = ctx_edit[gs];
    end
  endgenerate

  // Find the contexts that take the granted beat
  wts_bm_read_group #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_CELLS(NUM_CELLS)
  ) u_group (
      .ctx_active(ctx_active),
      .ctx_silent(ctx_silent | ctx_link_defer),
      .ctx_cell(ctx_cell_bus),
      .ctx_slot(ctx_slot_bus),
      .ctx_edit(ctx_edit_bus),
      .hs_live(hs_live),
      .rd_eligible(rd_eligible),
      .rd_fire(rd_fire),
      .rd_grant(rd_grant),
      .rd_cell_end(rd_cell_end),
      .rd_take(rd_take),
      .rd_done(rd_done),
      .rd_done_count(rd_done_count)
  );

  // Take the share record from the RAM while it is being loaded, because a
  // context can read in the cycle after its dequeue
  wire rd_share_bypass = deq_r1_valid && (deq_r1_stream == rd_stream);

  // Finish cells, owed ones first
  assign done_valid = rd_done || owed_serve;
  assign done_cell = owed_serve ? owed_cell : rd_cell;
  assign done_num = owed_serve ? {{(KW - 1) {1'b0}}, 1'b1} : rd_done_count;
  assign done_copies = owed_serve ? ctx_copies[owed_sidx] :
      rd_share_bypass ? share_rd_data[KW-1:0] : ctx_copies[rd_stream];
  assign done_pool = owed_serve ? ctx_pool[owed_sidx] :
      rd_share_bypass ? share_rd_data[KW] : ctx_pool[rd_stream];

  // A parked copy restarts only on a stream with nothing else to read or
  // to send
  wire [NUM_STREAMS-1:0] restart_free = ~(ctx_active | ctx_dropping | ctx_rend | tx_stream_busy);

  // Track the held copies
  wts_bm_read_held #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_CELLS(NUM_CELLS)
  ) u_held (
      .clk(clk),
      .rst_n(rst_n),
      .qm_deq_valid(qm_deq_valid),
      .deq_read(deq_read),
      .deq_sidx(deq_sidx),
      .deq_ct(deq_ct),
      .deq_head(deq_head),
      .deq_port(deq_port),
      .pf_load(pf_load),
      .pf_in_sidx(pf_in_sidx),
      .pf_in_head(pf_in_head),
      .pf_in_ct(pf_in_ct),
      .op_open(op_open),
      .op_head(op_head),
      .port_rst_req(port_rst_req),
      .port_rst(port_rst),
      .tas_pf_valid(tas_pf_valid),
      .tas_pf_release(tas_pf_release),
      .rd_take(rd_take),
      .rd_cell_end(rd_cell_end),
      .rd_last(rd_last),
      .rd_cell(rd_cell),
      .done_ready(done_ready),
      .restart_free(restart_free),
      .deq_merge(deq_merge),
      .hs_live(hs_live),
      .hs_wait(hs_wait),
      .hs_idle(hs_idle),
      .hs_hold(hs_hold),
      .hs_discard(bm_pf_discard),
      .hs_owed(hs_owed),
      .hs_owed_next(hs_owed_next),
      .hs_merged(hs_merged),
      .hs_block(hs_block),
      .hs_abort_now(hs_abort_now),
      .hs_rend_now(hs_rend_now),
      .hs_parked(hs_parked),
      .hs_restart(hs_restart),
      .deq_tx_counted(deq_tx_counted),
      .hs_reads(hs_reads),
      .hs_heads(hs_heads),
      .owed_any(owed_any),
      .owed_serve(owed_serve),
      .owed_sidx(owed_sidx),
      .owed_cell(owed_cell),
      .bm_pf_busy(bm_pf_busy)
  );

  // Carry the beat to the egress streams. A cut frame ends on a full beat or
  // on the marker beat. Its entry never recorded a last beat, so the
  // recorded count belongs to an older frame.
  wts_bm_read_beat #(
      .NUM_PORTS(NUM_PORTS)
  ) u_beat (
      .clk(clk),
      .rst_n(rst_n),
      .rd_fire(rd_fire),
      .rd_stream(rd_stream),
      .rd_take(rd_take),
      .rd_first(rd_first),
      .rd_last(rd_last),
      .rd_cross(rd_cross),
      .rd_silent(rd_silent),
      .rd_mark(rd_mark),
      .rd_len(ctx_len[rd_stream]),
      .rd_edit(ctx_edit[rd_stream]),
      .rd_err(ctx_cut[rd_stream] || ctx_bad[rd_stream]),
      .rd_last_bytes(rd_mark ? MARK_BYTES : ctx_cut[rd_stream] ? FULL_BEAT : ctx_last_bytes[rd_stream]),
      .load_here(load_here),
      .data_rd_data(data_rd_data),
      .fi_rd_data(fi_rd_data),
      .r1_cross(r1_cross),
      .r1_follow(r1_follow),
      .bm_rd_valid(bm_rd_valid),
      .bm_rd(bm_rd),
      .bm_rd_mask(bm_rd_mask)
  );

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
      ctx_tracking[s] = (ctx_active[s] || hs_parked[s]) && ctx_ct[s] &&
          !(ctx_written[s] && (ctx_ended[s] || ctx_cut[s]));
      beat_hit[s] = ctx_tracking[s] && track_beat_valid && (ctx_entry[s] == track_beat_entry);
      end_hit[s] = ctx_tracking[s] && track_end_valid && (ctx_entry[s] == track_end_entry);
    end
  end

  wire [END_W-1:0] end_record = end_rd_data;
  wire end_err = end_record[END_W-1];
  wire [BW-1:0] end_beats = end_record[WTS_BEAT_BYTES_W+:BW];
  wire [WTS_BEAT_BYTES_W-1:0] end_last_bytes = end_record[WTS_BEAT_BYTES_W-1:0];

  // A restarted copy reads again the beats its held reads took
  reg [BW-1:0] restart_lead[0:NUM_STREAMS-1];

  always @(*) begin
    for (s = 0; s < NUM_STREAMS; s = s + 1) begin
      restart_lead[s] = {BW{1'b0}};
      if (hs_restart[s]) begin
        restart_lead[s][WTS_BM_HELD_COUNT_W-1:0] =
            hs_reads[s*WTS_BM_HELD_COUNT_W+:WTS_BM_HELD_COUNT_W];
      end
    end
  end

  // Update contexts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_active <= {NUM_STREAMS{1'b0}};
      ctx_ready <= {NUM_STREAMS{1'b0}};
      ctx_link_wait <= {NUM_STREAMS{1'b0}};
      ctx_link_defer <= {NUM_STREAMS{1'b0}};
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
            {{(BW - 1) {1'b0}}, rd_take[s]} + restart_lead[s];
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
          if (rd_defer) begin
            ctx_link_defer[s] <= 1'b1;
          end
        end
        if (beat_hit[s] && !track_beat_cut) begin
          ctx_link_defer[s] <= 1'b0;
        end
        if (rd_take[s] && rd_mark) begin
          ctx_link_defer[s] <= 1'b0;
        end
        if (r1_cross && r1_follow[s]) begin
          ctx_link_wait[s] <= 1'b0;
        end
        if (hs_abort_now[s]) begin
          ctx_active[s] <= 1'b0;
          ctx_link_defer[s] <= 1'b0;
        end
        // A held cut-through copy that has read its last beat reports the
        // read end when its dequeue takes it over
        if (hs_rend_now[s]) begin
          ctx_rend[s] <= 1'b1;
        end
        if (hs_restart[s]) begin
          ctx_active[s] <= 1'b1;
          ctx_ready[s] <= 1'b1;
          ctx_first[s] <= 1'b1;
          ctx_link_wait[s] <= 1'b0;
          ctx_link_defer[s] <= 1'b0;
        end
        if (op_open[s]) begin
          ctx_active[s] <= !port_rst_req[s/2];
          ctx_ready[s] <= 1'b1;
          ctx_first[s] <= 1'b1;
          ctx_link_wait[s] <= 1'b0;
          ctx_link_defer[s] <= 1'b0;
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
        ctx_active[load_sidx] <= !(pf_load && pf_park);
        ctx_ready[load_sidx] <= !load_ct || probe_hit;
        ctx_first[load_sidx] <= 1'b1;
        ctx_link_wait[load_sidx] <= 1'b0;
        ctx_link_defer[load_sidx] <= 1'b0;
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
      // Take the next cell of a deferred link from the writer
      if (beat_hit[s] && !track_beat_cut && (ctx_link_defer[s] || (rd_take[s] && rd_defer))) begin
        ctx_cell[s] <= track_beat_cell;
      end
      if (hs_restart[s]) begin
        ctx_cell[s]  <= hs_heads[s*CELL_W+:CELL_W];
        ctx_slot[s]  <= {WTS_BM_BEAT_IDX_W{1'b0}};
        ctx_cells[s] <= {FW{1'b0}};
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
        ctx_edit[s] <= op_edit[s*WTS_EDIT_W+:WTS_EDIT_W];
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
  assign ctx_busy = ctx_active | ctx_dropping | hs_live | hs_wait | hs_parked | hs_owed |
      hs_owed_next | ctx_rend;
  assign bm_pf_hold = hs_hold;

endmodule

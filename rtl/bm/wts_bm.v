// bm unit

module wts_bm (
    clk,
    rst_n,
    rx_beat_valid,
    rx_beat,
    frer_dec_valid,
    frer_dec,
    frer_end_valid,
    frer_end,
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
    tx_credit,
    tx_stream_busy,
    pre_tc_pmac,
    csr_port_ct_mode,
    csr_port_speed,
    csr_port_max_len,
    csr_port_pcp_map,
    csr_port_sched_tc,
    csr_port_cell_limit,
    csr_port_desc_limit,
    csr_class_cell_limit,
    csr_class_desc_limit,
    csr_class_max_sdu,
    csr_sched_cell_reserve,
    csr_sched_desc_reserve,
    csr_port_rst_req,
    csr_port_rst,
    bm_enq_valid,
    bm_enq_desc,
    bm_rd_valid,
    bm_rd,
    bm_rd_mask,
    bm_rd_ctx_free,
    bm_pf_hold,
    bm_pf_discard,
    bm_pf_busy,
    bm_drop_valid,
    bm_drop,
    bm_init_done,
    bm_port_flushed,
    bm_free_count,
    bm_used_count,
    bm_inflight_count
);

  parameter integer NUM_PORTS = 12;
  parameter integer NUM_CELLS = 8192;

  `include "wts_defs.vh"
  `include "wts_regs.vh"

  input wire clk;
  input wire rst_n;
  input wire rx_beat_valid;
  input wire [WTS_BEAT_W-1:0] rx_beat;
  input wire frer_dec_valid;
  input wire [WTS_DEC_W-1:0] frer_dec;
  input wire frer_end_valid;
  input wire [WTS_END_W-1:0] frer_end;
  input wire qm_deq_valid;
  input wire [WTS_STREAM_W-1:0] qm_deq_stream;
  input wire qm_deq_drop;
  input wire [WTS_DESC_W-1:0] qm_deq_desc;
  input wire qm_pf_valid;
  input wire [WTS_DESC_W-1:0] qm_pf_desc;
  input wire [NUM_PORTS * WTS_NUM_TC-1:0] qm_queue_busy;
  input wire [NUM_PORTS-1:0] tas_pf_valid;
  input wire [NUM_PORTS * WTS_TC_W-1:0] tas_pf_tc;
  input wire [NUM_PORTS-1:0] tas_pf_release;
  input wire [2 * NUM_PORTS-1:0] tx_credit;
  input wire [2 * NUM_PORTS-1:0] tx_stream_busy;
  input wire [NUM_PORTS * WTS_NUM_TC-1:0] pre_tc_pmac;
  input wire [NUM_PORTS-1:0] csr_port_ct_mode;
  input wire [NUM_PORTS * WTS_SPEED_W-1:0] csr_port_speed;
  input wire [NUM_PORTS * WTS_LEN_W-1:0] csr_port_max_len;
  input wire [NUM_PORTS * 24-1:0] csr_port_pcp_map;
  input wire [NUM_PORTS * WTS_NUM_TC-1:0] csr_port_sched_tc;
  input wire [NUM_PORTS * 14-1:0] csr_port_cell_limit;
  input wire [NUM_PORTS * 14-1:0] csr_port_desc_limit;
  input wire [NUM_PORTS * WTS_NUM_TC * 14-1:0] csr_class_cell_limit;
  input wire [NUM_PORTS * WTS_NUM_TC * 14-1:0] csr_class_desc_limit;
  input wire [NUM_PORTS * WTS_NUM_TC * WTS_LEN_W-1:0] csr_class_max_sdu;
  input wire [14-1:0] csr_sched_cell_reserve;
  input wire [14-1:0] csr_sched_desc_reserve;
  input wire [NUM_PORTS-1:0] csr_port_rst_req;
  input wire [NUM_PORTS-1:0] csr_port_rst;
  output wire bm_enq_valid;
  output wire [WTS_DESC_W-1:0] bm_enq_desc;
  output wire bm_rd_valid;
  output wire [WTS_RD_W-1:0] bm_rd;
  output wire [2 * NUM_PORTS-1:0] bm_rd_mask;
  output wire [2 * NUM_PORTS-1:0] bm_rd_ctx_free;
  output wire [2 * NUM_PORTS-1:0] bm_pf_hold;
  output wire [2 * NUM_PORTS-1:0] bm_pf_discard;
  output wire [NUM_PORTS-1:0] bm_pf_busy;
  output wire bm_drop_valid;
  output wire [WTS_DROPS_W-1:0] bm_drop;
  output wire bm_init_done;
  output wire [NUM_PORTS-1:0] bm_port_flushed;
  output wire [14-1:0] bm_free_count;
  output wire [14-1:0] bm_used_count;
  output wire [14-1:0] bm_inflight_count;

  `include "wts_bm.vh"

  localparam integer NUM_STREAMS = 2 * NUM_PORTS;
  localparam integer CELL_W = (NUM_CELLS > 1) ? $clog2(NUM_CELLS) : 1;
  localparam integer DATA_ADDR_W = CELL_W + WTS_BM_BEAT_IDX_W;
  localparam integer SHARE_W = WTS_BM_COPIES_W + 1;
  localparam integer FW = WTS_BM_FRAME_CELLS_W;
  localparam integer CW = WTS_BM_COUNT_W;

  localparam integer BW = WTS_BM_FRAME_BEATS_W;
  localparam integer SIDX_W = $clog2(NUM_STREAMS);
  localparam integer ENTRY_W = SIDX_W + WTS_BM_FRAME_PTR_W;
  localparam integer END_W = 1 + BW + WTS_BEAT_BYTES_W;

  // Fields of the records that bm does not use
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_inputs = ^{frer_dec, frer_end, qm_deq_desc};
  /* verilator lint_on UNUSEDSIGNAL */

  // Write side
  wire alloc_ready;
  wire [CELL_W-1:0] alloc_cell;
  wire alloc_take;
  wire data_wr_en;
  wire [DATA_ADDR_W-1:0] data_wr_addr;
  wire [WTS_BEAT_DATA_W-1:0] data_wr_data;
  wire link_wr_en;
  wire [CELL_W-1:0] link_wr_addr;
  wire [CELL_W-1:0] link_wr_data;
  wire [WTS_STREAM_W-1:0] lookup_stream;
  wire [CELL_W-1:0] lookup_head;
  wire lookup_cut;
  wire [FW-1:0] lookup_cells;
  wire retire_ready;
  wire retire_valid;
  wire [WTS_STREAM_W-1:0] retire_stream;
  wire [CELL_W-1:0] retire_head;
  wire [FW-1:0] retire_cells;
  wire retire_keep;
  wire retire_cut;
  wire retire_good;
  wire [WTS_REASON_W-1:0] retire_reason;
  wire [WTS_LEN_W-1:0] retire_len;
  wire retire_ct;
  wire [BW-1:0] retire_beats;
  wire [WTS_BEAT_BYTES_W-1:0] retire_last_bytes;
  wire [FW-1:0] ct_commit_cells;
  wire ct_alloc;

  // Writer progress seen by cut-through readers
  wire [WTS_STREAM_W-1:0] probe_stream;
  wire [CELL_W-1:0] probe_head;
  wire probe_hit;
  wire [ENTRY_W-1:0] probe_entry;
  wire [BW-1:0] probe_beats;
  wire probe_written;
  wire probe_cut;
  wire [WTS_BEAT_BYTES_W-1:0] probe_last_bytes;
  wire probe_ended;
  wire probe_good;
  wire track_beat_valid;
  wire [ENTRY_W-1:0] track_beat_entry;
  wire track_beat_last;
  wire track_beat_cut;
  wire [WTS_BEAT_BYTES_W-1:0] track_beat_bytes;
  wire [CELL_W-1:0] track_beat_cell;
  wire track_end_valid;
  wire [ENTRY_W-1:0] track_end_entry;
  wire track_end_good;
  // Overflow flags are observed by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire frame_overflow;
  wire walker_busy;
  wire drop_overflow;
  /* verilator lint_on UNUSEDSIGNAL */

  // Admission
  wire fi_wr_en;
  wire [CELL_W-1:0] fi_wr_addr;
  wire [WTS_FI_W-1:0] fi_wr_data;
  wire commit_valid;
  wire [WTS_STREAM_W-1:0] commit_stream;
  wire commit_keep;
  wire commit_ct;
  wire ct_full;
  wire [NUM_STREAMS-1:0] stored_pending;
  wire [CELL_W-1:0] commit_head;
  wire [NUM_PORTS-1:0] commit_mask;
  wire [NUM_PORTS*WTS_TC_W-1:0] commit_tc;
  wire [NUM_PORTS-1:0] commit_sched;
  wire [NUM_PORTS-1:0] commit_untag;
  wire [NUM_PORTS-1:0] commit_rtag_strip;
  wire [NUM_PORTS-1:0] commit_rtag_insert;
  wire [FW-1:0] commit_need;
  wire commit_pool;
  wire [WTS_BM_COPIES_W-1:0] commit_copies;
  wire dec_drop_valid;
  wire [WTS_PORT_W-1:0] dec_drop_port;
  wire [WTS_REASON_W-1:0] dec_drop_reason;
  wire dec_drop_next;
  wire copy_drop_valid;
  wire [NUM_PORTS-1:0] copy_drop_mask;
  wire [NUM_PORTS*WTS_BM_OUTCOME_W-1:0] copy_drop_outcome;
  wire [NUM_PORTS*WTS_TC_W-1:0] copy_drop_tc;
  wire [NUM_PORTS-1:0] port_empty;

  // Retirement and replication
  wire return_ready;
  wire return_valid;
  wire [CELL_W-1:0] return_head;
  wire [FW-1:0] return_cells;
  wire return_counted;
  wire settle_valid;
  wire [NUM_PORTS-1:0] settle_mask;
  wire [NUM_PORTS*WTS_TC_W-1:0] settle_tc;
  wire [NUM_PORTS-1:0] settle_sched;
  wire [FW-1:0] settle_cells;
  wire settle_desc;
  wire settle_pool;
  wire [FW-1:0] settle_pool_cells;
  wire enqueued_valid;
  wire [FW-1:0] enqueued_cells;
  wire retire_drop_valid;
  wire [WTS_PORT_W-1:0] retire_drop_port;
  wire [WTS_REASON_W-1:0] retire_drop_reason;

  // Read side
  wire read_share_rd_en;
  wire [CELL_W-1:0] read_share_rd_addr;
  wire [SHARE_W-1:0] read_share_rd_data;
  wire data_rd_en;
  wire [DATA_ADDR_W-1:0] data_rd_addr;
  wire [WTS_BEAT_DATA_W-1:0] data_rd_data;
  wire fi_rd_en;
  wire [CELL_W-1:0] fi_rd_addr;
  wire [WTS_FI_W-1:0] fi_rd_data;
  wire read_link_rd_en;
  wire [CELL_W-1:0] read_link_rd_addr;
  wire [CELL_W-1:0] read_link_rd_data;
  wire done_ready;
  wire done_valid;
  wire [CELL_W-1:0] done_cell;
  wire [WTS_BM_COPIES_W-1:0] done_copies;
  wire [WTS_BM_COPIES_W-1:0] done_num;
  wire done_pool;
  wire drop_job_valid;
  wire [CELL_W-1:0] drop_job_head;
  wire [FW-1:0] drop_job_cells;
  wire [WTS_STREAM_W-1:0] drop_job_stream;
  wire drop_job_done;
  wire [WTS_STREAM_W-1:0] drop_job_done_stream;
  wire deq_release_valid;
  wire [WTS_PORT_W-1:0] deq_release_port;
  wire [WTS_TC_W-1:0] deq_release_tc;
  wire deq_release_sched;
  wire [FW-1:0] deq_release_cells;
  wire [NUM_STREAMS-1:0] ctx_busy;
  wire deq_tx_counted;
  wire [NUM_STREAMS-1:0] read_ctx_free;
  wire [NUM_STREAMS-1:0] queue_drop_pending;
  wire end_rd_en;
  wire [CELL_W-1:0] end_rd_addr;
  wire [END_W-1:0] end_rd_data;
  wire read_end_valid;
  wire [WTS_PORT_W-1:0] read_end_port;
  wire [WTS_TC_W-1:0] read_end_tc;
  wire read_end_sched;
  wire [FW-1:0] read_end_cells;

  // Release
  wire walk_share_rd_en;
  wire [CELL_W-1:0] walk_share_rd_addr;
  wire [SHARE_W-1:0] walk_share_rd_data;
  wire walk_link_rd_en;
  wire [CELL_W-1:0] walk_link_rd_addr;
  wire [CELL_W-1:0] walk_link_rd_data;
  wire free_valid;
  wire [CELL_W-1:0] free_cell;
  wire free_direct;
  wire free_pool;

  wts_bm_free #(
      .NUM_CELLS(NUM_CELLS)
  ) u_free (
      .clk(clk),
      .rst_n(rst_n),
      .alloc_take(alloc_take),
      .alloc_ready(alloc_ready),
      .alloc_cell(alloc_cell),
      .free_valid(free_valid),
      .free_cell(free_cell),
      .free_count(bm_free_count)
  );

  wts_bm_write #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_CELLS(NUM_CELLS)
  ) u_write (
      .clk(clk),
      .rst_n(rst_n),
      .rx_beat_valid(rx_beat_valid),
      .rx_beat(rx_beat),
      .alloc_ready(alloc_ready),
      .alloc_cell(alloc_cell),
      .alloc_take(alloc_take),
      .data_wr_en(data_wr_en),
      .data_wr_addr(data_wr_addr),
      .data_wr_data(data_wr_data),
      .link_wr_en(link_wr_en),
      .link_wr_addr(link_wr_addr),
      .link_wr_data(link_wr_data),
      .lookup_valid(frer_dec_valid),
      .lookup_stream(lookup_stream),
      .lookup_head(lookup_head),
      .lookup_cut(lookup_cut),
      .lookup_cells(lookup_cells),
      .commit_valid(commit_valid),
      .commit_stream(commit_stream),
      .commit_keep(commit_keep),
      .commit_ct(commit_ct),
      .commit_need(commit_need),
      .ct_commit_cells(ct_commit_cells),
      .ct_alloc(ct_alloc),
      .probe_stream(probe_stream),
      .probe_head(probe_head),
      .probe_hit(probe_hit),
      .probe_entry(probe_entry),
      .probe_beats(probe_beats),
      .probe_written(probe_written),
      .probe_cut(probe_cut),
      .probe_last_bytes(probe_last_bytes),
      .probe_ended(probe_ended),
      .probe_good(probe_good),
      .track_beat_valid(track_beat_valid),
      .track_beat_entry(track_beat_entry),
      .track_beat_last(track_beat_last),
      .track_beat_cut(track_beat_cut),
      .track_beat_bytes(track_beat_bytes),
      .track_beat_cell(track_beat_cell),
      .track_end_valid(track_end_valid),
      .track_end_entry(track_end_entry),
      .track_end_good(track_end_good),
      .end_valid(frer_end_valid),
      .end_stream(frer_end[WTS_END_STREAM_LSB+:WTS_STREAM_W]),
      .end_good(frer_end[WTS_END_GOOD_LSB]),
      .end_reason(frer_end[WTS_END_REASON_LSB+:WTS_REASON_W]),
      .end_len(frer_end[WTS_END_LEN_LSB+:WTS_LEN_W]),
      .retire_ready(retire_ready && !dec_drop_next),
      .retire_valid(retire_valid),
      .retire_stream(retire_stream),
      .retire_head(retire_head),
      .retire_cells(retire_cells),
      .retire_keep(retire_keep),
      .retire_cut(retire_cut),
      .retire_good(retire_good),
      .retire_reason(retire_reason),
      .retire_len(retire_len),
      .retire_ct(retire_ct),
      .retire_beats(retire_beats),
      .retire_last_bytes(retire_last_bytes),
      .frame_overflow(frame_overflow)
  );

  wts_bm_admit #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_CELLS(NUM_CELLS)
  ) u_admit (
      .clk(clk),
      .rst_n(rst_n),
      .frer_dec_valid(frer_dec_valid),
      .frer_dec(frer_dec),
      .lookup_stream(lookup_stream),
      .lookup_head(lookup_head),
      .lookup_cut(lookup_cut),
      .lookup_cells(lookup_cells),
      .csr_port_ct_mode(csr_port_ct_mode),
      .csr_port_speed(csr_port_speed),
      .csr_port_max_len(csr_port_max_len),
      .csr_port_pcp_map(csr_port_pcp_map),
      .csr_port_sched_tc(csr_port_sched_tc),
      .csr_port_cell_limit(csr_port_cell_limit),
      .csr_port_desc_limit(csr_port_desc_limit),
      .csr_class_cell_limit(csr_class_cell_limit),
      .csr_class_desc_limit(csr_class_desc_limit),
      .csr_class_max_sdu(csr_class_max_sdu),
      .csr_sched_cell_reserve(csr_sched_cell_reserve),
      .csr_sched_desc_reserve(csr_sched_desc_reserve),
      .csr_port_rst(csr_port_rst),
      .fi_wr_en(fi_wr_en),
      .fi_wr_addr(fi_wr_addr),
      .fi_wr_data(fi_wr_data),
      .commit_valid(commit_valid),
      .commit_stream(commit_stream),
      .commit_keep(commit_keep),
      .commit_ct(commit_ct),
      .commit_head(commit_head),
      .commit_mask(commit_mask),
      .commit_tc(commit_tc),
      .commit_sched(commit_sched),
      .commit_untag(commit_untag),
      .commit_rtag_strip(commit_rtag_strip),
      .commit_rtag_insert(commit_rtag_insert),
      .commit_need(commit_need),
      .commit_pool(commit_pool),
      .commit_copies(commit_copies),
      .frame_drop_valid(dec_drop_valid),
      .frame_drop_port(dec_drop_port),
      .frame_drop_reason(dec_drop_reason),
      .frame_drop_next(dec_drop_next),
      .copy_drop_valid(copy_drop_valid),
      .copy_drop_mask(copy_drop_mask),
      .copy_drop_outcome(copy_drop_outcome),
      .copy_drop_tc(copy_drop_tc),
      .settle_valid(settle_valid),
      .settle_mask(settle_mask),
      .settle_tc(settle_tc),
      .settle_sched(settle_sched),
      .settle_cells(settle_cells),
      .settle_desc(settle_desc),
      .settle_pool(settle_pool),
      .settle_pool_cells(settle_pool_cells),
      .deq_valid(deq_release_valid),
      .deq_port(deq_release_port),
      .deq_tc(deq_release_tc),
      .deq_sched(deq_release_sched),
      .deq_cells(deq_release_cells),
      .read_end_valid(read_end_valid),
      .read_end_port(read_end_port),
      .read_end_tc(read_end_tc),
      .read_end_sched(read_end_sched),
      .read_end_cells(read_end_cells),
      .ct_full(ct_full),
      .stored_pending(stored_pending),
      .release_valid(free_valid && !free_direct),
      .release_pool(free_pool),
      .port_empty(port_empty)
  );

  wts_bm_repl #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_CELLS(NUM_CELLS)
  ) u_repl (
      .clk(clk),
      .rst_n(rst_n),
      .copy_wr_en(commit_valid && commit_keep),
      .copy_wr_addr(commit_head),
      .copy_wr_mask(commit_mask),
      .copy_wr_tc(commit_tc),
      .copy_wr_sched(commit_sched),
      .copy_wr_untag(commit_untag),
      .copy_wr_rtag_strip(commit_rtag_strip),
      .copy_wr_rtag_insert(commit_rtag_insert),
      .copy_wr_need(commit_need),
      .copy_wr_pool(commit_pool),
      .copy_wr_ct(commit_ct),
      .copy_wr_stream(commit_stream),
      .ct_full(ct_full),
      .stored_pending(stored_pending),
      .retire_valid(retire_valid && !dec_drop_next),
      .retire_ready(retire_ready),
      .retire_stream(retire_stream),
      .retire_head(retire_head),
      .retire_cells(retire_cells),
      .retire_keep(retire_keep),
      .retire_cut(retire_cut),
      .retire_good(retire_good),
      .retire_reason(retire_reason),
      .retire_len(retire_len),
      .retire_ct(retire_ct),
      .return_ready(return_ready),
      .return_valid(return_valid),
      .return_head(return_head),
      .return_cells(return_cells),
      .return_counted(return_counted),
      .settle_valid(settle_valid),
      .settle_mask(settle_mask),
      .settle_tc(settle_tc),
      .settle_sched(settle_sched),
      .settle_cells(settle_cells),
      .settle_desc(settle_desc),
      .settle_pool(settle_pool),
      .settle_pool_cells(settle_pool_cells),
      .enqueued_valid(enqueued_valid),
      .enqueued_cells(enqueued_cells),
      .frame_drop_valid(retire_drop_valid),
      .frame_drop_port(retire_drop_port),
      .frame_drop_reason(retire_drop_reason),
      .bm_enq_valid(bm_enq_valid),
      .bm_enq_desc(bm_enq_desc)
  );

  wts_bm_read #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_CELLS(NUM_CELLS)
  ) u_read (
      .clk(clk),
      .rst_n(rst_n),
      .qm_deq_valid(qm_deq_valid),
      .qm_deq_stream(qm_deq_stream),
      .qm_deq_drop(qm_deq_drop),
      .qm_deq_desc(qm_deq_desc),
      .qm_pf_valid(qm_pf_valid),
      .qm_pf_desc(qm_pf_desc),
      .qm_queue_busy(qm_queue_busy),
      .tas_pf_valid(tas_pf_valid),
      .tas_pf_tc(tas_pf_tc),
      .tas_pf_release(tas_pf_release),
      .open_valid(commit_valid && commit_keep && commit_ct),
      .open_stream(commit_stream),
      .open_head(commit_head),
      .open_mask(commit_mask),
      .open_tc(commit_tc),
      .open_sched(commit_sched),
      .open_untag(commit_untag),
      .open_rtag_strip(commit_rtag_strip),
      .open_rtag_insert(commit_rtag_insert),
      .open_copies(commit_copies),
      .open_pool(commit_pool),
      .pre_tc_pmac(pre_tc_pmac),
      .tx_stream_busy(tx_stream_busy),
      .port_rst_req(csr_port_rst_req),
      .port_rst(csr_port_rst),
      .tx_credit(tx_credit),
      .csr_port_speed(csr_port_speed),
      .share_rd_en(read_share_rd_en),
      .share_rd_addr(read_share_rd_addr),
      .share_rd_data(read_share_rd_data),
      .data_rd_en(data_rd_en),
      .data_rd_addr(data_rd_addr),
      .data_rd_data(data_rd_data),
      .fi_rd_en(fi_rd_en),
      .fi_rd_addr(fi_rd_addr),
      .fi_rd_data(fi_rd_data),
      .link_rd_en(read_link_rd_en),
      .link_rd_addr(read_link_rd_addr),
      .link_rd_data(read_link_rd_data),
      .end_rd_en(end_rd_en),
      .end_rd_addr(end_rd_addr),
      .end_rd_data(end_rd_data),
      .probe_stream(probe_stream),
      .probe_head(probe_head),
      .probe_hit(probe_hit),
      .probe_entry(probe_entry),
      .probe_beats(probe_beats),
      .probe_written(probe_written),
      .probe_cut(probe_cut),
      .probe_last_bytes(probe_last_bytes),
      .probe_ended(probe_ended),
      .probe_good(probe_good),
      .track_beat_valid(track_beat_valid),
      .track_beat_entry(track_beat_entry),
      .track_beat_last(track_beat_last),
      .track_beat_cut(track_beat_cut),
      .track_beat_bytes(track_beat_bytes),
      .track_beat_cell(track_beat_cell),
      .track_end_valid(track_end_valid),
      .track_end_entry(track_end_entry),
      .track_end_good(track_end_good),
      .done_ready(done_ready),
      .done_valid(done_valid),
      .done_cell(done_cell),
      .done_copies(done_copies),
      .done_num(done_num),
      .done_pool(done_pool),
      .drop_job_valid(drop_job_valid),
      .drop_job_head(drop_job_head),
      .drop_job_cells(drop_job_cells),
      .drop_job_stream(drop_job_stream),
      .drop_job_done(drop_job_done),
      .drop_job_done_stream(drop_job_done_stream),
      .deq_release_valid(deq_release_valid),
      .deq_release_port(deq_release_port),
      .deq_release_tc(deq_release_tc),
      .deq_release_sched(deq_release_sched),
      .deq_release_cells(deq_release_cells),
      .read_end_valid(read_end_valid),
      .read_end_port(read_end_port),
      .read_end_tc(read_end_tc),
      .read_end_sched(read_end_sched),
      .read_end_cells(read_end_cells),
      .bm_rd_valid(bm_rd_valid),
      .bm_rd(bm_rd),
      .bm_rd_mask(bm_rd_mask),
      .bm_rd_ctx_free(read_ctx_free),
      .ctx_busy(ctx_busy),
      .deq_tx_counted(deq_tx_counted),
      .bm_pf_hold(bm_pf_hold),
      .bm_pf_discard(bm_pf_discard),
      .bm_pf_busy(bm_pf_busy)
  );

  wts_bm_release #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_CELLS(NUM_CELLS)
  ) u_release (
      .clk(clk),
      .rst_n(rst_n),
      .init_done(bm_init_done),
      .done_valid(done_valid),
      .done_cell(done_cell),
      .done_copies(done_copies),
      .done_num(done_num),
      .done_pool(done_pool),
      .done_ready(done_ready),
      .drop_job_valid(drop_job_valid),
      .drop_job_head(drop_job_head),
      .drop_job_cells(drop_job_cells),
      .drop_job_stream(drop_job_stream),
      .drop_job_done(drop_job_done),
      .drop_job_done_stream(drop_job_done_stream),
      .return_valid(return_valid),
      .return_head(return_head),
      .return_cells(return_cells),
      .return_counted(return_counted),
      .return_ready(return_ready),
      .share_rd_en(walk_share_rd_en),
      .share_rd_addr(walk_share_rd_addr),
      .share_rd_data(walk_share_rd_data),
      .link_rd_en(walk_link_rd_en),
      .link_rd_addr(walk_link_rd_addr),
      .link_rd_data(walk_link_rd_data),
      .free_valid(free_valid),
      .free_cell(free_cell),
      .free_direct(free_direct),
      .free_pool(free_pool),
      .walker_busy(walker_busy)
  );

  // Drop events
  wire [WTS_PORT_W-1:0] deq_egress_port = qm_deq_desc[WTS_DESC_PORT_LSB+:WTS_PORT_W];
  reg deq_port_in_reset;
  integer p;

  always @(*) begin
    deq_port_in_reset = 1'b0;
    for (p = 0; p < NUM_PORTS; p = p + 1) begin
      if (deq_egress_port == p[WTS_PORT_W-1:0]) begin
        deq_port_in_reset = csr_port_rst[p];
      end
    end
  end

  wire [WTS_REASON_W-1:0] deq_drop_reason =
      deq_port_in_reset ? WTS_DROP_PORT_FLUSH : WTS_DROP_QUEUE_MAX_SDU;

  // Leave out the drop dequeue of a released prefetch, which wts_tx counts
  wts_bm_drop #(
      .NUM_PORTS(NUM_PORTS)
  ) u_drop (
      .clk(clk),
      .rst_n(rst_n),
      .copy_valid(copy_drop_valid),
      .copy_mask(copy_drop_mask),
      .copy_outcome(copy_drop_outcome),
      .copy_tc(copy_drop_tc),
      .decision_valid(dec_drop_valid),
      .decision_port(dec_drop_port),
      .decision_reason(dec_drop_reason),
      .retire_valid(retire_drop_valid),
      .retire_port(retire_drop_port),
      .retire_reason(retire_drop_reason),
      .queue_valid(qm_deq_valid && qm_deq_drop && !deq_tx_counted),
      .queue_stream(qm_deq_stream),
      .queue_reason(deq_drop_reason),
      .queue_tc(qm_deq_desc[WTS_DESC_TC_LSB+:WTS_TC_W]),
      .queue_pending(queue_drop_pending),
      .bm_drop_valid(bm_drop_valid),
      .bm_drop(bm_drop),
      .overflow(drop_overflow)
  );

  // Packet data
  wts_ram_1r1w #(
      .WIDTH(WTS_BEAT_DATA_W),
      .DEPTH(NUM_CELLS * WTS_BEATS_PER_CELL)
  ) u_data_ram (
      .clk(clk),
      .rd_en(data_rd_en),
      .rd_addr(data_rd_addr),
      .rd_data(data_rd_data),
      .wr_en(data_wr_en),
      .wr_addr(data_wr_addr),
      .wr_data(data_wr_data)
  );

  // Cell links, one copy per reader
  wts_ram_1r1w #(
      .WIDTH(CELL_W),
      .DEPTH(NUM_CELLS)
  ) u_read_link_ram (
      .clk(clk),
      .rd_en(read_link_rd_en),
      .rd_addr(read_link_rd_addr),
      .rd_data(read_link_rd_data),
      .wr_en(link_wr_en),
      .wr_addr(link_wr_addr),
      .wr_data(link_wr_data)
  );

  wts_ram_1r1w #(
      .WIDTH(CELL_W),
      .DEPTH(NUM_CELLS)
  ) u_walk_link_ram (
      .clk(clk),
      .rd_en(walk_link_rd_en),
      .rd_addr(walk_link_rd_addr),
      .rd_data(walk_link_rd_data),
      .wr_en(link_wr_en),
      .wr_addr(link_wr_addr),
      .wr_data(link_wr_data)
  );

  // Frame info at the head cell
  wts_ram_1r1w #(
      .WIDTH(WTS_FI_W),
      .DEPTH(NUM_CELLS)
  ) u_fi_ram (
      .clk(clk),
      .rd_en(fi_rd_en),
      .rd_addr(fi_rd_addr),
      .rd_data(fi_rd_data),
      .wr_en(fi_wr_en),
      .wr_addr(fi_wr_addr),
      .wr_data(fi_wr_data)
  );

  // Copy count and pool at the head cell, one copy per reader
  wts_ram_1r1w #(
      .WIDTH(SHARE_W),
      .DEPTH(NUM_CELLS)
  ) u_read_share_ram (
      .clk(clk),
      .rd_en(read_share_rd_en),
      .rd_addr(read_share_rd_addr),
      .rd_data(read_share_rd_data),
      .wr_en(commit_valid && commit_keep),
      .wr_addr(commit_head),
      .wr_data({commit_pool, commit_copies})
  );

  wts_ram_1r1w #(
      .WIDTH(SHARE_W),
      .DEPTH(NUM_CELLS)
  ) u_walk_share_ram (
      .clk(clk),
      .rd_en(walk_share_rd_en),
      .rd_addr(walk_share_rd_addr),
      .rd_data(walk_share_rd_data),
      .wr_en(commit_valid && commit_keep),
      .wr_addr(commit_head),
      .wr_data({commit_pool, commit_copies})
  );

  // Stored size and verdict at the head cell, for cut-through copies
  // dequeued after their frame retired
  wire retire_fire = retire_valid && retire_ready && !dec_drop_next;

  wts_ram_1r1w #(
      .WIDTH(END_W),
      .DEPTH(NUM_CELLS)
  ) u_end_ram (
      .clk(clk),
      .rd_en(end_rd_en),
      .rd_addr(end_rd_addr),
      .rd_data(end_rd_data),
      .wr_en(retire_fire),
      .wr_addr(retire_head),
      .wr_data({retire_cut || !retire_good, retire_beats, retire_last_bytes})
  );

  // Cell states
  reg [CW-1:0] used_count;
  reg [CW-1:0] inflight_count;
  reg [CW-1:0] to_used_q;
  wire [CW-1:0] enqueued_wide = {{(CW - FW) {1'b0}}, enqueued_cells};
  wire [CW-1:0] ct_commit_wide = {{(CW - FW) {1'b0}}, ct_commit_cells};
  wire [CW-1:0] to_used = (enqueued_valid ? enqueued_wide : {CW{1'b0}}) + ct_commit_wide +
      {{(CW - 1) {1'b0}}, ct_alloc};

  // Move cells from in flight to used one cycle after their enqueue or commit.
  // The admission result arrives late in the cycle, and the move leaves the
  // sum of the counts unchanged.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      to_used_q <= {CW{1'b0}};
      used_count <= {CW{1'b0}};
      inflight_count <= {CW{1'b0}};
    end else begin
      to_used_q <= to_used;
      used_count <= used_count + to_used_q - {{(CW - 1) {1'b0}}, free_valid && !free_direct};
      inflight_count <= inflight_count + {{(CW - 1) {1'b0}}, alloc_take} - to_used_q -
          {{(CW - 1) {1'b0}}, free_valid && free_direct};
    end
  end

  assign bm_used_count = used_count;
  assign bm_inflight_count = inflight_count;

  // Keep a stream busy until its queue drop event has left
  assign bm_rd_ctx_free = read_ctx_free & ~queue_drop_pending;

  // Port holds no copy
  genvar g;
  generate
    for (g = 0; g < NUM_PORTS; g = g + 1) begin : g_flushed
      assign bm_port_flushed[g] = port_empty[g] && !ctx_busy[2*g] && !ctx_busy[2*g+1] &&
          !queue_drop_pending[2*g] && !queue_drop_pending[2*g+1];
    end
  endgenerate

endmodule

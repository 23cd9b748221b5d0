// Buffer write side and frame contexts

module wts_bm_write (
    clk,
    rst_n,
    rx_beat_valid,
    rx_beat,
    alloc_ready,
    alloc_cell,
    alloc_take,
    data_wr_en,
    data_wr_addr,
    data_wr_data,
    link_wr_en,
    link_wr_addr,
    link_wr_data,
    lookup_valid,
    lookup_stream,
    lookup_head,
    lookup_cut,
    lookup_cells,
    commit_valid,
    commit_stream,
    commit_keep,
    commit_ct,
    commit_need,
    ct_commit_cells,
    ct_alloc,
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
    end_valid,
    end_stream,
    end_good,
    end_reason,
    end_len,
    retire_ready,
    retire_valid,
    retire_stream,
    retire_head,
    retire_cells,
    retire_keep,
    retire_cut,
    retire_good,
    retire_reason,
    retire_len,
    retire_ct,
    retire_beats,
    retire_last_bytes,
    frame_overflow
);

  parameter integer NUM_PORTS = 12;
  parameter integer NUM_CELLS = 8192;

  `include "wts_defs.vh"
  `include "wts_bm.vh"

  localparam integer NUM_STREAMS = 2 * NUM_PORTS;
  localparam integer CELL_W = (NUM_CELLS > 1) ? $clog2(NUM_CELLS) : 1;
  localparam integer DATA_ADDR_W = CELL_W + WTS_BM_BEAT_IDX_W;
  localparam integer DEPTH = WTS_BM_FRAME_FIFO_DEPTH;
  localparam integer ENTRIES = NUM_STREAMS * DEPTH;
  localparam integer SIDX_W = $clog2(NUM_STREAMS);
  localparam integer ENTRY_W = SIDX_W + WTS_BM_FRAME_PTR_W;
  localparam [WTS_BM_FRAME_FILL_W-1:0] FIFO_FULL = DEPTH[WTS_BM_FRAME_FILL_W-1:0];
  localparam integer BW = WTS_BM_FRAME_BEATS_W;
  localparam integer FW = WTS_BM_FRAME_CELLS_W;
  localparam [BW-1:0] ONE_BEAT = {{(BW - 1) {1'b0}}, 1'b1};
  localparam [WTS_BEAT_BYTES_W-1:0] FULL_BEAT = WTS_BEAT_BYTES[WTS_BEAT_BYTES_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire rx_beat_valid;
  input wire [WTS_BEAT_W-1:0] rx_beat;
  input wire alloc_ready;
  input wire [CELL_W-1:0] alloc_cell;
  output wire alloc_take;
  output wire data_wr_en;
  output wire [DATA_ADDR_W-1:0] data_wr_addr;
  output wire [WTS_BEAT_DATA_W-1:0] data_wr_data;
  output wire link_wr_en;
  output wire [CELL_W-1:0] link_wr_addr;
  output wire [CELL_W-1:0] link_wr_data;
  input wire lookup_valid;
  input wire [WTS_STREAM_W-1:0] lookup_stream;
  output wire [CELL_W-1:0] lookup_head;
  output wire lookup_cut;
  output wire [WTS_BM_FRAME_CELLS_W-1:0] lookup_cells;
  input wire commit_valid;
  input wire [WTS_STREAM_W-1:0] commit_stream;
  input wire commit_keep;
  input wire commit_ct;
  input wire [WTS_BM_FRAME_CELLS_W-1:0] commit_need;
  output wire [FW-1:0] ct_commit_cells;
  output wire ct_alloc;
  input wire [WTS_STREAM_W-1:0] probe_stream;
  input wire [CELL_W-1:0] probe_head;
  output reg probe_hit;
  output reg [ENTRY_W-1:0] probe_entry;
  output reg [BW-1:0] probe_beats;
  output reg probe_written;
  output reg probe_cut;
  output reg [WTS_BEAT_BYTES_W-1:0] probe_last_bytes;
  output reg probe_ended;
  output reg probe_good;
  output wire track_beat_valid;
  output wire [ENTRY_W-1:0] track_beat_entry;
  output wire track_beat_last;
  output wire track_beat_cut;
  output wire [WTS_BEAT_BYTES_W-1:0] track_beat_bytes;
  output wire [CELL_W-1:0] track_beat_cell;
  output wire track_end_valid;
  output wire [ENTRY_W-1:0] track_end_entry;
  output wire track_end_good;
  input wire end_valid;
  input wire [WTS_STREAM_W-1:0] end_stream;
  input wire end_good;
  input wire [WTS_REASON_W-1:0] end_reason;
  input wire [WTS_LEN_W-1:0] end_len;
  input wire retire_ready;
  output wire retire_valid;
  output wire [WTS_STREAM_W-1:0] retire_stream;
  output wire [CELL_W-1:0] retire_head;
  output wire [WTS_BM_FRAME_CELLS_W-1:0] retire_cells;
  output wire retire_keep;
  output wire retire_cut;
  output wire retire_good;
  output wire [WTS_REASON_W-1:0] retire_reason;
  output wire [WTS_LEN_W-1:0] retire_len;
  output wire retire_ct;
  output wire [BW-1:0] retire_beats;
  output wire [WTS_BEAT_BYTES_W-1:0] retire_last_bytes;
  output wire frame_overflow;

  // Write contexts
  reg [NUM_STREAMS-1:0] wr_discard;
  reg [CELL_W-1:0] wr_tail[0:NUM_STREAMS-1];
  reg [WTS_BM_BEAT_IDX_W-1:0] wr_beat_index[0:NUM_STREAMS-1];
  reg [WTS_BM_FRAME_PTR_W-1:0] wr_entry[0:NUM_STREAMS-1];

  // Frames awaiting decision and end record
  reg [CELL_W-1:0] ent_head[0:ENTRIES-1];
  reg [WTS_BM_FRAME_CELLS_W-1:0] ent_cells[0:ENTRIES-1];
  reg [WTS_BM_FRAME_CELLS_W-1:0] ent_need[0:ENTRIES-1];
  reg [ENTRIES-1:0] ent_written;
  reg [ENTRIES-1:0] ent_cut;
  reg [ENTRIES-1:0] ent_decided;
  reg [ENTRIES-1:0] ent_keep;
  reg [ENTRIES-1:0] ent_ended;
  reg [ENTRIES-1:0] ent_good;
  reg [WTS_REASON_W-1:0] ent_reason[0:ENTRIES-1];
  reg [WTS_LEN_W-1:0] ent_len[0:ENTRIES-1];
  reg [ENTRIES-1:0] ent_live;
  reg [ENTRIES-1:0] ent_ct;
  reg [BW-1:0] ent_beats[0:ENTRIES-1];
  reg [WTS_BEAT_BYTES_W-1:0] ent_last_bytes[0:ENTRIES-1];
  reg [WTS_BM_FRAME_PTR_W-1:0] fifo_wr_ptr[0:NUM_STREAMS-1];
  reg [WTS_BM_FRAME_PTR_W-1:0] fifo_dec_ptr[0:NUM_STREAMS-1];
  reg [WTS_BM_FRAME_PTR_W-1:0] fifo_lookup_ptr[0:NUM_STREAMS-1];
  reg [WTS_BM_FRAME_PTR_W-1:0] fifo_end_ptr[0:NUM_STREAMS-1];
  reg [WTS_BM_FRAME_PTR_W-1:0] fifo_ret_ptr[0:NUM_STREAMS-1];
  reg [WTS_BM_FRAME_FILL_W-1:0] fifo_fill[0:NUM_STREAMS-1];

  // Beat fields
  wire [WTS_STREAM_W-1:0] beat_stream = rx_beat[WTS_BEAT_STREAM_LSB+:WTS_STREAM_W];

  // Streams are numbered below NUM_STREAMS, so the upper bits are zero
  wire [SIDX_W-1:0] beat_sidx = beat_stream[SIDX_W-1:0];
  wire [SIDX_W-1:0] lookup_sidx = lookup_stream[SIDX_W-1:0];
  wire [SIDX_W-1:0] commit_sidx = commit_stream[SIDX_W-1:0];
  wire [SIDX_W-1:0] end_sidx = end_stream[SIDX_W-1:0];
  wire [SIDX_W-1:0] probe_sidx = probe_stream[SIDX_W-1:0];
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_stream_bits = ^{beat_stream, lookup_stream, commit_stream, end_stream, probe_stream};
  /* verilator lint_on UNUSEDSIGNAL */
  wire beat_first = rx_beat[WTS_BEAT_FIRST_LSB];
  wire beat_last = rx_beat[WTS_BEAT_LAST_LSB];
  wire [WTS_BEAT_BYTES_W-1:0] beat_bytes = rx_beat[WTS_BEAT_BYTES_LSB+:WTS_BEAT_BYTES_W];

  // Entry the beat belongs to
  wire [WTS_BM_FRAME_PTR_W-1:0] beat_ptr = beat_first ? fifo_wr_ptr[beat_sidx] : wr_entry[beat_sidx];
  wire [ENTRY_W-1:0] beat_entry = {beat_sidx, beat_ptr};

  // Drop the rest of a cut frame or of one with no copy left
  wire beat_discard = !beat_first &&
      (wr_discard[beat_sidx] || (ent_decided[beat_entry] && !ent_keep[beat_entry]));
  wire beat_new_cell = beat_first || (wr_beat_index[beat_sidx] == {WTS_BM_BEAT_IDX_W{1'b0}});
  wire beat_wants_cell = rx_beat_valid && !beat_discard && beat_new_cell;

  // Cut an admitted frame that would grow past its reservation, which only
  // happens when PORT_MAX_LEN was raised after its decision
  wire beat_over = !beat_first && ent_decided[beat_entry] && ent_keep[beat_entry] &&
      (ent_cells[beat_entry] >= ent_need[beat_entry]);
  wire beat_cut = beat_wants_cell && (!alloc_ready || beat_over);
  wire beat_store = rx_beat_valid && !beat_discard && (!beat_new_cell || (alloc_ready && !beat_over));
  wire [CELL_W-1:0] beat_cell = beat_new_cell ? alloc_cell : wr_tail[beat_sidx];
  wire [WTS_BM_BEAT_IDX_W-1:0] beat_slot =
      beat_new_cell ? {WTS_BM_BEAT_IDX_W{1'b0}} : wr_beat_index[beat_sidx];

  assign alloc_take = beat_wants_cell && alloc_ready && !beat_over;
  assign data_wr_en = beat_store;
  assign data_wr_addr = {beat_cell, beat_slot};
  assign data_wr_data = rx_beat[WTS_BEAT_DATA_LSB+:WTS_BEAT_DATA_W];

  // Chain the new cell behind the tail
  assign link_wr_en = alloc_take && !beat_first;
  assign link_wr_addr = wr_tail[beat_sidx];
  assign link_wr_data = alloc_cell;

  assign frame_overflow = rx_beat_valid && beat_first && (fifo_fill[beat_sidx] == FIFO_FULL);

  // Decision lookup, ahead of the commit of the previous decision
  wire [ENTRY_W-1:0] lookup_entry = {lookup_sidx, fifo_lookup_ptr[lookup_sidx]};
  assign lookup_head  = ent_head[lookup_entry];
  assign lookup_cut   = ent_cut[lookup_entry];
  assign lookup_cells = ent_cells[lookup_entry];

  wire [ENTRY_W-1:0] commit_entry = {commit_sidx, fifo_dec_ptr[commit_sidx]};
  wire [ENTRY_W-1:0] end_entry = {end_sidx, fifo_end_ptr[end_sidx]};

  // Frames ready to retire
  reg [NUM_STREAMS-1:0] retire_request;
  integer s;

  always @(*) begin
    for (s = 0; s < NUM_STREAMS; s = s + 1) begin
      retire_request[s] = (fifo_fill[s] != {WTS_BM_FRAME_FILL_W{1'b0}}) &&
          ent_decided[{s[SIDX_W-1:0], fifo_ret_ptr[s]}] &&
          ent_ended[{s[SIDX_W-1:0], fifo_ret_ptr[s]}] &&
          ent_written[{s[SIDX_W-1:0], fifo_ret_ptr[s]}];
    end
  end

  wire [NUM_STREAMS-1:0] retire_grant;
  wire [SIDX_W-1:0] retire_index;

  wts_rr_arb #(
      .N(NUM_STREAMS)
  ) u_retire_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(retire_request),
      .advance(retire_ready),
      .grant(retire_grant),
      .grant_index(retire_index)
  );

  wire [ENTRY_W-1:0] retire_entry = {retire_index, fifo_ret_ptr[retire_index]};
  wire retire_fire = retire_ready && (|retire_request);

  assign retire_valid = |retire_request;
  generate
    if (SIDX_W < WTS_STREAM_W) begin : g_stream_pad
      assign retire_stream = {{(WTS_STREAM_W - SIDX_W) {1'b0}}, retire_index};
    end else begin : g_stream
      assign retire_stream = retire_index;
    end
  endgenerate
  assign retire_head = ent_head[retire_entry];
  assign retire_cells = ent_cells[retire_entry];
  assign retire_keep = ent_keep[retire_entry];
  assign retire_cut = ent_cut[retire_entry];
  assign retire_good = ent_good[retire_entry];
  assign retire_reason = ent_reason[retire_entry];
  assign retire_len = ent_len[retire_entry];
  assign retire_ct = ent_ct[retire_entry];
  assign retire_beats = ent_beats[retire_entry];
  assign retire_last_bytes = ent_cut[retire_entry] ? FULL_BEAT : ent_last_bytes[retire_entry];

  // Writer progress for cut-through readers
  assign track_beat_valid = rx_beat_valid && (beat_store || beat_cut);
  assign track_beat_entry = beat_entry;
  assign track_beat_last = beat_last;
  assign track_beat_cut = beat_cut;
  assign track_beat_bytes = beat_bytes;
  assign track_beat_cell = beat_cell;
  assign track_end_valid = end_valid;
  assign track_end_entry = end_entry;
  assign track_end_good = end_good;

  // Cells of a cut-through frame count as used from its commit on
  wire commit_ct_now = commit_valid && commit_ct;

  assign ct_commit_cells = commit_ct_now ? ent_cells[commit_entry] : {FW{1'b0}};
  assign ct_alloc = alloc_take && !beat_first &&
      (ent_ct[beat_entry] || (commit_ct_now && commit_entry == beat_entry));

  // Find a dequeued cut-through frame among the live frames of its stream,
  // with this cycle's beat and end record already applied
  reg [ENTRY_W-1:0] probe_candidate;
  integer j;

  always @(*) begin
    probe_hit = 1'b0;
    probe_entry = {ENTRY_W{1'b0}};
    probe_candidate = {ENTRY_W{1'b0}};
    for (j = 0; j < DEPTH; j = j + 1) begin
      probe_candidate = {probe_sidx, j[WTS_BM_FRAME_PTR_W-1:0]};
      if (ent_live[probe_candidate] && ent_head[probe_candidate] == probe_head) begin
        probe_hit   = 1'b1;
        probe_entry = probe_candidate;
      end
    end

    probe_beats = ent_beats[probe_entry];
    probe_written = ent_written[probe_entry] || ent_cut[probe_entry];
    probe_cut = ent_cut[probe_entry];
    probe_last_bytes = ent_last_bytes[probe_entry];
    probe_ended = ent_ended[probe_entry];
    probe_good = ent_good[probe_entry];
    if (track_beat_valid && beat_entry == probe_entry) begin
      if (beat_store) begin
        probe_beats = probe_beats + ONE_BEAT;
      end
      if (beat_cut) begin
        probe_written = 1'b1;
        probe_cut = 1'b1;
      end else if (beat_last) begin
        probe_written = 1'b1;
        probe_last_bytes = beat_bytes;
      end
    end
    if (end_valid && end_entry == probe_entry) begin
      probe_ended = 1'b1;
      probe_good  = end_good;
    end
  end

  // Advance write contexts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_discard <= {NUM_STREAMS{1'b0}};
      for (s = 0; s < NUM_STREAMS; s = s + 1) begin
        wr_beat_index[s] <= {WTS_BM_BEAT_IDX_W{1'b0}};
        wr_entry[s] <= {WTS_BM_FRAME_PTR_W{1'b0}};
      end
    end else if (rx_beat_valid) begin
      wr_discard[beat_sidx] <= beat_discard || beat_cut;
      wr_entry[beat_sidx]   <= beat_ptr;
      if (beat_store) begin
        wr_beat_index[beat_sidx] <= beat_slot + 1'b1;
      end
      if (beat_last) begin
        wr_beat_index[beat_sidx] <= {WTS_BM_BEAT_IDX_W{1'b0}};
      end
    end
  end

  always @(posedge clk) begin
    if (alloc_take) begin
      wr_tail[beat_sidx] <= alloc_cell;
    end
  end

  // Record frame progress, decisions and end records
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ent_written <= {ENTRIES{1'b0}};
      ent_cut <= {ENTRIES{1'b0}};
      ent_decided <= {ENTRIES{1'b0}};
      ent_keep <= {ENTRIES{1'b0}};
      ent_ended <= {ENTRIES{1'b0}};
      ent_good <= {ENTRIES{1'b0}};
      ent_live <= {ENTRIES{1'b0}};
      ent_ct <= {ENTRIES{1'b0}};
    end else begin
      if (retire_fire) begin
        ent_live[retire_entry] <= 1'b0;
      end
      if (rx_beat_valid) begin
        if (beat_first) begin
          ent_written[beat_entry] <= beat_last;
          ent_cut[beat_entry] <= beat_cut;
          ent_decided[beat_entry] <= 1'b0;
          ent_ended[beat_entry] <= 1'b0;
          ent_live[beat_entry] <= 1'b1;
          ent_ct[beat_entry] <= 1'b0;
        end else begin
          if (beat_last) begin
            ent_written[beat_entry] <= 1'b1;
          end
          if (beat_cut) begin
            ent_cut[beat_entry] <= 1'b1;
          end
        end
      end
      if (commit_valid) begin
        ent_decided[commit_entry] <= 1'b1;
        ent_keep[commit_entry] <= commit_keep;
        ent_ct[commit_entry] <= commit_ct;
      end
      if (end_valid) begin
        ent_ended[end_entry] <= 1'b1;
        ent_good[end_entry]  <= end_good;
      end
    end
  end

  always @(posedge clk) begin
    if (rx_beat_valid && beat_first) begin
      ent_head[beat_entry]  <= alloc_cell;
      ent_cells[beat_entry] <= {{(WTS_BM_FRAME_CELLS_W - 1) {1'b0}}, alloc_take};
    end else if (alloc_take) begin
      ent_cells[beat_entry] <= ent_cells[beat_entry] + 1'b1;
    end
    if (commit_valid) begin
      ent_need[commit_entry] <= commit_need;
    end
    if (end_valid) begin
      ent_reason[end_entry] <= end_reason;
      ent_len[end_entry] <= end_len;
    end
    if (rx_beat_valid && beat_first) begin
      ent_beats[beat_entry] <= beat_store ? ONE_BEAT : {BW{1'b0}};
    end else if (beat_store) begin
      ent_beats[beat_entry] <= ent_beats[beat_entry] + ONE_BEAT;
    end
    if (beat_store && beat_last) begin
      ent_last_bytes[beat_entry] <= beat_bytes;
    end
  end

  // Move the FIFO pointers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (s = 0; s < NUM_STREAMS; s = s + 1) begin
        fifo_wr_ptr[s] <= {WTS_BM_FRAME_PTR_W{1'b0}};
        fifo_dec_ptr[s] <= {WTS_BM_FRAME_PTR_W{1'b0}};
        fifo_lookup_ptr[s] <= {WTS_BM_FRAME_PTR_W{1'b0}};
        fifo_end_ptr[s] <= {WTS_BM_FRAME_PTR_W{1'b0}};
        fifo_ret_ptr[s] <= {WTS_BM_FRAME_PTR_W{1'b0}};
        fifo_fill[s] <= {WTS_BM_FRAME_FILL_W{1'b0}};
      end
    end else begin
      for (s = 0; s < NUM_STREAMS; s = s + 1) begin
        if (rx_beat_valid && beat_first && beat_sidx == s[SIDX_W-1:0]) begin
          fifo_wr_ptr[s] <= fifo_wr_ptr[s] + 1'b1;
        end
        if (lookup_valid && lookup_sidx == s[SIDX_W-1:0]) begin
          fifo_lookup_ptr[s] <= fifo_lookup_ptr[s] + 1'b1;
        end
        if (commit_valid && commit_sidx == s[SIDX_W-1:0]) begin
          fifo_dec_ptr[s] <= fifo_dec_ptr[s] + 1'b1;
        end
        if (end_valid && end_sidx == s[SIDX_W-1:0]) begin
          fifo_end_ptr[s] <= fifo_end_ptr[s] + 1'b1;
        end
        if (retire_fire && retire_grant[s]) begin
          fifo_ret_ptr[s] <= fifo_ret_ptr[s] + 1'b1;
        end
        fifo_fill[s] <= fifo_fill[s] +
            {{(WTS_BM_FRAME_FILL_W - 1) {1'b0}}, rx_beat_valid && beat_first && beat_sidx == s[SIDX_W-1:0]} -
            {{(WTS_BM_FRAME_FILL_W - 1) {1'b0}}, retire_fire && retire_grant[s]};
      end
    end
  end

endmodule

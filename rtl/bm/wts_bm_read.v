// Buffer read side

module wts_bm_read (
    clk,
    rst_n,
    qm_deq_valid,
    qm_deq_stream,
    qm_deq_drop,
    qm_deq_desc,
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
    done_ready,
    done_valid,
    done_cell,
    done_copies,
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
    bm_rd_valid,
    bm_rd,
    bm_rd_ctx_free,
    ctx_busy
);

  parameter integer NUM_PORTS = 12;
  parameter integer NUM_CELLS = 8192;

  `include "wts_defs.vh"
  `include "wts_bm.vh"

  localparam integer NUM_STREAMS = 2 * NUM_PORTS;
  localparam integer CELL_W = (NUM_CELLS > 1) ? $clog2(NUM_CELLS) : 1;
  localparam integer DATA_ADDR_W = CELL_W + WTS_BM_BEAT_IDX_W;
  localparam integer SHARE_W = WTS_BM_COPIES_W + 1;
  localparam integer BW = WTS_BM_FRAME_BEATS_W;
  localparam integer CREDIT_W = 4;
  localparam integer SIDX_W = $clog2(NUM_STREAMS);
  localparam [CREDIT_W-1:0] CREDITS_RESET = WTS_TX_CREDITS[CREDIT_W-1:0];
  localparam [WTS_BM_BEAT_IDX_W-1:0] LAST_SLOT = {WTS_BM_BEAT_IDX_W{1'b1}};
  localparam [BW-1:0] ONE_BEAT = {{(BW - 1) {1'b0}}, 1'b1};

  input wire clk;
  input wire rst_n;
  input wire qm_deq_valid;
  input wire [WTS_STREAM_W-1:0] qm_deq_stream;
  input wire qm_deq_drop;
  input wire [WTS_DESC_W-1:0] qm_deq_desc;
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
  input wire done_ready;
  output wire done_valid;
  output wire [CELL_W-1:0] done_cell;
  output wire [WTS_BM_COPIES_W-1:0] done_copies;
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
  output wire bm_rd_valid;
  output wire [WTS_RD_W-1:0] bm_rd;
  output wire [NUM_STREAMS-1:0] bm_rd_ctx_free;
  output wire [NUM_STREAMS-1:0] ctx_busy;

  // Read contexts
  reg [NUM_STREAMS-1:0] ctx_active;
  reg [NUM_STREAMS-1:0] ctx_ready;
  reg [NUM_STREAMS-1:0] ctx_link_wait;
  reg [NUM_STREAMS-1:0] ctx_first;
  reg [NUM_STREAMS-1:0] ctx_dropping;
  reg [NUM_STREAMS-1:0] ctx_pool;
  reg [CELL_W-1:0] ctx_cell[0:NUM_STREAMS-1];
  reg [WTS_BM_BEAT_IDX_W-1:0] ctx_slot[0:NUM_STREAMS-1];
  reg [BW-1:0] ctx_beats_left[0:NUM_STREAMS-1];
  reg [WTS_LEN_W-1:0] ctx_len[0:NUM_STREAMS-1];
  reg [WTS_EDIT_W-1:0] ctx_edit[0:NUM_STREAMS-1];
  reg [WTS_BM_COPIES_W-1:0] ctx_copies[0:NUM_STREAMS-1];
  reg [CREDIT_W-1:0] ctx_credits[0:NUM_STREAMS-1];

  // Decode the dequeued copy
  wire [WTS_LEN_W-1:0] deq_len = qm_deq_desc[WTS_DESC_LEN_LSB+:WTS_LEN_W];
  wire [CELL_W-1:0] deq_head = qm_deq_desc[WTS_DESC_HEAD_LSB+:CELL_W];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [WTS_LEN_W:0] deq_beat_round = {1'b0, deq_len} + {{(WTS_LEN_W + 1 - WTS_BM_BEAT_SHIFT) {1'b0}}, {WTS_BM_BEAT_SHIFT{1'b1}}};
  wire [WTS_LEN_W:0] deq_cell_round = {1'b0, deq_len} + {{(WTS_LEN_W + 1 - WTS_BM_CELL_SHIFT) {1'b0}}, {WTS_BM_CELL_SHIFT{1'b1}}};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [BW-1:0] deq_beats = deq_beat_round[WTS_LEN_W:WTS_BM_BEAT_SHIFT];
  wire [WTS_BM_FRAME_CELLS_W-1:0] deq_cells = deq_cell_round[WTS_LEN_W:WTS_BM_CELL_SHIFT];
  wire deq_read = qm_deq_valid && !qm_deq_drop;

  // Streams are numbered below NUM_STREAMS, so the upper bits are zero
  wire [SIDX_W-1:0] deq_sidx = qm_deq_stream[SIDX_W-1:0];
  wire [SIDX_W-1:0] done_sidx = drop_job_done_stream[SIDX_W-1:0];
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_stream_bits = ^{qm_deq_stream, drop_job_done_stream};
  /* verilator lint_on UNUSEDSIGNAL */

  assign share_rd_en = deq_read;
  assign share_rd_addr = deq_head;

  assign drop_job_valid = qm_deq_valid && qm_deq_drop;
  assign drop_job_head = deq_head;
  assign drop_job_cells = deq_cells;
  assign drop_job_stream = qm_deq_stream;

  assign deq_release_valid = qm_deq_valid;
  assign deq_release_port = qm_deq_desc[WTS_DESC_PORT_LSB+:WTS_PORT_W];
  assign deq_release_tc = qm_deq_desc[WTS_DESC_TC_LSB+:WTS_TC_W];
  assign deq_release_sched = qm_deq_desc[WTS_DESC_SCHED_LSB];
  assign deq_release_cells = deq_cells;

  // Pick a context, urgent ones first
  reg [NUM_STREAMS-1:0] rd_eligible;
  reg [NUM_STREAMS-1:0] rd_urgent;
  reg [CREDIT_W-1:0] rd_level;
  reg [WTS_SPEED_W-1:0] rd_speed;
  integer s;

  always @(*) begin
    rd_level = {CREDIT_W{1'b0}};
    rd_speed = {WTS_SPEED_W{1'b0}};
    for (s = 0; s < NUM_STREAMS; s = s + 1) begin
      rd_level = CREDITS_RESET - ctx_credits[s];
      rd_speed = csr_port_speed[(s/2)*WTS_SPEED_W+:WTS_SPEED_W];
      rd_eligible[s] = ctx_active[s] && ctx_ready[s] && !ctx_link_wait[s] &&
          (ctx_credits[s] != {CREDIT_W{1'b0}}) && done_ready;
      rd_urgent[s] = rd_eligible[s] && (rd_level <= {{(CREDIT_W - WTS_SPEED_W) {1'b0}}, rd_speed});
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
  wire rd_last = (ctx_beats_left[rd_stream] == ONE_BEAT);
  wire rd_cross = (rd_slot == LAST_SLOT) && !rd_last;
  wire rd_first = ctx_first[rd_stream];

  assign data_rd_en = rd_fire;
  assign data_rd_addr = {rd_cell, rd_slot};
  assign fi_rd_en = rd_fire && rd_first;
  assign fi_rd_addr = rd_cell;
  assign link_rd_en = rd_fire && rd_cross;
  assign link_rd_addr = rd_cell;

  // Count the cell once its last beat is read
  assign done_valid = rd_fire && ((rd_slot == LAST_SLOT) || rd_last);
  assign done_cell = rd_cell;
  assign done_copies = ctx_copies[rd_stream];
  assign done_pool = ctx_pool[rd_stream];

  // Beat in flight
  reg r1_valid;
  reg [SIDX_W-1:0] r1_stream;
  reg r1_first;
  reg r1_last;
  reg r1_cross;
  reg [WTS_LEN_W-1:0] r1_len;
  reg [WTS_EDIT_W-1:0] r1_edit;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r1_valid <= 1'b0;
      r1_cross <= 1'b0;
    end else begin
      r1_valid <= rd_fire;
      r1_cross <= rd_fire && rd_cross;
    end
  end

  always @(posedge clk) begin
    if (rd_fire) begin
      r1_stream <= rd_stream;
      r1_first <= rd_first;
      r1_last <= rd_last;
      r1_len <= ctx_len[rd_stream];
      r1_edit <= ctx_edit[rd_stream];
    end
  end

  // Remember which context waits for its share record
  reg deq_r1_valid;
  reg [SIDX_W-1:0] deq_r1_stream;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deq_r1_valid  <= 1'b0;
      deq_r1_stream <= {SIDX_W{1'b0}};
    end else begin
      deq_r1_valid  <= deq_read;
      deq_r1_stream <= deq_sidx;
    end
  end

  // Update contexts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_active <= {NUM_STREAMS{1'b0}};
      ctx_ready <= {NUM_STREAMS{1'b0}};
      ctx_link_wait <= {NUM_STREAMS{1'b0}};
      ctx_first <= {NUM_STREAMS{1'b0}};
      ctx_dropping <= {NUM_STREAMS{1'b0}};
      for (s = 0; s < NUM_STREAMS; s = s + 1) begin
        ctx_credits[s] <= CREDITS_RESET;
      end
    end else begin
      for (s = 0; s < NUM_STREAMS; s = s + 1) begin
        ctx_credits[s] <= ctx_credits[s] - {{(CREDIT_W - 1) {1'b0}}, rd_fire && rd_grant[s]} +
            {{(CREDIT_W - 1) {1'b0}}, tx_credit[s]};
      end
      if (rd_fire) begin
        ctx_first[rd_stream] <= 1'b0;
        if (rd_last) begin
          ctx_active[rd_stream] <= 1'b0;
        end
        if (rd_cross) begin
          ctx_link_wait[rd_stream] <= 1'b1;
        end
      end
      if (r1_cross) begin
        ctx_link_wait[r1_stream] <= 1'b0;
      end
      if (deq_r1_valid) begin
        ctx_ready[deq_r1_stream] <= 1'b1;
      end
      if (deq_read) begin
        ctx_active[deq_sidx] <= 1'b1;
        ctx_ready[deq_sidx] <= 1'b0;
        ctx_first[deq_sidx] <= 1'b1;
        ctx_link_wait[deq_sidx] <= 1'b0;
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
    if (rd_fire) begin
      ctx_slot[rd_stream] <= rd_slot + 1'b1;
      ctx_beats_left[rd_stream] <= ctx_beats_left[rd_stream] - ONE_BEAT;
    end
    if (r1_cross) begin
      ctx_cell[r1_stream] <= link_rd_data;
    end
    if (deq_r1_valid) begin
      ctx_copies[deq_r1_stream] <= share_rd_data[WTS_BM_COPIES_W-1:0];
      ctx_pool[deq_r1_stream]   <= share_rd_data[WTS_BM_COPIES_W];
    end
    if (deq_read) begin
      ctx_cell[deq_sidx] <= deq_head;
      ctx_slot[deq_sidx] <= {WTS_BM_BEAT_IDX_W{1'b0}};
      ctx_beats_left[deq_sidx] <= deq_beats;
      ctx_len[deq_sidx] <= deq_len;
      ctx_edit[deq_sidx] <= {
        qm_deq_desc[WTS_DESC_RTAG_INSERT_LSB],
        qm_deq_desc[WTS_DESC_RTAG_STRIP_LSB],
        qm_deq_desc[WTS_DESC_UNTAG_LSB]
      };
    end
  end

  assign bm_rd_ctx_free = ~(ctx_active | ctx_dropping);
  assign ctx_busy = ctx_active | ctx_dropping;

  // Present the beat with the frame info on the first one
  wire [WTS_BEAT_BYTES_W-1:0] r1_tail_bytes =
      (r1_len[WTS_BM_BEAT_SHIFT-1:0] == {WTS_BM_BEAT_SHIFT{1'b0}}) ?
      WTS_BEAT_BYTES[WTS_BEAT_BYTES_W-1:0] :
      {{(WTS_BEAT_BYTES_W - WTS_BM_BEAT_SHIFT) {1'b0}}, r1_len[WTS_BM_BEAT_SHIFT-1:0]};
  wire [WTS_BEAT_BYTES_W-1:0] r1_bytes = r1_last ? r1_tail_bytes : WTS_BEAT_BYTES[WTS_BEAT_BYTES_W-1:0];

  wire [WTS_STREAM_W-1:0] r1_stream_number;

  generate
    if (SIDX_W < WTS_STREAM_W) begin : g_stream_pad
      assign r1_stream_number = {{(WTS_STREAM_W - SIDX_W) {1'b0}}, r1_stream};
    end else begin : g_stream
      assign r1_stream_number = r1_stream;
    end
  endgenerate

  assign bm_rd_valid = r1_valid;
  assign bm_rd = {
    fi_rd_data, r1_len, r1_edit, 1'b0, r1_bytes, r1_last, r1_first, r1_stream_number, data_rd_data
  };

endmodule

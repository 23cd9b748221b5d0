// Frame retirement and copy replication

module wts_bm_repl (
    clk,
    rst_n,
    copy_wr_en,
    copy_wr_addr,
    copy_wr_mask,
    copy_wr_tc,
    copy_wr_sched,
    copy_wr_untag,
    copy_wr_rtag_strip,
    copy_wr_rtag_insert,
    copy_wr_need,
    copy_wr_pool,
    copy_wr_ct,
    copy_wr_stream,
    ct_full,
    stored_pending,
    retire_valid,
    retire_ready,
    retire_stream,
    retire_head,
    retire_cells,
    retire_keep,
    retire_cut,
    retire_good,
    retire_reason,
    retire_len,
    retire_ct,
    return_ready,
    return_valid,
    return_head,
    return_cells,
    return_counted,
    settle_valid,
    settle_mask,
    settle_tc,
    settle_sched,
    settle_cells,
    settle_desc,
    settle_pool,
    settle_pool_cells,
    enqueued_valid,
    enqueued_cells,
    frame_drop_valid,
    frame_drop_port,
    frame_drop_reason,
    bm_enq_valid,
    bm_enq_desc
);

  parameter integer NUM_PORTS = 12;
  parameter integer NUM_CELLS = 8192;

  `include "wts_defs.vh"
  `include "wts_bm.vh"

  localparam integer CELL_W = (NUM_CELLS > 1) ? $clog2(NUM_CELLS) : 1;
  localparam integer FW = WTS_BM_FRAME_CELLS_W;
  localparam integer TCS_W = NUM_PORTS * WTS_TC_W;
  localparam integer COPY_W = 1 + FW + 5 * NUM_PORTS + TCS_W;
  localparam integer JOB_W = CELL_W + WTS_LEN_W + WTS_STREAM_W + 4 * NUM_PORTS + TCS_W;
  localparam integer REPL_COUNT_W = $clog2(WTS_BM_REPL_DEPTH + 1);
  localparam integer CT_JOB_W = CELL_W + WTS_STREAM_W + 5 * NUM_PORTS + TCS_W;
  localparam integer CT_COUNT_W = $clog2(WTS_BM_CT_DEPTH + 1);
  localparam integer NUM_STREAMS = 2 * NUM_PORTS;
  localparam integer SIDX_W = $clog2(NUM_STREAMS);
  localparam integer PW = WTS_BM_PENDING_W;

  input wire clk;
  input wire rst_n;
  input wire copy_wr_en;
  input wire [CELL_W-1:0] copy_wr_addr;
  input wire [NUM_PORTS-1:0] copy_wr_mask;
  input wire [TCS_W-1:0] copy_wr_tc;
  input wire [NUM_PORTS-1:0] copy_wr_sched;
  input wire [NUM_PORTS-1:0] copy_wr_untag;
  input wire [NUM_PORTS-1:0] copy_wr_rtag_strip;
  input wire [NUM_PORTS-1:0] copy_wr_rtag_insert;
  input wire [FW-1:0] copy_wr_need;
  input wire copy_wr_pool;
  input wire copy_wr_ct;
  input wire [WTS_STREAM_W-1:0] copy_wr_stream;
  output wire ct_full;
  output wire [NUM_STREAMS-1:0] stored_pending;
  input wire retire_valid;
  output wire retire_ready;
  input wire [WTS_STREAM_W-1:0] retire_stream;
  input wire [CELL_W-1:0] retire_head;
  input wire [FW-1:0] retire_cells;
  input wire retire_keep;
  input wire retire_cut;
  input wire retire_good;
  input wire [WTS_REASON_W-1:0] retire_reason;
  input wire [WTS_LEN_W-1:0] retire_len;
  input wire retire_ct;
  input wire return_ready;
  output wire return_valid;
  output wire [CELL_W-1:0] return_head;
  output wire [FW-1:0] return_cells;
  output wire return_counted;
  output wire settle_valid;
  output wire [NUM_PORTS-1:0] settle_mask;
  output wire [TCS_W-1:0] settle_tc;
  output wire [NUM_PORTS-1:0] settle_sched;
  output wire [FW-1:0] settle_cells;
  output wire settle_desc;
  output wire settle_pool;
  output wire [FW-1:0] settle_pool_cells;
  output wire enqueued_valid;
  output wire [FW-1:0] enqueued_cells;
  output wire frame_drop_valid;
  output wire [WTS_PORT_W-1:0] frame_drop_port;
  output wire [WTS_REASON_W-1:0] frame_drop_reason;
  output reg bm_enq_valid;
  output reg [WTS_DESC_W-1:0] bm_enq_desc;

  // Per-copy record at the head cell
  wire [COPY_W-1:0] copy_rd_data;
  wire retire_fire = retire_valid && return_ready;

  assign retire_ready = return_ready;

  wts_ram_1r1w #(
      .WIDTH(COPY_W),
      .DEPTH(NUM_CELLS)
  ) u_copy_ram (
      .clk(clk),
      .rd_en(retire_fire),
      .rd_addr(retire_head),
      .rd_data(copy_rd_data),
      .wr_en(copy_wr_en),
      .wr_addr(copy_wr_addr),
      .wr_data({
        copy_wr_pool,
        copy_wr_need,
        copy_wr_rtag_insert,
        copy_wr_rtag_strip,
        copy_wr_untag,
        copy_wr_sched,
        copy_wr_mask,
        copy_wr_tc
      })
  );

  // Retiring frame
  reg t1_valid;
  reg [WTS_STREAM_W-1:0] t1_stream;
  reg [CELL_W-1:0] t1_head;
  reg [FW-1:0] t1_cells;
  reg t1_keep;
  reg t1_cut;
  reg t1_good;
  reg [WTS_REASON_W-1:0] t1_reason;
  reg [WTS_LEN_W-1:0] t1_len;
  reg t1_ct;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t1_valid <= 1'b0;
    end else begin
      t1_valid <= retire_fire;
    end
  end

  always @(posedge clk) begin
    if (retire_fire) begin
      t1_stream <= retire_stream;
      t1_head <= retire_head;
      t1_cells <= retire_cells;
      t1_keep <= retire_keep;
      t1_cut <= retire_cut;
      t1_good <= retire_good;
      t1_reason <= retire_reason;
      t1_len <= retire_len;
      t1_ct <= retire_ct;
    end
  end

  wire [TCS_W-1:0] t1_tc = copy_rd_data[0+:TCS_W];
  wire [NUM_PORTS-1:0] t1_mask = copy_rd_data[TCS_W+:NUM_PORTS];
  wire [NUM_PORTS-1:0] t1_sched = copy_rd_data[TCS_W+NUM_PORTS+:NUM_PORTS];
  wire [NUM_PORTS-1:0] t1_untag = copy_rd_data[TCS_W+2*NUM_PORTS+:NUM_PORTS];
  wire [NUM_PORTS-1:0] t1_rtag_strip = copy_rd_data[TCS_W+3*NUM_PORTS+:NUM_PORTS];
  wire [NUM_PORTS-1:0] t1_rtag_insert = copy_rd_data[TCS_W+4*NUM_PORTS+:NUM_PORTS];
  wire [FW-1:0] t1_need = copy_rd_data[TCS_W+5*NUM_PORTS+:FW];
  wire t1_pool = copy_rd_data[COPY_W-1];

  // Replication FIFOs, scheduled and bulk
  wire sched_full;
  wire sched_empty;
  wire [JOB_W-1:0] sched_job;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [REPL_COUNT_W-1:0] sched_count;
  wire [REPL_COUNT_W-1:0] bulk_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire sched_pop;
  wire bulk_full;
  wire bulk_empty;
  wire [JOB_W-1:0] bulk_job;
  wire bulk_pop;

  wire [NUM_PORTS-1:0] t1_sched_mask = t1_mask & t1_sched;
  wire [NUM_PORTS-1:0] t1_bulk_mask = t1_mask & ~t1_sched;
  wire t1_room = !((|t1_sched_mask) && sched_full) && !((|t1_bulk_mask) && bulk_full);
  wire t1_live = t1_valid && t1_keep && !t1_cut && t1_good && !t1_ct;
  wire t1_enqueue = t1_live && t1_room;
  wire t1_refuse = t1_valid && t1_keep && !t1_ct && !t1_enqueue;

  // A cut-through frame was enqueued at its decision, so its copies own the
  // cells whatever the end record says
  wire t1_ct_frame = t1_valid && t1_keep && t1_ct;
  wire t1_ct_bad = t1_ct_frame && (t1_cut || !t1_good);
  wire t1_sched_push = t1_enqueue && (|t1_sched_mask);
  wire t1_bulk_push = t1_enqueue && (|t1_bulk_mask);

  wire [JOB_W-1:0] t1_job_common = {
    t1_tc, t1_rtag_insert, t1_rtag_strip, t1_untag, {NUM_PORTS{1'b0}}, t1_stream, t1_len, t1_head
  };
  localparam integer JOB_MASK_LSB = CELL_W + WTS_LEN_W + WTS_STREAM_W;

  wts_fifo #(
      .WIDTH(JOB_W),
      .DEPTH(WTS_BM_REPL_DEPTH)
  ) u_sched_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(t1_sched_push),
      .push_data(t1_job_common | ({{(JOB_W - NUM_PORTS) {1'b0}}, t1_sched_mask} << JOB_MASK_LSB)),
      .full(sched_full),
      .pop(sched_pop),
      .pop_data(sched_job),
      .empty(sched_empty),
      .count(sched_count)
  );

  wts_fifo #(
      .WIDTH(JOB_W),
      .DEPTH(WTS_BM_REPL_DEPTH)
  ) u_bulk_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(t1_bulk_push),
      .push_data(t1_job_common | ({{(JOB_W - NUM_PORTS) {1'b0}}, t1_bulk_mask} << JOB_MASK_LSB)),
      .full(bulk_full),
      .pop(bulk_pop),
      .pop_data(bulk_job),
      .empty(bulk_empty),
      .count(bulk_count)
  );

  // Return cells of frames that are not enqueued. A cut-through frame goes
  // to the walker as its last copy instead of being returned.
  assign return_valid = t1_valid && !t1_enqueue && (t1_cells != {FW{1'b0}});
  assign return_head = t1_head;
  assign return_cells = t1_cells;
  assign return_counted = t1_ct_frame;

  // Settle the reservation to the stored size, or release it
  wire [FW-1:0] t1_excess = t1_need - t1_cells;

  assign settle_valid = t1_valid && t1_keep;
  assign settle_mask = t1_mask;
  assign settle_tc = t1_tc;
  assign settle_sched = t1_sched;
  wire t1_settled = t1_enqueue || t1_ct_frame;

  assign settle_cells = t1_settled ? t1_excess : t1_need;
  assign settle_desc = !t1_settled;
  assign settle_pool = t1_pool;
  assign settle_pool_cells = t1_settled ? t1_excess : t1_need;

  assign enqueued_valid = t1_enqueue;
  assign enqueued_cells = t1_cells;

  assign frame_drop_valid = t1_refuse || t1_ct_bad;
  assign frame_drop_port = t1_stream[WTS_STREAM_W-1:1];
  assign frame_drop_reason = t1_cut ? WTS_DROP_BUFFER_FULL :
      (!t1_good ? t1_reason : WTS_DROP_REPL_FULL);

  // Cut-through jobs, pushed at the commit
  wire ct_empty;
  wire [CT_JOB_W-1:0] ct_job;
  wire ct_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CT_COUNT_W-1:0] ct_count;
  /* verilator lint_on UNUSEDSIGNAL */

  wts_fifo #(
      .WIDTH(CT_JOB_W),
      .DEPTH(WTS_BM_CT_DEPTH)
  ) u_ct_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(copy_wr_en && copy_wr_ct),
      .push_data({
        copy_wr_tc,
        copy_wr_sched,
        copy_wr_rtag_insert,
        copy_wr_rtag_strip,
        copy_wr_untag,
        copy_wr_mask,
        copy_wr_stream,
        copy_wr_addr
      }),
      .full(ct_full),
      .pop(ct_pop),
      .pop_data(ct_job),
      .empty(ct_empty),
      .count(ct_count)
  );

  localparam integer CT_MASK_LSB = CELL_W + WTS_STREAM_W;

  // Emit one copy per cycle, cut-through first, then scheduled jobs
  reg ct_started;
  reg [NUM_PORTS-1:0] ct_left;
  reg sched_started;
  reg [NUM_PORTS-1:0] sched_left;
  reg bulk_started;
  reg [NUM_PORTS-1:0] bulk_left;

  wire use_ct = !ct_empty;
  wire use_sched = !use_ct && !sched_empty;
  wire use_bulk = !use_ct && sched_empty && !bulk_empty;
  wire emit_valid = use_ct || use_sched || use_bulk;
  // The mask field is taken from the chosen FIFO directly
  /* verilator lint_off UNUSEDSIGNAL */
  wire [JOB_W-1:0] stored_job = use_sched ? sched_job : bulk_job;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [NUM_PORTS-1:0] emit_mask = use_ct ? (ct_started ? ct_left : ct_job[CT_MASK_LSB+:NUM_PORTS]) :
      use_sched ? (sched_started ? sched_left : sched_job[JOB_MASK_LSB+:NUM_PORTS]) :
      (bulk_started ? bulk_left : bulk_job[JOB_MASK_LSB+:NUM_PORTS]);
  wire [NUM_PORTS-1:0] emit_low = emit_mask & (~emit_mask + 1'b1);
  wire [NUM_PORTS-1:0] emit_rest = emit_mask & ~emit_low;
  wire emit_last = (emit_rest == {NUM_PORTS{1'b0}});

  assign ct_pop = use_ct && emit_last;
  assign sched_pop = use_sched && emit_last;
  assign bulk_pop = use_bulk && emit_last;

  reg [WTS_PORT_W-1:0] emit_port;
  integer p;

  always @(*) begin
    emit_port = {WTS_PORT_W{1'b0}};
    for (p = 0; p < NUM_PORTS; p = p + 1) begin
      if (emit_low[p]) begin
        emit_port = p[WTS_PORT_W-1:0];
      end
    end
  end

  // Fields of the chosen job
  wire [CELL_W-1:0] emit_head = use_ct ? ct_job[0+:CELL_W] : stored_job[0+:CELL_W];
  wire [WTS_LEN_W-1:0] emit_len = use_ct ? {WTS_LEN_W{1'b0}} : stored_job[CELL_W+:WTS_LEN_W];
  wire [WTS_STREAM_W-1:0] emit_stream = use_ct ? ct_job[CELL_W+:WTS_STREAM_W] :
      stored_job[CELL_W+WTS_LEN_W+:WTS_STREAM_W];
  wire [NUM_PORTS-1:0] emit_untag = use_ct ? ct_job[CT_MASK_LSB+NUM_PORTS+:NUM_PORTS] :
      stored_job[JOB_MASK_LSB+NUM_PORTS+:NUM_PORTS];
  wire [NUM_PORTS-1:0] emit_rtag_strip = use_ct ? ct_job[CT_MASK_LSB+2*NUM_PORTS+:NUM_PORTS] :
      stored_job[JOB_MASK_LSB+2*NUM_PORTS+:NUM_PORTS];
  wire [NUM_PORTS-1:0] emit_rtag_insert = use_ct ? ct_job[CT_MASK_LSB+3*NUM_PORTS+:NUM_PORTS] :
      stored_job[JOB_MASK_LSB+3*NUM_PORTS+:NUM_PORTS];
  wire [NUM_PORTS-1:0] emit_ct_sched = ct_job[CT_MASK_LSB+4*NUM_PORTS+:NUM_PORTS];
  wire [TCS_W-1:0] emit_tcs = use_ct ? ct_job[CT_MASK_LSB+5*NUM_PORTS+:TCS_W] :
      stored_job[JOB_MASK_LSB+4*NUM_PORTS+:TCS_W];

  // Build the descriptor
  reg [WTS_DESC_W-1:0] emit_desc;
  always @(*) begin
    emit_desc = {WTS_DESC_W{1'b0}};
    emit_desc[WTS_DESC_PORT_LSB+:WTS_PORT_W] = emit_port;
    emit_desc[WTS_DESC_TC_LSB+:WTS_TC_W] = emit_tcs[emit_port*WTS_TC_W+:WTS_TC_W];
    emit_desc[WTS_DESC_HEAD_LSB+:CELL_W] = emit_head;
    emit_desc[WTS_DESC_LEN_LSB+:WTS_LEN_W] = emit_len;
    emit_desc[WTS_DESC_CT_LSB] = use_ct;
    emit_desc[WTS_DESC_STREAM_LSB+:WTS_STREAM_W] = emit_stream;
    emit_desc[WTS_DESC_UNTAG_LSB] = |(emit_untag & emit_low);
    emit_desc[WTS_DESC_RTAG_STRIP_LSB] = |(emit_rtag_strip & emit_low);
    emit_desc[WTS_DESC_RTAG_INSERT_LSB] = |(emit_rtag_insert & emit_low);
    emit_desc[WTS_DESC_SCHED_LSB] = use_ct ? |(emit_ct_sched & emit_low) : use_sched;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ct_started <= 1'b0;
      sched_started <= 1'b0;
      bulk_started <= 1'b0;
      bm_enq_valid <= 1'b0;
    end else begin
      bm_enq_valid <= emit_valid;
      if (use_ct) begin
        ct_started <= !emit_last;
      end
      if (use_sched) begin
        sched_started <= !emit_last;
      end
      if (use_bulk) begin
        bulk_started <= !emit_last;
      end
    end
  end

  always @(posedge clk) begin
    if (use_ct) begin
      ct_left <= emit_rest;
    end
    if (use_sched) begin
      sched_left <= emit_rest;
    end
    if (use_bulk) begin
      bulk_left <= emit_rest;
    end
    if (emit_valid) begin
      bm_enq_desc <= emit_desc;
    end
  end

  // Count stored frames of each stream from commit until their last copy is
  // enqueued or they are released. A cut-through frame of a stream with such
  // a frame is stored too, so it never overtakes an older copy of its stream.
  reg [PW-1:0] pending_count[0:NUM_STREAMS-1];
  wire [SIDX_W-1:0] commit_sidx = copy_wr_stream[SIDX_W-1:0];
  wire [SIDX_W-1:0] t1_sidx = t1_stream[SIDX_W-1:0];
  wire [SIDX_W-1:0] pop_sidx = emit_stream[SIDX_W-1:0];
  wire stored_pop = sched_pop || bulk_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_stream_bits = ^{copy_wr_stream, t1_stream, emit_stream};
  /* verilator lint_on UNUSEDSIGNAL */
  integer s;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (s = 0; s < NUM_STREAMS; s = s + 1) begin
        pending_count[s] <= {PW{1'b0}};
      end
    end else begin
      for (s = 0; s < NUM_STREAMS; s = s + 1) begin
        pending_count[s] <= pending_count[s] +
            {{(PW - 1) {1'b0}}, copy_wr_en && !copy_wr_ct && commit_sidx == s[SIDX_W-1:0]} +
            {{(PW - 1) {1'b0}}, t1_sched_push && t1_sidx == s[SIDX_W-1:0]} +
            {{(PW - 1) {1'b0}}, t1_bulk_push && t1_sidx == s[SIDX_W-1:0]} -
            {{(PW - 1) {1'b0}}, t1_valid && t1_keep && !t1_ct && t1_sidx == s[SIDX_W-1:0]} -
            {{(PW - 1) {1'b0}}, stored_pop && pop_sidx == s[SIDX_W-1:0]};
      end
    end
  end

  genvar g;
  generate
    for (g = 0; g < NUM_STREAMS; g = g + 1) begin : g_pending
      assign stored_pending[g] = (pending_count[g] != {PW{1'b0}});
    end
  endgenerate

endmodule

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
    return_ready,
    return_valid,
    return_head,
    return_cells,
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
  input wire return_ready;
  output wire return_valid;
  output wire [CELL_W-1:0] return_head;
  output wire [FW-1:0] return_cells;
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
  wire t1_live = t1_valid && t1_keep && !t1_cut && t1_good;
  wire t1_enqueue = t1_live && t1_room;
  wire t1_refuse = t1_valid && t1_keep && !t1_enqueue;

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
      .push(t1_enqueue && (|t1_sched_mask)),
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
      .push(t1_enqueue && (|t1_bulk_mask)),
      .push_data(t1_job_common | ({{(JOB_W - NUM_PORTS) {1'b0}}, t1_bulk_mask} << JOB_MASK_LSB)),
      .full(bulk_full),
      .pop(bulk_pop),
      .pop_data(bulk_job),
      .empty(bulk_empty),
      .count(bulk_count)
  );

  // Return cells of frames that are not enqueued
  assign return_valid = t1_valid && !t1_enqueue && (t1_cells != {FW{1'b0}});
  assign return_head  = t1_head;
  assign return_cells = t1_cells;

  // Settle the reservation to the stored size, or release it
  wire [FW-1:0] t1_excess = t1_need - t1_cells;

  assign settle_valid = t1_valid && t1_keep;
  assign settle_mask = t1_mask;
  assign settle_tc = t1_tc;
  assign settle_sched = t1_sched;
  assign settle_cells = t1_enqueue ? t1_excess : t1_need;
  assign settle_desc = !t1_enqueue;
  assign settle_pool = t1_pool;
  assign settle_pool_cells = t1_enqueue ? t1_excess : t1_need;

  assign enqueued_valid = t1_enqueue;
  assign enqueued_cells = t1_cells;

  assign frame_drop_valid = t1_refuse;
  assign frame_drop_port = t1_stream[WTS_STREAM_W-1:1];
  assign frame_drop_reason = t1_cut ? WTS_DROP_BUFFER_FULL :
      (!t1_good ? t1_reason : WTS_DROP_REPL_FULL);

  // Emit one copy per cycle, scheduled jobs first
  reg sched_started;
  reg [NUM_PORTS-1:0] sched_left;
  reg bulk_started;
  reg [NUM_PORTS-1:0] bulk_left;

  wire use_sched = !sched_empty;
  wire emit_valid = !sched_empty || !bulk_empty;
  // The mask field is taken from the chosen FIFO directly
  /* verilator lint_off UNUSEDSIGNAL */
  wire [JOB_W-1:0] emit_job = use_sched ? sched_job : bulk_job;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [NUM_PORTS-1:0] emit_mask = use_sched ?
      (sched_started ? sched_left : sched_job[JOB_MASK_LSB+:NUM_PORTS]) :
      (bulk_started ? bulk_left : bulk_job[JOB_MASK_LSB+:NUM_PORTS]);
  wire [NUM_PORTS-1:0] emit_low = emit_mask & (~emit_mask + 1'b1);
  wire [NUM_PORTS-1:0] emit_rest = emit_mask & ~emit_low;
  wire emit_last = (emit_rest == {NUM_PORTS{1'b0}});

  assign sched_pop = emit_valid && use_sched && emit_last;
  assign bulk_pop  = emit_valid && !use_sched && emit_last;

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

  wire [CELL_W-1:0] emit_head = emit_job[0+:CELL_W];
  wire [WTS_LEN_W-1:0] emit_len = emit_job[CELL_W+:WTS_LEN_W];
  wire [WTS_STREAM_W-1:0] emit_stream = emit_job[CELL_W+WTS_LEN_W+:WTS_STREAM_W];
  wire [NUM_PORTS-1:0] emit_untag = emit_job[JOB_MASK_LSB+NUM_PORTS+:NUM_PORTS];
  wire [NUM_PORTS-1:0] emit_rtag_strip = emit_job[JOB_MASK_LSB+2*NUM_PORTS+:NUM_PORTS];
  wire [NUM_PORTS-1:0] emit_rtag_insert = emit_job[JOB_MASK_LSB+3*NUM_PORTS+:NUM_PORTS];
  wire [TCS_W-1:0] emit_tcs = emit_job[JOB_MASK_LSB+4*NUM_PORTS+:TCS_W];

  // Build the descriptor
  reg [WTS_DESC_W-1:0] emit_desc;
  always @(*) begin
    emit_desc = {WTS_DESC_W{1'b0}};
    emit_desc[WTS_DESC_PORT_LSB+:WTS_PORT_W] = emit_port;
    emit_desc[WTS_DESC_TC_LSB+:WTS_TC_W] = emit_tcs[emit_port*WTS_TC_W+:WTS_TC_W];
    emit_desc[WTS_DESC_HEAD_LSB+:CELL_W] = emit_head;
    emit_desc[WTS_DESC_LEN_LSB+:WTS_LEN_W] = emit_len;
    emit_desc[WTS_DESC_CT_LSB] = 1'b0;
    emit_desc[WTS_DESC_STREAM_LSB+:WTS_STREAM_W] = emit_stream;
    emit_desc[WTS_DESC_UNTAG_LSB] = |(emit_untag & emit_low);
    emit_desc[WTS_DESC_RTAG_STRIP_LSB] = |(emit_rtag_strip & emit_low);
    emit_desc[WTS_DESC_RTAG_INSERT_LSB] = |(emit_rtag_insert & emit_low);
    emit_desc[WTS_DESC_SCHED_LSB] = use_sched;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_started <= 1'b0;
      bulk_started  <= 1'b0;
      bm_enq_valid  <= 1'b0;
    end else begin
      bm_enq_valid <= emit_valid;
      if (emit_valid && use_sched) begin
        sched_started <= !emit_last;
      end
      if (emit_valid && !use_sched) begin
        bulk_started <= !emit_last;
      end
    end
  end

  always @(posedge clk) begin
    if (emit_valid && use_sched) begin
      sched_left <= emit_rest;
    end
    if (emit_valid && !use_sched) begin
      bulk_left <= emit_rest;
    end
    if (emit_valid) begin
      bm_enq_desc <= emit_desc;
    end
  end

endmodule

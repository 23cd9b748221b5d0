// Buffer manager definitions

// Occupancy counters
localparam integer WTS_BM_COUNT_W = 14;
localparam integer WTS_BM_FRAME_CELLS_W = 5;
localparam integer WTS_BM_COPIES_W = 4;
localparam integer WTS_BM_HEADROOM_CELLS = 3;

// Cell and beat geometry
localparam integer WTS_BM_CELL_SHIFT = 7;
localparam integer WTS_BM_BEAT_SHIFT = 5;
localparam integer WTS_BM_BEAT_IDX_W = 2;
localparam integer WTS_BM_FRAME_BEATS_W = 7;

// Queue depths
localparam integer WTS_BM_FRAME_FIFO_DEPTH = 4;
localparam integer WTS_BM_FRAME_PTR_W = 2;
localparam integer WTS_BM_FRAME_FILL_W = 3;
localparam integer WTS_BM_REPL_DEPTH = 8;
localparam integer WTS_BM_DONE_DEPTH = 8;
localparam integer WTS_BM_RETURN_DEPTH = 4;

// Frame pools
localparam WTS_BM_POOL_BULK = 1'b0;
localparam WTS_BM_POOL_SCHED = 1'b1;

// Per-copy admission outcome
localparam integer WTS_BM_OUTCOME_W = 2;
localparam [1:0] WTS_BM_OUTCOME_ADMIT = 2'd0;
localparam [1:0] WTS_BM_OUTCOME_FLUSH = 2'd1;
localparam [1:0] WTS_BM_OUTCOME_CELLS = 2'd2;
localparam [1:0] WTS_BM_OUTCOME_DESC = 2'd3;

// Cut-through jobs waiting for the enqueue port, and stored frames of a
// stream not yet fully enqueued
localparam integer WTS_BM_CT_DEPTH = 4;
localparam integer WTS_BM_PENDING_W = 5;

// Beats an express prefetch reads ahead of its gate event: the four output
// beats of the start rule of wts_tx (WTS_TX_START_BEATS), and one more for a
// frame whose edits remove bytes, whose first read beat gives no output beat
localparam integer WTS_BM_PF_BEATS = 5;

// Width of the count of held reads, up to WTS_TX_CREDITS beats
localparam integer WTS_BM_HELD_COUNT_W = 4;

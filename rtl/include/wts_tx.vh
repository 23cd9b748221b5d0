// Egress unit definitions

// Header offsets and tag values
localparam integer WTS_TX_TAG_OFFSET = 12;
localparam integer WTS_TX_TAG_BYTES = 4;
localparam integer WTS_TX_RTAG_BYTES = 6;
localparam [15:0] WTS_TX_TPID_CTAG = 16'h8100;
localparam [15:0] WTS_TX_TPID_STAG = 16'h88A8;

// Edit deltas and byte offsets
localparam integer WTS_TX_DELTA_W = 6;
localparam integer WTS_TX_SHIFT_W = 5;
localparam integer WTS_TX_EDGE_W = 7;
localparam integer WTS_TX_INDEX_W = 2;
localparam [5:0] WTS_TX_DELTA_TAG_ADD = 6'd4;
localparam [5:0] WTS_TX_DELTA_TAG_REMOVE = 6'd60;
localparam [5:0] WTS_TX_DELTA_RTAG_ADD = 6'd6;
localparam [5:0] WTS_TX_DELTA_RTAG_REMOVE = 6'd58;

// Output FIFO entry: one beat of the edited frame
localparam integer WTS_TXQ_DATA_LSB = 0;
localparam integer WTS_TXQ_BYTES_LSB = 256;
localparam integer WTS_TXQ_FIRST_LSB = 262;
localparam integer WTS_TXQ_LAST_LSB = 263;
localparam integer WTS_TXQ_ERR_LSB = 264;
localparam integer WTS_TXQ_CREDITS_LSB = 265;
localparam integer WTS_TXQ_CREDITS_W = 2;
localparam integer WTS_TXQ_W = 267;

// Output FIFO sizing and the start rule, in output beats
localparam integer WTS_TX_FIFO_DEPTH = 12;
localparam integer WTS_TX_FIFO_PTR_W = 4;
localparam integer WTS_TX_FIFO_COUNT_W = 4;
localparam integer WTS_TX_START_BEATS = 4;
localparam integer WTS_TX_CREDIT_COUNT_W = 4;

// Padding of short frames, which always falls in the second beat
localparam integer WTS_TX_MIN_LEN = 60;
localparam integer WTS_TX_PAD_LAST_BYTES = WTS_TX_MIN_LEN - WTS_BEAT_BYTES;

// Gearbox
localparam integer WTS_TX_WORDS_PER_BEAT = 4;
localparam integer WTS_TX_WORD_INDEX_W = 2;
localparam integer WTS_TX_WORD_COUNT_W = 4;
localparam [1:0] WTS_TXG_IDLE = 2'd0;
localparam [1:0] WTS_TXG_SEND = 2'd1;
localparam [1:0] WTS_TXG_DRAIN = 2'd2;

// Word that ends a frame early: one zero byte with the error marker
localparam [7:0] WTS_TX_END_KEEP = 8'h01;
localparam [3:0] WTS_TX_END_COUNT = 4'd1;

// Transmit statistics queue per stream
localparam integer WTS_TX_STATQ_DEPTH = 4;
localparam integer WTS_TX_STATQ_W = WTS_LEN_W + 1;

// Buffer read beat path

module wts_bm_read_beat (
    clk,
    rst_n,
    rd_fire,
    rd_stream,
    rd_take,
    rd_first,
    rd_last,
    rd_cross,
    rd_silent,
    rd_mark,
    rd_len,
    rd_edit,
    rd_err,
    rd_last_bytes,
    load_here,
    data_rd_data,
    fi_rd_data,
    r1_cross,
    r1_follow,
    bm_rd_valid,
    bm_rd,
    bm_rd_mask
);

  parameter integer NUM_PORTS = 12;

  `include "wts_defs.vh"

  localparam integer NUM_STREAMS = 2 * NUM_PORTS;
  localparam integer SIDX_W = $clog2(NUM_STREAMS);
  localparam [WTS_BEAT_BYTES_W-1:0] FULL_BEAT = WTS_BEAT_BYTES[WTS_BEAT_BYTES_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire rd_fire;
  input wire [SIDX_W-1:0] rd_stream;
  input wire [NUM_STREAMS-1:0] rd_take;
  input wire rd_first;
  input wire rd_last;
  input wire rd_cross;
  input wire rd_silent;
  input wire rd_mark;
  input wire [WTS_LEN_W-1:0] rd_len;
  input wire [WTS_EDIT_W-1:0] rd_edit;
  input wire rd_err;
  input wire [WTS_BEAT_BYTES_W-1:0] rd_last_bytes;
  input wire [NUM_STREAMS-1:0] load_here;
  input wire [WTS_BEAT_DATA_W-1:0] data_rd_data;
  input wire [WTS_FI_W-1:0] fi_rd_data;
  output reg r1_cross;
  output reg [NUM_STREAMS-1:0] r1_follow;
  output wire bm_rd_valid;
  output wire [WTS_RD_W-1:0] bm_rd;
  output wire [NUM_STREAMS-1:0] bm_rd_mask;

  reg r1_valid;
  reg [SIDX_W-1:0] r1_stream;
  reg [NUM_STREAMS-1:0] r1_take;
  reg r1_first;
  reg r1_last;
  reg [WTS_LEN_W-1:0] r1_len;
  reg [WTS_EDIT_W-1:0] r1_edit;
  reg r1_silent;
  reg r1_mark;
  reg r1_err;
  reg [WTS_BEAT_BYTES_W-1:0] r1_last_bytes;

  // Register the read beside the RAM access
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r1_valid  <= 1'b0;
      r1_cross  <= 1'b0;
      r1_silent <= 1'b0;
      r1_mark   <= 1'b0;
      r1_take   <= {NUM_STREAMS{1'b0}};
      r1_follow <= {NUM_STREAMS{1'b0}};
    end else begin
      r1_valid  <= rd_fire;
      r1_cross  <= rd_fire && rd_cross;
      r1_silent <= rd_fire && rd_silent;
      r1_mark   <= rd_fire && rd_mark;
      r1_take   <= rd_take;
      r1_follow <= rd_take & ~load_here;
    end
  end

  always @(posedge clk) begin
    if (rd_fire) begin
      r1_stream <= rd_stream;
      r1_first <= rd_first;
      r1_last <= rd_last;
      r1_len <= rd_len;
      r1_edit <= rd_edit;
      r1_err <= rd_err;
      r1_last_bytes <= rd_last_bytes;
    end
  end

  // Present the beat with the frame info on the first one, to every stream
  // that takes it
  wire [WTS_BEAT_BYTES_W-1:0] r1_bytes = r1_last ? r1_last_bytes : FULL_BEAT;
  wire r1_err_mark = r1_last && r1_err;
  wire [WTS_BEAT_DATA_W-1:0] r1_data = r1_mark ? {WTS_BEAT_DATA_W{1'b0}} : data_rd_data;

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
    fi_rd_data, r1_len, r1_edit, r1_err_mark, r1_bytes, r1_last, r1_first, r1_stream_number, r1_data
  };

endmodule

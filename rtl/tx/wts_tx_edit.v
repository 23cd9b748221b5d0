// Egress edit pipeline

module wts_tx_edit (
    clk,
    rst_n,
    bm_rd_valid,
    bm_rd,
    bm_rd_mask,
    csr_rtag_etype,
    port_reset,
    edit_push0,
    edit_push1,
    edit_push_mask,
    edit_entry0,
    edit_entry1,
    edit_credit,
    edit_busy,
    edit_discard,
    edit_cancel,
    edit_ts_push,
    edit_ts_pos,
    edit_ts_report,
    edit_ts_resid
);

  parameter integer NUM_PORTS = 12;

  `include "wts_defs.vh"
  `include "wts_regs.vh"
  `include "wts_tx.vh"

  localparam integer NUM_STREAMS = 2 * NUM_PORTS;
  localparam integer CREDIT_W = 2;
  localparam [WTS_STREAM_W-1:0] STREAM_LIMIT = NUM_STREAMS[WTS_STREAM_W-1:0];
  // The funnel takes at most the top 30 bytes of the previous beat
  localparam integer CARRY_W = WTS_BEAT_DATA_W - 16;
  localparam [15:0] CARRY_PAD = 16'h0000;

  input wire clk;
  input wire rst_n;
  input wire bm_rd_valid;
  // The stored length and a few frame info fields are not used here.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [WTS_RD_W-1:0] bm_rd;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [NUM_STREAMS-1:0] bm_rd_mask;
  input wire [WTS_ETYPE_W-1:0] csr_rtag_etype;
  input wire [NUM_PORTS-1:0] port_reset;
  output wire edit_push0;
  output wire edit_push1;
  output wire [NUM_STREAMS-1:0] edit_push_mask;
  output wire [WTS_TXQ_W-1:0] edit_entry0;
  output wire [WTS_TXQ_W-1:0] edit_entry1;
  output wire [CREDIT_W*NUM_STREAMS-1:0] edit_credit;
  output wire [NUM_STREAMS-1:0] edit_busy;
  output wire [NUM_STREAMS-1:0] edit_discard;
  output wire [NUM_STREAMS-1:0] edit_cancel;
  output wire [NUM_STREAMS-1:0] edit_ts_push;
  output wire [WTS_TX_POS_W-1:0] edit_ts_pos;
  output wire [WTS_TXR_REPORT_W-1:0] edit_ts_report;
  output wire [WTS_RESID_W-1:0] edit_ts_resid;

  integer i;
  integer s;

  // Byte of a beat, zero outside it
  function [7:0] beat_byte;
    input [WTS_BEAT_DATA_W-1:0] beat;
    input integer index;
    begin
      if ((index < 0) || (index >= WTS_BEAT_BYTES)) begin
        beat_byte = 8'd0;
      end else begin
        beat_byte = beat[8*index+:8];
      end
    end
  endfunction

  // Join the top bytes of the previous beat below the current one
  function [WTS_BEAT_DATA_W-1:0] funnel;
    input [WTS_BEAT_DATA_W-1:0] upper;
    // The shift never exceeds 30 bytes, so the lowest two bytes are never used.
    /* verilator lint_off UNUSEDSIGNAL */
    input [WTS_BEAT_DATA_W-1:0] lower;
    /* verilator lint_on UNUSEDSIGNAL */
    input [WTS_TX_SHIFT_W-1:0] shift;
    begin
      case (shift)
        5'd2: funnel = {upper[0+:240], lower[240+:16]};
        5'd4: funnel = {upper[0+:224], lower[224+:32]};
        5'd6: funnel = {upper[0+:208], lower[208+:48]};
        5'd10: funnel = {upper[0+:176], lower[176+:80]};
        5'd22: funnel = {upper[0+:80], lower[80+:176]};
        5'd26: funnel = {upper[0+:48], lower[48+:208]};
        5'd28: funnel = {upper[0+:32], lower[32+:224]};
        5'd30: funnel = {upper[0+:16], lower[16+:240]};
        default: funnel = upper;
      endcase
    end
  endfunction

  // Bytes of a last beat that spill into one more output beat
  function [WTS_BEAT_DATA_W-1:0] spill;
    // At most 30 bytes spill, never the lowest two.
    /* verilator lint_off UNUSEDSIGNAL */
    input [WTS_BEAT_DATA_W-1:0] beat;
    /* verilator lint_on UNUSEDSIGNAL */
    input [WTS_TX_SHIFT_W-1:0] shift;
    begin
      case (shift)
        5'd2: spill = {240'd0, beat[240+:16]};
        5'd4: spill = {224'd0, beat[224+:32]};
        5'd6: spill = {208'd0, beat[208+:48]};
        5'd10: spill = {176'd0, beat[176+:80]};
        5'd22: spill = {80'd0, beat[80+:176]};
        5'd26: spill = {48'd0, beat[48+:208]};
        5'd28: spill = {32'd0, beat[32+:224]};
        5'd30: spill = {16'd0, beat[16+:240]};
        default: spill = {WTS_BEAT_DATA_W{1'b0}};
      endcase
    end
  endfunction

  // Zero the bytes at and above a count
  function [WTS_BEAT_DATA_W-1:0] mask_bytes;
    input [WTS_BEAT_DATA_W-1:0] beat;
    input [WTS_BEAT_BYTES_W-1:0] count;
    integer j;
    begin
      mask_bytes = {WTS_BEAT_DATA_W{1'b0}};
      for (j = 0; j < WTS_BEAT_BYTES; j = j + 1) begin
        mask_bytes[8*j+:8] = (j < count) ? beat[8*j+:8] : 8'd0;
      end
    end
  endfunction

  // Beat fields
  wire [WTS_BEAT_DATA_W-1:0] rd_data_s0 = bm_rd[WTS_RD_DATA_LSB+:WTS_BEAT_DATA_W];
  wire [WTS_STREAM_W-1:0] rd_stream_s0 = bm_rd[WTS_RD_STREAM_LSB+:WTS_STREAM_W];
  wire rd_first_s0 = bm_rd[WTS_RD_FIRST_LSB];
  wire rd_last_s0 = bm_rd[WTS_RD_LAST_LSB];
  wire [WTS_BEAT_BYTES_W-1:0] rd_bytes_s0 = bm_rd[WTS_RD_BYTES_LSB+:WTS_BEAT_BYTES_W];
  wire rd_err_s0 = bm_rd[WTS_RD_ERR_LSB];
  wire [WTS_EDIT_W-1:0] rd_edit_s0 = bm_rd[WTS_RD_EDIT_LSB+:WTS_EDIT_W];
  wire [WTS_FI_W-1:0] rd_fi_s0 = bm_rd[WTS_RD_FI_LSB+:WTS_FI_W];
  wire rd_stream_ok_s0 = (rd_stream_s0 < STREAM_LIMIT);

  // Frame info fields
  wire [WTS_VID_W-1:0] fi_vid_s0 = rd_fi_s0[WTS_FI_VID_LSB+:WTS_VID_W];
  wire [WTS_PCP_W-1:0] fi_pcp_s0 = rd_fi_s0[WTS_FI_PCP_LSB+:WTS_PCP_W];
  wire fi_dei_s0 = rd_fi_s0[WTS_FI_DEI_LSB];
  wire fi_cls_tag_s0 = rd_fi_s0[WTS_FI_CLS_TAG_LSB];
  wire [WTS_NUM_TAGS_W-1:0] fi_num_tags_s0 = rd_fi_s0[WTS_FI_NUM_TAGS_LSB+:WTS_NUM_TAGS_W];
  wire fi_rtag_s0 = rd_fi_s0[WTS_FI_RTAG_LSB];
  wire [WTS_SEQ_W-1:0] fi_rtag_seq_s0 = rd_fi_s0[WTS_FI_RTAG_SEQ_LSB+:WTS_SEQ_W];
  wire fi_ptp_event_s0 = rd_fi_s0[WTS_FI_PTP_EVENT_LSB];
  wire [WTS_PTP_OFFSET_W-1:0] fi_ptp_offset_s0 = rd_fi_s0[WTS_FI_PTP_OFFSET_LSB+:WTS_PTP_OFFSET_W];
  wire [WTS_RESID_W-1:0] fi_resid_s0 = rd_fi_s0[WTS_FI_RESID_LSB+:WTS_RESID_W];
  wire [WTS_TXR_REPORT_W-1:0] fi_report_s0 = {
    rd_fi_s0[WTS_FI_PTP_SEQ_LSB+:16],
    rd_fi_s0[WTS_FI_PTP_DOMAIN_LSB+:8],
    rd_fi_s0[WTS_FI_PTP_MSGTYPE_LSB+:4],
    rd_fi_s0[WTS_FI_TS_LSB+:WTS_FI_TS_W]
  };

  // Decide the tag and R-TAG operations
  wire untag_s0 = rd_edit_s0[WTS_EDIT_UNTAG];
  wire rtag_strip_s0 = rd_edit_s0[WTS_EDIT_RTAG_STRIP];
  wire rtag_insert_s0 = rd_edit_s0[WTS_EDIT_RTAG_INSERT];
  wire tag_push_s0 = !untag_s0 && !fi_cls_tag_s0;
  wire tag_pop_s0 = untag_s0 && fi_cls_tag_s0;
  wire rtag_out_s0 = rtag_insert_s0 || (fi_rtag_s0 && !rtag_strip_s0);
  wire rtag_add_s0 = rtag_out_s0 && !fi_rtag_s0;
  wire rtag_remove_s0 = fi_rtag_s0 && !rtag_out_s0;

  // Byte deltas of the two edits and of the frame
  wire [WTS_TX_DELTA_W-1:0] tag_delta_s0 =
      tag_push_s0 ? WTS_TX_DELTA_TAG_ADD : (tag_pop_s0 ? WTS_TX_DELTA_TAG_REMOVE : 6'd0);
  wire [WTS_TX_DELTA_W-1:0] rtag_delta_s0 =
      rtag_add_s0 ? WTS_TX_DELTA_RTAG_ADD : (rtag_remove_s0 ? WTS_TX_DELTA_RTAG_REMOVE : 6'd0);
  wire [WTS_TX_DELTA_W-1:0] delta_s0 = tag_delta_s0 + rtag_delta_s0;
  wire [WTS_TX_EDGE_W-1:0] delta_wide_s0 = {delta_s0[WTS_TX_DELTA_W-1], delta_s0};
  wire [WTS_TX_EDGE_W-1:0] rtag_delta_wide_s0 = {rtag_delta_s0[WTS_TX_DELTA_W-1], rtag_delta_s0};

  // Place the correction field in the output frame
  wire [WTS_TX_POS_W-1:0] pos_s0 = fi_ptp_offset_s0 + 6'd8 + delta_s0;

  // Region edges of the first beat, in carry coordinates
  localparam [WTS_TX_EDGE_W-1:0] TAG_OFFSET = WTS_TX_TAG_OFFSET[WTS_TX_EDGE_W-1:0];
  localparam [WTS_TX_EDGE_W-1:0] RTAG_BYTES = WTS_TX_RTAG_BYTES[WTS_TX_EDGE_W-1:0];
  wire [WTS_TX_EDGE_W-1:0] edge_header_s0 = TAG_OFFSET - delta_wide_s0;
  wire [WTS_TX_EDGE_W-1:0] edge_tag_s0 = TAG_OFFSET + {4'd0, fi_cls_tag_s0, 2'd0} - rtag_delta_wide_s0;
  wire [WTS_TX_EDGE_W-1:0] edge_inner_s0 =
      TAG_OFFSET + {3'd0, fi_num_tags_s0, 2'd0} - rtag_delta_wide_s0;
  wire [WTS_TX_EDGE_W-1:0] edge_rtag_s0 = edge_inner_s0 + (rtag_out_s0 ? RTAG_BYTES : 7'd0);

  // Tag and R-TAG bytes, first byte lowest. The tag takes the C-TAG TPID
  // here, and each stream of an S-TAG port writes its own over it.
  wire [15:0] tpid_s0 = WTS_TX_TPID_CTAG;
  wire [15:0] tci_s0 = {fi_pcp_s0, fi_dei_s0, fi_vid_s0};
  wire [31:0] tag_bytes_s0 = {tci_s0[7:0], tci_s0[15:8], tpid_s0[7:0], tpid_s0[15:8]};
  wire [63:0] rtag_bytes_s0 = {
    16'd0,
    fi_rtag_seq_s0[7:0],
    fi_rtag_seq_s0[15:8],
    16'd0,
    csr_rtag_etype[7:0],
    csr_rtag_etype[15:8]
  };

  // Stage 1 registers
  reg valid_s1;
  reg [NUM_STREAMS-1:0] mask_s1;
  reg tag_out_s1;
  reg [WTS_BEAT_DATA_W-1:0] data_s1;
  reg first_s1;
  reg last_s1;
  reg [WTS_BEAT_BYTES_W-1:0] bytes_s1;
  reg err_s1;
  reg [WTS_TX_DELTA_W-1:0] delta_s1;
  reg [WTS_TX_DELTA_W-1:0] rtag_delta_s1;
  reg rtag_insert_s1;
  reg [WTS_TX_EDGE_W-1:0] edge_header_s1;
  reg [WTS_TX_EDGE_W-1:0] edge_tag_s1;
  reg [WTS_TX_EDGE_W-1:0] edge_inner_s1;
  reg [WTS_TX_EDGE_W-1:0] edge_rtag_s1;
  reg [31:0] tag_bytes_s1;
  reg [63:0] rtag_bytes_s1;
  reg event_s1;
  reg [WTS_TX_POS_W-1:0] pos_s1;
  reg [WTS_RESID_W-1:0] resid_s1;
  reg [WTS_TXR_REPORT_W-1:0] report_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      mask_s1  <= {NUM_STREAMS{1'b0}};
    end else begin
      valid_s1 <= bm_rd_valid && rd_stream_ok_s0 && (bm_rd_mask != {NUM_STREAMS{1'b0}});
      mask_s1  <= (bm_rd_valid && rd_stream_ok_s0) ? bm_rd_mask : {NUM_STREAMS{1'b0}};
    end
  end

  always @(posedge clk) begin
    tag_out_s1 <= !untag_s0;
    data_s1 <= rd_data_s0;
    first_s1 <= rd_first_s0;
    last_s1 <= rd_last_s0;
    bytes_s1 <= rd_bytes_s0;
    err_s1 <= rd_err_s0;
    delta_s1 <= delta_s0;
    rtag_delta_s1 <= rtag_delta_s0;
    rtag_insert_s1 <= rtag_insert_s0;
    edge_header_s1 <= edge_header_s0;
    edge_tag_s1 <= edge_tag_s0;
    edge_inner_s1 <= edge_inner_s0;
    edge_rtag_s1 <= edge_rtag_s0;
    tag_bytes_s1 <= tag_bytes_s0;
    rtag_bytes_s1 <= rtag_bytes_s0;
    event_s1 <= fi_ptp_event_s0;
    pos_s1 <= pos_s0;
    resid_s1 <= fi_resid_s0;
    report_s1 <= fi_report_s0;
  end

  wire [WTS_TX_SHIFT_W-1:0] shift_s1 = delta_s1[WTS_TX_SHIFT_W-1:0];
  wire lagged_s1 = delta_s1[WTS_TX_DELTA_W-1];

  // Build the edited first beat byte by byte
  reg [WTS_BEAT_DATA_W-1:0] edited_s1;
  reg [WTS_TX_EDGE_W-1:0] position_s1;
  reg [7:0] header_byte_s1;
  reg [7:0] inner_byte_s1;
  reg [7:0] tag_byte_s1;
  reg [7:0] rtag_byte_s1;
  reg [1:0] tag_index_s1;
  reg [2:0] rtag_index_s1;

  always @(*) begin
    for (i = 0; i < WTS_BEAT_BYTES; i = i + 1) begin
      position_s1 = i[WTS_TX_EDGE_W-1:0];

      case (shift_s1)
        5'd2: header_byte_s1 = beat_byte(data_s1, i + 2);
        5'd4: header_byte_s1 = beat_byte(data_s1, i + 4);
        5'd6: header_byte_s1 = beat_byte(data_s1, i + 6);
        5'd10: header_byte_s1 = beat_byte(data_s1, i + 10);
        5'd22: header_byte_s1 = beat_byte(data_s1, i - 10);
        5'd26: header_byte_s1 = beat_byte(data_s1, i - 6);
        5'd28: header_byte_s1 = beat_byte(data_s1, i - 4);
        5'd30: header_byte_s1 = beat_byte(data_s1, i - 2);
        default: header_byte_s1 = beat_byte(data_s1, i);
      endcase

      case (rtag_delta_s1)
        WTS_TX_DELTA_RTAG_ADD: inner_byte_s1 = beat_byte(data_s1, i + 6);
        WTS_TX_DELTA_RTAG_REMOVE: inner_byte_s1 = beat_byte(data_s1, i - 6);
        default: inner_byte_s1 = beat_byte(data_s1, i);
      endcase

      tag_index_s1  = position_s1[1:0] + {delta_s1[1], 1'b0};
      tag_byte_s1   = tag_bytes_s1[8*tag_index_s1+:8];
      rtag_index_s1 = position_s1[2:0] - edge_inner_s1[2:0];
      rtag_byte_s1  = rtag_bytes_s1[8*rtag_index_s1+:8];

      if (position_s1 < edge_header_s1) begin
        edited_s1[8*i+:8] = header_byte_s1;
      end else if (position_s1 < edge_tag_s1) begin
        edited_s1[8*i+:8] = tag_byte_s1;
      end else if (position_s1 < edge_inner_s1) begin
        edited_s1[8*i+:8] = inner_byte_s1;
      end else if (position_s1 < edge_rtag_s1) begin
        edited_s1[8*i+:8] = rtag_insert_s1 ? rtag_byte_s1 : inner_byte_s1;
      end else begin
        edited_s1[8*i+:8] = data_s1[8*i+:8];
      end
    end
  end

  // Place the first bytes where the funnel takes the carry from
  reg [CARRY_W-1:0] first_carry_s1;

  always @(*) begin
    case (shift_s1)
      5'd2: first_carry_s1 = {data_s1[0+:16], 224'd0};
      5'd4: first_carry_s1 = {data_s1[0+:32], 208'd0};
      5'd6: first_carry_s1 = {data_s1[0+:48], 192'd0};
      5'd10: first_carry_s1 = {data_s1[0+:80], 160'd0};
      default: first_carry_s1 = {CARRY_W{1'b0}};
    endcase
  end

  wire [WTS_BEAT_DATA_W-1:0] current_s1 = first_s1 ? edited_s1 : data_s1;

  // Per-stream frame state
  reg [NUM_STREAMS-1:0] st_in_frame;
  reg [NUM_STREAMS-1:0] st_lagged;
  reg [NUM_STREAMS-1:0] st_tag_out;
  reg [WTS_TX_SHIFT_W*NUM_STREAMS-1:0] st_shift;
  reg [WTS_TX_INDEX_W*NUM_STREAMS-1:0] st_index;
  reg [NUM_STREAMS-1:0] st_event;
  reg [WTS_TX_POS_W*NUM_STREAMS-1:0] st_pos;
  reg [CARRY_W*NUM_STREAMS-1:0] st_carry;

  wire [NUM_STREAMS-1:0] stream_reset;
  genvar g;

  generate
    for (g = 0; g < NUM_STREAMS; g = g + 1) begin : g_stream_reset
      assign stream_reset[g] = port_reset[g/2];
    end
  endgenerate

  // Streams that take the beat. Each drops it while its port is in reset, or
  // when it is not the first beat and the stream has no open frame.
  reg [NUM_STREAMS-1:0] drop_mask_s1;
  reg [NUM_STREAMS-1:0] keep_mask_s1;

  always @(*) begin
    for (s = 0; s < NUM_STREAMS; s = s + 1) begin
      drop_mask_s1[s] = mask_s1[s] && (stream_reset[s] || (!first_s1 && !st_in_frame[s]));
      keep_mask_s1[s] = mask_s1[s] && !drop_mask_s1[s];
    end
  end

  wire keep_s1 = valid_s1 && (keep_mask_s1 != {NUM_STREAMS{1'b0}});

  // Read the frame state of the streams that keep the beat. Every stream that
  // keeps a beat of a shared read has taken every beat of the frame before
  // it together with the others, so their states are equal and an OR over
  // them reads the one state. The carries are a flop bank rather than an
  // array, to keep Yosys from inferring a memory, and the carry that a beat
  // in stage 1 writes is read by the next beat of its stream in the cycle
  // after, so no forwarding is needed.
  reg cur_lagged_s1;
  reg cur_tag_out_s1;
  reg [WTS_TX_SHIFT_W-1:0] cur_shift_s1;
  reg [WTS_TX_INDEX_W-1:0] cur_index_s1;
  reg cur_event_s1;
  reg [WTS_TX_POS_W-1:0] cur_pos_s1;
  reg [CARRY_W-1:0] cur_carry_s1;

  always @(*) begin
    cur_lagged_s1 = 1'b0;
    cur_tag_out_s1 = 1'b0;
    cur_shift_s1 = {WTS_TX_SHIFT_W{1'b0}};
    cur_index_s1 = {WTS_TX_INDEX_W{1'b0}};
    cur_event_s1 = 1'b0;
    cur_pos_s1 = {WTS_TX_POS_W{1'b0}};
    cur_carry_s1 = {CARRY_W{1'b0}};
    for (s = 0; s < NUM_STREAMS; s = s + 1) begin
      if (keep_mask_s1[s]) begin
        cur_lagged_s1 = cur_lagged_s1 | st_lagged[s];
        cur_tag_out_s1 = cur_tag_out_s1 | st_tag_out[s];
        cur_shift_s1 = cur_shift_s1 | st_shift[s*WTS_TX_SHIFT_W+:WTS_TX_SHIFT_W];
        cur_index_s1 = cur_index_s1 | st_index[s*WTS_TX_INDEX_W+:WTS_TX_INDEX_W];
        cur_event_s1 = cur_event_s1 | st_event[s];
        cur_pos_s1 = cur_pos_s1 | st_pos[s*WTS_TX_POS_W+:WTS_TX_POS_W];
        cur_carry_s1 = cur_carry_s1 | st_carry[CARRY_W*s+:CARRY_W];
      end
    end
  end

  // The last beat taken into a frame always owes its credit to the next
  // entry. A dropped beat returns its own credit and the owed one, a first
  // beat the owed one of the frame it cancels, and a reset the owed credit of
  // an open frame.
  reg [CREDIT_W*NUM_STREAMS-1:0] credit_s1;

  always @(*) begin
    for (s = 0; s < NUM_STREAMS; s = s + 1) begin
      if (drop_mask_s1[s]) begin
        credit_s1[CREDIT_W*s+:CREDIT_W] = {1'b0, 1'b1} + {1'b0, st_in_frame[s]};
      end else if (keep_mask_s1[s]) begin
        credit_s1[CREDIT_W*s+:CREDIT_W] = {1'b0, first_s1 && st_in_frame[s]};
      end else begin
        credit_s1[CREDIT_W*s+:CREDIT_W] = {1'b0, stream_reset[s] && st_in_frame[s]};
      end
    end
  end

  // Flag an open frame that a port reset ends before it has written an
  // entry. Only a frame whose edits remove bytes holds its first beat in the
  // carry with nothing written, and it is counted here because the output
  // FIFO never sees it.
  reg [NUM_STREAMS-1:0] cancel_s1;

  always @(*) begin
    for (s = 0; s < NUM_STREAMS; s = s + 1) begin
      cancel_s1[s] = stream_reset[s] && st_in_frame[s] && st_lagged[s] &&
          (st_index[WTS_TX_INDEX_W*s+:WTS_TX_INDEX_W] == 2'd1) && !(valid_s1 && first_s1 && mask_s1[s]);
    end
  end

  // Update the frame state of every stream that takes the beat
  generate
    for (g = 0; g < NUM_STREAMS; g = g + 1) begin : g_state
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          st_in_frame[g] <= 1'b0;
          st_lagged[g] <= 1'b0;
          st_tag_out[g] <= 1'b0;
          st_shift[WTS_TX_SHIFT_W*g+:WTS_TX_SHIFT_W] <= {WTS_TX_SHIFT_W{1'b0}};
          st_index[WTS_TX_INDEX_W*g+:WTS_TX_INDEX_W] <= {WTS_TX_INDEX_W{1'b0}};
          st_event[g] <= 1'b0;
          st_pos[WTS_TX_POS_W*g+:WTS_TX_POS_W] <= {WTS_TX_POS_W{1'b0}};
        end else if (drop_mask_s1[g]) begin
          st_in_frame[g] <= 1'b0;
        end else if (keep_mask_s1[g]) begin
          st_in_frame[g] <= !last_s1;
          if (first_s1) begin
            st_lagged[g] <= lagged_s1;
            st_tag_out[g] <= tag_out_s1;
            st_shift[WTS_TX_SHIFT_W*g+:WTS_TX_SHIFT_W] <= shift_s1;
            st_index[WTS_TX_INDEX_W*g+:WTS_TX_INDEX_W] <= 2'd1;
            st_event[g] <= event_s1;
            st_pos[WTS_TX_POS_W*g+:WTS_TX_POS_W] <= pos_s1;
          end else if (cur_index_s1 != 2'd3) begin
            st_index[WTS_TX_INDEX_W*g+:WTS_TX_INDEX_W] <= cur_index_s1 + 2'd1;
          end
        end else if (stream_reset[g]) begin
          st_in_frame[g] <= 1'b0;
        end
      end
    end
  endgenerate

  // Write the carry of the kept beat
  generate
    for (g = 0; g < NUM_STREAMS; g = g + 1) begin : g_carry
      always @(posedge clk) begin
        if (keep_mask_s1[g]) begin
          st_carry[CARRY_W*g+:CARRY_W] <= current_s1[WTS_BEAT_DATA_W-1-:CARRY_W];
        end
      end
    end
  endgenerate

  // Stage 2 registers
  reg valid_s2;
  reg [NUM_STREAMS-1:0] keep_mask_s2;
  reg tag_out_s2;
  reg [WTS_BEAT_DATA_W-1:0] current_s2;
  reg [CARRY_W-1:0] carry_s2;
  reg [WTS_TX_SHIFT_W-1:0] shift_s2;
  reg lagged_s2;
  reg first_s2;
  reg last_s2;
  reg [WTS_BEAT_BYTES_W-1:0] bytes_s2;
  reg err_s2;
  reg [WTS_TX_INDEX_W-1:0] index_s2;
  reg [CREDIT_W*NUM_STREAMS-1:0] credit_s2;
  reg event_s2;
  reg [WTS_TX_POS_W-1:0] pos_s2;
  reg [WTS_RESID_W-1:0] resid_s2;
  reg [WTS_TXR_REPORT_W-1:0] report_s2;

  // Flag the copies whose first beat a port reset discards
  reg [NUM_STREAMS-1:0] discard_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2     <= 1'b0;
      keep_mask_s2 <= {NUM_STREAMS{1'b0}};
      credit_s2    <= {CREDIT_W * NUM_STREAMS{1'b0}};
      discard_s2   <= {NUM_STREAMS{1'b0}};
    end else begin
      valid_s2     <= keep_s1;
      keep_mask_s2 <= keep_s1 ? keep_mask_s1 : {NUM_STREAMS{1'b0}};
      credit_s2    <= credit_s1;
      discard_s2   <= (valid_s1 && first_s1) ? (drop_mask_s1 & stream_reset) : {NUM_STREAMS{1'b0}};
    end
  end

  always @(posedge clk) begin
    tag_out_s2 <= first_s1 ? tag_out_s1 : cur_tag_out_s1;
    current_s2 <= current_s1;
    carry_s2 <= first_s1 ? first_carry_s1 : cur_carry_s1;
    shift_s2 <= first_s1 ? shift_s1 : cur_shift_s1;
    lagged_s2 <= first_s1 ? lagged_s1 : cur_lagged_s1;
    first_s2 <= first_s1;
    last_s2 <= last_s1;
    bytes_s2 <= bytes_s1;
    err_s2 <= err_s1;
    index_s2 <= first_s1 ? 2'd0 : cur_index_s1;
    event_s2 <= first_s1 ? event_s1 : cur_event_s1;
    pos_s2 <= first_s1 ? pos_s1 : cur_pos_s1;
    resid_s2 <= resid_s1;
    report_s2 <= report_s1;
  end

  // Count the output bytes of the beat
  wire [WTS_BEAT_BYTES_W:0] total_s2 = {2'd0, shift_s2} + {1'b0, bytes_s2};
  wire over_s2 = total_s2 > WTS_BEAT_BYTES[WTS_BEAT_BYTES_W:0];
  wire main_en_s2 = valid_s2 && !(lagged_s2 && first_s2);
  wire extra_en_s2 = valid_s2 && last_s2 && (over_s2 || (lagged_s2 && first_s2));
  wire main_last_s2 = last_s2 && !extra_en_s2;
  wire [WTS_BEAT_BYTES_W-1:0] main_bytes_s2 =
      over_s2 ? WTS_BEAT_BYTES[WTS_BEAT_BYTES_W-1:0] : total_s2[WTS_BEAT_BYTES_W-1:0];
  wire [WTS_BEAT_BYTES_W-1:0] extra_bytes_s2 =
      total_s2[WTS_BEAT_BYTES_W-1:0] - WTS_BEAT_BYTES[WTS_BEAT_BYTES_W-1:0];

  // Number the output beats to find the one that needs padding
  wire [WTS_TX_INDEX_W-1:0] main_index_s2 = lagged_s2 ? index_s2 - 2'd1 : index_s2;
  wire main_first_s2 = (main_index_s2 == 2'd0);
  wire main_pad_s2 = main_last_s2 && (main_index_s2 == 2'd1) &&
      (main_bytes_s2 < WTS_TX_PAD_LAST_BYTES[WTS_BEAT_BYTES_W-1:0]);
  wire extra_pad_s2 = main_en_s2 && main_first_s2 &&
      (extra_bytes_s2 < WTS_TX_PAD_LAST_BYTES[WTS_BEAT_BYTES_W-1:0]);

  // Return each input beat's credit with the entry that holds its last byte
  wire [WTS_TXQ_CREDITS_W-1:0] main_credits_s2 =
      {1'b0, !(first_s2 && !lagged_s2)} + {1'b0, main_last_s2};

  // Shift the beats into output order
  wire [WTS_BEAT_DATA_W-1:0] main_data_s2 = funnel(current_s2, {carry_s2, CARRY_PAD}, shift_s2);
  wire [WTS_BEAT_DATA_W-1:0] extra_data_s2 = spill(current_s2, shift_s2);

  reg [WTS_TXQ_W-1:0] main_entry_s2;
  reg [WTS_TXQ_W-1:0] extra_entry_s2;

  always @(*) begin
    main_entry_s2 = {WTS_TXQ_W{1'b0}};
    main_entry_s2[WTS_TXQ_DATA_LSB+:WTS_BEAT_DATA_W] = main_last_s2 ?
        mask_bytes(main_data_s2, main_bytes_s2) : main_data_s2;
    main_entry_s2[WTS_TXQ_BYTES_LSB+:WTS_BEAT_BYTES_W] =
        main_pad_s2 ? WTS_TX_PAD_LAST_BYTES[WTS_BEAT_BYTES_W-1:0] : main_bytes_s2;
    main_entry_s2[WTS_TXQ_FIRST_LSB] = main_first_s2;
    main_entry_s2[WTS_TXQ_LAST_LSB] = main_last_s2;
    main_entry_s2[WTS_TXQ_ERR_LSB] = main_last_s2 && err_s2;
    main_entry_s2[WTS_TXQ_CREDITS_LSB+:WTS_TXQ_CREDITS_W] = main_credits_s2;
    main_entry_s2[WTS_TXQ_EVENT_LSB] = main_first_s2 && event_s2;

    extra_entry_s2 = {WTS_TXQ_W{1'b0}};
    extra_entry_s2[WTS_TXQ_DATA_LSB+:WTS_BEAT_DATA_W] = mask_bytes(extra_data_s2, extra_bytes_s2);
    extra_entry_s2[WTS_TXQ_BYTES_LSB+:WTS_BEAT_BYTES_W] =
        extra_pad_s2 ? WTS_TX_PAD_LAST_BYTES[WTS_BEAT_BYTES_W-1:0] : extra_bytes_s2;
    extra_entry_s2[WTS_TXQ_FIRST_LSB] = !main_en_s2;
    extra_entry_s2[WTS_TXQ_LAST_LSB] = 1'b1;
    extra_entry_s2[WTS_TXQ_ERR_LSB] = err_s2;
    extra_entry_s2[WTS_TXQ_CREDITS_LSB+:WTS_TXQ_CREDITS_W] = 2'd1;
    extra_entry_s2[WTS_TXQ_EVENT_LSB] = !main_en_s2 && event_s2;
  end

  // Write a timestamp record with the first beat of every event frame, once
  // for all the streams that keep it. Each stream applies its port's
  // one-step setting and transmit latency after it reads the record.
  assign edit_ts_push = (valid_s2 && first_s2 && event_s2) ? keep_mask_s2 : {NUM_STREAMS{1'b0}};
  assign edit_ts_pos = pos_s2;
  assign edit_ts_report = report_s2;
  assign edit_ts_resid = resid_s2;

  // Write one or two entries for every stream that keeps the beat. A first
  // entry with a tag is flagged, so the gearbox writes the port's TPID over
  // its bytes 12 and 13.
  wire [WTS_TXQ_W-1:0] entry0_s2 = main_en_s2 ? main_entry_s2 : extra_entry_s2;
  wire tag0_s2 = tag_out_s2 && entry0_s2[WTS_TXQ_FIRST_LSB];

  assign edit_push0 = main_en_s2 || extra_en_s2;
  assign edit_push1 = main_en_s2 && extra_en_s2;
  assign edit_push_mask = keep_mask_s2;
  assign edit_entry0 = {tag0_s2, entry0_s2[WTS_TXQ_TAG_LSB-1:0]};
  assign edit_entry1 = extra_entry_s2;
  assign edit_credit = credit_s2;
  assign edit_discard = discard_s2;
  assign edit_cancel = cancel_s1;

  // Report streams with a beat or a frame inside the pipeline
  generate
    for (g = 0; g < NUM_STREAMS; g = g + 1) begin : g_busy
      assign edit_busy[g] = st_in_frame[g] || mask_s1[g] || keep_mask_s2[g];
    end
  endgenerate

endmodule

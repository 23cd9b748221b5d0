// Recovery functions

module wts_frer_rcv (
    clk,
    rst_n,
    rx_slot_first,
    prs_ph_valid,
    prs_ph,
    map_entry,
    dec_valid,
    dec_stream,
    dec_tag,
    dec_drop,
    psfp_end_valid,
    psfp_end,
    rcv_tbl_valid,
    csr_tbl_op,
    csr_tbl_index,
    csr_tbl_wdata,
    rcv_tbl_ack,
    rcv_tbl_rdata,
    rcv_tbl_status,
    frer_end_valid,
    frer_end,
    rcv_event_valid,
    rcv_event,
    rcv_irq_latent,
    rcv_init_done
);

  `include "wts_defs.vh"
  `include "wts_regs.vh"
  `include "wts_frer.vh"

  localparam integer NUM_STREAMS = WTS_MAX_STREAMS;
  localparam integer HIST_W = WTS_RCV_HIST_MAX;
  localparam [WTS_RECOVERY_W-1:0] LAST_ENTRY = WTS_NUM_RECOVERY[WTS_RECOVERY_W-1:0] - 1'b1;
  localparam [WTS_TBL_INDEX_W-1:0] INDEX_LIMIT = WTS_NUM_RECOVERY[WTS_TBL_INDEX_W-1:0];
  localparam [WTS_RCV_TICK_W-1:0] LAST_TICK = WTS_RCV_TICK_CYCLES[WTS_RCV_TICK_W-1:0] - 1'b1;
  localparam [WTS_RCV_HIST_LEN_W-1:0] HIST_LEN_MAX = WTS_RCV_HIST_MAX[WTS_RCV_HIST_LEN_W-1:0];
  localparam [WTS_RCV_HIST_LEN_W-1:0] HIST_LEN_MIN = 2;
  localparam [WTS_RCV_PATHS_W-1:0] PATHS_MIN = 1;

  // Header context: tag, recovery enable and index, R-TAG and its number
  localparam integer CTX_TAG_LSB = 0;
  localparam integer CTX_EN_LSB = WTS_FRAME_TAG_W;
  localparam integer CTX_INDEX_LSB = CTX_EN_LSB + 1;
  localparam integer CTX_RTAG_LSB = CTX_INDEX_LSB + WTS_RECOVERY_W;
  localparam integer CTX_SEQ_LSB = CTX_RTAG_LSB + 1;
  localparam integer CTX_W = CTX_SEQ_LSB + WTS_SEQ_W;

  // Operations in the state pipeline
  localparam [1:0] OP_NONE = 2'd0;
  localparam [1:0] OP_FRAME = 2'd1;
  localparam [1:0] OP_SCRUB = 2'd2;
  localparam [1:0] OP_MGMT = 2'd3;

  // Management states
  localparam [1:0] MGMT_IDLE = 2'd0;
  localparam [1:0] MGMT_CHECK = 2'd1;
  localparam [1:0] MGMT_WAIT = 2'd2;
  localparam [1:0] MGMT_BUSY = 2'd3;

  input wire clk;
  input wire rst_n;
  input wire rx_slot_first;
  input wire prs_ph_valid;
  input wire [WTS_PH_W-1:0] prs_ph;
  input wire [WTS_RCV_MAP_W-1:0] map_entry;
  input wire dec_valid;
  input wire [WTS_STREAM_W-1:0] dec_stream;
  input wire [WTS_FRAME_TAG_W-1:0] dec_tag;
  input wire dec_drop;
  input wire psfp_end_valid;
  input wire [WTS_END_W-1:0] psfp_end;
  input wire rcv_tbl_valid;
  input wire [WTS_TBL_OP_W-1:0] csr_tbl_op;
  input wire [WTS_TBL_INDEX_W-1:0] csr_tbl_index;
  input wire [WTS_TBL_DATA_W-1:0] csr_tbl_wdata;
  output reg rcv_tbl_ack;
  output reg [WTS_TBL_DATA_W-1:0] rcv_tbl_rdata;
  output reg [WTS_TBL_STATUS_W-1:0] rcv_tbl_status;
  output reg frer_end_valid;
  output reg [WTS_END_W-1:0] frer_end;
  output reg rcv_event_valid;
  output reg [WTS_RCV_EV_W-1:0] rcv_event;
  output reg rcv_irq_latent;
  output reg rcv_init_done;

  integer s;

  // Microsecond time
  reg [WTS_RCV_TICK_W-1:0] tick_count;
  reg [WTS_RCV_TIME_W-1:0] now_us;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_count <= {WTS_RCV_TICK_W{1'b0}};
      now_us <= {WTS_RCV_TIME_W{1'b0}};
    end else if (tick_count == LAST_TICK) begin
      tick_count <= {WTS_RCV_TICK_W{1'b0}};
      now_us <= now_us + 1'b1;
    end else begin
      tick_count <= tick_count + 1'b1;
    end
  end

  // Header stages 1 to 3
  reg hdr_valid_h1;
  reg hdr_valid_h2;
  reg hdr_valid_h3;
  reg [WTS_STREAM_W-1:0] hdr_stream_h1;
  reg [WTS_STREAM_W-1:0] hdr_stream_h2;
  reg [WTS_STREAM_W-1:0] hdr_stream_h3;
  reg [CTX_W-1:0] hdr_ctx_h1;
  reg [CTX_W-1:0] hdr_ctx_h2;
  reg [CTX_W-1:0] hdr_ctx_h3;
  reg hdr_hit_h1;

  wire [CTX_W-1:0] hdr_ctx_h0 = {
    prs_ph[WTS_PH_RTAG_SEQ_LSB+:WTS_SEQ_W],
    prs_ph[WTS_PH_RTAG_LSB],
    {WTS_RECOVERY_W{1'b0}},
    1'b0,
    prs_ph[WTS_PH_TAG_LSB+:WTS_FRAME_TAG_W]
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_valid_h1 <= 1'b0;
      hdr_valid_h2 <= 1'b0;
      hdr_valid_h3 <= 1'b0;
    end else begin
      hdr_valid_h1 <= prs_ph_valid;
      hdr_valid_h2 <= hdr_valid_h1;
      hdr_valid_h3 <= hdr_valid_h2;
    end
  end

  always @(posedge clk) begin
    hdr_stream_h1 <= prs_ph[WTS_PH_STREAM_LSB+:WTS_STREAM_W];
    hdr_ctx_h1 <= hdr_ctx_h0;
    hdr_hit_h1 <= prs_ph[WTS_PH_SID_HIT_LSB];
    hdr_stream_h2 <= hdr_stream_h1;
    hdr_ctx_h2 <= hdr_ctx_h1;
    hdr_ctx_h2[CTX_EN_LSB] <= hdr_hit_h1 && map_entry[WTS_RCV_MAP_EN_LSB];
    hdr_ctx_h2[CTX_INDEX_LSB+:WTS_RECOVERY_W] <= map_entry[WTS_RCV_MAP_INDEX_LSB+:WTS_RECOVERY_W];
    hdr_stream_h3 <= hdr_stream_h2;
    hdr_ctx_h3 <= hdr_ctx_h2;
  end

  // Per-stream contexts. The header context is written 3 cycles after
  // prs_ph and the drop 7 cycles after, so an end token 4 cycles after
  // prs_end reads its own frame's context and never the next frame's.
  reg [CTX_W-1:0] stream_ctx[0:NUM_STREAMS-1];
  reg [NUM_STREAMS-1:0] stream_drop;
  reg [WTS_FRAME_TAG_W-1:0] stream_drop_tag[0:NUM_STREAMS-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (s = 0; s < NUM_STREAMS; s = s + 1) begin
        stream_ctx[s] <= {CTX_W{1'b0}};
        stream_drop_tag[s] <= {WTS_FRAME_TAG_W{1'b0}};
      end
      stream_drop <= {NUM_STREAMS{1'b0}};
    end else begin
      if (hdr_valid_h3) begin
        stream_ctx[hdr_stream_h3] <= hdr_ctx_h3;
      end
      if (dec_valid) begin
        stream_drop[dec_stream] <= dec_drop;
        stream_drop_tag[dec_stream] <= dec_tag;
      end
    end
  end

  // End stage 1: context of the frame
  wire [WTS_STREAM_W-1:0] end_stream_e0 = psfp_end[WTS_END_STREAM_LSB+:WTS_STREAM_W];
  wire [CTX_W-1:0] end_ctx_e0 = stream_ctx[end_stream_e0];
  reg end_valid_e1;
  reg [WTS_END_W-1:0] end_e1;
  reg [CTX_W-1:0] end_ctx_e1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_valid_e1 <= 1'b0;
    end else begin
      end_valid_e1 <= psfp_end_valid;
    end
  end

  always @(posedge clk) begin
    end_e1 <= psfp_end;
    end_ctx_e1 <= end_ctx_e0;
  end

  wire rx_error_e1 = end_e1[WTS_END_FCS_LSB] || end_e1[WTS_END_OVERSIZE_LSB] ||
      end_e1[WTS_END_MACERR_LSB] || end_e1[WTS_END_OVERFLOW_LSB];
  wire psfp_good_e1 = end_e1[WTS_END_GOOD_LSB];
  wire tag_match_e1 = (end_ctx_e1[CTX_TAG_LSB+:WTS_FRAME_TAG_W] ==
      end_e1[WTS_END_TAG_LSB+:WTS_FRAME_TAG_W]);
  wire recover_e1 = end_valid_e1 && end_ctx_e1[CTX_EN_LSB] && tag_match_e1 && !rx_error_e1 &&
      psfp_good_e1;
  reg [WTS_END_W-1:0] end_base_e1;

  always @(*) begin
    end_base_e1 = end_e1;
    end_base_e1[WTS_END_GOOD_LSB] = !rx_error_e1 && psfp_good_e1;
    end_base_e1[WTS_END_REASON_LSB+:WTS_REASON_W] = rx_error_e1 ? WTS_DROP_RX_ERROR :
        psfp_good_e1 ? WTS_DROP_NONE : end_e1[WTS_END_REASON_LSB+:WTS_REASON_W];
  end

  // Management request
  reg [1:0] mgmt_state;
  reg [WTS_TBL_OP_W-1:0] mgmt_op;
  reg [WTS_RECOVERY_W-1:0] mgmt_index;
  reg mgmt_index_ok;
  reg [WTS_TBL_DATA_W-1:0] mgmt_wdata;
  reg [WTS_RECOVERY_W-1:0] scrub_index;
  reg [WTS_RECOVERY_W-1:0] sweep_index;

  wire mgmt_is_write = (mgmt_op == WTS_TBL_OP_WRITE);
  wire mgmt_op_known = (mgmt_op == WTS_TBL_OP_READ) || mgmt_is_write;

  // Pick the operation of this slot, frames first
  wire op_slot = rx_slot_first && rcv_init_done;
  wire [1:0] op_o1 = !op_slot ? OP_NONE : recover_e1 ? OP_FRAME :
      (mgmt_state == MGMT_WAIT) ? OP_MGMT : OP_SCRUB;
  wire [WTS_RECOVERY_W-1:0] op_index_o1 = (op_o1 == OP_FRAME) ?
      end_ctx_e1[CTX_INDEX_LSB+:WTS_RECOVERY_W] : (op_o1 == OP_MGMT) ? mgmt_index : scrub_index;

  // State RAM, read in stage 1 and written in stage 3
  wire ram_rd_en = (op_o1 != OP_NONE);
  wire [WTS_RCV_E_W-1:0] ram_rd_data;
  reg ram_wr_en;
  reg [WTS_RECOVERY_W-1:0] ram_wr_addr;
  reg [WTS_RCV_E_W-1:0] ram_wr_data;

  wts_ram_1r1w #(
      .WIDTH(WTS_RCV_E_W),
      .DEPTH(WTS_NUM_RECOVERY)
  ) u_state (
      .clk(clk),
      .rd_en(ram_rd_en),
      .rd_addr(op_index_o1),
      .rd_data(ram_rd_data),
      .wr_en(ram_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data(ram_wr_data)
  );

  // Forward a write-back to the read issued in the same cycle
  reg forward_o2;
  reg [WTS_RCV_E_W-1:0] forward_entry_o2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      forward_o2 <= 1'b0;
    end else begin
      forward_o2 <= ram_rd_en && ram_wr_en && (ram_wr_addr == op_index_o1);
    end
  end

  always @(posedge clk) begin
    forward_entry_o2 <= ram_wr_data;
  end

  // Stage 2: entry, sequence distances and elapsed times
  reg [1:0] op_o2;
  reg [WTS_RECOVERY_W-1:0] index_o2;
  reg end_valid_e2;
  reg [WTS_END_W-1:0] end_e2;
  reg rtag_o2;
  reg [WTS_SEQ_W-1:0] seq_o2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_o2 <= OP_NONE;
      end_valid_e2 <= 1'b0;
    end else begin
      op_o2 <= op_o1;
      end_valid_e2 <= end_valid_e1;
    end
  end

  always @(posedge clk) begin
    index_o2 <= op_index_o1;
    end_e2   <= end_base_e1;
    rtag_o2  <= end_ctx_e1[CTX_RTAG_LSB];
    seq_o2   <= end_ctx_e1[CTX_SEQ_LSB+:WTS_SEQ_W];
  end

  wire [WTS_RCV_E_W-1:0] entry_o2 = forward_o2 ? forward_entry_o2 : ram_rd_data;
  wire [WTS_SEQ_W-1:0] state_seq_o2 = entry_o2[WTS_RCV_E_SEQ_LSB+:WTS_SEQ_W];

  reg [1:0] op_o3;
  reg [WTS_RECOVERY_W-1:0] index_o3;
  reg end_valid_e3;
  reg [WTS_END_W-1:0] end_e3;
  reg rtag_o3;
  reg [WTS_SEQ_W-1:0] seq_o3;
  reg [WTS_RCV_E_W-1:0] entry_o3;
  reg [WTS_SEQ_W-1:0] delta_o3;
  reg [WTS_SEQ_W-1:0] back_delta_o3;
  reg [WTS_RCV_TIME_W-1:0] elapsed_pass_o3;
  reg [WTS_RCV_TIME_W-1:0] elapsed_test_o3;
  reg [WTS_RCV_TIME_W-1:0] elapsed_reset_o3;
  reg [WTS_RCV_TIME_W-1:0] now_o3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_o3 <= OP_NONE;
      end_valid_e3 <= 1'b0;
    end else begin
      op_o3 <= op_o2;
      end_valid_e3 <= end_valid_e2;
    end
  end

  always @(posedge clk) begin
    index_o3 <= index_o2;
    end_e3 <= end_e2;
    rtag_o3 <= rtag_o2;
    seq_o3 <= seq_o2;
    entry_o3 <= entry_o2;
    delta_o3 <= seq_o2 - state_seq_o2;
    back_delta_o3 <= state_seq_o2 - seq_o2;
    elapsed_pass_o3 <= now_us - entry_o2[WTS_RCV_E_PASS_TIME_LSB+:WTS_RCV_TIME_W];
    elapsed_test_o3 <= now_us - entry_o2[WTS_RCV_E_TEST_TIME_LSB+:WTS_RCV_TIME_W];
    elapsed_reset_o3 <= now_us - entry_o2[WTS_RCV_E_RESET_TIME_LSB+:WTS_RCV_TIME_W];
    now_o3 <= now_us;
  end

  // Stage 3: the drop at header time keeps the frame out of recovery
  wire [WTS_STREAM_W-1:0] end_stream_e3 = end_e3[WTS_END_STREAM_LSB+:WTS_STREAM_W];
  wire header_drop_e3 = stream_drop[end_stream_e3] &&
      (stream_drop_tag[end_stream_e3] == end_e3[WTS_END_TAG_LSB+:WTS_FRAME_TAG_W]);
  wire frame_o3 = (op_o3 == OP_FRAME) && !header_drop_e3;
  wire scrub_o3 = (op_o3 == OP_SCRUB);
  wire mgmt_o3 = (op_o3 == OP_MGMT);

  wire [WTS_SEQ_W-1:0] next_seq_o3;
  wire [HIST_W-1:0] next_history_o3;
  wire next_take_any_o3;
  wire [WTS_RCV_TIME_W-1:0] next_pass_time_o3;
  wire [WTS_RCV_TIME_W-1:0] next_test_time_o3;
  wire [WTS_RCV_TIME_W-1:0] next_reset_time_o3;
  wire [WTS_RCV_DIFF_W-1:0] next_diff_o3;
  wire write_o3;
  wire pass_o3;
  wire event_reset_o3;
  wire [3:0] event_kind_o3;
  wire event_ooo_o3;
  wire [WTS_RCV_LOST_W-1:0] event_lost_o3;
  wire event_latent_o3;
  wire event_latent_reset_o3;

  wts_frer_rcv_alg #(
      .SEQ_W(WTS_SEQ_W)
  ) u_alg (
      .frame(frame_o3),
      .scrub(scrub_o3),
      .rtag(rtag_o3),
      .seq(seq_o3),
      .delta(delta_o3),
      .back_delta(back_delta_o3),
      .elapsed_pass(elapsed_pass_o3),
      .elapsed_test(elapsed_test_o3),
      .elapsed_reset(elapsed_reset_o3),
      .now(now_o3),
      .cfg_en(entry_o3[WTS_RCV_E_EN_LSB]),
      .cfg_match(entry_o3[WTS_RCV_E_MATCH_LSB]),
      .cfg_take_no_seq(entry_o3[WTS_RCV_E_TAKE_NO_SEQ_LSB]),
      .cfg_latent_en(entry_o3[WTS_RCV_E_LATENT_EN_LSB]),
      .cfg_paths(entry_o3[WTS_RCV_E_PATHS_LSB+:WTS_RCV_PATHS_W]),
      .cfg_hist_len(entry_o3[WTS_RCV_E_HIST_LEN_LSB+:WTS_RCV_HIST_LEN_W]),
      .cfg_timeout(entry_o3[WTS_RCV_E_TIMEOUT_LSB+:WTS_RCV_PERIOD_W]),
      .cfg_limit(entry_o3[WTS_RCV_E_LIMIT_LSB+:WTS_RCV_LIMIT_W]),
      .cfg_test_period(entry_o3[WTS_RCV_E_TEST_PERIOD_LSB+:WTS_RCV_PERIOD_W]),
      .cfg_reset_period(entry_o3[WTS_RCV_E_RESET_PERIOD_LSB+:WTS_RCV_RESET_PERIOD_W]),
      .state_seq(entry_o3[WTS_RCV_E_SEQ_LSB+:WTS_SEQ_W]),
      .state_history(entry_o3[WTS_RCV_E_HISTORY_LSB+:HIST_W]),
      .state_take_any(entry_o3[WTS_RCV_E_TAKE_ANY_LSB]),
      .state_pass_time(entry_o3[WTS_RCV_E_PASS_TIME_LSB+:WTS_RCV_TIME_W]),
      .state_test_time(entry_o3[WTS_RCV_E_TEST_TIME_LSB+:WTS_RCV_TIME_W]),
      .state_reset_time(entry_o3[WTS_RCV_E_RESET_TIME_LSB+:WTS_RCV_TIME_W]),
      .state_diff(entry_o3[WTS_RCV_E_DIFF_LSB+:WTS_RCV_DIFF_W]),
      .next_seq(next_seq_o3),
      .next_history(next_history_o3),
      .next_take_any(next_take_any_o3),
      .next_pass_time(next_pass_time_o3),
      .next_test_time(next_test_time_o3),
      .next_reset_time(next_reset_time_o3),
      .next_diff(next_diff_o3),
      .write(write_o3),
      .pass(pass_o3),
      .event_reset(event_reset_o3),
      .event_kind(event_kind_o3),
      .event_ooo(event_ooo_o3),
      .event_lost(event_lost_o3),
      .event_latent(event_latent_o3),
      .event_latent_reset(event_latent_reset_o3)
  );

  // Entry written by a table WRITE, with the state restarted
  wire [WTS_RCV_HIST_LEN_W-1:0] wdata_hist_len =
      mgmt_wdata[WTS_RCV_T_HIST_LEN_LSB+:WTS_RCV_HIST_LEN_W];
  wire [WTS_RCV_HIST_LEN_W-1:0] mgmt_hist_len = (wdata_hist_len < HIST_LEN_MIN) ? HIST_LEN_MIN :
      (wdata_hist_len > HIST_LEN_MAX) ? HIST_LEN_MAX : wdata_hist_len;
  wire [WTS_RCV_PATHS_W-1:0] wdata_paths = mgmt_wdata[WTS_RCV_T_PATHS_LSB+:WTS_RCV_PATHS_W];
  wire [WTS_RCV_PATHS_W-1:0] mgmt_paths = (wdata_paths == {WTS_RCV_PATHS_W{1'b0}}) ?
      PATHS_MIN : wdata_paths;
  reg [WTS_RCV_E_W-1:0] mgmt_entry;

  always @(*) begin
    mgmt_entry = {WTS_RCV_E_W{1'b0}};
    mgmt_entry[WTS_RCV_E_EN_LSB] = mgmt_wdata[WTS_RCV_T_EN_LSB];
    mgmt_entry[WTS_RCV_E_MATCH_LSB] = mgmt_wdata[WTS_RCV_T_MATCH_LSB];
    mgmt_entry[WTS_RCV_E_TAKE_NO_SEQ_LSB] = mgmt_wdata[WTS_RCV_T_TAKE_NO_SEQ_LSB];
    mgmt_entry[WTS_RCV_E_LATENT_EN_LSB] = mgmt_wdata[WTS_RCV_T_LATENT_EN_LSB];
    mgmt_entry[WTS_RCV_E_PATHS_LSB+:WTS_RCV_PATHS_W] = mgmt_paths;
    mgmt_entry[WTS_RCV_E_HIST_LEN_LSB+:WTS_RCV_HIST_LEN_W] = mgmt_hist_len;
    mgmt_entry[WTS_RCV_E_TIMEOUT_LSB+:WTS_RCV_PERIOD_W] =
        mgmt_wdata[WTS_RCV_T_TIMEOUT_LSB+:WTS_RCV_PERIOD_W];
    mgmt_entry[WTS_RCV_E_LIMIT_LSB+:WTS_RCV_LIMIT_W] =
        mgmt_wdata[WTS_RCV_T_LIMIT_LSB+:WTS_RCV_LIMIT_W];
    mgmt_entry[WTS_RCV_E_TEST_PERIOD_LSB+:WTS_RCV_PERIOD_W] =
        mgmt_wdata[WTS_RCV_T_TEST_PERIOD_LSB+:WTS_RCV_PERIOD_W];
    mgmt_entry[WTS_RCV_E_RESET_PERIOD_LSB+:WTS_RCV_RESET_PERIOD_W] =
        mgmt_wdata[WTS_RCV_T_RESET_PERIOD_LSB+:WTS_RCV_RESET_PERIOD_W];
    mgmt_entry[WTS_RCV_E_TAKE_ANY_LSB] = 1'b1;
    mgmt_entry[WTS_RCV_E_PASS_TIME_LSB+:WTS_RCV_TIME_W] = now_o3;
    mgmt_entry[WTS_RCV_E_TEST_TIME_LSB+:WTS_RCV_TIME_W] = now_o3;
    mgmt_entry[WTS_RCV_E_RESET_TIME_LSB+:WTS_RCV_TIME_W] = now_o3;
  end

  reg [WTS_RCV_E_W-1:0] next_entry_o3;

  always @(*) begin
    next_entry_o3 = entry_o3;
    next_entry_o3[WTS_RCV_E_SEQ_LSB+:WTS_SEQ_W] = next_seq_o3;
    next_entry_o3[WTS_RCV_E_HISTORY_LSB+:HIST_W] = next_history_o3;
    next_entry_o3[WTS_RCV_E_TAKE_ANY_LSB] = next_take_any_o3;
    next_entry_o3[WTS_RCV_E_PASS_TIME_LSB+:WTS_RCV_TIME_W] = next_pass_time_o3;
    next_entry_o3[WTS_RCV_E_TEST_TIME_LSB+:WTS_RCV_TIME_W] = next_test_time_o3;
    next_entry_o3[WTS_RCV_E_RESET_TIME_LSB+:WTS_RCV_TIME_W] = next_reset_time_o3;
    next_entry_o3[WTS_RCV_E_DIFF_LSB+:WTS_RCV_DIFF_W] = next_diff_o3;
  end

  // Write back, or clear the table after reset
  wire sweep = !rcv_init_done;

  always @(*) begin
    ram_wr_en   = 1'b0;
    ram_wr_addr = index_o3;
    ram_wr_data = next_entry_o3;
    if (sweep) begin
      ram_wr_en   = 1'b1;
      ram_wr_addr = sweep_index;
      ram_wr_data = {WTS_RCV_E_W{1'b0}};
    end else if (mgmt_o3) begin
      ram_wr_en   = mgmt_is_write;
      ram_wr_data = mgmt_entry;
    end else if (frame_o3 || scrub_o3) begin
      ram_wr_en = write_o3;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_index   <= {WTS_RECOVERY_W{1'b0}};
      rcv_init_done <= 1'b0;
    end else if (sweep) begin
      sweep_index <= sweep_index + 1'b1;
      if (sweep_index == LAST_ENTRY) begin
        rcv_init_done <= 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_index <= {WTS_RECOVERY_W{1'b0}};
    end else if (op_o1 == OP_SCRUB) begin
      scrub_index <= scrub_index + 1'b1;
    end
  end

  // End record with the recovery verdict
  wire discard_e3 = frame_o3 && !pass_o3;
  reg [WTS_END_W-1:0] end_done_e3;

  always @(*) begin
    end_done_e3 = end_e3;
    if (discard_e3) begin
      end_done_e3[WTS_END_GOOD_LSB] = 1'b0;
      end_done_e3[WTS_END_REASON_LSB+:WTS_REASON_W] = WTS_DROP_FRER_DISCARD;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frer_end_valid <= 1'b0;
    end else begin
      frer_end_valid <= end_valid_e3;
    end
  end

  always @(posedge clk) begin
    frer_end <= end_done_e3;
  end

  // Events of this operation
  wire event_any_o3 = event_reset_o3 || (event_kind_o3 != WTS_FRER_GEN_FRAME) || event_ooo_o3 ||
      (event_lost_o3 != {WTS_RCV_LOST_W{1'b0}}) || event_latent_o3 || event_latent_reset_o3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rcv_event_valid <= 1'b0;
      rcv_irq_latent  <= 1'b0;
    end else begin
      rcv_event_valid <= (frame_o3 || scrub_o3) && event_any_o3;
      rcv_irq_latent  <= (frame_o3 || scrub_o3) && event_latent_o3;
    end
  end

  always @(posedge clk) begin
    rcv_event <= {
      event_latent_reset_o3,
      event_latent_o3,
      event_lost_o3,
      event_ooo_o3,
      event_kind_o3,
      event_reset_o3,
      index_o3
    };
  end

  // Table requests
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mgmt_state <= MGMT_IDLE;
      rcv_tbl_ack <= 1'b0;
      rcv_tbl_status <= WTS_TBL_OK;
    end else begin
      rcv_tbl_ack <= 1'b0;
      case (mgmt_state)
        MGMT_IDLE: begin
          if (rcv_tbl_valid) begin
            mgmt_state <= MGMT_CHECK;
          end
        end
        MGMT_CHECK: begin
          if (rcv_init_done) begin
            if (!mgmt_op_known) begin
              rcv_tbl_ack <= 1'b1;
              rcv_tbl_status <= WTS_TBL_BAD_OP;
              mgmt_state <= MGMT_IDLE;
            end else if (!mgmt_index_ok) begin
              rcv_tbl_ack <= 1'b1;
              rcv_tbl_status <= WTS_TBL_BAD_INDEX;
              mgmt_state <= MGMT_IDLE;
            end else begin
              mgmt_state <= MGMT_WAIT;
            end
          end
        end
        MGMT_WAIT: begin
          if (op_o1 == OP_MGMT) begin
            mgmt_state <= MGMT_BUSY;
          end
        end
        default: begin
          if (mgmt_o3) begin
            rcv_tbl_ack <= 1'b1;
            rcv_tbl_status <= WTS_TBL_OK;
            mgmt_state <= MGMT_IDLE;
          end
        end
      endcase
    end
  end

  reg [WTS_TBL_DATA_W-1:0] read_data;

  always @(*) begin
    read_data = {WTS_TBL_DATA_W{1'b0}};
    read_data[WTS_RCV_T_EN_LSB] = entry_o3[WTS_RCV_E_EN_LSB];
    read_data[WTS_RCV_T_MATCH_LSB] = entry_o3[WTS_RCV_E_MATCH_LSB];
    read_data[WTS_RCV_T_TAKE_NO_SEQ_LSB] = entry_o3[WTS_RCV_E_TAKE_NO_SEQ_LSB];
    read_data[WTS_RCV_T_LATENT_EN_LSB] = entry_o3[WTS_RCV_E_LATENT_EN_LSB];
    read_data[WTS_RCV_T_PATHS_LSB+:WTS_RCV_PATHS_W] =
        entry_o3[WTS_RCV_E_PATHS_LSB+:WTS_RCV_PATHS_W];
    read_data[WTS_RCV_T_HIST_LEN_LSB+:WTS_RCV_HIST_LEN_W] =
        entry_o3[WTS_RCV_E_HIST_LEN_LSB+:WTS_RCV_HIST_LEN_W];
    read_data[WTS_RCV_T_TAKE_ANY_LSB] = entry_o3[WTS_RCV_E_TAKE_ANY_LSB];
    read_data[WTS_RCV_T_SEQ_LSB+:WTS_SEQ_W] = entry_o3[WTS_RCV_E_SEQ_LSB+:WTS_SEQ_W];
    read_data[WTS_RCV_T_TIMEOUT_LSB+:WTS_RCV_PERIOD_W] =
        entry_o3[WTS_RCV_E_TIMEOUT_LSB+:WTS_RCV_PERIOD_W];
    read_data[WTS_RCV_T_LIMIT_LSB+:WTS_RCV_LIMIT_W] =
        entry_o3[WTS_RCV_E_LIMIT_LSB+:WTS_RCV_LIMIT_W];
    read_data[WTS_RCV_T_TEST_PERIOD_LSB+:WTS_RCV_PERIOD_W] =
        entry_o3[WTS_RCV_E_TEST_PERIOD_LSB+:WTS_RCV_PERIOD_W];
    read_data[WTS_RCV_T_RESET_PERIOD_LSB+:WTS_RCV_RESET_PERIOD_W] =
        entry_o3[WTS_RCV_E_RESET_PERIOD_LSB+:WTS_RCV_RESET_PERIOD_W];
    read_data[WTS_RCV_T_HISTORY_LSB+:HIST_W] = entry_o3[WTS_RCV_E_HISTORY_LSB+:HIST_W];
  end

  always @(posedge clk) begin
    if (mgmt_state == MGMT_IDLE && rcv_tbl_valid) begin
      mgmt_op <= csr_tbl_op;
      mgmt_index <= csr_tbl_index[WTS_RECOVERY_W-1:0];
      mgmt_index_ok <= (csr_tbl_index < INDEX_LIMIT);
      mgmt_wdata <= csr_tbl_wdata;
    end
    rcv_tbl_rdata <= (mgmt_o3 && !mgmt_is_write) ? read_data : {WTS_TBL_DATA_W{1'b0}};
  end

endmodule

// rx stream front end

module wts_rx_stream (
    clk,
    rst_n,
    mac_valid,
    mac_data,
    mac_keep,
    mac_last,
    mac_user,
    mac_sof,
    mac_sof_offset,
    port_enable,
    port_reset,
    max_len,
    rx_latency,
    ptp_addend_d1,
    ptp_time_d3,
    ptp_resid_d3,
    beat_pop,
    hdr_pop,
    end_pop,
    stat_pop,
    beat_req,
    beat_backlog,
    beat_head,
    beat_head_first,
    hdr_ready,
    end_owed,
    hdr_data,
    hdr_ts,
    hdr_resid,
    end_req,
    end_len,
    end_flags,
    stat_req,
    stat_rec
);

  `include "wts_defs.vh"
  `include "wts_rx.vh"

  localparam integer HDR_PTR_W = $clog2(WTS_RX_HDR_DEPTH);
  localparam integer END_PTR_W = $clog2(WTS_RX_END_DEPTH);
  localparam integer BEAT_PTR_W = $clog2(WTS_RX_BEAT_DEPTH);
  localparam integer HDR_COUNT_W = $clog2(WTS_RX_HDR_DEPTH + 1);
  localparam integer END_COUNT_W = $clog2(WTS_RX_END_DEPTH + 1);
  localparam integer BEAT_COUNT_W = $clog2(WTS_RX_BEAT_DEPTH + 1);
  localparam integer WORD_W = WTS_WORD_DATA_W;
  localparam integer BYTES_W = WTS_BEAT_BYTES_W;
  localparam [HDR_COUNT_W-1:0] HDR_FULL = WTS_RX_HDR_DEPTH[HDR_COUNT_W-1:0];
  localparam [END_COUNT_W-1:0] END_FULL = WTS_RX_END_DEPTH[END_COUNT_W-1:0];
  localparam [BEAT_COUNT_W-1:0] BEAT_URGENT = WTS_RX_BEAT_URGENT[BEAT_COUNT_W-1:0];
  localparam [BEAT_COUNT_W-1:0] BEAT_DEPTH = WTS_RX_BEAT_DEPTH[BEAT_COUNT_W-1:0];
  localparam [WTS_RX_COUNT_W-1:0] COUNT_MAX = {WTS_RX_COUNT_W{1'b1}};
  localparam [WTS_RX_COUNT_W-1:0] HDR_BYTES = WTS_HDR_BYTES[WTS_RX_COUNT_W-1:0];
  localparam integer WORD_INDEX_W = WTS_RX_COUNT_W - 3;

  input wire clk;
  input wire rst_n;
  input wire mac_valid;
  input wire [WORD_W-1:0] mac_data;
  input wire [WTS_WORD_KEEP_W-1:0] mac_keep;
  input wire mac_last;
  input wire mac_user;
  input wire mac_sof;
  input wire [WTS_SUBCYCLE_W-1:0] mac_sof_offset;
  input wire port_enable;
  input wire port_reset;
  input wire [WTS_LEN_W-1:0] max_len;
  input wire [31:0] rx_latency;
  input wire [WTS_ADDEND_W-1:0] ptp_addend_d1;
  input wire [WTS_TIME_W-1:0] ptp_time_d3;
  input wire [WTS_RESID_W-1:0] ptp_resid_d3;
  input wire beat_pop;
  input wire hdr_pop;
  input wire end_pop;
  input wire stat_pop;
  output wire beat_req;
  output wire beat_backlog;
  output wire [WTS_BEAT_W-1:0] beat_head;
  output wire beat_head_first;
  output wire hdr_ready;
  output wire end_owed;
  output wire [WTS_HDR_DATA_W-1:0] hdr_data;
  output wire [WTS_TIME_W-1:0] hdr_ts;
  output wire [WTS_RESID_W-1:0] hdr_resid;
  output wire end_req;
  output wire [WTS_LEN_W-1:0] end_len;
  output wire [WTS_RX_FLAG_W-1:0] end_flags;
  output wire stat_req;
  output wire [WTS_RX_SREC_W-1:0] stat_rec;

  // CRC over one byte
  function [31:0] crc_byte;
    input [31:0] crc;
    input [7:0] data;
    integer b;
    begin
      crc_byte = crc ^ {24'h000000, data};
      for (b = 0; b < 8; b = b + 1) begin
        crc_byte = {1'b0, crc_byte[31:1]} ^ (crc_byte[0] ? WTS_RX_CRC_POLY : 32'h0000_0000);
      end
    end
  endfunction

  // CRC over a full word
  function [31:0] crc_word;
    input [31:0] crc;
    input [WORD_W-1:0] data;
    integer i;
    begin
      crc_word = crc;
      for (i = 0; i < 8; i = i + 1) begin
        crc_word = crc_byte(crc_word, data[8*i+:8]);
      end
    end
  endfunction

  // CRC over the valid bytes of half a word
  function [31:0] crc_half;
    input [31:0] crc;
    input [31:0] data;
    input [2:0] count;
    integer i;
    begin
      crc_half = crc;
      for (i = 0; i < 4; i = i + 1) begin
        if (i < count) begin
          crc_half = crc_byte(crc_half, data[8*i+:8]);
        end
      end
    end
  endfunction

  // Input register
  reg in_valid_s1;
  reg [WORD_W-1:0] in_data_s1;
  reg [WTS_WORD_KEEP_W-1:0] in_keep_s1;
  reg in_last_s1;
  reg in_user_s1;
  reg in_sof_s1;
  reg [WTS_SUBCYCLE_W-1:0] in_offset_s1;

  // Frame state
  reg frm_active;
  reg frm_discard;
  reg frm_committed;
  reg [WTS_RX_COUNT_W-1:0] frm_count;
  reg [WTS_LEN_W-1:0] frm_stored;
  reg frm_any_beat;
  reg [31:0] frm_crc;
  reg [WORD_W-1:0] frm_prev;
  reg [WTS_BEAT_DATA_W-1:0] frm_pack;
  reg [1:0] frm_pack_words;
  reg [END_PTR_W-1:0] frm_end_index;
  reg strobe_seen;

  // Timestamp of the latest frame start
  reg [WTS_TIME_W-1:0] ts_result;
  reg [WTS_RESID_W-1:0] ts_result_resid;

  // Header entries
  reg [WTS_HDR_DATA_W-1:0] hq_data[0:WTS_RX_HDR_DEPTH-1];
  reg [WTS_TIME_W-1:0] hq_ts[0:WTS_RX_HDR_DEPTH-1];
  reg [WTS_RESID_W-1:0] hq_resid[0:WTS_RX_HDR_DEPTH-1];
  reg [HDR_PTR_W-1:0] hq_wr;
  reg [HDR_PTR_W-1:0] hq_rd;
  reg [HDR_COUNT_W-1:0] hq_count;
  reg [HDR_COUNT_W-1:0] hq_first_done;

  // End entries
  reg [WTS_LEN_W-1:0] ea_len[0:WTS_RX_END_DEPTH-1];
  reg [WTS_RX_FLAG_W-1:0] ea_flags[0:WTS_RX_END_DEPTH-1];
  reg [WTS_RX_END_DEPTH-1:0] ea_done;
  reg [END_PTR_W-1:0] ea_wr;
  reg [END_PTR_W-1:0] ea_rd;
  reg [END_COUNT_W-1:0] ea_count;

  // Beat queue
  reg [WTS_BEAT_DATA_W-1:0] bq_data[0:WTS_RX_BEAT_DEPTH-1];
  reg [BYTES_W-1:0] bq_bytes[0:WTS_RX_BEAT_DEPTH-1];
  reg [WTS_RX_BEAT_DEPTH-1:0] bq_first;
  reg [WTS_RX_BEAT_DEPTH-1:0] bq_last;
  reg [WTS_RX_BEAT_DEPTH-1:0] bq_err;
  reg [BEAT_PTR_W-1:0] bq_wr;
  reg [BEAT_PTR_W-1:0] bq_rd;
  reg [BEAT_COUNT_W-1:0] bq_count;
  reg [BEAT_COUNT_W-1:0] bq_uncommitted;

  // End pipeline
  reg e1_valid;
  reg e1_push;
  reg e1_check;
  reg e1_record;
  reg e1_stat;
  reg e1_down;
  reg [WTS_BEAT_DATA_W-1:0] e1_beat;
  reg [BYTES_W-1:0] e1_bytes;
  reg e1_first;
  reg [WTS_LEN_W-1:0] e1_len;
  reg [WTS_RX_FLAG_W-1:0] e1_flags;
  reg e1_runt;
  reg [END_PTR_W-1:0] e1_end_index;
  reg [31:0] e1_crc;
  reg [WORD_W-1:0] e1_tail;
  reg [3:0] e1_tail_count;

  reg e2_valid;
  reg e2_push;
  reg e2_check;
  reg e2_record;
  reg e2_stat;
  reg e2_down;
  reg [WTS_BEAT_DATA_W-1:0] e2_beat;
  reg [BYTES_W-1:0] e2_bytes;
  reg e2_first;
  reg [WTS_LEN_W-1:0] e2_len;
  reg [WTS_RX_FLAG_W-1:0] e2_flags;
  reg e2_runt;
  reg [END_PTR_W-1:0] e2_end_index;
  reg [31:0] e2_crc;
  reg [31:0] e2_tail;
  reg [2:0] e2_tail_count;

  // Word decode
  reg [3:0] word_bytes;
  integer k;
  always @(*) begin
    word_bytes = 4'd0;
    for (k = 0; k < WTS_WORD_KEEP_W; k = k + 1) begin
      if (in_keep_s1[k]) begin
        word_bytes = k[3:0] + 4'd1;
      end
    end
  end

  wire word_first = in_valid_s1 && !frm_active;
  wire [WTS_RX_COUNT_W-1:0] count_before = word_first ? {WTS_RX_COUNT_W{1'b0}} : frm_count;
  wire [WTS_RX_COUNT_W:0] count_sum = {1'b0, count_before} + {{(WTS_RX_COUNT_W - 3) {1'b0}}, word_bytes};
  wire [WTS_RX_COUNT_W-1:0] count_after = count_sum[WTS_RX_COUNT_W] ? COUNT_MAX
      : count_sum[WTS_RX_COUNT_W-1:0];
  wire [WORD_INDEX_W-1:0] word_index = count_before[WTS_RX_COUNT_W-1:3];
  wire hq_full = (hq_count == HDR_FULL);
  wire ea_full = (ea_count == END_FULL);
  wire start_drop = word_first && (!port_enable || hq_full || ea_full);
  wire word_keep = in_valid_s1 && (word_first ? !start_drop : !frm_discard);
  wire [31:0] crc_base = word_first ? WTS_RX_CRC_INIT : frm_crc;
  wire over_limit = ({1'b0, count_after} > {2'b00, max_len});
  wire commit_now = word_keep && !frm_committed && (count_after >= HDR_BYTES) && !over_limit;
  wire committed = frm_committed || commit_now;
  wire runt_now = word_keep && in_last_s1 && !committed && !over_limit;
  wire oversize_now = word_keep && over_limit;
  wire last_now = word_keep && in_last_s1 && committed && !over_limit;
  wire abort_now = !in_valid_s1 && frm_active && port_reset;
  wire end_now = oversize_now || last_now || (abort_now && !frm_discard && frm_committed);

  // Confirmed bytes of the held word and this word at a frame end
  reg [4:0] end_confirmed;
  always @(*) begin
    if (abort_now) begin
      end_confirmed = 5'd8;
    end else if (oversize_now) begin
      end_confirmed = max_len[4:0] + 5'd4 - {count_before[4:3], 3'b000};
    end else begin
      end_confirmed = {1'b0, word_bytes} + 5'd4;
    end
  end
  wire [3:0] end_frag_bytes = (end_confirmed > 5'd8) ? end_confirmed[3:0] - 4'd8 : 4'd0;

  // Queue space; every frame keeps one entry for its last beat
  wire [BEAT_COUNT_W-1:0] bq_free = BEAT_DEPTH - bq_count;
  wire bq_room = (bq_free > {{(BEAT_COUNT_W - 1) {1'b0}}, 1'b1});

  // Beats completed this cycle
  wire mid_insert = word_keep && !word_first && !in_last_s1 && !over_limit;
  wire mid_full = mid_insert && (frm_pack_words == 2'd3);
  wire end_full = end_now && (frm_pack_words == 2'd3) && (end_frag_bytes != 4'd0);
  wire full_beat = mid_full || end_full;
  wire [WTS_BEAT_DATA_W-1:0] full_beat_data = {frm_prev, frm_pack[3*WORD_W-1:0]};
  wire overflow_now = full_beat && !bq_room;
  wire push_mid = full_beat && bq_room;
  wire overflow_drop = overflow_now && !committed;
  wire overflow_cut = overflow_now && committed;

  // Last beat of a frame that ends normally
  wire [1:0] pack_next = frm_pack_words + 2'd1;
  reg [WTS_BEAT_DATA_W-1:0] end_beat;
  reg [BYTES_W-1:0] end_beat_bytes;
  always @(*) begin
    end_beat = frm_pack;
    if (frm_pack_words == 2'd3 && end_frag_bytes != 4'd0) begin
      end_beat = {frm_pack[WTS_BEAT_DATA_W-1:WORD_W], in_data_s1};
      end_beat_bytes = {2'b00, end_frag_bytes};
    end else begin
      end_beat[frm_pack_words*WORD_W+:WORD_W] = frm_prev;
      if (frm_pack_words != 2'd3) begin
        end_beat[pack_next*WORD_W+:WORD_W] = in_data_s1;
      end
      end_beat_bytes = {frm_pack_words, 3'b000} + {1'b0, end_confirmed};
    end
  end

  wire [WTS_LEN_W-1:0] stored_after_mid = frm_stored + (push_mid ? 11'd32 : 11'd0);

  // Count bytes and hold the unconfirmed word
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_s1 <= 1'b0;
      in_sof_s1 <= 1'b0;
      frm_active <= 1'b0;
      frm_discard <= 1'b0;
      frm_committed <= 1'b0;
      frm_count <= {WTS_RX_COUNT_W{1'b0}};
      frm_stored <= {WTS_LEN_W{1'b0}};
      frm_any_beat <= 1'b0;
      frm_pack_words <= 2'd0;
      frm_end_index <= {END_PTR_W{1'b0}};
      strobe_seen <= 1'b0;
    end else begin
      in_valid_s1 <= mac_valid;
      in_sof_s1   <= mac_sof;

      // Match start-of-frame strobes to frames
      if (port_reset) begin
        strobe_seen <= 1'b0;
      end else if (word_first) begin
        strobe_seen <= 1'b0;
      end else if (in_sof_s1) begin
        strobe_seen <= 1'b1;
      end

      // Advance the frame
      if (abort_now) begin
        frm_active <= 1'b0;
        frm_discard <= 1'b0;
        frm_committed <= 1'b0;
        frm_pack_words <= 2'd0;
      end else if (in_valid_s1) begin
        frm_active <= !in_last_s1;
        frm_count  <= count_after;
        if (word_first) begin
          frm_discard <= start_drop;
          frm_committed <= 1'b0;
          frm_stored <= {WTS_LEN_W{1'b0}};
          frm_any_beat <= 1'b0;
          frm_pack_words <= 2'd0;
        end
        if (in_last_s1) begin
          frm_discard <= 1'b0;
          frm_committed <= 1'b0;
          frm_pack_words <= 2'd0;
        end else if (oversize_now || overflow_now) begin
          frm_discard <= 1'b1;
        end
        if (commit_now && !in_last_s1) begin
          frm_committed <= 1'b1;
          frm_end_index <= ea_wr;
        end
        if (mid_insert && !overflow_now) begin
          frm_pack_words <= frm_pack_words + 2'd1;
        end
        if (push_mid) begin
          frm_stored   <= stored_after_mid;
          frm_any_beat <= 1'b1;
        end
      end
    end
  end

  // Hold the word and pack confirmed words
  always @(posedge clk) begin
    in_data_s1   <= mac_data;
    in_keep_s1   <= mac_keep;
    in_last_s1   <= mac_last;
    in_user_s1   <= mac_user;
    in_offset_s1 <= mac_sof_offset;
    if (word_keep) begin
      frm_prev <= in_data_s1;
      if (!in_last_s1) begin
        frm_crc <= crc_word(crc_base, in_data_s1);
      end
      if (mid_insert) begin
        frm_pack[frm_pack_words*WORD_W+:WORD_W] <= frm_prev;
      end
    end
  end

  // Start a timestamp at the strobe, or at a first word without one
  wire stamp_launch = (in_sof_s1 && !strobe_seen && !port_reset)
      || (word_first && !strobe_seen && !in_sof_s1);
  wire [WTS_SUBCYCLE_W-1:0] stamp_offset = in_sof_s1 ? in_offset_s1 : {WTS_SUBCYCLE_W{1'b0}};
  wire stamp_valid;
  wire [WTS_TIME_W-1:0] stamp_ts;
  wire [WTS_RESID_W-1:0] stamp_ts_resid;

  wts_rx_stamp u_stamp (
      .clk(clk),
      .rst_n(rst_n),
      .stamp_launch(stamp_launch),
      .stamp_offset(stamp_offset),
      .stamp_addend(ptp_addend_d1),
      .stamp_latency(rx_latency),
      .stamp_time(ptp_time_d3),
      .stamp_resid(ptp_resid_d3),
      .stamp_valid(stamp_valid),
      .stamp_ts(stamp_ts),
      .stamp_ts_resid(stamp_ts_resid)
  );

  always @(posedge clk) begin
    if (stamp_valid) begin
      ts_result <= stamp_ts;
      ts_result_resid <= stamp_ts_resid;
    end
  end

  // Fill the header entry and copy the timestamp at commit
  always @(posedge clk) begin
    if (word_keep && word_index < WTS_RX_HDR_WORDS[WORD_INDEX_W-1:0]) begin
      hq_data[hq_wr][word_index[2:0]*WORD_W+:WORD_W] <= in_data_s1;
    end
    if (commit_now) begin
      hq_ts[hq_wr] <= ts_result;
      hq_resid[hq_wr] <= ts_result_resid;
    end
  end

  // Header and end bookkeeping
  wire first_popped = beat_pop && bq_first[bq_rd];
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hq_wr <= {HDR_PTR_W{1'b0}};
      hq_rd <= {HDR_PTR_W{1'b0}};
      hq_count <= {HDR_COUNT_W{1'b0}};
      hq_first_done <= {HDR_COUNT_W{1'b0}};
      ea_wr <= {END_PTR_W{1'b0}};
      ea_rd <= {END_PTR_W{1'b0}};
      ea_count <= {END_COUNT_W{1'b0}};
      ea_done <= {WTS_RX_END_DEPTH{1'b0}};
    end else begin
      if (commit_now) begin
        hq_wr <= hq_wr + 1'b1;
        ea_wr <= ea_wr + 1'b1;
        ea_done[ea_wr] <= 1'b0;
      end
      if (hdr_pop) begin
        hq_rd <= hq_rd + 1'b1;
      end
      hq_count <= hq_count + {{(HDR_COUNT_W - 1) {1'b0}}, commit_now}
          - {{(HDR_COUNT_W - 1) {1'b0}}, hdr_pop};
      hq_first_done <= hq_first_done + {{(HDR_COUNT_W - 1) {1'b0}}, first_popped}
          - {{(HDR_COUNT_W - 1) {1'b0}}, hdr_pop};
      if (end_pop) begin
        ea_rd <= ea_rd + 1'b1;
      end
      ea_count <= ea_count + {{(END_COUNT_W - 1) {1'b0}}, commit_now}
          - {{(END_COUNT_W - 1) {1'b0}}, end_pop};
      if (e2_valid && e2_record) begin
        ea_done[e2_end_index] <= 1'b1;
      end
    end
  end

  // Open the end pipeline
  wire e0_valid = end_now || runt_now || overflow_now || start_drop
      || (abort_now && !frm_discard && !frm_committed);
  wire e0_push = end_now || overflow_cut;
  wire e0_check = last_now && !overflow_cut;
  wire e0_record = end_now || overflow_cut;
  wire e0_stat = 1'b1;
  wire e0_runt = runt_now;
  wire e0_down = start_drop && !port_enable;
  reg [WTS_RX_FLAG_W-1:0] e0_flags;
  always @(*) begin
    e0_flags = {WTS_RX_FLAG_W{1'b0}};
    if (overflow_now || (start_drop && port_enable)) begin
      e0_flags[WTS_RX_FLAG_OVERFLOW] = 1'b1;
    end else if (oversize_now) begin
      e0_flags[WTS_RX_FLAG_OVERSIZE] = 1'b1;
    end else if (abort_now) begin
      e0_flags[WTS_RX_FLAG_MACERR] = 1'b1;
    end else if (last_now) begin
      e0_flags[WTS_RX_FLAG_MACERR] = in_user_s1;
    end
  end
  wire [BYTES_W-1:0] e0_bytes = overflow_cut ? 6'd32 : end_beat_bytes;
  wire [WTS_LEN_W-1:0] e0_len = e0_push ? stored_after_mid + {5'd0, e0_bytes} : {WTS_LEN_W{1'b0}};
  wire e0_first = overflow_cut ? !frm_any_beat : !(frm_any_beat || push_mid);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e1_valid <= 1'b0;
      e2_valid <= 1'b0;
    end else begin
      e1_valid <= e0_valid;
      e2_valid <= e1_valid;
    end
  end

  // Carry the last beat while the FCS check completes
  always @(posedge clk) begin
    e1_push <= e0_push;
    e1_check <= e0_check;
    e1_record <= e0_record;
    e1_stat <= e0_stat;
    e1_down <= e0_down;
    e1_beat <= overflow_cut ? full_beat_data : end_beat;
    e1_bytes <= e0_bytes;
    e1_first <= e0_first;
    e1_len <= e0_len;
    e1_flags <= e0_flags;
    e1_runt <= e0_runt;
    e1_end_index <= commit_now ? ea_wr : frm_end_index;
    e1_crc <= crc_base;
    e1_tail <= in_data_s1;
    e1_tail_count <= word_bytes;

    e2_push <= e1_push;
    e2_check <= e1_check;
    e2_record <= e1_record;
    e2_stat <= e1_stat;
    e2_down <= e1_down;
    e2_beat <= e1_beat;
    e2_bytes <= e1_bytes;
    e2_first <= e1_first;
    e2_len <= e1_len;
    e2_flags <= e1_flags;
    e2_runt <= e1_runt;
    e2_end_index <= e1_end_index;
    e2_crc <= crc_half(e1_crc, e1_tail[31:0], (e1_tail_count > 4'd4) ? 3'd4 : e1_tail_count[2:0]);
    e2_tail <= e1_tail[63:32];
    e2_tail_count <= (e1_tail_count > 4'd4) ? e1_tail_count[2:0] - 3'd4 : 3'd0;
  end

  // Finish the FCS check
  wire [31:0] e2_crc_final = crc_half(e2_crc, e2_tail, e2_tail_count);
  wire e2_fcs_bad = e2_check && (e2_crc_final != WTS_RX_CRC_RESIDUE);
  reg [WTS_RX_FLAG_W-1:0] e2_flags_final;
  always @(*) begin
    e2_flags_final = e2_flags;
    e2_flags_final[WTS_RX_FLAG_FCS] = e2_fcs_bad;
  end
  wire e2_err = |e2_flags_final;

  // Record the end of the frame
  always @(posedge clk) begin
    if (e2_valid && e2_record) begin
      ea_len[e2_end_index]   <= e2_len;
      ea_flags[e2_end_index] <= e2_flags_final;
    end
  end

  // Push beats
  wire push_end = e2_valid && e2_push;
  wire bq_push = push_mid || push_end;
  wire [BEAT_COUNT_W-1:0] bq_rewind = (overflow_drop || runt_now || (abort_now && !frm_discard && !frm_committed))
      ? bq_uncommitted : {BEAT_COUNT_W{1'b0}};
  always @(posedge clk) begin
    if (bq_push) begin
      bq_data[bq_wr]  <= push_end ? e2_beat : full_beat_data;
      bq_bytes[bq_wr] <= push_end ? e2_bytes : 6'd32;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bq_wr <= {BEAT_PTR_W{1'b0}};
      bq_rd <= {BEAT_PTR_W{1'b0}};
      bq_count <= {BEAT_COUNT_W{1'b0}};
      bq_uncommitted <= {BEAT_COUNT_W{1'b0}};
      bq_first <= {WTS_RX_BEAT_DEPTH{1'b0}};
      bq_last <= {WTS_RX_BEAT_DEPTH{1'b0}};
      bq_err <= {WTS_RX_BEAT_DEPTH{1'b0}};
    end else begin
      if (bq_push) begin
        bq_first[bq_wr] <= push_end ? e2_first : !frm_any_beat;
        bq_last[bq_wr]  <= push_end;
        bq_err[bq_wr]   <= push_end && e2_err;
      end
      bq_wr <= bq_wr + {{(BEAT_PTR_W - 1) {1'b0}}, bq_push} - bq_rewind[BEAT_PTR_W-1:0];
      if (beat_pop) begin
        bq_rd <= bq_rd + 1'b1;
      end
      bq_count <= bq_count + {{(BEAT_COUNT_W - 1) {1'b0}}, bq_push}
          - {{(BEAT_COUNT_W - 1) {1'b0}}, beat_pop} - bq_rewind;
      if (commit_now || bq_rewind != {BEAT_COUNT_W{1'b0}}) begin
        bq_uncommitted <= {BEAT_COUNT_W{1'b0}};
      end else if (push_mid && !committed) begin
        bq_uncommitted <= bq_uncommitted + 1'b1;
      end
    end
  end

  // Statistics queue
  reg [WTS_RX_SREC_W-1:0] stat_push_rec;
  always @(*) begin
    stat_push_rec = {WTS_RX_SREC_W{1'b0}};
    stat_push_rec[WTS_RX_SREC_LEN_LSB+:WTS_LEN_W] = e2_len;
    stat_push_rec[WTS_RX_SREC_GOOD] = !e2_err && !e2_runt && !e2_down;
    stat_push_rec[WTS_RX_SREC_FCS] = e2_flags_final[WTS_RX_FLAG_FCS];
    stat_push_rec[WTS_RX_SREC_RUNT] = e2_runt;
    stat_push_rec[WTS_RX_SREC_OVERSIZE] = e2_flags_final[WTS_RX_FLAG_OVERSIZE];
    stat_push_rec[WTS_RX_SREC_MACERR] = e2_flags_final[WTS_RX_FLAG_MACERR];
    stat_push_rec[WTS_RX_SREC_OVERFLOW] = e2_flags_final[WTS_RX_FLAG_OVERFLOW];
    stat_push_rec[WTS_RX_SREC_DOWN] = e2_down;
  end

  // The checker watches the fill level; the logic needs only empty
  wire stat_empty;
  /* verilator lint_off UNUSEDSIGNAL */
  wire stat_full;
  wire [$clog2(WTS_RX_STAT_DEPTH+1)-1:0] stat_count;
  /* verilator lint_on UNUSEDSIGNAL */

  wts_fifo #(
      .WIDTH(WTS_RX_SREC_W),
      .DEPTH(WTS_RX_STAT_DEPTH)
  ) u_stat_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(e2_valid && e2_stat),
      .push_data(stat_push_rec),
      .full(stat_full),
      .pop(stat_pop),
      .pop_data(stat_rec),
      .empty(stat_empty),
      .count(stat_count)
  );

  // Requests to the arbiters
  wire [BEAT_COUNT_W-1:0] bq_issuable = bq_count - bq_uncommitted;
  assign beat_req = (bq_issuable != {BEAT_COUNT_W{1'b0}});
  assign beat_backlog = beat_req && (bq_count >= BEAT_URGENT);
  assign beat_head_first = bq_first[bq_rd];
  assign beat_head[WTS_BEAT_DATA_LSB+:WTS_BEAT_DATA_W] = bq_data[bq_rd];
  assign beat_head[WTS_BEAT_STREAM_LSB+:WTS_STREAM_W] = {WTS_STREAM_W{1'b0}};
  assign beat_head[WTS_BEAT_FIRST_LSB] = bq_first[bq_rd];
  assign beat_head[WTS_BEAT_LAST_LSB] = bq_last[bq_rd];
  assign beat_head[WTS_BEAT_BYTES_LSB+:WTS_BEAT_BYTES_W] = bq_bytes[bq_rd];
  assign beat_head[WTS_BEAT_ERR_LSB] = bq_err[bq_rd];

  assign hdr_ready = (hq_first_done != {HDR_COUNT_W{1'b0}});

  // Hold the next header until the end token of the frame before it is out
  assign end_owed = (ea_count != {{(END_COUNT_W - HDR_COUNT_W) {1'b0}}, hq_count});
  assign hdr_data = hq_data[hq_rd];
  assign hdr_ts = hq_ts[hq_rd];
  assign hdr_resid = hq_resid[hq_rd];

  assign end_req = (ea_count > {{(END_COUNT_W - HDR_COUNT_W) {1'b0}}, hq_count}) && ea_done[ea_rd];
  assign end_len = ea_len[ea_rd];
  assign end_flags = ea_flags[ea_rd];

  assign stat_req = !stat_empty;

endmodule

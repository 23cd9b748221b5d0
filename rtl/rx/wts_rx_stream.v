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
    stamp_ring_now,
    stamp_grant,
    stamp_done,
    stamp_done_slot,
    beat_pop,
    hdr_pop,
    end_pop,
    stat_pop,
    wr_grant,
    beat_req,
    beat_backlog,
    beat_head_first,
    beat_head_slot,
    beat_head_held,
    beat_held,
    wr_req,
    wr_urgent,
    wr_beat,
    wr_slot,
    wr_hdr,
    wr_hdr_row,
    stamp_req,
    stamp_req_ring,
    stamp_req_offset,
    stamp_req_slot,
    hdr_ready,
    end_owed,
    hdr_slot,
    hdr_beat0_held,
    hdr_beat0,
    hdr_beat1_held,
    hdr_beat1,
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
  localparam integer HOLD_PTR_W = $clog2(WTS_RX_HOLD_DEPTH);
  localparam integer HOLD_COUNT_W = $clog2(WTS_RX_HOLD_DEPTH + 1);
  localparam [HOLD_PTR_W-1:0] HOLD_LAST = WTS_RX_HOLD_DEPTH[HOLD_PTR_W-1:0] - 1'b1;
  localparam [HOLD_COUNT_W-1:0] HOLD_DEPTH = WTS_RX_HOLD_DEPTH[HOLD_COUNT_W-1:0];
  localparam integer WORD_W = WTS_WORD_DATA_W;
  localparam integer BYTES_W = WTS_BEAT_BYTES_W;
  localparam [HDR_COUNT_W-1:0] HDR_FULL = WTS_RX_HDR_DEPTH[HDR_COUNT_W-1:0];
  localparam [END_COUNT_W-1:0] END_FULL = WTS_RX_END_DEPTH[END_COUNT_W-1:0];
  localparam [BEAT_COUNT_W-1:0] BEAT_URGENT = WTS_RX_BEAT_URGENT[BEAT_COUNT_W-1:0];
  localparam [BEAT_COUNT_W-1:0] BEAT_DEPTH = WTS_RX_BEAT_DEPTH[BEAT_COUNT_W-1:0];
  localparam [WTS_RX_COUNT_W-1:0] COUNT_MAX = {WTS_RX_COUNT_W{1'b1}};
  localparam [WTS_RX_COUNT_W-1:0] HDR_BYTES = WTS_HDR_BYTES[WTS_RX_COUNT_W-1:0];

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
  input wire [WTS_RX_RING_W-1:0] stamp_ring_now;
  input wire stamp_grant;
  input wire stamp_done;
  input wire [WTS_RX_HDR_SLOT_W-1:0] stamp_done_slot;
  input wire beat_pop;
  input wire hdr_pop;
  input wire end_pop;
  input wire stat_pop;
  input wire wr_grant;
  output wire beat_req;
  output wire beat_backlog;
  output wire beat_head_first;
  output wire [WTS_RX_BEAT_SLOT_W-1:0] beat_head_slot;
  output wire beat_head_held;
  output wire [WTS_BEAT_W-1:0] beat_held;
  output wire wr_req;
  output wire wr_urgent;
  output wire [WTS_BEAT_W-1:0] wr_beat;
  output wire [WTS_RX_BEAT_SLOT_W-1:0] wr_slot;
  output wire wr_hdr;
  output wire [WTS_RX_HDR_ROW_W-1:0] wr_hdr_row;
  output wire stamp_req;
  output wire [WTS_RX_RING_W-1:0] stamp_req_ring;
  output wire [WTS_SUBCYCLE_W-1:0] stamp_req_offset;
  output wire [WTS_RX_HDR_SLOT_W-1:0] stamp_req_slot;
  output wire hdr_ready;
  output wire end_owed;
  output wire [WTS_RX_HDR_SLOT_W-1:0] hdr_slot;
  output wire hdr_beat0_held;
  output wire [WTS_BEAT_DATA_W-1:0] hdr_beat0;
  output wire hdr_beat1_held;
  output wire [WTS_BEAT_DATA_W-1:0] hdr_beat1;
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
  reg [HDR_PTR_W-1:0] frm_hdr_slot;
  reg strobe_seen;

  // Timestamp request and the requests owed to each header slot
  reg stamp_req_q;
  reg [WTS_RX_RING_W-1:0] stamp_ring_q;
  reg [WTS_SUBCYCLE_W-1:0] stamp_offset_q;
  reg [HDR_PTR_W-1:0] stamp_slot_q;
  reg [WTS_RX_OWED_W-1:0] stamp_owed[0:WTS_RX_HDR_DEPTH-1];

  // Header entries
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

  // Beat region of the staging RAM
  reg [WTS_RX_BEAT_DEPTH-1:0] bq_first;
  reg [BEAT_PTR_W-1:0] bq_wr;
  reg [BEAT_PTR_W-1:0] bq_rd;
  reg [BEAT_COUNT_W-1:0] bq_count;
  reg [BEAT_COUNT_W-1:0] bq_uncommitted;

  // Beats waiting for the write port
  reg [WTS_RX_HOLD_DEPTH*WTS_BEAT_W-1:0] hold_beats;
  reg [BEAT_PTR_W-1:0] hold_slot[0:WTS_RX_HOLD_DEPTH-1];
  reg [WTS_RX_HOLD_DEPTH-1:0] hold_hdr;
  reg [WTS_RX_HOLD_DEPTH-1:0] hold_ready;
  reg [WTS_RX_HOLD_DEPTH-1:0] hold_err;
  reg [WTS_RX_HDR_ROW_W-1:0] hold_hdr_row[0:WTS_RX_HOLD_DEPTH-1];
  reg [HOLD_PTR_W-1:0] hold_wr;
  reg [HOLD_PTR_W-1:0] hold_rd;
  reg [HOLD_COUNT_W-1:0] hold_count;

  // End pipeline
  reg e1_valid;
  reg e1_push;
  reg e1_check;
  reg e1_record;
  reg e1_stat;
  reg e1_down;
  reg e1_late;
  reg [BYTES_W-1:0] e1_bytes;
  reg e1_first;
  reg [HOLD_PTR_W-1:0] e1_hold_index;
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
  reg [HOLD_PTR_W-1:0] e2_hold_index;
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

  // Staging space; every frame keeps one region slot and one held entry for
  // its last beat
  wire [BEAT_COUNT_W-1:0] bq_free = BEAT_DEPTH - bq_count;
  wire [HOLD_COUNT_W-1:0] hold_free = HOLD_DEPTH - hold_count;
  wire bq_room = (bq_free > {{(BEAT_COUNT_W - 1) {1'b0}}, 1'b1})
      && (hold_free > {{(HOLD_COUNT_W - 1) {1'b0}}, 1'b1});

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
      frm_hdr_slot <= {HDR_PTR_W{1'b0}};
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
          frm_hdr_slot  <= hq_wr;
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

  // A frame takes the header slot that is next when its timestamp starts,
  // because it commits after its own strobe and the frame before it commits
  // before that strobe. A request still waiting for the shared pipeline
  // belongs to a frame that ended, so a new start replaces it when that frame
  // took no slot. If it did, or if every header slot is taken, the new start
  // is dropped and its frame keeps a stale timestamp, which only traffic
  // beyond line rate can cause.
  wire stamp_waiting = stamp_req_q && !stamp_grant;
  wire stamp_replace = stamp_launch && stamp_waiting && (stamp_slot_q == hq_wr);
  wire stamp_clash = stamp_launch && ((stamp_waiting && (stamp_slot_q != hq_wr)) || hq_full);
  wire stamp_accept = stamp_launch && !stamp_clash;
  wire stamp_owe = stamp_accept && !stamp_replace;

  always @(posedge clk) begin
    if (stamp_accept) begin
      stamp_ring_q   <= stamp_ring_now;
      stamp_offset_q <= stamp_offset;
      stamp_slot_q   <= hq_wr;
    end
  end

  // Count the timestamps owed to each header slot
  integer o;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stamp_req_q <= 1'b0;
      for (o = 0; o < WTS_RX_HDR_DEPTH; o = o + 1) begin
        stamp_owed[o] <= {WTS_RX_OWED_W{1'b0}};
      end
    end else begin
      if (stamp_accept) begin
        stamp_req_q <= 1'b1;
      end else if (stamp_grant) begin
        stamp_req_q <= 1'b0;
      end
      for (o = 0; o < WTS_RX_HDR_DEPTH; o = o + 1) begin
        stamp_owed[o] <= stamp_owed[o]
            + {{(WTS_RX_OWED_W - 1) {1'b0}}, stamp_owe && (hq_wr == o[HDR_PTR_W-1:0])}
            - {{(WTS_RX_OWED_W - 1) {1'b0}}, stamp_done && (stamp_done_slot == o[HDR_PTR_W-1:0])};
      end
    end
  end

  assign stamp_req = stamp_req_q;
  assign stamp_req_ring = stamp_ring_q;
  assign stamp_req_offset = stamp_offset_q;
  assign stamp_req_slot = stamp_slot_q;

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
  wire e0_hdr_beat = (overflow_cut || !push_mid) ? (frm_stored == 11'd32) : (frm_stored == 11'd0);
  wire [HDR_PTR_W-1:0] e0_hdr_slot = commit_now ? hq_wr : frm_hdr_slot;
  wire end_split = end_full && !overflow_now;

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
    e1_late <= end_split;
    e1_bytes <= e0_bytes;
    e1_first <= e0_first;
    e1_hold_index <= hold_wr;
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
    e2_hold_index <= e1_late ? hold_wr : e1_hold_index;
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

  // Push beats into the held entries and the beat region. The closing beat
  // is pushed when the frame ends and may be written once the FCS check has
  // set its error flag. After a full beat in the same cycle it follows one
  // cycle later, holding only the tail word.
  wire push_end_now = e0_push && !end_split;
  wire push_end_late = e1_valid && e1_push && e1_late;
  wire push_end = push_end_now || push_end_late;
  wire mark_end = e2_valid && e2_push;
  wire bq_push = push_mid || push_end;
  wire [BEAT_COUNT_W-1:0] bq_rewind = (overflow_drop || runt_now || (abort_now && !frm_discard && !frm_committed))
      ? bq_uncommitted : {BEAT_COUNT_W{1'b0}};
  wire push_first = push_end_late ? e1_first : push_end_now ? e0_first : !frm_any_beat;
  reg [WTS_BEAT_W-1:0] push_beat;
  always @(*) begin
    push_beat = {WTS_BEAT_W{1'b0}};
    if (push_end_late) begin
      push_beat[WTS_BEAT_DATA_LSB+:WORD_W] = e1_tail;
    end else if (push_end_now && !overflow_cut) begin
      push_beat[WTS_BEAT_DATA_LSB+:WTS_BEAT_DATA_W] = end_beat;
    end else begin
      push_beat[WTS_BEAT_DATA_LSB+:WTS_BEAT_DATA_W] = full_beat_data;
    end
    push_beat[WTS_BEAT_FIRST_LSB] = push_first;
    push_beat[WTS_BEAT_LAST_LSB] = push_end;
    push_beat[WTS_BEAT_BYTES_LSB+:WTS_BEAT_BYTES_W] = push_end_late ? e1_bytes
        : push_end_now ? e0_bytes : 6'd32;
  end

  // Beats 0 and 1 also go to the header region
  wire push_hdr = push_end_late ? 1'b0 : push_end_now ? e0_hdr_beat
      : (frm_stored == 11'd0 || frm_stored == 11'd32);
  wire [WTS_RX_HDR_ROW_W-1:0] push_hdr_row = push_end_now ? {e0_hdr_slot, 1'b1}
      : (frm_stored == 11'd0) ? {hq_wr, 1'b0} : {frm_hdr_slot, 1'b1};

  // Drop the uncommitted beat from the held entries unless it is written now
  wire hold_rewind = (bq_rewind != {BEAT_COUNT_W{1'b0}})
      && (hold_count > {{(HOLD_COUNT_W - 1) {1'b0}}, wr_grant});
  wire [HOLD_PTR_W-1:0] hold_wr_next = (hold_wr == HOLD_LAST) ? {HOLD_PTR_W{1'b0}} : hold_wr + 1'b1;
  wire [HOLD_PTR_W-1:0] hold_wr_prev = (hold_wr == {HOLD_PTR_W{1'b0}}) ? HOLD_LAST : hold_wr - 1'b1;
  wire [HOLD_PTR_W-1:0] hold_rd_next = (hold_rd == HOLD_LAST) ? {HOLD_PTR_W{1'b0}} : hold_rd + 1'b1;

  // Keep the held beats in a vector, because an array of three is mapped
  // to four words
  integer w;
  always @(posedge clk) begin
    for (w = 0; w < WTS_RX_HOLD_DEPTH; w = w + 1) begin
      if (bq_push && hold_wr == w[HOLD_PTR_W-1:0]) begin
        hold_beats[w*WTS_BEAT_W+:WTS_BEAT_W] <= push_beat;
      end
    end
    if (bq_push) begin
      hold_slot[hold_wr] <= bq_wr;
      hold_hdr_row[hold_wr] <= push_hdr_row;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bq_wr <= {BEAT_PTR_W{1'b0}};
      bq_rd <= {BEAT_PTR_W{1'b0}};
      bq_count <= {BEAT_COUNT_W{1'b0}};
      bq_uncommitted <= {BEAT_COUNT_W{1'b0}};
      bq_first <= {WTS_RX_BEAT_DEPTH{1'b0}};
      hold_hdr <= {WTS_RX_HOLD_DEPTH{1'b0}};
      hold_ready <= {WTS_RX_HOLD_DEPTH{1'b0}};
      hold_err <= {WTS_RX_HOLD_DEPTH{1'b0}};
      hold_wr <= {HOLD_PTR_W{1'b0}};
      hold_rd <= {HOLD_PTR_W{1'b0}};
      hold_count <= {HOLD_COUNT_W{1'b0}};
    end else begin
      if (bq_push) begin
        bq_first[bq_wr] <= push_first;
        hold_hdr[hold_wr] <= push_hdr;
        hold_ready[hold_wr] <= !push_end;
        hold_err[hold_wr] <= 1'b0;
      end
      if (mark_end) begin
        hold_ready[e2_hold_index] <= 1'b1;
        hold_err[e2_hold_index]   <= e2_err;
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

      if (bq_push) begin
        hold_wr <= hold_wr_next;
      end else if (hold_rewind) begin
        hold_wr <= hold_wr_prev;
      end
      if (wr_grant) begin
        hold_rd <= hold_rd_next;
      end
      hold_count <= hold_count + {{(HOLD_COUNT_W - 1) {1'b0}}, bq_push}
          - {{(HOLD_COUNT_W - 1) {1'b0}}, wr_grant} - {{(HOLD_COUNT_W - 1) {1'b0}}, hold_rewind};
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

  // Held entries in order from the oldest
  reg [WTS_RX_HOLD_DEPTH-1:0] hold_valid;
  integer h;
  always @(*) begin
    for (h = 0; h < WTS_RX_HOLD_DEPTH; h = h + 1) begin
      if (hold_rd <= hold_wr) begin
        hold_valid[h] = (h >= hold_rd) && (h < hold_wr);
      end else begin
        hold_valid[h] = (h >= hold_rd) || (h < hold_wr);
      end
      if (hold_count == HOLD_DEPTH) begin
        hold_valid[h] = 1'b1;
      end
    end
  end

  // Write requests
  reg [WTS_BEAT_W-1:0] wr_beat_entry;
  reg [WTS_BEAT_W-1:0] held_beat_entry;
  assign wr_req = (hold_count != {HOLD_COUNT_W{1'b0}}) && hold_ready[hold_rd];
  assign wr_urgent = (hold_count >= HOLD_DEPTH - 1'b1);
  assign wr_beat = wr_beat_entry;
  assign wr_slot = hold_slot[hold_rd];
  assign wr_hdr = hold_hdr[hold_rd];
  assign wr_hdr_row = hold_hdr_row[hold_rd];

  // Beat requests; a head beat not yet written comes from its held entry
  wire [BEAT_COUNT_W-1:0] bq_issuable = bq_count - bq_uncommitted;
  wire [HOLD_COUNT_W-1:0] held_offset = hold_count - bq_count[HOLD_COUNT_W-1:0];
  wire [HOLD_PTR_W:0] held_sum = {1'b0, hold_rd} + {1'b0, held_offset};
  wire [HOLD_PTR_W-1:0] held_index = (held_sum > {1'b0, HOLD_LAST})
      ? held_sum[HOLD_PTR_W-1:0] - WTS_RX_HOLD_DEPTH[HOLD_PTR_W-1:0] : held_sum[HOLD_PTR_W-1:0];
  wire head_waits = beat_head_held && !hold_ready[held_index];

  // Hold a first beat until its frame's timestamp is written, so that a
  // header is never eligible without its timestamp
  wire [HDR_PTR_W-1:0] first_slot = hq_rd + hq_first_done[HDR_PTR_W-1:0];
  wire first_waits = bq_first[bq_rd] && (stamp_owed[first_slot] != {WTS_RX_OWED_W{1'b0}});
  assign beat_req = (bq_issuable != {BEAT_COUNT_W{1'b0}}) && !head_waits && !first_waits;
  assign beat_backlog = beat_req && (bq_count >= BEAT_URGENT);
  assign beat_head_first = bq_first[bq_rd];
  assign beat_head_slot = bq_rd;
  assign beat_head_held = ({{(BEAT_COUNT_W - HOLD_COUNT_W) {1'b0}}, hold_count} >= bq_count);
  assign beat_held = held_beat_entry;

  // Add the error flag that the FCS check sets after the push
  always @(*) begin
    wr_beat_entry = hold_beats[hold_rd*WTS_BEAT_W+:WTS_BEAT_W];
    wr_beat_entry[WTS_BEAT_ERR_LSB] = hold_err[hold_rd];
    held_beat_entry = hold_beats[held_index*WTS_BEAT_W+:WTS_BEAT_W];
    held_beat_entry[WTS_BEAT_ERR_LSB] = hold_err[held_index];
  end

  // Find beats 0 and 1 of the oldest header that are not written yet
  reg beat0_in_hold;
  reg beat1_in_hold;
  reg [WTS_BEAT_DATA_W-1:0] beat0_hold_data;
  reg [WTS_BEAT_DATA_W-1:0] beat1_hold_data;
  always @(*) begin
    beat0_in_hold   = 1'b0;
    beat1_in_hold   = 1'b0;
    beat0_hold_data = {WTS_BEAT_DATA_W{1'b0}};
    beat1_hold_data = {WTS_BEAT_DATA_W{1'b0}};
    for (h = 0; h < WTS_RX_HOLD_DEPTH; h = h + 1) begin
      if (hold_valid[h] && hold_hdr[h] && hold_hdr_row[h] == {hq_rd, 1'b0}) begin
        beat0_in_hold   = 1'b1;
        beat0_hold_data = hold_beats[h*WTS_BEAT_W+WTS_BEAT_DATA_LSB+:WTS_BEAT_DATA_W];
      end
      if (hold_valid[h] && hold_hdr[h] && hold_hdr_row[h] == {hq_rd, 1'b1}) begin
        beat1_in_hold   = 1'b1;
        beat1_hold_data = hold_beats[h*WTS_BEAT_W+WTS_BEAT_DATA_LSB+:WTS_BEAT_DATA_W];
      end
    end
  end

  wire beat1_in_pack = frm_active && frm_committed && !frm_discard && (frm_stored == 11'd32)
      && (frm_pack_words == 2'd3) && (frm_hdr_slot == hq_rd);

  assign hdr_ready = (hq_first_done != {HDR_COUNT_W{1'b0}});

  // Hold the next header until the end token of the frame before it is out
  assign end_owed = (ea_count != {{(END_COUNT_W - HDR_COUNT_W) {1'b0}}, hq_count});
  assign hdr_slot = hq_rd;
  assign hdr_beat0_held = beat0_in_hold;
  assign hdr_beat0 = beat0_hold_data;
  assign hdr_beat1_held = beat1_in_hold || beat1_in_pack;
  assign hdr_beat1 = beat1_in_hold ? beat1_hold_data : {frm_prev, frm_pack[3*WORD_W-1:0]};

  assign end_req = (ea_count > {{(END_COUNT_W - HDR_COUNT_W) {1'b0}}, hq_count}) && ea_done[ea_rd];
  assign end_len = ea_len[ea_rd];
  assign end_flags = ea_flags[ea_rd];

  assign stat_req = !stat_empty;

endmodule

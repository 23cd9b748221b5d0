// Egress stream FIFO and gearbox

module wts_tx_stream (
    clk,
    rst_n,
    port_reset,
    read_beat,
    hold,
    start_ok,
    discard,
    drop,
    push0,
    push1,
    push_entry0,
    push_entry1,
    credit_direct,
    discard_first,
    ts_push,
    ts_record,
    field_data,
    field_mask,
    resid_ahead4_lo,
    resid_ahead3_hi,
    ptp_time,
    ptp_addend,
    sof,
    sof_offset,
    capture_valid,
    capture,
    capture_pop,
    tvalid,
    tready,
    tdata,
    tkeep,
    tlast,
    tuser,
    stat_pop,
    stat_valid,
    stat_record,
    credit,
    busy,
    quiesced,
    held,
    frame_start,
    frame_drop
);

  `include "wts_defs.vh"
  `include "wts_tx.vh"

  localparam [WTS_TX_FIFO_PTR_W-1:0] LAST_SLOT = WTS_TX_FIFO_DEPTH[WTS_TX_FIFO_PTR_W-1:0] - 1'b1;
  localparam [WTS_TX_FIFO_COUNT_W-1:0] START_BEATS = WTS_TX_START_BEATS[WTS_TX_FIFO_COUNT_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire port_reset;
  input wire read_beat;
  input wire hold;
  input wire start_ok;
  input wire discard;
  input wire drop;
  input wire push0;
  input wire push1;
  input wire [WTS_TXQ_W-1:0] push_entry0;
  input wire [WTS_TXQ_W-1:0] push_entry1;
  input wire [1:0] credit_direct;
  input wire discard_first;
  input wire ts_push;
  input wire [WTS_TXR_W-1:0] ts_record;
  input wire [WTS_TX_CORR_W-1:0] field_data;
  input wire [WTS_TX_CORR_BYTES-1:0] field_mask;
  input wire [31:0] resid_ahead4_lo;
  input wire [31:0] resid_ahead3_hi;
  input wire [WTS_TIME_W-1:0] ptp_time;
  input wire [WTS_ADDEND_W-1:0] ptp_addend;
  input wire sof;
  input wire [WTS_SUBCYCLE_W-1:0] sof_offset;
  output wire capture_valid;
  output wire [WTS_TXC_W-1:0] capture;
  input wire capture_pop;
  output wire tvalid;
  input wire tready;
  output wire [WTS_WORD_DATA_W-1:0] tdata;
  output wire [WTS_WORD_KEEP_W-1:0] tkeep;
  output wire tlast;
  output wire tuser;
  input wire stat_pop;
  output wire stat_valid;
  output wire [WTS_TX_STATQ_W-1:0] stat_record;
  output wire credit;
  output wire busy;
  output wire quiesced;
  output wire held;
  output wire frame_start;
  output wire frame_drop;

  function [WTS_TX_FIFO_PTR_W-1:0] next_slot;
    input [WTS_TX_FIFO_PTR_W-1:0] slot;
    begin
      next_slot = (slot == LAST_SLOT) ? {WTS_TX_FIFO_PTR_W{1'b0}} : slot + 1'b1;
    end
  endfunction

  // Output FIFO
  reg [WTS_TXQ_W-1:0] fifo_mem[0:WTS_TX_FIFO_DEPTH-1];
  reg [WTS_TX_FIFO_PTR_W-1:0] fifo_wr_ptr;
  reg [WTS_TX_FIFO_PTR_W-1:0] fifo_rd_ptr;
  reg [WTS_TX_FIFO_COUNT_W-1:0] fifo_count;
  reg [WTS_TX_FIFO_COUNT_W-1:0] fifo_last_count;
  wire [WTS_TX_FIFO_PTR_W-1:0] fifo_wr_next = next_slot(fifo_wr_ptr);
  wire [WTS_TX_FIFO_PTR_W-1:0] fifo_wr_second = next_slot(fifo_wr_next);
  wire [WTS_TX_FIFO_PTR_W-1:0] fifo_rd_next = next_slot(fifo_rd_ptr);
  reg fifo_pop;

  // Head entry fields
  wire [WTS_TXQ_W-1:0] head = fifo_mem[fifo_rd_ptr];
  wire head_valid = (fifo_count != {WTS_TX_FIFO_COUNT_W{1'b0}});
  wire [WTS_BEAT_DATA_W-1:0] head_data = head[WTS_TXQ_DATA_LSB+:WTS_BEAT_DATA_W];
  wire [WTS_BEAT_BYTES_W-1:0] head_bytes = head[WTS_TXQ_BYTES_LSB+:WTS_BEAT_BYTES_W];
  wire head_first = head[WTS_TXQ_FIRST_LSB];
  wire head_last = head[WTS_TXQ_LAST_LSB];
  wire head_err = head[WTS_TXQ_ERR_LSB];
  wire head_event = head[WTS_TXQ_EVENT_LSB];
  wire [WTS_TXQ_CREDITS_W-1:0] head_credits = head[WTS_TXQ_CREDITS_LSB+:WTS_TXQ_CREDITS_W];

  always @(posedge clk) begin
    if (push0) begin
      fifo_mem[fifo_wr_ptr] <= push_entry0;
    end
    if (push1) begin
      fifo_mem[fifo_wr_next] <= push_entry1;
    end
  end

  // Track the level and the number of buffered frame ends
  wire [WTS_TX_FIFO_COUNT_W-1:0] push_count = {3'd0, push0} + {3'd0, push1};
  wire [WTS_TX_FIFO_COUNT_W-1:0] push_last_count =
      {3'd0, push0 && push_entry0[WTS_TXQ_LAST_LSB]} +
      {3'd0, push1 && push_entry1[WTS_TXQ_LAST_LSB]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_wr_ptr <= {WTS_TX_FIFO_PTR_W{1'b0}};
      fifo_rd_ptr <= {WTS_TX_FIFO_PTR_W{1'b0}};
      fifo_count <= {WTS_TX_FIFO_COUNT_W{1'b0}};
      fifo_last_count <= {WTS_TX_FIFO_COUNT_W{1'b0}};
    end else begin
      if (push1) begin
        fifo_wr_ptr <= fifo_wr_second;
      end else if (push0) begin
        fifo_wr_ptr <= fifo_wr_next;
      end
      if (fifo_pop) begin
        fifo_rd_ptr <= fifo_rd_next;
      end
      fifo_count <= fifo_count + push_count - {3'd0, fifo_pop};
      fifo_last_count <= fifo_last_count + push_last_count - {3'd0, fifo_pop && head_last};
    end
  end

  // Word of the head entry
  reg [WTS_TX_WORD_INDEX_W-1:0] word_index;
  // An entry holds 1 to 32 bytes, so the top bit of bytes - 1 is always clear.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [WTS_BEAT_BYTES_W-1:0] head_bytes_m1 = head_bytes - 1'b1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [WTS_TX_WORD_INDEX_W-1:0] head_last_word = head_bytes_m1[4:3];
  wire word_entry_end = (word_index == head_last_word);
  wire word_frame_end = word_entry_end && head_last;
  wire [WTS_WORD_DATA_W-1:0] word_data = head_data[WTS_WORD_DATA_W*word_index+:WTS_WORD_DATA_W];
  wire [2:0] word_tail = head_bytes_m1[2:0];
  wire [WTS_WORD_KEEP_W-1:0] word_keep = word_entry_end ? (8'hFF >> (3'd7 - word_tail)) : 8'hFF;
  wire [WTS_TX_WORD_COUNT_W-1:0] word_count = word_entry_end ? {1'b0, word_tail} + 1'b1 : 4'd8;

  // Count read beats whose credit is not yet in a FIFO entry or returned
  reg [WTS_TX_CREDIT_COUNT_W-1:0] beats_inflight;
  wire [WTS_TX_CREDIT_COUNT_W-1:0] beats_landed =
      {2'd0, push0 ? push_entry0[WTS_TXQ_CREDITS_LSB+:WTS_TXQ_CREDITS_W] : 2'd0} +
      {2'd0, push1 ? push_entry1[WTS_TXQ_CREDITS_LSB+:WTS_TXQ_CREDITS_W] : 2'd0} +
      {2'd0, credit_direct};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats_inflight <= {WTS_TX_CREDIT_COUNT_W{1'b0}};
    end else begin
      beats_inflight <= beats_inflight + {3'd0, read_beat} - beats_landed;
    end
  end

  // Start a frame only when it is whole or deep enough to run without a gap.
  // Beats still in the edit pipeline count as well, with one beat of margin,
  // because a beat that owes its credit to the next entry lands only with it.
  wire ts_ready;
  wire [WTS_TX_CREDIT_COUNT_W:0] start_level = {1'b0, fifo_count} + {1'b0, beats_inflight};
  wire start_deep = (fifo_count >= START_BEATS) || (start_level > {1'b0, START_BEATS});
  wire start_ready = head_valid && head_first && !hold && start_ok && (!head_event || ts_ready) &&
      ((fifo_last_count != {WTS_TX_FIFO_COUNT_W{1'b0}}) || start_deep);

  // Output word register
  reg out_valid;
  reg [WTS_WORD_DATA_W-1:0] out_data;
  reg [WTS_WORD_KEEP_W-1:0] out_keep;
  reg out_last;
  reg out_user;
  reg [WTS_TX_WORD_COUNT_W-1:0] out_count;
  reg out_first;
  reg out_event;
  wire out_free = !out_valid || tready;
  wire out_accept = out_valid && tready;
  wire first_accept = out_accept && out_first;

  // Gearbox control
  reg [1:0] gear_state;
  reg [1:0] gear_state_next;
  reg gear_load;
  reg gear_end;

  // Drop a held frame that was not released. Its later entries are not
  // first entries, so the idle gearbox drops them as they come.
  wire discard_held = discard && hold && (gear_state == WTS_TXG_IDLE) && head_valid && head_first;

  // Drop a late frame that the start control gives up, with its timestamp
  // record, which is the oldest because the frame heads the stream
  wire drop_late = drop && !hold && !port_reset && (gear_state == WTS_TXG_IDLE) && head_valid &&
      head_first && (!head_event || ts_ready);

  always @(*) begin
    fifo_pop = 1'b0;
    gear_load = 1'b0;
    gear_end = 1'b0;
    gear_state_next = gear_state;
    case (gear_state)
      WTS_TXG_IDLE: begin
        if (port_reset || discard_held || drop_late || (head_valid && !head_first)) begin
          fifo_pop = head_valid;
        end else if (start_ready && out_free) begin
          gear_load = 1'b1;
        end
      end
      WTS_TXG_SEND: begin
        if (out_free) begin
          if (port_reset || !head_valid) begin
            gear_end = 1'b1;
          end else begin
            gear_load = 1'b1;
          end
        end
      end
      WTS_TXG_DRAIN: begin
        if (port_reset) begin
          gear_state_next = WTS_TXG_IDLE;
        end else if (head_valid) begin
          fifo_pop = 1'b1;
          if (head_last) begin
            gear_state_next = WTS_TXG_IDLE;
          end
        end
      end
      default: gear_state_next = WTS_TXG_IDLE;
    endcase

    if (gear_load) begin
      fifo_pop = word_entry_end;
      gear_state_next = word_frame_end ? WTS_TXG_IDLE : WTS_TXG_SEND;
    end
    if (gear_end) begin
      gear_state_next = port_reset ? WTS_TXG_IDLE : WTS_TXG_DRAIN;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gear_state <= WTS_TXG_IDLE;
      word_index <= {WTS_TX_WORD_INDEX_W{1'b0}};
      out_valid  <= 1'b0;
    end else begin
      gear_state <= gear_state_next;
      if (gear_load) begin
        word_index <= word_entry_end ? {WTS_TX_WORD_INDEX_W{1'b0}} : word_index + 1'b1;
      end else if (gear_end) begin
        word_index <= {WTS_TX_WORD_INDEX_W{1'b0}};
      end
      if (gear_load || gear_end) begin
        out_valid <= 1'b1;
      end else if (out_free) begin
        out_valid <= 1'b0;
      end
    end
  end

  // Number the words of the frame
  reg [WTS_TX_FRAME_WORD_W-1:0] frame_word;
  wire load_first = (gear_state == WTS_TXG_IDLE);
  wire [WTS_TX_FRAME_WORD_W-1:0] load_index = load_first ? {WTS_TX_FRAME_WORD_W{1'b0}} : frame_word;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_word <= {WTS_TX_FRAME_WORD_W{1'b0}};
    end else if (gear_load) begin
      if (load_first) begin
        frame_word <= {{(WTS_TX_FRAME_WORD_W - 1) {1'b0}}, 1'b1};
      end else if (frame_word != {WTS_TX_FRAME_WORD_W{1'b1}}) begin
        frame_word <= frame_word + 1'b1;
      end
    end
  end

  // Write the frozen correction over the field bytes of the word
  reg patch_en;
  reg [WTS_TX_POS_W-1:0] patch_pos;
  reg [WTS_TX_CORR_W-1:0] patch_value;
  reg [WTS_WORD_DATA_W-1:0] word_patched;
  reg [WTS_TX_POS_W+1:0] patch_offset;
  integer b;

  always @(*) begin
    word_patched = word_data;
    for (b = 0; b < WTS_WORD_KEEP_W; b = b + 1) begin
      patch_offset = {load_index, b[2:0]} - {2'b00, patch_pos};
      if (patch_en && (load_index >= 4'd2) && (patch_offset < 8'd8)) begin
        word_patched[8*b+:8] = patch_value[8*(7-patch_offset[2:0])+:8];
      end
    end
  end

  // Load the next word, or the word that ends the frame early
  always @(posedge clk) begin
    if (gear_load) begin
      out_data  <= word_patched;
      out_keep  <= word_keep;
      out_last  <= word_frame_end;
      out_user  <= word_frame_end && head_err;
      out_count <= word_count;
      out_first <= load_first;
      out_event <= load_first && head_event;
    end else if (gear_end) begin
      out_data  <= {WTS_WORD_DATA_W{1'b0}};
      out_keep  <= WTS_TX_END_KEEP;
      out_last  <= 1'b1;
      out_user  <= 1'b1;
      out_count <= WTS_TX_END_COUNT;
      out_first <= 1'b0;
      out_event <= 1'b0;
    end
  end

  assign tvalid = out_valid;
  assign tdata  = out_data;
  assign tkeep  = out_keep;
  assign tlast  = out_last;
  assign tuser  = out_user;

  // Count the bytes of the frame on the wire
  reg [WTS_LEN_W-1:0] frame_len;
  wire [WTS_LEN_W-1:0] frame_len_next = frame_len + {{(WTS_LEN_W - WTS_TX_WORD_COUNT_W) {1'b0}}, out_count};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_len <= {WTS_LEN_W{1'b0}};
    end else if (out_accept) begin
      frame_len <= out_last ? {WTS_LEN_W{1'b0}} : frame_len_next;
    end
  end

  // Queue one statistics record per frame
  wire stat_empty;
  wire stat_fifo_pop;
  wire [WTS_TX_STATQ_W-1:0] stat_fifo_record;
  // A frame takes at least 8 cycles and the round robin serves every stream
  // within 24, so the queue of 4 never fills and its flags are not used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire stat_full;
  wire [$clog2(WTS_TX_STATQ_DEPTH + 1)-1:0] stat_count;
  /* verilator lint_on UNUSEDSIGNAL */

  wts_fifo #(
      .WIDTH(WTS_TX_STATQ_W),
      .DEPTH(WTS_TX_STATQ_DEPTH)
  ) u_stat_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(out_accept && out_last),
      .push_data({1'b0, out_user, frame_len_next}),
      .full(stat_full),
      .pop(stat_fifo_pop),
      .pop_data(stat_fifo_record),
      .empty(stat_empty),
      .count(stat_count)
  );

  // Mark a head entry that the gearbox has begun to send
  reg head_started;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_started <= 1'b0;
    end else if (fifo_pop) begin
      head_started <= 1'b0;
    end else if (gear_load) begin
      head_started <= 1'b1;
    end
  end

  // Count copies that a port reset discards before they start, in the edit
  // pipeline or at the head of the FIFO. A frame cut by the reset leaves its
  // first entry at the head, and it is already counted as sent. A held frame
  // is not counted, because the buffer manager aborts it and flushes its copy
  // from the queue.
  wire discard_head = (gear_state == WTS_TXG_IDLE) && port_reset && head_valid && head_first &&
      !head_started && !hold;
  reg [WTS_TX_DISCARD_COUNT_W-1:0] discard_count;
  wire discard_pending = (discard_count != {WTS_TX_DISCARD_COUNT_W{1'b0}});
  wire discard_pop = stat_pop && stat_empty;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      discard_count <= {WTS_TX_DISCARD_COUNT_W{1'b0}};
    end else begin
      discard_count <= discard_count + {{(WTS_TX_DISCARD_COUNT_W - 1) {1'b0}}, discard_first}
          + {{(WTS_TX_DISCARD_COUNT_W - 1) {1'b0}}, discard_head}
          - {{(WTS_TX_DISCARD_COUNT_W - 1) {1'b0}}, discard_pop};
    end
  end

  // Report sent frames ahead of discards
  assign stat_fifo_pop = stat_pop && !stat_empty;
  assign stat_valid = !stat_empty || discard_pending;
  assign stat_record = stat_empty ? {1'b1, {(WTS_TX_STATQ_W - 1) {1'b0}}} : stat_fifo_record;

  // Return credits one per cycle
  reg [WTS_TX_CREDIT_COUNT_W-1:0] credit_pending;
  wire credit_out = (credit_pending != {WTS_TX_CREDIT_COUNT_W{1'b0}});
  wire [WTS_TX_CREDIT_COUNT_W-1:0] credit_add =
      {2'd0, fifo_pop ? head_credits : 2'd0} + {2'd0, credit_direct};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_pending <= {WTS_TX_CREDIT_COUNT_W{1'b0}};
    end else begin
      credit_pending <= credit_pending + credit_add - {3'd0, credit_out};
    end
  end

  // Timestamp records, oldest in slot 0
  reg [WTS_TXR_W-1:0] tsq_slot[0:WTS_TX_TSQ_DEPTH-1];
  reg [WTS_TXR_W-1:0] tsq_next[0:WTS_TX_TSQ_DEPTH-1];
  reg [WTS_TX_TSQ_COUNT_W-1:0] tsq_count;
  wire tsq_valid = (tsq_count != {WTS_TX_TSQ_COUNT_W{1'b0}});
  wire [WTS_TXR_W-1:0] tsq_head = tsq_slot[0];
  wire tsq_head_one_step = tsq_head[WTS_TXR_ONE_STEP_LSB];
  wire tsq_pop;

  // Order the field bytes as a big-endian value
  reg [WTS_TX_CORR_W-1:0] field_value;
  reg [WTS_TX_CORR_BYTES-1:0] field_value_mask;
  integer k;

  always @(*) begin
    for (k = 0; k < WTS_TX_CORR_BYTES; k = k + 1) begin
      field_value[8*(WTS_TX_CORR_BYTES-1-k)+:8] = field_data[8*k+:8];
      field_value_mask[WTS_TX_CORR_BYTES-1-k]   = field_mask[k];
    end
  end

  // Push a record, merge field bytes into the newest one, pop the oldest
  wire field_merge = (field_mask != {WTS_TX_CORR_BYTES{1'b0}});
  wire [WTS_TX_TSQ_COUNT_W-1:0] tsq_newest = ts_push ? tsq_count : tsq_count - 1'b1;
  integer j;

  always @(*) begin
    for (j = 0; j < WTS_TX_TSQ_DEPTH; j = j + 1) begin
      tsq_next[j] = tsq_slot[j];
      if (ts_push && (tsq_count == j[WTS_TX_TSQ_COUNT_W-1:0])) begin
        tsq_next[j] = ts_record;
      end
      if (field_merge && (tsq_newest == j[WTS_TX_TSQ_COUNT_W-1:0])) begin
        for (k = 0; k < WTS_TX_CORR_BYTES; k = k + 1) begin
          if (field_value_mask[k]) begin
            tsq_next[j][WTS_TXR_CORR_LSB+8*k+:8] = field_value[8*k+:8];
          end
        end
      end
    end
    if (tsq_pop) begin
      for (j = 0; j < WTS_TX_TSQ_DEPTH - 1; j = j + 1) begin
        tsq_next[j] = tsq_next[j+1];
      end
    end
  end

  always @(posedge clk) begin
    for (j = 0; j < WTS_TX_TSQ_DEPTH; j = j + 1) begin
      tsq_slot[j] <= tsq_next[j];
    end
  end

  // A held event frame owns the newest record, because nothing follows it
  wire tsq_drop = discard_held && head_event && tsq_valid;
  wire [WTS_TX_TSQ_COUNT_W-1:0] tsq_count_push = tsq_count + {2'b00, ts_push};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tsq_count <= {WTS_TX_TSQ_COUNT_W{1'b0}};
    end else if (port_reset) begin
      tsq_count <= {WTS_TX_TSQ_COUNT_W{1'b0}};
    end else begin
      tsq_count <= tsq_count_push - {2'b00, tsq_pop} - {2'b00, tsq_drop};
    end
  end

  // Count the cycles the oldest record has stood unchanged
  wire head_change = tsq_pop || tsq_drop || (ts_push && !tsq_valid) ||
      (field_merge && (tsq_newest == {WTS_TX_TSQ_COUNT_W{1'b0}}));
  reg [WTS_TX_PRIME_W-1:0] prime_count;
  wire primed = (prime_count == WTS_TX_PRIME_CYCLES[WTS_TX_PRIME_W-1:0]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prime_count <= {WTS_TX_PRIME_W{1'b0}};
    end else if (port_reset || head_change) begin
      prime_count <= {WTS_TX_PRIME_W{1'b0}};
    end else if (!primed) begin
      prime_count <= prime_count + 1'b1;
    end
  end

  // Compute the correction of every coming cycle from the residence lead
  // value, so that acceptance of the first word only has to freeze it
  wire [WTS_RESID_W-1:0] corr_const = tsq_head[WTS_TXR_CONST_LSB+:WTS_RESID_W];
  wire [WTS_TX_CORR_W-1:0] corr_in = tsq_head[WTS_TXR_CORR_LSB+:WTS_TX_CORR_W];
  reg [15:0] corr_sum_lo_p1;
  reg corr_sum_carry_p1;
  reg [47:0] corr_resid_p2;
  reg [31:0] corr_lo_p3;
  reg corr_carry_p3;
  reg [15:0] corr_resid_hi_p3;
  reg [WTS_TX_CORR_W-1:0] corr_now;

  // The shift drops the low 16 bits of the sum, which only feed its carry
  /* verilator lint_off UNUSEDSIGNAL */
  wire [32:0] corr_sum_lo = {1'b0, resid_ahead4_lo} + {1'b0, corr_const[31:0]};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [31:0] corr_sum_hi = resid_ahead3_hi + corr_const[63:32] + {31'd0, corr_sum_carry_p1};
  wire [32:0] corr_lo = {1'b0, corr_in[31:0]} + {1'b0, corr_resid_p2[31:0]};
  wire [31:0] corr_hi = corr_in[63:32] + {16'h0000, corr_resid_hi_p3} + {31'd0, corr_carry_p3};

  always @(posedge clk) begin
    corr_sum_lo_p1 <= corr_sum_lo[31:16];
    corr_sum_carry_p1 <= corr_sum_lo[32];
    corr_resid_p2 <= {corr_sum_hi, corr_sum_lo_p1};
    corr_lo_p3 <= corr_lo[31:0];
    corr_carry_p3 <= corr_lo[32];
    corr_resid_hi_p3 <= corr_resid_p2[47:32];
    corr_now <= {corr_hi, corr_lo_p3};
  end

  // Freeze the correction when the MAC takes the first word
  wire one_step_pop = first_accept && out_event && tsq_valid && tsq_head_one_step;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      patch_en <= 1'b0;
    end else if (first_accept) begin
      patch_en <= one_step_pop;
    end
  end

  always @(posedge clk) begin
    if (one_step_pop) begin
      patch_value <= corr_now;
      patch_pos   <= tsq_head[WTS_TXR_POS_LSB+:WTS_TX_POS_W];
    end
  end

  // Match start-of-frame strobes to started frames in order
  reg ts_pending;
  reg ts_pending_event;
  reg ts_captured;
  reg [WTS_TIME_W-1:0] capture_time;
  reg [WTS_ADDEND_W-1:0] capture_addend;
  reg [WTS_SUBCYCLE_W-1:0] capture_offset;
  wire two_step_start = first_accept && out_event && tsq_valid && !tsq_head_one_step;
  wire match_pending = sof && ts_pending;
  wire match_new = sof && !ts_pending && first_accept;
  wire ts_lost = ts_pending && ts_pending_event && first_accept && !sof;
  wire ts_capture = (match_pending && ts_pending_event) || (match_new && two_step_start);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ts_pending <= 1'b0;
      ts_pending_event <= 1'b0;
      ts_captured <= 1'b0;
    end else if (port_reset) begin
      ts_pending <= 1'b0;
      ts_pending_event <= 1'b0;
      ts_captured <= 1'b0;
    end else begin
      if (first_accept && !match_new) begin
        ts_pending <= 1'b1;
        ts_pending_event <= two_step_start;
      end else if (match_pending || match_new) begin
        ts_pending <= 1'b0;
        ts_pending_event <= 1'b0;
      end
      if (ts_capture) begin
        ts_captured <= 1'b1;
      end else if (capture_pop) begin
        ts_captured <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (ts_capture) begin
      capture_time   <= ptp_time;
      capture_addend <= ptp_addend;
      capture_offset <= sof_offset;
    end
  end

  assign tsq_pop = tsq_valid && (one_step_pop || ts_lost || capture_pop || (drop_late && head_event));
  assign ts_ready = tsq_valid && (tsq_head_one_step ? primed : (!ts_pending_event && !ts_captured));
  assign capture_valid = ts_captured;
  assign capture = {
    capture_offset, capture_addend, capture_time, tsq_head[WTS_TXR_TS_LSB+:WTS_TXR_REPORT_W]
  };

  assign credit = credit_out;
  assign busy = head_valid || (gear_state != WTS_TXG_IDLE) || out_valid;
  assign quiesced = (gear_state != WTS_TXG_SEND) && !out_valid;
  assign held = hold && (gear_state == WTS_TXG_IDLE) && !out_valid;
  assign frame_start = gear_load && load_first;
  assign frame_drop = drop_late;

endmodule

// Egress stream FIFO and gearbox

module wts_tx_stream (
    clk,
    rst_n,
    port_reset,
    speed,
    read_beat,
    read_first,
    read_ct,
    hold,
    start_ok,
    discard,
    drop,
    push0,
    push1,
    push_entry0,
    push_entry1,
    tpid,
    push0_bank,
    alloc_addr0,
    alloc_addr1,
    claim0,
    claim1,
    fetch_req,
    fetch_urgency,
    fetch_bank,
    fetch_addr,
    fetch_grant,
    read_entry0,
    read_entry1,
    credit_direct,
    discard_first,
    rec_push,
    rec_one_step,
    rec_alloc_ptr,
    rec_req,
    rec_ptr,
    rec_grant,
    rec_data,
    tx_latency,
    resid_ahead4_lo,
    resid_ahead3_hi,
    stamp_cycle,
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
  localparam [WTS_TX_FIFO_COUNT_W-1:0] CT_WAIT_BEATS = WTS_TX_CT_WAIT_BEATS[WTS_TX_FIFO_COUNT_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire port_reset;
  input wire [WTS_SPEED_W-1:0] speed;
  input wire read_beat;
  input wire read_first;
  input wire read_ct;
  input wire hold;
  input wire start_ok;
  input wire discard;
  input wire drop;
  input wire push0;
  input wire push1;
  input wire [WTS_TXQ_W-1:0] push_entry0;
  input wire [WTS_TXQ_W-1:0] push_entry1;
  input wire [15:0] tpid;
  input wire push0_bank;
  input wire [WTS_TX_ENTRY_W-1:0] alloc_addr0;
  input wire [WTS_TX_ENTRY_W-1:0] alloc_addr1;
  output wire claim0;
  output wire claim1;
  output wire fetch_req;
  output reg [WTS_TX_URGENCY_W-1:0] fetch_urgency;
  output wire fetch_bank;
  output wire [WTS_TX_ENTRY_W-1:0] fetch_addr;
  input wire fetch_grant;
  input wire [WTS_TXQ_W-1:0] read_entry0;
  input wire [WTS_TXQ_W-1:0] read_entry1;
  input wire [1:0] credit_direct;
  input wire discard_first;
  input wire rec_push;
  input wire rec_one_step;
  input wire [WTS_TX_REC_ENTRY_W-1:0] rec_alloc_ptr;
  output wire rec_req;
  output wire [WTS_TX_REC_ENTRY_W-1:0] rec_ptr;
  input wire rec_grant;
  // Only the residence value and the position of a loaded record are used
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [WTS_TXR_W-1:0] rec_data;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [31:0] tx_latency;
  input wire [31:0] resid_ahead4_lo;
  input wire [31:0] resid_ahead3_hi;
  input wire [WTS_TX_STAMP_CYCLE_W-1:0] stamp_cycle;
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

  // Output queue. Every entry has a slot, and the oldest entries have their
  // beats staged in flops, either written straight from the edit pipeline or
  // fetched from the beat store. Stage slot i holds the entries at queue
  // positions of parity i.
  reg [WTS_TX_FIFO_PTR_W-1:0] fifo_wr_ptr;
  reg [WTS_TX_FIFO_PTR_W-1:0] fifo_rd_ptr;
  reg [WTS_TX_FIFO_PTR_W-1:0] fetch_ptr;
  reg [WTS_TX_FIFO_COUNT_W-1:0] fifo_count;
  reg [WTS_TX_FIFO_COUNT_W-1:0] fifo_last_count;
  reg [WTS_TX_STAGE_COUNT_W-1:0] fetch_count;
  wire [WTS_TX_FIFO_PTR_W-1:0] fifo_wr_next = next_slot(fifo_wr_ptr);
  wire [WTS_TX_FIFO_PTR_W-1:0] fifo_wr_second = next_slot(fifo_wr_next);
  wire [WTS_TX_FIFO_PTR_W-1:0] fifo_rd_next = next_slot(fifo_rd_ptr);
  reg fifo_pop;

  // Store bank and address of each slot, and the fields that let an entry
  // be dropped without reading it
  reg [WTS_TX_ENTRY_W-1:0] slot_addr[0:WTS_TX_FIFO_DEPTH-1];
  reg [WTS_TX_FIFO_DEPTH-1:0] slot_bank;
  reg [WTS_TX_FIFO_DEPTH-1:0] slot_first;
  reg [WTS_TX_FIFO_DEPTH-1:0] slot_last;
  reg [WTS_TXQ_CREDITS_W-1:0] slot_credits[0:WTS_TX_FIFO_DEPTH-1];

  reg [WTS_TXQ_W-1:0] stage_entry[0:WTS_TX_STAGE_DEPTH-1];
  reg [WTS_TX_STAGE_DEPTH-1:0] stage_valid;
  reg land_pending;
  reg land_slot;
  reg land_bank;
  wire [WTS_TXQ_W-1:0] land_entry = land_bank ? read_entry1 : read_entry0;

  // Head entry fields, valid once the head is staged or lands from the store
  wire land_head = land_pending && (land_slot == fifo_rd_ptr[0]);
  wire [WTS_TXQ_W-1:0] head = land_head ? land_entry : stage_entry[fifo_rd_ptr[0]];
  wire head_valid = (fifo_count != {WTS_TX_FIFO_COUNT_W{1'b0}});
  wire head_ready = stage_valid[fifo_rd_ptr[0]] || land_head;
  wire [WTS_BEAT_DATA_W-1:0] head_data = head[WTS_TXQ_DATA_LSB+:WTS_BEAT_DATA_W];
  wire [WTS_BEAT_BYTES_W-1:0] head_bytes = head[WTS_TXQ_BYTES_LSB+:WTS_BEAT_BYTES_W];
  wire head_err = head[WTS_TXQ_ERR_LSB];
  wire head_event = head[WTS_TXQ_EVENT_LSB];
  wire head_tag = head[WTS_TXQ_TAG_LSB];

  // Head fields of an entry that is staged or not yet fetched
  wire head_unfetched = head_valid && (fetch_count == {WTS_TX_STAGE_COUNT_W{1'b0}});
  wire head_known = head_ready || head_unfetched;
  wire head_first = head_ready ? head[WTS_TXQ_FIRST_LSB] : slot_first[fifo_rd_ptr];
  wire head_last = head_ready ? head[WTS_TXQ_LAST_LSB] : slot_last[fifo_rd_ptr];
  wire [WTS_TXQ_CREDITS_W-1:0] head_credits =
      head_ready ? head[WTS_TXQ_CREDITS_LSB+:WTS_TXQ_CREDITS_W] : slot_credits[fifo_rd_ptr];
  reg drop_want;
  wire drop_unfetched = drop_want && head_unfetched;

  // Stage pushed entries directly while every older entry is staged or
  // fetched and a stage slot is free, and store the others
  wire fetch_done = (fifo_count == {{(WTS_TX_FIFO_COUNT_W - WTS_TX_STAGE_COUNT_W) {1'b0}}, fetch_count});
  wire direct0 = push0 && fetch_done && (fetch_count != WTS_TX_STAGE_DEPTH[WTS_TX_STAGE_COUNT_W-1:0]);
  wire direct1 = push1 && direct0 && (fetch_count == {WTS_TX_STAGE_COUNT_W{1'b0}});
  wire store0 = push0 && !direct0;
  wire store1 = push1 && !direct1;

  assign claim0 = store0;
  assign claim1 = store1;

  always @(posedge clk) begin
    if (store0) begin
      slot_addr[fifo_wr_ptr] <= alloc_addr0;
      slot_bank[fifo_wr_ptr] <= push0_bank;
      slot_first[fifo_wr_ptr] <= push_entry0[WTS_TXQ_FIRST_LSB];
      slot_last[fifo_wr_ptr] <= push_entry0[WTS_TXQ_LAST_LSB];
      slot_credits[fifo_wr_ptr] <= push_entry0[WTS_TXQ_CREDITS_LSB+:WTS_TXQ_CREDITS_W];
    end
    if (store1) begin
      slot_addr[fifo_wr_next] <= alloc_addr1;
      slot_bank[fifo_wr_next] <= !push0_bank;
      slot_first[fifo_wr_next] <= push_entry1[WTS_TXQ_FIRST_LSB];
      slot_last[fifo_wr_next] <= push_entry1[WTS_TXQ_LAST_LSB];
      slot_credits[fifo_wr_next] <= push_entry1[WTS_TXQ_CREDITS_LSB+:WTS_TXQ_CREDITS_W];
    end
  end

  // Fetch the oldest entry that is not staged
  wire stage_room = (fetch_count != WTS_TX_STAGE_DEPTH[WTS_TX_STAGE_COUNT_W-1:0]);

  assign fetch_req  = !fetch_done && stage_room;
  assign fetch_bank = slot_bank[fetch_ptr];
  assign fetch_addr = slot_addr[fetch_ptr];

  // Fill the stage slots
  always @(posedge clk) begin
    if (direct0) begin
      stage_entry[fifo_wr_ptr[0]] <= push_entry0;
    end
    if (direct1) begin
      stage_entry[fifo_wr_next[0]] <= push_entry1;
    end
    if (land_pending) begin
      stage_entry[land_slot] <= land_entry;
    end
  end

  reg [WTS_TX_STAGE_DEPTH-1:0] stage_set;
  reg [WTS_TX_STAGE_DEPTH-1:0] stage_clear;
  integer t;

  always @(*) begin
    for (t = 0; t < WTS_TX_STAGE_DEPTH; t = t + 1) begin
      stage_set[t] = (direct0 && (fifo_wr_ptr[0] == t[0])) ||
          (direct1 && (fifo_wr_next[0] == t[0])) || (land_pending && (land_slot == t[0]));
      stage_clear[t] = fifo_pop && (fifo_rd_ptr[0] == t[0]);
    end
  end

  // Track the level and the number of queued frame ends
  wire [WTS_TX_FIFO_COUNT_W-1:0] push_count = {3'd0, push0} + {3'd0, push1};
  wire [WTS_TX_FIFO_COUNT_W-1:0] push_last_count =
      {3'd0, push0 && push_entry0[WTS_TXQ_LAST_LSB]} +
      {3'd0, push1 && push_entry1[WTS_TXQ_LAST_LSB]};
  wire [WTS_TX_STAGE_COUNT_W-1:0] fetch_add =
      {1'b0, direct0} + {1'b0, direct1} + {1'b0, fetch_grant};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_wr_ptr <= {WTS_TX_FIFO_PTR_W{1'b0}};
      fifo_rd_ptr <= {WTS_TX_FIFO_PTR_W{1'b0}};
      fetch_ptr <= {WTS_TX_FIFO_PTR_W{1'b0}};
      fifo_count <= {WTS_TX_FIFO_COUNT_W{1'b0}};
      fifo_last_count <= {WTS_TX_FIFO_COUNT_W{1'b0}};
      fetch_count <= {WTS_TX_STAGE_COUNT_W{1'b0}};
      stage_valid <= {WTS_TX_STAGE_DEPTH{1'b0}};
      land_pending <= 1'b0;
      land_slot <= 1'b0;
      land_bank <= 1'b0;
    end else begin
      if (push1) begin
        fifo_wr_ptr <= fifo_wr_second;
      end else if (push0) begin
        fifo_wr_ptr <= fifo_wr_next;
      end
      if (fifo_pop) begin
        fifo_rd_ptr <= fifo_rd_next;
      end
      if (direct1) begin
        fetch_ptr <= fifo_wr_second;
      end else if (direct0) begin
        fetch_ptr <= fifo_wr_next;
      end else if (fetch_grant) begin
        fetch_ptr <= next_slot(fetch_ptr);
      end
      fifo_count <= fifo_count + push_count - {3'd0, fifo_pop};
      fifo_last_count <= fifo_last_count + push_last_count - {3'd0, fifo_pop && head_last};
      fetch_count <= fetch_count + fetch_add - {1'b0, fifo_pop};
      stage_valid <= (stage_valid | stage_set) & ~stage_clear;
      land_pending <= fetch_grant && !drop_unfetched;
      if (fetch_grant) begin
        land_slot <= fetch_ptr[0];
        land_bank <= fetch_bank;
      end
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

  // Note whether the newest frame read is cut through. While the head frame
  // is not whole, it is the newest one. At 10 Gb/s the buffer manager banks
  // a beat of a cut-through copy, so it starts as a stored one.
  reg frame_ct;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_ct <= 1'b0;
    end else if (read_beat && read_first) begin
      frame_ct <= read_ct;
    end
  end

  wire start_as_ct = frame_ct && (speed != WTS_SPEED_10G);

  // Start a frame only when it is whole or deep enough to run without a gap.
  // Beats still in the edit pipeline count as well for a stored frame, with
  // one beat of margin, because a beat that owes its credit to the next entry
  // lands only with it.
  wire ts_ready;
  wire [WTS_TX_CREDIT_COUNT_W:0] start_level = {1'b0, fifo_count} + {1'b0, beats_inflight};
  wire start_waited;
  wire [WTS_TX_FIFO_COUNT_W-1:0] ct_beats = WTS_TX_CT_BEATS[WTS_TX_FIFO_COUNT_W*speed+:WTS_TX_FIFO_COUNT_W];
  wire start_stored = (fifo_count >= START_BEATS) || (start_level > {1'b0, START_BEATS});
  wire start_ct = (fifo_count >= ct_beats) || start_waited;
  wire start_deep = start_as_ct ? start_ct : start_stored;
  // Start with the second entry staged or landing, so that the read port
  // has the time of two entries to fetch the third
  wire start_staged = head_last || (fetch_count == WTS_TX_STAGE_DEPTH[WTS_TX_STAGE_COUNT_W-1:0]);
  wire start_ready = head_ready && head_first && start_staged && !hold && start_ok &&
      (!head_event || ts_ready) && ((fifo_last_count != {WTS_TX_FIFO_COUNT_W{1'b0}}) || start_deep);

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

  // A reset request acts from its rise, even if it falls again at once. It
  // empties the queue as it stands while the request is high and cuts a
  // frame in transmission, so both are kept until they are done.
  reg [WTS_TX_FIFO_COUNT_W-1:0] flush_count;
  reg reset_cut;
  wire flush = port_reset || (flush_count != {WTS_TX_FIFO_COUNT_W{1'b0}});
  wire cut = port_reset || reset_cut;
  reg head_started;
  wire head_fresh = head_ready && head_first && !head_started;

  // Time the start of a cut-through frame from its third output beat
  reg [WTS_TX_CT_WAIT_W-1:0] start_wait;
  wire [WTS_TX_CT_WAIT_W-1:0] start_wait_limit =
      WTS_TX_CT_WAITS[WTS_TX_CT_WAIT_W*speed+:WTS_TX_CT_WAIT_W];
  wire start_banked = (gear_state == WTS_TXG_IDLE) && start_as_ct && (fifo_count >= CT_WAIT_BEATS);
  assign start_waited = start_banked && (start_wait == start_wait_limit);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_wait <= {WTS_TX_CT_WAIT_W{1'b0}};
    end else if (!start_banked) begin
      start_wait <= {WTS_TX_CT_WAIT_W{1'b0}};
    end else if (start_wait != start_wait_limit) begin
      start_wait <= start_wait + 1'b1;
    end
  end

  // Rank the read request by the staged words a running frame has left,
  // then a frame that waits for its second entry to start
  always @(*) begin
    fetch_urgency = 2'd0;
    if (gear_state == WTS_TXG_SEND) begin
      fetch_urgency = (!head_ready || word_index[1]) ? 2'd3 : 2'd2;
    end else if (head_ready && head_first) begin
      fetch_urgency = 2'd1;
    end
  end

  // Drop a held frame that was not released. Its later entries are not
  // first entries, so the idle gearbox drops them as they come.
  wire discard_held = discard && hold && (gear_state == WTS_TXG_IDLE) && head_ready && head_first;

  // Drop a late frame that the start control gives up. Its timestamp record
  // is released like that of a discarded held frame.
  wire drop_late = drop && !hold && !flush && (gear_state == WTS_TXG_IDLE) && head_ready &&
      head_first;

  // Drop an entry that was never fetched when the store grants its read,
  // which releases it without landing a beat
  always @(*) begin
    fifo_pop = 1'b0;
    drop_want = 1'b0;
    gear_load = 1'b0;
    gear_end = 1'b0;
    gear_state_next = gear_state;
    case (gear_state)
      WTS_TXG_IDLE: begin
        if (flush || discard_held || drop_late || (head_known && !head_first)) begin
          drop_want = 1'b1;
        end else if (start_ready && out_free) begin
          gear_load = 1'b1;
        end
      end
      // End the frame early on a request, an underrun, or a head entry that
      // starts another frame
      WTS_TXG_SEND: begin
        if (out_free) begin
          if (cut || !head_ready || head_fresh) begin
            gear_end = 1'b1;
          end else begin
            gear_load = 1'b1;
          end
        end
      end
      // Drain the rest of an ended frame, up to its last entry or the first
      // entry of the next frame
      WTS_TXG_DRAIN: begin
        if (flush || (head_known && head_first && !head_started)) begin
          gear_state_next = WTS_TXG_IDLE;
        end else begin
          drop_want = 1'b1;
        end
      end
      default: gear_state_next = WTS_TXG_IDLE;
    endcase

    if (drop_want) begin
      fifo_pop = head_ready || (head_unfetched && fetch_grant);
    end
    if (drop_want && (gear_state == WTS_TXG_DRAIN)) begin
      gear_state_next = (head_last && fifo_pop) ? WTS_TXG_IDLE : WTS_TXG_DRAIN;
    end
    if (gear_load) begin
      fifo_pop = word_entry_end;
      gear_state_next = word_frame_end ? WTS_TXG_IDLE : WTS_TXG_SEND;
    end
    if (gear_end) begin
      gear_state_next = (cut || flush) ? WTS_TXG_IDLE : WTS_TXG_DRAIN;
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

  // Track the entries and the frame that a request still has to discard
  wire [WTS_TX_FIFO_COUNT_W-1:0] fifo_count_next = fifo_count + push_count - {3'd0, fifo_pop};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_count <= {WTS_TX_FIFO_COUNT_W{1'b0}};
      reset_cut   <= 1'b0;
    end else begin
      if (port_reset) begin
        flush_count <= fifo_count_next;
      end else if (flush && fifo_pop) begin
        flush_count <= flush_count - 1'b1;
      end
      if (gear_end) begin
        reset_cut <= 1'b0;
      end else if (port_reset && (gear_state == WTS_TXG_SEND)) begin
        reset_cut <= 1'b1;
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
  wire [WTS_TX_CORR_W-1:0] patch_value;
  reg [WTS_WORD_DATA_W-1:0] word_patched;
  reg [WTS_TX_POS_W+1:0] patch_offset;
  integer b;

  always @(*) begin
    word_patched = word_data;
    if (head_tag && (word_index == 2'd1)) begin
      word_patched[8*(WTS_TX_TAG_OFFSET-WTS_WORD_KEEP_W)+:16] = {tpid[7:0], tpid[15:8]};
    end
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
    end else if (port_reset) begin
      // Clear the event flag of a cut first word, because a request releases
      // its record and the next record must not be taken for it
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
  wire discard_head = (gear_state == WTS_TXG_IDLE) && flush && fifo_pop && head_first &&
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

  // Record pointers of the waiting event frames, oldest first, each with the
  // one-step setting of the port when its first beat passed the edits
  reg [WTS_TX_REC_ENTRY_W:0] recq_slot[0:WTS_TX_TSQ_DEPTH-1];
  reg [WTS_TX_TSQ_PTR_W-1:0] recq_rd_ptr;
  reg [WTS_TX_TSQ_PTR_W-1:0] recq_wr_ptr;
  reg [WTS_TX_TSQ_COUNT_W-1:0] recq_count;
  wire recq_valid = (recq_count != {WTS_TX_TSQ_COUNT_W{1'b0}});
  wire [WTS_TX_REC_ENTRY_W-1:0] recq_ptr = recq_slot[recq_rd_ptr][WTS_TX_REC_ENTRY_W-1:0];
  wire recq_one_step = recq_slot[recq_rd_ptr][WTS_TX_REC_ENTRY_W];
  wire recq_pop;

  always @(posedge clk) begin
    if (rec_push) begin
      recq_slot[recq_wr_ptr] <= {rec_one_step, rec_alloc_ptr};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recq_rd_ptr <= {WTS_TX_TSQ_PTR_W{1'b0}};
      recq_wr_ptr <= {WTS_TX_TSQ_PTR_W{1'b0}};
      recq_count  <= {WTS_TX_TSQ_COUNT_W{1'b0}};
    end else begin
      if (rec_push) begin
        recq_wr_ptr <= recq_wr_ptr + 1'b1;
      end
      if (recq_pop) begin
        recq_rd_ptr <= recq_rd_ptr + 1'b1;
      end
      recq_count <= recq_count + {2'b00, rec_push} - {2'b00, recq_pop};
    end
  end

  // Record of the oldest one-step frame, loaded from the store and turned
  // into the constant part PORT_TX_LATENCY - R_in, low half first
  reg [1:0] head_state;
  reg [WTS_RESID_W-1:0] head_const;
  reg [WTS_TX_POS_W-1:0] head_pos;
  reg head_borrow;
  reg rec_landing;
  reg drop_owed;
  reg capture_ptr_valid;
  reg capture_drop;
  reg [WTS_TX_REC_ENTRY_W-1:0] capture_ptr;
  wire head_loaded = (head_state != WTS_TXK_IDLE);

  // Count the pointers that a port reset has left to release, which may take
  // longer than the reset itself
  reg [WTS_TX_TSQ_COUNT_W-1:0] recq_stale;
  wire recq_stale_any = (recq_stale != {WTS_TX_TSQ_COUNT_W{1'b0}});
  wire head_two_step = !head_loaded && !rec_landing && recq_valid && !recq_one_step &&
      !recq_stale_any;
  wire [32:0] const_lo = {1'b0, tx_latency[15:0], 16'h0000} - {1'b0, head_const[31:0]};
  wire [31:0] const_hi = {16'h0000, tx_latency[31:16]} - head_const[63:32] - {31'd0, head_borrow};

  // Ask the store for one read at a time: release an abandoned two-step
  // record, release the oldest record after a reset or a discard, or load it
  wire release_head = recq_valid &&
      (port_reset || recq_stale_any || (drop_owed && !head_loaded && !rec_landing));
  wire load_head = recq_valid && recq_one_step && !head_loaded && !rec_landing && !port_reset &&
      !recq_stale_any && !drop_owed;
  wire head_granted = rec_grant && !capture_drop;
  wire one_step_pop;
  wire two_step_start;
  wire two_step_take = two_step_start && !port_reset;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recq_stale <= {WTS_TX_TSQ_COUNT_W{1'b0}};
    end else if (port_reset) begin
      recq_stale <= recq_count + {2'b00, rec_push} - {2'b00, recq_pop};
    end else if (recq_stale_any && head_granted) begin
      recq_stale <= recq_stale - 1'b1;
    end
  end

  assign rec_req  = capture_drop || release_head || load_head;
  assign rec_ptr  = capture_drop ? capture_ptr : recq_ptr;
  assign recq_pop = head_granted || two_step_take;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_state  <= WTS_TXK_IDLE;
      rec_landing <= 1'b0;
      drop_owed   <= 1'b0;
    end else begin
      rec_landing <= head_granted && load_head;
      if (port_reset || one_step_pop || (drop_owed && head_loaded)) begin
        head_state <= WTS_TXK_IDLE;
      end else if (rec_landing) begin
        head_state <= WTS_TXK_LOW;
      end else if (head_state == WTS_TXK_LOW) begin
        head_state <= WTS_TXK_HIGH;
      end else if (head_state == WTS_TXK_HIGH) begin
        head_state <= WTS_TXK_READY;
      end
      if (port_reset) begin
        drop_owed <= 1'b0;
      end else if ((discard_held || drop_late) && head_event) begin
        drop_owed <= head_loaded || rec_landing || recq_valid;
      end else if (head_loaded || (head_granted && release_head) ||
                   !(rec_landing || recq_valid)) begin
        drop_owed <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rec_landing) begin
      head_const <= rec_data[WTS_TXR_RESID_LSB+:WTS_RESID_W];
      head_pos   <= rec_data[WTS_TXR_POS_LSB+:WTS_TX_POS_W];
    end else if (head_state == WTS_TXK_LOW) begin
      head_const[31:0] <= const_lo[31:0];
      head_borrow <= const_lo[32];
    end else if (head_state == WTS_TXK_HIGH) begin
      head_const[63:32] <= const_hi;
    end
  end

  // Take the correction field of the frame from its first two output beats,
  // which are both staged before it starts
  wire [2*WTS_BEAT_DATA_W-1:0] field_window = {
    stage_entry[!fifo_rd_ptr[0]][WTS_TXQ_DATA_LSB+:WTS_BEAT_DATA_W],
    stage_entry[fifo_rd_ptr[0]][WTS_TXQ_DATA_LSB+:WTS_BEAT_DATA_W]
  };
  reg [WTS_TX_CORR_W-1:0] field_value;
  reg [WTS_TX_POS_W-1:0] field_index;
  integer k;

  always @(*) begin
    for (k = 0; k < WTS_TX_CORR_BYTES; k = k + 1) begin
      field_index = head_pos + k[WTS_TX_POS_W-1:0];
      field_value[8*(WTS_TX_CORR_BYTES-1-k)+:8] = field_window[8*field_index+:8];
    end
  end

  // Count the cycles the record and the staged beats have stood unchanged
  wire field_staged = (stage_valid == {WTS_TX_STAGE_DEPTH{1'b1}});
  wire head_change = (head_state != WTS_TXK_READY) || (stage_set != {WTS_TX_STAGE_DEPTH{1'b0}}) ||
      (stage_clear != {WTS_TX_STAGE_DEPTH{1'b0}});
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
  wire [WTS_RESID_W-1:0] corr_const = head_const;
  wire [WTS_TX_CORR_W-1:0] corr_in = field_value;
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

  // Freeze the correction when the MAC takes the first word, and keep it
  // until the frame has loaded its last word
  assign one_step_pop = first_accept && out_event && (head_state == WTS_TXK_READY);
  reg corr_frozen;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corr_frozen <= 1'b0;
    end else if (port_reset || gear_end || (gear_load && word_frame_end)) begin
      corr_frozen <= 1'b0;
    end else if (one_step_pop) begin
      corr_frozen <= 1'b1;
    end
  end

  always @(posedge clk) begin
    corr_sum_lo_p1 <= corr_sum_lo[31:16];
    corr_sum_carry_p1 <= corr_sum_lo[32];
    corr_resid_p2 <= {corr_sum_hi, corr_sum_lo_p1};
    corr_lo_p3 <= corr_lo[31:0];
    corr_carry_p3 <= corr_lo[32];
    corr_resid_hi_p3 <= corr_resid_p2[47:32];
    if (!corr_frozen && !one_step_pop) begin
      corr_now <= {corr_hi, corr_lo_p3};
    end
  end

  assign patch_value = corr_now;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      patch_en <= 1'b0;
    end else if (first_accept) begin
      patch_en <= one_step_pop;
    end
  end

  always @(posedge clk) begin
    if (one_step_pop) begin
      patch_pos <= head_pos;
    end
  end

  // Match start-of-frame strobes to started frames in order
  reg ts_pending;
  reg ts_pending_event;
  reg ts_captured;
  reg [WTS_TX_STAMP_CYCLE_W-1:0] capture_cycle;
  reg [WTS_SUBCYCLE_W-1:0] capture_offset;
  assign two_step_start = first_accept && out_event && head_two_step;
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
      capture_cycle  <= stamp_cycle;
      capture_offset <= sof_offset;
    end
  end

  // Hold the record of a started two-step frame for the timestamp unit, and
  // release it when the frame gets no strobe or the port is reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_ptr_valid <= 1'b0;
      capture_drop <= 1'b0;
    end else if (capture_pop || (rec_grant && capture_drop)) begin
      capture_ptr_valid <= 1'b0;
      capture_drop <= 1'b0;
    end else if (two_step_take) begin
      capture_ptr_valid <= 1'b1;
    end else if (capture_ptr_valid && (port_reset || ts_lost)) begin
      capture_drop <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (two_step_take) begin
      capture_ptr <= recq_ptr;
    end
  end

  assign ts_ready = !drop_owed && !recq_stale_any && ((head_state == WTS_TXK_READY) ? (primed && field_staged) :
      (head_two_step && !ts_pending_event && !ts_captured && !capture_ptr_valid));
  assign capture_valid = ts_captured;
  assign capture = {capture_ptr, capture_offset, capture_cycle};

  assign credit = credit_out;
  assign busy = head_valid || (gear_state != WTS_TXG_IDLE) || out_valid;
  assign quiesced = (gear_state != WTS_TXG_SEND) && !out_valid;
  assign held = hold && (gear_state == WTS_TXG_IDLE) && !out_valid;
  assign frame_start = gear_load && load_first;
  assign frame_drop = drop_late;

endmodule

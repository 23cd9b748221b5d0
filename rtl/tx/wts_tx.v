// Egress unit

module wts_tx (
    clk,
    rst_n,
    csr_reg_valid,
    csr_reg_write,
    csr_reg_addr,
    csr_reg_wdata,
    csr_reg_sel,
    bm_rd_valid,
    bm_rd,
    bm_rd_mask,
    bm_pf_hold,
    bm_pf_discard,
    tas_start_ok,
    tas_start_drop,
    tx_e_tvalid,
    tx_e_tready,
    tx_e_tdata,
    tx_e_tkeep,
    tx_e_tlast,
    tx_e_tuser,
    tx_e_sof,
    tx_e_sof_offset,
    tx_p_tvalid,
    tx_p_tready,
    tx_p_tdata,
    tx_p_tkeep,
    tx_p_tlast,
    tx_p_tuser,
    tx_p_sof,
    tx_p_sof_offset,
    ptp_time,
    ptp_lead_time,
    ptp_resid,
    ptp_resid_lead,
    ptp_addend,
    csr_port_stag,
    csr_port_speed,
    csr_rtag_etype,
    csr_port_one_step,
    csr_port_tx_latency,
    csr_port_rst_req,
    csr_port_rst,
    tx_reg_ack,
    tx_reg_rdata,
    tx_reg_err,
    tx_credit,
    tx_stream_busy,
    tx_port_quiesced,
    tx_frame_start,
    tx_frame_drop,
    tx_stat_valid,
    tx_stat,
    tx_irq_two_step
);

  parameter integer NUM_PORTS = 12;

  `include "wts_defs.vh"
  `include "wts_regs.vh"
  `include "wts_tx.vh"

  input wire clk;
  input wire rst_n;
  input wire csr_reg_valid;
  input wire csr_reg_write;
  input wire [WTS_AXI_ADDR_W-1:0] csr_reg_addr;
  input wire [WTS_AXI_DATA_W-1:0] csr_reg_wdata;
  input wire csr_reg_sel;
  input wire bm_rd_valid;
  input wire [WTS_RD_W-1:0] bm_rd;
  input wire [2 * NUM_PORTS-1:0] bm_rd_mask;
  input wire [2 * NUM_PORTS-1:0] bm_pf_hold;
  input wire [2 * NUM_PORTS-1:0] bm_pf_discard;
  input wire [2 * NUM_PORTS-1:0] tas_start_ok;
  input wire [NUM_PORTS-1:0] tas_start_drop;
  output wire [NUM_PORTS-1:0] tx_e_tvalid;
  input wire [NUM_PORTS-1:0] tx_e_tready;
  output wire [NUM_PORTS * WTS_WORD_DATA_W-1:0] tx_e_tdata;
  output wire [NUM_PORTS * WTS_WORD_KEEP_W-1:0] tx_e_tkeep;
  output wire [NUM_PORTS-1:0] tx_e_tlast;
  output wire [NUM_PORTS-1:0] tx_e_tuser;
  input wire [NUM_PORTS-1:0] tx_e_sof;
  input wire [NUM_PORTS * WTS_SUBCYCLE_W-1:0] tx_e_sof_offset;
  output wire [NUM_PORTS-1:0] tx_p_tvalid;
  input wire [NUM_PORTS-1:0] tx_p_tready;
  output wire [NUM_PORTS * WTS_WORD_DATA_W-1:0] tx_p_tdata;
  output wire [NUM_PORTS * WTS_WORD_KEEP_W-1:0] tx_p_tkeep;
  output wire [NUM_PORTS-1:0] tx_p_tlast;
  output wire [NUM_PORTS-1:0] tx_p_tuser;
  input wire [NUM_PORTS-1:0] tx_p_sof;
  input wire [NUM_PORTS * WTS_SUBCYCLE_W-1:0] tx_p_sof_offset;
  input wire [WTS_TIME_W-1:0] ptp_time;
  // The correction runs on the residence counter lead value alone
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [WTS_TIME_W-1:0] ptp_lead_time;
  input wire [WTS_RESID_W-1:0] ptp_resid;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [WTS_RESID_W-1:0] ptp_resid_lead;
  input wire [WTS_ADDEND_W-1:0] ptp_addend;
  input wire [NUM_PORTS-1:0] csr_port_stag;
  input wire [NUM_PORTS * WTS_SPEED_W-1:0] csr_port_speed;
  input wire [WTS_ETYPE_W-1:0] csr_rtag_etype;
  input wire [NUM_PORTS-1:0] csr_port_one_step;
  input wire [NUM_PORTS * 32-1:0] csr_port_tx_latency;
  input wire [NUM_PORTS-1:0] csr_port_rst_req;
  input wire [NUM_PORTS-1:0] csr_port_rst;
  output wire tx_reg_ack;
  output wire [WTS_AXI_DATA_W-1:0] tx_reg_rdata;
  output wire tx_reg_err;
  output wire [2 * NUM_PORTS-1:0] tx_credit;
  output wire [2 * NUM_PORTS-1:0] tx_stream_busy;
  output wire [NUM_PORTS-1:0] tx_port_quiesced;
  output wire [2 * NUM_PORTS-1:0] tx_frame_start;
  output wire [NUM_PORTS-1:0] tx_frame_drop;
  output wire tx_stat_valid;
  output wire [WTS_TXS_W-1:0] tx_stat;
  output wire tx_irq_two_step;

  localparam integer NUM_STREAMS = 2 * NUM_PORTS;
  localparam integer CREDIT_W = 2;
  localparam integer READ_PORTS = (NUM_PORTS + WTS_TX_PORTS_PER_READ - 1) / WTS_TX_PORTS_PER_READ;

  genvar g;

  // Requests to reset each port, held until the port leaves reset
  wire [NUM_PORTS-1:0] port_reset = csr_port_rst_req | csr_port_rst;

  // Shared edit pipeline
  wire edit_push0;
  wire edit_push1;
  wire [NUM_STREAMS-1:0] edit_push_mask;
  wire [WTS_TXQ_W-1:0] edit_entry0;
  wire [WTS_TXQ_W-1:0] edit_entry1;
  wire [CREDIT_W*NUM_STREAMS-1:0] edit_credit;
  wire [NUM_STREAMS-1:0] edit_busy;
  wire [NUM_STREAMS-1:0] edit_discard;
  wire [NUM_STREAMS-1:0] edit_cancel;
  wire [NUM_STREAMS-1:0] edit_ts_push;
  wire [WTS_TX_POS_W-1:0] edit_ts_pos;
  wire [WTS_TXR_REPORT_W-1:0] edit_ts_report;
  wire [WTS_RESID_W-1:0] edit_ts_resid;

  wts_tx_edit #(
      .NUM_PORTS(NUM_PORTS)
  ) u_edit (
      .clk(clk),
      .rst_n(rst_n),
      .bm_rd_valid(bm_rd_valid),
      .bm_rd(bm_rd),
      .bm_rd_mask(bm_rd_mask),
      .csr_rtag_etype(csr_rtag_etype),
      .port_reset(port_reset),
      .edit_push0(edit_push0),
      .edit_push1(edit_push1),
      .edit_push_mask(edit_push_mask),
      .edit_entry0(edit_entry0),
      .edit_entry1(edit_entry1),
      .edit_credit(edit_credit),
      .edit_busy(edit_busy),
      .edit_discard(edit_discard),
      .edit_cancel(edit_cancel),
      .edit_ts_push(edit_ts_push),
      .edit_ts_pos(edit_ts_pos),
      .edit_ts_report(edit_ts_report),
      .edit_ts_resid(edit_ts_resid)
  );

  // Timestamp record store, one record per event frame for all its streams
  wire [WTS_TXR_W-1:0] rec_push_record;
  wire [WTS_TX_REC_ENTRY_W-1:0] rec_alloc_ptr;
  wire [NUM_STREAMS-1:0] rec_req;
  wire [NUM_STREAMS*WTS_TX_REC_ENTRY_W-1:0] rec_ptr;
  wire [NUM_STREAMS-1:0] rec_grant;
  wire stamp_req;
  wire [WTS_TX_REC_ENTRY_W-1:0] stamp_ptr;
  wire [WTS_TXR_W-1:0] rec_read_record;

  assign rec_push_record[WTS_TXR_RESID_LSB+:WTS_RESID_W] = edit_ts_resid;
  assign rec_push_record[WTS_TXR_POS_LSB+:WTS_TX_POS_W] = edit_ts_pos;
  assign rec_push_record[WTS_TXR_REPORT_LSB+:WTS_TXR_REPORT_W] = edit_ts_report;

  wts_tx_rec #(
      .NUM_PORTS(NUM_PORTS)
  ) u_rec (
      .clk(clk),
      .rst_n(rst_n),
      .push(edit_ts_push != {NUM_STREAMS{1'b0}}),
      .push_record(rec_push_record),
      .push_claim(edit_ts_push),
      .alloc_ptr(rec_alloc_ptr),
      .stream_req(rec_req),
      .stream_ptr(rec_ptr),
      .stream_grant(rec_grant),
      .stamp_req(stamp_req),
      .stamp_ptr(stamp_ptr),
      .read_record(rec_read_record)
  );

  // Delay the residence lead value to 4 cycles ahead of ptp_resid, and its
  // high half to 3 cycles ahead
  localparam integer AHEAD_DEPTH = WTS_PTP_LEAD - WTS_TX_PRIME_CYCLES;
  reg [WTS_RESID_W-1:0] resid_ahead[0:AHEAD_DEPTH-1];
  reg [31:0] resid_ahead3_hi;
  integer d;

  always @(posedge clk) begin
    resid_ahead[0] <= ptp_resid_lead;
    for (d = 1; d < AHEAD_DEPTH; d = d + 1) begin
      resid_ahead[d] <= resid_ahead[d-1];
    end
    resid_ahead3_hi <= resid_ahead[AHEAD_DEPTH-1][WTS_RESID_W-1:32];
  end

  wire [31:0] resid_ahead4_lo = resid_ahead[AHEAD_DEPTH-1][31:0];

  // Held frames of the express prefetch and of cut-through copies opened
  // ahead of their dequeue
  wire [NUM_STREAMS-1:0] stream_hold = bm_pf_hold;
  wire [NUM_STREAMS-1:0] stream_discard = bm_pf_discard;
  wire [NUM_STREAMS-1:0] stream_held;
  // Only express streams drop late frames
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NUM_STREAMS-1:0] stream_drop;
  /* verilator lint_on UNUSEDSIGNAL */

  // Mark a stream whose held frame was discarded while its last beat still
  // owes a credit in the edit state. The edit state reads busy until the next
  // first beat of the stream cancels it, which must not keep the stream busy.
  reg [NUM_STREAMS-1:0] edit_orphan;
  wire [NUM_STREAMS-1:0] read_first;

  // A cut-through copy carries no stored length
  wire read_ct = (bm_rd[WTS_RD_LEN_LSB+:WTS_LEN_W] == {WTS_LEN_W{1'b0}});

  // Count a copy that a port reset ends in the edit state, unless it is a
  // held frame or what a discard left of one
  reg [NUM_STREAMS-1:0] edit_cancel_q;

  // Shared beat store
  wire store_push0_bank;
  wire [WTS_TX_ENTRY_W-1:0] store_alloc_addr0;
  wire [WTS_TX_ENTRY_W-1:0] store_alloc_addr1;
  wire [NUM_STREAMS-1:0] store_claim0;
  wire [NUM_STREAMS-1:0] store_claim1;
  wire [NUM_STREAMS-1:0] store_fetch_req;
  wire [NUM_STREAMS*WTS_TX_URGENCY_W-1:0] store_fetch_urgency;
  wire [NUM_STREAMS-1:0] store_fetch_bank;
  wire [NUM_STREAMS*WTS_TX_ENTRY_W-1:0] store_fetch_addr;
  wire [NUM_STREAMS-1:0] store_fetch_grant;
  wire [READ_PORTS*WTS_TXQ_W-1:0] store_read_entry0;
  wire [READ_PORTS*WTS_TXQ_W-1:0] store_read_entry1;

  wts_tx_store #(
      .NUM_PORTS(NUM_PORTS)
  ) u_store (
      .clk(clk),
      .rst_n(rst_n),
      .push0(edit_push0),
      .push1(edit_push1),
      .push_entry0(edit_entry0),
      .push_entry1(edit_entry1),
      .claim0(store_claim0),
      .claim1(store_claim1),
      .push0_bank(store_push0_bank),
      .alloc_addr0(store_alloc_addr0),
      .alloc_addr1(store_alloc_addr1),
      .fetch_req(store_fetch_req),
      .fetch_urgency(store_fetch_urgency),
      .fetch_bank(store_fetch_bank),
      .fetch_addr(store_fetch_addr),
      .fetch_grant(store_fetch_grant),
      .read_entry0(store_read_entry0),
      .read_entry1(store_read_entry1)
  );

  // Number the cycles for the time history of the strobe captures
  reg [WTS_TX_STAMP_CYCLE_W-1:0] stamp_cycle;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stamp_cycle <= {WTS_TX_STAMP_CYCLE_W{1'b0}};
    end else begin
      stamp_cycle <= stamp_cycle + 1'b1;
    end
  end

  // Per-stream queues and gearboxes
  wire [NUM_STREAMS-1:0] stream_tvalid;
  wire [NUM_STREAMS-1:0] stream_tready;
  wire [NUM_STREAMS*WTS_WORD_DATA_W-1:0] stream_tdata;
  wire [NUM_STREAMS*WTS_WORD_KEEP_W-1:0] stream_tkeep;
  wire [NUM_STREAMS-1:0] stream_tlast;
  wire [NUM_STREAMS-1:0] stream_tuser;
  wire [NUM_STREAMS-1:0] stream_busy;
  wire [NUM_STREAMS-1:0] stream_quiesced;
  wire [NUM_STREAMS-1:0] stat_valid;
  wire [NUM_STREAMS-1:0] stat_pop;
  wire [NUM_STREAMS*WTS_TX_STATQ_W-1:0] stat_record;
  wire [NUM_STREAMS-1:0] stream_sof;
  wire [NUM_STREAMS*WTS_SUBCYCLE_W-1:0] stream_sof_offset;
  wire [NUM_STREAMS-1:0] capture_valid;
  wire [NUM_STREAMS*WTS_TXC_W-1:0] capture;
  wire [NUM_STREAMS-1:0] capture_pop;

  generate
    for (g = 0; g < NUM_STREAMS; g = g + 1) begin : g_stream
      wire stream_hit = edit_push_mask[g];

      wire [15:0] tpid = csr_port_stag[g/2] ? WTS_TX_TPID_STAG : WTS_TX_TPID_CTAG;

      wts_tx_stream u_stream (
          .clk(clk),
          .rst_n(rst_n),
          .port_reset(port_reset[g/2]),
          .speed(csr_port_speed[(g/2)*WTS_SPEED_W+:WTS_SPEED_W]),
          .read_beat(bm_rd_valid && bm_rd_mask[g]),
          .read_first(read_first[g]),
          .read_ct(read_ct),
          .hold(stream_hold[g]),
          .start_ok(tas_start_ok[g]),
          .discard(stream_discard[g]),
          .drop(((g % 2) == WTS_STREAM_EXPRESS) && tas_start_drop[g/2]),
          .push0(edit_push0 && stream_hit),
          .push1(edit_push1 && stream_hit),
          .push_entry0(edit_entry0),
          .push_entry1(edit_entry1),
          .tpid(tpid),
          .push0_bank(store_push0_bank),
          .alloc_addr0(store_alloc_addr0),
          .alloc_addr1(store_alloc_addr1),
          .claim0(store_claim0[g]),
          .claim1(store_claim1[g]),
          .fetch_req(store_fetch_req[g]),
          .fetch_urgency(store_fetch_urgency[WTS_TX_URGENCY_W*g+:WTS_TX_URGENCY_W]),
          .fetch_bank(store_fetch_bank[g]),
          .fetch_addr(store_fetch_addr[WTS_TX_ENTRY_W*g+:WTS_TX_ENTRY_W]),
          .fetch_grant(store_fetch_grant[g]),
          .read_entry0(store_read_entry0[WTS_TXQ_W*((g/2)%READ_PORTS)+:WTS_TXQ_W]),
          .read_entry1(store_read_entry1[WTS_TXQ_W*((g/2)%READ_PORTS)+:WTS_TXQ_W]),
          .credit_direct(edit_credit[CREDIT_W*g+:CREDIT_W]),
          .discard_first(edit_discard[g] || edit_cancel_q[g]),
          .rec_push(edit_ts_push[g]),
          .rec_one_step(csr_port_one_step[g/2]),
          .rec_alloc_ptr(rec_alloc_ptr),
          .rec_req(rec_req[g]),
          .rec_ptr(rec_ptr[WTS_TX_REC_ENTRY_W*g+:WTS_TX_REC_ENTRY_W]),
          .rec_grant(rec_grant[g]),
          .rec_data(rec_read_record),
          .tx_latency(csr_port_tx_latency[32*(g/2)+:32]),
          .resid_ahead4_lo(resid_ahead4_lo),
          .resid_ahead3_hi(resid_ahead3_hi),
          .stamp_cycle(stamp_cycle),
          .sof(stream_sof[g]),
          .sof_offset(stream_sof_offset[WTS_SUBCYCLE_W*g+:WTS_SUBCYCLE_W]),
          .capture_valid(capture_valid[g]),
          .capture(capture[WTS_TXC_W*g+:WTS_TXC_W]),
          .capture_pop(capture_pop[g]),
          .tvalid(stream_tvalid[g]),
          .tready(stream_tready[g]),
          .tdata(stream_tdata[WTS_WORD_DATA_W*g+:WTS_WORD_DATA_W]),
          .tkeep(stream_tkeep[WTS_WORD_KEEP_W*g+:WTS_WORD_KEEP_W]),
          .tlast(stream_tlast[g]),
          .tuser(stream_tuser[g]),
          .stat_pop(stat_pop[g]),
          .stat_valid(stat_valid[g]),
          .stat_record(stat_record[WTS_TX_STATQ_W*g+:WTS_TX_STATQ_W]),
          .credit(tx_credit[g]),
          .busy(stream_busy[g]),
          .quiesced(stream_quiesced[g]),
          .held(stream_held[g]),
          .frame_start(tx_frame_start[g]),
          .frame_drop(stream_drop[g])
      );

      assign read_first[g] = bm_rd_valid && bm_rd[WTS_RD_FIRST_LSB] && bm_rd_mask[g];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          edit_orphan[g] <= 1'b0;
        end else if (read_first[g] || port_reset[g/2]) begin
          edit_orphan[g] <= 1'b0;
        end else if (stream_discard[g] && stream_held[g]) begin
          edit_orphan[g] <= 1'b1;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          edit_cancel_q[g] <= 1'b0;
        end else begin
          edit_cancel_q[g] <= edit_cancel[g] && !edit_orphan[g] && !stream_hold[g];
        end
      end
    end

    // Map streams onto the express and preemptable MAC interfaces
    for (g = 0; g < NUM_PORTS; g = g + 1) begin : g_port
      localparam integer EXPRESS = 2 * g + WTS_STREAM_EXPRESS;
      localparam integer PREEMPTABLE = 2 * g + WTS_STREAM_PREEMPTABLE;

      assign tx_e_tvalid[g] = stream_tvalid[EXPRESS];
      assign tx_e_tdata[WTS_WORD_DATA_W*g+:WTS_WORD_DATA_W] =
          stream_tdata[WTS_WORD_DATA_W*EXPRESS+:WTS_WORD_DATA_W];
      assign tx_e_tkeep[WTS_WORD_KEEP_W*g+:WTS_WORD_KEEP_W] =
          stream_tkeep[WTS_WORD_KEEP_W*EXPRESS+:WTS_WORD_KEEP_W];
      assign tx_e_tlast[g] = stream_tlast[EXPRESS];
      assign tx_e_tuser[g] = stream_tuser[EXPRESS];
      assign stream_tready[EXPRESS] = tx_e_tready[g];
      assign tx_frame_drop[g] = stream_drop[EXPRESS];

      assign tx_p_tvalid[g] = stream_tvalid[PREEMPTABLE];
      assign tx_p_tdata[WTS_WORD_DATA_W*g+:WTS_WORD_DATA_W] =
          stream_tdata[WTS_WORD_DATA_W*PREEMPTABLE+:WTS_WORD_DATA_W];
      assign tx_p_tkeep[WTS_WORD_KEEP_W*g+:WTS_WORD_KEEP_W] =
          stream_tkeep[WTS_WORD_KEEP_W*PREEMPTABLE+:WTS_WORD_KEEP_W];
      assign tx_p_tlast[g] = stream_tlast[PREEMPTABLE];
      assign tx_p_tuser[g] = stream_tuser[PREEMPTABLE];
      assign stream_tready[PREEMPTABLE] = tx_p_tready[g];

      assign stream_sof[EXPRESS] = tx_e_sof[g];
      assign stream_sof[PREEMPTABLE] = tx_p_sof[g];
      assign stream_sof_offset[WTS_SUBCYCLE_W*EXPRESS+:WTS_SUBCYCLE_W] =
          tx_e_sof_offset[WTS_SUBCYCLE_W*g+:WTS_SUBCYCLE_W];
      assign stream_sof_offset[WTS_SUBCYCLE_W*PREEMPTABLE+:WTS_SUBCYCLE_W] =
          tx_p_sof_offset[WTS_SUBCYCLE_W*g+:WTS_SUBCYCLE_W];

      assign tx_port_quiesced[g] = csr_port_rst_req[g] &&
          stream_quiesced[EXPRESS] && stream_quiesced[PREEMPTABLE];
    end
  endgenerate

  // A held frame leaves the stream free for the selection to release it
  assign tx_stream_busy = (stream_busy | (edit_busy & ~edit_orphan)) & ~stream_held;

  // Serialize the statistics records
  wire [NUM_STREAMS-1:0] stat_grant;
  wire [$clog2(NUM_STREAMS)-1:0] stat_grant_index;

  wts_rr_arb #(
      .N(NUM_STREAMS)
  ) u_stat_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(stat_valid),
      .advance(1'b1),
      .grant(stat_grant),
      .grant_index(stat_grant_index)
  );

  assign stat_pop = stat_grant;

  // Number the granted stream at full width
  reg [WTS_STREAM_W-1:0] stat_stream;
  integer s;

  always @(*) begin
    stat_stream = {WTS_STREAM_W{1'b0}};
    for (s = 0; s < NUM_STREAMS; s = s + 1) begin
      if (stat_grant[s]) begin
        stat_stream = s[WTS_STREAM_W-1:0];
      end
    end
  end

  wire [WTS_TX_STATQ_W-1:0] stat_granted = stat_record[WTS_TX_STATQ_W*stat_grant_index+:WTS_TX_STATQ_W];
  reg stat_out_valid;
  reg [WTS_TXS_W-1:0] stat_out;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_out_valid <= 1'b0;
    end else begin
      stat_out_valid <= |stat_valid;
    end
  end

  always @(posedge clk) begin
    stat_out[WTS_TXS_PORT_LSB+:WTS_PORT_W] <= stat_stream[WTS_STREAM_W-1:1];
    stat_out[WTS_TXS_PMAC_LSB] <= stat_stream[0];
    stat_out[WTS_TXS_LEN_LSB+:WTS_LEN_W] <= stat_granted[WTS_LEN_W-1:0];
    stat_out[WTS_TXS_ERR_LSB] <= stat_granted[WTS_LEN_W];
    stat_out[WTS_TXS_DISCARD_LSB] <= stat_granted[WTS_LEN_W+1];
  end

  assign tx_stat_valid = stat_out_valid;
  assign tx_stat = stat_out;

  // Two-step timestamp FIFO and the register window
  wts_tx_ts #(
      .NUM_PORTS(NUM_PORTS)
  ) u_ts (
      .clk(clk),
      .rst_n(rst_n),
      .capture_valid(capture_valid),
      .capture(capture),
      .capture_pop(capture_pop),
      .stamp_req(stamp_req),
      .stamp_ptr(stamp_ptr),
      .stamp_record(rec_read_record),
      .stamp_cycle(stamp_cycle),
      .ptp_time(ptp_time),
      .ptp_addend(ptp_addend),
      .csr_reg_valid(csr_reg_valid),
      .csr_reg_write(csr_reg_write),
      .csr_reg_addr(csr_reg_addr),
      .csr_reg_wdata(csr_reg_wdata),
      .csr_reg_sel(csr_reg_sel),
      .tx_reg_ack(tx_reg_ack),
      .tx_reg_rdata(tx_reg_rdata),
      .tx_reg_err(tx_reg_err),
      .tx_irq_two_step(tx_irq_two_step)
  );

endmodule

// Egress unit testbench

module tb_wts_tx #(
    parameter int NUM_PORTS = 4,
    parameter int FRAMES_PER_STREAM = 80
);

  `include "wts_defs.vh"
  `include "wts_regs.vh"

  localparam int NUM_STREAMS = 2 * NUM_PORTS;
  localparam int WORD_UNITS = 24576;
  localparam int BURST_WORDS = 8;
  localparam int TIMEOUT_CYCLES = 400000;

  typedef byte unsigned byte_q_t[$];

  class tx_frame;
    byte unsigned stored[$];
    byte unsigned expected[$];
    logic [WTS_FI_W-1:0] fi;
    logic [WTS_EDIT_W-1:0] edit;
    bit err;
    bit may_drop;
    int combo;
    bit padded;
    bit ptp;
    bit event_msg;
    bit one_step;
    int corr_at;
    int tags;
    logic [63:0] corr_in;
    logic [63:0] resid_in;
    logic [79:0] ts_in;
    logic [3:0] msgtype;
    logic [7:0] domain;
    logic [15:0] seq;
    int steps_at_read;
    int group = -1;
    bit whole;
  endclass

  logic clk;
  logic rst_n;

  always begin
    clk = 1'b0;
    #1;
    clk = 1'b1;
    #1;
  end

  // DUT ports
  logic csr_reg_valid;
  logic csr_reg_write;
  logic [WTS_AXI_ADDR_W-1:0] csr_reg_addr;
  logic [WTS_AXI_DATA_W-1:0] csr_reg_wdata;
  logic csr_reg_sel;
  logic bm_rd_valid;
  logic [WTS_RD_W-1:0] bm_rd;
  logic [NUM_STREAMS-1:0] bm_rd_mask;
  logic [NUM_STREAMS-1:0] pf_hold;
  logic [NUM_STREAMS-1:0] pf_discard;
  logic [NUM_PORTS-1:0] tx_e_tvalid;
  logic [NUM_PORTS-1:0] tx_e_tready;
  logic [NUM_PORTS*WTS_WORD_DATA_W-1:0] tx_e_tdata;
  logic [NUM_PORTS*WTS_WORD_KEEP_W-1:0] tx_e_tkeep;
  logic [NUM_PORTS-1:0] tx_e_tlast;
  logic [NUM_PORTS-1:0] tx_e_tuser;
  logic [NUM_PORTS-1:0] tx_p_tvalid;
  logic [NUM_PORTS-1:0] tx_p_tready;
  logic [NUM_PORTS*WTS_WORD_DATA_W-1:0] tx_p_tdata;
  logic [NUM_PORTS*WTS_WORD_KEEP_W-1:0] tx_p_tkeep;
  logic [NUM_PORTS-1:0] tx_p_tlast;
  logic [NUM_PORTS-1:0] tx_p_tuser;
  logic [NUM_PORTS-1:0] csr_port_stag;
  logic [NUM_PORTS-1:0] csr_port_rst_req;
  logic [NUM_PORTS-1:0] csr_port_rst;
  logic tx_reg_ack;
  logic [WTS_AXI_DATA_W-1:0] tx_reg_rdata;
  logic tx_reg_err;
  logic [2*NUM_PORTS-1:0] tx_credit;
  logic [2*NUM_PORTS-1:0] tx_stream_busy;
  logic [NUM_PORTS-1:0] tx_port_quiesced;
  logic [2 * NUM_PORTS-1:0] tx_frame_start;
  // The start control is not in this bench, so no frame is dropped
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_PORTS-1:0] tx_frame_drop;
  /* verilator lint_on UNUSEDSIGNAL */
  logic tx_stat_valid;
  logic [WTS_TXS_W-1:0] tx_stat;
  logic tx_irq_two_step;
  logic [NUM_PORTS-1:0] tx_e_sof;
  logic [NUM_PORTS*WTS_SUBCYCLE_W-1:0] tx_e_sof_offset;
  logic [NUM_PORTS-1:0] tx_p_sof;
  logic [NUM_PORTS*WTS_SUBCYCLE_W-1:0] tx_p_sof_offset;
  logic [WTS_TIME_W-1:0] ptp_time;
  logic [WTS_RESID_W-1:0] ptp_resid;
  logic [WTS_RESID_W-1:0] ptp_resid_lead;
  logic [WTS_ADDEND_W-1:0] ptp_addend;
  logic [NUM_PORTS-1:0] csr_port_one_step;
  logic [NUM_PORTS*32-1:0] csr_port_tx_latency;

  wts_tx #(
      .NUM_PORTS(NUM_PORTS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .csr_reg_valid(csr_reg_valid),
      .csr_reg_write(csr_reg_write),
      .csr_reg_addr(csr_reg_addr),
      .csr_reg_wdata(csr_reg_wdata),
      .csr_reg_sel(csr_reg_sel),
      .bm_rd_valid(bm_rd_valid),
      .bm_rd(bm_rd),
      .bm_rd_mask(bm_rd_mask),
      .bm_pf_hold(pf_hold),
      .bm_pf_discard(pf_discard),
      .tas_start_ok({2 * NUM_PORTS{1'b1}}),
      .tas_start_drop({NUM_PORTS{1'b0}}),
      .tx_e_tvalid(tx_e_tvalid),
      .tx_e_tready(tx_e_tready),
      .tx_e_tdata(tx_e_tdata),
      .tx_e_tkeep(tx_e_tkeep),
      .tx_e_tlast(tx_e_tlast),
      .tx_e_tuser(tx_e_tuser),
      .tx_e_sof(tx_e_sof),
      .tx_e_sof_offset(tx_e_sof_offset),
      .tx_p_tvalid(tx_p_tvalid),
      .tx_p_tready(tx_p_tready),
      .tx_p_tdata(tx_p_tdata),
      .tx_p_tkeep(tx_p_tkeep),
      .tx_p_tlast(tx_p_tlast),
      .tx_p_tuser(tx_p_tuser),
      .tx_p_sof(tx_p_sof),
      .tx_p_sof_offset(tx_p_sof_offset),
      .ptp_time(ptp_time),
      .ptp_lead_time({WTS_TIME_W{1'b0}}),
      .ptp_resid(ptp_resid),
      .ptp_resid_lead(ptp_resid_lead),
      .ptp_addend(ptp_addend),
      .csr_port_stag(csr_port_stag),
      .csr_port_speed({NUM_PORTS{WTS_SPEED_10G}}),
      .csr_rtag_etype(16'hF1C1),
      .csr_port_one_step(csr_port_one_step),
      .csr_port_tx_latency(csr_port_tx_latency),
      .csr_port_rst_req(csr_port_rst_req),
      .csr_port_rst(csr_port_rst),
      .tx_reg_ack(tx_reg_ack),
      .tx_reg_rdata(tx_reg_rdata),
      .tx_reg_err(tx_reg_err),
      .tx_credit(tx_credit),
      .tx_stream_busy(tx_stream_busy),
      .tx_port_quiesced(tx_port_quiesced),
      .tx_frame_start(tx_frame_start),
      .tx_frame_drop(tx_frame_drop),
      .tx_stat_valid(tx_stat_valid),
      .tx_stat(tx_stat),
      .tx_irq_two_step(tx_irq_two_step)
  );

  // Scoreboard
  int passed = 0;
  int failed = 0;
  int seed = 1;
  int idle_percent = 10;
  bit reset_test = 1'b0;
  bit discard_test = 1'b0;
  bit starve_test = 1'b0;
  bit ptp_test = 1'b0;
  bit back_to_back = 1'b0;
  bit hold_test = 1'b0;
  bit held_reset_test = 1'b0;
  bit held_drop_test = 1'b0;
  bit group_test = 1'b0;
  bit pulse_test = 1'b0;
  int pulse_cycles = 6;
  int shared_beats;
  int shared_copies;
  int group_frames;
  int frames_per_stream = FRAMES_PER_STREAM;
  int stall[NUM_STREAMS];

  task automatic check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) $display("FAIL %0t %s", $time, what);
    end
  endtask

  // Reference edit, written from the interface specification
  function automatic byte_q_t edit_frame(tx_frame f, bit stag);
    byte_q_t out;
    int tags = f.fi[WTS_FI_NUM_TAGS_LSB+:WTS_NUM_TAGS_W];
    bit cls = f.fi[WTS_FI_CLS_TAG_LSB];
    bit rtag = f.fi[WTS_FI_RTAG_LSB];
    bit untag = f.edit[WTS_EDIT_UNTAG];
    bit strip = f.edit[WTS_EDIT_RTAG_STRIP];
    bit insert = f.edit[WTS_EDIT_RTAG_INSERT];
    logic [15:0] seq = f.fi[WTS_FI_RTAG_SEQ_LSB+:16];
    logic [15:0] tci = {f.fi[WTS_FI_PCP_LSB+:3], f.fi[WTS_FI_DEI_LSB], f.fi[WTS_FI_VID_LSB+:12]};
    logic [15:0] tpid = stag ? 16'h88A8 : 16'h8100;
    int rtag_at = 12 + 4 * tags;
    int rest_at = rtag_at + (rtag ? 6 : 0);

    for (int i = 0; i < 12; i++) out.push_back(f.stored[i]);
    if (!untag) begin
      out.push_back(tpid[15:8]);
      out.push_back(tpid[7:0]);
      out.push_back(tci[15:8]);
      out.push_back(tci[7:0]);
    end
    for (int i = 12 + (cls ? 4 : 0); i < rtag_at; i++) out.push_back(f.stored[i]);
    if (insert) begin
      out.push_back(WTS_RTAG_ETYPE_DEFAULT[15:8]);
      out.push_back(WTS_RTAG_ETYPE_DEFAULT[7:0]);
      out.push_back(8'h00);
      out.push_back(8'h00);
      out.push_back(seq[15:8]);
      out.push_back(seq[7:0]);
    end else if (rtag && !strip) begin
      for (int i = rtag_at; i < rest_at; i++) out.push_back(f.stored[i]);
    end
    f.corr_at = out.size() + int'(f.fi[WTS_FI_PTP_OFFSET_LSB+:WTS_PTP_OFFSET_W]) + 8 - rest_at;
    for (int i = rest_at; i < f.stored.size(); i++) out.push_back(f.stored[i]);
    f.padded = (out.size() < 60);
    while (out.size() < 60) out.push_back(8'h00);
    return out;
  endfunction

  // Build a gPTP frame over layer 2 with its frame info
  function automatic tx_frame make_ptp_frame(int stream);
    tx_frame f = new();
    int tags = $urandom_range(0, 2);
    bit cls = (tags > 0) && ($urandom_range(0, 3) != 0);
    bit rtag = $urandom_range(0, 1);
    int port = stream / 2;
    int len;
    int offset;
    logic [15:0] seq = 16'($urandom);
    logic [63:0] elapsed = {24'h0, 8'($urandom_range(0, 15)), 32'($urandom)};

    f.ptp = 1'b1;
    f.tags = tags;
    f.msgtype = ($urandom_range(0, 9) < 8) ? 4'($urandom_range(0, 3)) : 4'($urandom_range(8, 13));
    f.event_msg = (f.msgtype <= 4'd3);
    f.one_step = f.event_msg && csr_port_one_step[port];
    f.domain = 8'($urandom);
    f.seq = 16'($urandom);
    f.corr_in = {$urandom, $urandom};
    if ($urandom_range(0, 3) == 0) f.corr_in = 64'($urandom_range(0, 1000)) << 16;
    f.ts_in = {16'($urandom), 32'($urandom_range(0, 999_999_999)), 32'($urandom)};
    f.resid_in = ($urandom_range(0, 4) == 0) ? {$urandom, $urandom} : resid_model[0] - elapsed;

    for (int i = 0; i < 12; i++) f.stored.push_back(8'($urandom));
    for (int t = 0; t < tags; t++) begin
      logic [15:0] tpid = $urandom_range(0, 1) ? 16'h88A8 : 16'h8100;
      logic [15:0] tci = 16'($urandom);
      f.stored.push_back(tpid[15:8]);
      f.stored.push_back(tpid[7:0]);
      f.stored.push_back(tci[15:8]);
      f.stored.push_back(tci[7:0]);
    end
    if (rtag) begin
      logic [15:0] old_seq = 16'($urandom);
      f.stored.push_back(8'hF1);
      f.stored.push_back(8'hC1);
      f.stored.push_back(8'h00);
      f.stored.push_back(8'h00);
      f.stored.push_back(old_seq[15:8]);
      f.stored.push_back(old_seq[7:0]);
    end
    f.stored.push_back(8'h88);
    f.stored.push_back(8'hF7);
    offset = f.stored.size();

    // PTP header, then a body of random bytes
    f.stored.push_back({4'h1, f.msgtype});
    f.stored.push_back(8'h02);
    f.stored.push_back(8'h00);
    f.stored.push_back(8'd44);
    f.stored.push_back(f.domain);
    f.stored.push_back(8'h00);
    f.stored.push_back(8'h02);
    f.stored.push_back(8'h08);
    for (int i = 7; i >= 0; i--) f.stored.push_back(f.corr_in[8*i+:8]);
    for (int i = 16; i < 30; i++) f.stored.push_back(8'($urandom));
    f.stored.push_back(f.seq[15:8]);
    f.stored.push_back(f.seq[7:0]);
    len = $urandom_range(60, back_to_back ? 118 : 160);
    while (f.stored.size() < len) f.stored.push_back(8'($urandom));

    f.fi = '0;
    f.fi[WTS_FI_VID_LSB+:12] = 12'($urandom);
    f.fi[WTS_FI_PCP_LSB+:3] = 3'($urandom);
    f.fi[WTS_FI_DEI_LSB] = 1'($urandom);
    f.fi[WTS_FI_CLS_TAG_LSB] = cls;
    f.fi[WTS_FI_NUM_TAGS_LSB+:WTS_NUM_TAGS_W] = 2'(tags);
    f.fi[WTS_FI_RTAG_LSB] = rtag;
    f.fi[WTS_FI_RTAG_SEQ_LSB+:16] = seq;
    f.fi[WTS_FI_PTP_EVENT_LSB] = f.event_msg;
    f.fi[WTS_FI_PTP_OFFSET_LSB+:WTS_PTP_OFFSET_W] = 6'(offset);
    f.fi[WTS_FI_PTP_MSGTYPE_LSB+:4] = f.msgtype;
    f.fi[WTS_FI_PTP_DOMAIN_LSB+:8] = f.domain;
    f.fi[WTS_FI_PTP_SEQ_LSB+:16] = f.seq;
    f.fi[WTS_FI_TS_LSB+:WTS_FI_TS_W] = f.ts_in;
    f.fi[WTS_FI_RESID_LSB+:WTS_RESID_W] = f.resid_in;
    f.edit = 3'($urandom);
    f.err = 1'b0;
    f.combo = {f.edit, cls, rtag};
    f.expected = edit_frame(f, csr_port_stag[port]);
    f.may_drop = 1'b0;
    return f;
  endfunction

  // Build a stored frame with real tags and its frame info
  function automatic tx_frame make_frame(int stream);
    tx_frame f = new();
    int tags = $urandom_range(0, 3);
    bit cls = (tags > 0) && ($urandom_range(0, 3) != 0);
    bit rtag = $urandom_range(0, 1);
    int kind = $urandom_range(0, 9);
    int len;
    logic [15:0] tci;
    logic [15:0] seq = 16'($urandom);

    if (kind < 4) len = $urandom_range(60, 72);
    else if (kind < 8) len = $urandom_range(73, 300);
    else len = $urandom_range(301, 1500);
    if (back_to_back) len = $urandom_range(60, 118);
    // Keep two-step records below the rate the register reader drains
    if (ptp_test && $urandom_range(0, 99) < (csr_port_one_step[stream/2] ? 45 : 6)) begin
      return make_ptp_frame(stream);
    end

    for (int i = 0; i < 12; i++) f.stored.push_back(8'($urandom));
    for (int t = 0; t < tags; t++) begin
      logic [15:0] tpid = $urandom_range(0, 1) ? 16'h88A8 : 16'h8100;
      tci = 16'($urandom);
      f.stored.push_back(tpid[15:8]);
      f.stored.push_back(tpid[7:0]);
      f.stored.push_back(tci[15:8]);
      f.stored.push_back(tci[7:0]);
    end
    if (rtag) begin
      logic [15:0] old_seq = 16'($urandom);
      f.stored.push_back(8'hF1);
      f.stored.push_back(8'hC1);
      f.stored.push_back(8'h00);
      f.stored.push_back(8'h00);
      f.stored.push_back(old_seq[15:8]);
      f.stored.push_back(old_seq[7:0]);
    end
    while (f.stored.size() < len) f.stored.push_back(8'($urandom));

    f.fi = '0;
    f.fi[WTS_FI_VID_LSB+:12] = 12'($urandom);
    f.fi[WTS_FI_PCP_LSB+:3] = 3'($urandom);
    f.fi[WTS_FI_DEI_LSB] = 1'($urandom);
    f.fi[WTS_FI_CLS_TAG_LSB] = cls;
    f.fi[WTS_FI_NUM_TAGS_LSB+:WTS_NUM_TAGS_W] = 2'(tags);
    f.fi[WTS_FI_RTAG_LSB] = rtag;
    f.fi[WTS_FI_RTAG_SEQ_LSB+:16] = seq;
    f.edit = 3'($urandom);
    f.err = ($urandom_range(0, 9) == 0);
    f.combo = {f.edit, cls, rtag};
    f.expected = edit_frame(f, csr_port_stag[stream/2]);
    f.may_drop = starve_test;
    return f;
  endfunction

  // Copy of a frame for another stream: the same stored bytes, frame info
  // and edits, with the tag and correction of the stream's port
  function automatic tx_frame copy_frame(tx_frame base, int stream);
    tx_frame f = new();
    int port = stream / 2;
    f.stored = base.stored;
    f.fi = base.fi;
    f.edit = base.edit;
    f.err = base.err;
    f.combo = base.combo;
    f.ptp = base.ptp;
    f.event_msg = base.event_msg;
    f.one_step = base.event_msg && csr_port_one_step[port];
    f.tags = base.tags;
    f.corr_in = base.corr_in;
    f.resid_in = base.resid_in;
    f.ts_in = base.ts_in;
    f.msgtype = base.msgtype;
    f.domain = base.domain;
    f.seq = base.seq;
    f.group = base.group;
    f.expected = edit_frame(f, csr_port_stag[port]);
    f.may_drop = base.may_drop;
    return f;
  endfunction

  // Frames that several streams send, as the copies of a multicast that the
  // buffer manager reads once for all of them
  int next_group;

  task automatic queue_group();
    int members[$];
    int first = $urandom_range(0, NUM_STREAMS - 1);
    int size = $urandom_range(2, NUM_STREAMS);
    tx_frame base = make_frame(first);
    base.group = next_group++;
    for (int k = 0; k < NUM_STREAMS && members.size() < size; k++) begin
      int s = (first + k) % NUM_STREAMS;
      if (k == 0 || $urandom_range(0, 2) != 0) members.push_back(s);
    end
    foreach (members[i]) send_q[members[i]].push_back(copy_frame(base, members[i]));
    group_frames++;
  endtask

  // Time base model: the residence counter never steps, the time does.
  // Index 0 holds the values of the coming cycle, index 8 its lead value.
  logic [63:0] resid_model[0:WTS_PTP_LEAD];
  logic [39:0] addend_model[0:WTS_PTP_LEAD];
  logic [111:0] time_model;
  int time_steps;

  function automatic logic [111:0] time_plus(logic [111:0] t, logic [63:0] amount);
    logic [64:0] nsfrac = {1'b0, t[63:0]} + {1'b0, amount};
    logic [47:0] sec = t[111:64];
    while (nsfrac[64:32] >= 33'd1_000_000_000) begin
      nsfrac[64:32] = nsfrac[64:32] - 33'd1_000_000_000;
      sec += 1;
    end
    return {sec, nsfrac[63:0]};
  endfunction

  always @(posedge clk) begin
    for (int i = 0; i < WTS_PTP_LEAD; i++) begin
      resid_model[i]  = resid_model[i+1];
      addend_model[i] = addend_model[i+1];
    end
    if ($urandom_range(0, 999) == 0) begin
      addend_model[WTS_PTP_LEAD] = 40'(longint'(WTS_ADDEND_NOMINAL) +
                                       longint'($urandom_range(0, 400)) * 'h8000 - 200 * 'h8000);
    end
    resid_model[WTS_PTP_LEAD] = resid_model[WTS_PTP_LEAD-1] + {24'h0, addend_model[WTS_PTP_LEAD]};
    time_model = time_plus(time_model, {24'h0, addend_model[0]});

    // Step the time base back or forward while frames wait
    if (ptp_test && rst_n && ($urandom_range(0, 399) == 0)) begin
      time_model = {time_model[111:64] + 48'($urandom_range(0, 4)) - 48'd2,
                    32'($urandom_range(0, 999_999_999)), 32'($urandom)};
      time_steps++;
    end
    ptp_resid <= resid_model[0];
    ptp_resid_lead <= resid_model[WTS_PTP_LEAD];
    ptp_addend <= addend_model[0];
    ptp_time <= time_model;
  end

  // Start-of-frame strobes: in the cycle of the first word, or 1 to 3 later
  logic [NUM_STREAMS-1:0] sof_same;
  logic [NUM_STREAMS-1:0] sof_late;
  logic [7:0] sof_late_offset[NUM_STREAMS];
  logic [7:0] sof_same_offset[NUM_STREAMS];
  logic [NUM_STREAMS-1:0] tx_open;
  logic [NUM_STREAMS-1:0] sof_now;
  logic [7:0] sof_offset_now[NUM_STREAMS];
  int sof_wait[NUM_STREAMS];
  tx_frame started[NUM_STREAMS];

  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      sof_now[s] = sof_late[s] || (sof_same[s] && valid[s] && ready[s] && !tx_open[s]);
      sof_offset_now[s] = sof_late[s] ? sof_late_offset[s] : sof_same_offset[s];
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      tx_e_sof[p] = sof_now[2*p];
      tx_p_sof[p] = sof_now[2*p+1];
      tx_e_sof_offset[8*p+:8] = sof_offset_now[2*p];
      tx_p_sof_offset[8*p+:8] = sof_offset_now[2*p+1];
    end
  end

  // Expected correction of a one-step frame whose first word goes now
  int one_step_frames = 0;
  int one_step_stepped = 0;
  int ptp_combo_hits[32];
  int ptp_tag_hits[3];

  task automatic expect_correction(int s, tx_frame f);
    logic [63:0] latency = {16'h0, csr_port_tx_latency[32*(s/2)+:32], 16'h0};
    logic [63:0] residence = ptp_resid + latency - f.resid_in;
    logic [63:0] corr = f.corr_in + {16'h0, residence[63:16]};
    for (int i = 0; i < 8; i++) f.expected[f.corr_at+i] = corr[8*(7-i)+:8];
    one_step_frames++;
    if (time_steps != f.steps_at_read) one_step_stepped++;
    ptp_combo_hits[f.combo]++;
    ptp_tag_hits[f.tags]++;
  endtask

  // Expected two-step records per stream
  typedef struct {
    logic [15:0] seq;
    logic [7:0] domain;
    logic [3:0] msgtype;
    logic [79:0] ingress;
    logic [111:0] egress;
  } ts_record_t;
  ts_record_t ts_expected[NUM_STREAMS][$];
  int ts_records = 0;
  int ts_checked = 0;
  int irq_pulses;

  always @(posedge clk) begin
    if (rst_n && tx_irq_two_step) irq_pulses++;
  end

  task automatic expect_record(int s, tx_frame f, logic [7:0] offset);
    ts_record_t r;
    logic [47:0] product = 48'(offset) * 48'(ptp_addend);
    r.seq = f.seq;
    r.domain = f.domain;
    r.msgtype = f.msgtype;
    r.ingress = f.ts_in;
    r.egress = time_plus(ptp_time, {24'h0, product[47:8]});
    ts_expected[s].push_back(r);
    ts_records++;
  endtask

  // bm model state
  tx_frame send_q[NUM_STREAMS][$];
  tx_frame expect_q[NUM_STREAMS][$];
  tx_frame current[NUM_STREAMS];
  int offset[NUM_STREAMS];
  int credits[NUM_STREAMS];
  bit stopped[NUM_STREAMS];
  bit inject[NUM_STREAMS];
  int limit[NUM_STREAMS];
  int injected_started;
  int rr_next;
  int combo_hits[32];
  int padded_frames = 0;

  function automatic bit has_beat(int s);
    if (stopped[s] || stall[s] > 0 || limit[s] == 0) return 1'b0;
    if (current[s] != null) return 1'b1;
    return (send_q[s].size() != 0) && (inject[s] || (!csr_port_rst_req[s/2] && !csr_port_rst[s/2]));
  endfunction

  // Send one beat per cycle, round robin over streams with credit
  always @(posedge clk) begin
    automatic bit sent = 1'b0;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (rst_n && tx_credit[s]) credits[s]++;
    end
    if (!rst_n) rr_next = 0;

    // Stall a stream in mid-frame to miss the read deadline on purpose
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (stall[s] > 0) begin
        stall[s]--;
      end else if (starve_test && current[s] != null && ($urandom_range(0, 499) == 0)) begin
        stall[s] = $urandom_range(50, 400);
      end
    end
    bm_rd_valid <= 1'b0;
    bm_rd_mask  <= '0;
    if (rst_n && ($urandom_range(0, 99) >= idle_percent)) begin
      // Serve the emptiest FIFO against its port rate, round robin on ties
      automatic int pick = -1;
      automatic longint best = 0;
      for (int k = 0; k < NUM_STREAMS; k++) begin
        automatic int s = (rr_next + k) % NUM_STREAMS;
        automatic longint urgency = longint'(credits[s]) * rate[s/2];
        if (credits[s] > 0 && has_beat(s) && urgency > best) begin
          pick = s;
          best = urgency;
        end
      end
      for (int k = 0; k < NUM_STREAMS && !sent; k++) begin
        automatic int s = (rr_next + k) % NUM_STREAMS;
        if (s == pick) begin
          automatic logic [WTS_RD_W-1:0] beat = '0;
          automatic int count;
          automatic tx_frame f;
          if (current[s] == null) begin
            current[s] = send_q[s].pop_front();
            offset[s]  = 0;
          end
          f = current[s];
          count = f.stored.size() - offset[s];
          if (count > 32) count = 32;

          // Every other stream at the same beat of a copy of the frame, with
          // credit, takes the beat too
          bm_rd_mask <= '0;
          begin
            automatic logic [NUM_STREAMS-1:0] mask = '0;
            mask[s] = 1'b1;
            if (group_test && f.group >= 0) begin
              for (int t = 0; t < NUM_STREAMS; t++) begin
                automatic tx_frame g = (current[t] != null) ? current[t] :
                    (send_q[t].size() != 0) ? send_q[t][0] : null;
                automatic int at = (current[t] != null) ? offset[t] : 0;
                if (t == s || g == null || g.group != f.group || at != offset[s]) continue;
                if (credits[t] == 0 || !has_beat(t) || $urandom_range(0, 9) == 0) continue;
                if (current[t] == null) begin
                  current[t] = send_q[t].pop_front();
                  offset[t]  = 0;
                end
                if (offset[t] == 0) begin
                  expect_q[t].push_back(current[t]);
                  current[t].steps_at_read = time_steps;
                end
                offset[t] += count;
                if (offset[t] == current[t].stored.size()) current[t] = null;
                credits[t]--;
                if (limit[t] > 0) limit[t]--;
                mask[t] = 1'b1;
                shared_copies++;
              end
              if ($countones(mask) > 1) shared_beats++;
            end
            bm_rd_mask <= mask;
          end
          for (int i = 0; i < 32; i++) begin
            beat[8*i+:8] = (i < count) ? f.stored[offset[s]+i] : 8'($urandom);
          end
          beat[WTS_RD_STREAM_LSB+:WTS_STREAM_W] = 5'(s);
          beat[WTS_RD_FIRST_LSB] = (offset[s] == 0);
          beat[WTS_RD_LAST_LSB] = (offset[s] + count == f.stored.size());
          beat[WTS_RD_BYTES_LSB+:WTS_BEAT_BYTES_W] = 6'(count);
          beat[WTS_RD_ERR_LSB] = f.err && (offset[s] + count == f.stored.size());
          if (offset[s] == 0) begin
            if (inject[s]) injected_started++;
            beat[WTS_RD_EDIT_LSB+:WTS_EDIT_W] = f.edit;
            beat[WTS_RD_LEN_LSB+:WTS_LEN_W] = 11'(f.stored.size());
            beat[WTS_RD_FI_LSB+:WTS_FI_W] = f.fi;
            expect_q[s].push_back(f);
            f.steps_at_read = time_steps;
          end
          offset[s] += count;
          if (offset[s] == f.stored.size()) current[s] = null;
          bm_rd <= beat;
          bm_rd_valid <= 1'b1;
          credits[s]--;
          if (limit[s] > 0) limit[s]--;
          rr_next = (s + 1) % NUM_STREAMS;
          sent = 1'b1;
        end
      end
    end
  end

  // MAC model: a token bucket holds readiness to the contract bound
  int rate[NUM_PORTS];
  bit stall_armed[NUM_STREAMS];
  bit stall_hit[NUM_STREAMS];
  int stall_length = 400;
  int tokens[NUM_PORTS];
  int hold[NUM_STREAMS];
  logic [NUM_STREAMS-1:0] ready;
  logic [NUM_STREAMS-1:0] valid;
  logic [NUM_STREAMS-1:0] last;
  logic [NUM_STREAMS-1:0] user;
  logic [63:0] data[NUM_STREAMS];
  logic [7:0] keep[NUM_STREAMS];

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      tx_e_tready[p] = ready[2*p];
      tx_p_tready[p] = ready[2*p+1];
      valid[2*p] = tx_e_tvalid[p];
      valid[2*p+1] = tx_p_tvalid[p];
      last[2*p] = tx_e_tlast[p];
      last[2*p+1] = tx_p_tlast[p];
      user[2*p] = tx_e_tuser[p];
      user[2*p+1] = tx_p_tuser[p];
      data[2*p] = tx_e_tdata[64*p+:64];
      data[2*p+1] = tx_p_tdata[64*p+:64];
      keep[2*p] = tx_e_tkeep[8*p+:8];
      keep[2*p+1] = tx_p_tkeep[8*p+:8];
    end
  end

  byte unsigned received[NUM_STREAMS][$];
  int received_len[NUM_STREAMS][$];
  bit received_err[NUM_STREAMS][$];
  int frames_done = 0;
  int frames_truncated = 0;
  int frames_discarded = 0;

  // Match a received frame against the expected ones
  task automatic judge(int s, bit err);
    bit done = 1'b0;
    int size = received[s].size();
    while (!done) begin
      tx_frame f;
      bit exact;
      bit prefix;
      if (expect_q[s].size() == 0) begin
        check(1'b0, $sformatf("stream %0d frame of %0d bytes not expected", s, size));
        break;
      end
      f = expect_q[s][0];
      exact = (size == f.expected.size()) && (err == f.err);
      for (int i = 0; i < size && exact; i++) exact = (received[s][i] == f.expected[i]);
      prefix = f.may_drop && err && (size >= 1) && (size - 1 <= f.expected.size()) &&
          (received[s][size-1] == 8'h00);
      for (int i = 0; i < size - 1 && prefix; i++) prefix = (received[s][i] == f.expected[i]);
      if (exact || prefix) begin
        check(1'b1, "");
        if (!exact) frames_truncated++;
        f.whole = exact;
        combo_hits[f.combo]++;
        if (f.padded) padded_frames++;
        void'(expect_q[s].pop_front());
        done = 1'b1;
      end else if (f.may_drop) begin
        frames_discarded++;
        void'(expect_q[s].pop_front());
      end else begin
        check(1'b0, $sformatf(
              "stream %0d frame of %0d bytes err %0b, expected %0d bytes err %0b",
              s,
              size,
              err,
              f.expected.size(),
              f.err
              ));
        if (f.ptp) begin
          $display("  PTP frame: type %0h, one-step %0b, field at byte %0d, edit %03b, tags %0d",
                   f.msgtype, f.one_step, f.corr_at, f.edit, f.tags);
          for (int i = 0; i < 8 && f.corr_at + i < size; i++) begin
            $display("  field byte %0d: %02h, expected %02h", i, received[s][f.corr_at+i],
                     f.expected[f.corr_at+i]);
          end
        end
        for (int i = 0; i < size && i < f.expected.size(); i++) begin
          if (received[s][i] != f.expected[i]) begin
            $display("  first difference at byte %0d: %02h, expected %02h", i, received[s][i],
                     f.expected[i]);
            break;
          end
        end
        void'(expect_q[s].pop_front());
        done = 1'b1;
      end
    end
    received_len[s].push_back(size);
    received_err[s].push_back(err);
    received[s].delete();
    frames_done++;
  endtask

  always @(posedge clk) begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      // Match the strobe, then start the next one
      if (rst_n && valid[s] && ready[s] && !tx_open[s]) begin
        started[s] = (expect_q[s].size() != 0) ? expect_q[s][0] : null;
        if (started[s] != null && started[s].one_step) expect_correction(s, started[s]);
        if (!sof_same[s]) sof_wait[s] = $urandom_range(0, 2);
      end
      if (rst_n && sof_now[s] && started[s] != null) begin
        if (started[s].ptp && started[s].event_msg && !started[s].one_step) begin
          expect_record(s, started[s], sof_offset_now[s]);
        end
        started[s] = null;
      end
      sof_late[s] <= 1'b0;
      if (sof_wait[s] == 0) begin
        sof_late[s] <= 1'b1;
        sof_late_offset[s] <= 8'($urandom);
        sof_wait[s] = -1;
      end else if (sof_wait[s] > 0) begin
        sof_wait[s]--;
      end
      if (rst_n && valid[s] && ready[s]) begin
        tx_open[s] <= !last[s];
        if (last[s]) begin
          sof_same[s] <= $urandom_range(0, 1);
          sof_same_offset[s] <= 8'($urandom);
        end
      end
      if (!rst_n) tx_open[s] <= 1'b0;
    end
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (rst_n && valid[s] && ready[s]) begin
        tokens[s/2] -= WORD_UNITS;
        for (int i = 0; i < 8; i++) begin
          if (keep[s][i]) received[s].push_back(data[s][8*i+:8]);
        end
        if (last[s]) judge(s, user[s]);
      end
      // Stall the MAC right after it takes an armed first word
      if (rst_n && valid[s] && ready[s] && !tx_open[s] && stall_armed[s]) begin
        hold[s] = stall_length;
        stall_armed[s] = 1'b0;
        stall_hit[s] = 1'b1;
      end
      if (hold[s] > 0) begin
        hold[s]--;
      end else if ((s % 2 == 1) && ($urandom_range(0, 299) == 0)) begin
        hold[s] = $urandom_range(10, 150);
      end
    end

    // The two streams of a port share its line rate, express first
    for (int p = 0; p < NUM_PORTS; p++) begin
      automatic bit line_free = ($urandom_range(0, 99) < 80);
      tokens[p] += rate[p];
      if (tokens[p] > BURST_WORDS * WORD_UNITS) tokens[p] = BURST_WORDS * WORD_UNITS;
      line_free = line_free && (tokens[p] >= WORD_UNITS);
      ready[2*p] <= line_free && (hold[2*p] == 0);
      ready[2*p+1] <= line_free && (hold[2*p+1] == 0) && !(valid[2*p] && !(ready[2*p] && last[2*p]));
      if (back_to_back) begin
        ready[2*p]   <= 1'b1;
        ready[2*p+1] <= 1'b1;
      end
    end
  end

  // Compare statistics events with the frames seen on the wire, and count
  // the copies that a port reset discarded before they started
  int discard_events;

  always @(posedge clk) begin
    if (rst_n && tx_stat_valid && tx_stat[WTS_TXS_DISCARD_LSB]) begin
      discard_events++;
      check(tx_stat[WTS_TXS_LEN_LSB+:WTS_LEN_W] == 0 && !tx_stat[WTS_TXS_ERR_LSB],
            "discard event without length and error flag");
    end else if (rst_n && tx_stat_valid) begin
      automatic
      int
      s = 2 * int'(tx_stat[WTS_TXS_PORT_LSB+:WTS_PORT_W]) + int'(tx_stat[WTS_TXS_PMAC_LSB]);
      if (received_len[s].size() == 0) begin
        check(1'b0, $sformatf("statistics event for stream %0d without a frame", s));
      end else begin
        automatic int len = received_len[s].pop_front();
        automatic bit err = received_err[s].pop_front();
        check(
            (int'(tx_stat[WTS_TXS_LEN_LSB+:WTS_LEN_W]) == len) && (tx_stat[WTS_TXS_ERR_LSB] == err),
            $sformatf(
            "stream %0d statistics len %0d err %0b, wire %0d err %0b",
            s,
            tx_stat[WTS_TXS_LEN_LSB+:WTS_LEN_W],
            tx_stat[WTS_TXS_ERR_LSB],
            len,
            err
            ));
      end
    end
  end

  function automatic bit traffic_done();
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (send_q[s].size() != 0 || current[s] != null || expect_q[s].size() != 0) return 1'b0;
      if (received_len[s].size() != 0) return 1'b0;
    end
    return (tx_stream_busy == '0);
  endfunction

  // Reset one port in mid-traffic
  task automatic reset_port(int p);
    int wait_cycles = 0;
    $display("reset: port %0d requested at %0t", p, $time);
    csr_port_rst_req[p] <= 1'b1;
    for (int s = 2 * p; s <= 2 * p + 1; s++) begin
      foreach (expect_q[s][i]) expect_q[s][i].may_drop = 1'b1;
      if (current[s] != null) begin
        current[s].may_drop = 1'b1;
        stopped[s] = $urandom_range(0, 1);
      end
      send_q[s].delete();
    end
    while (!tx_port_quiesced[p] && wait_cycles < 5000) begin
      @(posedge clk);
      wait_cycles++;
    end
    check(tx_port_quiesced[p], $sformatf("port %0d quiesced within 5000 cycles", p));
    for (int s = 2 * p; s <= 2 * p + 1; s++) begin
      while (expect_q[s].size() != 0 && expect_q[s][0].may_drop) begin
        void'(expect_q[s].pop_front());
        frames_discarded++;
      end
    end
    csr_port_rst[p] <= 1'b1;

    // Start copies while the port is in reset, which the unit discards
    if (discard_test) begin
      @(posedge clk);
      for (int s = 2 * p; s <= 2 * p + 1; s++) begin
        repeat (2) begin
          tx_frame f = make_frame(s);
          f.may_drop = 1'b1;
          send_q[s].push_back(f);
        end
        inject[s] = 1'b1;
      end
    end
    repeat ($urandom_range(20, 200)) @(posedge clk);

    // Stop starting copies a few cycles before the reset ends
    if (discard_test) begin
      for (int s = 2 * p; s <= 2 * p + 1; s++) begin
        inject[s] = 1'b0;
        send_q[s].delete();
      end
      repeat (4) @(posedge clk);
    end
    for (int s = 2 * p; s <= 2 * p + 1; s++) begin
      if (current[s] != null) current[s] = null;
      stopped[s] = 1'b0;
    end
    csr_port_rst_req[p] <= 1'b0;
    repeat ($urandom_range(1, 20)) @(posedge clk);
    csr_port_rst[p] <= 1'b0;
    $display("reset: port %0d released at %0t", p, $time);
  endtask

  // Register access with the expected error answer
  task automatic register_access(logic [19:0] addr, bit write, bit slverr);
    int wait_cycles = 0;
    csr_reg_addr  <= addr;
    csr_reg_write <= write;
    csr_reg_wdata <= 32'($urandom);
    csr_reg_sel   <= 1'b1;
    csr_reg_valid <= 1'b1;
    @(posedge clk);
    csr_reg_valid <= 1'b0;
    while (!tx_reg_ack && wait_cycles < 16) begin
      @(posedge clk);
      wait_cycles++;
    end
    check(tx_reg_ack && (tx_reg_err == slverr), $sformatf("register 0x%05h answers %s", addr,
                                                          slverr ? "SLVERR" : "OKAY"));
  endtask

  // Register read on the internal bus
  task automatic register_read(logic [19:0] addr, output logic [31:0] value, output bit err);
    csr_reg_addr  <= addr;
    csr_reg_write <= 1'b0;
    csr_reg_sel   <= 1'b1;
    csr_reg_valid <= 1'b1;
    @(posedge clk);
    csr_reg_valid <= 1'b0;
    do @(posedge clk); while (!tx_reg_ack);
    value = tx_reg_rdata;
    err   = tx_reg_err;
  endtask

  // Read one FIFO entry and compare it with the oldest record of its stream
  task automatic read_record();
    logic [31:0] word[8];
    bit err;
    int s;
    ts_record_t r;
    for (int i = 0; i < 8; i++) begin
      register_read(20'h03010 + 20'(4 * i), word[i], err);
      check(!err, "timestamp data register answers OKAY");
    end
    s = int'(word[1][4:0]);
    if (s >= NUM_STREAMS || ts_expected[s].size() == 0) begin
      check(1'b0, $sformatf("timestamp record for stream %0d not expected", s));
      return;
    end
    r = ts_expected[s].pop_front();
    check({word[0][27:24], word[0][23:16], word[0][15:0]} == {r.msgtype, r.domain, r.seq},
          $sformatf("stream %0d record type %0h domain %0h sequence %0h, expected %0h %0h %0h", s,
                    word[0][27:24], word[0][23:16], word[0][15:0], r.msgtype, r.domain, r.seq));
    check({word[1][31:16], word[2], word[3]} == r.ingress, $sformatf(
          "stream %0d ingress %h expected %h", s, {word[1][31:16], word[2], word[3]}, r.ingress));
    check({word[5][15:0], word[4], word[6], word[7]} == r.egress, $sformatf(
          "stream %0d egress %h expected %h", s, {word[5][15:0], word[4], word[6], word[7]},
          r.egress));
    ts_checked++;
  endtask

  bit reader_on = 1'b0;

  initial begin
    logic [31:0] status;
    bit err;
    forever begin
      @(posedge clk);
      if (reader_on) begin
        register_read(20'h03000, status, err);
        check(!status[8], "timestamp FIFO never overflows while it is read");
        for (int i = 0; i < int'(status[4:0]); i++) read_record();
      end
    end
  end

  // Prefetched express frames: hold the first beats, then release or discard
  int held_released = 0;
  int held_discarded = 0;
  int release_worst = 0;

  task automatic wait_idle(int s);
    int waited = 0;
    while ((tx_stream_busy[s] || current[s] != null || send_q[s].size() != 0 ||
            expect_q[s].size() != 0) && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    check(waited < 20000, $sformatf("stream %0d idle before a held frame", s));
  endtask

  // Send up to five beats of a new frame while the hold is up, as a prefetch
  // reads them
  task automatic send_held(int p, output tx_frame f, output int beats);
    int s = 2 * p;
    f = make_frame(s);
    beats = (f.stored.size() + 31) / 32;
    if (beats > 5) beats = 5;
    limit[s] = beats;
    send_q[s].push_back(f);
    while (limit[s] != 0 || send_q[s].size() != 0) @(posedge clk);
    repeat (8) begin
      @(posedge clk);
      check(!tx_e_tvalid[p], $sformatf("port %0d held frame started", p));
      check(!tx_stream_busy[s], $sformatf("port %0d held frame shows the stream busy", p));
    end
  endtask

  task automatic release_held(int p);
    int s = 2 * p;
    int waited = 0;
    pf_hold[s] <= 1'b0;
    limit[s]   = -1;
    @(posedge clk);
    while (!tx_e_tvalid[p] && waited < 50) begin
      @(posedge clk);
      waited++;
    end
    check(waited <= 1, $sformatf(
          "port %0d released frame valid %0d cycles after the release", p, waited + 1));
    if (waited + 1 > release_worst) release_worst = waited + 1;
    held_released++;
  endtask

  task automatic discard_held(int p, tx_frame f);
    int s = 2 * p;
    @(posedge clk);
    pf_discard[s] <= 1'b1;
    @(posedge clk);
    pf_discard[s] <= 1'b0;
    current[s] = null;
    limit[s] = -1;
    check(expect_q[s].size() == 1 && expect_q[s][0] == f, $sformatf(
          "port %0d discarded frame is the only one expected", p));
    void'(expect_q[s].pop_front());
    held_discarded++;
  endtask

  task automatic hold_phase();
    tx_frame f;
    int beats;
    for (int round = 0; round < 6; round++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        int s = 2 * p;
        wait_idle(s);
        @(posedge clk);
        pf_hold[s] <= 1'b1;
        send_held(p, f, beats);
        case (round % 3)
          0: release_held(p);
          1: begin
            // Discard, fetch another frame and release it
            discard_held(p, f);
            send_held(p, f, beats);
            release_held(p);
          end
          default: begin
            // Discard and drop the hold, then send a frame the normal way
            discard_held(p, f);
            pf_hold[s] <= 1'b0;
            repeat (6) @(posedge clk);
            check(!tx_stream_busy[s], $sformatf("port %0d busy after a discard", p));
            send_q[s].push_back(make_frame(s));
          end
        endcase
      end
      $display("held frames: round %0d done, %0d released, %0d discarded", round, held_released,
               held_discarded);
    end
  endtask

  // A held frame whose port enters reset is aborted and discarded by the
  // buffer manager, and its copy is flushed from its queue there, so the
  // egress gives it no discard event
  int held_reset_frames = 0;

  task automatic held_reset_phase();
    tx_frame f;
    int beats;
    int events_before;
    int waited;
    for (int p = 0; p < NUM_PORTS; p++) begin
      int s = 2 * p;
      wait_idle(s);
      @(posedge clk);
      pf_hold[s] <= 1'b1;
      send_held(p, f, beats);
      events_before = discard_events;
      csr_port_rst_req[p] <= 1'b1;
      waited = 0;
      while (!tx_port_quiesced[p] && waited < 5000) begin
        @(posedge clk);
        waited++;
      end
      csr_port_rst[p] <= 1'b1;
      repeat (4) @(posedge clk);
      discard_held(p, f);
      pf_hold[s] <= 1'b0;
      repeat (20) @(posedge clk);
      check(discard_events == events_before, $sformatf(
            "port %0d: %0d discard events for a held frame in a port reset", p,
            discard_events - events_before));
      csr_port_rst_req[p] <= 1'b0;
      repeat (4) @(posedge clk);
      csr_port_rst[p] <= 1'b0;
      repeat (10) @(posedge clk);
      held_reset_frames++;
      $display("held frames: port %0d reset with a held frame of %0d beats", p, beats);
    end
  endtask

  // A reset request that comes while the first beats of a held frame pass
  // the edit pipeline drops them there. The buffer manager aborts the held
  // copy and reads it again, so the dropped first beat gives no discard
  // event either.
  task automatic held_drop_phase();
    tx_frame f;
    int events_before;
    int waited;
    for (int p = 0; p < NUM_PORTS; p++) begin
      int s = 2 * p;
      int delay = p % 4;
      wait_idle(s);
      @(posedge clk);
      pf_hold[s] <= 1'b1;
      f = make_frame(s);
      limit[s] = 5;
      events_before = discard_events;
      send_q[s].push_back(f);

      // Raise the request 0 to 3 cycles after the first beat is read
      waited = 0;
      while (!(bm_rd_valid && bm_rd_mask[s] && bm_rd[WTS_RD_FIRST_LSB]) && waited < 5000) begin
        @(posedge clk);
        waited++;
      end
      repeat (delay) @(posedge clk);
      csr_port_rst_req[p] <= 1'b1;
      repeat (2) @(posedge clk);
      csr_port_rst_req[p] <= 1'b0;

      // Discard the held frame once its reads have passed the edits
      while (limit[s] != 0 && waited < 5000) begin
        @(posedge clk);
        waited++;
      end
      repeat (4) @(posedge clk);
      discard_held(p, f);
      pf_hold[s] <= 1'b0;
      repeat (20) @(posedge clk);
      check(discard_events == events_before, $sformatf(
            "port %0d: %0d discard events for a held frame whose first beat a request dropped %0d cycles after its read",
            p, discard_events - events_before, delay));
      held_reset_frames++;
      $display("held frames: port %0d request %0d cycles after the first held beat", p, delay);
    end
  endtask

  // Frame of a length within the given range
  function automatic tx_frame make_sized_frame(int stream, int shortest, int longest);
    tx_frame f;
    do f = make_frame(stream); while (f.stored.size() < shortest || f.stored.size() > longest);
    f.err = 1'b0;
    f.expected = edit_frame(f, csr_port_stag[stream/2]);
    return f;
  endfunction

  // A short reset request while the MAC stalls on the first word of a frame.
  // The frame must end with the error word, and the next frame must leave
  // whole or give one discard event.
  int pulse_rounds = 0;
  int pulse_next_sent = 0;
  int pulse_next_discarded = 0;

  task automatic pulse_round(int p, bit short_first);
    int s = 2 * p;
    int waited = 0;
    int truncated_before;
    int discarded_before;
    int events_before;
    tx_frame cut;
    tx_frame next;
    string outcome;

    // Queue the frame to be cut and the one behind it
    wait_idle(s);
    cut = short_first ? make_sized_frame(s, 200, 300) : make_sized_frame(s, 1000, 1500);
    next = make_sized_frame(s, 400, 600);
    next.may_drop = 1'b1;
    truncated_before = frames_truncated;
    discarded_before = frames_discarded;
    events_before = discard_events;
    stall_hit[s] = 1'b0;
    stall_armed[s] = 1'b1;
    send_q[s].push_back(cut);
    send_q[s].push_back(next);

    // Pulse the request while the MAC stalls on the second word
    while (!stall_hit[s] && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    check(stall_hit[s], $sformatf("port %0d first word taken before the stall", p));
    repeat (2) @(posedge clk);
    cut.may_drop = 1'b1;
    csr_port_rst_req[p] <= 1'b1;
    repeat (pulse_cycles) @(posedge clk);
    csr_port_rst_req[p] <= 1'b0;

    // Let the stall end and the port drain
    waited = 0;
    while ((tx_stream_busy[s] || current[s] != null || send_q[s].size() != 0 ||
            hold[s] != 0) && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    repeat (20) @(posedge clk);
    check(waited < 20000, $sformatf("port %0d drained after the request", p));
    check(frames_truncated == truncated_before + 1 && frames_discarded == discarded_before,
          $sformatf("port %0d cut frame of %0d bytes ended with the error word", p,
                    cut.stored.size()));
    if (expect_q[s].size() == 1 && expect_q[s][0] == next) void'(expect_q[s].pop_front());
    check(expect_q[s].size() == 0, $sformatf("port %0d: %0d frames still expected", p,
                                             expect_q[s].size()));
    if (next.whole) begin
      check(discard_events == events_before, $sformatf(
            "port %0d frame behind the cut one left whole with %0d discard events", p,
            discard_events - events_before));
      pulse_next_sent++;
      outcome = "sent";
    end else begin
      check(discard_events == events_before + 1, $sformatf(
            "port %0d frame behind the cut one lost with %0d discard events, expected 1", p,
            discard_events - events_before));
      pulse_next_discarded++;
      outcome = "discarded";
    end
    pulse_rounds++;
    $display("pulse: port %0d, %0d-cycle request, cut frame of %0d bytes, next frame %s", p,
             pulse_cycles, cut.stored.size(), outcome);
  endtask

  function automatic int records_left();
    int n = 0;
    for (int s = 0; s < NUM_STREAMS; s++) n += ts_expected[s].size();
    return n;
  endfunction

  initial begin
    automatic int cycles = 0;
    automatic int resets = 0;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("idle=%d", idle_percent));
    reset_test  = $test$plusargs("reset_test");
    discard_test = $test$plusargs("discard_test");
    starve_test = $test$plusargs("starve_test");
    ptp_test = $test$plusargs("ptp_test");
    back_to_back = $test$plusargs("back_to_back");
    hold_test = $test$plusargs("hold_test");
    held_reset_test = $test$plusargs("held_reset_test");
    held_drop_test = $test$plusargs("held_drop_test");
    group_test = $test$plusargs("group_test");
    pulse_test = $test$plusargs("pulse_test");
    void'($value$plusargs("pulse=%d", pulse_cycles));
    void'($value$plusargs("frames=%d", frames_per_stream));
    void'($urandom(seed));
    begin
      automatic string options = "";
      if (reset_test) options = {options, ", port resets"};
      if (starve_test) options = {options, ", read stalls"};
      if (ptp_test) options = {options, ", PTP frames"};
      if (back_to_back) options = {options, ", MAC ready every cycle"};
      if (hold_test) options = {options, ", held express frames"};
      if (group_test) options = {options, ", copies read once for several streams"};
      if (pulse_test) options = {options, $sformatf(", %0d-cycle reset requests", pulse_cycles)};
      $display("tb_wts_tx: %0d ports, %0d frames per stream, seed %0d%s", NUM_PORTS,
               frames_per_stream, seed, options);
    end

    rst_n = 1'b0;
    csr_reg_valid = 1'b0;
    csr_reg_write = 1'b0;
    csr_reg_addr = '0;
    csr_reg_wdata = '0;
    csr_reg_sel = 1'b0;
    csr_port_rst_req = '0;
    csr_port_rst = '0;
    pf_hold = '0;
    pf_discard = '0;
    time_steps = 0;
    irq_pulses = 0;
    resid_model[0] = -(64'd20000 * {24'h0, WTS_ADDEND_NOMINAL});
    addend_model[0] = WTS_ADDEND_NOMINAL;
    for (int i = 1; i <= WTS_PTP_LEAD; i++) begin
      addend_model[i] = WTS_ADDEND_NOMINAL;
      resid_model[i]  = resid_model[i-1] + {24'h0, WTS_ADDEND_NOMINAL};
    end
    time_model = {48'd1000, 32'd999_000_000, 32'd0};
    ptp_time = time_model;
    ptp_resid = resid_model[0];
    ptp_resid_lead = resid_model[WTS_PTP_LEAD];
    ptp_addend = WTS_ADDEND_NOMINAL;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      sof_wait[s] = -1;
      sof_same[s] = 1'b0;
      sof_late[s] = 1'b0;
      tx_open[s] = 1'b0;
      started[s] = null;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      automatic int slow[2] = '{1000, 2500};
      automatic int fast[3] = '{2500, 5000, 10000};
      rate[p] = (p < 2 * NUM_PORTS / 3) ? slow[$urandom_range(0, 1)] : fast[$urandom_range(0, 2)];
      if (p == NUM_PORTS - 1) rate[p] = 10000;
      tokens[p] = BURST_WORDS * WORD_UNITS;
      csr_port_stag[p] = $urandom_range(0, 1);
      csr_port_one_step[p] = ptp_test && (p % 2 == 0);
      csr_port_tx_latency[32*p+:32] = ptp_test ? $urandom : 32'h0;
    end
    injected_started = 0;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      credits[s] = WTS_TX_CREDITS;
      hold[s] = 0;
      current[s] = null;
      stopped[s] = 1'b0;
      inject[s] = 1'b0;
      stall[s] = 0;
      stall_armed[s] = 1'b0;
      stall_hit[s] = 1'b0;
      limit[s] = -1;
      if (!group_test) begin
        for (int i = 0; i < frames_per_stream; i++) send_q[s].push_back(make_frame(s));
      end
    end

    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    $display("reset released, sending traffic");
    register_access(20'h03000, 1'b0, 1'b0);
    register_access(20'h03ffc, 1'b1, 1'b1);
    register_access(20'h03030, 1'b0, 1'b1);
    reader_on = ptp_test;

    // Copies of a frame start together on idle streams, as the copies of a
    // cut-through decision that the buffer manager opens together
    if (group_test) begin
      for (int i = 0; i < frames_per_stream * 2 && cycles < TIMEOUT_CYCLES; i++) begin
        while (!traffic_done() && cycles < TIMEOUT_CYCLES) begin
          @(posedge clk);
          cycles++;
        end
        queue_group();
      end
    end
    while (!traffic_done() && cycles < TIMEOUT_CYCLES) begin
      @(posedge clk);
      cycles++;
      if (cycles % 20000 == 0) begin
        $display("cycle %0d: %0d frames received, %0d checks passed", cycles, frames_done, passed);
      end
      if (reset_test && (cycles % 7000 == 3000) && resets < 6) begin
        reset_port($urandom_range(0, NUM_PORTS - 1));
        resets++;
        for (int s = 0; s < NUM_STREAMS; s++) begin
          if (send_q[s].size() < 10) begin
            for (int i = 0; i < 10; i++) send_q[s].push_back(make_frame(s));
          end
        end
      end
    end
    check(traffic_done(), $sformatf("all traffic drained within %0d cycles", TIMEOUT_CYCLES));

    if (hold_test) begin
      hold_phase();
      for (int i = 0; i < 20000 && !traffic_done(); i++) @(posedge clk);
      check(traffic_done(), "traffic after the held frames drained");
      check(held_released > 0 && held_discarded > 0, $sformatf(
            "%0d held frames released and %0d discarded", held_released, held_discarded));
      $display(
          "held frames: %0d released, worst first word %0d cycles after the release, %0d discarded",
          held_released, release_worst, held_discarded);
    end

    if (held_reset_test) begin
      held_reset_phase();
      for (int i = 0; i < 20000 && !traffic_done(); i++) @(posedge clk);
      check(traffic_done(), "traffic after the held frames in port resets drained");
    end

    if (held_drop_test) begin
      held_drop_phase();
      for (int i = 0; i < 20000 && !traffic_done(); i++) @(posedge clk);
      check(traffic_done(), "traffic after the held frames dropped by requests drained");
    end

    // Cut long and short frames on every port, the short ones with the next
    // frame already queued
    if (pulse_test) begin
      for (int round = 0; round < 2 * NUM_PORTS; round++) begin
        pulse_round(round % NUM_PORTS, round >= NUM_PORTS);
      end
      check(traffic_done(), "traffic after the reset requests drained");
      $display("pulse: %0d rounds, next frame sent in %0d and discarded in %0d", pulse_rounds,
               pulse_next_sent, pulse_next_discarded);
    end

    // Read the remaining two-step records
    for (int i = 0; i < 5000 && records_left() != 0; i++) @(posedge clk);
    check(records_left() == 0, $sformatf("%0d two-step records never read", records_left()));
    if (ptp_test) begin
      check(one_step_frames > 0 && ts_checked > 0, $sformatf(
            "%0d one-step frames and %0d two-step records checked", one_step_frames, ts_checked));
      check(irq_pulses > 0, "two-step interrupt pulsed");
      for (int c = 0; c < 32 && !group_test; c++) begin
        check(ptp_combo_hits[c] > 0, $sformatf("one-step edit combination %0d seen %0d times", c,
                                               ptp_combo_hits[c]));
      end
      check(one_step_frames == 0 || one_step_stepped > 0, $sformatf(
            "%0d one-step frames saw a time step while they waited", one_step_stepped));
      for (int t = 0; t < 3; t++) begin
        check(ptp_tag_hits[t] > 0, $sformatf("one-step frames with %0d tags: %0d", t,
                                             ptp_tag_hits[t]));
      end
      $display("PTP: %0d one-step frames corrected (%0d across a time step), %0d two-step records read, %0d irq pulses, %0d time steps",
               one_step_frames, one_step_stepped, ts_checked, irq_pulses, time_steps);
    end

    // Every credit returns once the unit is idle
    repeat (20) @(posedge clk);
    for (int s = 0; s < NUM_STREAMS; s++) begin
      check(credits[s] == WTS_TX_CREDITS, $sformatf(
            "stream %0d holds %0d credits at the end", s, credits[s]));
    end

    // Every edit combination and the padding were exercised
    for (int c = 0; c < 32 && !group_test && !pulse_test; c++) begin
      check(combo_hits[c] > 0, $sformatf("edit combination %0d seen %0d times", c, combo_hits[c]));
    end
    if (!pulse_test) check(padded_frames > 0, "a padded frame was seen");
    if (starve_test) check(frames_truncated > 0, "a starved frame ended with the error word");
    if (group_test) begin
      check(shared_beats > group_frames, $sformatf(
            "%0d beats went to several streams at once, %0d extra copies", shared_beats,
            shared_copies));
      $display("%0d group frames, %0d beats read once for several streams, %0d extra copies",
               group_frames, shared_beats, shared_copies);
    end
    if (discard_test) begin
      check(discard_events == frames_discarded, $sformatf(
            "%0d discard events for %0d copies discarded by port resets", discard_events,
            frames_discarded));
      check(injected_started > 0, $sformatf("%0d copies started while their port was in reset",
                                            injected_started));
    end

    $display("%0d frames received, %0d ended early, %0d discarded, %0d padded in %0d cycles",
             frames_done, frames_truncated, frames_discarded, padded_frames, cycles);
    if (discard_test) $display("%0d copies started while their port was in reset",
                               injected_started);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule

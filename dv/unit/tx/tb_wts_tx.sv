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
  logic tx_stat_valid;
  logic [WTS_TXS_W-1:0] tx_stat;
  logic tx_irq_two_step;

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
      .tx_e_tvalid(tx_e_tvalid),
      .tx_e_tready(tx_e_tready),
      .tx_e_tdata(tx_e_tdata),
      .tx_e_tkeep(tx_e_tkeep),
      .tx_e_tlast(tx_e_tlast),
      .tx_e_tuser(tx_e_tuser),
      .tx_e_sof({NUM_PORTS{1'b0}}),
      .tx_e_sof_offset({NUM_PORTS * WTS_SUBCYCLE_W{1'b0}}),
      .tx_p_tvalid(tx_p_tvalid),
      .tx_p_tready(tx_p_tready),
      .tx_p_tdata(tx_p_tdata),
      .tx_p_tkeep(tx_p_tkeep),
      .tx_p_tlast(tx_p_tlast),
      .tx_p_tuser(tx_p_tuser),
      .tx_p_sof({NUM_PORTS{1'b0}}),
      .tx_p_sof_offset({NUM_PORTS * WTS_SUBCYCLE_W{1'b0}}),
      .ptp_time({WTS_TIME_W{1'b0}}),
      .ptp_lead_time({WTS_TIME_W{1'b0}}),
      .ptp_resid({WTS_RESID_W{1'b0}}),
      .ptp_resid_lead({WTS_RESID_W{1'b0}}),
      .ptp_addend(WTS_ADDEND_NOMINAL),
      .csr_port_stag(csr_port_stag),
      .csr_rtag_etype(16'hF1C1),
      .csr_port_one_step({NUM_PORTS{1'b0}}),
      .csr_port_tx_latency({NUM_PORTS * 32{1'b0}}),
      .csr_port_rst_req(csr_port_rst_req),
      .csr_port_rst(csr_port_rst),
      .tx_reg_ack(tx_reg_ack),
      .tx_reg_rdata(tx_reg_rdata),
      .tx_reg_err(tx_reg_err),
      .tx_credit(tx_credit),
      .tx_stream_busy(tx_stream_busy),
      .tx_port_quiesced(tx_port_quiesced),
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
  bit starve_test = 1'b0;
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
    for (int i = rest_at; i < f.stored.size(); i++) out.push_back(f.stored[i]);
    f.padded = (out.size() < 60);
    while (out.size() < 60) out.push_back(8'h00);
    return out;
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

  // bm model state
  tx_frame send_q[NUM_STREAMS][$];
  tx_frame expect_q[NUM_STREAMS][$];
  tx_frame current[NUM_STREAMS];
  int offset[NUM_STREAMS];
  int credits[NUM_STREAMS];
  bit stopped[NUM_STREAMS];
  int rr_next;
  int combo_hits[32];
  int padded_frames = 0;

  function automatic bit has_beat(int s);
    if (stopped[s] || stall[s] > 0) return 1'b0;
    if (current[s] != null) return 1'b1;
    return (send_q[s].size() != 0) && !csr_port_rst_req[s/2] && !csr_port_rst[s/2];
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
          for (int i = 0; i < 32; i++) begin
            beat[8*i+:8] = (i < count) ? f.stored[offset[s]+i] : 8'($urandom);
          end
          beat[WTS_RD_STREAM_LSB+:WTS_STREAM_W] = 5'(s);
          beat[WTS_RD_FIRST_LSB] = (offset[s] == 0);
          beat[WTS_RD_LAST_LSB] = (offset[s] + count == f.stored.size());
          beat[WTS_RD_BYTES_LSB+:WTS_BEAT_BYTES_W] = 6'(count);
          beat[WTS_RD_ERR_LSB] = f.err && (offset[s] + count == f.stored.size());
          if (offset[s] == 0) begin
            beat[WTS_RD_EDIT_LSB+:WTS_EDIT_W] = f.edit;
            beat[WTS_RD_LEN_LSB+:WTS_LEN_W] = 11'(f.stored.size());
            beat[WTS_RD_FI_LSB+:WTS_FI_W] = f.fi;
            expect_q[s].push_back(f);
          end
          offset[s] += count;
          if (offset[s] == f.stored.size()) current[s] = null;
          bm_rd <= beat;
          bm_rd_valid <= 1'b1;
          credits[s]--;
          rr_next = (s + 1) % NUM_STREAMS;
          sent = 1'b1;
        end
      end
    end
  end

  // MAC model: a token bucket holds readiness to the contract bound
  int rate[NUM_PORTS];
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
      if (rst_n && valid[s] && ready[s]) begin
        tokens[s/2] -= WORD_UNITS;
        for (int i = 0; i < 8; i++) begin
          if (keep[s][i]) received[s].push_back(data[s][8*i+:8]);
        end
        if (last[s]) judge(s, user[s]);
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
    end
  end

  // Compare statistics events with the frames seen on the wire
  always @(posedge clk) begin
    if (rst_n && tx_stat_valid) begin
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
    repeat ($urandom_range(20, 200)) @(posedge clk);
    for (int s = 2 * p; s <= 2 * p + 1; s++) begin
      if (current[s] != null) current[s] = null;
      stopped[s] = 1'b0;
    end
    csr_port_rst_req[p] <= 1'b0;
    repeat ($urandom_range(1, 20)) @(posedge clk);
    csr_port_rst[p] <= 1'b0;
    $display("reset: port %0d released at %0t", p, $time);
  endtask

  // Register window answers every offset with SLVERR
  task automatic register_access(logic [19:0] addr, bit write);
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
    check(tx_reg_ack && tx_reg_err, $sformatf("register 0x%05h answers SLVERR", addr));
  endtask

  initial begin
    automatic int cycles = 0;
    automatic int resets = 0;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("idle=%d", idle_percent));
    reset_test  = $test$plusargs("reset_test");
    starve_test = $test$plusargs("starve_test");
    void'($urandom(seed));
    $display("tb_wts_tx: %0d ports, %0d frames per stream, seed %0d%s%s", NUM_PORTS,
             FRAMES_PER_STREAM, seed, reset_test ? ", port resets" : "",
             starve_test ? ", read stalls" : "");

    rst_n = 1'b0;
    csr_reg_valid = 1'b0;
    csr_reg_write = 1'b0;
    csr_reg_addr = '0;
    csr_reg_wdata = '0;
    csr_reg_sel = 1'b0;
    csr_port_rst_req = '0;
    csr_port_rst = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      automatic int slow[2] = '{1000, 2500};
      automatic int fast[3] = '{2500, 5000, 10000};
      rate[p] = (p < 2 * NUM_PORTS / 3) ? slow[$urandom_range(0, 1)] : fast[$urandom_range(0, 2)];
      if (p == NUM_PORTS - 1) rate[p] = 10000;
      tokens[p] = BURST_WORDS * WORD_UNITS;
      csr_port_stag[p] = $urandom_range(0, 1);
    end
    for (int s = 0; s < NUM_STREAMS; s++) begin
      credits[s] = WTS_TX_CREDITS;
      hold[s] = 0;
      current[s] = null;
      stopped[s] = 1'b0;
      stall[s] = 0;
      for (int i = 0; i < FRAMES_PER_STREAM; i++) send_q[s].push_back(make_frame(s));
    end

    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    $display("reset released, sending traffic");
    register_access(20'h03000, 1'b0);
    register_access(20'h03ffc, 1'b1);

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

    // Every credit returns once the unit is idle
    repeat (20) @(posedge clk);
    for (int s = 0; s < NUM_STREAMS; s++) begin
      check(credits[s] == WTS_TX_CREDITS, $sformatf(
            "stream %0d holds %0d credits at the end", s, credits[s]));
    end

    // Every edit combination and the padding were exercised
    for (int c = 0; c < 32; c++) begin
      check(combo_hits[c] > 0, $sformatf("edit combination %0d seen %0d times", c, combo_hits[c]));
    end
    check(padded_frames > 0, "a padded frame was seen");
    if (starve_test) check(frames_truncated > 0, "a starved frame ended with the error word");

    $display("%0d frames received, %0d ended early, %0d discarded, %0d padded in %0d cycles",
             frames_done, frames_truncated, frames_discarded, padded_frames, cycles);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule

// Switch testbench

module tb_wts_system;

  import wts_env_pkg::*;
  import wts_model_pkg::*;
  import wts_bench_pkg::*;
  import wts_system_pkg::*;
  import wts_top_tests_pkg::wts_top_tests;
  import wts_top_tests_pkg::guard_tests;

  parameter int NUM_PORTS = 12;
  parameter int NUM_CELLS = 8192;
  parameter int FAST_PORT_BASE = 8;

  localparam int P = NUM_PORTS;
  localparam int NUM_STREAMS = 2 * NUM_PORTS;
  localparam int PROGRESS_CYCLES = 50_000;

  logic clk;
  wire rst_n;

  assign rst_n = !core_reset;

  // The first edge comes after reset is asserted, so no random state is clocked
  initial begin
    cycle = 0;
    clk = 1'b0;
    #2;
    forever begin
      clk = 1'b1;
      cycle++;
      #1 clk = 1'b0;
      #1;
    end
  end

  // Core ports
  wire [P-1:0] rx_e_tvalid;
  wire [P-1:0] rx_e_tready;
  wire [P*64-1:0] rx_e_tdata;
  wire [P*8-1:0] rx_e_tkeep;
  wire [P-1:0] rx_e_tlast;
  wire [P-1:0] rx_e_tuser;
  wire [P-1:0] rx_e_sof;
  wire [P*8-1:0] rx_e_sof_offset;
  wire [P-1:0] rx_p_tvalid;
  wire [P-1:0] rx_p_tready;
  wire [P*64-1:0] rx_p_tdata;
  wire [P*8-1:0] rx_p_tkeep;
  wire [P-1:0] rx_p_tlast;
  wire [P-1:0] rx_p_tuser;
  wire [P-1:0] rx_p_sof;
  wire [P*8-1:0] rx_p_sof_offset;
  wire [P-1:0] tx_e_tvalid;
  wire [P-1:0] tx_e_tready;
  wire [P*64-1:0] tx_e_tdata;
  wire [P*8-1:0] tx_e_tkeep;
  wire [P-1:0] tx_e_tlast;
  wire [P-1:0] tx_e_tuser;
  wire [P-1:0] tx_e_sof;
  wire [P*8-1:0] tx_e_sof_offset;
  wire [P-1:0] tx_p_tvalid;
  wire [P-1:0] tx_p_tready;
  wire [P*64-1:0] tx_p_tdata;
  wire [P*8-1:0] tx_p_tkeep;
  wire [P-1:0] tx_p_tlast;
  wire [P-1:0] tx_p_tuser;
  wire [P-1:0] tx_p_sof;
  wire [P*8-1:0] tx_p_sof_offset;
  wire [P-1:0] mac_hold_req;
  wire [P*2-1:0] mac_verify_status;
  wire s_axil_awvalid;
  wire s_axil_awready;
  wire [19:0] s_axil_awaddr;
  wire [2:0] s_axil_awprot;
  wire s_axil_wvalid;
  wire s_axil_wready;
  wire [31:0] s_axil_wdata;
  wire [3:0] s_axil_wstrb;
  wire s_axil_bvalid;
  wire s_axil_bready;
  wire [1:0] s_axil_bresp;
  wire s_axil_arvalid;
  wire s_axil_arready;
  wire [19:0] s_axil_araddr;
  wire [2:0] s_axil_arprot;
  wire s_axil_rvalid;
  wire s_axil_rready;
  wire [31:0] s_axil_rdata;
  wire [1:0] s_axil_rresp;
  wire irq;
  logic [1:0] ptp_capture_in;
  wire ptp_pps_out;
  wire [WTS_TIME_W-1:0] ptp_time_out;
  wire [P*8-1:0] gate_state;

  wts_top #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_CELLS(NUM_CELLS),
      .FAST_PORT_BASE(FAST_PORT_BASE)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .rx_e_tvalid(rx_e_tvalid),
      .rx_e_tready(rx_e_tready),
      .rx_e_tdata(rx_e_tdata),
      .rx_e_tkeep(rx_e_tkeep),
      .rx_e_tlast(rx_e_tlast),
      .rx_e_tuser(rx_e_tuser),
      .rx_e_sof(rx_e_sof),
      .rx_e_sof_offset(rx_e_sof_offset),
      .rx_p_tvalid(rx_p_tvalid),
      .rx_p_tready(rx_p_tready),
      .rx_p_tdata(rx_p_tdata),
      .rx_p_tkeep(rx_p_tkeep),
      .rx_p_tlast(rx_p_tlast),
      .rx_p_tuser(rx_p_tuser),
      .rx_p_sof(rx_p_sof),
      .rx_p_sof_offset(rx_p_sof_offset),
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
      .mac_hold_req(mac_hold_req),
      .mac_verify_status(mac_verify_status),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awprot(s_axil_awprot),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_arprot(s_axil_arprot),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .irq(irq),
      .ptp_capture_in(ptp_capture_in),
      .ptp_pps_out(ptp_pps_out),
      .ptp_time_out(ptp_time_out),
      .gate_state(gate_state)
  );

  // MAC models of every port
  for (genvar p = 0; p < P; p++) begin : g_port
    wts_mac_rx #(
        .STREAM(2 * p)
    ) u_rx_e (
        .clk(clk),
        .rst_n(rst_n),
        .tready(rx_e_tready[p]),
        .tvalid(rx_e_tvalid[p]),
        .tdata(rx_e_tdata[64*p+:64]),
        .tkeep(rx_e_tkeep[8*p+:8]),
        .tlast(rx_e_tlast[p]),
        .tuser(rx_e_tuser[p]),
        .sof(rx_e_sof[p]),
        .sof_offset(rx_e_sof_offset[8*p+:8])
    );

    wts_mac_rx #(
        .STREAM(2 * p + 1)
    ) u_rx_p (
        .clk(clk),
        .rst_n(rst_n),
        .tready(rx_p_tready[p]),
        .tvalid(rx_p_tvalid[p]),
        .tdata(rx_p_tdata[64*p+:64]),
        .tkeep(rx_p_tkeep[8*p+:8]),
        .tlast(rx_p_tlast[p]),
        .tuser(rx_p_tuser[p]),
        .sof(rx_p_sof[p]),
        .sof_offset(rx_p_sof_offset[8*p+:8])
    );

    wts_merge_model #(
        .PORT(p)
    ) u_merge (
        .clk(clk),
        .rst_n(rst_n),
        .e_tvalid(tx_e_tvalid[p]),
        .e_tready(tx_e_tready[p]),
        .e_tdata(tx_e_tdata[64*p+:64]),
        .e_tkeep(tx_e_tkeep[8*p+:8]),
        .e_tlast(tx_e_tlast[p]),
        .e_tuser(tx_e_tuser[p]),
        .e_sof(tx_e_sof[p]),
        .e_sof_offset(tx_e_sof_offset[8*p+:8]),
        .p_tvalid(tx_p_tvalid[p]),
        .p_tready(tx_p_tready[p]),
        .p_tdata(tx_p_tdata[64*p+:64]),
        .p_tkeep(tx_p_tkeep[8*p+:8]),
        .p_tlast(tx_p_tlast[p]),
        .p_tuser(tx_p_tuser[p]),
        .p_sof(tx_p_sof[p]),
        .p_sof_offset(tx_p_sof_offset[8*p+:8]),
        .hold_req(mac_hold_req[p]),
        .verify_status(mac_verify_status[2*p+:2])
    );
  end

  // Management master of the environment
  wire master_awvalid;
  wire [19:0] master_awaddr;
  wire [2:0] master_awprot;
  wire master_wvalid;
  wire [31:0] master_wdata;
  wire [3:0] master_wstrb;
  wire master_bready;
  wire master_arvalid;
  wire [19:0] master_araddr;
  wire [2:0] master_arprot;
  wire master_rready;

  wts_axil_master u_axil (
      .clk(clk),
      .awvalid(master_awvalid),
      .awready(s_axil_awready),
      .awaddr(master_awaddr),
      .awprot(master_awprot),
      .wvalid(master_wvalid),
      .wready(s_axil_wready),
      .wdata(master_wdata),
      .wstrb(master_wstrb),
      .bvalid(s_axil_bvalid),
      .bready(master_bready),
      .bresp(s_axil_bresp),
      .arvalid(master_arvalid),
      .arready(s_axil_arready),
      .araddr(master_araddr),
      .arprot(master_arprot),
      .rvalid(s_axil_rvalid),
      .rready(master_rready),
      .rdata(s_axil_rdata),
      .rresp(s_axil_rresp)
  );

  // Guard-band invariant, which checks the copies of the top-level tests
  wts_guard_band_chk #(
      .NUM_PORTS(NUM_PORTS)
  ) u_guard_band_chk (
      .clk(clk),
      .hold_req(mac_hold_req),
      .gate_state(gate_state),
      .ptp_time(ptp_time_out)
  );

  // Probe that takes over one channel of the bus for an access timed to the cycle
  logic probe_read_on;
  logic probe_write_on;
  logic probe_arvalid;
  logic [19:0] probe_araddr;
  logic probe_awvalid;
  logic probe_wvalid;
  logic [19:0] probe_awaddr;
  logic [31:0] probe_wdata;

  // Direct drive of both channels, for the register tests
  logic direct_on;
  logic direct_awvalid;
  logic [19:0] direct_awaddr;
  logic [2:0] direct_awprot;
  logic direct_wvalid;
  logic [31:0] direct_wdata;
  logic [3:0] direct_wstrb;
  logic direct_bready;
  logic direct_arvalid;
  logic [19:0] direct_araddr;
  logic [2:0] direct_arprot;
  logic direct_rready;

  assign s_axil_arvalid = probe_read_on ? probe_arvalid : direct_on ? direct_arvalid : master_arvalid;
  assign s_axil_araddr = probe_read_on ? probe_araddr : direct_on ? direct_araddr : master_araddr;
  assign s_axil_arprot = probe_read_on ? 3'b000 : direct_on ? direct_arprot : master_arprot;
  assign s_axil_rready = probe_read_on ? 1'b1 : direct_on ? direct_rready : master_rready;
  assign s_axil_awvalid = probe_write_on ? probe_awvalid : direct_on ? direct_awvalid : master_awvalid;
  assign s_axil_awaddr = probe_write_on ? probe_awaddr : direct_on ? direct_awaddr : master_awaddr;
  assign s_axil_awprot = probe_write_on ? 3'b000 : direct_on ? direct_awprot : master_awprot;
  assign s_axil_wvalid = probe_write_on ? probe_wvalid : direct_on ? direct_wvalid : master_wvalid;
  assign s_axil_wdata = probe_write_on ? probe_wdata : direct_on ? direct_wdata : master_wdata;
  assign s_axil_wstrb = probe_write_on ? 4'hF : direct_on ? direct_wstrb : master_wstrb;
  assign s_axil_bready = probe_write_on ? 1'b1 : direct_on ? direct_bready : master_bready;

  // Raise a read in the present cycle, then wait for its response
  task automatic probe_read(input logic [19:0] addr, output logic [31:0] data,
                            output logic [1:0] resp, output longint answered);
    longint start = cycle;
    probe_read_on = 1'b1;
    probe_arvalid = 1'b1;
    probe_araddr = addr;
    do @(posedge clk); while (!s_axil_arready && cycle - start < 100000);
    @(negedge clk);
    probe_arvalid = 1'b0;
    while (!s_axil_rvalid && cycle - start < 100000) @(negedge clk);
    check(s_axil_rvalid, $sformatf("probe read %05x: no response", addr));
    data = s_axil_rdata;
    resp = s_axil_rresp;
    answered = cycle;
    @(negedge clk);
    probe_read_on = 1'b0;
  endtask

  task automatic probe_write(input logic [19:0] addr, input logic [31:0] data,
                             output logic [1:0] resp, output longint answered);
    longint start = cycle;
    probe_write_on = 1'b1;
    probe_awvalid = 1'b1;
    probe_wvalid = 1'b1;
    probe_awaddr = addr;
    probe_wdata = data;
    while ((probe_awvalid || probe_wvalid) && cycle - start < 100000) begin
      @(posedge clk);
      if (s_axil_awready) probe_awvalid <= 1'b0;
      if (s_axil_wready) probe_wvalid <= 1'b0;
      @(negedge clk);
    end
    while (!s_axil_bvalid && cycle - start < 100000) @(negedge clk);
    check(s_axil_bvalid, $sformatf("probe write %05x: no response", addr));
    resp = s_axil_bresp;
    answered = cycle;
    @(negedge clk);
    probe_write_on = 1'b0;
  endtask

  // Model, scoreboards, benches and run settings. A system test runs with
  // +system in the module tasks below, a top-level test in the test class.
  wts_model model;
  wts_system_board board;
  wts_bench bench;
  wts_system_time_log quiet_log;
  wts_scoreboard top_board;
  wts_top_tests tests;
  bit system_test;
  string test_name;
  string out_dir;
  int seed;
  longint max_cycles;

  // Class code runs on the falling edge
  always @(negedge clk) ->tick;

  // Receive ready as the management master of the environment reads it
  always @(rx_e_tready) rx_ready_now = MAX_PORTS'(rx_e_tready);

  // Egress monitor. The top-level tests also write every frame to a pcap.
  always @(negedge clk) begin
    if (monitor_on) begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        while (tx_collected[s].size() != 0) begin
          automatic wts_frame frame = tx_collected[s].pop_front();
          if (system_test) begin
            board.observe(frame);
          end else begin
            if (tests.egress_pcap != null)
              tests.egress_pcap.write(frame, cycle_ns(frame.first_cycle));
            top_board.observe(frame);
          end
        end
      end
    end
  end

  // Time base and gate states of every cycle, for the timing tests
  always @(negedge clk) begin
    if (!system_test) begin
      time_log.sample(cycle, ptp_time_out);
      time_log.sample_gates(cycle, (8 * MAX_PORTS)'(gate_state));
    end
  end

  // Cycle in which receive ready rose
  bit [MAX_PORTS-1:0] ready_before;

  always @(negedge clk) begin
    for (int p = 0; p < NUM_PORTS; p++)
      if (rx_ready_now[p] && !ready_before[p]) rx_ready_rise[p] = cycle;
    ready_before = rx_ready_now;
  end

  // Rise of each port's reset request, which the tests time against the gates
  logic [P-1:0] request_before;

  always @(negedge clk) begin
    for (int p = 0; p < NUM_PORTS; p++)
      if (dut.csr_port_rst_req[p] && !request_before[p]) reset_request_rise[p] = cycle;
    request_before = dut.csr_port_rst_req;
  end

  // Trace of one port's reset handshake and dequeues, enabled with +trace_port
  int trace_port;
  logic [7:0] trace_state;

  initial begin
    if (!$value$plusargs("trace_port=%d", trace_port)) trace_port = -1;
    trace_state = '0;
  end

  always @(negedge clk) begin
    if (trace_port >= 0 && trace_port < NUM_PORTS) begin
      automatic
      logic [7:0]
      state = {
        dut.csr_port_rst_req[trace_port],
        dut.tx_port_quiesced[trace_port],
        dut.csr_port_rst[trace_port],
        dut.bm_port_flushed[trace_port],
        dut.bm_rd_ctx_free[2*trace_port],
        dut.tx_stream_busy[2*trace_port],
        tx_e_tvalid[trace_port],
        tx_e_tready[trace_port]
      };
      if (state != trace_state) begin
        note($sformatf(
             "port %0d: rst_req %b quiesced %b rst %b flushed %b ctx_free %b busy %b tvalid %b tready %b",
             trace_port,
             state[7],
             state[6],
             state[5],
             state[4],
             state[3],
             state[2],
             state[1],
             state[0]
             ));
      end
      trace_state = state;
      if (dut.qm_deq_valid && dut.qm_deq_stream / 2 == trace_port) begin
        note($sformatf(
             "port %0d: dequeue of stream %0d, drop %b",
             trace_port,
             dut.qm_deq_stream,
             dut.qm_deq_drop
             ));
      end
    end
  end

  // Stage trace of the cut-through path, enabled with +trace_ct
  bit trace_ct;
  logic [P-1:0] trace_tx_before;

  initial begin
    trace_ct = $test$plusargs("trace_ct");
    trace_tx_before = '0;
  end

  always @(negedge clk) begin
    if (trace_ct) begin
      if (dut.rx_beat_valid)
        note($sformatf("trace %0d: rx_beat stream %0d first %b last %b", cycle,
                       dut.rx_beat[WTS_BEAT_STREAM_LSB+:5], dut.rx_beat[WTS_BEAT_FIRST_LSB],
                       dut.rx_beat[WTS_BEAT_LAST_LSB]));
      if (dut.rx_hdr_valid)
        note($sformatf("trace %0d: rx_hdr stream %0d", cycle, dut.rx_hdr[WTS_HDR_STREAM_LSB+:5]));
      if (dut.rx_end_valid)
        note($sformatf("trace %0d: rx_end stream %0d", cycle, dut.rx_end[WTS_END_STREAM_LSB+:5]));
      if (dut.frer_dec_valid)
        note($sformatf("trace %0d: frer_dec stream %0d drop %b", cycle,
                       dut.frer_dec[WTS_DEC_STREAM_LSB+:5], dut.frer_dec[WTS_DEC_DROP_LSB]));
      if (dut.frer_end_valid)
        note($sformatf("trace %0d: frer_end stream %0d", cycle, dut.frer_end[WTS_END_STREAM_LSB+:5]));
      if (dut.bm_enq_valid)
        note($sformatf("trace %0d: bm_enq port %0d stream %0d ct %b", cycle,
                       dut.bm_enq_desc[WTS_DESC_PORT_LSB+:4], dut.bm_enq_desc[WTS_DESC_STREAM_LSB+:5],
                       dut.bm_enq_desc[WTS_DESC_CT_LSB]));
      if (dut.qm_deq_valid)
        note($sformatf("trace %0d: qm_deq stream %0d", cycle, dut.qm_deq_stream));
      if (dut.bm_rd_valid)
        note($sformatf("trace %0d: bm_rd stream %0d first %b last %b bytes %0d err %b mask %h", cycle,
                       dut.bm_rd[WTS_RD_STREAM_LSB+:5], dut.bm_rd[WTS_RD_FIRST_LSB],
                       dut.bm_rd[WTS_RD_LAST_LSB], dut.bm_rd[WTS_RD_BYTES_LSB+:6],
                       dut.bm_rd[WTS_RD_ERR_LSB], dut.bm_rd_mask));
      for (int p = 0; p < NUM_PORTS; p++)
        if (tx_e_tvalid[p] && !trace_tx_before[p])
          note($sformatf("trace %0d: tx_e_tvalid port %0d", cycle, p));
      trace_tx_before = tx_e_tvalid;
    end
  end

  // Cell conservation, counted here as well as asserted in the bound checker
  wts_system_tally tally;

  always @(posedge clk) begin
    if (system_test && rst_n) tally.cells(int'(dut.bm_free_count), int'(dut.bm_used_count), int'(dut.bm_inflight_count), NUM_CELLS);
  end

  // Drop events by reason
  always @(posedge clk) begin
    if (system_test && rst_n && dut.bm_drop_valid) begin
      if (dut.bm_drop[WTS_DROPS_FRAME_LSB])
        tally.drop(int'(dut.bm_drop[WTS_DROPS_REASON_LSB+:WTS_REASON_W]), 1'b0,
                   int'(dut.bm_drop[WTS_DROPS_PORT_LSB+:WTS_PORT_W]));
      for (int p = 0; p < P; p++) begin
        if (dut.bm_drop[WTS_DROPS_QMASK_LSB+p])
          tally.drop(int'(dut.bm_drop[WTS_DROPS_QREASON_LSB+WTS_REASON_W*p+:WTS_REASON_W]), 1'b1, p);
      end
    end
  end

  // Cycles of the reset releases and of the first management request after one
  always @(posedge clk) begin
    if (!rst_n) begin
      tally.core_release = -1;
    end else if (tally.core_release < 0) begin
      tally.core_release = cycle;
    end
    for (int p = 0; p < P; p++) begin
      if (rst_n && tally.port_in_reset[p] && !dut.csr_port_rst[p]) tally.port_release[p] = cycle;
      tally.port_in_reset[p] = rst_n && dut.csr_port_rst[p];
    end
    if ((tally.watch_request && (s_axil_arvalid || s_axil_awvalid || s_axil_wvalid)) ||
        (tally.watch_read && s_axil_arvalid)) begin
      tally.request_cycle = cycle;
      tally.watch_request = 0;
      tally.watch_read = 0;
    end
  end

  // Management accesses that take too long are reported with their address
  localparam int AXI_STALL_CYCLES = 20_000;
  longint read_started;
  longint write_started;
  logic [19:0] read_addr;
  logic [19:0] write_addr;

  always @(posedge clk) begin
    if (!system_test || !rst_n) begin
      read_started <= -1;
      write_started <= -1;
    end else begin
      if (s_axil_arvalid && read_started < 0) begin
        read_started <= cycle;
        read_addr <= s_axil_araddr;
      end else if (s_axil_rvalid && s_axil_rready) begin
        read_started <= -1;
      end else if (read_started >= 0 && cycle - read_started == AXI_STALL_CYCLES) begin
        check(0, $sformatf("axil read %05x unanswered after %0d cycles", read_addr, AXI_STALL_CYCLES));
      end
      if ((s_axil_awvalid || s_axil_wvalid) && write_started < 0) begin
        write_started <= cycle;
        write_addr <= s_axil_awaddr;
      end else if (s_axil_bvalid && s_axil_bready) begin
        write_started <= -1;
      end else if (write_started >= 0 && cycle - write_started == AXI_STALL_CYCLES) begin
        check(0, $sformatf("axil write %05x unanswered after %0d cycles", write_addr,
                           AXI_STALL_CYCLES));
      end
    end
  end

  // Progress of every system test
  initial begin
    wait (max_cycles > 0);
    if (system_test) forever begin
      repeat (PROGRESS_CYCLES) @(negedge clk);
      note($sformatf("progress: %0d frames offered, %0d copies delivered, %0d expected, %0d lost, cells free %0d used %0d",
                     bench.next_id - 1, board.delivered + board.cut, board.pending(), board.lost,
                     dut.bm_free_count, dut.bm_used_count));
    end
  end

  // Watchdog
  initial begin
    wait (max_cycles > 0);
    while (cycle < max_cycles) @(negedge clk);
    check(0, $sformatf("watchdog: test %s still running after %0d cycles", test_name, max_cycles));
    if (system_test) bench.finish();
    else tests.finish();
  end

  `include "system_common.svh"
  `include "system_linerate.svh"
  `include "system_cells.svh"
  `include "system_reset.svh"
  `include "system_exhaust.svh"
  `include "system_review.svh"
  `include "system_axil.svh"
  `include "system_csr.svh"
  `include "system_tables.svh"
  `include "system_mgmt.svh"
  `include "system_ct_walker.svh"
  `include "system_mgmt_bound.svh"
  `include "system_counter_flood.svh"
  `include "system_gate_lists.svh"
  `include "system_storage.svh"
  `include "system_counter_flood_frer.svh"
  `include "system_counter_flood_drop.svh"

  task automatic run_test(input string name);
    case (name)
      "linerate": test_linerate(0);
      "linerate_pmac": test_linerate(1);
      "linerate_gcl": test_linerate(0, 1);
      "linerate_65": test_linerate_65();
      "cells": test_cells();
      "core_reset": test_core_reset();
      "port_reset": test_port_reset();
      "split_exhaust": test_split_exhaust();
      "split_hold": test_split_hold();
      "headroom": test_headroom();
      "sched_bulk": test_sched_bulk();
      "sid_linerate": test_sid_linerate();
      "axil": test_axil();
      "reg_map": test_reg_map();
      "irq": test_irq();
      "init": test_init();
      "counter_read": test_counter_read();
      "csr_top_regs": test_csr_top_regs();
      "top_table_reset": test_top_table_reset();
      "ct_walker": test_ct_walker();
      "mgmt_bound": test_mgmt_bound();
      "counter_flood": test_counter_flood();
      "counter_flood_frer": test_counter_flood_frer();
      "counter_flood_drop": test_counter_flood_drop();
      default: check(0, {"unknown test ", name});
    endcase
  endtask

  initial begin
    tally = new();
    probe_read_on = 1'b0;
    probe_write_on = 1'b0;
    probe_arvalid = 1'b0;
    probe_awvalid = 1'b0;
    probe_wvalid = 1'b0;
    probe_araddr = '0;
    probe_awaddr = '0;
    probe_wdata = '0;
    direct_on = 1'b0;
    passed = 0;
    failed = 0;
    monitor_on = 0;
    max_cycles = 0;
    ptp_capture_in = 2'b00;
    for (int p = 0; p < MAX_PORTS; p++) begin
      port_mbps[p] = (p >= FAST_PORT_BASE) ? 10000 : 2500;
      tx_stall_percent[p] = 0;
      tx_blocked[p] = 0;
      tx_verify_status[p] = WTS_VERIFY_DISABLED;
      tx_preempt_active[p] = 0;
      rx_expect_ready[p] = 0;
      rx_preempt_enable[p] = 0;
    end
    for (int s = 0; s < MAX_STREAMS; s++) begin
      rx_pending[s] = {};
      tx_collected[s] = {};
      rx_gap_cycles[s] = 0;
    end
    system_test = $test$plusargs("system");
    if (!$value$plusargs("test=%s", test_name)) test_name = system_test ? "linerate" : "smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("outdir=%s", out_dir)) out_dir = ".";
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = system_test ? 4_000_000 : 2_000_000;
    void'($urandom(seed));
    model = new(NUM_PORTS, FAST_PORT_BASE);

    // Build the bench of the test, the module tasks or the test class
    if (system_test) begin
      board = new();
      bench = new(NUM_PORTS, NUM_CELLS, FAST_PORT_BASE, model, board, test_name, out_dir);
      quiet_log = new();
      time_log = quiet_log;
    end else begin
      top_board = new();
      tests = new(NUM_PORTS, NUM_CELLS, FAST_PORT_BASE, model, top_board, test_name, out_dir);
      guard_tests = tests;
    end

    // Reset is asserted before the first clock edge and released on a falling edge
    core_reset = 1'b0;
    #1 core_reset = 1'b1;
    repeat (8) @(negedge clk);
    core_reset = 1'b0;
    note($sformatf("test %s, seed %0d, %0d ports, %0d cells", test_name, seed, NUM_PORTS,
                   NUM_CELLS));

    if (system_test) begin
      run_test(test_name);
      close_checks();
      bench.finish();
    end else begin
      tests.run_test(test_name);
      tests.finish();
    end
  end

endmodule

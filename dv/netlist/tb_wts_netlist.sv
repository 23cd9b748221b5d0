// Netlist switch testbench

module tb_wts_netlist;

  import wts_env_pkg::*;
  import wts_model_pkg::*;
  import wts_bench_pkg::*;
  import wts_top_tests_pkg::guard_tests;
  import wts_netlist_tests_pkg::wts_netlist_tests;

  parameter int NUM_PORTS = 4;
  parameter int NUM_CELLS = 1024;
  parameter int FAST_PORT_BASE = 2;

  localparam int P = NUM_PORTS;
  localparam int NUM_STREAMS = 2 * NUM_PORTS;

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

  // The netlist has its parameters built in, the RTL takes them here
`ifdef WTS_NETLIST_RTL
  wts_top #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_CELLS(NUM_CELLS),
      .FAST_PORT_BASE(FAST_PORT_BASE)
  ) dut (
`else
  wts_top dut (
`endif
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
  wts_axil_master u_axil (
      .clk(clk),
      .awvalid(s_axil_awvalid),
      .awready(s_axil_awready),
      .awaddr(s_axil_awaddr),
      .awprot(s_axil_awprot),
      .wvalid(s_axil_wvalid),
      .wready(s_axil_wready),
      .wdata(s_axil_wdata),
      .wstrb(s_axil_wstrb),
      .bvalid(s_axil_bvalid),
      .bready(s_axil_bready),
      .bresp(s_axil_bresp),
      .arvalid(s_axil_arvalid),
      .arready(s_axil_arready),
      .araddr(s_axil_araddr),
      .arprot(s_axil_arprot),
      .rvalid(s_axil_rvalid),
      .rready(s_axil_rready),
      .rdata(s_axil_rdata),
      .rresp(s_axil_rresp)
  );

  // Guard-band invariant
  wts_guard_band_chk #(
      .NUM_PORTS(NUM_PORTS)
  ) u_guard_band_chk (
      .clk(clk),
      .hold_req(mac_hold_req),
      .gate_state(gate_state),
      .ptp_time(ptp_time_out)
  );

  wts_scoreboard board;
  wts_model model;
  wts_netlist_tests tests;
  string test_name;
  string out_dir;
  int seed;
  longint max_cycles;

  // Class code runs on the falling edge
  always @(negedge clk) ->tick;

  // Receive ready as the management master of the environment reads it
  always @(rx_e_tready) rx_ready_now = MAX_PORTS'(rx_e_tready);

  // Collect egress frames
  always @(negedge clk) begin
    if (monitor_on) begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        while (tx_collected[s].size() != 0) begin
          automatic wts_frame frame = tx_collected[s].pop_front();
          if (tests.egress_pcap != null) tests.egress_pcap.write(frame, cycle_ns(frame.first_cycle));
          board.observe(frame);
        end
      end
    end
  end

  // Sample time base and gate states
  always @(negedge clk) begin
    time_log.sample(cycle, ptp_time_out);
    time_log.sample_gates(cycle, (8 * MAX_PORTS)'(gate_state));
  end

  // Record receive ready rises
  bit [MAX_PORTS-1:0] ready_before;

  always @(negedge clk) begin
    for (int p = 0; p < NUM_PORTS; p++)
      if (rx_ready_now[p] && !ready_before[p]) rx_ready_rise[p] = cycle;
    ready_before = rx_ready_now;
  end

  // Stop a stuck run
  initial begin
    wait (max_cycles > 0);
    while (cycle < max_cycles) @(negedge clk);
    check(0, $sformatf("watchdog: test %s still running after %0d cycles", test_name, max_cycles));
    tests.finish();
  end

  initial begin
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
    test_name = "netlist";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("outdir=%s", out_dir)) out_dir = ".";
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 400_000;
    void'($urandom(seed));
    model = new(NUM_PORTS, FAST_PORT_BASE);
    board = new();
    tests = new(NUM_PORTS, NUM_CELLS, FAST_PORT_BASE, model, board, test_name, out_dir);
    guard_tests = tests;

    // Assert reset before the first clock edge and release it on a falling edge
    core_reset = 1'b0;
    #1 core_reset = 1'b1;
    repeat (8) @(negedge clk);
    core_reset = 1'b0;
    note($sformatf("test %s, seed %0d, %0d ports, %0d cells", test_name, seed, NUM_PORTS,
                   NUM_CELLS));
    tests.test_netlist();
    tests.finish();
  end

endmodule

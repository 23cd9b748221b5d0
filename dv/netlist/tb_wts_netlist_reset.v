// Netlist reset testbench

`timescale 1ns / 10ps

module tb_wts_netlist_reset;

  parameter integer NUM_PORTS = 4;
  parameter integer NUM_CELLS = 1024;
  parameter integer FAST_PORT_BASE = 2;

  localparam integer P = NUM_PORTS;
  localparam integer TIME_W = 112;
  localparam integer NUM_TC = 8;
  localparam [19:0] ID_ADDR = 20'h00000;
  localparam [31:0] ID_VALUE = 32'h5754_534E;
  localparam integer RESPONSE_CYCLES = 2000;

  // Run settings, overridden by plusargs
  integer reset_cycles;
  integer check_cycles;
  integer known_cycle;

  reg clk;
  reg rst_n;
  integer cycle;
  integer release_cycle;

  // Core ports
  reg [P-1:0] rx_e_tvalid;
  wire [P-1:0] rx_e_tready;
  reg [P*64-1:0] rx_e_tdata;
  reg [P*8-1:0] rx_e_tkeep;
  reg [P-1:0] rx_e_tlast;
  reg [P-1:0] rx_e_tuser;
  reg [P-1:0] rx_e_sof;
  reg [P*8-1:0] rx_e_sof_offset;
  reg [P-1:0] rx_p_tvalid;
  wire [P-1:0] rx_p_tready;
  reg [P*64-1:0] rx_p_tdata;
  reg [P*8-1:0] rx_p_tkeep;
  reg [P-1:0] rx_p_tlast;
  reg [P-1:0] rx_p_tuser;
  reg [P-1:0] rx_p_sof;
  reg [P*8-1:0] rx_p_sof_offset;
  wire [P-1:0] tx_e_tvalid;
  reg [P-1:0] tx_e_tready;
  wire [P*64-1:0] tx_e_tdata;
  wire [P*8-1:0] tx_e_tkeep;
  wire [P-1:0] tx_e_tlast;
  wire [P-1:0] tx_e_tuser;
  reg [P-1:0] tx_e_sof;
  reg [P*8-1:0] tx_e_sof_offset;
  wire [P-1:0] tx_p_tvalid;
  reg [P-1:0] tx_p_tready;
  wire [P*64-1:0] tx_p_tdata;
  wire [P*8-1:0] tx_p_tkeep;
  wire [P-1:0] tx_p_tlast;
  wire [P-1:0] tx_p_tuser;
  reg [P-1:0] tx_p_sof;
  reg [P*8-1:0] tx_p_sof_offset;
  wire [P-1:0] mac_hold_req;
  reg [P*2-1:0] mac_verify_status;
  reg s_axil_awvalid;
  wire s_axil_awready;
  reg [19:0] s_axil_awaddr;
  reg [2:0] s_axil_awprot;
  reg s_axil_wvalid;
  wire s_axil_wready;
  reg [31:0] s_axil_wdata;
  reg [3:0] s_axil_wstrb;
  wire s_axil_bvalid;
  reg s_axil_bready;
  wire [1:0] s_axil_bresp;
  reg s_axil_arvalid;
  wire s_axil_arready;
  reg [19:0] s_axil_araddr;
  reg [2:0] s_axil_arprot;
  wire s_axil_rvalid;
  reg s_axil_rready;
  wire [31:0] s_axil_rdata;
  wire [1:0] s_axil_rresp;
  wire irq;
  reg [1:0] ptp_capture_in;
  wire ptp_pps_out;
  wire [TIME_W-1:0] ptp_time_out;
  wire [P*NUM_TC-1:0] gate_state;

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

  // Control outputs under check
  wire [6*P+P*NUM_TC+7-1:0] control = {
    rx_e_tready,
    rx_p_tready,
    tx_e_tvalid,
    tx_p_tvalid,
    tx_e_tvalid & tx_e_tlast,
    tx_p_tvalid & tx_p_tlast,
    mac_hold_req,
    gate_state,
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid,
    irq,
    ptp_pps_out
  };

  // Clock of 2.6 ns, first rising edge after reset is asserted
  initial begin
    clk = 1'b0;
    cycle = 0;
    #1.3;
    forever begin
      clk = 1'b1;
      cycle = cycle + 1;
      #1.3 clk = 1'b0;
      #1.3;
    end
  end

  // Count cycles with an unknown control output
  integer unknown_last;
  integer unknown_late;
  integer checked;

  always @(negedge clk) begin
    if (^control === 1'bx) begin
      unknown_last = cycle;
      if (release_cycle >= 0 && cycle >= release_cycle + known_cycle) begin
        unknown_late = unknown_late + 1;
        if (unknown_late <= 10)
          $display("netlist reset: FAIL cycle %0d (release + %0d): control outputs %b", cycle,
                   cycle - release_cycle, control);
      end
    end
    if (release_cycle >= 0 && cycle >= release_cycle + known_cycle) checked = checked + 1;
  end

  // Read one register and compare it
  integer failures;

  task read_check;
    input [19:0] addr;
    input [31:0] expected;
    integer waited;
    begin
      @(negedge clk);
      s_axil_arvalid = 1'b1;
      s_axil_araddr = addr;
      waited = 0;
      @(posedge clk);
      while (s_axil_arready !== 1'b1 && waited < RESPONSE_CYCLES) begin
        waited = waited + 1;
        @(posedge clk);
      end
      @(negedge clk);
      s_axil_arvalid = 1'b0;
      while (s_axil_rvalid !== 1'b1 && waited < RESPONSE_CYCLES) begin
        waited = waited + 1;
        @(negedge clk);
      end
      if (s_axil_rvalid === 1'b1 && s_axil_rdata === expected && s_axil_rresp === 2'b00) begin
        $display("netlist reset: read %05x = %08x after %0d cycles", addr, s_axil_rdata, waited);
      end else begin
        $display("netlist reset: FAIL read %05x: rvalid %b rdata %08x rresp %b, expected %08x",
                 addr, s_axil_rvalid, s_axil_rdata, s_axil_rresp, expected);
        failures = failures + 1;
      end
      @(negedge clk);
    end
  endtask

  initial begin
    if (!$value$plusargs("reset_cycles=%d", reset_cycles)) reset_cycles = 8;
    if (!$value$plusargs("check_cycles=%d", check_cycles)) check_cycles = 500;
    if (!$value$plusargs("known_cycle=%d", known_cycle)) known_cycle = 1;
    release_cycle = -1;
    unknown_last = -1;
    unknown_late = 0;
    checked = 0;
    failures = 0;

    // Hold every input idle, leave all state unknown
    rst_n = 1'b0;
    rx_e_tvalid = 0;
    rx_e_tdata = 0;
    rx_e_tkeep = 0;
    rx_e_tlast = 0;
    rx_e_tuser = 0;
    rx_e_sof = 0;
    rx_e_sof_offset = 0;
    rx_p_tvalid = 0;
    rx_p_tdata = 0;
    rx_p_tkeep = 0;
    rx_p_tlast = 0;
    rx_p_tuser = 0;
    rx_p_sof = 0;
    rx_p_sof_offset = 0;
    tx_e_tready = {P{1'b1}};
    tx_e_sof = 0;
    tx_e_sof_offset = 0;
    tx_p_tready = {P{1'b1}};
    tx_p_sof = 0;
    tx_p_sof_offset = 0;
    mac_verify_status = 0;
    s_axil_awvalid = 1'b0;
    s_axil_awaddr = 0;
    s_axil_awprot = 0;
    s_axil_wvalid = 1'b0;
    s_axil_wdata = 0;
    s_axil_wstrb = 0;
    s_axil_bready = 1'b1;
    s_axil_arvalid = 1'b0;
    s_axil_araddr = 0;
    s_axil_arprot = 0;
    s_axil_rready = 1'b1;
    ptp_capture_in = 0;
    $display("netlist reset: %0d ports, %0d cells, reset for %0d cycles, checked from release + %0d for %0d cycles",
             NUM_PORTS, NUM_CELLS, reset_cycles, known_cycle, check_cycles);

    // Release reset on a falling edge
    repeat (reset_cycles) @(negedge clk);
    rst_n = 1'b1;
    release_cycle = cycle;
    $display("netlist reset: released after cycle %0d", release_cycle);

    // Watch the outputs, then read the ID register
    while (cycle < release_cycle + known_cycle + check_cycles) begin
      @(negedge clk);
      if ((cycle - release_cycle) % 100 == 0)
        $display("netlist reset: release + %0d, last unknown control output in cycle %0d",
                 cycle - release_cycle, unknown_last);
    end
    read_check(ID_ADDR, ID_VALUE);

    // Report
    if (unknown_last < 0)
      $display("netlist reset: control outputs known from cycle 1, during reset");
    else if (unknown_last < release_cycle)
      $display("netlist reset: control outputs known from cycle %0d, during reset",
               unknown_last + 1);
    else
      $display("netlist reset: control outputs known from release + %0d",
               unknown_last + 1 - release_cycle);
    if (unknown_late == 0 && failures == 0 && checked >= check_cycles)
      $display("netlist reset: PASS, %0d cycles checked", checked);
    else
      $display("netlist reset: FAIL, %0d cycles with an unknown control output, %0d failed reads, %0d cycles checked",
               unknown_late, failures, checked);
    $finish;
  end

endmodule

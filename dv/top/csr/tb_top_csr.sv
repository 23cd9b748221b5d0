// Register tests at the switch top

module tb_top_csr;

  `include "wts_defs.vh"
  `include "wts_regs.vh"
  `include "wts_csr.vh"

  localparam int NUM_PORTS = 12;
  localparam int NUM_CELLS = 8192;
  localparam int FAST_PORT_BASE = 8;
  localparam int P = NUM_PORTS;

  logic clk;
  logic rst_n;

  initial begin
    clk   = 1'b0;
    rst_n = 1'b0;
    forever #1 clk = ~clk;
  end

  logic s_axil_awvalid;
  logic s_axil_awready;
  logic [19:0] s_axil_awaddr;
  logic [2:0] s_axil_awprot;
  logic s_axil_wvalid;
  logic s_axil_wready;
  logic [31:0] s_axil_wdata;
  logic [3:0] s_axil_wstrb;
  logic s_axil_bvalid;
  logic s_axil_bready;
  logic [1:0] s_axil_bresp;
  logic s_axil_arvalid;
  logic s_axil_arready;
  logic [19:0] s_axil_araddr;
  logic [2:0] s_axil_arprot;
  logic s_axil_rvalid;
  logic s_axil_rready;
  logic [31:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic irq;

  logic [P-1:0] tx_e_tvalid;
  logic [P-1:0] tx_p_tvalid;
  logic [P*64-1:0] tx_e_tdata;
  logic [P*64-1:0] tx_p_tdata;
  logic [P*8-1:0] tx_e_tkeep;
  logic [P*8-1:0] tx_p_tkeep;
  logic [P-1:0] tx_e_tlast;
  logic [P-1:0] tx_p_tlast;
  logic [P-1:0] tx_e_tuser;
  logic [P-1:0] tx_p_tuser;
  logic [P-1:0] rx_e_tready;
  logic [P-1:0] rx_p_tready;
  logic [P-1:0] mac_hold_req;
  logic ptp_pps_out;
  logic [111:0] ptp_time_out;
  logic [P*8-1:0] gate_state;

  wts_top #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_CELLS(NUM_CELLS),
      .FAST_PORT_BASE(FAST_PORT_BASE)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .rx_e_tvalid('0),
      .rx_e_tready(rx_e_tready),
      .rx_e_tdata('0),
      .rx_e_tkeep('0),
      .rx_e_tlast('0),
      .rx_e_tuser('0),
      .rx_e_sof('0),
      .rx_e_sof_offset('0),
      .rx_p_tvalid('0),
      .rx_p_tready(rx_p_tready),
      .rx_p_tdata('0),
      .rx_p_tkeep('0),
      .rx_p_tlast('0),
      .rx_p_tuser('0),
      .rx_p_sof('0),
      .rx_p_sof_offset('0),
      .tx_e_tvalid(tx_e_tvalid),
      .tx_e_tready('1),
      .tx_e_tdata(tx_e_tdata),
      .tx_e_tkeep(tx_e_tkeep),
      .tx_e_tlast(tx_e_tlast),
      .tx_e_tuser(tx_e_tuser),
      .tx_e_sof('0),
      .tx_e_sof_offset('0),
      .tx_p_tvalid(tx_p_tvalid),
      .tx_p_tready('1),
      .tx_p_tdata(tx_p_tdata),
      .tx_p_tkeep(tx_p_tkeep),
      .tx_p_tlast(tx_p_tlast),
      .tx_p_tuser(tx_p_tuser),
      .tx_p_sof('0),
      .tx_p_sof_offset('0),
      .mac_hold_req(mac_hold_req),
      .mac_verify_status('0),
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
      .ptp_capture_in('0),
      .ptp_pps_out(ptp_pps_out),
      .ptp_time_out(ptp_time_out),
      .gate_state(gate_state)
  );

  `include "wts_axil_tasks.svh"

  int passed;
  int failed;

  function automatic void check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL: %s", what);
    end
  endfunction

  logic [ 1:0] resp;
  logic [31:0] data;

  task automatic wait_cycles(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic expect_read(input logic [19:0] addr, input logic [31:0] expected,
                             input logic [1:0] expected_resp, input string what);
    logic [31:0] got;
    logic [ 1:0] got_resp;
    axil_read(addr, got, got_resp);
    check(got_resp == expected_resp && (expected_resp != WTS_AXI_OKAY || got == expected),
          $sformatf(
          "%s: read 0x%05x got 0x%08x resp %0d, expected 0x%08x resp %0d",
          what,
          addr,
          got,
          got_resp,
          expected,
          expected_resp
          ));
  endtask

  task automatic expect_write(input logic [19:0] addr, input logic [31:0] wdata,
                              input logic [1:0] expected_resp, input string what);
    logic [1:0] got_resp;
    axil_write(addr, wdata, got_resp);
    check(got_resp == expected_resp, $sformatf(
          "%s: write 0x%05x resp %0d, expected %0d", what, addr, got_resp, expected_resp));
  endtask

  // ---------------------------------------------------------------------
  // Register model

  typedef enum {
    KIND_RW,
    KIND_RO,
    KIND_W1C,
    KIND_CTRL,
    KIND_MAX_LEN
  } kind_t;

  typedef struct {
    string name;
    logic [19:0] addr;
    logic [31:0] reset_value;
    logic [31:0] mask;
    kind_t kind;
    int port;
  } reg_t;

  reg_t regs[$];

  function automatic void add(input string name, input logic [19:0] addr,
                              input logic [31:0] reset_value, input logic [31:0] mask,
                              input kind_t kind, input int port = -1);
    reg_t r;
    r.name = name;
    r.addr = addr;
    r.reset_value = reset_value;
    r.mask = mask;
    r.kind = kind;
    r.port = port;
    regs.push_back(r);
  endfunction

  // Value a register holds after a write
  function automatic logic [31:0] after_write(input reg_t r, input logic [31:0] old_value,
                                              input logic [31:0] wdata, input logic [3:0] strb);
    logic [31:0] lanes = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
    logic [31:0] merged = (old_value & ~lanes) | (wdata & lanes);
    case (r.kind)
      KIND_RO:  return old_value;
      KIND_W1C: return old_value & ~(wdata & lanes);
      KIND_MAX_LEN: begin
        if (merged > 2000) return 2000;
        if (merged < 64) return 64;
        return merged;
      end
      KIND_CTRL: begin
        logic [1:0] speed = merged[9:8];
        if (r.port >= FAST_PORT_BASE) begin
          if (speed == 0) speed = 1;
        end else begin
          speed[1] = 1'b0;
        end
        return {22'd0, speed, merged[7:0]};
      end
      default:  return merged & r.mask;
    endcase
  endfunction

  function automatic void build_map();
    add("ID", {8'h00, WTS_REG_ID}, 32'h5754_534E, 0, KIND_RO);
    add("VERSION", {8'h00, WTS_REG_VERSION}, 32'h0001_0000, 0, KIND_RO);
    add("CAPABILITY", {8'h00, WTS_REG_CAPABILITY}, 32'h2000_080C, 0, KIND_RO);
    add("CTRL", {8'h00, WTS_REG_CTRL}, 32'h3, 32'h3, KIND_RW);
    add("AGING_TIME", {8'h00, WTS_REG_AGING_TIME}, 32'd300000, 32'hFFFF_FFFF, KIND_RW);
    add("RTAG_ETYPE", {8'h00, WTS_REG_RTAG_ETYPE}, 32'hF1C1, 32'hFFFF, KIND_RW);
    add("SCHED_CELL_RESERVE", {8'h00, WTS_REG_SCHED_CELL_RESERVE}, 32'd1024, 32'h3FFF, KIND_RW);
    add("SCHED_DESC_RESERVE", {8'h00, WTS_REG_SCHED_DESC_RESERVE}, 32'd1024, 32'h3FFF, KIND_RW);
    add("PORT_RESET", {8'h00, WTS_REG_PORT_RESET}, 32'h0, 32'hFFF, KIND_RW);
    add("PORT_RESET_STATUS", {8'h00, WTS_REG_PORT_RESET_STATUS}, 32'h0, 0, KIND_RO);
    add("IRQ_STATUS", {8'h00, WTS_REG_IRQ_STATUS}, 32'h0, 32'h7FF, KIND_W1C);
    add("IRQ_ENABLE", {8'h00, WTS_REG_IRQ_ENABLE}, 32'h0, 32'h7FF, KIND_RW);
    add("SCRATCH", {8'h00, WTS_REG_SCRATCH}, 32'h0, 32'hFFFF_FFFF, KIND_RW);
    for (int p = 0; p < NUM_PORTS; p++) begin
      logic [19:0] base = WTS_WIN_PORT + p * WTS_PORT_STRIDE;
      logic [31:0] speed = (p >= FAST_PORT_BASE) ? 3 : 1;
      add($sformatf("PORT_CTRL[%0d]", p), base + WTS_REG_PORT_CTRL, 32'hC3 | (speed << 8), 32'h3FF,
          KIND_CTRL, p);
      add($sformatf("PORT_VLAN[%0d]", p), base + WTS_REG_PORT_VLAN, 32'h1, 32'hEFFF, KIND_RW, p);
      add($sformatf("PORT_MAX_LEN[%0d]", p), base + WTS_REG_PORT_MAX_LEN, 32'd1522, 32'h7FF,
          KIND_MAX_LEN, p);
      add($sformatf("PORT_PCP_MAP[%0d]", p), base + WTS_REG_PORT_PCP_MAP, 32'hFAC688, 32'hFF_FFFF,
          KIND_RW, p);
      add($sformatf("PORT_TX_LATENCY[%0d]", p), base + WTS_REG_PORT_TX_LATENCY, 0, 32'hFFFF_FFFF,
          KIND_RW, p);
      add($sformatf("PORT_RX_LATENCY[%0d]", p), base + WTS_REG_PORT_RX_LATENCY, 0, 32'hFFFF_FFFF,
          KIND_RW, p);
      add($sformatf("PORT_SCHED_TC[%0d]", p), base + WTS_REG_PORT_SCHED_TC, 0, 32'hFF, KIND_RW, p);
      add($sformatf("PORT_CELL_LIMIT[%0d]", p), base + WTS_REG_PORT_CELL_LIMIT, NUM_CELLS, 32'h3FFF,
          KIND_RW, p);
      add($sformatf("PORT_DESC_LIMIT[%0d]", p), base + WTS_REG_PORT_DESC_LIMIT, NUM_CELLS, 32'h3FFF,
          KIND_RW, p);
      add($sformatf("PORT_PREEMPT[%0d]", p), base + WTS_REG_PORT_PREEMPT, 0, 32'hFF, KIND_RW, p);
      add($sformatf("PORT_HOLD_ADVANCE[%0d]", p), base + WTS_REG_PORT_HOLD_ADVANCE, 0, 32'hFFFF,
          KIND_RW, p);
      add($sformatf("PORT_RELEASE_ADVANCE[%0d]", p), base + WTS_REG_PORT_RELEASE_ADVANCE, 0,
          32'hFFFF, KIND_RW, p);
      for (int tc = 0; tc < 8; tc++) begin
        logic [19:0] class_base = WTS_WIN_CLASS + p * WTS_PORT_STRIDE + tc * WTS_CLASS_STRIDE;
        add($sformatf("CLASS_MAX_SDU[%0d][%0d]", p, tc), class_base + WTS_REG_CLASS_MAX_SDU, 0,
            32'h7FF, KIND_RW, p);
        add($sformatf("CLASS_CELL_LIMIT[%0d][%0d]", p, tc), class_base + WTS_REG_CLASS_CELL_LIMIT,
            NUM_CELLS, 32'h3FFF, KIND_RW, p);
        add($sformatf("CLASS_DESC_LIMIT[%0d][%0d]", p, tc), class_base + WTS_REG_CLASS_DESC_LIMIT,
            NUM_CELLS, 32'h3FFF, KIND_RW, p);
        add($sformatf("CLASS_IDLE_SLOPE[%0d][%0d]", p, tc), class_base + WTS_REG_CLASS_IDLE_SLOPE,
            0, 32'hFFFF_FFFF, KIND_RW, p);
      end
    end
  endfunction

  // ---------------------------------------------------------------------
  // Tests

  task automatic test_first_cycle();
    $display("test: access in the first cycle after reset");
    // The master raises every request in the cycle reset ends
    fork
      begin
        axil_read({8'h00, WTS_REG_ID}, data, resp);
        check(resp == WTS_AXI_OKAY && data == WTS_ID_VALUE, $sformatf(
              "ID in the first cycle 0x%08x", data));
      end
      begin
        axil_write({8'h00, WTS_REG_SCRATCH}, 32'h1357_9BDF, resp);
        check(resp == WTS_AXI_OKAY, "write in the first cycle");
      end
    join
    expect_read({8'h00, WTS_REG_SCRATCH}, 32'h1357_9BDF, WTS_AXI_OKAY, "first-cycle write landed");
    expect_write({8'h00, WTS_REG_SCRATCH}, 32'h0, WTS_AXI_OKAY, "restore SCRATCH");
  endtask

  task automatic test_table_wait();
    $display("test: table command waits for the owner sweep");
    axil_read({8'h00, WTS_REG_STATUS}, data, resp);
    expect_write(WTS_WIN_TABLE + WTS_REG_TBL_CMD, {24'd0, WTS_TBL_OP_READ, WTS_TBL_VLAN},
                 WTS_AXI_OKAY, "table command after reset");
    if (!data[WTS_STATUS_FDB_INIT]) begin
      expect_read(WTS_WIN_TABLE + WTS_REG_TBL_STATUS, 32'h1, WTS_AXI_OKAY,
                  "table busy during the sweep");
    end else begin
      $display("note: fdb finished its sweep before the check, busy not observed");
    end
  endtask

  task automatic test_reset_values();
    int errors = 0;
    $display("test: reset value of %0d registers", regs.size());
    foreach (regs[i]) begin
      axil_read(regs[i].addr, data, resp);
      if (resp != WTS_AXI_OKAY || data != regs[i].reset_value) begin
        errors++;
        $display("  %s at 0x%05x reads 0x%08x resp %0d, reset value 0x%08x", regs[i].name,
                 regs[i].addr, data, resp, regs[i].reset_value);
      end
    end
    check(errors == 0, $sformatf("%0d registers differ from their reset value", errors));
  endtask

  task automatic test_access_types();
    int errors = 0;
    logic [31:0] patterns[3] = '{32'hFFFF_FFFF, 32'h0000_0000, 32'h0};
    $display("test: access type of %0d registers", regs.size());
    foreach (regs[i]) begin
      logic [31:0] current = regs[i].reset_value;
      patterns[2] = $urandom;
      foreach (patterns[k]) begin
        logic [31:0] expected = after_write(regs[i], current, patterns[k], 4'hF);
        axil_write(regs[i].addr, patterns[k], resp);
        if (resp != WTS_AXI_OKAY) errors++;
        axil_read(regs[i].addr, data, resp);
        if (data != expected) begin
          errors++;
          $display("  %s after 0x%08x reads 0x%08x, expected 0x%08x", regs[i].name, patterns[k],
                   data, expected);
        end
        current = data;
      end

      // Put the reset value back
      if (regs[i].kind != KIND_RO && regs[i].kind != KIND_W1C) begin
        axil_write(regs[i].addr, regs[i].reset_value, resp);
      end
    end
    check(errors == 0, $sformatf("%0d access type errors", errors));
  endtask

  task automatic test_saturation();
    logic [19:0] max_len = WTS_WIN_PORT + 3 * WTS_PORT_STRIDE + WTS_REG_PORT_MAX_LEN;
    logic [19:0] ctrl_slow = WTS_WIN_PORT + 2 * WTS_PORT_STRIDE + WTS_REG_PORT_CTRL;
    logic [19:0] ctrl_fast = WTS_WIN_PORT + 9 * WTS_PORT_STRIDE + WTS_REG_PORT_CTRL;
    $display("test: saturation and clamps");
    axil_write(max_len, 2001, resp);
    expect_read(max_len, 2000, WTS_AXI_OKAY, "max len above 2000");
    check(dut.csr_port_max_len[3*11+:11] == 2000, "csr_port_max_len follows");
    axil_write(max_len, 63, resp);
    expect_read(max_len, 64, WTS_AXI_OKAY, "max len below 64");
    axil_write(max_len, 1000, resp);
    expect_read(max_len, 1000, WTS_AXI_OKAY, "max len in range");
    check(dut.csr_port_max_len[3*11+:11] == 1000, "csr_port_max_len value");
    axil_write(max_len, 1522, resp);
    axil_write(ctrl_slow, 32'h3C3, resp);
    expect_read(ctrl_slow, 32'h1C3, WTS_AXI_OKAY, "10G on a slow port");
    axil_write(ctrl_slow, 32'h0C3, resp);
    expect_read(ctrl_slow, 32'h0C3, WTS_AXI_OKAY, "1G on a slow port");
    check(dut.csr_port_speed[2*2+:2] == 0, "csr_port_speed follows");
    axil_write(ctrl_slow, 32'h1C3, resp);
    axil_write(ctrl_fast, 32'h0C3, resp);
    expect_read(ctrl_fast, 32'h1C3, WTS_AXI_OKAY, "1G on a fast port");
    axil_write(ctrl_fast, 32'h2C7, resp);
    expect_read(ctrl_fast, 32'h2C7, WTS_AXI_OKAY, "5G on a fast port");
    check(dut.csr_port_speed[9*2+:2] == 2 && dut.csr_port_ct_mode[9], "fast port outputs");
    axil_write(ctrl_fast, 32'h3C3, resp);
  endtask

  task automatic test_strobes();
    logic [31:0] value = 32'h0;
    $display("test: byte strobes");
    for (int strb = 0; strb < 16; strb++) begin
      logic [31:0] wdata = $urandom;
      logic [31:0] lanes = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
      axil_write_full({8'h00, WTS_REG_SCRATCH}, wdata, 4'(strb), AXIL_TOGETHER, resp);
      value = (value & ~lanes) | (wdata & lanes);
      expect_read({8'h00, WTS_REG_SCRATCH}, value, WTS_AXI_OKAY, $sformatf("strobe %x", strb));
    end
    axil_write_full(
        WTS_WIN_CLASS + 5 * WTS_PORT_STRIDE + 3 * WTS_CLASS_STRIDE + WTS_REG_CLASS_IDLE_SLOPE,
        32'hAABB_CCDD, 4'b0100, AXIL_TOGETHER, resp);
    expect_read(
        WTS_WIN_CLASS + 5 * WTS_PORT_STRIDE + 3 * WTS_CLASS_STRIDE + WTS_REG_CLASS_IDLE_SLOPE,
        32'h00BB_0000, WTS_AXI_OKAY, "class strobe");
    check(dut.csr_class_idle_slope[(5*8+3)*32+:32] == 32'h00BB_0000, "csr_class_idle_slope");
    axil_write(
        WTS_WIN_CLASS + 5 * WTS_PORT_STRIDE + 3 * WTS_CLASS_STRIDE + WTS_REG_CLASS_IDLE_SLOPE, 0,
        resp);
    axil_write({8'h00, WTS_REG_SCRATCH}, 0, resp);
  endtask

  task automatic test_unmapped();
    logic [19:0] holes[$] = '{
        20'h00024,
        20'h0002C,
        20'h00064,
        20'h00FFC,
        20'h01024,
        WTS_WIN_PORT + 20'h034,
        WTS_WIN_PORT + 20'h0FC,
        WTS_WIN_PORT + NUM_PORTS * WTS_PORT_STRIDE,
        WTS_WIN_CLASS + 8 * WTS_CLASS_STRIDE,
        WTS_WIN_CLASS + NUM_PORTS * WTS_PORT_STRIDE,
        20'h0C000,
        20'h0FFFC,
        WTS_WIN_STAT_PORT + NUM_PORTS * WTS_STAT_PORT_STRIDE,
        20'h80000,
        20'hFFFFC
    };
    $display("test: unmapped and unaligned addresses");
    foreach (holes[i]) begin
      expect_read(holes[i], 0, WTS_AXI_SLVERR, "unmapped read");
      expect_write(holes[i], 32'hFFFF_FFFF, WTS_AXI_SLVERR, "unmapped write");
    end
    for (int offset = 1; offset < 4; offset++) begin
      expect_read({8'h00, WTS_REG_ID} + offset, 0, WTS_AXI_SLVERR, "unaligned read");
      expect_write({8'h00, WTS_REG_SCRATCH} + offset, 32'hFFFF_FFFF, WTS_AXI_SLVERR,
                   "unaligned write");
    end
    expect_read({8'h00, WTS_REG_SCRATCH}, 0, WTS_AXI_OKAY, "unaligned write ignored");
    expect_read({8'h00, WTS_REG_ID}, WTS_ID_VALUE, WTS_AXI_OKAY, "read after errors");
  endtask

  task automatic test_order();
    $display("test: write address and data in either order, back to back");
    for (int order = 0; order < 3; order++) begin
      for (int gap = 1; gap < 6; gap += 2) begin
        logic [31:0] wdata = $urandom;
        axil_gap = gap;
        axil_write_full({8'h00, WTS_REG_SCRATCH}, wdata, 4'hF, order, resp);
        check(resp == WTS_AXI_OKAY, "ordered write");
        expect_read({8'h00, WTS_REG_SCRATCH}, wdata, WTS_AXI_OKAY, $sformatf(
                    "order %0d gap %0d", order, gap));
      end
    end
    axil_gap = 3;

    // Reads and writes in flight at once, responses in order
    fork
      for (int k = 0; k < 24; k++) begin
        logic [1:0] wresp;
        axil_write(
            WTS_WIN_CLASS + 20'(k % NUM_PORTS) * WTS_PORT_STRIDE +
                   20'(k % 8) * WTS_CLASS_STRIDE + WTS_REG_CLASS_IDLE_SLOPE,
            32'(k * 77 + 1), wresp);
        check(wresp == WTS_AXI_OKAY, "back-to-back write");
      end
      for (int k = 0; k < 40; k++) begin
        logic [31:0] rdata;
        logic [ 1:0] rresp;
        axil_read((k % 2) ? {8'h00, WTS_REG_VERSION} : 20'h00024, rdata, rresp);
        check(
            (k % 2) ? (rresp == WTS_AXI_OKAY && rdata == WTS_VERSION_VALUE)
              : (rresp == WTS_AXI_SLVERR),
            "back-to-back read");
      end
    join
    for (int k = 0; k < 24; k++) begin
      expect_read(
          WTS_WIN_CLASS + 20'(k % NUM_PORTS) * WTS_PORT_STRIDE +
                  20'(k % 8) * WTS_CLASS_STRIDE + WTS_REG_CLASS_IDLE_SLOPE,
          32'(k * 77 + 1), WTS_AXI_OKAY, "back-to-back write landed");
      axil_write(
          WTS_WIN_CLASS + 20'(k % NUM_PORTS) * WTS_PORT_STRIDE +
                 20'(k % 8) * WTS_CLASS_STRIDE + WTS_REG_CLASS_IDLE_SLOPE,
          0, resp);
    end
  endtask

  task automatic test_irq();
    $display("test: interrupt set, mask and clear");
    axil_write({8'h00, WTS_REG_IRQ_STATUS}, 32'h7FF, resp);
    axil_write(WTS_WIN_TABLE + WTS_REG_TBL_CMD, {24'd0, WTS_TBL_OP_READ, 4'd15}, resp);
    expect_read(WTS_WIN_TABLE + WTS_REG_TBL_STATUS, {24'd0, WTS_TBL_BAD_TABLE, 4'd0}, WTS_AXI_OKAY,
                "BAD_TABLE status");
    expect_read({8'h00, WTS_REG_IRQ_STATUS}, 32'h1, WTS_AXI_OKAY, "TABLE_DONE set");
    check(!irq, "irq while masked");
    axil_write({8'h00, WTS_REG_IRQ_ENABLE}, 32'h1, resp);
    wait_cycles(2);
    check(irq, "irq when enabled");
    axil_write({8'h00, WTS_REG_IRQ_STATUS}, 32'h0, resp);
    wait_cycles(2);
    check(irq, "write of zero keeps the bit");
    axil_write_full({8'h00, WTS_REG_IRQ_STATUS}, 32'h1, 4'b1110, AXIL_TOGETHER, resp);
    wait_cycles(2);
    check(irq, "clear without its byte lane keeps the bit");
    axil_write({8'h00, WTS_REG_IRQ_STATUS}, 32'h1, resp);
    wait_cycles(2);
    check(!irq, "irq after clear");
    axil_write({8'h00, WTS_REG_IRQ_ENABLE}, 32'h0, resp);
  endtask

  task automatic test_counters();
    int waited = 0;
    $display("test: counters after the sweep");
    do begin
      axil_read({8'h00, WTS_REG_STATUS}, data, resp);
      waited++;
    end while (!data[WTS_STATUS_CSR_INIT] && waited < 2000);
    check(data[WTS_STATUS_CSR_INIT], "csr sweep finished");
    check(data[WTS_STATUS_INIT_DONE] == (&data[8:1]), $sformatf(
          "INIT_DONE in STATUS 0x%03x", data[8:0]));
    for (int p = 0; p < NUM_PORTS; p += 5) begin
      expect_read(WTS_WIN_STAT_PORT + p * WTS_STAT_PORT_STRIDE + WTS_STAT_TX_OCTETS, 0,
                  WTS_AXI_OKAY, "TX_OCTETS low");
      expect_read(WTS_WIN_STAT_PORT + p * WTS_STAT_PORT_STRIDE + WTS_STAT_TX_OCTETS + 4, 0,
                  WTS_AXI_OKAY, "TX_OCTETS high");
    end
    expect_read({8'h00, WTS_REG_LEARN_FAIL_LO}, 0, WTS_AXI_OKAY, "LEARN_FAIL");
    expect_read(WTS_WIN_STAT_FRER + 255 * WTS_STAT_FRER_STRIDE + 8 * 8, 0, WTS_AXI_OKAY,
                "last FRER counter");
    expect_read(WTS_WIN_STAT_FILTER + 1023 * WTS_STAT_FILTER_STRIDE + WTS_STAT_FILTER_METER_DROP, 0,
                WTS_AXI_OKAY, "last filter counter");
  endtask

  task automatic test_outputs();
    $display("test: configuration outputs");
    check(
        dut.csr_port_rx_en == '1 && dut.csr_port_tx_en == '1 && dut.csr_port_learn_en == '1 &&
          dut.csr_port_ingress_filter == '1 && dut.csr_port_ct_mode == '0,
        "port flag outputs");
    check(
        dut.csr_rtag_etype == 16'hF1C1 && dut.csr_learn_en && dut.csr_aging_en &&
          dut.csr_aging_time == 300000,
        "global outputs");
    check(
        dut.csr_sched_cell_reserve == NUM_CELLS / 8 && dut.csr_sched_desc_reserve == NUM_CELLS / 8,
        "reserve outputs");
    for (int p = 0; p < NUM_PORTS; p++) begin
      check(
          dut.csr_port_pcp_map[p*24+:24] == 24'hFAC688 && dut.csr_port_pvid[p*12+:12] == 1 &&
            dut.csr_port_speed[p*2+:2] == ((p >= FAST_PORT_BASE) ? 3 : 1) &&
            dut.csr_port_cell_limit[p*14+:14] == NUM_CELLS,
          $sformatf("port %0d outputs", p));
    end
    axil_write(WTS_WIN_PORT + 4 * WTS_PORT_STRIDE + WTS_REG_PORT_VLAN, 32'hA123, resp);
    check(dut.csr_port_pvid[4*12+:12] == 12'h123 && dut.csr_port_default_pcp[4*3+:3] == 3'd5,
          "PVID and default PCP outputs");
    axil_write(WTS_WIN_PORT + 4 * WTS_PORT_STRIDE + WTS_REG_PORT_VLAN, 32'h1, resp);
    axil_write(WTS_WIN_CLASS + 11 * WTS_PORT_STRIDE + 7 * WTS_CLASS_STRIDE + WTS_REG_CLASS_MAX_SDU,
               32'd300, resp);
    check(dut.csr_class_max_sdu[(11*8+7)*11+:11] == 300, "class max SDU output");
    axil_write(WTS_WIN_CLASS + 11 * WTS_PORT_STRIDE + 7 * WTS_CLASS_STRIDE + WTS_REG_CLASS_MAX_SDU,
               32'd0, resp);
  endtask

  // Ready stays low in reset
  always @(posedge clk) begin
    if (!rst_n && (s_axil_awready || s_axil_wready || s_axil_arready)) begin
      failed++;
      $display("FAIL: AXI4-Lite ready while in reset");
    end
  end

  initial begin
    passed = 0;
    failed = 0;
    axil_init();
    build_map();
    $display("tb_top_csr: reset");
    wait_cycles(6);
    rst_n = 1'b1;
    test_first_cycle();
    test_reset_values();
    test_table_wait();
    test_outputs();
    test_access_types();
    test_saturation();
    test_strobes();
    test_unmapped();
    test_order();
    test_irq();
    test_counters();
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  initial begin
    #4000000;
    $display("FAIL: timeout");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule

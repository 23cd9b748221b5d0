// Register tests of the csr

logic [1:0] csr_resp;
logic [31:0] csr_data;

// Register map of the plain registers

typedef enum {
  CSR_KIND_RW,
  CSR_KIND_RO,
  CSR_KIND_W1C,
  CSR_KIND_CTRL,
  CSR_KIND_MAX_LEN
} csr_kind_t;

typedef struct {
  string name;
  logic [19:0] addr;
  logic [31:0] reset_value;
  logic [31:0] mask;
  csr_kind_t kind;
  int port;
} csr_reg_t;

csr_reg_t csr_map[$];

function automatic void csr_map_add(input string name, input logic [19:0] addr,
                            input logic [31:0] reset_value, input logic [31:0] mask,
                            input csr_kind_t kind, input int port = -1);
  csr_reg_t r;
  r.name = name;
  r.addr = addr;
  r.reset_value = reset_value;
  r.mask = mask;
  r.kind = kind;
  r.port = port;
  csr_map.push_back(r);
endfunction

// Value a register holds after a write
function automatic logic [31:0] csr_after_write(input csr_reg_t r, input logic [31:0] old_value,
                                            input logic [31:0] wdata, input logic [3:0] strb);
  logic [31:0] lanes = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  logic [31:0] merged = (old_value & ~lanes) | (wdata & lanes);
  case (r.kind)
    CSR_KIND_RO:  return old_value;
    CSR_KIND_W1C: return old_value & ~(wdata & lanes);
    CSR_KIND_MAX_LEN: begin
      if (merged > 2000) return 2000;
      if (merged < 64) return 64;
      return merged;
    end
    CSR_KIND_CTRL: begin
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

function automatic void csr_build_map();
  csr_map_add("ID", {8'h00, WTS_REG_ID}, 32'h5754_534E, 0, CSR_KIND_RO);
  csr_map_add("VERSION", {8'h00, WTS_REG_VERSION}, 32'h0001_0000, 0, CSR_KIND_RO);
  csr_map_add("CAPABILITY", {8'h00, WTS_REG_CAPABILITY}, 32'h2000_080C, 0, CSR_KIND_RO);
  csr_map_add("CTRL", {8'h00, WTS_REG_CTRL}, 32'h3, 32'h3, CSR_KIND_RW);
  csr_map_add("AGING_TIME", {8'h00, WTS_REG_AGING_TIME}, 32'd300000, 32'hFFFF_FFFF, CSR_KIND_RW);
  csr_map_add("RTAG_ETYPE", {8'h00, WTS_REG_RTAG_ETYPE}, 32'hF1C1, 32'hFFFF, CSR_KIND_RW);
  csr_map_add("SCHED_CELL_RESERVE", {8'h00, WTS_REG_SCHED_CELL_RESERVE}, 32'd1024, 32'h3FFF, CSR_KIND_RW);
  csr_map_add("SCHED_DESC_RESERVE", {8'h00, WTS_REG_SCHED_DESC_RESERVE}, 32'd1024, 32'h3FFF, CSR_KIND_RW);
  csr_map_add("PORT_RESET", {8'h00, WTS_REG_PORT_RESET}, 32'h0, 32'hFFF, CSR_KIND_RW);
  csr_map_add("PORT_RESET_STATUS", {8'h00, WTS_REG_PORT_RESET_STATUS}, 32'h0, 0, CSR_KIND_RO);
  csr_map_add("IRQ_STATUS", {8'h00, WTS_REG_IRQ_STATUS}, 32'h0, 32'h7FF, CSR_KIND_W1C);
  csr_map_add("IRQ_ENABLE", {8'h00, WTS_REG_IRQ_ENABLE}, 32'h0, 32'h7FF, CSR_KIND_RW);
  csr_map_add("SCRATCH", {8'h00, WTS_REG_SCRATCH}, 32'h0, 32'hFFFF_FFFF, CSR_KIND_RW);
  for (int p = 0; p < NUM_PORTS; p++) begin
    logic [19:0] base = WTS_WIN_PORT + p * WTS_PORT_STRIDE;
    logic [31:0] speed = (p >= FAST_PORT_BASE) ? 3 : 1;
    csr_map_add($sformatf("PORT_CTRL[%0d]", p), base + WTS_REG_PORT_CTRL, 32'hC3 | (speed << 8), 32'h3FF,
        CSR_KIND_CTRL, p);
    csr_map_add($sformatf("PORT_VLAN[%0d]", p), base + WTS_REG_PORT_VLAN, 32'h1, 32'hEFFF, CSR_KIND_RW, p);
    csr_map_add($sformatf("PORT_MAX_LEN[%0d]", p), base + WTS_REG_PORT_MAX_LEN, 32'd1522, 32'h7FF,
        CSR_KIND_MAX_LEN, p);
    csr_map_add($sformatf("PORT_PCP_MAP[%0d]", p), base + WTS_REG_PORT_PCP_MAP, 32'hFAC688, 32'hFF_FFFF,
        CSR_KIND_RW, p);
    csr_map_add($sformatf("PORT_TX_LATENCY[%0d]", p), base + WTS_REG_PORT_TX_LATENCY, 0, 32'hFFFF_FFFF,
        CSR_KIND_RW, p);
    csr_map_add($sformatf("PORT_RX_LATENCY[%0d]", p), base + WTS_REG_PORT_RX_LATENCY, 0, 32'hFFFF_FFFF,
        CSR_KIND_RW, p);
    csr_map_add($sformatf("PORT_SCHED_TC[%0d]", p), base + WTS_REG_PORT_SCHED_TC, 0, 32'hFF, CSR_KIND_RW, p);
    csr_map_add($sformatf("PORT_CELL_LIMIT[%0d]", p), base + WTS_REG_PORT_CELL_LIMIT, NUM_CELLS, 32'h3FFF,
        CSR_KIND_RW, p);
    csr_map_add($sformatf("PORT_DESC_LIMIT[%0d]", p), base + WTS_REG_PORT_DESC_LIMIT, NUM_CELLS, 32'h3FFF,
        CSR_KIND_RW, p);
    csr_map_add($sformatf("PORT_PREEMPT[%0d]", p), base + WTS_REG_PORT_PREEMPT, 0, 32'hFF, CSR_KIND_RW, p);
    csr_map_add($sformatf("PORT_HOLD_ADVANCE[%0d]", p), base + WTS_REG_PORT_HOLD_ADVANCE, 0, 32'hFFFF,
        CSR_KIND_RW, p);
    csr_map_add($sformatf("PORT_RELEASE_ADVANCE[%0d]", p), base + WTS_REG_PORT_RELEASE_ADVANCE, 0,
        32'hFFFF, CSR_KIND_RW, p);
    for (int tc = 0; tc < 8; tc++) begin
      logic [19:0] class_base = WTS_WIN_CLASS + p * WTS_PORT_STRIDE + tc * WTS_CLASS_STRIDE;
      csr_map_add($sformatf("CLASS_MAX_SDU[%0d][%0d]", p, tc), class_base + WTS_REG_CLASS_MAX_SDU, 0,
          32'h7FF, CSR_KIND_RW, p);
      csr_map_add($sformatf("CLASS_CELL_LIMIT[%0d][%0d]", p, tc), class_base + WTS_REG_CLASS_CELL_LIMIT,
          NUM_CELLS, 32'h3FFF, CSR_KIND_RW, p);
      csr_map_add($sformatf("CLASS_DESC_LIMIT[%0d][%0d]", p, tc), class_base + WTS_REG_CLASS_DESC_LIMIT,
          NUM_CELLS, 32'h3FFF, CSR_KIND_RW, p);
      csr_map_add($sformatf("CLASS_IDLE_SLOPE[%0d][%0d]", p, tc), class_base + WTS_REG_CLASS_IDLE_SLOPE,
          0, 32'hFFFF_FFFF, CSR_KIND_RW, p);
    end
  end
endfunction


task automatic csr_first_cycle();
  $display("test: access in the first cycle after reset");
  // The master raises every request in the cycle reset ends
  fork
    begin
      direct_read({8'h00, WTS_REG_ID}, csr_data, csr_resp);
      check(csr_resp == WTS_AXI_OKAY && csr_data == WTS_ID_VALUE, $sformatf(
            "ID in the first cycle 0x%08x", csr_data));
    end
    begin
      direct_write({8'h00, WTS_REG_SCRATCH}, 32'h1357_9BDF, csr_resp);
      check(csr_resp == WTS_AXI_OKAY, "write in the first cycle");
    end
  join
  direct_expect_read({8'h00, WTS_REG_SCRATCH}, 32'h1357_9BDF, WTS_AXI_OKAY, "first-cycle write landed");
  direct_expect_write({8'h00, WTS_REG_SCRATCH}, 32'h0, WTS_AXI_OKAY, "restore SCRATCH");
endtask

task automatic csr_table_wait();
  $display("test: table command waits for the owner sweep");
  direct_read({8'h00, WTS_REG_STATUS}, csr_data, csr_resp);
  direct_expect_write(WTS_WIN_TABLE + WTS_REG_TBL_CMD, {24'd0, WTS_TBL_OP_READ, WTS_TBL_VLAN},
               WTS_AXI_OKAY, "table command after reset");
  if (!csr_data[WTS_STATUS_FDB_INIT]) begin
    direct_expect_read(WTS_WIN_TABLE + WTS_REG_TBL_STATUS, 32'h1, WTS_AXI_OKAY,
                "table busy during the sweep");
  end else begin
    $display("note: fdb finished its sweep before the check, busy not observed");
  end
endtask

task automatic csr_reset_values();
  int errors = 0;
  $display("test: reset value of %0d registers", csr_map.size());
  foreach (csr_map[i]) begin
    direct_read(csr_map[i].addr, csr_data, csr_resp);
    if (csr_resp != WTS_AXI_OKAY || csr_data != csr_map[i].reset_value) begin
      errors++;
      $display("  %s at 0x%05x reads 0x%08x csr_resp %0d, reset value 0x%08x", csr_map[i].name,
               csr_map[i].addr, csr_data, csr_resp, csr_map[i].reset_value);
    end
  end
  check(errors == 0, $sformatf("%0d registers differ from their reset value", errors));
endtask

task automatic csr_access_types();
  int errors = 0;
  logic [31:0] patterns[3] = '{32'hFFFF_FFFF, 32'h0000_0000, 32'h0};
  $display("test: access type of %0d registers", csr_map.size());
  foreach (csr_map[i]) begin
    logic [31:0] current = csr_map[i].reset_value;
    patterns[2] = $urandom;
    foreach (patterns[k]) begin
      logic [31:0] expected = csr_after_write(csr_map[i], current, patterns[k], 4'hF);
      direct_write(csr_map[i].addr, patterns[k], csr_resp);
      if (csr_resp != WTS_AXI_OKAY) errors++;
      direct_read(csr_map[i].addr, csr_data, csr_resp);
      if (csr_data != expected) begin
        errors++;
        $display("  %s after 0x%08x reads 0x%08x, expected 0x%08x", csr_map[i].name, patterns[k],
                 csr_data, expected);
      end
      current = csr_data;
    end

    // Put the reset value back
    if (csr_map[i].kind != CSR_KIND_RO && csr_map[i].kind != CSR_KIND_W1C) begin
      direct_write(csr_map[i].addr, csr_map[i].reset_value, csr_resp);
    end
  end
  check(errors == 0, $sformatf("%0d access type errors", errors));
endtask

task automatic csr_saturation();
  logic [19:0] max_len = WTS_WIN_PORT + 3 * WTS_PORT_STRIDE + WTS_REG_PORT_MAX_LEN;
  logic [19:0] ctrl_slow = WTS_WIN_PORT + 2 * WTS_PORT_STRIDE + WTS_REG_PORT_CTRL;
  logic [19:0] ctrl_fast = WTS_WIN_PORT + 9 * WTS_PORT_STRIDE + WTS_REG_PORT_CTRL;
  $display("test: saturation and clamps");
  direct_write(max_len, 2001, csr_resp);
  direct_expect_read(max_len, 2000, WTS_AXI_OKAY, "max len above 2000");
  check(dut.csr_port_max_len[3*11+:11] == 2000, "csr_port_max_len follows");
  direct_write(max_len, 63, csr_resp);
  direct_expect_read(max_len, 64, WTS_AXI_OKAY, "max len below 64");
  direct_write(max_len, 1000, csr_resp);
  direct_expect_read(max_len, 1000, WTS_AXI_OKAY, "max len in range");
  check(dut.csr_port_max_len[3*11+:11] == 1000, "csr_port_max_len value");
  direct_write(max_len, 1522, csr_resp);
  direct_write(ctrl_slow, 32'h3C3, csr_resp);
  direct_expect_read(ctrl_slow, 32'h1C3, WTS_AXI_OKAY, "10G on a slow port");
  direct_write(ctrl_slow, 32'h0C3, csr_resp);
  direct_expect_read(ctrl_slow, 32'h0C3, WTS_AXI_OKAY, "1G on a slow port");
  check(dut.csr_port_speed[2*2+:2] == 0, "csr_port_speed follows");
  direct_write(ctrl_slow, 32'h1C3, csr_resp);
  direct_write(ctrl_fast, 32'h0C3, csr_resp);
  direct_expect_read(ctrl_fast, 32'h1C3, WTS_AXI_OKAY, "1G on a fast port");
  direct_write(ctrl_fast, 32'h2C7, csr_resp);
  direct_expect_read(ctrl_fast, 32'h2C7, WTS_AXI_OKAY, "5G on a fast port");
  check(dut.csr_port_speed[9*2+:2] == 2 && dut.csr_port_ct_mode[9], "fast port outputs");
  direct_write(ctrl_fast, 32'h3C3, csr_resp);
endtask

task automatic csr_strobes();
  logic [31:0] value = 32'h0;
  $display("test: byte strobes");
  for (int strb = 0; strb < 16; strb++) begin
    logic [31:0] wdata = $urandom;
    logic [31:0] lanes = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
    direct_write_full({8'h00, WTS_REG_SCRATCH}, wdata, 4'(strb), AXIL_TOGETHER, csr_resp);
    value = (value & ~lanes) | (wdata & lanes);
    direct_expect_read({8'h00, WTS_REG_SCRATCH}, value, WTS_AXI_OKAY, $sformatf("strobe %x", strb));
  end
  direct_write_full(
      WTS_WIN_CLASS + 5 * WTS_PORT_STRIDE + 3 * WTS_CLASS_STRIDE + WTS_REG_CLASS_IDLE_SLOPE,
      32'hAABB_CCDD, 4'b0100, AXIL_TOGETHER, csr_resp);
  direct_expect_read(
      WTS_WIN_CLASS + 5 * WTS_PORT_STRIDE + 3 * WTS_CLASS_STRIDE + WTS_REG_CLASS_IDLE_SLOPE,
      32'h00BB_0000, WTS_AXI_OKAY, "class strobe");
  check(dut.csr_class_idle_slope[(5*8+3)*32+:32] == 32'h00BB_0000, "csr_class_idle_slope");
  direct_write(
      WTS_WIN_CLASS + 5 * WTS_PORT_STRIDE + 3 * WTS_CLASS_STRIDE + WTS_REG_CLASS_IDLE_SLOPE, 0,
      csr_resp);
  direct_write({8'h00, WTS_REG_SCRATCH}, 0, csr_resp);
endtask

task automatic csr_unmapped();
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
    direct_expect_read(holes[i], 0, WTS_AXI_SLVERR, "unmapped read");
    direct_expect_write(holes[i], 32'hFFFF_FFFF, WTS_AXI_SLVERR, "unmapped write");
  end
  for (int offset = 1; offset < 4; offset++) begin
    direct_expect_read({8'h00, WTS_REG_ID} + offset, 0, WTS_AXI_SLVERR, "unaligned read");
    direct_expect_write({8'h00, WTS_REG_SCRATCH} + offset, 32'hFFFF_FFFF, WTS_AXI_SLVERR,
                 "unaligned write");
  end
  direct_expect_read({8'h00, WTS_REG_SCRATCH}, 0, WTS_AXI_OKAY, "unaligned write ignored");
  direct_expect_read({8'h00, WTS_REG_ID}, WTS_ID_VALUE, WTS_AXI_OKAY, "read after errors");
endtask

task automatic csr_order();
  $display("test: write address and data in either order, back to back");
  for (int order = 0; order < 3; order++) begin
    for (int gap = 1; gap < 6; gap += 2) begin
      logic [31:0] wdata = $urandom;
      direct_gap = gap;
      direct_write_full({8'h00, WTS_REG_SCRATCH}, wdata, 4'hF, order, csr_resp);
      check(csr_resp == WTS_AXI_OKAY, "ordered write");
      direct_expect_read({8'h00, WTS_REG_SCRATCH}, wdata, WTS_AXI_OKAY, $sformatf(
                  "order %0d gap %0d", order, gap));
    end
  end
  direct_gap = 3;

  // Reads and writes in flight at once, responses in order
  fork
    for (int k = 0; k < 24; k++) begin
      logic [1:0] wresp;
      direct_write(
          WTS_WIN_CLASS + 20'(k % NUM_PORTS) * WTS_PORT_STRIDE +
                 20'(k % 8) * WTS_CLASS_STRIDE + WTS_REG_CLASS_IDLE_SLOPE,
          32'(k * 77 + 1), wresp);
      check(wresp == WTS_AXI_OKAY, "back-to-back write");
    end
    for (int k = 0; k < 40; k++) begin
      logic [31:0] rdata;
      logic [ 1:0] rresp;
      direct_read((k % 2) ? {8'h00, WTS_REG_VERSION} : 20'h00024, rdata, rresp);
      check(
          (k % 2) ? (rresp == WTS_AXI_OKAY && rdata == WTS_VERSION_VALUE)
            : (rresp == WTS_AXI_SLVERR),
          "back-to-back read");
    end
  join
  for (int k = 0; k < 24; k++) begin
    direct_expect_read(
        WTS_WIN_CLASS + 20'(k % NUM_PORTS) * WTS_PORT_STRIDE +
                20'(k % 8) * WTS_CLASS_STRIDE + WTS_REG_CLASS_IDLE_SLOPE,
        32'(k * 77 + 1), WTS_AXI_OKAY, "back-to-back write landed");
    direct_write(
        WTS_WIN_CLASS + 20'(k % NUM_PORTS) * WTS_PORT_STRIDE +
               20'(k % 8) * WTS_CLASS_STRIDE + WTS_REG_CLASS_IDLE_SLOPE,
        0, csr_resp);
  end
endtask

task automatic csr_irq();
  $display("test: interrupt set, mask and clear");
  direct_write({8'h00, WTS_REG_IRQ_STATUS}, 32'h7FF, csr_resp);
  direct_write(WTS_WIN_TABLE + WTS_REG_TBL_CMD, {24'd0, WTS_TBL_OP_READ, 4'd15}, csr_resp);
  direct_expect_read(WTS_WIN_TABLE + WTS_REG_TBL_STATUS, {24'd0, WTS_TBL_BAD_TABLE, 4'd0}, WTS_AXI_OKAY,
              "BAD_TABLE status");
  direct_expect_read({8'h00, WTS_REG_IRQ_STATUS}, 32'h1, WTS_AXI_OKAY, "TABLE_DONE set");
  check(!irq, "irq while masked");
  direct_write({8'h00, WTS_REG_IRQ_ENABLE}, 32'h1, csr_resp);
  repeat (2) @(negedge clk);
  check(irq, "irq when enabled");
  direct_write({8'h00, WTS_REG_IRQ_STATUS}, 32'h0, csr_resp);
  repeat (2) @(negedge clk);
  check(irq, "write of zero keeps the bit");
  direct_write_full({8'h00, WTS_REG_IRQ_STATUS}, 32'h1, 4'b1110, AXIL_TOGETHER, csr_resp);
  repeat (2) @(negedge clk);
  check(irq, "clear without its byte lane keeps the bit");
  direct_write({8'h00, WTS_REG_IRQ_STATUS}, 32'h1, csr_resp);
  repeat (2) @(negedge clk);
  check(!irq, "irq after clear");
  direct_write({8'h00, WTS_REG_IRQ_ENABLE}, 32'h0, csr_resp);
endtask

task automatic csr_counters();
  int waited = 0;
  $display("test: counters after the sweep");
  do begin
    direct_read({8'h00, WTS_REG_STATUS}, csr_data, csr_resp);
    waited++;
  end while (!csr_data[WTS_STATUS_CSR_INIT] && waited < 2000);
  check(csr_data[WTS_STATUS_CSR_INIT], "csr sweep finished");
  check(csr_data[WTS_STATUS_INIT_DONE] == (&csr_data[8:1]), $sformatf(
        "INIT_DONE in STATUS 0x%03x", csr_data[8:0]));
  for (int p = 0; p < NUM_PORTS; p += 5) begin
    direct_expect_read(WTS_WIN_STAT_PORT + p * WTS_STAT_PORT_STRIDE + WTS_STAT_TX_OCTETS, 0,
                WTS_AXI_OKAY, "TX_OCTETS low");
    direct_expect_read(WTS_WIN_STAT_PORT + p * WTS_STAT_PORT_STRIDE + WTS_STAT_TX_OCTETS + 4, 0,
                WTS_AXI_OKAY, "TX_OCTETS high");
  end
  direct_expect_read({8'h00, WTS_REG_LEARN_FAIL_LO}, 0, WTS_AXI_OKAY, "LEARN_FAIL");
  direct_expect_read(WTS_WIN_STAT_FRER + 255 * WTS_STAT_FRER_STRIDE + 8 * 8, 0, WTS_AXI_OKAY,
              "last FRER counter");
  direct_expect_read(WTS_WIN_STAT_FILTER + 1023 * WTS_STAT_FILTER_STRIDE + WTS_STAT_FILTER_METER_DROP, 0,
              WTS_AXI_OKAY, "last filter counter");
endtask

task automatic csr_outputs();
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
  direct_write(WTS_WIN_PORT + 4 * WTS_PORT_STRIDE + WTS_REG_PORT_VLAN, 32'hA123, csr_resp);
  check(dut.csr_port_pvid[4*12+:12] == 12'h123 && dut.csr_port_default_pcp[4*3+:3] == 3'd5,
        "PVID and default PCP outputs");
  direct_write(WTS_WIN_PORT + 4 * WTS_PORT_STRIDE + WTS_REG_PORT_VLAN, 32'h1, csr_resp);
  direct_write(WTS_WIN_CLASS + 11 * WTS_PORT_STRIDE + 7 * WTS_CLASS_STRIDE + WTS_REG_CLASS_MAX_SDU,
             32'd300, csr_resp);
  check(dut.csr_class_max_sdu[(11*8+7)*11+:11] == 300, "class max SDU output");
  direct_write(WTS_WIN_CLASS + 11 * WTS_PORT_STRIDE + 7 * WTS_CLASS_STRIDE + WTS_REG_CLASS_MAX_SDU,
             32'd0, csr_resp);
endtask

// Whole register test, started in the cycle reset ends
task automatic test_csr_top_regs();
  direct_init();
  csr_build_map();
  csr_first_cycle();
  csr_reset_values();
  csr_table_wait();
  csr_outputs();
  csr_access_types();
  csr_saturation();
  csr_strobes();
  csr_unmapped();
  csr_order();
  csr_irq();
  csr_counters();
  direct_on = 1'b0;
endtask

// Management interface tests

`include "wts_ptp.vh"
`include "wts_tas.vh"

localparam int MGMT_POLL_LIMIT = 20000;
localparam logic [19:0] MGMT_SCRATCH = WTS_WIN_GLOBAL + 20'(WTS_REG_SCRATCH);
localparam logic [19:0] MGMT_ID = WTS_WIN_GLOBAL + 20'(WTS_REG_ID);
localparam logic [19:0] MGMT_IRQ_STATUS = WTS_WIN_GLOBAL + 20'(WTS_REG_IRQ_STATUS);
localparam logic [19:0] MGMT_IRQ_ENABLE = WTS_WIN_GLOBAL + 20'(WTS_REG_IRQ_ENABLE);
localparam logic [19:0] MGMT_STATUS = WTS_WIN_GLOBAL + 20'(WTS_REG_STATUS);
localparam logic [19:0] MGMT_TBL_CMD = WTS_WIN_TABLE + 20'(WTS_REG_TBL_CMD);
localparam logic [19:0] MGMT_TBL_INDEX = WTS_WIN_TABLE + 20'(WTS_REG_TBL_INDEX);
localparam logic [19:0] MGMT_TBL_STATUS = WTS_WIN_TABLE + 20'(WTS_REG_TBL_STATUS);
localparam logic [19:0] MGMT_TBL_DATA0 = WTS_WIN_TABLE + 20'(WTS_REG_TBL_DATA0);
localparam logic [19:0] MGMT_PTP_CTRL = WTS_WIN_PTP + 20'(WTS_PTP_REG_CTRL);
localparam logic [19:0] MGMT_PTP_STATUS = WTS_WIN_PTP + 20'(WTS_PTP_REG_STATUS);
localparam logic [19:0] MGMT_PPS_PERIOD = WTS_WIN_PTP + 20'(WTS_PTP_REG_PPS_PERIOD);
localparam logic [19:0] MGMT_TS_STATUS = WTS_WIN_TX + 20'h000;

// Stream gate register offsets
localparam int SGATE_CTRL = 'h00;
localparam int SGATE_ADMIN_STATE = 'h04;
localparam int SGATE_ADMIN_LIST_LEN = 'h08;
localparam int SGATE_ADMIN_CYCLE_TIME = 'h0C;
localparam int SGATE_ADMIN_BASE_NS = 'h10;
localparam int SGATE_ADMIN_BASE_SEC_LO = 'h14;
localparam int SGATE_ADMIN_BASE_SEC_HI = 'h18;
localparam int SGATE_OPER_STATE = 'h1C;
localparam int SGATE_OPER_LIST_LEN = 'h20;
localparam int SGATE_OPER_CYCLE_TIME = 'h24;
localparam int SGATE_CHANGE_TIME_NS = 'h28;
localparam int SGATE_STATUS = 'h34;
localparam int SGATE_LIMIT = 999_999_999;

// Recovery entry fields
localparam int RECOVERY_LATENT_EN = 3;
localparam int RECOVERY_PATHS_LSB = 4;
localparam int RECOVERY_HIST_LEN_LSB = 8;
localparam int RECOVERY_LIMIT_LSB = 52;
localparam int RECOVERY_PERIOD_LSB = 64;

function automatic logic [19:0] tas_reg(input int p, input logic [11:0] offset);
  return WTS_WIN_TAS + 20'(p * WTS_TAS_PORT_STRIDE) + 20'(offset);
endfunction

function automatic logic [19:0] sgate_reg(input int gate, input int offset);
  return WTS_WIN_PSFP + 20'(gate * 'h40 + offset);
endfunction

function automatic logic [19:0] ptp_reg(input logic [11:0] offset);
  return WTS_WIN_PTP + 20'(offset);
endfunction

// Hand the bus back to the master of the environment
task automatic direct_release();
  repeat (2) @(negedge clk);
  direct_on = 1'b0;
endtask

// Reads raised back to back while the response channel is held, answers in order
task automatic axil_pipelined_reads(input logic [19:0] addrs[$], input logic [31:0] expected[$],
                                    input logic [1:0] expected_resp[$], input int hold_cycles);
  logic [31:0] data_seen[$];
  logic [1:0] resp_seen[$];
  int taken_while_held = 0;
  fork
    begin
      foreach (addrs[i]) begin
        direct_arvalid = 1'b1;
        direct_araddr = addrs[i];
        direct_arprot = 3'($urandom);
        while (!s_axil_arready) @(negedge clk);
        if (!direct_rready) taken_while_held++;
        @(negedge clk);
        direct_arvalid = 1'b0;
      end
    end
    begin
      direct_rready = 1'b0;
      repeat (hold_cycles) @(negedge clk);
      direct_rready = 1'b1;
      while (data_seen.size() < addrs.size()) begin
        if (s_axil_rvalid) begin
          data_seen.push_back(s_axil_rdata);
          resp_seen.push_back(s_axil_rresp);
        end
        @(negedge clk);
      end
      direct_rready = 1'b0;
    end
  join
  note($sformatf("%0d reads answered, %0d addresses taken while the response was held",
                 data_seen.size(), taken_while_held));
  foreach (addrs[i]) begin
    check(resp_seen[i] == expected_resp[i] && data_seen[i] == expected[i],
          $sformatf("pipelined read %0d of %05x: %08x response %0d, expected %08x response %0d", i,
                    addrs[i], data_seen[i], resp_seen[i], expected[i], expected_resp[i]));
  end
endtask

// Writes with the address and data channels each at their own random pace
task automatic axil_pipelined_writes(input logic [19:0] addrs[$], input logic [31:0] values[$],
                                     input logic [1:0] expected_resp[$], input int hold_cycles);
  logic [1:0] resp_seen[$];
  fork
    begin
      foreach (addrs[i]) begin
        repeat ($urandom_range(0, 4)) @(negedge clk);
        direct_awvalid = 1'b1;
        direct_awaddr = addrs[i];
        direct_awprot = 3'($urandom);
        while (!s_axil_awready) @(negedge clk);
        @(negedge clk);
        direct_awvalid = 1'b0;
      end
    end
    begin
      foreach (values[i]) begin
        repeat ($urandom_range(0, 4)) @(negedge clk);
        direct_wvalid = 1'b1;
        direct_wdata = values[i];
        direct_wstrb = 4'hF;
        while (!s_axil_wready) @(negedge clk);
        @(negedge clk);
        direct_wvalid = 1'b0;
      end
    end
    begin
      direct_bready = 1'b0;
      repeat (hold_cycles) @(negedge clk);
      direct_bready = 1'b1;
      while (resp_seen.size() < addrs.size()) begin
        if (s_axil_bvalid) resp_seen.push_back(s_axil_bresp);
        @(negedge clk);
      end
      direct_bready = 1'b0;
    end
  join
  foreach (addrs[i]) begin
    check(resp_seen[i] == expected_resp[i],
          $sformatf("pipelined write %0d of %05x: response %0d, expected %0d", i, addrs[i],
                    resp_seen[i], expected_resp[i]));
  end
endtask

// Requests held through a core reset are taken at the second edge after it
task automatic axil_core_reset_requests();
  int taken_in_reset = 0;
  longint release_cycle;
  longint read_taken = -1;
  longint address_taken = -1;
  longint data_taken = -1;
  logic [31:0] data;
  logic [1:0] read_resp;
  logic [1:0] write_resp;

  note("core reset with a read, a write address and write data waiting");
  core_reset = 1'b1;
  repeat (2) @(negedge clk);
  direct_arvalid = 1'b1;
  direct_araddr = MGMT_ID;
  direct_awvalid = 1'b1;
  direct_awaddr = MGMT_SCRATCH;
  direct_wvalid = 1'b1;
  direct_wdata = 32'hC0DE_0001;
  direct_wstrb = 4'hF;
  repeat (24) begin
    @(negedge clk);
    taken_in_reset += int'(s_axil_arready) + int'(s_axil_awready) + int'(s_axil_wready);
  end
  check(taken_in_reset == 0, $sformatf("%0d AXI4-Lite ready cycles with a request waiting in reset",
                                       taken_in_reset));

  // Release and watch every channel take its request
  core_reset = 1'b0;
  release_cycle = cycle;
  fork
    begin
      while (!s_axil_arready) @(negedge clk);
      read_taken = cycle + 1;
      @(negedge clk);
      direct_arvalid = 1'b0;
      direct_rready = 1'b1;
      while (!s_axil_rvalid) @(negedge clk);
      data = s_axil_rdata;
      read_resp = s_axil_rresp;
      @(negedge clk);
      direct_rready = 1'b0;
    end
    begin
      while (!s_axil_awready) @(negedge clk);
      address_taken = cycle + 1;
      @(negedge clk);
      direct_awvalid = 1'b0;
    end
    begin
      while (!s_axil_wready) @(negedge clk);
      data_taken = cycle + 1;
      @(negedge clk);
      direct_wvalid = 1'b0;
    end
  join
  direct_bready = 1'b1;
  while (!s_axil_bvalid) @(negedge clk);
  write_resp = s_axil_bresp;
  @(negedge clk);
  direct_bready = 1'b0;
  check(read_taken == release_cycle + 2 && address_taken == release_cycle + 2 &&
            data_taken == release_cycle + 2,
        $sformatf("requests taken at edges %0d, %0d and %0d after the release, expected 2",
                  read_taken - release_cycle, address_taken - release_cycle,
                  data_taken - release_cycle));
  check(read_resp == WTS_AXI_OKAY && data == WTS_ID_VALUE,
        $sformatf("ID read through the reset: %08x, response %0d", data, read_resp));
  check(write_resp == WTS_AXI_OKAY, $sformatf("SCRATCH write through the reset: response %0d",
                                              write_resp));
  direct_expect_read(MGMT_SCRATCH, 32'hC0DE_0001, WTS_AXI_OKAY, "SCRATCH written through the reset");
endtask

// A port in reset takes no word, and its frame is taken once the reset ends
task automatic axil_port_reset_rx(input int r);
  int offered = 0;
  int taken = 0;
  bit reached;
  logic [31:0] data;
  longint reset_cycles = 0;

  note($sformatf("port %0d reset with a frame waiting on each receive stream", r));
  rx_expect_ready[r] = 0;
  bench.reg_write(WTS_WIN_GLOBAL + 20'(WTS_REG_PORT_RESET), 32'(1 << r));
  wait_port_reset(r, 1'b1, 20000, reached);
  check(reached, $sformatf("port %0d entered reset", r));
  void'(bench.send(r, 1'b0, wire_frame(48'hFFFF_FFFF_FFFF, station(700 + r), no_tags, 200)));
  void'(bench.send(r, 1'b1, wire_frame(48'hFFFF_FFFF_FFFF, station(700 + r), no_tags, 120)));
  fork
    begin
      bench.wait_cycles(3000);
      bench.reg_read(bench.port_reg(r, WTS_REG_PORT_CTRL), data);
      check(data == model.port_ctrl[r], $sformatf("port %0d PORT_CTRL in reset: %08x", r, data));
      bench.reg_write(WTS_WIN_GLOBAL + 20'(WTS_REG_PORT_RESET), 32'h0);
    end
    begin
      while (!dut.csr_port_rst[r]) @(negedge clk);
      while (dut.csr_port_rst[r]) begin
        offered += int'(rx_e_tvalid[r]) + int'(rx_p_tvalid[r]);
        taken += int'(rx_e_tvalid[r] && rx_e_tready[r]) + int'(rx_p_tvalid[r] && rx_p_tready[r]);
        reset_cycles++;
        @(negedge clk);
      end
    end
  join

  // Receive ready rises in the cycle after the reset falls
  bench.wait_cycles(4);
  rx_expect_ready[r] = 1;
  check(offered > 0 && taken == 0,
        $sformatf("port %0d in reset for %0d cycles: words offered in %0d, taken in %0d", r,
                  reset_cycles, offered, taken));
  bench.drain();
  bench.expect_delivered("frames waiting through the port reset");
  bench.reg_write(MGMT_IRQ_STATUS, 32'h7FF);
endtask

task automatic test_axil();
  logic [19:0] addrs[$];
  logic [31:0] values[$];
  logic [1:0] responses[$];
  logic [19:0] holes[$];
  logic [31:0] data;
  logic [1:0] resp;
  int r = $urandom_range(0, NUM_PORTS - 1);

  direct_init();
  axil_core_reset_requests();

  // Pipelined reads of plain registers, holes, a unit window and a counter
  note("reads raised back to back with the responses held");
  direct_write(MGMT_SCRATCH, 32'h5A5A_1234, resp);
  addrs = '{MGMT_ID, WTS_WIN_GLOBAL + 20'(WTS_REG_VERSION), 20'h00024, MGMT_SCRATCH,
            ptp_reg(WTS_PTP_REG_ADDEND_HI), WTS_WIN_FRER, tas_reg(NUM_PORTS - 1,
            WTS_TAS_REG_OPER_GATE_STATES), bench.port_stat(2, WTS_STAT_RX_FRAMES),
            WTS_WIN_GLOBAL + 20'(WTS_REG_CAPABILITY)};
  values = '{WTS_ID_VALUE, WTS_VERSION_VALUE, 32'h0, 32'h5A5A_1234, 32'h2, 32'h0, 32'hFF, 32'h0,
             {16'(NUM_CELLS), 8'(FAST_PORT_BASE), 8'(NUM_PORTS)}};
  responses = '{WTS_AXI_OKAY, WTS_AXI_OKAY, WTS_AXI_SLVERR, WTS_AXI_OKAY, WTS_AXI_OKAY,
                WTS_AXI_SLVERR, WTS_AXI_OKAY, WTS_AXI_OKAY, WTS_AXI_OKAY};
  axil_pipelined_reads(addrs, values, responses, 30);
  axil_pipelined_reads(addrs, values, responses, 0);

  // Pipelined writes with errors among them, responses in order
  note("writes with address and data at their own pace, responses held");
  addrs = '{MGMT_SCRATCH, 20'h0002C, MGMT_SCRATCH, MGMT_PPS_PERIOD, WTS_WIN_FRER + 20'h100,
            MGMT_SCRATCH};
  values = '{32'h1111_0001, 32'hFFFF_FFFF, 32'h2222_0002, 32'h0001_2345, 32'h1, 32'h3333_0003};
  responses = '{WTS_AXI_OKAY, WTS_AXI_SLVERR, WTS_AXI_OKAY, WTS_AXI_OKAY, WTS_AXI_SLVERR,
                WTS_AXI_OKAY};
  axil_pipelined_writes(addrs, values, responses, 25);
  direct_expect_read(MGMT_SCRATCH, 32'h3333_0003, WTS_AXI_OKAY, "last pipelined write");
  direct_expect_read(MGMT_PPS_PERIOD, 32'h0001_2345, WTS_AXI_OKAY, "pipelined unit write");
  direct_expect_write(MGMT_PPS_PERIOD, 32'h0, WTS_AXI_OKAY, "restore PPS_PERIOD");

  // Long gaps in either order, and a read served while a write waits for its data
  note("write address and data far apart, a read in between");
  for (int order = AXIL_AW_FIRST; order <= AXIL_W_FIRST; order++) begin
    logic [31:0] value = $urandom;
    direct_gap = 40;
    direct_write_full(MGMT_SCRATCH, value, 4'hF, order, resp);
    check(resp == WTS_AXI_OKAY, $sformatf("write with a 40-cycle gap, order %0d", order));
    direct_expect_read(MGMT_SCRATCH, value, WTS_AXI_OKAY, $sformatf("order %0d gap 40", order));
  end
  direct_gap = 3;
  fork
    begin
      direct_send_aw(MGMT_SCRATCH);
      repeat (60) @(negedge clk);
      direct_send_w(32'hABCD_0042, 4'hF);
      direct_bready = 1'b1;
      while (!s_axil_bvalid) @(negedge clk);
      check(s_axil_bresp == WTS_AXI_OKAY, "write completed after its late data");
      @(negedge clk);
      direct_bready = 1'b0;
    end
    begin
      longint start = cycle;
      repeat (5) @(negedge clk);
      direct_read(MGMT_ID, data, resp);
      check(resp == WTS_AXI_OKAY && data == WTS_ID_VALUE && cycle - start < 50,
            $sformatf("read while a write waits for data: %08x after %0d cycles", data,
                      cycle - start));
    end
  join
  direct_expect_read(MGMT_SCRATCH, 32'hABCD_0042, WTS_AXI_OKAY, "write with late data");

  // Addresses that every section leaves unmapped
  note("SLVERR for unmapped addresses of every window");
  holes = '{bench.port_stat(0, 10'h058), bench.port_stat(0, 10'h110), bench.port_stat(0, 10'h280),
            bench.port_stat(NUM_PORTS - 1, 10'h3FC), WTS_WIN_STAT_FILTER + 20'h28,
            WTS_WIN_STAT_FILTER + 20'(1023 * WTS_STAT_FILTER_STRIDE + 'h38),
            WTS_WIN_STAT_FRER + 20'h0, WTS_WIN_STAT_FRER + 20'h50, 20'h7C000, WTS_WIN_FRER,
            WTS_WIN_FRER + 20'hFFFC, 20'h21000, WTS_WIN_PSFP + 20'hFFFC,
            tas_reg(0, 12'h054), tas_reg(NUM_PORTS, 12'h000), ptp_reg(12'h008), ptp_reg(12'h0B4),
            WTS_WIN_TX + 20'h004, WTS_WIN_TX + 20'h030, WTS_WIN_TABLE + 20'h00C,
            WTS_WIN_TABLE + 20'h020, bench.port_reg(0, 8'h34), bench.class_reg(0, 0, 4'h0) + 20'h80};
  foreach (holes[i]) begin
    direct_read(holes[i], data, resp);
    check(resp == WTS_AXI_SLVERR && data == 0,
          $sformatf("unmapped read of %05x returns %08x with response %0d", holes[i], data, resp));
    direct_expect_write(holes[i], 32'hFFFF_FFFF, WTS_AXI_SLVERR, "unmapped write");
  end

  // A unit window write without every strobe is refused and not forwarded
  direct_write_full(MGMT_PPS_PERIOD, 32'h0000_0777, 4'h3, AXIL_TOGETHER, resp);
  check(resp == WTS_AXI_SLVERR, $sformatf("partial strobe to a unit window: response %0d", resp));
  direct_expect_read(MGMT_PPS_PERIOD, 32'h0, WTS_AXI_OKAY, "partial strobe not forwarded");
  direct_write_full(tas_reg(1, WTS_TAS_REG_ADMIN_CYCLE_TIME), 32'h1234_5678, 4'hE, AXIL_TOGETHER,
                    resp);
  check(resp == WTS_AXI_SLVERR, $sformatf("partial strobe to the tas window: response %0d", resp));
  direct_expect_read(tas_reg(1, WTS_TAS_REG_ADMIN_CYCLE_TIME), 32'h0, WTS_AXI_OKAY,
                     "partial strobe not forwarded to tas");
  direct_expect_read(MGMT_ID, WTS_ID_VALUE, WTS_AXI_OKAY, "read after the errors");
  direct_write(MGMT_SCRATCH, 32'h0, resp);

  // Receive streams of a port in reset
  direct_release();
  bench.wait_init();
  axil_port_reset_rx(r);
  bench.check_counters();
endtask

// Register map of the windows and the status registers
typedef enum {
  MAP_RW,
  MAP_RO,
  MAP_W1C,
  MAP_CLAMP,
  MAP_STAGED,
  MAP_RESET_ONLY
} map_kind_t;

typedef struct {
  string name;
  logic [19:0] addr;
  logic [31:0] reset_value;
  logic [31:0] mask;
  logic [31:0] safe;
  map_kind_t kind;
} map_reg_t;

map_reg_t unit_map[$];

function automatic void unit_map_add(input string name, input logic [19:0] addr,
                                     input logic [31:0] reset_value, input map_kind_t kind,
                                     input logic [31:0] mask = 32'hFFFF_FFFF,
                                     input logic [31:0] safe = 32'hFFFF_FFFF);
  map_reg_t entry;
  entry.name = name;
  entry.addr = addr;
  entry.reset_value = reset_value;
  entry.mask = mask;
  entry.safe = safe;
  entry.kind = kind;
  unit_map.push_back(entry);
endfunction

function automatic logic [31:0] unit_after_write(input map_reg_t entry, input logic [31:0] old_value,
                                                 input logic [31:0] written);
  logic [31:0] field = written & entry.mask;
  case (entry.kind)
    MAP_RW: return field;
    MAP_W1C: return old_value & ~written;
    MAP_CLAMP: return (field > SGATE_LIMIT) ? SGATE_LIMIT : field;
    default: return old_value;
  endcase
endfunction

function automatic void unit_build_map();
  logic [31:0] status_all = 32'h1FF;
  logic [31:0] ns_safe = 32'h1FFF_FFFF;
  int ports[2] = '{0, NUM_PORTS - 1};
  int gates[2] = '{0, 63};
  unit_map = {};
  unit_map_add("STATUS", MGMT_STATUS, status_all, MAP_RO);
  unit_map_add("BUF_FREE", WTS_WIN_GLOBAL + 20'(WTS_REG_BUF_FREE), NUM_CELLS, MAP_RO);
  unit_map_add("BUF_USED", WTS_WIN_GLOBAL + 20'(WTS_REG_BUF_USED), 0, MAP_RO);
  unit_map_add("BUF_INFLIGHT", WTS_WIN_GLOBAL + 20'(WTS_REG_BUF_INFLIGHT), 0, MAP_RO);
  unit_map_add("LEARN_FAIL_LO", WTS_WIN_GLOBAL + 20'(WTS_REG_LEARN_FAIL_LO), 0, MAP_RO);
  unit_map_add("LEARN_FAIL_HI", WTS_WIN_GLOBAL + 20'(WTS_REG_LEARN_FAIL_HI), 0, MAP_RO);
  for (int p = 0; p < NUM_PORTS; p++)
    unit_map_add($sformatf("PORT_STATUS[%0d]", p), bench.port_reg(p, WTS_REG_PORT_STATUS), 0, MAP_RO);
  unit_map_add("TBL_INDEX", MGMT_TBL_INDEX, 0, MAP_RW, 32'hFFFF);
  unit_map_add("TBL_STATUS", MGMT_TBL_STATUS, 0, MAP_RO);
  for (int k = 0; k < 4; k++)
    unit_map_add($sformatf("TBL_DATA%0d", k), MGMT_TBL_DATA0 + 20'(4 * k), 0, MAP_RW);

  // Time base, without the registers that start an action
  unit_map_add("PTP CTRL", MGMT_PTP_CTRL, 0, MAP_RW, 32'hF, 32'hB);
  unit_map_add("PTP STATUS", MGMT_PTP_STATUS, 0, MAP_W1C);
  unit_map_add("ADDEND_LO", ptp_reg(WTS_PTP_REG_ADDEND_LO), WTS_ADDEND_NOMINAL[31:0], MAP_STAGED);
  unit_map_add("ADDEND_HI", ptp_reg(WTS_PTP_REG_ADDEND_HI), 32'h2, MAP_RESET_ONLY);
  unit_map_add("STEP_SEC_LO", ptp_reg(WTS_PTP_REG_STEP_SEC_LO), 0, MAP_RW);
  unit_map_add("STEP_SEC_HI", ptp_reg(WTS_PTP_REG_STEP_SEC_HI), 0, MAP_RW, 32'hFFFF, 32'hFFFF);
  unit_map_add("STEP_NS", ptp_reg(WTS_PTP_REG_STEP_NS), 0, MAP_RW, 32'hFFFF_FFFF, ns_safe);
  unit_map_add("STEP_FRAC", ptp_reg(WTS_PTP_REG_STEP_FRAC), 0, MAP_RW);
  unit_map_add("SLEW_AMOUNT", ptp_reg(WTS_PTP_REG_SLEW_AMOUNT), 0, MAP_RW);
  unit_map_add("SLEW_COUNT", ptp_reg(WTS_PTP_REG_SLEW_COUNT), 0, MAP_RESET_ONLY);
  for (int k = 0; k < 8; k++)
    unit_map_add($sformatf("CAP word %0d", k), ptp_reg(WTS_PTP_REG_CAP0_SEC_LO + 12'(4 * k)), 0,
                 MAP_RO);
  unit_map_add("PPS_START_SEC_LO", ptp_reg(WTS_PTP_REG_PPS_START_SEC_LO), 0, MAP_RW);
  unit_map_add("PPS_START_SEC_HI", ptp_reg(WTS_PTP_REG_PPS_START_SEC_HI), 0, MAP_RW, 32'hFFFF,
               32'hFFFF);
  unit_map_add("PPS_START_NS", ptp_reg(WTS_PTP_REG_PPS_START_NS), 0, MAP_RW, 32'hFFFF_FFFF, ns_safe);
  unit_map_add("PPS_PERIOD", MGMT_PPS_PERIOD, 0, MAP_RW, 32'hFFFF_FFFF, ns_safe);
  unit_map_add("PPS_WIDTH", ptp_reg(WTS_PTP_REG_PPS_WIDTH), 0, MAP_RW, 32'hFFFF_FFFF, ns_safe);

  // Egress timestamps
  unit_map_add("TS_STATUS", MGMT_TS_STATUS, 0, MAP_W1C);
  for (int k = 0; k < 8; k++)
    unit_map_add($sformatf("TS_DATA%0d", k), WTS_WIN_TX + 20'h010 + 20'(4 * k), 0, MAP_RO);

  // Gate control of the first and the last port
  foreach (ports[i]) begin
    int p = ports[i];
    unit_map_add($sformatf("GATE_CTRL[%0d]", p), tas_reg(p, WTS_TAS_REG_GATE_CTRL), 0, MAP_RW,
                 32'h1, 32'h1);
    unit_map_add($sformatf("ADMIN_GATE_STATES[%0d]", p), tas_reg(p, WTS_TAS_REG_ADMIN_GATE_STATES),
                 32'hFF, MAP_RW, 32'hFF);
    unit_map_add($sformatf("ADMIN_LIST_LEN[%0d]", p), tas_reg(p, WTS_TAS_REG_ADMIN_LIST_LEN), 0,
                 MAP_RW, 32'h1FF);
    unit_map_add($sformatf("ADMIN_CYCLE_TIME[%0d]", p), tas_reg(p, WTS_TAS_REG_ADMIN_CYCLE_TIME), 0,
                 MAP_RW);
    unit_map_add($sformatf("ADMIN_CYCLE_EXT[%0d]", p), tas_reg(p, WTS_TAS_REG_ADMIN_CYCLE_EXT), 0,
                 MAP_RW);
    unit_map_add($sformatf("ADMIN_BASE_NS[%0d]", p), tas_reg(p, WTS_TAS_REG_ADMIN_BASE_NS), 0, MAP_RW,
                 32'hFFFF_FFFF, ns_safe);
    unit_map_add($sformatf("ADMIN_BASE_SEC_LO[%0d]", p), tas_reg(p, WTS_TAS_REG_ADMIN_BASE_SEC_LO),
                 0, MAP_RW);
    unit_map_add($sformatf("ADMIN_BASE_SEC_HI[%0d]", p), tas_reg(p, WTS_TAS_REG_ADMIN_BASE_SEC_HI),
                 0, MAP_RW, 32'hFFFF);
    unit_map_add($sformatf("OPER_GATE_STATES[%0d]", p), tas_reg(p, WTS_TAS_REG_OPER_GATE_STATES),
                 32'hFF, MAP_RO);
    for (logic [11:0] offset = WTS_TAS_REG_OPER_LIST_LEN; offset <= WTS_TAS_REG_LATE_FRAMES;
         offset += 12'h4)
      unit_map_add($sformatf("tas %03x[%0d]", offset, p), tas_reg(p, offset), 0, MAP_RO);
  end

  // Stream gates, the first and the last
  foreach (gates[i]) begin
    int g = gates[i];
    unit_map_add($sformatf("SGATE CTRL[%0d]", g), sgate_reg(g, SGATE_CTRL), 0, MAP_RW, 32'h1, 32'h1);
    unit_map_add($sformatf("SGATE ADMIN_STATE[%0d]", g), sgate_reg(g, SGATE_ADMIN_STATE), 32'h1,
                 MAP_RW, 32'h1F);
    unit_map_add($sformatf("SGATE ADMIN_LIST_LEN[%0d]", g), sgate_reg(g, SGATE_ADMIN_LIST_LEN), 0,
                 MAP_RW, 32'h3F);
    unit_map_add($sformatf("SGATE ADMIN_CYCLE_TIME[%0d]", g), sgate_reg(g, SGATE_ADMIN_CYCLE_TIME), 0,
                 MAP_CLAMP, 32'h3FFF_FFFF, 32'h3FFF_FFFF);
    unit_map_add($sformatf("SGATE ADMIN_BASE_NS[%0d]", g), sgate_reg(g, SGATE_ADMIN_BASE_NS), 0,
                 MAP_CLAMP, 32'h3FFF_FFFF, 32'h3FFF_FFFF);
    unit_map_add($sformatf("SGATE ADMIN_BASE_SEC_LO[%0d]", g), sgate_reg(g, SGATE_ADMIN_BASE_SEC_LO),
                 0, MAP_RW);
    unit_map_add($sformatf("SGATE ADMIN_BASE_SEC_HI[%0d]", g), sgate_reg(g, SGATE_ADMIN_BASE_SEC_HI),
                 0, MAP_RW, 32'hFFFF);
    unit_map_add($sformatf("SGATE OPER_STATE[%0d]", g), sgate_reg(g, SGATE_OPER_STATE), 32'h1, MAP_RO);
    for (int offset = SGATE_OPER_LIST_LEN; offset <= SGATE_STATUS; offset += 4)
      unit_map_add($sformatf("sgate %02x[%0d]", offset, g), sgate_reg(g, offset), 0, MAP_RO);
  end
endfunction

task automatic test_reg_map();
  int errors = 0;
  logic [31:0] data;
  logic [1:0] resp;
  logic [31:0] patterns[3];

  bench.wait_init();
  direct_init();
  unit_build_map();

  // Reset values
  note($sformatf("reset value of %0d registers", unit_map.size()));
  foreach (unit_map[i]) begin
    direct_read(unit_map[i].addr, data, resp);
    if (resp != WTS_AXI_OKAY || data != unit_map[i].reset_value) begin
      errors++;
      note($sformatf("  %s at %05x reads %08x response %0d, reset value %08x", unit_map[i].name,
                     unit_map[i].addr, data, resp, unit_map[i].reset_value));
    end
  end
  check(errors == 0, $sformatf("%0d unit registers differ from their reset value", errors));

  // Access types
  errors = 0;
  note($sformatf("access type of %0d registers", unit_map.size()));
  foreach (unit_map[i]) begin
    logic [31:0] current;
    if (unit_map[i].kind == MAP_RESET_ONLY) continue;
    direct_read(unit_map[i].addr, current, resp);
    patterns = '{32'hFFFF_FFFF, 32'h0, $urandom};
    foreach (patterns[k]) begin
      logic [31:0] written = patterns[k] & unit_map[i].safe;
      logic [31:0] expected = unit_after_write(unit_map[i], current, written);
      direct_write(unit_map[i].addr, written, resp);
      if (resp != WTS_AXI_OKAY) begin
        errors++;
        note($sformatf("  %s write %08x response %0d", unit_map[i].name, written, resp));
      end
      direct_read(unit_map[i].addr, data, resp);
      if (data != expected) begin
        errors++;
        note($sformatf("  %s after %08x reads %08x, expected %08x", unit_map[i].name, written,
                       data, expected));
      end
      current = data;
    end
    if (unit_map[i].kind inside {MAP_RW, MAP_CLAMP, MAP_STAGED})
      direct_write(unit_map[i].addr, unit_map[i].reset_value, resp);
  end
  check(errors == 0, $sformatf("%0d unit register access errors", errors));

  // Gate states follow the admin states while no list runs
  direct_write(tas_reg(3, WTS_TAS_REG_ADMIN_GATE_STATES), 32'h5A, resp);
  repeat (8) @(negedge clk);
  check(gate_state[8*3+:8] == 8'h5A, $sformatf("gate_state of port 3 %02x after ADMIN_GATE_STATES 5A",
                                               gate_state[8*3+:8]));
  direct_expect_read(tas_reg(3, WTS_TAS_REG_OPER_GATE_STATES), 32'h5A, WTS_AXI_OKAY,
                     "OPER_GATE_STATES follows the admin states");
  direct_write(tas_reg(3, WTS_TAS_REG_ADMIN_GATE_STATES), 32'hFF, resp);
  direct_write(sgate_reg(9, SGATE_ADMIN_STATE), 32'h1A, resp);
  direct_expect_read(sgate_reg(9, SGATE_OPER_STATE), 32'h1A, WTS_AXI_OKAY,
                     "stream gate OPER_STATE follows ADMIN_STATE");
  direct_write(sgate_reg(9, SGATE_ADMIN_STATE), 32'h1, resp);

  // The active addend stays until the high word is written
  direct_write(ptp_reg(WTS_PTP_REG_ADDEND_LO), 32'hAAAA_0000, resp);
  direct_expect_read(ptp_reg(WTS_PTP_REG_ADDEND_LO), WTS_ADDEND_NOMINAL[31:0], WTS_AXI_OKAY,
                     "ADDEND_LO reads the active addend");
  direct_write(ptp_reg(WTS_PTP_REG_ADDEND_LO), WTS_ADDEND_NOMINAL[31:0], resp);

  // PORT_STATUS shows the verify status and preemption
  tx_verify_status[5] = WTS_VERIFY_SUCCEEDED;
  repeat (4) @(negedge clk);
  direct_expect_read(bench.port_reg(5, WTS_REG_PORT_STATUS), 32'h8, WTS_AXI_OKAY,
                     "PORT_STATUS with verify succeeded");
  direct_write(bench.port_reg(5, WTS_REG_PORT_CTRL), model.port_ctrl[5] | 32'h8, resp);
  repeat (4) @(negedge clk);
  direct_expect_read(bench.port_reg(5, WTS_REG_PORT_STATUS), 32'hA, WTS_AXI_OKAY,
                     "PORT_STATUS with preemption active");
  tx_verify_status[5] = WTS_VERIFY_FAILED;
  repeat (4) @(negedge clk);
  direct_expect_read(bench.port_reg(5, WTS_REG_PORT_STATUS), 32'hC, WTS_AXI_OKAY,
                     "PORT_STATUS with verify failed");
  direct_write(bench.port_reg(5, WTS_REG_PORT_CTRL), model.port_ctrl[5], resp);
  tx_verify_status[5] = WTS_VERIFY_DISABLED;

  // The table command register keeps the last command, and TBL_CMD needs strobe 0
  direct_write(MGMT_IRQ_STATUS, 32'h7FF, resp);
  direct_write_full(MGMT_TBL_CMD, {24'b0, WTS_TBL_OP_READ, 4'd14}, 4'hE, AXIL_TOGETHER, resp);
  repeat (20) @(negedge clk);
  direct_expect_read(MGMT_IRQ_STATUS, 32'h0, WTS_AXI_OKAY, "TBL_CMD without strobe 0 starts nothing");
  direct_write(MGMT_TBL_CMD, {24'b0, WTS_TBL_OP_WRITE, 4'd13}, resp);
  direct_expect_read(MGMT_TBL_CMD, {24'b0, WTS_TBL_OP_WRITE, 4'd13}, WTS_AXI_OKAY,
                     "TBL_CMD reads the last command");
  direct_expect_read(MGMT_TBL_STATUS, {24'b0, WTS_TBL_BAD_TABLE, 4'b0}, WTS_AXI_OKAY,
                     "BAD_TABLE status");
  direct_write(MGMT_IRQ_STATUS, 32'h7FF, resp);
  direct_release();
endtask

// Interrupt of one source against status, mask and clear
task automatic irq_expect(input int source, input string what);
  logic [31:0] data;
  logic [31:0] others = 32'h7FF & ~(32'h1 << source);
  int polls = 0;
  do begin
    bench.reg_read(MGMT_IRQ_STATUS, data);
    polls++;
  end while (!data[source] && polls < 2000);
  check(data == (32'h1 << source), $sformatf("%s: IRQ_STATUS %03x, expected only bit %0d", what,
                                             data, source));
  check(!irq, $sformatf("%s: irq high while masked", what));

  // Mask of every other source keeps the pin low
  bench.reg_write(MGMT_IRQ_ENABLE, others);
  bench.wait_cycles(3);
  check(!irq, $sformatf("%s: irq high with only the other sources enabled", what));
  bench.reg_write(MGMT_IRQ_ENABLE, 32'h1 << source);
  bench.wait_cycles(3);
  check(irq, $sformatf("%s: irq low with its source enabled", what));

  // Clear the other bits, then the bit without its lane, then the bit
  bench.reg_write(MGMT_IRQ_STATUS, others);
  bench.wait_cycles(3);
  bench.reg_read(MGMT_IRQ_STATUS, data);
  check(data[source] && irq, $sformatf("%s: clearing other bits left %03x, irq %0d", what, data, irq));
  begin
    logic [31:0] word = 32'h1 << source;
    logic [1:0] resp;
    logic [3:0] strobes = ~(4'h1 << (source / 8));
    bench.axil_access(1, MGMT_IRQ_STATUS, word, strobes, resp);
  end
  bench.wait_cycles(3);
  bench.reg_read(MGMT_IRQ_STATUS, data);
  check(data[source] && irq, $sformatf("%s: clear without its lane left %03x, irq %0d", what, data,
                                       irq));
  bench.reg_write(MGMT_IRQ_STATUS, 32'h1 << source);
  bench.wait_cycles(3);
  bench.reg_read(MGMT_IRQ_STATUS, data);
  check(!data[source] && !irq, $sformatf("%s: after its clear %03x, irq %0d", what, data, irq));
  bench.reg_write(MGMT_IRQ_ENABLE, 32'h0);
  note($sformatf("interrupt %0d (%s) checked", source, what));
endtask

task automatic irq_clear_all();
  bench.reg_write(MGMT_IRQ_ENABLE, 32'h0);
  bench.reg_write(MGMT_IRQ_STATUS, 32'h7FF);
endtask

// Capture input pulse and the time it stores
task automatic irq_capture(input int input_index);
  logic [31:0] words[4];
  bit [111:0] seen[longint];
  longint raised;
  bit [111:0] stored;
  bit matched = 0;
  ptp_capture_in[input_index] = 1'b1;
  raised = cycle;
  for (int k = 0; k < 6; k++) begin
    @(negedge clk);
    seen[cycle] = ptp_time_out;
  end
  ptp_capture_in[input_index] = 1'b0;
  bench.wait_cycles(20);
  for (int k = 0; k < 4; k++)
    bench.reg_read(ptp_reg(WTS_PTP_REG_CAP0_SEC_LO + 12'(16 * input_index + 4 * k)), words[k]);
  stored = {words[1][15:0], words[0], words[2], words[3]};
  foreach (seen[c]) if (seen[c] == stored) matched = 1;
  check(matched && stored != 0,
        $sformatf("capture %0d stored %0d s %0d ns, not a time of the cycles after cycle %0d",
                  input_index, stored[111:64], stored[63:32], raised));
endtask

// Recovery function with its latent error test
task automatic irq_latent_setup(input int handle, input int index, input bit [47:0] da);
  logic [127:0] data = '0;
  bench.sid_write(WTS_SID_TYPE_NULL, 1, da, handle);
  bench.generator_recovery(handle, index);
  bench.recovery_write(index, 1'b0, 1'b0, 8);
  data[0] = 1'b1;
  data[RECOVERY_LATENT_EN] = 1'b1;
  data[RECOVERY_PATHS_LSB+:4] = 4'd3;
  data[RECOVERY_HIST_LEN_LSB+:6] = 6'd8;
  data[RECOVERY_LIMIT_LSB+:12] = 12'd0;
  data[RECOVERY_PERIOD_LSB+:20] = 20'd20;
  bench.table_expect_ok(WTS_TBL_RECOVERY, WTS_TBL_OP_WRITE, index, data, "latent recovery write");
endtask

function automatic wts_frame rtag_frame(input bit [47:0] da, input bit [47:0] sa, input int seq,
                                       input int length);
  bit [31:0] rtag_word[$] = '{32'hF1C1_0000};
  wts_frame frame = make_frame(da, sa, rtag_word, 16'h0000, length, bench.next_id);
  bench.next_id++;
  frame.data[16] = 8'(seq >> 8);
  frame.data[17] = 8'(seq);
  frame.data[18] = 8'h88;
  frame.data[19] = 8'hB5;
  return frame;
endfunction

// gPTP Sync without tags
function automatic wts_frame sync_frame(input bit [47:0] da, input bit [47:0] sa);
  wts_frame frame = new();
  frame.id = bench.next_id++;
  for (int i = 5; i >= 0; i--) frame.data.push_back(da[8*i+:8]);
  for (int i = 5; i >= 0; i--) frame.data.push_back(sa[8*i+:8]);
  frame.data.push_back(8'h88);
  frame.data.push_back(8'hF7);
  frame.data.push_back(8'h00);
  frame.data.push_back(8'h02);
  frame.data.push_back(8'h00);
  frame.data.push_back(8'd44);
  for (int i = 4; i < 30; i++) frame.data.push_back(8'h00);
  frame.data.push_back(8'(frame.id >> 8));
  frame.data.push_back(8'(frame.id));
  frame.data.push_back(8'h00);
  frame.data.push_back(8'h7F);
  while (frame.data.size() < 60) frame.data.push_back(8'h00);
  return frame;
endfunction

task automatic test_irq();
  logic [31:0] data;
  logic [31:0] time_words[3];
  longint start_ns;
  longint rise_cycle = -1;
  wts_verdict verdict;
  bit [47:0] split_da = 48'h02_00_00_00_0E_00;
  bit [47:0] latent_da = 48'h02_00_00_00_0E_01;
  bit [47:0] full_set[5];
  int copies;

  bench.wait_init();
  irq_clear_all();
  check(!irq, "irq low after reset");

  // Table command
  bench.reg_write(MGMT_TBL_CMD, {24'b0, WTS_TBL_OP_READ, 4'd15});
  irq_expect(WTS_IRQ_TABLE_DONE, "TABLE_DONE");

  // Capture inputs, then both flags set and one cleared
  bench.reg_write(MGMT_PTP_CTRL, 32'h3);
  for (int k = 0; k < 2; k++) begin
    irq_capture(k);
    irq_expect(WTS_IRQ_PTP_CAPTURE0 + k, $sformatf("PTP_CAPTURE%0d", k));
  end
  bench.expect_reg(MGMT_PTP_STATUS, 32'h3, "both capture flags");
  bench.reg_write(MGMT_PTP_STATUS, 32'h1);
  bench.expect_reg(MGMT_PTP_STATUS, 32'h2, "capture 1 flag kept by the clear of flag 0");
  bench.reg_write(MGMT_PTP_STATUS, 32'h2);
  bench.expect_reg(MGMT_PTP_STATUS, 32'h0, "capture flags cleared");
  bench.reg_write(MGMT_PTP_CTRL, 32'h0);
  irq_clear_all();

  // Periodic output 20 us ahead, one edge
  bench.reg_read(ptp_reg(WTS_PTP_REG_TIME_SEC_LO), time_words[0]);
  bench.reg_read(ptp_reg(WTS_PTP_REG_TIME_NS), time_words[1]);
  start_ns = longint'(time_words[1]) + 20_000;
  check(time_words[0] == 0 && start_ns < 1_000_000_000, "time still in its first second");
  bench.reg_write(ptp_reg(WTS_PTP_REG_PPS_START_SEC_LO), 32'h0);
  bench.reg_write(ptp_reg(WTS_PTP_REG_PPS_START_NS), 32'(start_ns));
  bench.reg_write(MGMT_PPS_PERIOD, 32'd500_000);
  bench.reg_write(ptp_reg(WTS_PTP_REG_PPS_WIDTH), 32'd1000);
  bench.reg_write(MGMT_PTP_CTRL, 32'h4);
  begin
    longint previous_ns = longint'(ptp_time_out[63:32]);
    longint begun = cycle;
    while (rise_cycle < 0 && cycle - begun < 20000) begin
      @(negedge clk);
      if (ptp_pps_out) begin
        longint now_ns = longint'(ptp_time_out[63:32]);
        rise_cycle = cycle;
        check(now_ns >= start_ns && previous_ns < start_ns,
              $sformatf("PPS rose at %0d ns, the cycle before at %0d ns, start %0d ns", now_ns,
                        previous_ns, start_ns));
      end
      previous_ns = longint'(ptp_time_out[63:32]);
    end
  end
  check(rise_cycle > 0, "PPS output rose");
  irq_expect(WTS_IRQ_PTP_PPS, "PTP_PPS");
  bench.reg_write(MGMT_PTP_CTRL, 32'h0);
  bench.wait_cycles(10);
  irq_clear_all();

  // Gate list change on port 2 with every gate open, then a refused change
  bench.table_expect_ok(WTS_TBL_GATE_LIST, WTS_TBL_OP_WRITE, 2 * 256, {64'b0, 32'd1000, 32'hFF},
                        "gate list entry");
  bench.reg_write(tas_reg(2, WTS_TAS_REG_ADMIN_LIST_LEN), 32'd1);
  bench.reg_write(tas_reg(2, WTS_TAS_REG_ADMIN_CYCLE_TIME), 32'd1000);
  irq_clear_all();
  bench.reg_write(tas_reg(2, WTS_TAS_REG_GATE_CTRL), 32'h3);
  irq_expect(WTS_IRQ_TAS_CHANGE, "TAS_CHANGE");
  bench.reg_write(tas_reg(4, WTS_TAS_REG_GATE_CTRL), 32'h3);
  irq_expect(WTS_IRQ_TAS_ERROR, "TAS_ERROR");
  bench.expect_reg(tas_reg(4, WTS_TAS_REG_CHANGE_ERRORS), 32'h1, "CHANGE_ERRORS of a refused change");
  bench.reg_write(tas_reg(2, WTS_TAS_REG_GATE_CTRL), 32'h0);
  bench.reg_write(tas_reg(4, WTS_TAS_REG_GATE_CTRL), 32'h0);

  // Blocking of an oversize frame
  bench.sid_write(WTS_SID_TYPE_NULL, 1, split_da, 7);
  bench.filter_write(7, 1'b1, 1'b0, 8'hFF, 100);
  irq_clear_all();
  void'(bench.send(1, 1'b0, wire_frame(split_da, station(801), no_tags, 300)));
  bench.drain();
  irq_expect(WTS_IRQ_PSFP_BLOCKED, "PSFP_BLOCKED");

  // Latent error after a frame on three paths
  irq_latent_setup(9, 4, latent_da);
  irq_clear_all();
  void'(bench.send(2, 1'b0, rtag_frame(latent_da, station(802), 10, 100)));
  bench.drain();
  irq_expect(WTS_IRQ_FRER_LATENT, "FRER_LATENT");
  // Stop the latent error test, which repeats every period while the difference stands
  bench.recovery_write(4, 1'b0, 1'b0, 8);

  // Two-step timestamp of a flooded Sync
  irq_clear_all();
  verdict = bench.send(3, 1'b0, sync_frame(48'hFFFF_FFFF_FFFF, station(803)));
  copies = verdict.copies.size();
  bench.drain();
  irq_expect(WTS_IRQ_TWO_STEP, "TWO_STEP");
  bench.reg_read(MGMT_TS_STATUS, data);
  check(data[4:0] == 5'(copies), $sformatf("TS_STATUS %03x with %0d copies sent", data, copies));
  for (int k = 0; k < copies; k++) for (int w = 0; w < 8; w++)
    bench.reg_read(WTS_WIN_TX + 20'h010 + 20'(4 * w), data);
  bench.expect_reg(MGMT_TS_STATUS, 32'h0, "timestamp FIFO read empty");

  // Learning into a set that holds four static entries
  for (int k = 0; k < 5; k++) full_set[k] = 48'((k << 11) | (5 ^ k));
  for (int k = 1; k < 5; k++) bench.mac_insert(1, full_set[k], 12'h008, 1'b1);
  irq_clear_all();
  void'(bench.send(6, 1'b0, wire_frame(48'hFFFF_FFFF_FFFF, full_set[0], no_tags, 64)));
  bench.drain();
  irq_expect(WTS_IRQ_LEARN_FAIL, "LEARN_FAIL");
  bench.expect_stat(WTS_WIN_GLOBAL + 20'(WTS_REG_LEARN_FAIL_LO), model.learn_fail, "LEARN_FAIL");

  // Port reset
  bench.reg_write(WTS_WIN_GLOBAL + 20'(WTS_REG_PORT_RESET), 32'h1 << 7);
  begin
    bit reached;
    rx_expect_ready[7] = 0;
    wait_port_reset(7, 1'b1, 20000, reached);
    check(reached, "port 7 entered reset");
    bench.reg_write(WTS_WIN_GLOBAL + 20'(WTS_REG_PORT_RESET), 32'h0);
    wait_port_reset(7, 1'b0, 20000, reached);
    check(reached, "port 7 left reset");
    bench.wait_cycles(4);
    rx_expect_ready[7] = 1;
  end
  irq_expect(WTS_IRQ_PORT_RESET_DONE, "PORT_RESET_DONE");

  // Two sources at once, one cleared
  bench.reg_write(MGMT_TBL_CMD, {24'b0, WTS_TBL_OP_READ, 4'd15});
  bench.reg_write(tas_reg(5, WTS_TAS_REG_GATE_CTRL), 32'h3);
  bench.wait_cycles(50);
  bench.reg_write(MGMT_IRQ_ENABLE, 32'h7FF);
  bench.expect_reg(MGMT_IRQ_STATUS, (32'h1 << WTS_IRQ_TABLE_DONE) | (32'h1 << WTS_IRQ_TAS_ERROR),
                   "TABLE_DONE and TAS_ERROR");
  bench.reg_write(MGMT_IRQ_STATUS, 32'h1 << WTS_IRQ_TABLE_DONE);
  bench.wait_cycles(3);
  bench.expect_reg(MGMT_IRQ_STATUS, 32'h1 << WTS_IRQ_TAS_ERROR, "TAS_ERROR kept");
  check(irq, "irq stays high for the bit left");
  bench.reg_write(MGMT_IRQ_ENABLE, 32'h1 << WTS_IRQ_TABLE_DONE);
  bench.wait_cycles(3);
  check(!irq, "irq low once the bit left is masked");
  irq_clear_all();
  bench.reg_write(tas_reg(5, WTS_TAS_REG_GATE_CTRL), 32'h0);
  bench.check_counters();
endtask

// Table commands raised in the first cycle after reset wait for their owner's sweep
task automatic init_table_after_reset(input logic [3:0] id, input int owner_bit);
  logic [31:0] status;
  logic [31:0] table_status;
  logic [31:0] data;
  logic [1:0] resp;
  logic [127:0] entry;
  longint release_cycle;
  int busy_polls = 0;
  int early = 0;
  int status_errors = 0;
  int polls = 0;

  core_reset = 1'b1;
  repeat (8) @(negedge clk);
  core_reset = 1'b0;
  release_cycle = cycle;
  direct_write(MGMT_TBL_CMD, {24'b0, WTS_TBL_OP_READ, id}, resp);
  check(resp == WTS_AXI_OKAY, $sformatf("TBL_CMD in the first cycle: response %0d", resp));

  // Overrun of a write while busy
  direct_write(MGMT_TBL_INDEX, 32'd5, resp);
  direct_read(MGMT_TBL_STATUS, table_status, resp);
  check(table_status[WTS_TBL_STATUS_BUSY] && table_status[WTS_TBL_STATUS_OVERRUN],
        $sformatf("table %0d: TBL_STATUS %02x after a write while busy", id, table_status));
  direct_expect_read(MGMT_TBL_INDEX, 32'd0, WTS_AXI_OKAY, "TBL_INDEX kept while busy");

  // Busy until the owner's STATUS bit, read in that order
  do begin
    direct_read(MGMT_TBL_STATUS, table_status, resp);
    direct_read(MGMT_STATUS, status, resp);
    polls++;
    if (table_status[WTS_TBL_STATUS_BUSY]) busy_polls++;
    else if (!status[owner_bit]) early++;
    if (status[WTS_STATUS_INIT_DONE] && status[8:1] != 8'hFF) status_errors++;
  end while (table_status[WTS_TBL_STATUS_BUSY] && polls < MGMT_POLL_LIMIT);
  check(busy_polls > 0 && early == 0,
        $sformatf("table %0d: busy in %0d polls, idle before bit %0d of STATUS in %0d", id,
                  busy_polls, owner_bit, early));
  check(status_errors == 0, $sformatf("INIT_DONE without every unit done in %0d polls",
                                      status_errors));
  check(table_status[WTS_TBL_STATUS_CODE_LSB+:4] == WTS_TBL_OK,
        $sformatf("table %0d: status %0d after the sweep", id,
                  table_status[WTS_TBL_STATUS_CODE_LSB+:4]));
  for (int k = 0; k < 4; k++) begin
    direct_read(MGMT_TBL_DATA0 + 20'(4 * k), data, resp);
    entry[32*k+:32] = data;
  end
  check((entry & table_defined_bits(id)) == table_reset_entry(id, 0),
        $sformatf("table %0d entry 0 after the sweep %032x", id, entry));

  // The next command clears the overrun
  direct_write(MGMT_TBL_CMD, {24'b0, WTS_TBL_OP_READ, 4'd15}, resp);
  direct_read(MGMT_TBL_STATUS, table_status, resp);
  check(!table_status[WTS_TBL_STATUS_OVERRUN] &&
            table_status[WTS_TBL_STATUS_CODE_LSB+:4] == WTS_TBL_BAD_TABLE,
        $sformatf("table %0d: TBL_STATUS %02x after the next command", id, table_status));
  note($sformatf("table %0d: busy until %0d cycles after reset", id, cycle - release_cycle));
endtask

// A counter read and a register write raised in the first cycle after reset
task automatic init_counter_after_reset();
  logic [31:0] data;
  logic [31:0] status;
  logic [1:0] read_resp;
  logic [1:0] write_resp;
  longint release_cycle;
  longint write_answer = -1;
  longint read_answer = -1;
  int polls = 0;

  core_reset = 1'b1;
  repeat (8) @(negedge clk);
  core_reset = 1'b0;
  release_cycle = cycle;
  fork
    begin
      direct_write(MGMT_SCRATCH, 32'h600D_0001, write_resp);
      write_answer = cycle;
    end
    begin
      direct_read(bench.port_stat(1, WTS_STAT_TX_FRAMES), data, read_resp);
      read_answer = cycle;
    end
  join
  check(write_resp == WTS_AXI_OKAY && write_answer - release_cycle < 16,
        $sformatf("SCRATCH write of the first cycle answered after %0d cycles, response %0d",
                  write_answer - release_cycle, write_resp));
  check(read_resp == WTS_AXI_OKAY && data == 0 && read_answer - release_cycle >= CSR_SWEEP_CYCLES,
        $sformatf("counter read of the first cycle: %08x response %0d after %0d cycles", data,
                  read_resp, read_answer - release_cycle));
  direct_read(MGMT_STATUS, status, read_resp);
  check(status[WTS_STATUS_CSR_INIT], $sformatf("STATUS %03x after the counter read", status));
  direct_expect_read(MGMT_SCRATCH, 32'h600D_0001, WTS_AXI_OKAY, "SCRATCH of the first cycle");

  // Every sweep ends
  do begin
    direct_read(MGMT_STATUS, status, read_resp);
    polls++;
  end while (!status[WTS_STATUS_INIT_DONE] && polls < MGMT_POLL_LIMIT);
  check(status[8:0] == 9'h1FF, $sformatf("STATUS %03x after the sweeps", status));
endtask

task automatic test_init();
  logic [3:0] ids[9] = '{WTS_TBL_MAC, WTS_TBL_VLAN, WTS_TBL_SID, WTS_TBL_FILTER, WTS_TBL_GEN,
                         WTS_TBL_GATE_LIST, WTS_TBL_SGATE_LIST, WTS_TBL_METER, WTS_TBL_RECOVERY};
  int owners[9] = '{WTS_STATUS_FDB_INIT, WTS_STATUS_FDB_INIT, WTS_STATUS_PRS_INIT,
                    WTS_STATUS_PSFP_INIT, WTS_STATUS_FRER_INIT, WTS_STATUS_TAS_INIT,
                    WTS_STATUS_PSFP_INIT, WTS_STATUS_PSFP_INIT, WTS_STATUS_FRER_INIT};
  direct_init();
  foreach (ids[i]) begin
    note($sformatf("core reset, table %0d command in the first cycle", ids[i]));
    init_table_after_reset(ids[i], owners[i]);
  end
  note("core reset, counter read and register write in the first cycle");
  init_counter_after_reset();
  direct_release();
  bench.wait_init();
  void'(bench.send(0, 1'b0, wire_frame(48'hFFFF_FFFF_FFFF, station(900), no_tags, 64)));
  bench.drain();
  bench.expect_delivered("broadcast after the resets");
endtask

// 64-bit counters read while they count at line rate
task automatic counter_watch(input logic [19:0] addr, input int p, input longint stop,
                             output int reads);
  longint previous = 0;
  reads = 0;
  while (cycle < stop) begin
    logic [31:0] low;
    logic [31:0] high;
    longint value;
    longint bound;
    bench.reg_read(addr, low);
    bench.reg_read(WTS_WIN_STAT_FILTER + 20'(3 * WTS_STAT_FILTER_STRIDE), high);
    bench.reg_read(addr + 20'd4, high);
    bound = model.rx_octets[p];
    value = longint'({high, low});
    check(value >= previous && value <= bound && high == 0,
          $sformatf("RX_OCTETS of port %0d read %0d after %0d, model at most %0d", p, value,
                    previous, bound));
    previous = value;
    reads++;
  end
endtask

task automatic test_counter_read();
  int source = FAST_PORT_BASE;
  int target = FAST_PORT_BASE + 1;
  int sent;
  int reads;
  longint stop;

  bench.wait_init();
  learn_stations();
  note($sformatf("64-byte frames at line rate from port %0d to port %0d, counters read meanwhile",
                 source, target));
  traffic_stop = 0;
  stop = cycle + 60_000;
  fork
    feed_stream(source, 1'b0, station(target), station(source), no_tags, 64, 64, 0, stop, sent);
    counter_watch(bench.port_stat(source, WTS_STAT_RX_OCTETS), source, stop, reads);
  join
  note($sformatf("%0d frames sent, RX_OCTETS read %0d times while counting", sent, reads));
  check(reads > 20, "counter read often while counting");
  bench.drain();
  bench.expect_delivered("line-rate counting");
  bench.check_counters();
endtask

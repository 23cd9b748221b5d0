// Table contents after reset

module tb_top_tables;

  `include "wts_defs.vh"
  `include "wts_regs.vh"
  `include "wts_csr.vh"

  localparam int NUM_PORTS = 12;
  localparam int NUM_CELLS = 8192;
  localparam int FAST_PORT_BASE = 8;
  localparam int P = NUM_PORTS;

  localparam int MAC_SETS = 2048;
  localparam int MAC_ENTRIES = 4 * MAC_SETS;
  localparam int VLAN_ENTRIES = 4096;
  localparam int SID_ENTRIES = 2048;
  localparam int FILTER_ENTRIES = 1024;
  localparam int GEN_ENTRIES = 1024;
  localparam int RECOVERY_ENTRIES = 256;
  localparam int GATE_LIST_ENTRIES = 256;
  localparam int STREAM_GATES = 64;
  localparam int STREAM_GATE_ENTRIES = 32;
  localparam int METERS = 512;
  localparam int OPER_BANK = 'h8000;
  localparam int METER_STATE = 'h8000;
  localparam int EDGE_ENTRIES = 4;
  localparam int RANDOM_ENTRIES = 24;
  localparam int INIT_TIMEOUT = 20000;
  localparam int COMMAND_TIMEOUT = 5000;

  // Table data fields of the MAC and VLAN entries
  localparam int MAC_SET_LSB = 96;
  localparam int MAC_WAY_LSB = 112;
  localparam int VLAN_MEMBER_LSB = 0;
  localparam int VLAN_UNTAGGED_LSB = 16;
  localparam int VLAN_FID_LSB = 32;
  localparam int VLAN_LEARN = 48;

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
  int seed;

  function automatic void check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL: %s", what);
    end
  endfunction

  task automatic write_register(input logic [19:0] addr, input logic [31:0] wdata);
    logic [1:0] resp;
    axil_write(addr, wdata, resp);
    check(resp == WTS_AXI_OKAY, $sformatf("write 0x%05x answered %0d", addr, resp));
  endtask

  task automatic read_register(input logic [19:0] addr, output logic [31:0] rdata);
    logic [1:0] resp;
    axil_read(addr, rdata, resp);
    check(resp == WTS_AXI_OKAY, $sformatf("read 0x%05x answered %0d", addr, resp));
  endtask

  // Run one table command. Fill the data registers with noise first, so that
  // an answer which leaves them alone cannot pass for an empty entry.
  task automatic table_command(input logic [3:0] id, input logic [3:0] op, input int index,
                               output logic [3:0] status, output logic [127:0] entry);
    logic [31:0] word;
    int waited = 0;
    write_register(WTS_WIN_TABLE + WTS_REG_TBL_INDEX, 32'(index));
    for (int k = 0; k < 4; k++) begin
      write_register(WTS_WIN_TABLE + WTS_REG_TBL_DATA0 + 20'(4 * k), $urandom | 32'h1);
    end
    write_register(WTS_WIN_TABLE + WTS_REG_TBL_CMD, {24'd0, op, id});

    // Poll busy
    do begin
      read_register(WTS_WIN_TABLE + WTS_REG_TBL_STATUS, word);
      waited++;
    end while (word[0] && waited < COMMAND_TIMEOUT);
    check(!word[0], $sformatf("table %0d index 0x%04x still busy", id, index));
    check(!word[1], $sformatf("table %0d index 0x%04x overrun", id, index));
    status = word[7:4];

    for (int k = 0; k < 4; k++) begin
      read_register(WTS_WIN_TABLE + WTS_REG_TBL_DATA0 + 20'(4 * k), word);
      entry[32*k+:32] = word;
    end
  endtask

  // Expected reset contents
  function automatic logic [127:0] reset_entry(input logic [3:0] id, input int index);
    logic [127:0] entry = '0;
    case (id)
      WTS_TBL_MAC: begin
        entry[MAC_SET_LSB+:11] = 11'(index % MAC_SETS);
        entry[MAC_WAY_LSB+:2]  = 2'(index / MAC_SETS);
      end
      WTS_TBL_VLAN: begin
        if (index == 1) begin
          entry[VLAN_MEMBER_LSB+:P] = '1;
          entry[VLAN_UNTAGGED_LSB+:P] = '1;
          entry[VLAN_FID_LSB+:12] = 12'd1;
          entry[VLAN_LEARN] = 1'b1;
        end
      end
      default: ;
    endcase
    return entry;
  endfunction

  // Compare only the fields a gate list entry defines
  function automatic logic [127:0] defined_bits(input logic [3:0] id);
    if (id == WTS_TBL_GATE_LIST) return {64'd0, 32'hFFFF_FFFF, 32'h0000_03FF};
    return '1;
  endfunction

  // Pick the first and last few indexes and a random sample
  function automatic void pick_indexes(input int entries, output int indexes[$]);
    int chosen[int];
    indexes.delete();
    for (int k = 0; k < EDGE_ENTRIES; k++) begin
      chosen[k] = 1;
      chosen[entries-1-k] = 1;
    end
    while (chosen.size() < 2 * EDGE_ENTRIES + RANDOM_ENTRIES) begin
      chosen[$urandom_range(0, entries-1)] = 1;
    end
    foreach (chosen[index]) indexes.push_back(index);
  endfunction

  task automatic check_table(input string name, input logic [3:0] id, input int entries,
                             input int index_base = 0);
    int indexes[$];
    int errors = 0;
    pick_indexes(entries, indexes);
    $display("test: %s, %0d of %0d entries", name, indexes.size(), entries);
    foreach (indexes[i]) begin
      logic [3:0] status;
      logic [127:0] entry;
      logic [127:0] expected;
      int index = indexes[i];
      table_command(id, WTS_TBL_OP_READ, index_base + index, status, entry);
      expected = reset_entry(id, index);
      if (status != WTS_TBL_OK || (entry & defined_bits(id)) != expected) begin
        errors++;
        if (errors <= 4) begin
          $display("  %s index 0x%04x status %0d data 0x%032x, expected 0x%032x", name,
                   index_base + index, status, entry & defined_bits(id), expected);
        end
      end
    end
    check(errors == 0, $sformatf("%s: %0d entries differ from their reset value", name, errors));
  endtask

  task automatic wait_init_done();
    logic [31:0] status;
    int waited = 0;
    $display("test: wait for STATUS.INIT_DONE");
    do begin
      read_register({8'h00, WTS_REG_STATUS}, status);
      waited++;
    end while (!status[WTS_STATUS_INIT_DONE] && waited < INIT_TIMEOUT);
    check(status[WTS_STATUS_INIT_DONE], $sformatf("INIT_DONE, STATUS 0x%03x", status[8:0]));
    check(status[8:1] == 8'hFF, $sformatf("every unit swept, STATUS 0x%03x", status[8:0]));
    $display("test: STATUS 0x%03x after %0d polls", status[8:0], waited);
  endtask

  initial begin
    passed = 0;
    failed = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    axil_init();
    $display("tb_top_tables: seed %0d, reset", seed);
    repeat (6) @(negedge clk);
    rst_n = 1'b1;

    wait_init_done();
    check_table("MAC", WTS_TBL_MAC, MAC_ENTRIES);
    check_table("VLAN", WTS_TBL_VLAN, VLAN_ENTRIES);
    check_table("SID", WTS_TBL_SID, SID_ENTRIES);
    check_table("FILTER", WTS_TBL_FILTER, FILTER_ENTRIES);
    check_table("GEN", WTS_TBL_GEN, GEN_ENTRIES);
    check_table("RECOVERY", WTS_TBL_RECOVERY, RECOVERY_ENTRIES);
    check_table("GATE_LIST admin", WTS_TBL_GATE_LIST, P * GATE_LIST_ENTRIES);
    check_table("GATE_LIST operational", WTS_TBL_GATE_LIST, P * GATE_LIST_ENTRIES, OPER_BANK);
    check_table("SGATE_LIST admin", WTS_TBL_SGATE_LIST, STREAM_GATES * STREAM_GATE_ENTRIES);
    check_table("SGATE_LIST operational", WTS_TBL_SGATE_LIST, STREAM_GATES * STREAM_GATE_ENTRIES,
                OPER_BANK);
    check_table("METER configuration", WTS_TBL_METER, METERS);
    check_table("METER state", WTS_TBL_METER, METERS, METER_STATE);

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  initial begin
    #2000000;
    $display("FAIL: timeout");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule

// Table contents after reset

localparam int TABLE_MAC_SETS = 2048;
localparam int TABLE_MAC_ENTRIES = 4 * TABLE_MAC_SETS;
localparam int TABLE_VLAN_ENTRIES = 4096;
localparam int TABLE_SID_ENTRIES = 2048;
localparam int TABLE_FILTER_ENTRIES = 1024;
localparam int TABLE_GEN_ENTRIES = 1024;
localparam int TABLE_RECOVERY_ENTRIES = 256;
localparam int TABLE_GATE_LIST_ENTRIES = 256;
localparam int TABLE_STREAM_GATES = 64;
localparam int TABLE_STREAM_GATE_ENTRIES = 32;
localparam int TABLE_METERS = 512;
localparam int TABLE_OPER_BANK = 'h8000;
localparam int TABLE_METER_STATE = 'h8000;
localparam int TABLE_EDGE_ENTRIES = 4;
localparam int TABLE_RANDOM_ENTRIES = 24;
localparam int TABLE_INIT_TIMEOUT = 20000;
localparam int TABLE_COMMAND_TIMEOUT = 5000;

// Table data fields of the MAC and VLAN entries
localparam int TABLE_MAC_SET_LSB = 96;
localparam int TABLE_MAC_WAY_LSB = 112;
localparam int TABLE_VLAN_MEMBER_LSB = 0;
localparam int TABLE_VLAN_UNTAGGED_LSB = 16;
localparam int TABLE_VLAN_FID_LSB = 32;
localparam int TABLE_VLAN_LEARN = 48;

// Register access with the response checked
task automatic table_write_register(input logic [19:0] addr, input logic [31:0] wdata);
  logic [1:0] resp;
  direct_write(addr, wdata, resp);
  check(resp == WTS_AXI_OKAY, $sformatf("write 0x%05x answered %0d", addr, resp));
endtask

task automatic table_read_register(input logic [19:0] addr, output logic [31:0] rdata);
  logic [1:0] resp;
  direct_read(addr, rdata, resp);
  check(resp == WTS_AXI_OKAY, $sformatf("read 0x%05x answered %0d", addr, resp));
endtask

// Run one table command. Fill the data registers with noise first, so that
// an answer which leaves them alone cannot pass for an empty entry.
task automatic table_reset_command(input logic [3:0] id, input logic [3:0] op, input int index,
                             output logic [3:0] status, output logic [127:0] entry);
  logic [31:0] word;
  int waited = 0;
  table_write_register(WTS_WIN_TABLE + WTS_REG_TBL_INDEX, 32'(index));
  for (int k = 0; k < 4; k++) begin
    table_write_register(WTS_WIN_TABLE + WTS_REG_TBL_DATA0 + 20'(4 * k), $urandom | 32'h1);
  end
  table_write_register(WTS_WIN_TABLE + WTS_REG_TBL_CMD, {24'd0, op, id});

  // Poll busy
  do begin
    table_read_register(WTS_WIN_TABLE + WTS_REG_TBL_STATUS, word);
    waited++;
  end while (word[0] && waited < TABLE_COMMAND_TIMEOUT);
  check(!word[0], $sformatf("table %0d index 0x%04x still busy", id, index));
  check(!word[1], $sformatf("table %0d index 0x%04x overrun", id, index));
  status = word[7:4];

  for (int k = 0; k < 4; k++) begin
    table_read_register(WTS_WIN_TABLE + WTS_REG_TBL_DATA0 + 20'(4 * k), word);
    entry[32*k+:32] = word;
  end
endtask

// Expected reset contents
function automatic logic [127:0] table_reset_entry(input logic [3:0] id, input int index);
  logic [127:0] entry = '0;
  case (id)
    WTS_TBL_MAC: begin
      entry[TABLE_MAC_SET_LSB+:11] = 11'(index % TABLE_MAC_SETS);
      entry[TABLE_MAC_WAY_LSB+:2]  = 2'(index / TABLE_MAC_SETS);
    end
    WTS_TBL_VLAN: begin
      if (index == 1) begin
        entry[TABLE_VLAN_MEMBER_LSB+:P] = '1;
        entry[TABLE_VLAN_UNTAGGED_LSB+:P] = '1;
        entry[TABLE_VLAN_FID_LSB+:12] = 12'd1;
        entry[TABLE_VLAN_LEARN] = 1'b1;
      end
    end
    default: ;
  endcase
  return entry;
endfunction

// Compare only the fields a gate list entry defines
function automatic logic [127:0] table_defined_bits(input logic [3:0] id);
  if (id == WTS_TBL_GATE_LIST) return {64'd0, 32'hFFFF_FFFF, 32'h0000_03FF};
  return '1;
endfunction

// Pick the first and last few indexes and a random sample
function automatic void table_pick_indexes(input int entries, output int indexes[$]);
  int chosen[int];
  indexes.delete();
  for (int k = 0; k < TABLE_EDGE_ENTRIES; k++) begin
    chosen[k] = 1;
    chosen[entries-1-k] = 1;
  end
  while (chosen.size() < 2 * TABLE_EDGE_ENTRIES + TABLE_RANDOM_ENTRIES) begin
    chosen[$urandom_range(0, entries-1)] = 1;
  end
  foreach (chosen[index]) indexes.push_back(index);
endfunction

task automatic table_reset_check(input string name, input logic [3:0] id, input int entries,
                           input int index_base = 0);
  int indexes[$];
  int errors = 0;
  table_pick_indexes(entries, indexes);
  $display("test: %s, %0d of %0d entries", name, indexes.size(), entries);
  foreach (indexes[i]) begin
    logic [3:0] status;
    logic [127:0] entry;
    logic [127:0] expected;
    int index = indexes[i];
    table_reset_command(id, WTS_TBL_OP_READ, index_base + index, status, entry);
    expected = table_reset_entry(id, index);
    if (status != WTS_TBL_OK || (entry & table_defined_bits(id)) != expected) begin
      errors++;
      if (errors <= 4) begin
        $display("  %s index 0x%04x status %0d data 0x%032x, expected 0x%032x", name,
                 index_base + index, status, entry & table_defined_bits(id), expected);
      end
    end
  end
  check(errors == 0, $sformatf("%s: %0d entries differ from their reset value", name, errors));
endtask

task automatic table_wait_init_done();
  logic [31:0] status;
  int waited = 0;
  $display("test: wait for STATUS.INIT_DONE");
  do begin
    table_read_register({8'h00, WTS_REG_STATUS}, status);
    waited++;
  end while (!status[WTS_STATUS_INIT_DONE] && waited < TABLE_INIT_TIMEOUT);
  check(status[WTS_STATUS_INIT_DONE], $sformatf("INIT_DONE, STATUS 0x%03x", status[8:0]));
  check(status[8:1] == 8'hFF, $sformatf("every unit swept, STATUS 0x%03x", status[8:0]));
  $display("test: STATUS 0x%03x after %0d polls", status[8:0], waited);
endtask

// Every table read back after the sweeps
task automatic test_top_table_reset();
  direct_init();
  table_wait_init_done();
  table_reset_check("MAC", WTS_TBL_MAC, TABLE_MAC_ENTRIES);
  table_reset_check("VLAN", WTS_TBL_VLAN, TABLE_VLAN_ENTRIES);
  table_reset_check("SID", WTS_TBL_SID, TABLE_SID_ENTRIES);
  table_reset_check("FILTER", WTS_TBL_FILTER, TABLE_FILTER_ENTRIES);
  table_reset_check("GEN", WTS_TBL_GEN, TABLE_GEN_ENTRIES);
  table_reset_check("RECOVERY", WTS_TBL_RECOVERY, TABLE_RECOVERY_ENTRIES);
  table_reset_check("GATE_LIST admin", WTS_TBL_GATE_LIST, P * TABLE_GATE_LIST_ENTRIES);
  table_reset_check("GATE_LIST operational", WTS_TBL_GATE_LIST, P * TABLE_GATE_LIST_ENTRIES,
                    TABLE_OPER_BANK);
  table_reset_check("SGATE_LIST admin", WTS_TBL_SGATE_LIST,
                    TABLE_STREAM_GATES * TABLE_STREAM_GATE_ENTRIES);
  table_reset_check("SGATE_LIST operational", WTS_TBL_SGATE_LIST,
                    TABLE_STREAM_GATES * TABLE_STREAM_GATE_ENTRIES, TABLE_OPER_BANK);
  table_reset_check("METER configuration", WTS_TBL_METER, TABLE_METERS);
  table_reset_check("METER state", WTS_TBL_METER, TABLE_METERS, TABLE_METER_STATE);
  direct_on = 1'b0;
endtask

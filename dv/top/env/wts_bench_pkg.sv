// Testbench helpers

package wts_bench_pkg;

  import wts_env_pkg::*;
  import wts_model_pkg::*;

  `include "wts_csr.vh"
  `include "wts_fdb.vh"
  `include "wts_psfp.vh"
  `include "wts_frer.vh"

  // Stream gate registers, which the shared header does not list
  localparam int STREAM_GATE_STRIDE = 'h40;
  localparam int STREAM_GATE_ADMIN_STATE = 'h04;

  class wts_bench;
    int num_ports;
    int num_cells;
    int fast_port_base;
    wts_model model;
    wts_scoreboard board;
    wts_pcap_writer egress_pcap;
    string test_name;
    string out_dir;
    int next_id;
    bit [11:0] all_ports;
    int sid_used[int];
    // Every frame offered, by id
    wts_frame sent[int];
    // Set by tests that space their new stations, so that no learn request is lost
    bit check_learn_fail;

    function new(input int ports, input int cells, input int fast_base,
                 input wts_model model_handle, input wts_scoreboard board_handle, input string name,
                 input string folder);
      num_ports = ports;
      num_cells = cells;
      fast_port_base = fast_base;
      model = model_handle;
      board = board_handle;
      test_name = name;
      out_dir = folder;
      next_id = 1;
      all_ports = 12'((1 << ports) - 1);
      egress_pcap = null;
      check_learn_fail = 0;
    endfunction

    // Queue one AXI4-Lite access and wait for its response
    task axil_access(input bit write, input logic [19:0] addr, inout logic [31:0] data,
                     input logic [3:0] strb, output logic [1:0] resp, input bit release_reset = 0);
      wts_axil_request request = new();
      request.write = write;
      request.addr = addr;
      request.data = data;
      request.strb = strb;
      request.release_reset = release_reset;
      request.done = 0;
      axil_requests.push_back(request);
      while (!request.done) @(tick);
      data = request.data;
      resp = request.resp;
    endtask

    // Close the run and print the tally
    task finish();
      if (egress_pcap != null) egress_pcap.close();
      egress_pcap = null;
      note($sformatf("test %s done after %0d cycles", test_name, cycle));
      $display("%0d passed, %0d failed", passed, failed);
      $finish;
    endtask

    task wait_cycles(input int cycles);
      repeat (cycles) @(tick);
    endtask

    // Register access with the response checked
    task reg_write(input logic [19:0] addr, input logic [31:0] data);
      logic [1:0] resp;
      axil_access(1, addr, data, 4'hF, resp);
      check(resp == WTS_AXI_OKAY, $sformatf("write %05x = %08x: response %0d", addr, data, resp));
    endtask

    task reg_read(input logic [19:0] addr, output logic [31:0] data);
      logic [1:0] resp;
      axil_access(0, addr, data, 4'h0, resp);
      check(resp == WTS_AXI_OKAY, $sformatf("read %05x: response %0d", addr, resp));
    endtask

    task expect_reg(input logic [19:0] addr, input logic [31:0] expected, input string what);
      logic [31:0] data;
      reg_read(addr, data);
      check(data == expected, $sformatf("%s: read %08x, expected %08x", what, data, expected));
    endtask

    function logic [19:0] port_reg(input int p, input logic [7:0] offset);
      return WTS_WIN_PORT + 20'(p * WTS_PORT_STRIDE) + 20'(offset);
    endfunction

    function logic [19:0] class_reg(input int p, input int tc, input logic [3:0] offset);
      return WTS_WIN_CLASS + 20'(p * WTS_PORT_STRIDE + tc * WTS_CLASS_STRIDE) + 20'(offset);
    endfunction

    function logic [19:0] port_stat(input int p, input logic [9:0] offset);
      return WTS_WIN_STAT_PORT + 20'(p * WTS_STAT_PORT_STRIDE) + 20'(offset);
    endfunction

    // 64-bit counter, low word first
    task stat_read(input logic [19:0] addr, output longint value);
      logic [31:0] low;
      logic [31:0] high;
      reg_read(addr, low);
      reg_read(addr + 20'd4, high);
      value = longint'({high, low});
    endtask

    task expect_stat(input logic [19:0] addr, input longint expected, input string what);
      longint value;
      stat_read(addr, value);
      check(value == expected, $sformatf("%s: counter %0d, expected %0d", what, value, expected));
    endtask

    // Wait for the table sweeps after reset
    task wait_init();
      logic [31:0] status;
      int polls = 0;
      do begin
        reg_read(WTS_WIN_GLOBAL + 20'(WTS_REG_STATUS), status);
        polls++;
      end while (!status[WTS_STATUS_INIT_DONE] && polls < 2000);
      check(status[WTS_STATUS_INIT_DONE], $sformatf(
            "STATUS.INIT_DONE after reset, status %03x", status));
      note($sformatf("initialization done, status %03x", status));
      for (int p = 0; p < num_ports; p++) rx_expect_ready[p] = 1;
      if (egress_pcap == null) egress_pcap = new({out_dir, "/egress.pcap"});
      monitor_on = 1;
    endtask

    // Per-port registers, mirrored in the model
    task set_port_ctrl(input int p, input logic [31:0] value);
      reg_write(port_reg(p, WTS_REG_PORT_CTRL), value);
      model.port_ctrl[p] = value & 32'h3FF;
      case (value[9:8])
        WTS_SPEED_1G: port_mbps[p] = 1000;
        WTS_SPEED_2G5: port_mbps[p] = 2500;
        WTS_SPEED_5G: port_mbps[p] = 5000;
        default: port_mbps[p] = 10000;
      endcase
      tx_preempt_active[p] = model.preempt_active(p);
    endtask

    task set_port_bit(input int p, input int bit_index, input bit value);
      logic [31:0] ctrl = model.port_ctrl[p];
      ctrl[bit_index] = value;
      set_port_ctrl(p, ctrl);
    endtask

    task set_port_vlan(input int p, input int pvid, input int pcp);
      reg_write(port_reg(p, WTS_REG_PORT_VLAN), 32'(pvid) | (32'(pcp) << WTS_PORT_VLAN_PCP_LSB));
      model.pvid[p] = pvid;
      model.default_pcp[p] = pcp;
    endtask

    task set_max_len(input int p, input int length);
      reg_write(port_reg(p, WTS_REG_PORT_MAX_LEN), 32'(length));
      model.max_len[p] = (length > 2000) ? 2000 : (length < 64) ? 64 : length;
    endtask

    task set_pcp_map(input int p, input logic [23:0] map);
      reg_write(port_reg(p, WTS_REG_PORT_PCP_MAP), 32'(map));
      model.pcp_map[p] = map;
    endtask

    task set_class_max_sdu(input int p, input int tc, input int length);
      reg_write(class_reg(p, tc, WTS_REG_CLASS_MAX_SDU), 32'(length));
      model.class_max_sdu[p][tc] = length;
    endtask

    task set_global_ctrl(input bit learn, input bit aging);
      reg_write(WTS_WIN_GLOBAL + 20'(WTS_REG_CTRL), {30'b0, aging, learn});
      model.learn_en = learn;
      model.aging_en = aging;
    endtask

    task set_aging_time(input int milliseconds);
      reg_write(WTS_WIN_GLOBAL + 20'(WTS_REG_AGING_TIME), 32'(milliseconds));
      model.aging_time = milliseconds;
    endtask

    // Indirect table command, polled until done
    task table_command(input logic [3:0] id, input logic [3:0] op, input int index,
                       input logic [127:0] data, output logic [3:0] status,
                       output logic [127:0] result);
      logic [31:0] word;
      int polls = 0;
      for (int i = 0; i < 4; i++)
        reg_write(WTS_WIN_TABLE + 20'(WTS_REG_TBL_DATA0) + 20'(4 * i), data[32*i+:32]);
      reg_write(WTS_WIN_TABLE + 20'(WTS_REG_TBL_INDEX), 32'(index));
      reg_write(WTS_WIN_TABLE + 20'(WTS_REG_TBL_CMD), {24'b0, op, id});
      do begin
        reg_read(WTS_WIN_TABLE + 20'(WTS_REG_TBL_STATUS), word);
        polls++;
      end while (word[WTS_TBL_STATUS_BUSY] && polls < 5000);
      check(!word[WTS_TBL_STATUS_BUSY], $sformatf(
            "table %0d op %0d index %0d still busy", id, op, index));
      status = word[WTS_TBL_STATUS_CODE_LSB+:4];
      for (int i = 0; i < 4; i++)
        reg_read(WTS_WIN_TABLE + 20'(WTS_REG_TBL_DATA0) + 20'(4 * i), result[32*i+:32]);
    endtask

    task table_expect_ok(input logic [3:0] id, input logic [3:0] op, input int index,
                         input logic [127:0] data, input string what);
      logic [  3:0] status;
      logic [127:0] result;
      table_command(id, op, index, data, status, result);
      check(status == WTS_TBL_OK, $sformatf("%s: table status %0d", what, status));
    endtask

    task vlan_write(input int vid, input logic [11:0] member, input logic [11:0] untag,
                    input int fid, input bit learn);
      logic [127:0] data = '0;
      data[WTS_FDB_TD_VLAN_MEMBER_LSB+:12] = member;
      data[WTS_FDB_TD_VLAN_UNTAG_LSB+:12] = untag;
      data[WTS_FDB_TD_VLAN_FID_LSB+:12] = 12'(fid);
      data[WTS_FDB_TD_VLAN_LEARN_LSB] = learn;
      table_expect_ok(WTS_TBL_VLAN, WTS_TBL_OP_WRITE, vid, data, $sformatf("VLAN %0d write", vid));
      model.vlans[vid] = '{member: member, untag: untag, fid: 12'(fid), learn: learn};
    endtask

    task mac_insert(input int fid, input logic [47:0] mac, input logic [11:0] ports,
                    input bit is_static);
      logic [127:0] data = '0;
      data[WTS_FDB_TD_MAC_LSB+:48] = mac;
      data[WTS_FDB_TD_FID_LSB+:12] = 12'(fid);
      data[WTS_FDB_TD_PORTS_LSB+:12] = ports;
      data[WTS_FDB_TD_STATIC_LSB] = is_static;
      table_expect_ok(WTS_TBL_MAC, WTS_TBL_OP_INSERT, 0, data, $sformatf("MAC %012x insert", mac));
      model.macs[{
        12'(fid), mac
      }] =
      '{ports: ports & model.port_mask, is_static: is_static, last_seen: cycle};
    endtask

    task mac_lookup(input int fid, input logic [47:0] mac, output logic [3:0] status,
                    output logic [127:0] result);
      logic [127:0] data = '0;
      data[WTS_FDB_TD_MAC_LSB+:48] = mac;
      data[WTS_FDB_TD_FID_LSB+:12] = 12'(fid);
      table_command(WTS_TBL_MAC, WTS_TBL_OP_LOOKUP, 0, data, status, result);
    endtask

    // Stream identification entry in the first free place of its key

    task sid_write(input bit key_type, input int vid, input logic [47:0] mac, input int handle);
      logic [127:0] data = '0;
      bit [60:0] key = {key_type, 12'(vid), mac};
      int places[4];
      int index = -1;
      places[0] = 2 * model.sid_hash(key, WTS_SID_POLY_HALF0);
      places[1] = places[0] + 1;
      places[2] = 1024 + 2 * model.sid_hash(key, WTS_SID_POLY_HALF1);
      places[3] = places[2] + 1;
      foreach (places[i]) if (index < 0 && !sid_used.exists(places[i])) index = places[i];
      check(index >= 0, $sformatf("no free stream identification place for handle %0d", handle));
      if (index < 0) return;
      sid_used[index] = handle;
      data[WTS_SID_T_MAC_LSB+:48] = mac;
      data[WTS_SID_T_VID_LSB+:12] = 12'(vid);
      data[WTS_SID_T_HANDLE_LSB+:10] = 10'(handle);
      data[WTS_SID_T_TYPE_LSB] = key_type;
      data[WTS_SID_T_VALID_LSB] = 1'b1;
      table_expect_ok(WTS_TBL_SID, WTS_TBL_OP_WRITE, index, data, $sformatf("SID %0d write", index
                      ));
      model.sid[key] = handle;
    endtask

    task filter_write(input int handle, input bit block_en, input bit blocked,
                      input logic [7:0] pmask, input int max_sdu);
      filter_write_full(handle, block_en, blocked, pmask, max_sdu, 0, 0, 0, 0);
    endtask

    // Filter with its stream gate and flow meter
    task filter_write_full(input int handle, input bit block_en, input bit blocked,
                           input logic [7:0] pmask, input int max_sdu, input bit gate_en,
                           input int gate_id, input bit meter_en, input int meter_id);
      logic [127:0] data = '0;
      data[WTS_FILTER_T_VALID_LSB] = 1'b1;
      data[WTS_FILTER_T_BLOCK_EN_LSB] = block_en;
      data[WTS_FILTER_T_BLOCKED_LSB] = blocked;
      data[WTS_FILTER_T_PMASK_LSB+:8] = pmask;
      data[WTS_FILTER_T_MAX_SDU_LSB+:11] = 11'(max_sdu);
      data[WTS_FILTER_T_GATE_ID_LSB+:6] = 6'(gate_id);
      data[WTS_FILTER_T_GATE_EN_LSB] = gate_en;
      data[WTS_FILTER_T_METER_ID_LSB+:9] = 9'(meter_id);
      data[WTS_FILTER_T_METER_EN_LSB] = meter_en;
      table_expect_ok(WTS_TBL_FILTER, WTS_TBL_OP_WRITE, handle, data, $sformatf(
                      "filter %0d write", handle));
      model.filters[handle] = '{
          valid: 1,
          block_en: block_en,
          blocked: blocked,
          pmask: pmask,
          max_sdu: max_sdu,
          gate_en: gate_en,
          gate_id: gate_id,
          meter_en: meter_en,
          meter_id: meter_id
      };
    endtask

    // Stream gate state while no list runs
    task stream_gate_state(input int gate, input bit open, input bit ipv_valid, input int ipv);
      reg_write(WTS_WIN_PSFP + 20'(gate * STREAM_GATE_STRIDE) + 20'(STREAM_GATE_ADMIN_STATE), {
                27'b0, 3'(ipv), ipv_valid, open});
      model.gates[gate] = '{open: open, ipv_valid: ipv_valid, ipv: ipv};
    endtask

    // Flow meter with zero rates and full buckets
    task meter_write(input int meter, input int cbs, input int ebs, input bit drop_yellow);
      logic [127:0] data = '0;
      data[87:64] = 24'(cbs);
      data[90] = drop_yellow;
      data[119:96] = 24'(ebs);
      table_expect_ok(WTS_TBL_METER, WTS_TBL_OP_WRITE, meter, data, $sformatf(
                      "meter %0d write", meter));
      model.meters[meter] = '{
          committed: 1024 * longint'(cbs),
          excess: 1024 * longint'(ebs),
          drop_yellow: drop_yellow
      };
    endtask

    task filter_read(input int handle, output logic [127:0] result);
      logic [3:0] status;
      table_command(WTS_TBL_FILTER, WTS_TBL_OP_READ, handle, '0, status, result);
      check(status == WTS_TBL_OK, $sformatf("filter %0d read: status %0d", handle, status));
    endtask

    task generator_write(input int handle, input bit gen_en, input int seq,
                         input logic [11:0] split, input logic [11:0] strip);
      logic [127:0] data = '0;
      data[WTS_GEN_T_GEN_EN_LSB] = gen_en;
      data[WTS_GEN_T_SEQ_LSB+:16] = 16'(seq);
      data[WTS_GEN_T_SPLIT_LSB+:12] = split;
      data[WTS_GEN_T_STRIP_LSB+:12] = strip;
      table_expect_ok(WTS_TBL_GEN, WTS_TBL_OP_WRITE, handle, data, $sformatf(
                      "generator %0d write", handle));
      model.generators[handle] = '{
          gen_en: gen_en,
          rcv_en: 0,
          rcv_index: 0,
          seq: 16'(seq),
          split: split,
          strip: strip
      };
    endtask

    // Generation entry that hands its frames to a recovery function
    task generator_recovery(input int handle, input int index);
      logic [127:0] data = '0;
      data[WTS_GEN_T_RCV_EN_LSB] = 1'b1;
      data[WTS_GEN_T_RCV_INDEX_LSB+:8] = 8'(index);
      table_expect_ok(WTS_TBL_GEN, WTS_TBL_OP_WRITE, handle, data, $sformatf(
                      "generator %0d write", handle));
      model.generators[handle] = '{
          gen_en: 0,
          rcv_en: 1,
          rcv_index: index,
          seq: 0,
          split: 0,
          strip: 0
      };
    endtask

    task recovery_write(input int index, input bit match, input bit take_no_seq,
                        input int hist_len);
      logic [127:0] data = '0;
      data[0] = 1'b1;
      data[1] = match;
      data[2] = take_no_seq;
      data[13:8] = 6'(hist_len);
      table_expect_ok(WTS_TBL_RECOVERY, WTS_TBL_OP_WRITE, index, data, $sformatf(
                      "recovery %0d write", index));
      model.recoveries[index] = '{
          en: 1,
          match: match,
          take_no_seq: take_no_seq,
          hist_len: (hist_len < 2) ? 2 : (hist_len > 32) ? 32 : hist_len,
          take_any: 1,
          seq: 0,
          history: 0
      };
    endtask

    // Offer a frame to an rx stream and record what the model expects of it
    function wts_verdict send(input int p, input bit pmac, input wts_frame frame);
      wts_verdict verdict;
      int stream = 2 * p + int'(pmac);
      if (frame.id < 0) frame.id = next_id++;
      verdict = model.process(frame, stream, cycle);
      check(!verdict.uncertain, $sformatf(
            "frame %0d meets an entry that may have aged out", frame.id));
      board.add(verdict);
      sent[frame.id] = frame;
      rx_pending[stream].push_back(frame);
      return verdict;
    endfunction

    function wts_frame frame_of(input bit [47:0] da, input bit [47:0] sa, input bit [31:0] tags[$],
                                input int length);
      wts_frame frame = make_frame(da, sa, tags, 16'h88B5, length, next_id);
      next_id++;
      return frame;
    endfunction

    // Wait until the rx streams are idle and the egress is quiet
    task drain(input int quiet_cycles = 3000, input int limit = 400000);
      longint start = cycle;
      while (!rx_idle() && cycle - start < limit) @(tick);
      tx_last_activity = cycle;
      while (cycle - start < limit) begin
        @(tick);
        if (board.pending() == 0 && cycle - tx_last_activity > quiet_cycles) break;
        if (board.pending() != 0 && cycle - tx_last_activity > 20 * quiet_cycles) break;
      end
      check(rx_idle(), "rx streams idle at the end of a drain");
      for (int s = 0; s < 2 * num_ports; s++)
        check(!tx_open[s], $sformatf("tx stream %0d left with an open frame", s));
    endtask

    // Wait until the rx streams are idle, then a little longer
    task wait_rx_idle(input int extra_cycles);
      longint start = cycle;
      while (!rx_idle() && cycle - start < 200000) @(tick);
      wait_cycles(extra_cycles);
    endtask

    // Every expected frame has left
    task expect_delivered(input string phase);
      int left = board.pending();
      check(left == 0, $sformatf("%s: %0d expected frames never left", phase, left));
      if (left != 0) board.report_missing();
      note($sformatf(
           "%s: %0d frames matched, %0d unexpected", phase, board.matched.size(), board.unexpected
           ));
    endtask

    // Per-port counters against the model
    task check_port_counters(input int p);
      expect_stat(port_stat(p, WTS_STAT_RX_FRAMES), model.rx_frames[p], $sformatf(
                  "port %0d RX_FRAMES", p));
      expect_stat(port_stat(p, WTS_STAT_RX_OCTETS), model.rx_octets[p], $sformatf(
                  "port %0d RX_OCTETS", p));
      expect_stat(port_stat(p, WTS_STAT_RX_FCS_ERRORS), model.rx_fcs[p], $sformatf(
                  "port %0d RX_FCS_ERRORS", p));
      expect_stat(port_stat(p, WTS_STAT_RX_RUNTS), model.rx_runts[p], $sformatf(
                  "port %0d RX_RUNTS", p));
      expect_stat(port_stat(p, WTS_STAT_RX_OVERSIZE), model.rx_oversize[p], $sformatf(
                  "port %0d RX_OVERSIZE", p));
      expect_stat(port_stat(p, WTS_STAT_RX_MAC_ERRORS), model.rx_macerr[p], $sformatf(
                  "port %0d RX_MAC_ERRORS", p));
      expect_stat(port_stat(p, WTS_STAT_RX_OVERFLOW), 0, $sformatf("port %0d RX_OVERFLOW", p));
      expect_stat(port_stat(p, WTS_STAT_TX_FRAMES), model.tx_frames[p], $sformatf(
                  "port %0d TX_FRAMES", p));
      expect_stat(port_stat(p, WTS_STAT_TX_OCTETS), model.tx_octets[p], $sformatf(
                  "port %0d TX_OCTETS", p));
      expect_stat(port_stat(p, WTS_STAT_TX_ERRORS), model.tx_errors[p], $sformatf(
                  "port %0d TX_ERRORS", p));
      for (int r = 0; r < WTS_NUM_REASONS; r++) begin
        expect_stat(port_stat(p, WTS_STAT_DROP_BASE + 10'(8 * r)), model.drops[p][r], $sformatf(
                    "port %0d DROP[%0d]", p, r));
      end
      for (int tc = 0; tc < 8; tc++) begin
        expect_stat(port_stat(p, WTS_STAT_QUEUE_DROP_BASE + 10'(8 * tc)), model.queue_drops[p][tc],
                    $sformatf("port %0d QUEUE_DROP[%0d]", p, tc));
      end
    endtask

    task check_counters();
      note("checking statistics counters");
      for (int p = 0; p < num_ports; p++) check_port_counters(p);
      if (check_learn_fail)
        expect_stat(WTS_WIN_GLOBAL + 20'(WTS_REG_LEARN_FAIL_LO), model.learn_fail, "LEARN_FAIL");
    endtask

    // Cell accounting at rest: nothing used or in flight
    task check_buffer_empty();
      logic [31:0] free_cells;
      logic [31:0] used;
      logic [31:0] inflight;
      reg_read(WTS_WIN_GLOBAL + 20'(WTS_REG_BUF_FREE), free_cells);
      reg_read(WTS_WIN_GLOBAL + 20'(WTS_REG_BUF_USED), used);
      reg_read(WTS_WIN_GLOBAL + 20'(WTS_REG_BUF_INFLIGHT), inflight);
      check(
          free_cells + used + inflight == num_cells, $sformatf(
          "cells free %0d + used %0d + in flight %0d != %0d", free_cells, used, inflight, num_cells
          ));
      check(used == 0 && inflight == 0, $sformatf(
            "cells still held at rest: used %0d, in flight %0d", used, inflight));
    endtask

    // Decode the egress pcap with tshark and compare the header fields with the model
    function string join_ints(input int values[$], input bit hex_format = 0);
      string text = "";
      foreach (values[i]) begin
        if (i > 0) text = {text, ","};
        text = {text, hex_format ? $sformatf("0x%04x", values[i]) : $sformatf("%0d", values[i])};
      end
      return text;
    endfunction

    function string expected_fields(input wts_copy copy);
      int c_vid[$];
      int c_pcp[$];
      int s_vid[$];
      int s_pcp[$];
      int s_outer[$];
      int s_inner[$];
      int outer;
      string correction = "";

      // tshark decodes an S-tag followed by another S-tag as one S-VID and C-VID pair
      for (int i = 0; i < copy.tags.size(); i++) begin
        if (copy.tags[i].tpid == 16'h8100) begin
          c_vid.push_back(copy.tags[i].vid);
          c_pcp.push_back(copy.tags[i].pcp);
        end else if (i + 1 < copy.tags.size() && copy.tags[i+1].tpid == 16'h88A8) begin
          s_outer.push_back(copy.tags[i].vid);
          s_inner.push_back(copy.tags[i+1].vid);
          s_pcp.push_back(copy.tags[i].pcp);
          s_pcp.push_back(copy.tags[i+1].pcp);
          i++;
        end else begin
          s_vid.push_back(copy.tags[i].vid);
          s_pcp.push_back(copy.tags[i].pcp);
        end
      end
      outer = copy.tags.size() != 0 ? copy.tags[0].tpid : copy.rtag ? copy.rtag_etype : copy.etype;
      if (copy.ptp) correction = $sformatf("%0d", copy.correction >>> 16);
      return $sformatf(
          "%0d\t%s\t%s\t%s\t%s\t%s\t%s\t0x%04x\t%s\t%s",
          copy.data.size(),
          join_ints(
              c_vid
          ),
          join_ints(
              c_pcp
          ),
          join_ints(
              s_vid
          ),
          join_ints(
              s_outer
          ),
          join_ints(
              s_inner
          ),
          join_ints(
              s_pcp
          ),
          outer,
          copy.rtag ? $sformatf(
              "%0d", copy.rtag_seq
          ) : "",
          correction
      );
    endfunction

    task tshark_check();
      string pcap_path = {out_dir, "/egress_matched.pcap"};
      string fields_path = {out_dir, "/egress_fields.txt"};
      string expected_path = {out_dir, "/egress_expected.txt"};
      string command;
      string line;
      int status;
      int fd;
      int expected_fd;
      int index = 0;
      wts_pcap_writer writer = new(pcap_path);

      // Write the matched frames and their expected decode in one order
      foreach (board.matched[i])
        writer.write(board.matched[i].seen, cycle_ns(board.matched[i].seen.first_cycle));
      writer.close();
      expected_fd = $fopen(expected_path, "w");
      foreach (board.matched[i]) $fwrite(expected_fd, "%s\n", expected_fields(board.matched[i]));
      $fclose(expected_fd);

      command = {
        "tshark -n -r ",
        pcap_path,
        " -T fields -E occurrence=a -E aggregator=,",
        " -e frame.len -e vlan.id -e vlan.priority -e ieee8021ad.id -e ieee8021ad.svid",
        " -e ieee8021ad.cvid -e ieee8021ad.priority -e eth.type",
        " -e rtag.seqno -e ptp.v2.correction.ns > ",
        fields_path,
        " 2> ",
        out_dir,
        "/tshark.log"
      };
      note({"running ", command});
      status = $system(command);
      check(status == 0, $sformatf("tshark exit status %0d (see %s/tshark.log)", status, out_dir));
      if (status != 0) return;

      // Compare line by line
      fd = $fopen(fields_path, "r");
      expected_fd = $fopen(expected_path, "r");
      while (!$feof(
          expected_fd
      )) begin
        string expected;
        if ($fgets(expected, expected_fd) == 0) break;
        line = "";
        void'($fgets(line, fd));
        check(line == expected, $sformatf(
              "tshark frame %0d: decoded '%s', model '%s'",
              index + 1,
              line.substr(
                  0, line.len() - 2
              ),
              expected.substr(
                  0, expected.len() - 2
              )
              ));
        index++;
      end
      check(index == board.matched.size(), "tshark decoded every egress frame");
      $fclose(fd);
      $fclose(expected_fd);
      note($sformatf("tshark decoded %0d egress frames", index));
    endtask

  endclass

endpackage

// Top-level tests

package wts_top_tests_pkg;

  import wts_env_pkg::*;
  import wts_model_pkg::*;
  import wts_bench_pkg::*;

  `include "wts_ptp.vh"
  `include "wts_tas.vh"
  `include "wts_tx.vh"

  localparam bit [47:0] BROADCAST = 48'hFFFF_FFFF_FFFF;
  localparam int LEARN_SPACING = 120;
  localparam int CUT_THROUGH_BUDGET = 64;
  // Recovery counter kind of the latent error resets, and the cycles a counter readout takes
  localparam int FRER_LATENT_RESET = 9;
  localparam longint SETTLE_READ_CYCLES = 8000;
  // Cycles from an express class becoming eligible to its first word, the express target
  localparam int EXPRESS_BUDGET = 4;
  localparam bit [47:0] GPTP_PEER = 48'h0180_C200_000E;
  localparam bit [47:0] GPTP_E2E = 48'h011B_1900_0000;
  localparam longint TAS_SETUP_NS = 2000;
  localparam longint TAS_MIN_INTERVAL = 64;

  `include "wts_top_models.svh"
  `include "wts_top_frer_models.svh"

  class wts_top_tests extends wts_bench;
    // Empty tag list, because Verilator takes no empty queue literal as an argument
    bit [31:0] untagged[$];
    bit [47:0] mixed_groups[2] = '{48'h0100_5E00_0101, 48'h0100_5E00_0102};

    function new(input int ports, input int cells, input int fast_base,
                 input wts_model model_handle, input wts_scoreboard board_handle, input string name,
                 input string folder);
      super.new(ports, cells, fast_base, model_handle, board_handle, name, folder);
    endfunction

    function int last_port();
      return num_ports - 1;
    endfunction

    // Every port sends a broadcast from its own station so that the switch learns it.
    // The frames are spaced because a burst of new stations overflows the learn queue.
    task learn_stations(input int first_index, input string phase, input bit [31:0] tags[$]);
      for (int p = 0; p < num_ports; p++) begin
        void'(send(p, 0, frame_of(BROADCAST, station(first_index + p), tags, 64)));
        wait_cycles(LEARN_SPACING);
      end
      drain();
      expect_delivered(phase);
    endtask

    // Closing checks of most tests
    task final_checks();
      check_counters();
      check_buffer_empty();
    endtask

    // One broadcast and one unknown unicast through the reset configuration
    task test_smoke();
      wts_verdict verdict;
      wait_init();
      expect_reg(WTS_WIN_GLOBAL + 20'(WTS_REG_ID), WTS_ID_VALUE, "ID");

      note("broadcast from port 0");
      verdict = send(0, 0, frame_of(BROADCAST, station(1), untagged, 64));
      check(verdict.copies.size() == num_ports - 1, "model floods the broadcast");
      drain();
      expect_delivered("broadcast");

      note("unknown unicast from the last port");
      void'(send(last_port(), 0, frame_of(station(99), station(2), untagged, 200)));
      drain();
      expect_delivered("unknown unicast");
      final_checks();
    endtask

    // Learned stations receive unicast on their own port only
    task test_unicast_learning();
      logic [  3:0] status;
      logic [127:0] result;
      check_learn_fail = 1;
      wait_init();
      note("learning one station per port");
      learn_stations(100, "learning", untagged);

      // The table holds each station on its port
      for (int p = 0; p < num_ports; p++) begin
        mac_lookup(1, station(100 + p), status, result);
        check(
            status == WTS_TBL_OK && result[WTS_FDB_TD_PORTS_LSB+:12] == 12'(1 << p) &&
                  !result[WTS_FDB_TD_STATIC_LSB],
            $sformatf(
            "station %0d learned on port %0d: status %0d, ports %03x",
            100 + p,
            p,
            status,
            result[WTS_FDB_TD_PORTS_LSB+:12]
            ));
      end

      note("unicast between learned stations");
      for (int k = 0; k < 6 * num_ports; k++) begin
        int source = $urandom_range(0, num_ports - 1);
        int target = $urandom_range(0, num_ports - 2);
        wts_verdict verdict;
        if (target >= source) target++;
        verdict = send(
            source,
            $urandom_range(
                0, 1
            ),
            frame_of(
                station(100 + target), station(100 + source), untagged, $urandom_range(60, 700))
        );
        check(verdict.dest == 12'(1 << target), $sformatf(
              "model sends frame %0d to port %0d only", verdict.frame_id, target));
      end
      drain();
      expect_delivered("unicast");
      final_checks();
    endtask

    // Static entries for multicast groups and one static unicast station
    task test_multicast_static();
      bit [47:0] group_a = 48'h0100_5E00_0001;
      bit [47:0] group_b = 48'h0100_5E00_0002;
      bit [47:0] group_unknown = 48'h0100_5E00_0009;
      wait_init();
      mac_insert(1, group_a, 12'b0000_0010_1010 & all_ports, 1);
      mac_insert(1, group_b, 12'b0101_0101_0101 & all_ports, 1);
      mac_insert(1, station(500), 12'(1 << 7) & all_ports, 1);

      note("multicast to static groups");
      for (int k = 0; k < 4; k++) begin
        void'(send(k, 0, frame_of(group_a, station(510 + k), untagged, 64 + 40 * k)));
        void'(send(k + 4, 0, frame_of(group_b, station(520 + k), untagged, 100 + 40 * k)));
        void'(send(last_port() - k, 1, frame_of(group_unknown, station(530 + k), untagged, 80)));
        void'(send(k, 1, frame_of(station(500), station(540 + k), untagged, 90)));
      end
      drain();
      expect_delivered("multicast");

      // A station that sends from a static port is never learned elsewhere
      note("static station sending from another port");
      void'(send(2, 0, frame_of(BROADCAST, station(500), untagged, 64)));
      drain();
      void'(send(3, 0, frame_of(station(500), station(541), untagged, 64)));
      drain();
      expect_delivered("static station");
      final_checks();
    endtask

    // Unknown destinations flood to the VLAN members only
    task test_flood_unknown();
      bit [11:0] members = (12'(1 << 0) | 12'(1 << 2) | 12'(1 << 5) | 12'(1 << last_port()));
      wait_init();
      vlan_write(10, members, 12'(1 << 2), 10, 1);
      set_port_vlan(0, 10, 0);

      note("untagged frames on PVID 10 and tagged frames of VID 10");
      for (int k = 0; k < 3; k++) begin
        void'(send(0, 0, frame_of(station(600 + k), station(610), untagged, 64 + 64 * k)));
        void'(send(5, 0, frame_of(BROADCAST, station(611), {ctag(k, 10)}, 120)));
        void'(send(
            last_port(), 0, frame_of(48'h3333_0000_0001, station(612), {ctag(7 - k, 10)}, 72)
        ));
      end

      // VLAN 1 still floods everywhere
      void'(send(3, 0, frame_of(station(620), station(621), untagged, 64)));
      drain();
      expect_delivered("flooding");
      final_checks();
    endtask

    // A station that moves is followed by the table
    task test_station_move();
      logic [  3:0] status;
      logic [127:0] result;
      bit   [ 47:0] mover = station(200);
      check_learn_fail = 1;
      wait_init();

      note("station learned on port 1");
      void'(send(1, 0, frame_of(station(299), mover, untagged, 64)));
      drain();
      for (int k = 0; k < 4; k++)
        void'(send(4, 0, frame_of(mover, station(201), untagged, 64 + k)));
      drain();
      expect_delivered("before the move");

      note("station moves to port 3");
      void'(send(3, 1, frame_of(station(299), mover, untagged, 64)));
      drain();
      for (int k = 0; k < 4; k++)
        void'(send(4, 0, frame_of(mover, station(201), untagged, 70 + k)));
      drain();
      expect_delivered("after the move");
      mac_lookup(1, mover, status, result);
      check(status == WTS_TBL_OK && result[WTS_FDB_TD_PORTS_LSB+:12] == 12'(1 << 3), $sformatf(
            "moved station on port 3: status %0d, ports %03x",
            status,
            result[WTS_FDB_TD_PORTS_LSB+:12]
            ));

      note("frame to the station from its own port has no destination");
      void'(send(3, 0, frame_of(mover, station(202), untagged, 64)));
      drain();
      check(model.drops[3][WTS_DROP_NO_DEST] == 1, "model counts one NO_DEST drop");
      final_checks();
    endtask

    // Dynamic entries age out between one and two aging periods
    task test_aging();
      logic [3:0] status;
      logic [127:0] result;
      longint period = 1 * 384000;
      longint learned_at;
      bit [47:0] quiet = station(700);
      bit [47:0] busy = station(701);
      check_learn_fail = 1;
      wait_init();
      set_aging_time(1);

      note("learning two stations with 1 ms aging");
      void'(send(2, 0, frame_of(BROADCAST, quiet, untagged, 64)));
      void'(send(1, 0, frame_of(BROADCAST, busy, untagged, 64)));
      drain(500);
      learned_at = cycle;

      // Inside the first period both are present
      while (cycle < learned_at + period / 2) @(tick);
      mac_lookup(1, quiet, status, result);
      check(status == WTS_TBL_OK, $sformatf("quiet station present after P/2: status %0d", status));
      void'(send(0, 0, frame_of(quiet, station(702), untagged, 64)));
      drain(500);

      // The busy station keeps sending, the quiet one does not
      for (int round = 0; round < 5; round++) begin
        while (cycle < learned_at + period / 2 + (round + 1) * period / 3) @(tick);
        void'(send(1, 0, frame_of(station(703), busy, untagged, 64)));
        drain(500);
      end
      while (cycle < learned_at + 2 * period + 25000) @(tick);

      note("quiet station aged out, busy station kept");
      mac_lookup(1, quiet, status, result);
      check(status == WTS_TBL_NOT_FOUND, $sformatf(
            "quiet station removed after 2P: status %0d", status));
      mac_lookup(1, busy, status, result);
      check(status == WTS_TBL_OK, $sformatf("busy station kept: status %0d", status));
      void'(send(0, 0, frame_of(quiet, station(702), untagged, 64)));
      void'(send(0, 0, frame_of(busy, station(702), untagged, 64)));
      drain(500);
      expect_delivered("aging");
      final_checks();
    endtask

    // Ingress filtering and egress membership
    task test_vlan_filtering();
      bit [11:0] members = 12'b0000_0000_1111;
      wait_init();
      vlan_write(20, members, 12'h000, 20, 1);
      set_port_bit(5, WTS_PORT_CTRL_INGRESS_FILTER, 0);

      note("member, non-member with and without filtering");
      void'(send(1, 0, frame_of(BROADCAST, station(801), {ctag(1, 20)}, 80)));
      void'(send(4, 0, frame_of(BROADCAST, station(802), {ctag(2, 20)}, 80)));
      void'(send(5, 0, frame_of(BROADCAST, station(803), {ctag(3, 20)}, 80)));
      void'(send(6, 0, frame_of(BROADCAST, station(804), {ctag(0, 77)}, 80)));
      void'(send(5, 1, frame_of(BROADCAST, station(805), {ctag(0, 77)}, 80)));
      void'(send(0, 0, frame_of(station(899), station(806), {ctag(4, 20)}, 300)));
      drain();
      expect_delivered("VLAN filtering");
      check(
          model.drops[4][WTS_DROP_VLAN_INGRESS] == 1 && model.drops[6][WTS_DROP_VLAN_INGRESS] == 1 &&
                model.drops[5][WTS_DROP_NO_DEST] == 1,
          "model drops as planned");
      final_checks();
    endtask

    // Tag push, pop and rewrite, S-tag ports, padding and the class map
    task test_vlan_edits();
      bit [11:0] members = 12'b0000_0001_1111;
      bit [31:0] two_tags[$];
      wait_init();
      vlan_write(30, members, 12'b0000_0000_1010, 30, 1);
      set_port_vlan(0, 30, 5);
      set_port_vlan(4, 30, 1);
      set_port_bit(4, WTS_PORT_CTRL_STAG, 1);
      set_pcp_map(2, 24'o01234567);

      note("untagged, tagged and priority-tagged from a C-tag port");
      void'(send(0, 0, frame_of(BROADCAST, station(901), untagged, 60)));
      void'(send(0, 0, frame_of(BROADCAST, station(901), {ctag(3, 30)}, 60)));
      void'(send(0, 0, frame_of(BROADCAST, station(901), {ctag(6, 0)}, 100)));
      void'(send(0, 0, frame_of(BROADCAST, station(901), {ctag(3, 30, 1)}, 64)));
      two_tags = {ctag(2, 30), ctag(7, 99)};
      void'(send(0, 0, frame_of(BROADCAST, station(901), two_tags, 90)));
      void'(send(0, 1, frame_of(BROADCAST, station(901), {stag(4, 30)}, 90)));
      drain();
      expect_delivered("C-tag port");

      note("S-tagged frames from an S-tag port");
      two_tags = {stag(2, 30), ctag(5, 55)};
      void'(send(4, 0, frame_of(BROADCAST, station(902), two_tags, 128)));
      void'(send(4, 0, frame_of(BROADCAST, station(902), {ctag(5, 30)}, 128)));
      void'(send(4, 0, frame_of(BROADCAST, station(902), untagged, 61)));
      drain();
      expect_delivered("S-tag port");

      // Port 2 maps priority 5 to class 2, whose maximum SDU drops long copies
      note("class map seen through the queue maximum SDU");
      set_class_max_sdu(2, 2, 100);
      for (int pcp = 0; pcp < 8; pcp++)
        void'(send(0, 0, frame_of(BROADCAST, station(903), {ctag(pcp, 30)}, 150)));
      drain();
      expect_delivered("class map");
      check(model.queue_drops[2][2] == 1, "model drops one copy in class 2 of port 2");
      final_checks();
    endtask

    // Frames from the scapy pcaps through every tag layout, decoded by tshark
    task test_pcap_edits();
      string cases[$] = '{
          "tagged",
          "double_tagged",
          "rtag",
          "ptp",
          "multicast",
          "broadcast",
          "link_local"
      };
      wts_frame frames[$];
      int count;
      int status;

      // The committed pcaps are exactly what the scapy generator writes
      note("regenerating the pcaps with scapy");
      status = $system(
          {
            "python3 dv/scripts/gen_pcaps.py --out ",
            out_dir,
            "/cases > ",
            out_dir,
            "/gen_pcaps.log 2>&1"
          }
      );
      check(status == 0, $sformatf(
            "gen_pcaps.py exit status %0d (see %s/gen_pcaps.log)", status, out_dir));
      foreach (cases[c]) begin
        status = $system({"cmp -s ", out_dir, "/cases/", cases[c], ".pcap dv/tests/cases/",
                          cases[c], ".pcap"});
        check(status == 0, {"dv/tests/cases/", cases[c], ".pcap matches its generator"});
      end

      wait_init();
      vlan_write(100, all_ports, 12'(1 << 2), 100, 1);
      vlan_write(200, all_ports, 12'(1 << 3), 200, 1);
      set_port_bit(1, WTS_PORT_CTRL_STAG, 1);
      set_port_bit(4, WTS_PORT_CTRL_STAG, 1);
      mac_insert(1, 48'h0180_C200_000E, 12'b0000_0000_1110, 1);
      mac_insert(100, 48'h0180_C200_000E, 12'b0000_0001_1100, 1);
      mac_insert(200, 48'h0180_C200_000E, 12'b0000_0000_1100, 1);

      foreach (cases[c]) begin
        string path = {"dv/tests/cases/", cases[c], ".pcap"};
        count = read_pcap(path, frames);
        check(count > 0, $sformatf("%s holds frames (%0d)", path, count));
        note($sformatf("%s: %0d frames on ports 0 and 1", path, count));
        foreach (frames[i]) begin
          wts_frame twin = frames[i].clone();
          frames[i].id = next_id;
          twin.id = next_id + 1;
          next_id += 2;
          void'(send(0, 0, frames[i]));
          void'(send(1, 0, twin));
        end
        drain();
        expect_delivered(cases[c]);
      end
      tshark_check();
      final_checks();
    endtask

    // R-TAG generation, sequence wrap, splitting and stripping
    task test_rtag();
      bit [47:0] generated = station(300);
      bit [47:0] split = station(301);
      bit [47:0] stripped = station(302);
      bit [47:0] talker = station(310);
      bit [31:0] rtag_only[$];
      longint value;
      logic [127:0] result;
      logic [3:0] status;
      wait_init();
      sid_write(0, 1, generated, 5);
      generator_write(5, 1, 16'hFFFE, 0, 0);
      sid_write(0, 1, split, 6);
      generator_write(6, 1, 100, 12'b0000_0010_1100, 0);
      sid_write(0, 1, stripped, 7);
      generator_write(7, 0, 0, 0, 12'(1 << 4));
      sid_write(1, 1, talker, 8);
      generator_write(8, 1, 500, 0, 0);

      note("generation with a sequence wrap");
      for (int k = 0; k < 4; k++)
        void'(send(0, 0, frame_of(generated, station(320), untagged, 64 + 8 * k)));
      drain();

      note("splitting to a port set");
      void'(send(3, 0, frame_of(split, station(321), untagged, 100)));
      void'(send(6, 0, frame_of(split, station(322), {ctag(2, 1)}, 100)));
      drain();

      note("received R-TAG kept, stripped and never generated again");
      rtag_only = {32'hF1C1_0000};
      for (int k = 0; k < 2; k++) begin
        wts_frame frame = make_frame(stripped, station(323), rtag_only, 16'h0000, 80, next_id);
        next_id++;
        frame.data[16] = 8'h00;
        frame.data[17] = 8'(77 + k);
        frame.data[18] = 8'h88;
        frame.data[19] = 8'hB5;
        void'(send(0, 0, frame));
      end
      begin
        wts_frame frame = make_frame(generated, station(324), rtag_only, 16'h1234, 80, next_id);
        next_id++;
        frame.data[18] = 8'h88;
        frame.data[19] = 8'hB5;
        void'(send(2, 0, frame));
      end
      drain();

      note("source MAC identification");
      for (int k = 0; k < 3; k++)
        void'(send(9 % num_ports, 0, frame_of(BROADCAST, talker, untagged, 64)));
      drain();
      expect_delivered("R-TAG");

      // Counters of generated frames and the advanced sequence numbers
      table_command(WTS_TBL_GEN, WTS_TBL_OP_READ, 5, '0, status, result);
      check(status == WTS_TBL_OK && result[WTS_GEN_T_SEQ_LSB+:16] == 16'd2, $sformatf(
            "generator 5 sequence after wrap: %0d", result[WTS_GEN_T_SEQ_LSB+:16]));
      foreach (model.generated[h]) begin
        if (h >= 5 && h <= 8) begin
          stat_read(WTS_WIN_STAT_GEN + 20'(h * WTS_STAT_GEN_STRIDE), value);
          check(value == model.generated[h], $sformatf(
                "GEN_FRAME of %0d: %0d, expected %0d", h, value, model.generated[h]));
        end
      end
      tshark_check();
      final_checks();
    endtask

    // Maximum SDU of a stream filter with and without latched blocking
    task test_max_sdu();
      bit   [ 47:0] blocking = station(400);
      bit   [ 47:0] plain = station(401);
      bit   [ 47:0] masked = station(402);
      logic [127:0] result;
      logic [ 31:0] irq_status;
      wait_init();
      sid_write(0, 1, blocking, 9);
      filter_write(9, 1, 0, 8'hFF, 200);
      sid_write(0, 1, plain, 10);
      filter_write(10, 0, 0, 8'hFF, 100);
      sid_write(0, 1, masked, 11);
      filter_write(11, 1, 0, 8'hFE, 100);

      note("frames up to the maximum SDU pass");
      for (int k = 0; k < 3; k++)
        void'(send(0, 0, frame_of(blocking, station(410), untagged, 198 + k)));
      drain();

      note("one oversize frame blocks the stream");
      void'(send(0, 0, frame_of(blocking, station(410), untagged, 201)));
      drain();
      filter_read(9, result);
      check(result[WTS_FILTER_T_BLOCKED_LSB], "filter 9 blocked after an oversize frame");
      reg_read(WTS_WIN_GLOBAL + 20'(WTS_REG_IRQ_STATUS), irq_status);
      check(irq_status[WTS_IRQ_PSFP_BLOCKED] && model.blocked_events == 1, $sformatf(
            "IRQ_STATUS.PSFP_BLOCKED set: %03x", irq_status));
      for (int k = 0; k < 3; k++)
        void'(send(1, 0, frame_of(blocking, station(411), untagged, 64 + k)));
      drain();

      note("unblocking by a table write");
      filter_write(9, 1, 0, 8'hFF, 200);
      void'(send(0, 0, frame_of(blocking, station(410), untagged, 150)));
      drain();

      note("oversize without blocking and a filter that does not apply");
      void'(send(2, 0, frame_of(plain, station(412), untagged, 150)));
      void'(send(2, 0, frame_of(plain, station(412), untagged, 90)));
      void'(send(3, 0, frame_of(masked, station(413), untagged, 300)));
      void'(send(3, 0, frame_of(masked, station(413), {ctag(1, 1)}, 300)));
      drain();
      expect_delivered("maximum SDU");

      // Per-filter counters
      for (int h = 9; h <= 11; h++) begin
        logic [19:0] base = WTS_WIN_STAT_FILTER + 20'(h * WTS_STAT_FILTER_STRIDE);
        expect_stat(base + 20'(WTS_STAT_FILTER_MATCHING), model.filter_matching[h], $sformatf(
                    "filter %0d MATCHING", h));
        expect_stat(base + 20'(WTS_STAT_FILTER_PASSING), model.filter_passing[h], $sformatf(
                    "filter %0d PASSING", h));
        expect_stat(base + 20'(WTS_STAT_FILTER_SDU_DROP), model.filter_sdu_drop[h], $sformatf(
                    "filter %0d SDU_DROP", h));
      end
      final_checks();
    endtask

    // Receive errors and their counters
    task test_rx_errors();
      wts_frame frame;
      wait_init();
      set_port_ctrl(1, (model.port_ctrl[1] & ~32'h300) | (32'(WTS_SPEED_1G) << 8));
      set_max_len(2, 300);
      expect_reg(port_reg(2, WTS_REG_PORT_MAX_LEN), 300, "PORT_MAX_LEN 300");

      // Written lengths saturate at 64 and 2000
      set_max_len(3, 5000);
      expect_reg(port_reg(3, WTS_REG_PORT_MAX_LEN), 2000, "PORT_MAX_LEN above the limit");
      set_max_len(3, 10);
      expect_reg(port_reg(3, WTS_REG_PORT_MAX_LEN), 64, "PORT_MAX_LEN below the limit");
      set_max_len(3, 1522);

      note("bad FCS, MAC error, both, and good frames between them");
      for (int p = 0; p < 3; p++) begin
        void'(send(p, 0, frame_of(BROADCAST, station(1000 + p), untagged, 100)));
        frame = frame_of(BROADCAST, station(1000 + p), untagged, 100);
        frame.bad_fcs = 1;
        void'(send(p, 0, frame));
        frame = frame_of(BROADCAST, station(1000 + p), untagged, 70);
        frame.mac_error = 1;
        void'(send(p, 1, frame));
        frame = frame_of(BROADCAST, station(1000 + p), untagged, 64);
        frame.bad_fcs = 1;
        frame.mac_error = 1;
        void'(send(p, 0, frame));
        void'(send(p, 1, frame_of(BROADCAST, station(1000 + p), untagged, 64)));
      end
      drain();

      note("runts");
      void'(send(0, 0, frame_of(BROADCAST, station(1010), untagged, 59)));
      void'(send(0, 1, frame_of(BROADCAST, station(1010), untagged, 20)));
      void'(send(last_port(), 0, frame_of(BROADCAST, station(1011), untagged, 40)));
      void'(send(0, 0, frame_of(BROADCAST, station(1010), untagged, 60)));
      drain();

      note("oversize at the default and at a short maximum length");
      void'(send(0, 0, frame_of(BROADCAST, station(1012), untagged, 1518)));
      void'(send(0, 0, frame_of(BROADCAST, station(1012), untagged, 1519)));
      void'(send(last_port(), 0, frame_of(BROADCAST, station(1013), untagged, 1700)));
      void'(send(2, 0, frame_of(BROADCAST, station(1014), untagged, 296)));
      void'(send(2, 0, frame_of(BROADCAST, station(1014), untagged, 297)));
      void'(send(2, 1, frame_of(BROADCAST, station(1014), untagged, 400)));
      drain();
      expect_delivered("receive errors");
      final_checks();
    endtask

    // Every drop reason that the top level can provoke
    task test_drop_reasons();
      bit [31:0] three_tags[$];
      bit [31:0] rtag_only[$];
      int recovery_sequence[$] = '{10, 11, 11, 12, 10, 500};
      bit [47:0] to_seven = station(1100);
      wts_verdict verdict;
      wts_frame frame;
      wait_init();
      mac_insert(1, to_seven, 12'(1 << 7), 1);
      mac_insert(1, 48'h0180_C200_000E, 12'(1 << 2), 1);
      sid_write(0, 1, station(1101), 12);
      filter_write(12, 1, 0, 8'hFF, 100);
      rtag_only = {32'hF1C1_0000};

      note("PARSE, VLAN_INGRESS, LINK_LOCAL and NO_DEST");
      three_tags = {ctag(0, 1), ctag(0, 2), ctag(0, 3)};
      void'(send(0, 0, frame_of(BROADCAST, station(1110), three_tags, 80)));
      void'(send(0, 0, frame_of(BROADCAST, station(1110), {ctag(0, 42)}, 80)));
      void'(send(1, 0, frame_of(48'h0180_C200_0003, station(1111), untagged, 64)));
      void'(send(1, 0, frame_of(48'h0180_C200_000E, station(1111), untagged, 64)));
      void'(send(1, 0, frame_of(48'h0180_C200_0010, station(1111), untagged, 64)));
      void'(send(7, 0, frame_of(to_seven, station(1112), untagged, 64)));
      drain();

      note("PSFP_SDU, PSFP_BLOCKED and RX_ERROR");
      void'(send(3, 0, frame_of(station(1101), station(1113), untagged, 150)));
      drain();
      void'(send(3, 0, frame_of(station(1101), station(1113), untagged, 80)));
      frame = frame_of(BROADCAST, station(1113), untagged, 80);
      frame.bad_fcs = 1;
      void'(send(3, 0, frame));
      drain();

      // Vector recovery with four numbers of history: 10 passes (take any), 11
      // passes, the second 11 is a duplicate, 12 passes, 10 is a duplicate
      // within the history and 500 is rogue
      note("FRER_DISCARD by vector recovery");
      sid_write(0, 1, station(1120), 13);
      generator_recovery(13, 3);
      recovery_write(3, 0, 0, 4);
      foreach (recovery_sequence[k]) begin
        frame = make_frame(station(1120), station(1121), rtag_only, 16'(recovery_sequence[k]), 90,
                           next_id);
        next_id++;
        frame.data[18] = 8'h88;
        frame.data[19] = 8'hB5;
        void'(send(2, 0, frame));
      end
      drain();

      expect_stat(WTS_WIN_STAT_FRER + 20'(3 * WTS_STAT_FRER_STRIDE + 8 * WTS_FRER_PASSED),
                  model.recovery_passed[3], "recovery 3 PASSED");
      expect_stat(WTS_WIN_STAT_FRER + 20'(3 * WTS_STAT_FRER_STRIDE + 8 * WTS_FRER_DISCARDED),
                  model.recovery_discarded[3], "recovery 3 DISCARDED");
      expect_stat(WTS_WIN_STAT_FRER + 20'(3 * WTS_STAT_FRER_STRIDE + 8 * WTS_FRER_ROGUE),
                  model.recovery_rogue[3], "recovery 3 ROGUE");
      expect_stat(WTS_WIN_STAT_FRER + 20'(3 * WTS_STAT_FRER_STRIDE + 8 * WTS_FRER_OUT_OF_ORDER), 0,
                  "recovery 3 OUT_OF_ORDER");

      // A closed gate drops, an open gate with an IPV moves the copy to class 5,
      // where a short maximum SDU shows the class
      note("PSFP_GATE, the IPV of an open gate, and PSFP_METER");
      sid_write(0, 1, station(1130), 14);
      filter_write_full(14, 0, 0, 8'hFF, 0, 1, 7, 0, 0);
      stream_gate_state(7, 0, 0, 0);
      void'(send(4, 0, frame_of(station(1130), station(1131), untagged, 100)));
      drain();
      stream_gate_state(7, 1, 1, 5);
      set_class_max_sdu(9, 5, 100);
      void'(send(4, 0, frame_of(station(1130), station(1131), untagged, 150)));
      drain();
      set_class_max_sdu(9, 5, 0);
      sid_write(0, 1, station(1132), 15);
      filter_write_full(15, 0, 0, 8'hFF, 0, 0, 0, 1, 20);
      meter_write(20, 300, 150, 0);
      for (int k = 0; k < 5; k++)
        void'(send(4, 0, frame_of(station(1132), station(1131), untagged, 100)));
      drain();
      for (int h = 14; h <= 15; h++) begin
        logic [19:0] base = WTS_WIN_STAT_FILTER + 20'(h * WTS_STAT_FILTER_STRIDE);
        expect_stat(base + 20'(WTS_STAT_FILTER_PASSING), model.filter_passing[h], $sformatf(
                    "filter %0d PASSING", h));
        expect_stat(base + 20'(WTS_STAT_FILTER_GATE_DROP), model.filter_gate_drop[h], $sformatf(
                    "filter %0d GATE_DROP", h));
        expect_stat(base + 20'(WTS_STAT_FILTER_METER_DROP), model.filter_meter_drop[h], $sformatf(
                    "filter %0d METER_DROP", h));
      end

      note("QUEUE_MAX_SDU at the queue head");
      set_class_max_sdu(6, 0, 100);
      void'(send(4, 0, frame_of(BROADCAST, station(1114), untagged, 120)));
      void'(send(4, 0, frame_of(BROADCAST, station(1114), untagged, 100)));
      drain();

      // Every copy needs 12 cells at the reservation, above a class limit of 11
      note("ADMIT_CELLS by a class cell limit");
      reg_write(class_reg(7, 1, WTS_REG_CLASS_CELL_LIMIT), 11);
      verdict = send(5, 0, frame_of(to_seven, station(1115), {ctag(1, 1)}, 64));
      foreach (verdict.copies[i]) begin
        board.withdraw(verdict.copies[i]);
        model.refuse(verdict.copies[i]);
      end
      drain();
      reg_write(class_reg(7, 1, WTS_REG_CLASS_CELL_LIMIT), num_cells);

      // The first copy leaves the queue for the blocked MAC, the second waits,
      // so a descriptor limit of 1 refuses the third and fourth
      note("ADMIT_DESC by a class descriptor limit with the MAC blocked");
      reg_write(class_reg(7, 2, WTS_REG_CLASS_DESC_LIMIT), 1);
      tx_blocked[7] = 1;
      rx_gap_cycles[2*(8%num_ports)] = 300;
      for (int k = 0; k < 4; k++) begin
        verdict = send(8 % num_ports, 0, frame_of(to_seven, station(1116), {ctag(2, 1)}, 1400));
        if (k >= 2) begin
          foreach (verdict.copies[i]) begin
            board.withdraw(verdict.copies[i]);
            model.refuse(verdict.copies[i]);
          end
        end
      end
      wait_rx_idle(500);
      tx_blocked[7] = 0;
      rx_gap_cycles[2*(8%num_ports)] = 0;
      drain();
      reg_write(class_reg(7, 2, WTS_REG_CLASS_DESC_LIMIT), num_cells);
      expect_delivered("drop reasons");
      final_checks();
    endtask

    // Per-port reset with a frame on the wire, queued copies and new copies
    task test_port_reset();
      bit [47:0] to_seven = station(1200);
      wts_verdict verdicts[$];
      wts_frame cut;
      logic [31:0] status;
      int polls;
      wait_init();
      mac_insert(1, to_seven, 12'(1 << 7), 1);

      note("three long frames to port 7 while its MAC takes nothing");
      tx_blocked[7] = 1;
      for (int k = 0; k < 3; k++)
        verdicts.push_back(send(8 % num_ports, 0, frame_of(to_seven, station(1201), untagged, 1000)
                           ));
      wait_rx_idle(500);

      // The first frame ends with its current word and a one-byte error word
      note("port reset requested");
      reg_write(WTS_WIN_GLOBAL + 20'(WTS_REG_PORT_RESET), 32'(1 << 7));
      rx_expect_ready[7] = 0;
      board.withdraw(verdicts[0].copies[0]);
      cut = new();
      for (int i = 0; i < 8; i++) cut.data.push_back(verdicts[0].copies[0].data[i]);
      cut.data.push_back(8'h00);
      begin
        wts_copy marked = new();
        marked.port = 7;
        marked.stream = 14;
        marked.tc = verdicts[0].copies[0].tc;
        marked.ingress_stream = verdicts[0].copies[0].ingress_stream;
        marked.frame_id = verdicts[0].copies[0].frame_id;
        marked.data = cut.data;
        marked.err = 1;
        board.expected[14].push_front(marked);
      end
      model.tx_frames[7]--;
      model.tx_octets[7] -= verdicts[0].copies[0].data.size() + FCS_BYTES;
      model.tx_errors[7]++;
      for (int k = 1; k < 3; k++) begin
        board.withdraw(verdicts[k].copies[0]);
        model.refuse(verdicts[k].copies[0]);
      end
      wait_cycles(50);
      tx_blocked[7] = 0;
      polls = 0;
      do begin
        reg_read(WTS_WIN_GLOBAL + 20'(WTS_REG_PORT_RESET_STATUS), status);
        polls++;
      end while (!status[7] && polls < 500);
      check(status[7], "port 7 in reset");
      drain(500, 20000);
      note($sformatf("error-marked frame on port 7 %s", board.pending() == 0 ? "seen" : "missing"));

      note("copies to a port in reset are flushed");
      verdicts = {};
      verdicts.push_back(send(0, 0, frame_of(to_seven, station(1202), untagged, 200)));
      board.withdraw(verdicts[0].copies[0]);
      model.refuse(verdicts[0].copies[0]);
      drain();

      note("port leaves reset");
      reg_write(WTS_WIN_GLOBAL + 20'(WTS_REG_PORT_RESET), 0);
      polls = 0;
      do begin
        reg_read(WTS_WIN_GLOBAL + 20'(WTS_REG_PORT_RESET_STATUS), status);
        polls++;
      end while (status[7] && polls < 500);
      check(!status[7], "port 7 out of reset");
      rx_expect_ready[7] = 1;
      reg_read(WTS_WIN_GLOBAL + 20'(WTS_REG_IRQ_STATUS), status);
      check(status[WTS_IRQ_PORT_RESET_DONE], $sformatf(
            "IRQ_STATUS.PORT_RESET_DONE set: %03x", status));
      void'(send(0, 0, frame_of(to_seven, station(1203), untagged, 300)));
      void'(send(7, 0, frame_of(BROADCAST, station(1204), untagged, 300)));
      drain();
      expect_delivered("port reset");
      final_checks();
    endtask

    // Core reset in mid-traffic, then a clean start
    task test_core_reset();
      logic [31:0] data;
      logic [ 1:0] resp;
      check_learn_fail = 1;
      wait_init();
      note("traffic on every port");
      for (int k = 0; k < 4; k++) begin
        for (int p = 0; p < num_ports; p++)
        void'(send(p, k % 2, frame_of(BROADCAST, station(1300 + p), untagged, 300 + 100 * k)));
      end
      wait_cycles(700);

      note("core reset in mid-traffic");
      core_reset = 1;
      monitor_on = 0;
      for (int s = 0; s < 2 * num_ports; s++) rx_pending[s] = {};
      wait_cycles(5);
      for (int s = 0; s < 2 * num_ports; s++) tx_collected[s] = {};
      board.clear();
      model.reset();
      sid_used.delete();
      for (int p = 0; p < num_ports; p++) rx_expect_ready[p] = 0;

      // An access in the first cycle after the reset is answered normally
      data = '0;
      axil_access(0, WTS_WIN_GLOBAL + 20'(WTS_REG_SCRATCH), data, 4'h0, resp, 1);
      check(resp == WTS_AXI_OKAY && data == 0, $sformatf(
            "SCRATCH read first after reset: %08x, response %0d", data, resp));
      wait_init();
      learn_stations(1400, "after reset", untagged);
      final_checks();
    endtask

    // Latency and mode of every copy of the offered frames
    task check_cut_through(input wts_verdict verdicts[$], input string phase);
      foreach (verdicts[v]) begin
        wts_frame ingress = sent[verdicts[v].frame_id];
        foreach (verdicts[v].copies[c]) begin
          wts_copy copy = verdicts[v].copies[c];
          longint  latency;
          if (copy.seen == null) continue;
          latency = copy.seen.valid_cycle - ingress.byte64_cycle;
          if (copy.cut_through) begin
            check(latency <= CUT_THROUGH_BUDGET, $sformatf(
                  "%s: frame %0d to port %0d, first word %0d cycles after byte 64",
                  phase,
                  copy.frame_id,
                  copy.port,
                  latency
                  ));
            if (ingress.data.size() >= 512)
              check(copy.seen.valid_cycle < ingress.last_cycle, $sformatf(
                    "%s: frame %0d to port %0d starts before its ingress ends",
                    phase,
                    copy.frame_id,
                    copy.port
                    ));
          end else begin
            check(copy.seen.valid_cycle > ingress.last_cycle, $sformatf(
                  "%s: stored frame %0d to port %0d starts after its ingress ends",
                  phase,
                  copy.frame_id,
                  copy.port
                  ));
          end
        end
      end
    endtask

    // Cut-through between 10 Gb/s ports and the cases that are stored instead
    task test_cut_through();
      int lengths[$] = '{60, 64, 100, 300, 600, 1000, 1400, 1518};
      int fast = fast_port_base;
      wts_verdict verdicts[$];
      wts_verdict verdict;
      wts_frame frame;
      check_learn_fail = 1;
      wait_init();
      for (int p = fast; p < num_ports; p++) set_port_bit(p, WTS_PORT_CTRL_CUT_THROUGH, 1);
      vlan_write(40, all_ports & ~12'((1 << fast) - 1), 12'hFFF, 40, 1);
      learn_stations(1800, "learning", untagged);

      note("unicast between cut-through ports");
      foreach (lengths[k]) begin
        verdict = send(fast, 0,
                       frame_of(station(1801 + fast), station(1800 + fast), untagged, lengths[k]));
        check(verdict.cut_through, $sformatf("model cuts frame %0d through", verdict.frame_id));
        verdicts.push_back(verdict);
        wait_rx_idle(300);
      end

      note("broadcast in a VLAN of cut-through ports, and in VLAN 1");
      verdicts.push_back(send(fast, 0, frame_of(BROADCAST, station(1800 + fast), {ctag(0, 40)}, 800)
                         ));
      wait_rx_idle(600);
      verdicts.push_back(send(fast, 0, frame_of(BROADCAST, station(1800 + fast), untagged, 800)));
      wait_rx_idle(600);

      note("preemptable ingress, slower ingress and a short class maximum SDU are stored");
      verdicts.push_back(
          send(fast, 1, frame_of(station(1801 + fast), station(1800 + fast), untagged, 900)));
      wait_rx_idle(600);
      set_port_ctrl(
          fast + 2,
          (model.port_ctrl[fast+2] & ~32'h300) | (32'(WTS_SPEED_5G) << WTS_PORT_CTRL_SPEED_LSB));
      verdicts.push_back(
          send(fast + 2, 0, frame_of(station(1801 + fast), station(1802 + fast), untagged, 900)));
      wait_rx_idle(600);
      verdicts.push_back(
          send(fast, 0, frame_of(station(1802 + fast), station(1800 + fast), untagged, 900)));
      wait_rx_idle(600);
      set_class_max_sdu(fast + 3, 0, 256);
      verdicts.push_back(
          send(fast, 0, frame_of(station(1803 + fast), station(1800 + fast), untagged, 1000)));
      verdicts.push_back(
          send(fast, 0, frame_of(station(1803 + fast), station(1800 + fast), untagged, 200)));
      wait_rx_idle(600);

      note("receive errors of cut-through frames leave with the error marker");
      frame = frame_of(station(1801 + fast), station(1800 + fast), untagged, 600);
      frame.bad_fcs = 1;
      verdicts.push_back(send(fast, 0, frame));
      wait_rx_idle(600);
      frame = frame_of(station(1801 + fast), station(1800 + fast), untagged, 700);
      frame.mac_error = 1;
      verdicts.push_back(send(fast, 0, frame));
      wait_rx_idle(600);
      verdicts.push_back(
          send(fast, 0, frame_of(station(1801 + fast), station(1800 + fast), untagged, 1600)));
      drain();
      expect_delivered("cut-through");
      check_cut_through(verdicts, "cut-through");
      final_checks();
    endtask

    // Random mixed traffic with egress backpressure
    // Two VLANs with learned stations on every port and two static groups
    task mixed_setup();
      vlan_write(100, all_ports, 12'b0101_0101_0101, 100, 1);
      for (int p = 0; p < num_ports; p += 3) set_port_vlan(p, 100, p % 8);
      mac_insert(1, mixed_groups[0], 12'b1001_0011_0110 & all_ports, 1);
      mac_insert(100, mixed_groups[1], 12'b0110_1100_1001 & all_ports, 1);
      note("learning stations on both VLANs");
      learn_stations(1500, "learning VLAN 1", untagged);
      learn_stations(1600, "learning VLAN 100", {ctag(0, 100)});
    endtask

    // Random sizes, tags, priorities and destinations on every rx stream
    task mixed_traffic(input int frames_per_port);
      for (int k = 0; k < frames_per_port; k++) begin
        for (int p = 0; p < num_ports; p++) begin
          int kind = $urandom_range(0, 9);
          int target = $urandom_range(0, num_ports - 1);
          int length = ($urandom_range(
              0, 9
          ) == 0) ? $urandom_range(
              64, 1518
          ) : $urandom_range(
              60, 300
          );
          bit with_tag = $urandom_range(0, 1);
          bit [31:0] tags[$];
          bit [47:0] da;
          int base = with_tag ? 1600 : 1500;
          if (with_tag) tags.push_back(ctag($urandom_range(0, 7), 100));
          else if (model.pvid[p] == 100) base = 1600;
          case (kind)
            0: da = BROADCAST;
            1: da = mixed_groups[with_tag||model.pvid[p]==100];
            2: da = station(1700 + $urandom_range(0, 20));
            default: da = station(base + target);
          endcase
          void'(send(p, $urandom_range(0, 1), frame_of(da, station(base + p), tags, length)));
        end
      end
    endtask

    // Random mixed traffic with egress backpressure
    task test_random_mixed();
      int frames_per_port;
      if (!$value$plusargs("frames=%d", frames_per_port)) frames_per_port = 30;
      check_learn_fail = 1;
      wait_init();
      mixed_setup();

      note($sformatf("%0d random frames per port with backpressure", frames_per_port));
      for (int p = 0; p < num_ports; p++) tx_stall_percent[p] = 20;
      mixed_traffic(frames_per_port);
      drain(3000, 1000000);
      expect_delivered("random traffic");
      for (int p = 0; p < num_ports; p++) tx_stall_percent[p] = 0;
      final_checks();
    endtask

    // Preemptable classes on the pMAC stream, held while express frames pass
    task test_preemption();
      logic [31:0] status;
      int frames_per_port;
      if (!$value$plusargs("frames=%d", frames_per_port)) frames_per_port = 20;
      check_learn_fail = 1;
      wait_init();

      // Verify status succeeded, disabled, verifying and failed in turn
      for (int p = 0; p < num_ports; p++) begin
        tx_verify_status[p] = 2'((p % 4 == 0) ? WTS_VERIFY_SUCCEEDED : (p % 4 == 1) ?
                                 WTS_VERIFY_DISABLED : (p % 4 == 2) ? WTS_VERIFY_ACTIVE : WTS_VERIFY_FAILED);
        reg_write(port_reg(p, WTS_REG_PORT_PREEMPT), 32'h0F);
        model.preempt_classes[p] = 8'h0F;
        set_port_bit(p, WTS_PORT_CTRL_PREEMPT_EN, p != 5);
      end
      wait_cycles(20);
      for (int p = 0; p < num_ports; p++) begin
        reg_read(port_reg(p, WTS_REG_PORT_STATUS), status);
        check(status[WTS_PORT_STATUS_PREEMPT_ACTIVE] == model.preempt_active(p
              ) && status[WTS_PORT_STATUS_VERIFY_LSB+:2] == tx_verify_status[p], $sformatf(
              "port %0d PORT_STATUS %02x, preemption active %0d, verify %0d",
              p,
              status,
              model.preempt_active(
                  p
              ),
              tx_verify_status[p]
              ));
      end
      mixed_setup();

      note($sformatf("%0d random frames per port, classes 0 to 3 preemptable", frames_per_port));
      for (int p = 0; p < num_ports; p++) tx_stall_percent[p] = 10;
      mixed_traffic(frames_per_port);
      drain(3000, 1000000);
      expect_delivered("preemption traffic");
      for (int p = 0; p < num_ports; p++) begin
        tx_stall_percent[p] = 0;
        check(tx_hold_cycles[p] == 0, $sformatf("port %0d: mac_hold_req low without a gate list", p
              ));
        if (tx_preemptions[p] != 0)
          note($sformatf("port %0d: %0d pMAC frames preempted", p, tx_preemptions[p]));
      end
      final_checks();
    endtask

    `include "wts_top_ptp_tests.svh"
    `include "wts_top_sched_tests.svh"
    `include "wts_top_ct_tests.svh"
    `include "wts_top_stats_tests.svh"
    `include "wts_top_drop_tests.svh"
    `include "wts_top_review_tests.svh"
    `include "wts_top_psfp_tests.svh"
    `include "wts_top_schedule_tests.svh"
    `include "wts_top_sched_random_tests.svh"
    `include "wts_top_sched_release_tests.svh"
    `include "wts_top_sched_window_tests.svh"
    `include "wts_top_frer_tests.svh"
    `include "wts_top_frer_latent_tests.svh"
    `include "wts_top_storage_tests.svh"
    `include "wts_top_port_reset_tests.svh"
    `include "wts_top_ct_latency_tests.svh"
    `include "wts_top_ct_start_tests.svh"
    `include "wts_top_port_reset_held_tests.svh"
    `include "wts_top_port_reset_held_again_tests.svh"
    `include "wts_top_express_ct_busy_tests.svh"

    task run_test(input string name);
      case (name)
        "smoke": test_smoke();
        "unicast_learning": test_unicast_learning();
        "multicast_static": test_multicast_static();
        "flood_unknown": test_flood_unknown();
        "station_move": test_station_move();
        "aging": test_aging();
        "vlan_filtering": test_vlan_filtering();
        "vlan_edits": test_vlan_edits();
        "pcap_edits": test_pcap_edits();
        "rtag": test_rtag();
        "max_sdu": test_max_sdu();
        "rx_errors": test_rx_errors();
        "drop_reasons": test_drop_reasons();
        "port_reset": test_port_reset();
        "core_reset": test_core_reset();
        "random_mixed": test_random_mixed();
        "preemption": test_preemption();
        "cut_through": test_cut_through();
        "one_step": test_one_step();
        "one_step_step": test_one_step_step();
        "gate_list": test_gate_list();
        "cbs": test_cbs();
        "ct_aligned": test_ct_aligned();
        "ct_multicast": test_ct_multicast();
        "ct_small_sdu": test_ct_small_sdu();
        "counters_linerate": test_counters_linerate();
        "table_race": test_table_race();
        "buffer_full": test_buffer_full();
        "repl_full": test_repl_full();
        "port_down": test_port_down();
        "express_all_ports": test_express_all_ports();
        "sched_pools": test_sched_pools();
        "rx_preemption": test_rx_preemption();
        "psfp_gates": test_psfp_gates();
        "psfp_meters": test_psfp_meters();
        "ct_mcast_busy": test_ct_mcast_busy();
        "ct_mcast_stall": test_ct_mcast_stall();
        "ct_mcast_fcs": test_ct_mcast_fcs();
        "sched_steps": test_sched_steps();
        "sched_long_open": test_sched_long_open();
        "sched_pmac_close": test_sched_pmac_close();
        "sched_random", "sched_random_2", "sched_random_3", "sched_random_long_1", "sched_random_long_2", "sched_random_long_3", "sched_random_long_4", "sched_random_long_5", "sched_random_long_6", "sched_random_long_7", "sched_random_long_8", "sched_random_long_9", "sched_random_long_10":
          test_sched_random();
        "sched_mac_burst": test_sched_mac_burst();
        "sched_pmac_start": test_sched_pmac_start();
        "sched_map_change": test_sched_map_change();
        "sched_prefetch_change": test_sched_prefetch_change();
        "tx_overrun": test_tx_overrun();
        "sched_window_sdu": test_sched_window_sdu();
        "sched_long_cycle": test_sched_long_cycle();
        "frer_random": test_frer_random();
        "frer_wrap": test_frer_wrap();
        "frer_latent_reset": test_frer_latent_reset();
        "ct_aligned_streams": test_ct_aligned_streams();
        "ct_multicast_streams": test_ct_multicast_streams();
        "stored_bcast_bursts": test_stored_bcast_bursts();
        "ct_start_speeds": test_ct_start_speeds();
        "ct_start_margin": test_ct_start_margin();
        "psfp_frer_random": test_psfp_frer_random();
        "split_recovery": test_split_recovery();
        "port_reset_stall": test_port_reset_stall();
        "port_reset_withdraw": test_port_reset_withdraw();
        "port_reset_pulse": test_port_reset_pulse();
        "port_reset_idle": test_port_reset_idle();
        "port_reset_held": test_port_reset_held();
        "port_reset_held_pf", "port_reset_held_pf_2", "port_reset_held_pf_3":
          test_port_reset_held_pf();
        "port_reset_held_ct", "port_reset_held_ct_2", "port_reset_held_ct_3":
          test_port_reset_held_ct();
        "port_reset_held_again_pf": test_port_reset_held_again_pf();
        "port_reset_held_again_ct": test_port_reset_held_again_ct();
        "express_ct_busy": test_express_ct_busy();
        "ct_latency_1g": test_ct_latency(WTS_SPEED_1G);
        "ct_latency_2g5": test_ct_latency(WTS_SPEED_2G5);
        "ct_latency_5g": test_ct_latency(WTS_SPEED_5G);
        "ct_latency_10g": test_ct_latency(WTS_SPEED_10G);
        default: check(0, {"unknown test ", name});
      endcase
    endtask

  endclass

  // Tests seen by the guard-band checker
  wts_top_tests guard_tests;

endpackage

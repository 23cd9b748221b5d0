// Netlist test

package wts_netlist_tests_pkg;

  import wts_env_pkg::*;
  import wts_model_pkg::*;
  import wts_bench_pkg::*;
  import wts_top_tests_pkg::*;

  class wts_netlist_tests extends wts_top_tests;
    function new(input int ports, input int cells, input int fast_base,
                 input wts_model model_handle, input wts_scoreboard board_handle, input string name,
                 input string folder);
      super.new(ports, cells, fast_base, model_handle, board_handle, name, folder);
    endfunction

    // Store-and-forward on the slow ports, then cut-through between the fast ports
    task test_netlist();
      int lengths[$] = '{64, 300, 1518};
      int fast = fast_port_base;
      wts_verdict verdicts[$];
      wts_verdict verdict;
      check_learn_fail = 1;
      wait_init();
      expect_reg(WTS_WIN_GLOBAL + 20'(WTS_REG_ID), WTS_ID_VALUE, "ID");

      // Flood and learn
      note("broadcast from port 0 and unknown unicast from the last port");
      verdict = send(0, 0, frame_of(BROADCAST, station(1), untagged, 64));
      check(verdict.copies.size() == num_ports - 1, "model floods the broadcast");
      verdicts.push_back(verdict);
      verdicts.push_back(send(last_port(), 0, frame_of(station(99), station(2), untagged, 200)));
      drain();
      expect_delivered("flood");
      learn_stations(1800, "learning", untagged);

      // Store-and-forward unicast
      note("store-and-forward unicast between learned stations");
      for (int p = 0; p < num_ports; p++) begin
        int target = (p + 1) % num_ports;
        verdict = send(p, 0, frame_of(station(1800 + target), station(1800 + p), untagged,
                                      lengths[p%lengths.size()]));
        check(!verdict.cut_through && verdict.dest == 12'(1 << target), $sformatf(
              "model stores frame %0d for port %0d", verdict.frame_id, target));
        verdicts.push_back(verdict);
      end
      drain();
      expect_delivered("store-and-forward");

      // Cut-through between the fast ports
      for (int p = fast; p < num_ports; p++) set_port_bit(p, WTS_PORT_CTRL_CUT_THROUGH, 1);
      note("cut-through unicast between the fast ports");
      foreach (lengths[k]) begin
        int source = (k % 2 == 0) ? fast : last_port();
        int target = (k % 2 == 0) ? last_port() : fast;
        verdict = send(source, 0, frame_of(station(1800 + target), station(1800 + source), untagged,
                                           lengths[k]));
        check(verdict.cut_through, $sformatf("model cuts frame %0d through", verdict.frame_id));
        verdicts.push_back(verdict);
        wait_rx_idle(300);
      end
      drain();
      expect_delivered("cut-through");
      check_cut_through(verdicts, "netlist");
      report_cut_through(verdicts, lengths.size());
      final_checks();
    endtask

    // Log the worst first-word latency of the cut-through copies
    function void report_cut_through(input wts_verdict verdicts[$], input int expected);
      longint worst = -1;
      int copies = 0;
      foreach (verdicts[v]) begin
        foreach (verdicts[v].copies[c]) begin
          wts_copy copy = verdicts[v].copies[c];
          if (copy.seen == null || !copy.cut_through) continue;
          copies++;
          if (copy.seen.valid_cycle - sent[verdicts[v].frame_id].byte64_cycle > worst)
            worst = copy.seen.valid_cycle - sent[verdicts[v].frame_id].byte64_cycle;
        end
      end
      check(copies == expected, $sformatf("%0d cut-through copies seen", copies));
      note($sformatf("%0d cut-through copies, first word at most %0d cycles after byte 64", copies,
                     worst));
    endfunction
  endclass

endpackage

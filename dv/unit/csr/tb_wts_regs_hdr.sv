// Register header against the RTL map

module tb_wts_regs_hdr;

  `include "wts_defs.vh"
  `include "wts_regs.vh"
  `include "wts_csr.vh"
  `include "wts_prs.vh"
  `include "wts_fdb.vh"
  `include "wts_psfp.vh"
  `include "wts_frer.vh"
  `include "wts_tas.vh"
  `include "wts_ptp.vh"
  `include "wts_tx.vh"

  import "DPI-C" function longint wts_hdr_value(input string name);
  import "DPI-C" function int wts_hdr_count();
  import "DPI-C" function longint wts_hdr_port_reg(
    input int port,
    input int offset
  );
  import "DPI-C" function longint wts_hdr_class_reg(
    input int port,
    input int tc,
    input int offset
  );
  import "DPI-C" function longint wts_hdr_stat_drop(
    input int port,
    input int reason
  );
  import "DPI-C" function longint wts_hdr_stat_queue_drop(
    input int port,
    input int tc
  );
  import "DPI-C" function longint wts_hdr_stat_tx_overrun(
    input int port,
    input int tc
  );
  import "DPI-C" function longint wts_hdr_stat_filter(
    input int filter,
    input int counter
  );
  import "DPI-C" function longint wts_hdr_stat_frer(
    input int index,
    input int kind
  );
  import "DPI-C" function longint wts_hdr_tas_reg(
    input int port,
    input int offset
  );
  import "DPI-C" function longint wts_hdr_sgate_reg(
    input int gate,
    input int offset
  );

  int passed;
  int failed;
  int compared;

  function automatic void check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL: %s", what);
    end
  endfunction

  function automatic void check_value(input string name, input longint rtl_value);
    longint header_value = wts_hdr_value(name);
    compared++;
    check(header_value == rtl_value, $sformatf(
          "%s: header 0x%0h, RTL 0x%0h", name, header_value, rtl_value));
  endfunction

  initial begin
    passed   = 0;
    failed   = 0;
    compared = 0;
    $display("tb_wts_regs_hdr: header generated from the include files");
    check($system("python3 scripts/regs_header --check") == 0,
          "sw/include/wts_regs.h matches scripts/regs_header");

    $display("tb_wts_regs_hdr: header values");
`include "wts_regs_hdr_names.svh"
    check(compared == wts_hdr_count(), $sformatf(
          "%0d names compared, header table has %0d", compared, wts_hdr_count()));

    $display("tb_wts_regs_hdr: address helpers");
    for (int port = 0; port < WTS_MAX_PORTS; port++) begin
      check(wts_hdr_port_reg(port, WTS_REG_PORT_STATUS
            ) == WTS_WIN_PORT + port * WTS_PORT_STRIDE + WTS_REG_PORT_STATUS, "WTS_PORT_REG");
      for (int tc = 0; tc < WTS_NUM_TC; tc++) begin
        check(wts_hdr_class_reg(port, tc, WTS_REG_CLASS_IDLE_SLOPE
              ) == WTS_WIN_CLASS + port * WTS_PORT_STRIDE + tc * WTS_CLASS_STRIDE +
                  WTS_REG_CLASS_IDLE_SLOPE,
              "WTS_CLASS_REG");
        check(wts_hdr_stat_queue_drop(port, tc
              ) == WTS_WIN_STAT_PORT + port * WTS_STAT_PORT_STRIDE + WTS_STAT_QUEUE_DROP_BASE +
                  tc * 8,
              "WTS_STAT_QUEUE_DROP");
        check(wts_hdr_stat_tx_overrun(port, tc
              ) == WTS_WIN_STAT_PORT + port * WTS_STAT_PORT_STRIDE + WTS_STAT_TX_OVERRUN_BASE +
                  tc * 8,
              "WTS_STAT_TX_OVERRUN");
      end
      for (int reason = 0; reason < WTS_NUM_REASONS; reason++) begin
        check(
            wts_hdr_stat_drop(port, reason
            ) == WTS_WIN_STAT_PORT + port * WTS_STAT_PORT_STRIDE + WTS_STAT_DROP_BASE + reason * 8,
            "WTS_STAT_DROP");
      end
    end
    check(wts_hdr_stat_filter(1023, WTS_STAT_FILTER_METER_DROP
          ) == WTS_WIN_STAT_FILTER + 1023 * WTS_STAT_FILTER_STRIDE + WTS_STAT_FILTER_METER_DROP,
          "WTS_STAT_FILTER");
    check(wts_hdr_stat_frer(255, WTS_FRER_LATENT_ERROR
          ) == WTS_WIN_STAT_FRER + 255 * WTS_STAT_FRER_STRIDE + WTS_FRER_LATENT_ERROR * 8,
          "WTS_STAT_FRER");
    for (int port = 0; port < WTS_MAX_PORTS; port++) begin
      check(wts_hdr_tas_reg(port, WTS_TAS_REG_STATUS
            ) == WTS_WIN_TAS + port * WTS_TAS_PORT_STRIDE + WTS_TAS_REG_STATUS, "WTS_TAS_REG");
    end
    for (int gate = 0; gate < WTS_NUM_SGATES; gate++) begin
      check(wts_hdr_sgate_reg(gate, WTS_SGATE_REG_STATUS
            ) == WTS_WIN_PSFP + (gate << WTS_SGATE_STRIDE_SHIFT) + WTS_SGATE_REG_STATUS,
            "WTS_SGATE_REG");
    end
    $display("tb_wts_regs_hdr: %0d names compared", compared);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule

// Register header against the RTL map

module tb_wts_regs_hdr;

  `include "wts_defs.vh"
  `include "wts_regs.vh"
  `include "wts_csr.vh"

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
  import "DPI-C" function longint wts_hdr_stat_filter(
    input int filter,
    input int counter
  );
  import "DPI-C" function longint wts_hdr_stat_frer(
    input int index,
    input int kind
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
    $display("tb_wts_regs_hdr: header values");
    check_value("WTS_WIN_GLOBAL", WTS_WIN_GLOBAL);
    check_value("WTS_WIN_TABLE", WTS_WIN_TABLE);
    check_value("WTS_WIN_PTP", WTS_WIN_PTP);
    check_value("WTS_WIN_TX", WTS_WIN_TX);
    check_value("WTS_WIN_PORT", WTS_WIN_PORT);
    check_value("WTS_WIN_CLASS", WTS_WIN_CLASS);
    check_value("WTS_WIN_TAS", WTS_WIN_TAS);
    check_value("WTS_WIN_PSFP", WTS_WIN_PSFP);
    check_value("WTS_WIN_FRER", WTS_WIN_FRER);
    check_value("WTS_WIN_STAT_PORT", WTS_WIN_STAT_PORT);
    check_value("WTS_WIN_STAT_FILTER", WTS_WIN_STAT_FILTER);
    check_value("WTS_WIN_STAT_FRER", WTS_WIN_STAT_FRER);
    check_value("WTS_WIN_STAT_GEN", WTS_WIN_STAT_GEN);
    check_value("WTS_WIN_SMALL_SIZE", WTS_WIN_SMALL_SIZE);
    check_value("WTS_WIN_UNIT_SIZE", WTS_WIN_UNIT_SIZE);
    check_value("WTS_PORT_STRIDE", WTS_PORT_STRIDE);
    check_value("WTS_CLASS_STRIDE", WTS_CLASS_STRIDE);
    check_value("WTS_TAS_PORT_STRIDE", WTS_TAS_PORT_STRIDE);
    check_value("WTS_STAT_PORT_STRIDE", WTS_STAT_PORT_STRIDE);
    check_value("WTS_STAT_FILTER_STRIDE", WTS_STAT_FILTER_STRIDE);
    check_value("WTS_STAT_FRER_STRIDE", WTS_STAT_FRER_STRIDE);
    check_value("WTS_STAT_GEN_STRIDE", WTS_STAT_GEN_STRIDE);
    check_value("WTS_REG_ID", WTS_REG_ID);
    check_value("WTS_REG_VERSION", WTS_REG_VERSION);
    check_value("WTS_REG_CAPABILITY", WTS_REG_CAPABILITY);
    check_value("WTS_REG_STATUS", WTS_REG_STATUS);
    check_value("WTS_REG_CTRL", WTS_REG_CTRL);
    check_value("WTS_REG_AGING_TIME", WTS_REG_AGING_TIME);
    check_value("WTS_REG_RTAG_ETYPE", WTS_REG_RTAG_ETYPE);
    check_value("WTS_REG_SCHED_CELL_RESERVE", WTS_REG_SCHED_CELL_RESERVE);
    check_value("WTS_REG_SCHED_DESC_RESERVE", WTS_REG_SCHED_DESC_RESERVE);
    check_value("WTS_REG_PORT_RESET", WTS_REG_PORT_RESET);
    check_value("WTS_REG_PORT_RESET_STATUS", WTS_REG_PORT_RESET_STATUS);
    check_value("WTS_REG_IRQ_STATUS", WTS_REG_IRQ_STATUS);
    check_value("WTS_REG_IRQ_ENABLE", WTS_REG_IRQ_ENABLE);
    check_value("WTS_REG_SCRATCH", WTS_REG_SCRATCH);
    check_value("WTS_REG_BUF_FREE", WTS_REG_BUF_FREE);
    check_value("WTS_REG_BUF_USED", WTS_REG_BUF_USED);
    check_value("WTS_REG_BUF_INFLIGHT", WTS_REG_BUF_INFLIGHT);
    check_value("WTS_REG_LEARN_FAIL_LO", WTS_REG_LEARN_FAIL_LO);
    check_value("WTS_REG_LEARN_FAIL_HI", WTS_REG_LEARN_FAIL_HI);
    check_value("WTS_ID_VALUE", WTS_ID_VALUE);
    check_value("WTS_VERSION_VALUE", WTS_VERSION_VALUE);
    check_value("WTS_CAP_PORTS_LSB", WTS_CAP_PORTS_LSB);
    check_value("WTS_CAP_FAST_BASE_LSB", WTS_CAP_FAST_BASE_LSB);
    check_value("WTS_CAP_CELLS_LSB", WTS_CAP_CELLS_LSB);
    check_value("WTS_STATUS_INIT_DONE", WTS_STATUS_INIT_DONE);
    check_value("WTS_STATUS_FDB_INIT", WTS_STATUS_FDB_INIT);
    check_value("WTS_STATUS_PRS_INIT", WTS_STATUS_PRS_INIT);
    check_value("WTS_STATUS_PSFP_INIT", WTS_STATUS_PSFP_INIT);
    check_value("WTS_STATUS_FRER_INIT", WTS_STATUS_FRER_INIT);
    check_value("WTS_STATUS_BM_INIT", WTS_STATUS_BM_INIT);
    check_value("WTS_STATUS_QM_INIT", WTS_STATUS_QM_INIT);
    check_value("WTS_STATUS_TAS_INIT", WTS_STATUS_TAS_INIT);
    check_value("WTS_STATUS_CSR_INIT", WTS_STATUS_CSR_INIT);
    check_value("WTS_CTRL_LEARN_EN", WTS_CTRL_LEARN_EN);
    check_value("WTS_CTRL_AGING_EN", WTS_CTRL_AGING_EN);
    check_value("WTS_IRQ_TABLE_DONE", WTS_IRQ_TABLE_DONE);
    check_value("WTS_IRQ_PTP_CAPTURE0", WTS_IRQ_PTP_CAPTURE0);
    check_value("WTS_IRQ_PTP_CAPTURE1", WTS_IRQ_PTP_CAPTURE1);
    check_value("WTS_IRQ_PTP_PPS", WTS_IRQ_PTP_PPS);
    check_value("WTS_IRQ_TAS_CHANGE", WTS_IRQ_TAS_CHANGE);
    check_value("WTS_IRQ_TAS_ERROR", WTS_IRQ_TAS_ERROR);
    check_value("WTS_IRQ_PSFP_BLOCKED", WTS_IRQ_PSFP_BLOCKED);
    check_value("WTS_IRQ_FRER_LATENT", WTS_IRQ_FRER_LATENT);
    check_value("WTS_IRQ_TWO_STEP", WTS_IRQ_TWO_STEP);
    check_value("WTS_IRQ_LEARN_FAIL", WTS_IRQ_LEARN_FAIL);
    check_value("WTS_IRQ_PORT_RESET_DONE", WTS_IRQ_PORT_RESET_DONE);
    check_value("WTS_NUM_IRQ", WTS_NUM_IRQ);
    check_value("WTS_REG_TBL_CMD", WTS_REG_TBL_CMD);
    check_value("WTS_REG_TBL_INDEX", WTS_REG_TBL_INDEX);
    check_value("WTS_REG_TBL_STATUS", WTS_REG_TBL_STATUS);
    check_value("WTS_REG_TBL_DATA0", WTS_REG_TBL_DATA0);
    check_value("WTS_REG_TBL_DATA1", WTS_REG_TBL_DATA1);
    check_value("WTS_REG_TBL_DATA2", WTS_REG_TBL_DATA2);
    check_value("WTS_REG_TBL_DATA3", WTS_REG_TBL_DATA3);
    check_value("WTS_TBL_CMD_ID_LSB", WTS_TBL_CMD_ID_LSB);
    check_value("WTS_TBL_CMD_OP_LSB", WTS_TBL_CMD_OP_LSB);
    check_value("WTS_TBL_STATUS_BUSY", WTS_TBL_STATUS_BUSY);
    check_value("WTS_TBL_STATUS_OVERRUN", WTS_TBL_STATUS_OVERRUN);
    check_value("WTS_TBL_STATUS_CODE_LSB", WTS_TBL_STATUS_CODE_LSB);
    check_value("WTS_TBL_MAC", WTS_TBL_MAC);
    check_value("WTS_TBL_VLAN", WTS_TBL_VLAN);
    check_value("WTS_TBL_SID", WTS_TBL_SID);
    check_value("WTS_TBL_FILTER", WTS_TBL_FILTER);
    check_value("WTS_TBL_GEN", WTS_TBL_GEN);
    check_value("WTS_TBL_GATE_LIST", WTS_TBL_GATE_LIST);
    check_value("WTS_TBL_SGATE_LIST", WTS_TBL_SGATE_LIST);
    check_value("WTS_TBL_METER", WTS_TBL_METER);
    check_value("WTS_TBL_RECOVERY", WTS_TBL_RECOVERY);
    check_value("WTS_TBL_OP_W", WTS_TBL_OP_W);
    check_value("WTS_TBL_OP_READ", WTS_TBL_OP_READ);
    check_value("WTS_TBL_OP_WRITE", WTS_TBL_OP_WRITE);
    check_value("WTS_TBL_OP_INSERT", WTS_TBL_OP_INSERT);
    check_value("WTS_TBL_OP_DELETE", WTS_TBL_OP_DELETE);
    check_value("WTS_TBL_OP_FLUSH", WTS_TBL_OP_FLUSH);
    check_value("WTS_TBL_OP_LOOKUP", WTS_TBL_OP_LOOKUP);
    check_value("WTS_TBL_OK", WTS_TBL_OK);
    check_value("WTS_TBL_NOT_FOUND", WTS_TBL_NOT_FOUND);
    check_value("WTS_TBL_FULL", WTS_TBL_FULL);
    check_value("WTS_TBL_BAD_INDEX", WTS_TBL_BAD_INDEX);
    check_value("WTS_TBL_BAD_OP", WTS_TBL_BAD_OP);
    check_value("WTS_TBL_BAD_TABLE", WTS_TBL_BAD_TABLE);
    check_value("WTS_TBL_STATIC", WTS_TBL_STATIC);
    check_value("WTS_REG_PORT_CTRL", WTS_REG_PORT_CTRL);
    check_value("WTS_REG_PORT_VLAN", WTS_REG_PORT_VLAN);
    check_value("WTS_REG_PORT_MAX_LEN", WTS_REG_PORT_MAX_LEN);
    check_value("WTS_REG_PORT_PCP_MAP", WTS_REG_PORT_PCP_MAP);
    check_value("WTS_REG_PORT_TX_LATENCY", WTS_REG_PORT_TX_LATENCY);
    check_value("WTS_REG_PORT_RX_LATENCY", WTS_REG_PORT_RX_LATENCY);
    check_value("WTS_REG_PORT_SCHED_TC", WTS_REG_PORT_SCHED_TC);
    check_value("WTS_REG_PORT_CELL_LIMIT", WTS_REG_PORT_CELL_LIMIT);
    check_value("WTS_REG_PORT_DESC_LIMIT", WTS_REG_PORT_DESC_LIMIT);
    check_value("WTS_REG_PORT_PREEMPT", WTS_REG_PORT_PREEMPT);
    check_value("WTS_REG_PORT_HOLD_ADVANCE", WTS_REG_PORT_HOLD_ADVANCE);
    check_value("WTS_REG_PORT_RELEASE_ADVANCE", WTS_REG_PORT_RELEASE_ADVANCE);
    check_value("WTS_REG_PORT_STATUS", WTS_REG_PORT_STATUS);
    check_value("WTS_PORT_CTRL_RX_EN", WTS_PORT_CTRL_RX_EN);
    check_value("WTS_PORT_CTRL_TX_EN", WTS_PORT_CTRL_TX_EN);
    check_value("WTS_PORT_CTRL_CUT_THROUGH", WTS_PORT_CTRL_CUT_THROUGH);
    check_value("WTS_PORT_CTRL_PREEMPT_EN", WTS_PORT_CTRL_PREEMPT_EN);
    check_value("WTS_PORT_CTRL_ONE_STEP", WTS_PORT_CTRL_ONE_STEP);
    check_value("WTS_PORT_CTRL_STAG", WTS_PORT_CTRL_STAG);
    check_value("WTS_PORT_CTRL_LEARN_EN", WTS_PORT_CTRL_LEARN_EN);
    check_value("WTS_PORT_CTRL_INGRESS_FILTER", WTS_PORT_CTRL_INGRESS_FILTER);
    check_value("WTS_PORT_CTRL_SPEED_LSB", WTS_PORT_CTRL_SPEED_LSB);
    check_value("WTS_PORT_VLAN_PVID_LSB", WTS_PORT_VLAN_PVID_LSB);
    check_value("WTS_PORT_VLAN_PCP_LSB", WTS_PORT_VLAN_PCP_LSB);
    check_value("WTS_PORT_STATUS_IN_RESET", WTS_PORT_STATUS_IN_RESET);
    check_value("WTS_PORT_STATUS_PREEMPT_ACTIVE", WTS_PORT_STATUS_PREEMPT_ACTIVE);
    check_value("WTS_PORT_STATUS_VERIFY_LSB", WTS_PORT_STATUS_VERIFY_LSB);
    check_value("WTS_SPEED_1G", WTS_SPEED_1G);
    check_value("WTS_SPEED_2G5", WTS_SPEED_2G5);
    check_value("WTS_SPEED_5G", WTS_SPEED_5G);
    check_value("WTS_SPEED_10G", WTS_SPEED_10G);
    check_value("WTS_VERIFY_DISABLED", WTS_VERIFY_DISABLED);
    check_value("WTS_VERIFY_ACTIVE", WTS_VERIFY_ACTIVE);
    check_value("WTS_VERIFY_SUCCEEDED", WTS_VERIFY_SUCCEEDED);
    check_value("WTS_VERIFY_FAILED", WTS_VERIFY_FAILED);
    check_value("WTS_REG_CLASS_MAX_SDU", WTS_REG_CLASS_MAX_SDU);
    check_value("WTS_REG_CLASS_CELL_LIMIT", WTS_REG_CLASS_CELL_LIMIT);
    check_value("WTS_REG_CLASS_DESC_LIMIT", WTS_REG_CLASS_DESC_LIMIT);
    check_value("WTS_REG_CLASS_IDLE_SLOPE", WTS_REG_CLASS_IDLE_SLOPE);
    check_value("WTS_STAT_RX_FRAMES", WTS_STAT_RX_FRAMES);
    check_value("WTS_STAT_RX_OCTETS", WTS_STAT_RX_OCTETS);
    check_value("WTS_STAT_RX_FCS_ERRORS", WTS_STAT_RX_FCS_ERRORS);
    check_value("WTS_STAT_RX_RUNTS", WTS_STAT_RX_RUNTS);
    check_value("WTS_STAT_RX_OVERSIZE", WTS_STAT_RX_OVERSIZE);
    check_value("WTS_STAT_RX_MAC_ERRORS", WTS_STAT_RX_MAC_ERRORS);
    check_value("WTS_STAT_RX_OVERFLOW", WTS_STAT_RX_OVERFLOW);
    check_value("WTS_STAT_TX_FRAMES", WTS_STAT_TX_FRAMES);
    check_value("WTS_STAT_TX_OCTETS", WTS_STAT_TX_OCTETS);
    check_value("WTS_STAT_TX_ERRORS", WTS_STAT_TX_ERRORS);
    check_value("WTS_STAT_TX_DISCARDS", WTS_STAT_TX_DISCARDS);
    check_value("WTS_STAT_DROP_BASE", WTS_STAT_DROP_BASE);
    check_value("WTS_STAT_QUEUE_DROP_BASE", WTS_STAT_QUEUE_DROP_BASE);
    check_value("WTS_DROP_NONE", WTS_DROP_NONE);
    check_value("WTS_DROP_RX_ERROR", WTS_DROP_RX_ERROR);
    check_value("WTS_DROP_PORT_DOWN", WTS_DROP_PORT_DOWN);
    check_value("WTS_DROP_VLAN_INGRESS", WTS_DROP_VLAN_INGRESS);
    check_value("WTS_DROP_LINK_LOCAL", WTS_DROP_LINK_LOCAL);
    check_value("WTS_DROP_NO_DEST", WTS_DROP_NO_DEST);
    check_value("WTS_DROP_PSFP_GATE", WTS_DROP_PSFP_GATE);
    check_value("WTS_DROP_PSFP_SDU", WTS_DROP_PSFP_SDU);
    check_value("WTS_DROP_PSFP_BLOCKED", WTS_DROP_PSFP_BLOCKED);
    check_value("WTS_DROP_PSFP_METER", WTS_DROP_PSFP_METER);
    check_value("WTS_DROP_FRER_DISCARD", WTS_DROP_FRER_DISCARD);
    check_value("WTS_DROP_ADMIT_CELLS", WTS_DROP_ADMIT_CELLS);
    check_value("WTS_DROP_ADMIT_DESC", WTS_DROP_ADMIT_DESC);
    check_value("WTS_DROP_REPL_FULL", WTS_DROP_REPL_FULL);
    check_value("WTS_DROP_BUFFER_FULL", WTS_DROP_BUFFER_FULL);
    check_value("WTS_DROP_QUEUE_MAX_SDU", WTS_DROP_QUEUE_MAX_SDU);
    check_value("WTS_DROP_PORT_FLUSH", WTS_DROP_PORT_FLUSH);
    check_value("WTS_DROP_PARSE", WTS_DROP_PARSE);
    check_value("WTS_NUM_REASONS", WTS_NUM_REASONS);
    check_value("WTS_STAT_FILTER_MATCHING", WTS_STAT_FILTER_MATCHING);
    check_value("WTS_STAT_FILTER_PASSING", WTS_STAT_FILTER_PASSING);
    check_value("WTS_STAT_FILTER_GATE_DROP", WTS_STAT_FILTER_GATE_DROP);
    check_value("WTS_STAT_FILTER_SDU_DROP", WTS_STAT_FILTER_SDU_DROP);
    check_value("WTS_STAT_FILTER_METER_DROP", WTS_STAT_FILTER_METER_DROP);
    check_value("WTS_FRER_GEN_FRAME", WTS_FRER_GEN_FRAME);
    check_value("WTS_FRER_PASSED", WTS_FRER_PASSED);
    check_value("WTS_FRER_DISCARDED", WTS_FRER_DISCARDED);
    check_value("WTS_FRER_OUT_OF_ORDER", WTS_FRER_OUT_OF_ORDER);
    check_value("WTS_FRER_ROGUE", WTS_FRER_ROGUE);
    check_value("WTS_FRER_LOST", WTS_FRER_LOST);
    check_value("WTS_FRER_TAGLESS", WTS_FRER_TAGLESS);
    check_value("WTS_FRER_RESET", WTS_FRER_RESET);
    check_value("WTS_FRER_LATENT_ERROR", WTS_FRER_LATENT_ERROR);
    check_value("WTS_STAT_FILTERS", WTS_STAT_FILTERS);
    check_value("WTS_STAT_FRER_INDICES", WTS_STAT_FRER_INDICES);
    check_value("WTS_STAT_FRER_KINDS", WTS_STAT_FRER_KINDS);
    check_value("WTS_RTAG_ETYPE_DEFAULT", WTS_RTAG_ETYPE_DEFAULT);
    check_value("WTS_PCP_MAP_DEFAULT", WTS_PCP_MAP_DEFAULT);
    check_value("WTS_AGING_TIME_DEFAULT", WTS_AGING_TIME_DEFAULT);
    check_value("WTS_PVID_DEFAULT", WTS_PVID_DEFAULT);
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
    $display("tb_wts_regs_hdr: %0d names compared", compared);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule

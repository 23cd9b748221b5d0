// csr unit testbench

module tb_wts_csr;

  `include "wts_defs.vh"
  `include "wts_regs.vh"
  `include "wts_csr.vh"

  localparam int NUM_PORTS = 12;
  localparam int NUM_CELLS = 8192;
  localparam int FAST_PORT_BASE = 8;
  localparam int UNITS = 5;
  localparam int OWNERS = 5;
  localparam int TEST_FILTERS = 24;
  localparam int TEST_FRER = 12;
  // Counters of the largest engines (generated frames, filter kinds), swept one per cycle
  localparam int SWEEP_COUNTERS = WTS_NUM_HANDLES;
  localparam int COUNTER_READ_BOUND = 8;
  localparam int WRITE_BOUND = 8;
  localparam int QUEUED_BOUND = 16;
  // Events that reach the inputs this many cycles before a counter read is
  // accepted are in the value it returns
  localparam int INCLUDE_CYCLES = 16;
  // The same under any load, by the store of the engine
  localparam int PENDING_INCLUDE = 16;
  localparam int OVERRUN_INCLUDE = NUM_PORTS * 8 + (NUM_PORTS * 8 + 5) / 6;
  // Cycles of back-to-back reads of each engine under the worst load
  localparam int LOAD_CYCLES = 10000;

  longint unsigned cycle;

  logic clk;
  logic rst_n;

  initial begin
    clk   = 1'b0;
    rst_n = 1'b0;
    forever #1 clk = ~clk;
  end

  // AXI4-Lite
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

  // Register bus and table port
  logic csr_reg_valid;
  logic csr_reg_write;
  logic [19:0] csr_reg_addr;
  logic [31:0] csr_reg_wdata;
  logic [UNITS-1:0] csr_reg_sel;
  logic [UNITS-1:0] unit_ack;
  logic [31:0] unit_rdata[UNITS];
  logic [UNITS-1:0] unit_err;
  logic csr_tbl_valid;
  logic [3:0] csr_tbl_id;
  logic [3:0] csr_tbl_op;
  logic [15:0] csr_tbl_index;
  logic [127:0] csr_tbl_wdata;
  logic [OWNERS-1:0] owner_ack;
  logic [127:0] owner_rdata[OWNERS];
  logic [3:0] owner_status[OWNERS];

  // Events and status inputs
  logic rx_stat_valid;
  logic [WTS_RXS_W-1:0] rx_stat;
  logic tx_stat_valid;
  logic [WTS_TXS_W-1:0] tx_stat;
  logic bm_drop_valid;
  logic [WTS_DROPS_W-1:0] bm_drop;
  logic psfp_stat_valid;
  logic [WTS_PSFPS_W-1:0] psfp_stat;
  logic frer_stat_valid;
  logic [WTS_FRERS_W-1:0] frer_stat;
  logic tas_overrun_valid;
  logic [WTS_PORT_W-1:0] tas_overrun_port;
  logic [WTS_TC_W-1:0] tas_overrun_class;
  logic fdb_learn_fail;
  logic [1:0] ptp_irq_capture;
  logic ptp_irq_pps;
  logic tas_irq_change;
  logic tas_irq_error;
  logic psfp_irq_blocked;
  logic frer_irq_latent;
  logic tx_irq_two_step;
  logic prs_init_done;
  logic fdb_init_done;
  logic psfp_init_done;
  logic frer_init_done;
  logic bm_init_done;
  logic qm_init_done;
  logic tas_init_done;
  logic [NUM_PORTS-1:0] tx_port_quiesced;
  logic [NUM_PORTS-1:0] bm_port_flushed;
  logic [NUM_PORTS-1:0] pre_active;
  logic [NUM_PORTS*2-1:0] mac_verify_status;
  logic csr_init_done;
  logic [NUM_PORTS-1:0] csr_port_rst_req;
  logic [NUM_PORTS-1:0] csr_port_rst;
  logic [NUM_PORTS*WTS_NUM_TC*WTS_LEN_W-1:0] csr_class_max_sdu;
  logic [NUM_PORTS*WTS_NUM_TC*14-1:0] csr_class_cell_limit;
  logic [NUM_PORTS*WTS_NUM_TC*14-1:0] csr_class_desc_limit;
  logic [NUM_PORTS*WTS_NUM_TC*32-1:0] csr_class_idle_slope;

  wts_csr #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_CELLS(NUM_CELLS),
      .FAST_PORT_BASE(FAST_PORT_BASE)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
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
      .csr_reg_valid(csr_reg_valid),
      .csr_reg_write(csr_reg_write),
      .csr_reg_addr(csr_reg_addr),
      .csr_reg_wdata(csr_reg_wdata),
      .csr_reg_sel(csr_reg_sel),
      .csr_tbl_valid(csr_tbl_valid),
      .csr_tbl_id(csr_tbl_id),
      .csr_tbl_slot_req(),
      .csr_tbl_op(csr_tbl_op),
      .csr_tbl_index(csr_tbl_index),
      .csr_tbl_wdata(csr_tbl_wdata),
      .ptp_reg_ack(unit_ack[WTS_REG_SEL_PTP]),
      .ptp_reg_rdata(unit_rdata[WTS_REG_SEL_PTP]),
      .ptp_reg_err(unit_err[WTS_REG_SEL_PTP]),
      .tx_reg_ack(unit_ack[WTS_REG_SEL_TX]),
      .tx_reg_rdata(unit_rdata[WTS_REG_SEL_TX]),
      .tx_reg_err(unit_err[WTS_REG_SEL_TX]),
      .tas_reg_ack(unit_ack[WTS_REG_SEL_TAS]),
      .tas_reg_rdata(unit_rdata[WTS_REG_SEL_TAS]),
      .tas_reg_err(unit_err[WTS_REG_SEL_TAS]),
      .psfp_reg_ack(unit_ack[WTS_REG_SEL_PSFP]),
      .psfp_reg_rdata(unit_rdata[WTS_REG_SEL_PSFP]),
      .psfp_reg_err(unit_err[WTS_REG_SEL_PSFP]),
      .frer_reg_ack(unit_ack[WTS_REG_SEL_FRER]),
      .frer_reg_rdata(unit_rdata[WTS_REG_SEL_FRER]),
      .frer_reg_err(unit_err[WTS_REG_SEL_FRER]),
      .prs_tbl_ack(owner_ack[WTS_TBL_OWNER_PRS]),
      .prs_tbl_rdata(owner_rdata[WTS_TBL_OWNER_PRS]),
      .prs_tbl_status(owner_status[WTS_TBL_OWNER_PRS]),
      .fdb_tbl_ack(owner_ack[WTS_TBL_OWNER_FDB]),
      .fdb_tbl_rdata(owner_rdata[WTS_TBL_OWNER_FDB]),
      .fdb_tbl_status(owner_status[WTS_TBL_OWNER_FDB]),
      .psfp_tbl_ack(owner_ack[WTS_TBL_OWNER_PSFP]),
      .psfp_tbl_rdata(owner_rdata[WTS_TBL_OWNER_PSFP]),
      .psfp_tbl_status(owner_status[WTS_TBL_OWNER_PSFP]),
      .frer_tbl_ack(owner_ack[WTS_TBL_OWNER_FRER]),
      .frer_tbl_rdata(owner_rdata[WTS_TBL_OWNER_FRER]),
      .frer_tbl_status(owner_status[WTS_TBL_OWNER_FRER]),
      .tas_tbl_ack(owner_ack[WTS_TBL_OWNER_TAS]),
      .tas_tbl_rdata(owner_rdata[WTS_TBL_OWNER_TAS]),
      .tas_tbl_status(owner_status[WTS_TBL_OWNER_TAS]),
      .rx_stat_valid(rx_stat_valid),
      .rx_stat(rx_stat),
      .tx_stat_valid(tx_stat_valid),
      .tx_stat(tx_stat),
      .bm_drop_valid(bm_drop_valid),
      .bm_drop(bm_drop),
      .psfp_stat_valid(psfp_stat_valid),
      .psfp_stat(psfp_stat),
      .frer_stat_valid(frer_stat_valid),
      .frer_stat(frer_stat),
      .fdb_learn_fail(fdb_learn_fail),
      .tas_overrun_valid(tas_overrun_valid),
      .tas_overrun_port(tas_overrun_port),
      .tas_overrun_class(tas_overrun_class),
      .ptp_irq_capture(ptp_irq_capture),
      .ptp_irq_pps(ptp_irq_pps),
      .tas_irq_change(tas_irq_change),
      .tas_irq_error(tas_irq_error),
      .psfp_irq_blocked(psfp_irq_blocked),
      .frer_irq_latent(frer_irq_latent),
      .tx_irq_two_step(tx_irq_two_step),
      .prs_init_done(prs_init_done),
      .fdb_init_done(fdb_init_done),
      .psfp_init_done(psfp_init_done),
      .frer_init_done(frer_init_done),
      .bm_init_done(bm_init_done),
      .qm_init_done(qm_init_done),
      .tas_init_done(tas_init_done),
      .tx_port_quiesced(tx_port_quiesced),
      .bm_port_flushed(bm_port_flushed),
      .pre_active(pre_active),
      .mac_verify_status(mac_verify_status),
      .bm_free_count(14'd100),
      .bm_used_count(14'd200),
      .bm_inflight_count(14'd300),
      .csr_init_done(csr_init_done),
      .csr_port_rst_req(csr_port_rst_req),
      .csr_port_rst(csr_port_rst),
      .csr_port_rx_en(),
      .csr_port_tx_en(),
      .csr_port_ct_mode(),
      .csr_port_preempt_en(),
      .csr_port_one_step(),
      .csr_port_stag(),
      .csr_port_learn_en(),
      .csr_port_ingress_filter(),
      .csr_port_speed(),
      .csr_port_pvid(),
      .csr_port_default_pcp(),
      .csr_port_max_len(),
      .csr_port_pcp_map(),
      .csr_port_tx_latency(),
      .csr_port_rx_latency(),
      .csr_port_sched_tc(),
      .csr_port_cell_limit(),
      .csr_port_desc_limit(),
      .csr_port_preempt_class(),
      .csr_port_hold_advance(),
      .csr_port_release_advance(),
      .csr_class_max_sdu(csr_class_max_sdu),
      .csr_class_cell_limit(csr_class_cell_limit),
      .csr_class_desc_limit(csr_class_desc_limit),
      .csr_class_idle_slope(csr_class_idle_slope),
      .csr_rtag_etype(),
      .csr_learn_en(),
      .csr_aging_en(),
      .csr_aging_time(),
      .csr_sched_cell_reserve(),
      .csr_sched_desc_reserve()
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

  // ---------------------------------------------------------------------
  // Unit register windows: answer after a random delay

  int unit_delay[UNITS];
  logic [19:0] unit_last_addr[UNITS];
  logic [31:0] unit_last_wdata[UNITS];
  logic unit_last_write[UNITS];
  int unit_requests[UNITS];

  function automatic logic [31:0] unit_value(input int unit, input logic [19:0] addr);
    return 32'hA500_0000 ^ (unit << 24) ^ addr;
  endfunction

  for (genvar u = 0; u < UNITS; u++) begin : g_unit
    logic pending;
    int   countdown;
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pending <= 1'b0;
        unit_ack[u] <= 1'b0;
        unit_err[u] <= 1'b0;
        unit_rdata[u] <= '0;
        unit_requests[u] <= 0;
      end else begin
        unit_ack[u] <= 1'b0;
        if (csr_reg_valid && csr_reg_sel[u]) begin
          pending <= 1'b1;
          countdown <= unit_delay[u];
          unit_last_addr[u] <= csr_reg_addr;
          unit_last_wdata[u] <= csr_reg_wdata;
          unit_last_write[u] <= csr_reg_write;
          unit_requests[u] <= unit_requests[u] + 1;
        end else if (pending) begin
          if (countdown == 0) begin
            pending <= 1'b0;
            unit_ack[u] <= 1'b1;
            unit_rdata[u] <= unit_value(u, unit_last_addr[u]);
            unit_err[u] <= (unit_last_addr[u][11:0] == 12'hFFC);
          end else begin
            countdown <= countdown - 1;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // Table owners: answer after a random delay once their sweep is done

  logic [OWNERS-1:0] owner_init;
  int owner_requests[OWNERS];

  function automatic int owner_of(input logic [3:0] id);
    case (id)
      WTS_TBL_MAC, WTS_TBL_VLAN: return WTS_TBL_OWNER_FDB;
      WTS_TBL_SID: return WTS_TBL_OWNER_PRS;
      WTS_TBL_FILTER, WTS_TBL_SGATE_LIST, WTS_TBL_METER: return WTS_TBL_OWNER_PSFP;
      WTS_TBL_GEN, WTS_TBL_RECOVERY: return WTS_TBL_OWNER_FRER;
      WTS_TBL_GATE_LIST: return WTS_TBL_OWNER_TAS;
      default: return -1;
    endcase
  endfunction

  function automatic logic [127:0] owner_answer(input logic [3:0] id, input logic [15:0] index,
                                                input logic [127:0] data);
    return ~data ^ {8{index}} ^ {32{id}};
  endfunction

  assign fdb_init_done  = owner_init[WTS_TBL_OWNER_FDB];
  assign prs_init_done  = owner_init[WTS_TBL_OWNER_PRS];
  assign psfp_init_done = owner_init[WTS_TBL_OWNER_PSFP];
  assign frer_init_done = owner_init[WTS_TBL_OWNER_FRER];
  assign tas_init_done  = owner_init[WTS_TBL_OWNER_TAS];

  for (genvar o = 0; o < OWNERS; o++) begin : g_owner
    logic pending;
    int countdown;
    logic [3:0] id_q;
    logic [3:0] op_q;
    logic [15:0] index_q;
    logic [127:0] data_q;
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pending <= 1'b0;
        owner_ack[o] <= 1'b0;
        owner_rdata[o] <= '0;
        owner_status[o] <= '0;
        owner_requests[o] <= 0;
      end else begin
        owner_ack[o] <= 1'b0;
        if (csr_tbl_valid && owner_of(csr_tbl_id) == o) begin
          pending <= 1'b1;
          countdown <= 2 + ($urandom % 20);
          id_q <= csr_tbl_id;
          op_q <= csr_tbl_op;
          index_q <= csr_tbl_index;
          data_q <= csr_tbl_wdata;
          owner_requests[o] <= owner_requests[o] + 1;
        end else if (pending && owner_init[o]) begin
          if (countdown == 0) begin
            pending <= 1'b0;
            owner_ack[o] <= 1'b1;
            owner_rdata[o] <= owner_answer(id_q, index_q, data_q);
            owner_status[o] <= op_q;
          end else begin
            countdown <= countdown - 1;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // Statistics events and their model

  longint unsigned model[logic [19:0]];
  bit traffic_on = 1'b0;
  int traffic_rate = 100;
  int event_count;
  logic [3:0] last_rx_port;
  logic [9:0] last_filter;

  function automatic logic [19:0] port_counter(input int port, input logic [9:0] offset);
    return WTS_WIN_STAT_PORT + port * WTS_STAT_PORT_STRIDE + offset;
  endfunction

  // Counts after each change, kept while the load test runs
  bit keep_history;
  longint unsigned history_cycle[logic [19:0]][$];
  longint unsigned history_value[logic [19:0]][$];

  function automatic void count(input logic [19:0] addr, input longint unsigned amount);
    if (model.exists(addr)) model[addr] += amount;
    else model[addr] = amount;
    if (keep_history) begin
      history_cycle[addr].push_back(cycle);
      history_value[addr].push_back(model[addr]);
    end
  endfunction

  // Model count of a counter after the events driven up to cycle c
  function automatic longint unsigned model_at(input logic [19:0] addr, input longint unsigned c);
    if (!history_cycle.exists(addr)) return 0;
    for (int i = history_cycle[addr].size() - 1; i >= 0; i--) begin
      if (history_cycle[addr][i] <= c) return history_value[addr][i];
    end
    return 0;
  endfunction

  // Counter whose value the read loop follows, and the share of its source's
  // events sent to it
  logic [19:0] watch_addr;
  int watch_share;
  longint unsigned watch_at[longint unsigned];

  // The random traffic leaves out the cycle in which a read starts, so no
  // engine falls behind and the read loops can hold every engine, the
  // overrun engine included, to 16 cycles. The load test sends in every
  // cycle instead.
  wire read_takes_port = dut.u_stat.read_start && dut.u_stat.init_done_q;

  // One event sent by a test outside the random traffic, counted by the test
  bit inject_frer;
  bit inject_drop;
  logic [3:0] inject_drop_port;
  logic [4:0] inject_drop_reason;
  bit inject_psfp;
  logic [9:0] inject_filter;
  logic [7:0] inject_index;
  logic [3:0] inject_kind;

  task automatic frer_inject(input int index, input logic [3:0] kind);
    inject_index = 8'(index);
    inject_kind = kind;
    inject_frer = 1'b1;
    @(posedge clk);
    @(negedge clk);
  endtask

  // Load generator state. The frame drop and FRER sources send in every
  // cycle. For 1,024 cycles in 2,048 each event names the next counter of a
  // walk over the engine, then runs of one counter follow, and a random
  // choice of the two.
  localparam int LOAD_WALK_CYCLES = 1024;
  localparam int LOAD_SPAN_CYCLES = 2048;
  localparam int DROP_LOAD_COUNTERS = NUM_PORTS * (WTS_NUM_REASONS - 1);
  localparam int FRER_LOAD_COUNTERS = TEST_FRER * WTS_STAT_FRER_KINDS;
  bit load_on;
  int load_tx_kind;
  int load_rx_port;
  int load_tx_port;
  int load_queue_tc;
  int load_filter;
  int load_overrun;
  bit load_psfp_turn;
  int drop_counter;
  int drop_run;
  int frer_counter;
  int frer_run;
  bit frer_lost_turn;
  int frer_lost_left;
  logic [7:0] frer_lost_index;

  // One counter event of the given kind, as a FRER word
  function automatic logic [WTS_FRERS_W-1:0] frer_word(logic [7:0] index, logic [3:0] kind);
    logic [WTS_FRERS_W-1:0] word;
    word = '0;
    case (kind)
      WTS_FRER_GEN_FRAME: begin
        word[WTS_FRERS_GEN_LSB] = 1'b1;
        word[WTS_FRERS_HANDLE_LSB+:WTS_FRERS_HANDLE_W] = 10'(index);
      end
      WTS_FRER_OUT_OF_ORDER: word[WTS_FRERS_OOO_LSB] = 1'b1;
      WTS_FRER_LOST: word[WTS_FRERS_LOST_LSB+:WTS_FRERS_LOST_W] = 1;
      WTS_FRER_RESET: word[WTS_FRERS_RESET_LSB] = 1'b1;
      WTS_FRER_LATENT_ERROR: word[WTS_FRERS_LATENT_LSB] = 1'b1;
      WTS_FRER_LATENT_RESET: word[WTS_FRERS_LATENT_RESET_LSB] = 1'b1;
      default: word[WTS_FRERS_KIND_LSB+:4] = kind;
    endcase
    if (kind != WTS_FRER_GEN_FRAME) begin
      word[WTS_FRERS_RCV_LSB] = 1'b1;
      word[WTS_FRERS_INDEX_LSB+:WTS_FRERS_INDEX_W] = index;
    end
    return word;
  endfunction

  // Walk, runs or random, by the cycle
  function automatic int load_mode();
    if (cycle % LOAD_SPAN_CYCLES < LOAD_WALK_CYCLES) return 0;
    return (cycle % LOAD_SPAN_CYCLES < LOAD_WALK_CYCLES + LOAD_WALK_CYCLES / 2) ? 1 : 2;
  endfunction

  // Extra events on the counter just named
  function automatic int load_run();
    case (load_mode())
      0: return 0;
      1: return $urandom % 12;
      default: return ($urandom % 8 == 0) ? $urandom % 6 : 0;
    endcase
  endfunction

  function automatic bit fire();
    return traffic_on && !read_takes_port && (($urandom % 100) < traffic_rate);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_stat_valid <= 1'b0;
      tx_stat_valid <= 1'b0;
      bm_drop_valid <= 1'b0;
      psfp_stat_valid <= 1'b0;
      frer_stat_valid <= 1'b0;
      fdb_learn_fail <= 1'b0;
      tas_overrun_valid <= 1'b0;
      last_rx_port <= '0;
      last_filter <= '0;
      load_rx_port <= 0;
      load_tx_port <= 0;
      load_queue_tc <= 0;
      load_filter <= 0;
      load_overrun <= 0;
      load_psfp_turn <= 1'b0;
    end else begin
      logic [3:0] port;
      logic [10:0] len;
      logic [WTS_RXS_W-1:0] rx;
      logic [WTS_TXS_W-1:0] tx;
      logic [WTS_DROPS_W-1:0] drop;
      logic [WTS_PSFPS_W-1:0] ps;
      logic [WTS_FRERS_W-1:0] fr;
      logic [9:0] filter;
      logic [7:0] index;
      logic [3:0] kind;
      logic [2:0] tc;
      int pick;

      rx_stat_valid   <= 1'b0;
      tx_stat_valid   <= 1'b0;
      bm_drop_valid   <= 1'b0;
      psfp_stat_valid <= 1'b0;
      frer_stat_valid <= 1'b0;
      fdb_learn_fail  <= 1'b0;
      tas_overrun_valid <= 1'b0;

      // Receive: half the events repeat the last port to hit forwarding
      if (fire()) begin
        port = ($urandom % 2) ? last_rx_port : 4'($urandom % NUM_PORTS);
        last_rx_port <= port;
        len = 11'(60 + $urandom % 1990);
        rx = '0;
        rx[WTS_RXS_PORT_LSB+:4] = port;
        rx[WTS_RXS_LEN_LSB+:11] = len;
        pick = $urandom % 9;
        case (pick)
          0: rx[WTS_RXS_FCS_LSB] = 1'b1;
          1: rx[WTS_RXS_RUNT_LSB] = 1'b1;
          2: rx[WTS_RXS_OVERSIZE_LSB] = 1'b1;
          3: begin
            rx[WTS_RXS_MACERR_LSB] = 1'b1;
            rx[WTS_RXS_FCS_LSB] = 1'b1;
          end
          4: rx[WTS_RXS_OVERFLOW_LSB] = 1'b1;
          5: rx[WTS_RXS_DOWN_LSB] = 1'b1;
          default: rx[WTS_RXS_GOOD_LSB] = 1'b1;
        endcase
        rx_stat_valid <= 1'b1;
        rx_stat <= rx;
        event_count++;
        if (rx[WTS_RXS_GOOD_LSB]) begin
          count(port_counter(port, WTS_STAT_RX_FRAMES), 1);
          count(port_counter(port, WTS_STAT_RX_OCTETS), len + 4);
        end
        if (rx[WTS_RXS_FCS_LSB]) count(port_counter(port, WTS_STAT_RX_FCS_ERRORS), 1);
        if (rx[WTS_RXS_RUNT_LSB]) count(port_counter(port, WTS_STAT_RX_RUNTS), 1);
        if (rx[WTS_RXS_OVERSIZE_LSB]) count(port_counter(port, WTS_STAT_RX_OVERSIZE), 1);
        if (rx[WTS_RXS_MACERR_LSB]) count(port_counter(port, WTS_STAT_RX_MAC_ERRORS), 1);
        if (rx[WTS_RXS_OVERFLOW_LSB]) count(port_counter(port, WTS_STAT_RX_OVERFLOW), 1);
        if (rx[WTS_RXS_DOWN_LSB]) begin
          count(port_counter(port, WTS_STAT_DROP_BASE + 8 * WTS_DROP_PORT_DOWN), 1);
        end
      end

      // Transmit
      if (fire()) begin
        port = 4'($urandom % NUM_PORTS);
        len = 11'(60 + $urandom % 1990);
        tx = '0;
        tx[WTS_TXS_PORT_LSB+:4] = port;
        tx[WTS_TXS_PMAC_LSB] = 1'($urandom);
        tx[WTS_TXS_LEN_LSB+:11] = len;
        pick = $urandom % 12;
        tx[WTS_TXS_ERR_LSB] = (pick < 2);
        if (pick == 2) begin
          tx[WTS_TXS_DISCARD_LSB] = 1'b1;
          tx[WTS_TXS_LEN_LSB+:11] = '0;
        end
        tx_stat_valid <= 1'b1;
        tx_stat <= tx;
        event_count++;
        if (tx[WTS_TXS_DISCARD_LSB]) begin
          count(port_counter(port, WTS_STAT_TX_DISCARDS), 1);
        end else if (tx[WTS_TXS_ERR_LSB]) begin
          count(port_counter(port, WTS_STAT_TX_ERRORS), 1);
        end else begin
          count(port_counter(port, WTS_STAT_TX_FRAMES), 1);
          count(port_counter(port, WTS_STAT_TX_OCTETS), len + 4);
        end
      end

      // Frame drops and copy drops on several egress ports at once. The
      // receive unit alone reports PORT_DOWN, so bm events never carry it.
      if (fire()) begin
        drop = '0;
        pick = $urandom % 4;
        if (pick != 0) begin
          drop[WTS_DROPS_PORT_LSB+:4] = 4'($urandom % NUM_PORTS);
          drop[WTS_DROPS_REASON_LSB+:5] = 5'($urandom % WTS_NUM_REASONS);
          if (drop[WTS_DROPS_REASON_LSB+:5] == WTS_DROP_PORT_DOWN) drop[WTS_DROPS_REASON_LSB+:5] = '0;
          drop[WTS_DROPS_FRAME_LSB] = 1'b1;
        end
        if (pick != 1) begin
          for (int p = 0; p < NUM_PORTS; p++) begin
            drop[WTS_DROPS_QMASK_LSB+p] = ($urandom % 3 == 0) || (pick == 2 && p < 3);
            drop[WTS_DROPS_QTC_LSB+3*p+:3] = 3'($urandom);
            drop[WTS_DROPS_QREASON_LSB+5*p+:5] = WTS_DROP_ADMIT_CELLS;
          end
        end
        bm_drop_valid <= 1'b1;
        bm_drop <= drop;
        event_count++;
        if (drop[WTS_DROPS_FRAME_LSB]) begin
          count(port_counter(
                drop[WTS_DROPS_PORT_LSB+:4], WTS_STAT_DROP_BASE + drop[WTS_DROPS_REASON_LSB+:5] * 8
                ), 1);
        end
        for (int p = 0; p < NUM_PORTS; p++) begin
          if (drop[WTS_DROPS_QMASK_LSB+p]) begin
            count(port_counter(p, WTS_STAT_QUEUE_DROP_BASE + drop[WTS_DROPS_QTC_LSB+3*p+:3] * 8),
                  1);
          end
        end
      end

      // Stream filters, never in two consecutive cycles as from wts_psfp
      if (fire() && !psfp_stat_valid) begin
        filter = ($urandom % 2) ? last_filter : 10'($urandom % TEST_FILTERS);
        last_filter <= filter;
        ps = '0;
        ps[WTS_PSFPS_FILTER_LSB+:10] = filter;
        ps[WTS_PSFPS_MATCH_LSB] = 1'b1;
        pick = $urandom % 4;
        case (pick)
          0: ps[WTS_PSFPS_GATE_DROP_LSB] = 1'b1;
          1: ps[WTS_PSFPS_SDU_DROP_LSB] = 1'b1;
          2: ps[WTS_PSFPS_METER_DROP_LSB] = 1'b1;
          default: ps[WTS_PSFPS_PASS_LSB] = 1'b1;
        endcase
        psfp_stat_valid <= 1'b1;
        psfp_stat <= ps;
        event_count++;
        for (int k = 0; k < 5; k++) begin
          if (ps[WTS_PSFPS_MATCH_LSB+k])
            count(WTS_WIN_STAT_FILTER + filter * WTS_STAT_FILTER_STRIDE + k * 8, 1);
        end
      end

      // Replication and elimination
      if (fire()) begin
        index = 8'($urandom % TEST_FRER);
        kind = 4'($urandom % WTS_STAT_FRER_KINDS);
        if (watch_addr[19:15] == WTS_WIN_STAT_FRER[19:15] && ($urandom % 100) < watch_share) begin
          index = watch_addr[14:7];
          kind  = watch_addr[6:3];
        end
        fr = frer_word(index, kind);
        frer_stat_valid <= 1'b1;
        frer_stat <= fr;
        event_count++;
        if (kind == WTS_FRER_GEN_FRAME) count(WTS_WIN_STAT_GEN + index * WTS_STAT_GEN_STRIDE, 1);
        else count(WTS_WIN_STAT_FRER + index * WTS_STAT_FRER_STRIDE + kind * 8, 1);
      end

      if (inject_frer) begin
        fr = frer_word(inject_index, inject_kind);
        frer_stat_valid <= 1'b1;
        frer_stat <= fr;
        inject_frer = 1'b0;
      end

      if (inject_drop) begin
        drop = '0;
        drop[WTS_DROPS_PORT_LSB+:4] = inject_drop_port;
        drop[WTS_DROPS_REASON_LSB+:5] = inject_drop_reason;
        drop[WTS_DROPS_FRAME_LSB] = 1'b1;
        bm_drop_valid <= 1'b1;
        bm_drop <= drop;
        inject_drop = 1'b0;
      end

      if (inject_psfp) begin
        ps = '0;
        ps[WTS_PSFPS_FILTER_LSB+:10] = inject_filter;
        ps[WTS_PSFPS_MATCH_LSB] = 1'b1;
        psfp_stat_valid <= 1'b1;
        psfp_stat <= ps;
        inject_psfp = 1'b0;
      end

      // Learning failures
      if (fire()) begin
        fdb_learn_fail <= 1'b1;
        event_count++;
        count({8'h00, WTS_REG_LEARN_FAIL_LO}, 1);
      end

      // Transmission overruns, with ports past NUM_PORTS now and then
      if (fire()) begin
        port = 4'($urandom % (NUM_PORTS + 1));
        tc = 3'($urandom);
        if (watch_addr[19:17] == WTS_WIN_STAT_PORT[19:17] &&
            watch_addr[9:0] >= WTS_STAT_TX_OVERRUN_BASE && ($urandom % 100) < watch_share) begin
          port = watch_addr[13:10];
          tc = watch_addr[5:3];
        end
        tas_overrun_valid <= 1'b1;
        tas_overrun_port <= port;
        tas_overrun_class <= tc;
        event_count++;
        if (port < NUM_PORTS) count(port_counter(port, WTS_STAT_TX_OVERRUN_BASE + 10'(tc) * 8), 1);
      end

      // Worst patterns of the sources, which replace the random traffic
      if (load_on) begin
        // Receive: every flag in every cycle, ports in turn and now and then
        // a random one
        port = ($urandom % 4 == 0) ? 4'($urandom % NUM_PORTS) : 4'(load_rx_port);
        load_rx_port <= (load_rx_port + 1) % NUM_PORTS;
        len = 11'($urandom);
        rx = '0;
        rx[WTS_RXS_PORT_LSB+:4] = port;
        rx[WTS_RXS_LEN_LSB+:11] = len;
        rx[WTS_RXS_GOOD_LSB] = 1'b1;
        rx[WTS_RXS_FCS_LSB] = 1'b1;
        rx[WTS_RXS_RUNT_LSB] = 1'b1;
        rx[WTS_RXS_OVERSIZE_LSB] = 1'b1;
        rx[WTS_RXS_MACERR_LSB] = 1'b1;
        rx[WTS_RXS_OVERFLOW_LSB] = 1'b1;
        rx[WTS_RXS_DOWN_LSB] = 1'b1;
        rx_stat_valid <= 1'b1;
        rx_stat <= rx;
        event_count++;
        count(port_counter(port, WTS_STAT_RX_FRAMES), 1);
        count(port_counter(port, WTS_STAT_RX_OCTETS), len + 4);
        count(port_counter(port, WTS_STAT_RX_FCS_ERRORS), 1);
        count(port_counter(port, WTS_STAT_RX_RUNTS), 1);
        count(port_counter(port, WTS_STAT_RX_OVERSIZE), 1);
        count(port_counter(port, WTS_STAT_RX_MAC_ERRORS), 1);
        count(port_counter(port, WTS_STAT_RX_OVERFLOW), 1);
        count(port_counter(port, WTS_STAT_DROP_BASE + 8 * WTS_DROP_PORT_DOWN), 1);

        // Transmit: one outcome in every cycle, the one of the engine read
        port = ($urandom % 4 == 0) ? 4'($urandom % NUM_PORTS) : 4'(load_tx_port);
        load_tx_port <= (load_tx_port + 1) % NUM_PORTS;
        len = 11'($urandom);
        pick = (load_tx_kind < 3) ? load_tx_kind : $urandom % 3;
        tx = '0;
        tx[WTS_TXS_PORT_LSB+:4] = port;
        tx[WTS_TXS_PMAC_LSB] = 1'($urandom);
        tx[WTS_TXS_LEN_LSB+:11] = (pick == 2) ? 11'd0 : len;
        tx[WTS_TXS_ERR_LSB] = (pick == 1);
        tx[WTS_TXS_DISCARD_LSB] = (pick == 2);
        tx_stat_valid <= 1'b1;
        tx_stat <= tx;
        event_count++;
        if (pick == 2) begin
          count(port_counter(port, WTS_STAT_TX_DISCARDS), 1);
        end else if (pick == 1) begin
          count(port_counter(port, WTS_STAT_TX_ERRORS), 1);
        end else begin
          count(port_counter(port, WTS_STAT_TX_FRAMES), 1);
          count(port_counter(port, WTS_STAT_TX_OCTETS), len + 4);
        end

        // Drops: a copy drop on every port and a frame drop in every cycle
        drop = '0;
        for (int p = 0; p < NUM_PORTS; p++) begin
          drop[WTS_DROPS_QMASK_LSB+p] = 1'b1;
          drop[WTS_DROPS_QTC_LSB+3*p+:3] = ($urandom % 4 == 0) ? 3'($urandom) : 3'(load_queue_tc);
          drop[WTS_DROPS_QREASON_LSB+5*p+:5] = WTS_DROP_ADMIT_CELLS;
          count(port_counter(p, WTS_STAT_QUEUE_DROP_BASE + drop[WTS_DROPS_QTC_LSB+3*p+:3] * 8), 1);
        end
        load_queue_tc <= (load_queue_tc + 1) % 8;

        // Walk the frame drop counters, ports first, or repeat one
        if (drop_run > 0) begin
          drop_run = drop_run - 1;
        end else begin
          drop_counter = (load_mode() == 2) ? $urandom % DROP_LOAD_COUNTERS :
              (drop_counter + 1) % DROP_LOAD_COUNTERS;
          drop_run = load_run();
        end
        pick = drop_counter / NUM_PORTS;
        if (pick >= WTS_DROP_PORT_DOWN) pick++;
        drop[WTS_DROPS_PORT_LSB+:4] = 4'(drop_counter % NUM_PORTS);
        drop[WTS_DROPS_REASON_LSB+:5] = 5'(pick);
        drop[WTS_DROPS_FRAME_LSB] = 1'b1;
        count(port_counter(drop_counter % NUM_PORTS, WTS_STAT_DROP_BASE + 10'(pick) * 8), 1);
        bm_drop_valid <= 1'b1;
        bm_drop <= drop;
        event_count++;

        // Stream filters: one event in two cycles, every flag set
        if (load_psfp_turn) begin
          pick = $urandom % 4;
          filter = (pick == 0) ? 10'($urandom % TEST_FILTERS) : (pick == 1) ? last_filter :
              10'(load_filter);
          last_filter <= filter;
          load_filter <= (load_filter + 1) % TEST_FILTERS;
          ps = '0;
          ps[WTS_PSFPS_FILTER_LSB+:10] = filter;
          ps[WTS_PSFPS_MATCH_LSB] = 1'b1;
          ps[WTS_PSFPS_PASS_LSB] = 1'b1;
          ps[WTS_PSFPS_GATE_DROP_LSB] = 1'b1;
          ps[WTS_PSFPS_SDU_DROP_LSB] = 1'b1;
          ps[WTS_PSFPS_METER_DROP_LSB] = 1'b1;
          psfp_stat_valid <= 1'b1;
          psfp_stat <= ps;
          event_count++;
          for (int k = 0; k < 5; k++) count(WTS_WIN_STAT_FILTER + filter * WTS_STAT_FILTER_STRIDE +
                                            k * 8, 1);
        end
        load_psfp_turn <= !load_psfp_turn;

        // Replication and elimination in every cycle. Outside the walk, a
        // run of LOST to one function now and then takes every other cycle
        // between the other events.
        if (frer_lost_left > 0 && frer_lost_turn) begin
          index = frer_lost_index;
          kind  = WTS_FRER_LOST;
          frer_lost_left = frer_lost_left - 1;
        end else begin
          if (frer_run > 0) begin
            frer_run = frer_run - 1;
          end else begin
            frer_counter = (load_mode() == 2) ? $urandom % FRER_LOAD_COUNTERS :
                (frer_counter + 1) % FRER_LOAD_COUNTERS;
            frer_run = load_run();
          end
          if (load_mode() != 0 && frer_lost_left == 0 && $urandom % 32 == 0) begin
            frer_lost_index = 8'($urandom % TEST_FRER);
            frer_lost_left  = 1 + $urandom % 40;
          end
          index = 8'(frer_counter % TEST_FRER);
          kind  = 4'(frer_counter / TEST_FRER);
        end
        frer_lost_turn = !frer_lost_turn;
        fr = frer_word(index, kind);
        frer_stat_valid <= 1'b1;
        frer_stat <= fr;
        event_count++;
        if (kind == WTS_FRER_GEN_FRAME) count(WTS_WIN_STAT_GEN + index * WTS_STAT_GEN_STRIDE, 1);
        else count(WTS_WIN_STAT_FRER + index * WTS_STAT_FRER_STRIDE + kind * 8, 1);

        // Learning failures in every cycle
        fdb_learn_fail <= 1'b1;
        event_count++;
        count({8'h00, WTS_REG_LEARN_FAIL_LO}, 1);

        // Transmission overruns in every cycle, queues in turn
        port = ($urandom % 4 == 0) ? 4'($urandom % NUM_PORTS) : 4'(load_overrun / 8);
        tc = ($urandom % 4 == 0) ? 3'($urandom) : 3'(load_overrun % 8);
        load_overrun <= (load_overrun + 1) % (NUM_PORTS * 8);
        tas_overrun_valid <= 1'b1;
        tas_overrun_port <= port;
        tas_overrun_class <= tc;
        event_count++;
        count(port_counter(port, WTS_STAT_TX_OVERRUN_BASE + 10'(tc) * 8), 1);
      end

      // Follow one counter for the read loop
      if (watch_share != 0) watch_at[cycle] = model.exists(watch_addr) ? model[watch_addr] : 0;
    end
  end

  // ---------------------------------------------------------------------
  // Helpers

  logic [ 1:0] resp;
  logic [31:0] data;
  logic [63:0] value;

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

  // Compare every counter the model touched
  task automatic compare_counters(input string what);
    int mismatches = 0;
    int compared = 0;
    foreach (model[addr]) begin
      axil_read64(addr, value, resp);
      compared++;
      if (resp != WTS_AXI_OKAY || value != model[addr]) begin
        mismatches++;
        if (mismatches < 10)
          $display(
              "  counter 0x%05x read 0x%016x resp %0d, model 0x%016x",
              addr,
              value,
              resp,
              model[addr]
          );
      end
    end
    check(mismatches == 0, $sformatf("%s: %0d of %0d counters differ", what, mismatches, compared));
    $display("%s: compared %0d counters", what, compared);
  endtask

  // ---------------------------------------------------------------------
  // Tests

  // Levels of the FRER event FIFOs, one engine per counter kind
  function automatic int frer_gen_entries();
    return int'(dut.u_stat.g_frer[WTS_FRER_GEN_FRAME].g_gen.u_frer.g_fifo.u_store.entry_count);
  endfunction

  function automatic int frer_lost_entries();
    return int'(dut.u_stat.g_frer[WTS_FRER_LOST].g_lost.u_frer.g_fifo.u_store.entry_count);
  endfunction

  function automatic int frer_fifo_level();
    int level[WTS_STAT_FRER_KINDS];
    int deepest = 0;
    level[0] = frer_gen_entries();
    level[1] = int'(dut.u_stat.g_frer[1].g_recovery.u_frer.g_fifo.u_store.entry_count);
    level[2] = int'(dut.u_stat.g_frer[2].g_recovery.u_frer.g_fifo.u_store.entry_count);
    level[3] = int'(dut.u_stat.g_frer[3].g_recovery.u_frer.g_fifo.u_store.entry_count);
    level[4] = int'(dut.u_stat.g_frer[4].g_recovery.u_frer.g_fifo.u_store.entry_count);
    level[5] = frer_lost_entries();
    level[6] = int'(dut.u_stat.g_frer[6].g_recovery.u_frer.g_fifo.u_store.entry_count);
    level[7] = int'(dut.u_stat.g_frer[7].g_recovery.u_frer.g_fifo.u_store.entry_count);
    level[8] = int'(dut.u_stat.g_frer[8].g_recovery.u_frer.g_fifo.u_store.entry_count);
    level[9] = int'(dut.u_stat.g_frer[9].g_recovery.u_frer.g_fifo.u_store.entry_count);
    foreach (level[kind]) begin
      if (level[kind] > deepest) deepest = level[kind];
    end
    return deepest;
  endfunction

  // Send runs of events to two counters of each event FIFO engine while the
  // sweep holds the FIFOs, so each run merges into one entry. The FIFOs
  // issue in every cycle after the sweep, so only here do events merge.
  localparam int SWEEP_EVENTS = 8;
  logic [19:0] sweep_counters[$];

  task automatic sweep_events_send();
    logic [19:0] drop_addr[2];
    logic [19:0] frer_addr[2];
    logic [19:0] filter_addr[2];
    $display("test: event runs during the counter sweep");
    drop_addr[0] = port_counter(1, WTS_STAT_DROP_BASE + 8 * WTS_DROP_ADMIT_CELLS);
    drop_addr[1] = port_counter(2, WTS_STAT_DROP_BASE + 8 * WTS_DROP_ADMIT_CELLS);
    frer_addr[0] = WTS_WIN_STAT_FRER + 2 * WTS_STAT_FRER_STRIDE + 8 * WTS_FRER_LOST;
    frer_addr[1] = WTS_WIN_STAT_GEN + 3 * WTS_STAT_GEN_STRIDE;
    filter_addr[0] = WTS_WIN_STAT_FILTER + 1 * WTS_STAT_FILTER_STRIDE;
    filter_addr[1] = WTS_WIN_STAT_FILTER + 2 * WTS_STAT_FILTER_STRIDE;
    wait_cycles(2);
    for (int k = 0; k < SWEEP_EVENTS; k++) begin
      int run = (k < SWEEP_EVENTS - 3) ? 0 : 1;
      inject_drop_port = 4'(1 + run);
      inject_drop_reason = WTS_DROP_ADMIT_CELLS;
      inject_drop = 1'b1;
      count(drop_addr[run], 1);
      inject_index = 8'(run ? 3 : 2);
      inject_kind = run ? WTS_FRER_GEN_FRAME : WTS_FRER_LOST;
      inject_frer = 1'b1;
      count(frer_addr[run], 1);
      if (k % 2 == 0) begin
        inject_filter = 10'(1 + run);
        inject_psfp = 1'b1;
        count(filter_addr[run], 1);
      end
      @(posedge clk);
      @(negedge clk);
    end
    wait_cycles(3);
    check(!dut.u_stat.init_done_q, "events sent before the sweep ended");
    check(dut.u_stat.u_drops.g_fifo.u_store.entry_count == 2 &&
          frer_lost_entries() == 1 && frer_gen_entries() == 1 &&
          dut.u_stat.u_filter_matching.g_fifo.u_store.entry_count == 2,
          $sformatf("runs held as 2 entries each: DROP %0d, FRER %0d + %0d, MATCHING %0d",
                    dut.u_stat.u_drops.g_fifo.u_store.entry_count, frer_lost_entries(),
                    frer_gen_entries(), dut.u_stat.u_filter_matching.g_fifo.u_store.entry_count));
    sweep_counters = '{drop_addr[0], drop_addr[1], frer_addr[0], frer_addr[1], filter_addr[0],
                       filter_addr[1]};
  endtask

  // Read the counters of the runs once the sweep has ended
  task automatic sweep_events_check();
    int mismatches = 0;
    foreach (sweep_counters[i]) begin
      axil_read64(sweep_counters[i], value, resp);
      if (resp != WTS_AXI_OKAY || value != model[sweep_counters[i]]) begin
        mismatches++;
        $display("  counter 0x%05x read %0d, model %0d", sweep_counters[i], value,
                 model[sweep_counters[i]]);
      end
    end
    check(mismatches == 0, $sformatf("%0d of %0d counters of the sweep runs differ", mismatches,
                                     sweep_counters.size()));
  endtask

  task automatic test_init_wait();
    longint start;
    $display("test: counter read waits for the sweep");
    start = $time;
    axil_read(port_counter(0, WTS_STAT_RX_FRAMES), data, resp);
    check(dut.stat_init_done === 1'b1, "counter answered before the counter sweep ended");
    check(resp == WTS_AXI_OKAY && data == 0, $sformatf("counter after sweep 0x%08x", data));
    check(($time - start) / 2 > SWEEP_COUNTERS - 100, $sformatf(
          "counter read took only %0d cycles", ($time - start) / 2));
    expect_read({8'h00, WTS_REG_STATUS}, 32'h0000_0160, WTS_AXI_OKAY, "STATUS with units in sweep");
  endtask

  task automatic test_table();
    logic [127:0] data_words;
    logic [3:0] ids[$] = '{
        WTS_TBL_MAC,
        WTS_TBL_VLAN,
        WTS_TBL_SID,
        WTS_TBL_FILTER,
        WTS_TBL_GEN,
        WTS_TBL_GATE_LIST,
        WTS_TBL_SGATE_LIST,
        WTS_TBL_METER,
        WTS_TBL_RECOVERY
    };
    int requests_before;
    $display("test: table engine");

    // Command waits for the owner sweep
    for (int w = 0; w < 4; w++) begin
      data_words[w*32+:32] = $urandom;
      expect_write(WTS_WIN_TABLE + WTS_REG_TBL_DATA0 + w * 4, data_words[w*32+:32], WTS_AXI_OKAY,
                   "TBL_DATA");
    end
    expect_write(WTS_WIN_TABLE + WTS_REG_TBL_INDEX, 32'h0000_1234, WTS_AXI_OKAY, "TBL_INDEX");
    expect_write(WTS_WIN_TABLE + WTS_REG_TBL_CMD, {24'd0, WTS_TBL_OP_READ, WTS_TBL_MAC},
                 WTS_AXI_OKAY, "TBL_CMD");
    wait_cycles(50);
    expect_read(WTS_WIN_TABLE + WTS_REG_TBL_STATUS, 32'h1, WTS_AXI_OKAY, "busy while fdb sweeps");
    check(owner_requests[WTS_TBL_OWNER_FDB] == 0, "request issued before the owner's sweep ended");

    // Writes while busy are dropped and flagged
    expect_write(WTS_WIN_TABLE + WTS_REG_TBL_INDEX, 32'h0000_5555, WTS_AXI_OKAY, "TBL_INDEX busy");
    expect_read(WTS_WIN_TABLE + WTS_REG_TBL_INDEX, 32'h0000_1234, WTS_AXI_OKAY, "index kept");
    expect_read(WTS_WIN_TABLE + WTS_REG_TBL_STATUS, 32'h3, WTS_AXI_OKAY, "overrun flagged");
    owner_init[WTS_TBL_OWNER_FDB] = 1'b1;
    do axil_read(WTS_WIN_TABLE + WTS_REG_TBL_STATUS, data, resp); while (data[0]);
    check(owner_requests[WTS_TBL_OWNER_FDB] == 1, "fdb got exactly one request");
    check(data[7:4] == WTS_TBL_OP_READ && data[1] == 1'b1, $sformatf("status 0x%08x", data));
    for (int w = 0; w < 4; w++) begin
      expect_read(WTS_WIN_TABLE + WTS_REG_TBL_DATA0 + w * 4, owner_answer(
                  WTS_TBL_MAC, 16'h1234, data_words) >> (w * 32), WTS_AXI_OKAY,
                  "TBL_DATA after read");
    end
    expect_read({8'h00, WTS_REG_IRQ_STATUS}, 32'h1, WTS_AXI_OKAY, "TABLE_DONE raised");
    expect_write({8'h00, WTS_REG_IRQ_STATUS}, 32'h1, WTS_AXI_OKAY, "clear TABLE_DONE");

    // Every table id reaches its owner
    owner_init = '1;
    foreach (ids[i]) begin
      int owner = owner_of(ids[i]);
      requests_before = owner_requests[owner];
      data_words = {$urandom, $urandom, $urandom, $urandom};
      for (int w = 0; w < 4; w++) begin
        axil_write(WTS_WIN_TABLE + WTS_REG_TBL_DATA0 + w * 4, data_words[w*32+:32], resp);
      end
      axil_write(WTS_WIN_TABLE + WTS_REG_TBL_INDEX, 32'(i * 7), resp);
      axil_write(WTS_WIN_TABLE + WTS_REG_TBL_CMD, {24'd0, 4'(WTS_TBL_OP_WRITE + i % 3), ids[i]},
                 resp);
      do axil_read(WTS_WIN_TABLE + WTS_REG_TBL_STATUS, data, resp); while (data[0]);
      check(owner_requests[owner] == requests_before + 1, $sformatf("table %0d owner", ids[i]));
      check(data == {24'd0, 4'(WTS_TBL_OP_WRITE + i % 3), 4'd0}, $sformatf(
            "table %0d status 0x%08x", ids[i], data));
      for (int w = 0; w < 4; w++) begin
        expect_read(WTS_WIN_TABLE + WTS_REG_TBL_DATA0 + w * 4, owner_answer(
                    ids[i], 16'(i * 7), data_words) >> (w * 32), WTS_AXI_OKAY, $sformatf(
                    "table %0d data", ids[i]));
      end
      expect_read(WTS_WIN_TABLE + WTS_REG_TBL_CMD, {24'd0, 4'(WTS_TBL_OP_WRITE + i % 3), ids[i]},
                  WTS_AXI_OKAY, "TBL_CMD readback");
    end

    // A table nobody owns fails at once
    requests_before = owner_requests.sum();
    axil_write(WTS_WIN_TABLE + WTS_REG_TBL_CMD, {24'd0, WTS_TBL_OP_READ, 4'd12}, resp);
    expect_read(WTS_WIN_TABLE + WTS_REG_TBL_STATUS, {24'd0, WTS_TBL_BAD_TABLE, 4'd0}, WTS_AXI_OKAY,
                "BAD_TABLE");
    wait_cycles(30);
    check(owner_requests.sum() == requests_before, "unowned table reached a unit");

    // Unmapped offsets in the window
    expect_read(WTS_WIN_TABLE + 20'h00C, 0, WTS_AXI_SLVERR, "table hole");
    expect_read(WTS_WIN_TABLE + 20'h020, 0, WTS_AXI_SLVERR, "table end");
  endtask

  task automatic test_bus();
    logic [19:0] bases[UNITS] = '{WTS_WIN_PTP, WTS_WIN_TX, WTS_WIN_TAS, WTS_WIN_PSFP, WTS_WIN_FRER};
    $display("test: unit register windows");
    for (int u = 0; u < UNITS; u++) begin
      for (int k = 0; k < 4; k++) begin
        logic [19:0] addr = bases[u] + 20'(($urandom % 1024) * 4);
        logic [31:0] wdata = $urandom;
        unit_delay[u] = $urandom % 12;
        if (addr[11:0] == 12'hFFC) addr = addr - 4;
        expect_write(addr, wdata, WTS_AXI_OKAY, $sformatf("unit %0d write", u));
        check(unit_last_addr[u] == addr && unit_last_wdata[u] == wdata && unit_last_write[u],
              $sformatf("unit %0d saw write 0x%05x 0x%08x", u, unit_last_addr[u], unit_last_wdata[u]
              ));
        expect_read(addr, unit_value(u, addr), WTS_AXI_OKAY, $sformatf("unit %0d read", u));
        check(!unit_last_write[u], "unit saw a read");
      end
      expect_read(bases[u] + 20'hFFC, 0, WTS_AXI_SLVERR, $sformatf("unit %0d error", u));
      expect_write(bases[u] + 20'hFFC, 0, WTS_AXI_SLVERR, $sformatf("unit %0d write error", u));
    end

    // Partial writes never reach a unit
    begin
      int requests_prior = unit_requests[WTS_REG_SEL_TAS];
      axil_write_full(WTS_WIN_TAS + 20'h10, 32'h1, 4'h3, AXIL_TOGETHER, resp);
      check(resp == WTS_AXI_SLVERR && unit_requests[WTS_REG_SEL_TAS] == requests_prior,
            "partial write to a unit window");
    end
  endtask

  // Value a class register drives on its output
  function automatic logic [31:0] class_output(input int port, input int tc, input int offset);
    int index = port * WTS_NUM_TC + tc;
    case (offset)
      WTS_REG_CLASS_MAX_SDU: return 32'(csr_class_max_sdu[index*WTS_LEN_W+:WTS_LEN_W]);
      WTS_REG_CLASS_CELL_LIMIT: return 32'(csr_class_cell_limit[index*14+:14]);
      WTS_REG_CLASS_DESC_LIMIT: return 32'(csr_class_desc_limit[index*14+:14]);
      default: return csr_class_idle_slope[index*32+:32];
    endcase
  endfunction

  task automatic test_class_registers();
    int ports[3] = '{0, 6, NUM_PORTS - 1};
    int classes[3] = '{0, 3, 7};
    int offsets[4] = '{
        WTS_REG_CLASS_MAX_SDU,
        WTS_REG_CLASS_CELL_LIMIT,
        WTS_REG_CLASS_DESC_LIMIT,
        WTS_REG_CLASS_IDLE_SLOPE
    };
    logic [31:0] masks[4] = '{32'h7FF, 32'h3FFF, 32'h3FFF, 32'hFFFF_FFFF};
    logic [31:0] resets[4] = '{32'd0, NUM_CELLS, NUM_CELLS, 32'd0};
    $display("test: per-class registers of ports 0, 6 and 11");
    foreach (ports[i]) begin
      foreach (classes[j]) begin
        foreach (offsets[k]) begin
          logic [19:0] addr = WTS_WIN_CLASS + 20'(ports[i]) * WTS_PORT_STRIDE +
              20'(classes[j]) * WTS_CLASS_STRIDE + 20'(offsets[k]);
          string name = $sformatf("class register 0x%05x", addr);
          logic [31:0] wdata = $urandom;

          // Reset value, then a random word and all ones
          expect_read(addr, resets[k], WTS_AXI_OKAY, {name, " reset value"});
          check(class_output(ports[i], classes[j], offsets[k]) == resets[k],
                {name, " output at reset"});
          expect_write(addr, wdata, WTS_AXI_OKAY, {name, " write"});
          expect_read(addr, wdata & masks[k], WTS_AXI_OKAY, {name, " read back"});
          check(class_output(ports[i], classes[j], offsets[k]) == (wdata & masks[k]),
                {name, " output after write"});
          expect_write(addr, 32'hFFFF_FFFF, WTS_AXI_OKAY, {name, " write ones"});
          expect_read(addr, masks[k], WTS_AXI_OKAY, {name, " ones read back"});

          // Restore the reset value
          expect_write(addr, resets[k], WTS_AXI_OKAY, {name, " restore"});
          check(class_output(ports[i], classes[j], offsets[k]) == resets[k],
                {name, " output restored"});
        end
      end
    end

    // Neighbours keep their reset values
    expect_read(WTS_WIN_CLASS + 6 * WTS_PORT_STRIDE + 4 * WTS_CLASS_STRIDE +
                    WTS_REG_CLASS_CELL_LIMIT, NUM_CELLS, WTS_AXI_OKAY, "untouched class register");
    expect_read(WTS_WIN_CLASS + 8 * WTS_CLASS_STRIDE, 0, WTS_AXI_SLVERR, "class 8");
  endtask

  task automatic test_irq();
    $display("test: interrupts");
    axil_write({8'h00, WTS_REG_IRQ_STATUS}, 32'h7FF, resp);
    @(negedge clk);
    ptp_irq_pps = 1'b1;
    @(negedge clk);
    ptp_irq_pps = 1'b0;
    wait_cycles(3);
    check(!irq, "irq raised while masked");
    expect_read({8'h00, WTS_REG_IRQ_STATUS}, 32'h1 << WTS_IRQ_PTP_PPS, WTS_AXI_OKAY, "PPS status");
    axil_write({8'h00, WTS_REG_IRQ_ENABLE}, 32'h1 << WTS_IRQ_PTP_PPS, resp);
    wait_cycles(3);
    check(irq, "irq not raised when enabled");
    axil_write({8'h00, WTS_REG_IRQ_STATUS}, 32'h1 << WTS_IRQ_PTP_PPS, resp);
    wait_cycles(3);
    check(!irq, "irq still raised after clear");

    // A set in the cycle of a clear wins
    tas_irq_error = 1'b1;
    axil_write({8'h00, WTS_REG_IRQ_STATUS}, 32'h1 << WTS_IRQ_TAS_ERROR, resp);
    tas_irq_error = 1'b0;
    expect_read({8'h00, WTS_REG_IRQ_STATUS}, 32'h1 << WTS_IRQ_TAS_ERROR, WTS_AXI_OKAY,
                "set beats clear");

    // Every source lands on its bit
    axil_write({8'h00, WTS_REG_IRQ_STATUS}, 32'h7FF, resp);
    @(negedge clk);
    ptp_irq_capture  = 2'b11;
    tas_irq_change   = 1'b1;
    psfp_irq_blocked = 1'b1;
    frer_irq_latent  = 1'b1;
    tx_irq_two_step  = 1'b1;
    @(negedge clk);
    ptp_irq_capture  = 2'b00;
    tas_irq_change   = 1'b0;
    psfp_irq_blocked = 1'b0;
    frer_irq_latent  = 1'b0;
    tx_irq_two_step  = 1'b0;
    expect_read({8'h00, WTS_REG_IRQ_STATUS},
                (32'h1 << WTS_IRQ_PTP_CAPTURE0) |
                (32'h1 << WTS_IRQ_PTP_CAPTURE1) | (32'h1 << WTS_IRQ_TAS_CHANGE) |
                (32'h1 << WTS_IRQ_PSFP_BLOCKED) | (32'h1 << WTS_IRQ_FRER_LATENT) |
                (32'h1 << WTS_IRQ_TWO_STEP),
                WTS_AXI_OKAY, "irq sources");
    axil_write({8'h00, WTS_REG_IRQ_STATUS}, 32'h7FF, resp);
    axil_write({8'h00, WTS_REG_IRQ_ENABLE}, 32'h0, resp);
  endtask

  task automatic test_port_reset();
    $display("test: per-port reset sequence");
    axil_write({8'h00, WTS_REG_PORT_RESET}, 32'h1 << 5, resp);
    wait_cycles(5);
    check(csr_port_rst_req == 12'h1 << 5 && csr_port_rst == 0, "request without quiesce");
    expect_read(WTS_WIN_PORT + 5 * WTS_PORT_STRIDE + WTS_REG_PORT_STATUS, 32'h0, WTS_AXI_OKAY,
                "not in reset before quiesce");
    tx_port_quiesced[5] = 1'b1;
    wait_cycles(2);
    check(csr_port_rst == 12'h1 << 5, "reset after quiesce");
    expect_read({8'h00, WTS_REG_PORT_RESET_STATUS}, 32'h1 << 5, WTS_AXI_OKAY, "reset status");
    expect_read(WTS_WIN_PORT + 5 * WTS_PORT_STRIDE + WTS_REG_PORT_STATUS, 32'h1, WTS_AXI_OKAY,
                "PORT_STATUS in reset");
    axil_write(WTS_WIN_PORT + 5 * WTS_PORT_STRIDE + WTS_REG_PORT_PCP_MAP, 32'h123456, resp);
    expect_read(WTS_WIN_PORT + 5 * WTS_PORT_STRIDE + WTS_REG_PORT_PCP_MAP, 32'h123456, WTS_AXI_OKAY,
                "register of a port in reset");
    axil_write({8'h00, WTS_REG_PORT_RESET}, 32'h0, resp);
    tx_port_quiesced[5] = 1'b0;
    wait_cycles(5);
    check(csr_port_rst == 12'h1 << 5, "left reset before flush");
    check(dut.u_regs.irq_status[WTS_IRQ_PORT_RESET_DONE] == 1'b0, "done before flush");
    bm_port_flushed[5] = 1'b1;
    wait_cycles(2);
    check(csr_port_rst == 0, "still in reset after flush");
    bm_port_flushed[5] = 1'b0;
    expect_read({8'h00, WTS_REG_IRQ_STATUS}, 32'h1 << WTS_IRQ_PORT_RESET_DONE, WTS_AXI_OKAY,
                "PORT_RESET_DONE");
    axil_write({8'h00, WTS_REG_IRQ_STATUS}, 32'h7FF, resp);
    pre_active[7] = 1'b1;
    mac_verify_status[7*2+:2] = WTS_VERIFY_SUCCEEDED;
    expect_read(WTS_WIN_PORT + 7 * WTS_PORT_STRIDE + WTS_REG_PORT_STATUS, {
                28'd0, WTS_VERIFY_SUCCEEDED, 2'b10}, WTS_AXI_OKAY, "PORT_STATUS fields");
  endtask

  task automatic test_counters_idle_reads();
    $display("test: counters at full event rate, read afterwards");
    traffic_rate = 100;
    traffic_on   = 1'b1;
    wait_cycles(3000);
    traffic_on = 1'b0;
    wait_cycles(40);
    compare_counters("full rate");
  endtask

  task automatic test_counters_busy_reads(input int rate);
    longint unsigned last_read[logic [19:0]];
    int reads = 0;
    int regressions = 0;
    $display("test: counters at %0d%% event rate with reads under way", rate);
    traffic_rate = rate;
    traffic_on   = 1'b1;
    repeat (150) begin
      logic [19:0] addr;
      int pick;
      pick = $urandom % 4;
      case (pick)
        0: addr = port_counter($urandom % NUM_PORTS, WTS_STAT_RX_OCTETS);
        1:
        addr = WTS_WIN_STAT_FILTER + ($urandom % TEST_FILTERS) * WTS_STAT_FILTER_STRIDE +
            WTS_STAT_FILTER_PASSING;
        2: addr = WTS_WIN_STAT_FILTER + ($urandom % TEST_FILTERS) * WTS_STAT_FILTER_STRIDE;
        default: addr = WTS_WIN_STAT_FRER + ($urandom % TEST_FRER) * WTS_STAT_FRER_STRIDE + 8;
      endcase
      axil_read64(addr, value, resp);
      reads++;
      if (reads % 50 == 0) $display("  %0d reads done at cycle %0d", reads, $time / 2);
      if (last_read.exists(addr) && value < last_read[addr]) regressions++;
      if (model.exists(addr) && value > model[addr]) regressions++;
      last_read[addr] = value;
    end
    traffic_on = 1'b0;
    check(regressions == 0, $sformatf("%0d counter reads out of order", regressions));
    wait_cycles(40);
    compare_counters($sformatf("rate %0d", rate));
  endtask

  // Read every counter engine and write registers while every source sends
  // an event in every cycle, and hold each access to its bound
  task automatic test_counter_read_bound();
    longint unsigned last_read[logic [19:0]];
    int worst_read = 0;
    int worst_write = 0;
    int worst_queued = 0;
    int late = 0;
    int regressions = 0;
    $display("test: access bound at full event load");
    traffic_rate = 100;
    traffic_on   = 1'b1;
    for (int k = 0; k < 240; k++) begin
      logic [19:0] addr;
      logic [ 1:0] wresp;
      case (k % 12)
        0: addr = port_counter(k % NUM_PORTS, WTS_STAT_RX_FRAMES);
        1: addr = port_counter(k % NUM_PORTS, WTS_STAT_RX_OCTETS);
        2: addr = port_counter(k % NUM_PORTS, WTS_STAT_TX_OCTETS);
        3: addr = port_counter(k % NUM_PORTS, WTS_STAT_DROP_BASE + 8 * (k % WTS_NUM_REASONS));
        4: addr = port_counter(k % NUM_PORTS, WTS_STAT_QUEUE_DROP_BASE + 8 * (k % 8));
        5: addr = WTS_WIN_STAT_FILTER + (k % TEST_FILTERS) * WTS_STAT_FILTER_STRIDE;
        6:
        addr = WTS_WIN_STAT_FILTER + (k % TEST_FILTERS) * WTS_STAT_FILTER_STRIDE +
            WTS_STAT_FILTER_PASSING;
        7: addr = WTS_WIN_STAT_FRER + (k % TEST_FRER) * WTS_STAT_FRER_STRIDE + 8;
        8: addr = WTS_WIN_STAT_GEN + (k % TEST_FRER) * WTS_STAT_GEN_STRIDE;
        9: addr = {8'h00, WTS_REG_LEARN_FAIL_LO};
        10: addr = port_counter(k % NUM_PORTS, WTS_STAT_TX_FRAMES);
        default: addr = port_counter(k % NUM_PORTS, WTS_STAT_RX_FCS_ERRORS);
      endcase
      axil_read(addr, data, resp);
      if (last_read_latency > COUNTER_READ_BOUND) late++;
      if (last_read_latency > worst_read) worst_read = last_read_latency;
      axil_read(addr + 20'd4, value[63:32], resp);
      value[31:0] = data;
      if (last_read.exists(addr) && value < last_read[addr]) regressions++;
      if (model.exists(addr) && value > model[addr]) regressions++;
      last_read[addr] = value;
      if (k % 2 == 0) axil_write({8'h00, WTS_REG_SCRATCH}, 32'(k), wresp);
      else axil_write(WTS_WIN_TABLE + 20'h004, 32'(k), wresp);
      if (last_write_latency > WRITE_BOUND) late++;
      if (last_write_latency > worst_write) worst_write = last_write_latency;
      axil_read((k % 2 == 0) ? {8'h00, WTS_REG_SCRATCH} : WTS_WIN_TABLE + 20'h004, data, resp);
      check(data == 32'(k), "register write landed under load");
      if (last_read_latency > WRITE_BOUND) late++;
      if (k % 80 == 79) $display("  %0d reads done at cycle %0d", k + 1, cycle);
    end

    // Start a read and a write in the same cycle, so one waits for the other
    for (int k = 0; k < 40; k++) begin
      logic [1:0] wresp;
      logic [1:0] rresp;
      logic [31:0] rdata;
      fork
        axil_read(WTS_WIN_STAT_FRER + (k % TEST_FRER) * WTS_STAT_FRER_STRIDE + 8, rdata, rresp);
        axil_write({8'h00, WTS_REG_SCRATCH}, 32'(k), wresp);
      join
      if (last_read_latency > QUEUED_BOUND || last_write_latency > QUEUED_BOUND) late++;
      if (last_read_latency > worst_queued) worst_queued = last_read_latency;
      if (last_write_latency > worst_queued) worst_queued = last_write_latency;
    end
    traffic_on = 1'b0;
    $display("  worst counter read %0d cycles (bound %0d), worst write %0d cycles (bound %0d)",
             worst_read, COUNTER_READ_BOUND, worst_write, WRITE_BOUND);
    $display("  worst access started together with one on the other channel %0d cycles (bound %0d)",
             worst_queued, QUEUED_BOUND);
    check(late == 0, $sformatf("%0d accesses over their bound", late));
    check(regressions == 0, $sformatf("%0d counter reads out of order", regressions));
    wait_cycles(40);
    compare_counters("bound");
  endtask

  task automatic test_counter_carry();
    longint unsigned preset[3] = '{
        64'h0000_0000_FFFF_F800,
        64'hFFFF_FFFF_FFFF_F000,
        64'h0000_0001_FFFF_FFFF
    };
    $display("test: counter carry and wrap");
    for (int p = 0; p < 3; p++) begin
      dut.u_stat.u_rx_octets.u_counters.g_behavioural.mem[p] = preset[p];
      model[port_counter(p, WTS_STAT_RX_OCTETS)] = preset[p];
    end
    traffic_rate = 100;
    traffic_on   = 1'b1;
    wait_cycles(600);
    traffic_on = 1'b0;
    wait_cycles(40);
    compare_counters("carry");
  endtask

  // Read one counter back to back while its engine takes an event in every
  // cycle it allows, a share of them for the counter read. Every value must
  // lie between the count of the events that reached the inputs
  // INCLUDE_CYCLES before the request and the count at the response.
  // Closest two counter reads that took an engine's port
  int port_gap_min;
  longint unsigned port_taken_at;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_gap_min  <= 1000;
      port_taken_at <= 0;
    end else if (read_takes_port) begin
      if (port_taken_at != 0 && int'(cycle - port_taken_at) < port_gap_min)
        port_gap_min <= int'(cycle - port_taken_at);
      port_taken_at <= cycle;
    end
  end

  task automatic test_counter_read_loop(input logic [19:0] addr, input string name,
                                        input bit low_only);
    longint unsigned last = 0;
    int worst_read = 0;
    int worst_lag = -1000;
    int late = 0;
    int wrong = 0;
    int reads = 0;
    int min_gap = 1000;
    longint unsigned last_start = 0;
    $display("test: read loop on %s (0x%05x) at full event load", name, addr);
    watch_at.delete();
    watch_addr  = addr;
    watch_share = 30;
    traffic_rate = 100;
    traffic_on = 1'b1;
    wait_cycles(20);
    for (int k = 0; k < 300; k++) begin
      longint unsigned start;
      longint unsigned done;
      longint unsigned low_bound;
      longint unsigned high_bound;
      axil_read(addr, data, resp);
      start = read_start_cycle;
      done = start + longint'(last_read_latency);
      if (k != 0 && int'(start - last_start) < min_gap) min_gap = int'(start - last_start);
      last_start = start;
      if (last_read_latency > COUNTER_READ_BOUND) late++;
      if (last_read_latency > worst_read) worst_read = last_read_latency;
      if (low_only) value[63:32] = watch_at[done-1][63:32];
      else axil_read(addr + 20'd4, value[63:32], resp);
      value[31:0] = data;
      reads++;

      // An event driven in cycle c reaches the inputs in cycle c + 1
      low_bound = watch_at[start-INCLUDE_CYCLES-1];
      high_bound = watch_at[done-1];
      if (value < low_bound || value > high_bound || value < last) begin
        wrong++;
        if (wrong < 5)
          $display("  read %0d at cycle %0d got %0d, expected %0d to %0d, previous %0d", k, start,
                   value, low_bound, high_bound, last);
      end
      for (longint unsigned c = start - 40; c < done; c++) begin
        if (watch_at[c] > value) begin
          if (int'(start) - int'(c + 1) > worst_lag) worst_lag = int'(start) - int'(c + 1);
          break;
        end
      end
      last = value;
      if (k % 100 == 99) $display("  %0d reads done at cycle %0d", k + 1, cycle);
    end
    traffic_on  = 1'b0;
    watch_share = 0;
    $display("  %0d reads, worst read %0d cycles (bound %0d), reads every %0d cycles or more",
             reads, worst_read, COUNTER_READ_BOUND, min_gap);
    $display("  latest event left out arrived %0d cycles before its read (bound %0d)", worst_lag,
             INCLUDE_CYCLES);
    $display("  closest two reads of any engine so far %0d cycles apart", port_gap_min);
    check(late == 0, $sformatf("%s: %0d reads over their bound", name, late));
    check(wrong == 0, $sformatf("%s: %0d reads outside the counted events", name, wrong));
    check(worst_lag < INCLUDE_CYCLES, $sformatf("%s: event %0d cycles old left out", name,
                                                worst_lag));
    check(model.exists(addr) && model[addr] > 500, $sformatf("%s: counter reached %0d", name,
                                                               model.exists(addr) ? model[addr] : 0));
    wait_cycles(40);
    compare_counters(name);
  endtask

  // Read one engine back to back, low words only, with a new address taken
  // in the cycle after each one is accepted. Every value must lie between the
  // count of the events that reached the inputs include cycles before its
  // request was accepted and the count at the response, and never go back.
  // Each read is timed as a master with one read open would see it, from the
  // later of its address and the edge after the previous response.
  task automatic read_stream(input logic [19:0] addrs[$], input int cycles, input int include_cycles,
                             input string name);
    logic [19:0] sent[$];
    longint unsigned sent_at[$];
    longint unsigned shown_at[$];
    longint unsigned address_at;
    longint unsigned last_response = 0;
    int worst_read = 0;
    int late = 0;
    longint unsigned last_value[logic [19:0]];
    longint unsigned stop_at;
    bit next_address = 1'b0;
    int pick = 0;
    int reads = 0;
    int wrong = 0;
    int worst_lag = -1000;

    stop_at = cycle + longint'(cycles);
    s_axil_rready  = 1'b1;
    s_axil_araddr  = addrs[0];
    s_axil_arvalid = 1'b1;
    address_at = cycle;
    while (s_axil_arvalid || sent.size() != 0) begin
      // Note an address taken at the coming edge
      if (s_axil_arvalid && s_axil_arready) begin
        sent.push_back(s_axil_araddr);
        sent_at.push_back(cycle);
        shown_at.push_back(address_at);
        next_address = 1'b1;
      end
      @(negedge clk);

      // Take a response
      if (s_axil_rvalid) begin
        logic [19:0] addr;
        longint unsigned start;
        longint unsigned low_bound;
        longint unsigned high_bound;
        addr = sent.pop_front();
        start = sent_at.pop_front();
        begin
          longint unsigned from;
          from = shown_at.pop_front();
          if (last_response != 0 && last_response + 1 > from) from = last_response + 1;
          if (int'(cycle - from) > worst_read) worst_read = int'(cycle - from);
          if (int'(cycle - from) > COUNTER_READ_BOUND) late++;
          last_response = cycle;
        end
        value = {32'd0, s_axil_rdata};
        low_bound = model_at(addr, start - longint'(include_cycles) - 1);
        high_bound = model.exists(addr) ? model[addr] : 0;
        if (s_axil_rresp != WTS_AXI_OKAY || high_bound > 64'hFFFF_FFFF || value < low_bound ||
            value > high_bound || (last_value.exists(addr) && value < last_value[addr])) begin
          wrong++;
          if (wrong < 5)
            $display("  read of 0x%05x accepted in cycle %0d got %0d, expected %0d to %0d", addr,
                     start, value, low_bound, high_bound);
        end
        for (int i = history_cycle[addr].size() - 1; i >= 0; i--) begin
          if (history_value[addr][i] <= value) begin
            if (i + 1 < history_cycle[addr].size() &&
                int'(start) - int'(history_cycle[addr][i+1] + 1) > worst_lag)
              worst_lag = int'(start) - int'(history_cycle[addr][i+1] + 1);
            break;
          end
        end
        last_value[addr] = value;
        reads++;
      end

      // Move to the next address once the last one was taken
      if (next_address) begin
        next_address = 1'b0;
        pick = (pick + 1) % addrs.size();
        s_axil_araddr = addrs[pick];
        address_at = cycle;
        if (cycle >= stop_at) s_axil_arvalid = 1'b0;
      end
    end
    // Let the last response be taken
    @(negedge clk);
    s_axil_rready = 1'b0;
    $display("  %0d reads in %0d cycles, latest event left out arrived %0d cycles before its read",
             reads, cycles, worst_lag);
    $display("  (bound %0d), closest two reads of any engine so far %0d cycles apart", include_cycles,
             port_gap_min);
    $display("  worst read %0d cycles (bound %0d)", worst_read, COUNTER_READ_BOUND);
    check(wrong == 0, $sformatf("%s: %0d reads outside the counted events", name, wrong));
    check(late == 0, $sformatf("%s: %0d reads over their bound", name, late));
    check(reads * 8 >= cycles, $sformatf("%s: only %0d reads", name, reads));
  endtask

  // Deepest backlog of a few stores under the load
  int rx_queue_max;
  int overrun_queue_max;
  int drop_fifo_max;
  int frer_fifo_max;
  int filter_fifo_max;

  always @(posedge clk) begin
    if (load_on) begin
      if (int'(dut.u_stat.u_rx_runts.g_pending.u_store.queue_count) > rx_queue_max)
        rx_queue_max <= int'(dut.u_stat.u_rx_runts.g_pending.u_store.queue_count);
      if (int'(dut.u_stat.u_tx_overrun.g_pending.u_store.queue_count) > overrun_queue_max)
        overrun_queue_max <= int'(dut.u_stat.u_tx_overrun.g_pending.u_store.queue_count);
      if (int'(dut.u_stat.u_drops.g_fifo.u_store.entry_count) > drop_fifo_max)
        drop_fifo_max <= int'(dut.u_stat.u_drops.g_fifo.u_store.entry_count);
      if (frer_fifo_level() > frer_fifo_max) frer_fifo_max <= frer_fifo_level();
      if (int'(dut.u_stat.u_filter_meter_drop.g_fifo.u_store.entry_count) > filter_fifo_max)
        filter_fifo_max <= int'(dut.u_stat.u_filter_meter_drop.g_fifo.u_store.entry_count);
    end
  end

  // Run every source at its worst pattern while one engine is read back to
  // back, then compare the counters of that engine
  task automatic load_phase(input logic [19:0] addrs[$], input int tx_kind, input int include_cycles,
                            input string name);
    int mismatches = 0;
    $display("test: %s read back to back under the worst event load", name);
    load_tx_kind = tx_kind;
    frer_lost_left = 0;
    keep_history = 1'b1;
    load_on = 1'b1;
    read_stream(addrs, LOAD_CYCLES, include_cycles, name);
    load_on = 1'b0;
    keep_history = 1'b0;
    history_cycle.delete();
    history_value.delete();
    wait_cycles(200);
    foreach (addrs[i]) begin
      axil_read64(addrs[i], value, resp);
      if (resp != WTS_AXI_OKAY || value != (model.exists(addrs[i]) ? model[addrs[i]] : 0)) begin
        mismatches++;
        if (mismatches < 5)
          $display("  counter 0x%05x read %0d, model %0d", addrs[i], value,
                   model.exists(addrs[i]) ? model[addrs[i]] : 0);
      end
    end
    check(mismatches == 0, $sformatf("%s: %0d of %0d counters differ", name, mismatches,
                                     addrs.size()));
  endtask

  task automatic test_counter_load();
    logic [19:0] addrs[$];
    logic [9:0] rx_offsets[8] = '{
        WTS_STAT_RX_FRAMES,
        WTS_STAT_RX_OCTETS,
        WTS_STAT_RX_FCS_ERRORS,
        WTS_STAT_RX_RUNTS,
        WTS_STAT_RX_OVERSIZE,
        WTS_STAT_RX_MAC_ERRORS,
        WTS_STAT_RX_OVERFLOW,
        10'(WTS_STAT_DROP_BASE + 8 * WTS_DROP_PORT_DOWN)
    };
    string rx_names[8] = '{
        "RX_FRAMES",
        "RX_OCTETS",
        "RX_FCS_ERRORS",
        "RX_RUNTS",
        "RX_OVERSIZE",
        "RX_MAC_ERRORS",
        "RX_OVERFLOW",
        "DROP[PORT_DOWN]"
    };
    logic [9:0] tx_offsets[4] = '{
        WTS_STAT_TX_FRAMES,
        WTS_STAT_TX_OCTETS,
        WTS_STAT_TX_ERRORS,
        WTS_STAT_TX_DISCARDS
    };
    string tx_names[4] = '{"TX_FRAMES", "TX_OCTETS", "TX_ERRORS", "TX_DISCARDS"};
    int tx_kinds[4] = '{0, 0, 1, 2};
    string filter_names[5] = '{"MATCHING", "PASSING", "GATE_DROP", "SDU_DROP", "METER_DROP"};

    // Per-port engines of the receive and transmit sources
    for (int e = 0; e < 8; e++) begin
      addrs.delete();
      for (int p = 0; p < NUM_PORTS; p++) addrs.push_back(port_counter(p, rx_offsets[e]));
      load_phase(addrs, 3, PENDING_INCLUDE, rx_names[e]);
    end
    for (int e = 0; e < 4; e++) begin
      addrs.delete();
      for (int p = 0; p < NUM_PORTS; p++) addrs.push_back(port_counter(p, tx_offsets[e]));
      load_phase(addrs, tx_kinds[e], PENDING_INCLUDE, tx_names[e]);
    end

    // Queue drop engines, one per egress port
    for (int p = 0; p < NUM_PORTS; p++) begin
      addrs.delete();
      for (int tc = 0; tc < 8; tc++) begin
        addrs.push_back(port_counter(p, WTS_STAT_QUEUE_DROP_BASE + 10'(tc) * 8));
      end
      load_phase(addrs, 3, PENDING_INCLUDE, $sformatf("port %0d QUEUE_DROP", p));
    end

    // Transmission overruns and learning failures
    addrs.delete();
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int tc = 0; tc < 8; tc++) begin
        addrs.push_back(port_counter(p, WTS_STAT_TX_OVERRUN_BASE + 10'(tc) * 8));
      end
    end
    load_phase(addrs, 3, OVERRUN_INCLUDE, "TX_OVERRUN");
    addrs.delete();
    addrs.push_back({8'h00, WTS_REG_LEARN_FAIL_LO});
    load_phase(addrs, 3, PENDING_INCLUDE, "LEARN_FAIL");

    // Engines with an event FIFO
    addrs.delete();
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int r = 0; r < WTS_NUM_REASONS; r++) begin
        if (r != WTS_DROP_PORT_DOWN) addrs.push_back(port_counter(p, WTS_STAT_DROP_BASE + 10'(r) * 8));
      end
    end
    load_phase(addrs, 3, PENDING_INCLUDE, "DROP");
    for (int k = 0; k < 5; k++) begin
      addrs.delete();
      for (int f = 0; f < TEST_FILTERS; f++) begin
        addrs.push_back(WTS_WIN_STAT_FILTER + 20'(f) * WTS_STAT_FILTER_STRIDE + 20'(k) * 8);
      end
      load_phase(addrs, 3, PENDING_INCLUDE, filter_names[k]);
    end
    addrs.delete();
    for (int i = 0; i < TEST_FRER; i++) begin
      for (int k = 1; k < WTS_STAT_FRER_KINDS; k++) begin
        addrs.push_back(WTS_WIN_STAT_FRER + 20'(i) * WTS_STAT_FRER_STRIDE + 20'(k) * 8);
      end
      addrs.push_back(WTS_WIN_STAT_GEN + 20'(i) * WTS_STAT_GEN_STRIDE);
    end
    load_phase(addrs, 3, PENDING_INCLUDE, "FRER");

    wait_cycles(200);
    compare_counters("worst load");
    $display("  deepest backlog: RX_RUNTS queue %0d of %0d, TX_OVERRUN queue %0d of %0d,",
             rx_queue_max, NUM_PORTS, overrun_queue_max, NUM_PORTS * 8);
    $display("  DROP FIFO %0d of 16, FRER FIFO %0d of 16, METER_DROP FIFO %0d of 8", drop_fifo_max,
             frer_fifo_max, filter_fifo_max);
  endtask

  // Read a counter whose low word is all ones while one event carries into
  // the high word, with the event moved across the read cycle by cycle. Each
  // read returns the value before or after the carry, never one half of it,
  // and the high word comes from the snapshot of the same value.
  // Preset one recovery counter in both RAMs of its engine
  function automatic void frer_preset(input int index, input int kind, input longint unsigned preset);
    case (kind)
      WTS_FRER_DISCARDED: begin
        dut.u_stat.g_frer[WTS_FRER_DISCARDED].g_recovery.u_frer.u_counters.g_behavioural.mem[index] =
            preset;
        dut.u_stat.g_frer[WTS_FRER_DISCARDED].g_recovery.u_frer.g_read_copy.u_read_copy
            .g_behavioural.mem[index] = preset;
      end
      WTS_FRER_LOST: begin
        dut.u_stat.g_frer[WTS_FRER_LOST].g_lost.u_frer.u_counters.g_behavioural.mem[index] = preset;
        dut.u_stat.g_frer[WTS_FRER_LOST].g_lost.u_frer.g_read_copy.u_read_copy
            .g_behavioural.mem[index] = preset;
      end
      default: $error("frer_preset: no preset path for kind %0d", kind);
    endcase
  endfunction

  task automatic test_counter_read_carry();
    logic [19:0] addr = WTS_WIN_STAT_FRER + 5 * WTS_STAT_FRER_STRIDE + 8 * WTS_FRER_LOST;
    int slot = 5;
    longint unsigned preset = 64'h0000_0002_FFFF_FFFF;
    int old_value = 0;
    int new_value = 0;
    int wrong = 0;
    int met_carry = 0;
    logic [31:0] high;
    $display("test: low-word read while an event carries into the high word");
    for (int offset = -12; offset < 6; offset++) begin
      bit carry_seen = 1'b0;
      wait_cycles(20);
      frer_preset(slot, WTS_FRER_LOST, preset);
      model[addr] = preset + 1;
      fork
        begin
          if (offset < 0) repeat (-offset) @(negedge clk);
          axil_read(addr, data, resp);
        end
        begin
          // Send the event offset cycles after the read request
          if (offset > 0) repeat (offset) @(negedge clk);
          frer_inject(5, WTS_FRER_LOST);
        end
        begin
          // Note a carrying update in flight in the cycle the read takes the port
          repeat (30) begin
            @(posedge clk);
            if (dut.u_stat.g_frer[WTS_FRER_LOST].g_lost.u_frer.read_valid &&
                (dut.u_stat.g_frer[WTS_FRER_LOST].g_lost.u_frer.op_valid_s2 &&
                dut.u_stat.g_frer[WTS_FRER_LOST].g_lost.u_frer.carry_s2 ||
                dut.u_stat.g_frer[WTS_FRER_LOST].g_lost.u_frer.op_valid_s1 &&
                dut.u_stat.g_frer[WTS_FRER_LOST].g_lost.u_frer.op_addr_s1 == 8'(slot)))
              carry_seen = 1'b1;
          end
        end
      join
      axil_read(addr + 20'd4, high, resp);
      value = {high, data};
      if (value == preset) old_value++;
      else if (value == preset + 1) new_value++;
      else wrong++;
      if (carry_seen) met_carry++;
      if (carry_seen)
        $display("  event %0d cycles after the request: read 0x%016x, carry under way at the read",
                 offset, value);
      else $display("  event %0d cycles after the request: read 0x%016x", offset, value);
    end
    check(wrong == 0, $sformatf("%0d reads returned a half-carried value", wrong));
    check(old_value > 0 && new_value > 0, $sformatf("reads before the carry %0d, after %0d", old_value, new_value));
    check(met_carry > 0, "a read met the carry in flight");
    axil_read64(addr, value, resp);
    check(value == preset + 1, $sformatf("counter after the carry 0x%016x", value));
  endtask

  task automatic test_counter_map();
    $display("test: statistics address map");
    expect_read(port_counter(NUM_PORTS, WTS_STAT_RX_FRAMES), 0, WTS_AXI_SLVERR, "port 12");
    expect_read(port_counter(0, 10'h058), 0, WTS_AXI_SLVERR, "port hole");
    expect_read(port_counter(0, WTS_STAT_DROP_BASE + WTS_NUM_REASONS * 8), 0, WTS_AXI_SLVERR,
                "reason past the last");
    expect_read(port_counter(0, WTS_STAT_QUEUE_DROP_BASE + 8 * 8), 0, WTS_AXI_OKAY,
                "queue class 8 is TX_OVERRUN[0]");
    expect_read(WTS_WIN_STAT_FILTER + 20'h28, 0, WTS_AXI_SLVERR, "filter slot 5");
    expect_read(WTS_WIN_STAT_FRER + 10 * 8, 0, WTS_AXI_SLVERR, "frer kind 10");
    expect_read(WTS_WIN_STAT_FRER + 9 * 8, 0, WTS_AXI_OKAY, "frer kind 9, latent resets");
    expect_read(port_counter(0, WTS_STAT_TX_OVERRUN_BASE + 8 * 8), 0, WTS_AXI_SLVERR,
                "overrun class 8");
    expect_read(port_counter(NUM_PORTS - 1, WTS_STAT_TX_OVERRUN_BASE + 8 * 7), 0, WTS_AXI_OKAY,
                "overrun class 7 of the last port");
    expect_read(WTS_WIN_STAT_FRER, 0, WTS_AXI_SLVERR, "frer kind 0 in the recovery block");
    expect_read(WTS_WIN_STAT_GEN + 20'h2000, 0, WTS_AXI_SLVERR, "generator 1024");
    expect_read(20'h80000, 0, WTS_AXI_SLVERR, "above the map");
    expect_write(port_counter(0, WTS_STAT_RX_FRAMES), 32'h1234, WTS_AXI_OKAY, "counter write");
    expect_read(port_counter(0, WTS_STAT_RX_FRAMES) + 2, 0, WTS_AXI_SLVERR, "unaligned");
  endtask

  task automatic test_snapshot();
    logic [63:0] first;
    logic [31:0] high;
    $display("test: high-word snapshot");
    frer_preset(3, 2, 64'h1111_2222_3333_4444);
    frer_preset(4, 2, 64'h5555_6666_7777_8888);
    axil_read(WTS_WIN_STAT_FRER + 3 * WTS_STAT_FRER_STRIDE + 16, data, resp);
    check(data == 32'h3333_4444, "low word");
    axil_read(WTS_WIN_STAT_FRER + 4 * WTS_STAT_FRER_STRIDE + 16, data, resp);
    axil_read(WTS_WIN_STAT_FRER + 3 * WTS_STAT_FRER_STRIDE + 20, high, resp);
    check(high == 32'h5555_6666, "high word follows the last low read of the window");
    axil_read(port_counter(1, WTS_STAT_TX_ERRORS), data, resp);
    axil_read(WTS_WIN_STAT_FRER + 4 * WTS_STAT_FRER_STRIDE + 20, high, resp);
    check(high == 32'h5555_6666, "other windows keep their own snapshot");
    frer_preset(3, 2, 64'h0);
    frer_preset(4, 2, 64'h0);
  endtask

  task automatic test_order();
    $display("test: channel order and back-to-back access");
    for (int order = 0; order < 3; order++) begin
      axil_gap = 1 + order * 2;
      axil_write_full({8'h00, WTS_REG_SCRATCH}, 32'hC0DE_0000 + order, 4'hF, order, resp);
      check(resp == WTS_AXI_OKAY, "scratch write");
      expect_read({8'h00, WTS_REG_SCRATCH}, 32'hC0DE_0000 + order, WTS_AXI_OKAY, "scratch order");
    end

    // Reads and writes in flight at once
    fork
      for (int k = 0; k < 20; k++) begin
        logic [1:0] wresp;
        axil_write(WTS_WIN_PORT + 20'(k % NUM_PORTS) * WTS_PORT_STRIDE + WTS_REG_PORT_TX_LATENCY,
                   32'(k * 1000), wresp);
        check(wresp == WTS_AXI_OKAY, "concurrent write");
      end
      for (int k = 0; k < 20; k++) begin
        logic [31:0] rdata;
        logic [ 1:0] rresp;
        axil_read({8'h00, WTS_REG_ID}, rdata, rresp);
        check(rresp == WTS_AXI_OKAY && rdata == WTS_ID_VALUE, "concurrent read");
      end
    join
    for (int k = 8; k < 20; k++) begin
      expect_read(WTS_WIN_PORT + 20'(k % NUM_PORTS) * WTS_PORT_STRIDE + WTS_REG_PORT_TX_LATENCY,
                  32'(k * 1000), WTS_AXI_OKAY, "concurrent write landed");
    end
  endtask

  // Measure every access from its first valid cycle to its response
  longint unsigned read_start_cycle;
  longint unsigned write_start_cycle;
  bit read_open;
  bit write_open;
  int last_read_latency;
  int last_write_latency;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= 0;
      read_open <= 1'b0;
      write_open <= 1'b0;
    end else begin
      cycle <= cycle + 1;
      if (s_axil_arvalid && !read_open) begin
        read_open <= 1'b1;
        read_start_cycle <= cycle;
      end
      if (s_axil_rvalid && s_axil_rready) begin
        read_open <= 1'b0;
        last_read_latency <= int'(cycle - read_start_cycle);
      end
      if ((s_axil_awvalid || s_axil_wvalid) && !write_open) begin
        write_open <= 1'b1;
        write_start_cycle <= cycle;
      end
      if (s_axil_bvalid && s_axil_bready) begin
        write_open <= 1'b0;
        last_write_latency <= int'(cycle - write_start_cycle);
      end
    end
  end

  // Ready stays low in reset
  always @(posedge clk) begin
    if (!rst_n) begin
      if (s_axil_awready || s_axil_wready || s_axil_arready) begin
        failed++;
        $display("FAIL: AXI4-Lite ready while in reset");
      end
    end
  end

  initial begin
    passed = 0;
    failed = 0;
    event_count = 0;
    inject_frer = 1'b0;
    watch_addr = '0;
    watch_share = 0;
    axil_init();
    unit_delay = '{default: 2};
    owner_init = '0;
    ptp_irq_capture = '0;
    ptp_irq_pps = 1'b0;
    tas_irq_change = 1'b0;
    tas_irq_error = 1'b0;
    psfp_irq_blocked = 1'b0;
    frer_irq_latent = 1'b0;
    tx_irq_two_step = 1'b0;
    bm_init_done = 1'b1;
    qm_init_done = 1'b1;
    tx_port_quiesced = '0;
    bm_port_flushed = '0;
    pre_active = '0;
    mac_verify_status = '0;
    load_on = 1'b0;
    keep_history = 1'b0;
    rx_queue_max = 0;
    overrun_queue_max = 0;
    drop_fifo_max = 0;
    frer_fifo_max = 0;
    $display("tb_wts_csr: reset");
    wait_cycles(5);
    rst_n = 1'b1;

    sweep_events_send();

    // The load test runs alone
    if ($test$plusargs("load")) begin
      while (!dut.u_stat.init_done_q) @(negedge clk);
      sweep_events_check();
      wait_cycles(1);
      test_counter_load();
      $display("tb_wts_csr: %0d events injected", event_count);
      $display("%0d passed, %0d failed", passed, failed);
      $finish;
    end

    test_init_wait();
    sweep_events_check();
    test_order();
    test_bus();
    test_class_registers();
    test_table();
    test_irq();
    test_port_reset();
    test_counter_map();
    test_snapshot();
    test_counters_idle_reads();
    test_counters_busy_reads(90);
    test_counters_busy_reads(100);
    test_counter_read_bound();
    test_counter_carry();
    test_counter_read_carry();
    test_counter_read_loop(WTS_WIN_STAT_FRER + 3 * WTS_STAT_FRER_STRIDE + 8 * WTS_FRER_PASSED,
                           "recovery 3 PASSED", 1'b0);
    test_counter_read_loop(port_counter(4, WTS_STAT_TX_OVERRUN_BASE + 8 * 6), "port 4 TX_OVERRUN[6]",
                           1'b0);
    test_counter_read_loop(WTS_WIN_STAT_FRER + 7 * WTS_STAT_FRER_STRIDE + 8 * WTS_FRER_LOST,
                           "recovery 7 LOST, low words only", 1'b1);
    check(csr_init_done, "csr_init_done with every unit done");
    $display("tb_wts_csr: %0d events injected", event_count);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  initial begin
    #2000000;
    $display("FAIL: timeout");
    $display("stat read_start %0d read_wait %0d lane %0d init %0d", dut.u_stat.read_start,
             dut.u_stat.read_wait, dut.u_stat.read_lane, dut.u_stat.init_done_q);
    $display("axil busy %0d ar_full %0d rvalid %0d target %b", dut.u_axil.busy, dut.u_axil.ar_full,
             dut.u_axil.rvalid_q, dut.target);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule

// csr unit

module wts_csr (
    clk,
    rst_n,
    s_axil_awvalid,
    s_axil_awready,
    s_axil_awaddr,
    s_axil_awprot,
    s_axil_wvalid,
    s_axil_wready,
    s_axil_wdata,
    s_axil_wstrb,
    s_axil_bvalid,
    s_axil_bready,
    s_axil_bresp,
    s_axil_arvalid,
    s_axil_arready,
    s_axil_araddr,
    s_axil_arprot,
    s_axil_rvalid,
    s_axil_rready,
    s_axil_rdata,
    s_axil_rresp,
    irq,
    csr_reg_valid,
    csr_reg_write,
    csr_reg_addr,
    csr_reg_wdata,
    csr_reg_sel,
    csr_tbl_valid,
    csr_tbl_id,
    csr_tbl_slot_req,
    csr_tbl_op,
    csr_tbl_index,
    csr_tbl_wdata,
    ptp_reg_ack,
    ptp_reg_rdata,
    ptp_reg_err,
    tx_reg_ack,
    tx_reg_rdata,
    tx_reg_err,
    tas_reg_ack,
    tas_reg_rdata,
    tas_reg_err,
    psfp_reg_ack,
    psfp_reg_rdata,
    psfp_reg_err,
    frer_reg_ack,
    frer_reg_rdata,
    frer_reg_err,
    prs_tbl_ack,
    prs_tbl_rdata,
    prs_tbl_status,
    fdb_tbl_ack,
    fdb_tbl_rdata,
    fdb_tbl_status,
    psfp_tbl_ack,
    psfp_tbl_rdata,
    psfp_tbl_status,
    frer_tbl_ack,
    frer_tbl_rdata,
    frer_tbl_status,
    tas_tbl_ack,
    tas_tbl_rdata,
    tas_tbl_status,
    rx_stat_valid,
    rx_stat,
    tx_stat_valid,
    tx_stat,
    bm_drop_valid,
    bm_drop,
    psfp_stat_valid,
    psfp_stat,
    frer_stat_valid,
    frer_stat,
    fdb_learn_fail,
    tas_overrun_valid,
    tas_overrun_port,
    tas_overrun_class,
    ptp_irq_capture,
    ptp_irq_pps,
    tas_irq_change,
    tas_irq_error,
    psfp_irq_blocked,
    frer_irq_latent,
    tx_irq_two_step,
    prs_init_done,
    fdb_init_done,
    psfp_init_done,
    frer_init_done,
    bm_init_done,
    qm_init_done,
    tas_init_done,
    tx_port_quiesced,
    bm_port_flushed,
    pre_active,
    mac_verify_status,
    bm_free_count,
    bm_used_count,
    bm_inflight_count,
    csr_init_done,
    csr_port_rst_req,
    csr_port_rst,
    csr_port_rx_en,
    csr_port_tx_en,
    csr_port_ct_mode,
    csr_port_preempt_en,
    csr_port_one_step,
    csr_port_stag,
    csr_port_learn_en,
    csr_port_ingress_filter,
    csr_port_speed,
    csr_port_pvid,
    csr_port_default_pcp,
    csr_port_max_len,
    csr_port_pcp_map,
    csr_port_tx_latency,
    csr_port_rx_latency,
    csr_port_sched_tc,
    csr_port_cell_limit,
    csr_port_desc_limit,
    csr_port_preempt_class,
    csr_port_hold_advance,
    csr_port_release_advance,
    csr_class_max_sdu,
    csr_class_cell_limit,
    csr_class_desc_limit,
    csr_class_idle_slope,
    csr_rtag_etype,
    csr_learn_en,
    csr_aging_en,
    csr_aging_time,
    csr_sched_cell_reserve,
    csr_sched_desc_reserve
);

  parameter integer NUM_PORTS = 12;
  parameter integer NUM_CELLS = 8192;
  parameter integer FAST_PORT_BASE = 8;

  `include "wts_defs.vh"
  `include "wts_regs.vh"
  `include "wts_csr.vh"

  input wire clk;
  input wire rst_n;
  input wire s_axil_awvalid;
  output wire s_axil_awready;
  input wire [WTS_AXI_ADDR_W-1:0] s_axil_awaddr;
  // Protection attributes are ignored, every access is allowed
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [3-1:0] s_axil_awprot;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire s_axil_wvalid;
  output wire s_axil_wready;
  input wire [WTS_AXI_DATA_W-1:0] s_axil_wdata;
  input wire [4-1:0] s_axil_wstrb;
  output wire s_axil_bvalid;
  input wire s_axil_bready;
  output wire [2-1:0] s_axil_bresp;
  input wire s_axil_arvalid;
  output wire s_axil_arready;
  input wire [WTS_AXI_ADDR_W-1:0] s_axil_araddr;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [3-1:0] s_axil_arprot;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire s_axil_rvalid;
  input wire s_axil_rready;
  output wire [WTS_AXI_DATA_W-1:0] s_axil_rdata;
  output wire [2-1:0] s_axil_rresp;
  output wire irq;
  output wire csr_reg_valid;
  output wire csr_reg_write;
  output wire [WTS_AXI_ADDR_W-1:0] csr_reg_addr;
  output wire [WTS_AXI_DATA_W-1:0] csr_reg_wdata;
  output wire [WTS_REG_UNITS-1:0] csr_reg_sel;
  output wire csr_tbl_valid;
  output wire [WTS_TBL_ID_W-1:0] csr_tbl_id;
  output wire csr_tbl_slot_req;
  output wire [WTS_TBL_OP_W-1:0] csr_tbl_op;
  output wire [WTS_TBL_INDEX_W-1:0] csr_tbl_index;
  output wire [WTS_TBL_DATA_W-1:0] csr_tbl_wdata;
  input wire ptp_reg_ack;
  input wire [WTS_AXI_DATA_W-1:0] ptp_reg_rdata;
  input wire ptp_reg_err;
  input wire tx_reg_ack;
  input wire [WTS_AXI_DATA_W-1:0] tx_reg_rdata;
  input wire tx_reg_err;
  input wire tas_reg_ack;
  input wire [WTS_AXI_DATA_W-1:0] tas_reg_rdata;
  input wire tas_reg_err;
  input wire psfp_reg_ack;
  input wire [WTS_AXI_DATA_W-1:0] psfp_reg_rdata;
  input wire psfp_reg_err;
  input wire frer_reg_ack;
  input wire [WTS_AXI_DATA_W-1:0] frer_reg_rdata;
  input wire frer_reg_err;
  input wire prs_tbl_ack;
  input wire [WTS_TBL_DATA_W-1:0] prs_tbl_rdata;
  input wire [WTS_TBL_STATUS_W-1:0] prs_tbl_status;
  input wire fdb_tbl_ack;
  input wire [WTS_TBL_DATA_W-1:0] fdb_tbl_rdata;
  input wire [WTS_TBL_STATUS_W-1:0] fdb_tbl_status;
  input wire psfp_tbl_ack;
  input wire [WTS_TBL_DATA_W-1:0] psfp_tbl_rdata;
  input wire [WTS_TBL_STATUS_W-1:0] psfp_tbl_status;
  input wire frer_tbl_ack;
  input wire [WTS_TBL_DATA_W-1:0] frer_tbl_rdata;
  input wire [WTS_TBL_STATUS_W-1:0] frer_tbl_status;
  input wire tas_tbl_ack;
  input wire [WTS_TBL_DATA_W-1:0] tas_tbl_rdata;
  input wire [WTS_TBL_STATUS_W-1:0] tas_tbl_status;
  input wire rx_stat_valid;
  input wire [WTS_RXS_W-1:0] rx_stat;
  input wire tx_stat_valid;
  input wire [WTS_TXS_W-1:0] tx_stat;
  input wire bm_drop_valid;
  input wire [WTS_DROPS_W-1:0] bm_drop;
  input wire psfp_stat_valid;
  input wire [WTS_PSFPS_W-1:0] psfp_stat;
  input wire frer_stat_valid;
  input wire [WTS_FRERS_W-1:0] frer_stat;
  input wire fdb_learn_fail;
  input wire tas_overrun_valid;
  input wire [WTS_PORT_W-1:0] tas_overrun_port;
  input wire [WTS_TC_W-1:0] tas_overrun_class;
  input wire [2-1:0] ptp_irq_capture;
  input wire ptp_irq_pps;
  input wire tas_irq_change;
  input wire tas_irq_error;
  input wire psfp_irq_blocked;
  input wire frer_irq_latent;
  input wire tx_irq_two_step;
  input wire prs_init_done;
  input wire fdb_init_done;
  input wire psfp_init_done;
  input wire frer_init_done;
  input wire bm_init_done;
  input wire qm_init_done;
  input wire tas_init_done;
  input wire [NUM_PORTS-1:0] tx_port_quiesced;
  input wire [NUM_PORTS-1:0] bm_port_flushed;
  input wire [NUM_PORTS-1:0] pre_active;
  input wire [NUM_PORTS * WTS_VERIFY_W-1:0] mac_verify_status;
  input wire [14-1:0] bm_free_count;
  input wire [14-1:0] bm_used_count;
  input wire [14-1:0] bm_inflight_count;
  output wire csr_init_done;
  output wire [NUM_PORTS-1:0] csr_port_rst_req;
  output wire [NUM_PORTS-1:0] csr_port_rst;
  output wire [NUM_PORTS-1:0] csr_port_rx_en;
  output wire [NUM_PORTS-1:0] csr_port_tx_en;
  output wire [NUM_PORTS-1:0] csr_port_ct_mode;
  output wire [NUM_PORTS-1:0] csr_port_preempt_en;
  output wire [NUM_PORTS-1:0] csr_port_one_step;
  output wire [NUM_PORTS-1:0] csr_port_stag;
  output wire [NUM_PORTS-1:0] csr_port_learn_en;
  output wire [NUM_PORTS-1:0] csr_port_ingress_filter;
  output wire [NUM_PORTS * WTS_SPEED_W-1:0] csr_port_speed;
  output wire [NUM_PORTS * WTS_VID_W-1:0] csr_port_pvid;
  output wire [NUM_PORTS * WTS_PCP_W-1:0] csr_port_default_pcp;
  output wire [NUM_PORTS * WTS_LEN_W-1:0] csr_port_max_len;
  output wire [NUM_PORTS * 24-1:0] csr_port_pcp_map;
  output wire [NUM_PORTS * 32-1:0] csr_port_tx_latency;
  output wire [NUM_PORTS * 32-1:0] csr_port_rx_latency;
  output wire [NUM_PORTS * WTS_NUM_TC-1:0] csr_port_sched_tc;
  output wire [NUM_PORTS * 14-1:0] csr_port_cell_limit;
  output wire [NUM_PORTS * 14-1:0] csr_port_desc_limit;
  output wire [NUM_PORTS * WTS_NUM_TC-1:0] csr_port_preempt_class;
  output wire [NUM_PORTS * 16-1:0] csr_port_hold_advance;
  output wire [NUM_PORTS * 16-1:0] csr_port_release_advance;
  output wire [NUM_PORTS * WTS_NUM_TC * WTS_LEN_W-1:0] csr_class_max_sdu;
  output wire [NUM_PORTS * WTS_NUM_TC * 14-1:0] csr_class_cell_limit;
  output wire [NUM_PORTS * WTS_NUM_TC * 14-1:0] csr_class_desc_limit;
  output wire [NUM_PORTS * WTS_NUM_TC * 32-1:0] csr_class_idle_slope;
  output wire [WTS_ETYPE_W-1:0] csr_rtag_etype;
  output wire csr_learn_en;
  output wire csr_aging_en;
  output wire [32-1:0] csr_aging_time;
  output wire [14-1:0] csr_sched_cell_reserve;
  output wire [14-1:0] csr_sched_desc_reserve;

  localparam integer UNIT_INITS = 7;

  wire access_valid;
  wire access_done;
  wire [WTS_AXI_DATA_W-1:0] access_rdata;
  wire access_err;
  wire access_write;
  wire [WTS_AXI_ADDR_W-1:0] access_addr;
  wire [WTS_AXI_DATA_W-1:0] access_wdata;
  wire [4-1:0] access_wstrb;
  wire regs_done;
  wire [WTS_AXI_DATA_W-1:0] regs_rdata;
  wire regs_err;
  wire table_done;
  wire [WTS_AXI_DATA_W-1:0] table_rdata;
  wire table_err;
  wire bus_done;
  wire [WTS_AXI_DATA_W-1:0] bus_rdata;
  wire bus_err;
  wire stat_done;
  wire [WTS_AXI_DATA_W-1:0] stat_rdata;
  wire stat_err;
  wire stat_init_done;
  wire table_irq;
  reg none_done;

  // Merge the answers, exactly one target answers at a time
  assign access_done = regs_done || table_done || bus_done || stat_done || none_done;
  assign access_rdata = ({WTS_AXI_DATA_W{regs_done}} & regs_rdata) |
      ({WTS_AXI_DATA_W{table_done}} & table_rdata) | ({WTS_AXI_DATA_W{bus_done}} & bus_rdata) |
      ({WTS_AXI_DATA_W{stat_done}} & stat_rdata);
  assign access_err = (regs_done && regs_err) || (table_done && table_err) ||
      (bus_done && bus_err) || (stat_done && stat_err) || none_done;

  // AXI4-Lite front end
  wts_csr_axil u_axil (
      .clk(clk),
      .rst_n(rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr(s_axil_awaddr),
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
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .access_valid(access_valid),
      .access_write(access_write),
      .access_addr(access_addr),
      .access_wdata(access_wdata),
      .access_wstrb(access_wstrb),
      .access_done(access_done),
      .access_rdata(access_rdata),
      .access_err(access_err)
  );

  // Route the access to its target
  wire [7:0] addr_page = access_addr[19:12];
  wire [3:0] addr_window = access_addr[19:16];
  wire addr_aligned = (access_addr[1:0] == 2'b00);
  wire full_strobe = !access_write || (access_wstrb == 4'hF);
  reg [WTS_CSR_TARGETS-1:0] target;
  reg [WTS_REG_UNITS-1:0] bus_unit;

  always @(*) begin
    target   = {WTS_CSR_TARGETS{1'b0}};
    bus_unit = {WTS_REG_UNITS{1'b0}};
    if (addr_page == WTS_WIN_GLOBAL[19:12]) begin
      if (access_addr[11:3] == WTS_REG_LEARN_FAIL_LO[11:3]) begin
        target[WTS_CSR_TARGET_STAT] = 1'b1;
      end else begin
        target[WTS_CSR_TARGET_REGS] = 1'b1;
      end
    end else if (addr_page == WTS_WIN_TABLE[19:12]) begin
      target[WTS_CSR_TARGET_TABLE] = 1'b1;
    end else if (addr_page == WTS_WIN_PTP[19:12]) begin
      bus_unit[WTS_REG_SEL_PTP] = 1'b1;
    end else if (addr_page == WTS_WIN_TX[19:12]) begin
      bus_unit[WTS_REG_SEL_TX] = 1'b1;
    end else if (addr_window == WTS_WIN_GLOBAL[19:16]) begin
      target[WTS_CSR_TARGET_REGS] = 1'b1;
    end else if (addr_window == WTS_WIN_TAS[19:16]) begin
      bus_unit[WTS_REG_SEL_TAS] = 1'b1;
    end else if (addr_window == WTS_WIN_PSFP[19:16]) begin
      bus_unit[WTS_REG_SEL_PSFP] = 1'b1;
    end else if (addr_window == WTS_WIN_FRER[19:16]) begin
      bus_unit[WTS_REG_SEL_FRER] = 1'b1;
    end else if (addr_window[3:2] == WTS_WIN_STAT_PORT[19:18]) begin
      target[WTS_CSR_TARGET_STAT] = 1'b1;
    end
    if (bus_unit != {WTS_REG_UNITS{1'b0}}) begin
      target[WTS_CSR_TARGET_BUS] = 1'b1;
    end

    // Unaligned addresses and partial writes to unit windows answer SLVERR
    if (!addr_aligned || (target[WTS_CSR_TARGET_BUS] && !full_strobe)) begin
      target = {WTS_CSR_TARGETS{1'b0}};
    end
    if (target == {WTS_CSR_TARGETS{1'b0}}) begin
      target[WTS_CSR_TARGET_NONE] = 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      none_done <= 1'b0;
    end else begin
      none_done <= access_valid && target[WTS_CSR_TARGET_NONE];
    end
  end

  // Plain registers, interrupts and port resets
  wire [WTS_NUM_IRQ-1:0] irq_event;

  assign irq_event[WTS_IRQ_TABLE_DONE] = table_irq;
  assign irq_event[WTS_IRQ_PTP_CAPTURE0] = ptp_irq_capture[0];
  assign irq_event[WTS_IRQ_PTP_CAPTURE1] = ptp_irq_capture[1];
  assign irq_event[WTS_IRQ_PTP_PPS] = ptp_irq_pps;
  assign irq_event[WTS_IRQ_TAS_CHANGE] = tas_irq_change;
  assign irq_event[WTS_IRQ_TAS_ERROR] = tas_irq_error;
  assign irq_event[WTS_IRQ_PSFP_BLOCKED] = psfp_irq_blocked;
  assign irq_event[WTS_IRQ_FRER_LATENT] = frer_irq_latent;
  assign irq_event[WTS_IRQ_TWO_STEP] = tx_irq_two_step;
  assign irq_event[WTS_IRQ_LEARN_FAIL] = fdb_learn_fail;
  assign irq_event[WTS_IRQ_PORT_RESET_DONE] = 1'b0;

  wire [UNIT_INITS-1:0] unit_init_done = {
    tas_init_done,
    qm_init_done,
    bm_init_done,
    frer_init_done,
    psfp_init_done,
    prs_init_done,
    fdb_init_done
  };

  wts_csr_regs #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_CELLS(NUM_CELLS),
      .FAST_PORT_BASE(FAST_PORT_BASE)
  ) u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .access_valid(access_valid && target[WTS_CSR_TARGET_REGS]),
      .access_write(access_write),
      .access_addr(access_addr),
      .access_wdata(access_wdata),
      .access_wstrb(access_wstrb),
      .access_done(regs_done),
      .access_rdata(regs_rdata),
      .access_err(regs_err),
      .irq_event(irq_event),
      .irq(irq),
      .unit_init_done(unit_init_done),
      .stat_init_done(stat_init_done),
      .tx_port_quiesced(tx_port_quiesced),
      .bm_port_flushed(bm_port_flushed),
      .pre_active(pre_active),
      .mac_verify_status(mac_verify_status),
      .bm_free_count(bm_free_count),
      .bm_used_count(bm_used_count),
      .bm_inflight_count(bm_inflight_count),
      .csr_init_done(csr_init_done),
      .csr_port_rst_req(csr_port_rst_req),
      .csr_port_rst(csr_port_rst),
      .csr_port_rx_en(csr_port_rx_en),
      .csr_port_tx_en(csr_port_tx_en),
      .csr_port_ct_mode(csr_port_ct_mode),
      .csr_port_preempt_en(csr_port_preempt_en),
      .csr_port_one_step(csr_port_one_step),
      .csr_port_stag(csr_port_stag),
      .csr_port_learn_en(csr_port_learn_en),
      .csr_port_ingress_filter(csr_port_ingress_filter),
      .csr_port_speed(csr_port_speed),
      .csr_port_pvid(csr_port_pvid),
      .csr_port_default_pcp(csr_port_default_pcp),
      .csr_port_max_len(csr_port_max_len),
      .csr_port_pcp_map(csr_port_pcp_map),
      .csr_port_tx_latency(csr_port_tx_latency),
      .csr_port_rx_latency(csr_port_rx_latency),
      .csr_port_sched_tc(csr_port_sched_tc),
      .csr_port_cell_limit(csr_port_cell_limit),
      .csr_port_desc_limit(csr_port_desc_limit),
      .csr_port_preempt_class(csr_port_preempt_class),
      .csr_port_hold_advance(csr_port_hold_advance),
      .csr_port_release_advance(csr_port_release_advance),
      .csr_class_max_sdu(csr_class_max_sdu),
      .csr_class_cell_limit(csr_class_cell_limit),
      .csr_class_desc_limit(csr_class_desc_limit),
      .csr_class_idle_slope(csr_class_idle_slope),
      .csr_rtag_etype(csr_rtag_etype),
      .csr_learn_en(csr_learn_en),
      .csr_aging_en(csr_aging_en),
      .csr_aging_time(csr_aging_time),
      .csr_sched_cell_reserve(csr_sched_cell_reserve),
      .csr_sched_desc_reserve(csr_sched_desc_reserve)
  );

  // Table access
  wts_csr_tbl u_tbl (
      .clk(clk),
      .rst_n(rst_n),
      .access_valid(access_valid && target[WTS_CSR_TARGET_TABLE]),
      .access_write(access_write),
      .access_addr(access_addr[11:0]),
      .access_wdata(access_wdata),
      .access_wstrb(access_wstrb),
      .access_done(table_done),
      .access_rdata(table_rdata),
      .access_err(table_err),
      .owner_init_done({
        tas_init_done, frer_init_done, psfp_init_done, prs_init_done, fdb_init_done
      }),
      .owner_ack({tas_tbl_ack, frer_tbl_ack, psfp_tbl_ack, prs_tbl_ack, fdb_tbl_ack}),
      .owner_rdata({tas_tbl_rdata, frer_tbl_rdata, psfp_tbl_rdata, prs_tbl_rdata, fdb_tbl_rdata}),
      .owner_status({
        tas_tbl_status, frer_tbl_status, psfp_tbl_status, prs_tbl_status, fdb_tbl_status
      }),
      .table_done(table_irq),
      .csr_tbl_valid(csr_tbl_valid),
      .csr_tbl_id(csr_tbl_id),
      .csr_tbl_slot_req(csr_tbl_slot_req),
      .csr_tbl_op(csr_tbl_op),
      .csr_tbl_index(csr_tbl_index),
      .csr_tbl_wdata(csr_tbl_wdata)
  );

  // Unit windows
  wts_csr_bus u_bus (
      .clk(clk),
      .rst_n(rst_n),
      .access_valid(access_valid && target[WTS_CSR_TARGET_BUS]),
      .access_write(access_write),
      .access_addr(access_addr),
      .access_wdata(access_wdata),
      .access_unit(bus_unit),
      .access_done(bus_done),
      .access_rdata(bus_rdata),
      .access_err(bus_err),
      .csr_reg_valid(csr_reg_valid),
      .csr_reg_write(csr_reg_write),
      .csr_reg_addr(csr_reg_addr),
      .csr_reg_wdata(csr_reg_wdata),
      .csr_reg_sel(csr_reg_sel),
      .unit_ack({frer_reg_ack, psfp_reg_ack, tas_reg_ack, tx_reg_ack, ptp_reg_ack}),
      .unit_rdata({frer_reg_rdata, psfp_reg_rdata, tas_reg_rdata, tx_reg_rdata, ptp_reg_rdata}),
      .unit_err({frer_reg_err, psfp_reg_err, tas_reg_err, tx_reg_err, ptp_reg_err})
  );

  // Statistics
  wts_csr_stat #(
      .NUM_PORTS(NUM_PORTS)
  ) u_stat (
      .clk(clk),
      .rst_n(rst_n),
      .access_valid(access_valid && target[WTS_CSR_TARGET_STAT]),
      .access_write(access_write),
      .access_addr(access_addr),
      .access_done(stat_done),
      .access_rdata(stat_rdata),
      .access_err(stat_err),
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
      .stat_init_done(stat_init_done)
  );

endmodule

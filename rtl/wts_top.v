// Winterthur-TSN switch top

module wts_top (
    clk,
    rst_n,
    rx_e_tvalid,
    rx_e_tready,
    rx_e_tdata,
    rx_e_tkeep,
    rx_e_tlast,
    rx_e_tuser,
    rx_e_sof,
    rx_e_sof_offset,
    rx_p_tvalid,
    rx_p_tready,
    rx_p_tdata,
    rx_p_tkeep,
    rx_p_tlast,
    rx_p_tuser,
    rx_p_sof,
    rx_p_sof_offset,
    tx_e_tvalid,
    tx_e_tready,
    tx_e_tdata,
    tx_e_tkeep,
    tx_e_tlast,
    tx_e_tuser,
    tx_e_sof,
    tx_e_sof_offset,
    tx_p_tvalid,
    tx_p_tready,
    tx_p_tdata,
    tx_p_tkeep,
    tx_p_tlast,
    tx_p_tuser,
    tx_p_sof,
    tx_p_sof_offset,
    mac_hold_req,
    mac_verify_status,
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
    ptp_capture_in,
    ptp_pps_out,
    ptp_time_out,
    gate_state
);

  parameter integer NUM_PORTS = 12;
  parameter integer NUM_CELLS = 8192;
  parameter integer FAST_PORT_BASE = 8;

  `include "wts_defs.vh"
  `include "wts_regs.vh"

  input wire clk;
  input wire rst_n;
  input wire [NUM_PORTS-1:0] rx_e_tvalid;
  output wire [NUM_PORTS-1:0] rx_e_tready;
  input wire [NUM_PORTS * WTS_WORD_DATA_W-1:0] rx_e_tdata;
  input wire [NUM_PORTS * WTS_WORD_KEEP_W-1:0] rx_e_tkeep;
  input wire [NUM_PORTS-1:0] rx_e_tlast;
  input wire [NUM_PORTS-1:0] rx_e_tuser;
  input wire [NUM_PORTS-1:0] rx_e_sof;
  input wire [NUM_PORTS * WTS_SUBCYCLE_W-1:0] rx_e_sof_offset;
  input wire [NUM_PORTS-1:0] rx_p_tvalid;
  output wire [NUM_PORTS-1:0] rx_p_tready;
  input wire [NUM_PORTS * WTS_WORD_DATA_W-1:0] rx_p_tdata;
  input wire [NUM_PORTS * WTS_WORD_KEEP_W-1:0] rx_p_tkeep;
  input wire [NUM_PORTS-1:0] rx_p_tlast;
  input wire [NUM_PORTS-1:0] rx_p_tuser;
  input wire [NUM_PORTS-1:0] rx_p_sof;
  input wire [NUM_PORTS * WTS_SUBCYCLE_W-1:0] rx_p_sof_offset;
  output wire [NUM_PORTS-1:0] tx_e_tvalid;
  input wire [NUM_PORTS-1:0] tx_e_tready;
  output wire [NUM_PORTS * WTS_WORD_DATA_W-1:0] tx_e_tdata;
  output wire [NUM_PORTS * WTS_WORD_KEEP_W-1:0] tx_e_tkeep;
  output wire [NUM_PORTS-1:0] tx_e_tlast;
  output wire [NUM_PORTS-1:0] tx_e_tuser;
  input wire [NUM_PORTS-1:0] tx_e_sof;
  input wire [NUM_PORTS * WTS_SUBCYCLE_W-1:0] tx_e_sof_offset;
  output wire [NUM_PORTS-1:0] tx_p_tvalid;
  input wire [NUM_PORTS-1:0] tx_p_tready;
  output wire [NUM_PORTS * WTS_WORD_DATA_W-1:0] tx_p_tdata;
  output wire [NUM_PORTS * WTS_WORD_KEEP_W-1:0] tx_p_tkeep;
  output wire [NUM_PORTS-1:0] tx_p_tlast;
  output wire [NUM_PORTS-1:0] tx_p_tuser;
  input wire [NUM_PORTS-1:0] tx_p_sof;
  input wire [NUM_PORTS * WTS_SUBCYCLE_W-1:0] tx_p_sof_offset;
  output wire [NUM_PORTS-1:0] mac_hold_req;
  input wire [NUM_PORTS * WTS_VERIFY_W-1:0] mac_verify_status;
  input wire s_axil_awvalid;
  output wire s_axil_awready;
  input wire [WTS_AXI_ADDR_W-1:0] s_axil_awaddr;
  input wire [3-1:0] s_axil_awprot;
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
  input wire [3-1:0] s_axil_arprot;
  output wire s_axil_rvalid;
  input wire s_axil_rready;
  output wire [WTS_AXI_DATA_W-1:0] s_axil_rdata;
  output wire [2-1:0] s_axil_rresp;
  output wire irq;
  input wire [2-1:0] ptp_capture_in;
  output wire ptp_pps_out;
  output wire [WTS_TIME_W-1:0] ptp_time_out;
  output wire [NUM_PORTS * WTS_NUM_TC-1:0] gate_state;

  // unit outputs
  // ptp
  wire ptp_reg_ack;
  wire [WTS_AXI_DATA_W-1:0] ptp_reg_rdata;
  wire ptp_reg_err;
  wire [WTS_TIME_W-1:0] ptp_time;
  wire [WTS_TIME_W-1:0] ptp_lead_time;
  wire [WTS_RESID_W-1:0] ptp_resid;
  wire [WTS_RESID_W-1:0] ptp_resid_lead;
  wire [WTS_ADDEND_W-1:0] ptp_addend;
  wire ptp_step;
  wire ptp_lead_step;
  wire [2-1:0] ptp_irq_capture;
  wire ptp_irq_pps;
  // rx
  wire rx_beat_valid;
  wire [WTS_BEAT_W-1:0] rx_beat;
  wire rx_hdr_valid;
  wire [WTS_HDR_W-1:0] rx_hdr;
  wire rx_end_valid;
  wire [WTS_END_W-1:0] rx_end;
  wire rx_slot_first;
  wire rx_stat_valid;
  wire [WTS_RXS_W-1:0] rx_stat;
  // prs
  wire prs_ph_valid;
  wire [WTS_PH_W-1:0] prs_ph;
  wire prs_end_valid;
  wire [WTS_END_W-1:0] prs_end;
  wire prs_tbl_ack;
  wire [WTS_TBL_DATA_W-1:0] prs_tbl_rdata;
  wire [WTS_TBL_STATUS_W-1:0] prs_tbl_status;
  wire prs_init_done;
  // fdb
  wire fdb_fr_valid;
  wire [WTS_FR_W-1:0] fdb_fr;
  wire fdb_tbl_ack;
  wire [WTS_TBL_DATA_W-1:0] fdb_tbl_rdata;
  wire [WTS_TBL_STATUS_W-1:0] fdb_tbl_status;
  wire fdb_init_done;
  wire fdb_learn_fail;
  // psfp
  wire psfp_reg_ack;
  wire [WTS_AXI_DATA_W-1:0] psfp_reg_rdata;
  wire psfp_reg_err;
  wire psfp_tbl_ack;
  wire [WTS_TBL_DATA_W-1:0] psfp_tbl_rdata;
  wire [WTS_TBL_STATUS_W-1:0] psfp_tbl_status;
  wire psfp_sf_valid;
  wire [WTS_SF_W-1:0] psfp_sf;
  wire psfp_end_valid;
  wire [WTS_END_W-1:0] psfp_end;
  wire psfp_stat_valid;
  wire [WTS_PSFPS_W-1:0] psfp_stat;
  wire psfp_init_done;
  wire psfp_irq_blocked;
  // frer
  wire frer_reg_ack;
  wire [WTS_AXI_DATA_W-1:0] frer_reg_rdata;
  wire frer_reg_err;
  wire frer_tbl_ack;
  wire [WTS_TBL_DATA_W-1:0] frer_tbl_rdata;
  wire [WTS_TBL_STATUS_W-1:0] frer_tbl_status;
  wire frer_dec_valid;
  wire [WTS_DEC_W-1:0] frer_dec;
  wire frer_end_valid;
  wire [WTS_END_W-1:0] frer_end;
  wire frer_stat_valid;
  wire [WTS_FRERS_W-1:0] frer_stat;
  wire frer_init_done;
  wire frer_irq_latent;
  // bm
  wire bm_enq_valid;
  wire [WTS_DESC_W-1:0] bm_enq_desc;
  wire bm_rd_valid;
  wire [WTS_RD_W-1:0] bm_rd;
  wire [2 * NUM_PORTS-1:0] bm_rd_mask;
  wire [2 * NUM_PORTS-1:0] bm_rd_ctx_free;
  wire [2 * NUM_PORTS-1:0] bm_pf_hold;
  wire [2 * NUM_PORTS-1:0] bm_pf_discard;
  wire [NUM_PORTS-1:0] bm_pf_busy;
  wire bm_drop_valid;
  wire [WTS_DROPS_W-1:0] bm_drop;
  wire bm_init_done;
  wire [NUM_PORTS-1:0] bm_port_flushed;
  wire [14-1:0] bm_free_count;
  wire [14-1:0] bm_used_count;
  wire [14-1:0] bm_inflight_count;
  // qm
  wire qm_deq_valid;
  wire [WTS_STREAM_W-1:0] qm_deq_stream;
  wire qm_deq_drop;
  wire [WTS_DESC_W-1:0] qm_deq_desc;
  wire [2 * NUM_PORTS-1:0] qm_deq_grant;
  wire [NUM_PORTS * WTS_NUM_TC-1:0] qm_head_valid;
  wire [NUM_PORTS * WTS_NUM_TC * WTS_LEN_W-1:0] qm_head_len;
  wire [NUM_PORTS * WTS_NUM_TC-1:0] qm_head_ct;
  wire [NUM_PORTS * WTS_NUM_TC-1:0] qm_queue_busy;
  wire qm_pf_valid;
  wire [WTS_DESC_W-1:0] qm_pf_desc;
  wire qm_init_done;
  // tas
  wire tas_reg_ack;
  wire [WTS_AXI_DATA_W-1:0] tas_reg_rdata;
  wire tas_reg_err;
  wire tas_tbl_ack;
  wire [WTS_TBL_DATA_W-1:0] tas_tbl_rdata;
  wire [WTS_TBL_STATUS_W-1:0] tas_tbl_status;
  wire [2 * NUM_PORTS-1:0] tas_deq_req;
  wire [2 * NUM_PORTS * WTS_TC_W-1:0] tas_deq_tc;
  wire [2 * NUM_PORTS-1:0] tas_deq_drop;
  wire [NUM_PORTS * WTS_NUM_TC-1:0] tas_gate_state;
  wire [NUM_PORTS-1:0] tas_gate_hold;
  wire [NUM_PORTS-1:0] tas_pf_valid;
  wire [NUM_PORTS * WTS_TC_W-1:0] tas_pf_tc;
  wire [NUM_PORTS-1:0] tas_pf_release;
  wire tas_init_done;
  wire tas_irq_change;
  wire tas_irq_error;
  wire tas_overrun_valid;
  wire [WTS_PORT_W-1:0] tas_overrun_port;
  wire [WTS_TC_W-1:0] tas_overrun_class;
  // pre
  wire [NUM_PORTS * WTS_NUM_TC-1:0] pre_tc_pmac;
  wire [NUM_PORTS-1:0] pre_active;
  // tx
  wire tx_reg_ack;
  wire [WTS_AXI_DATA_W-1:0] tx_reg_rdata;
  wire tx_reg_err;
  wire [2 * NUM_PORTS-1:0] tx_credit;
  wire [2 * NUM_PORTS-1:0] tx_stream_busy;
  wire [2 * NUM_PORTS-1:0] tx_frame_start;
  wire [2 * NUM_PORTS-1:0] tas_start_ok;
  wire [NUM_PORTS-1:0] tas_start_drop;
  wire [NUM_PORTS-1:0] tx_frame_drop;
  wire [NUM_PORTS-1:0] tx_port_quiesced;
  wire tx_stat_valid;
  wire [WTS_TXS_W-1:0] tx_stat;
  wire tx_irq_two_step;
  // csr
  wire csr_reg_valid;
  wire csr_reg_write;
  wire [WTS_AXI_ADDR_W-1:0] csr_reg_addr;
  wire [WTS_AXI_DATA_W-1:0] csr_reg_wdata;
  wire [WTS_REG_UNITS-1:0] csr_reg_sel;
  wire csr_tbl_valid;
  wire [WTS_TBL_ID_W-1:0] csr_tbl_id;
  wire csr_tbl_slot_req;
  wire [WTS_TBL_OP_W-1:0] csr_tbl_op;
  wire [WTS_TBL_INDEX_W-1:0] csr_tbl_index;
  wire [WTS_TBL_DATA_W-1:0] csr_tbl_wdata;
  wire csr_init_done;
  wire [NUM_PORTS-1:0] csr_port_rst_req;
  wire [NUM_PORTS-1:0] csr_port_rst;
  wire [NUM_PORTS-1:0] csr_port_rx_en;
  wire [NUM_PORTS-1:0] csr_port_tx_en;
  wire [NUM_PORTS-1:0] csr_port_ct_mode;
  wire [NUM_PORTS-1:0] csr_port_preempt_en;
  wire [NUM_PORTS-1:0] csr_port_one_step;
  wire [NUM_PORTS-1:0] csr_port_stag;
  wire [NUM_PORTS-1:0] csr_port_learn_en;
  wire [NUM_PORTS-1:0] csr_port_ingress_filter;
  wire [NUM_PORTS * WTS_SPEED_W-1:0] csr_port_speed;
  wire [NUM_PORTS * WTS_VID_W-1:0] csr_port_pvid;
  wire [NUM_PORTS * WTS_PCP_W-1:0] csr_port_default_pcp;
  wire [NUM_PORTS * WTS_LEN_W-1:0] csr_port_max_len;
  wire [NUM_PORTS * 24-1:0] csr_port_pcp_map;
  wire [NUM_PORTS * 32-1:0] csr_port_tx_latency;
  wire [NUM_PORTS * 32-1:0] csr_port_rx_latency;
  wire [NUM_PORTS * WTS_NUM_TC-1:0] csr_port_sched_tc;
  wire [NUM_PORTS * 14-1:0] csr_port_cell_limit;
  wire [NUM_PORTS * 14-1:0] csr_port_desc_limit;
  wire [NUM_PORTS * WTS_NUM_TC-1:0] csr_port_preempt_class;
  wire [NUM_PORTS * 16-1:0] csr_port_hold_advance;
  wire [NUM_PORTS * 16-1:0] csr_port_release_advance;
  wire [NUM_PORTS * WTS_NUM_TC * WTS_LEN_W-1:0] csr_class_max_sdu;
  wire [NUM_PORTS * WTS_NUM_TC * 14-1:0] csr_class_cell_limit;
  wire [NUM_PORTS * WTS_NUM_TC * 14-1:0] csr_class_desc_limit;
  wire [NUM_PORTS * WTS_NUM_TC * 32-1:0] csr_class_idle_slope;
  wire [WTS_ETYPE_W-1:0] csr_rtag_etype;
  wire csr_learn_en;
  wire csr_aging_en;
  wire [32-1:0] csr_aging_time;
  wire [14-1:0] csr_sched_cell_reserve;
  wire [14-1:0] csr_sched_desc_reserve;

  // time and gate outputs
  assign ptp_time_out = ptp_time;
  assign gate_state   = tas_gate_state;

  // ptp
  wts_ptp u_ptp (
      .clk(clk),
      .rst_n(rst_n),
      .csr_reg_valid(csr_reg_valid),
      .csr_reg_write(csr_reg_write),
      .csr_reg_addr(csr_reg_addr),
      .csr_reg_wdata(csr_reg_wdata),
      .csr_reg_sel(csr_reg_sel[WTS_REG_SEL_PTP]),
      .ptp_capture_in(ptp_capture_in),
      .ptp_reg_ack(ptp_reg_ack),
      .ptp_reg_rdata(ptp_reg_rdata),
      .ptp_reg_err(ptp_reg_err),
      .ptp_time(ptp_time),
      .ptp_lead_time(ptp_lead_time),
      .ptp_resid(ptp_resid),
      .ptp_resid_lead(ptp_resid_lead),
      .ptp_addend(ptp_addend),
      .ptp_step(ptp_step),
      .ptp_lead_step(ptp_lead_step),
      .ptp_pps_out(ptp_pps_out),
      .ptp_irq_capture(ptp_irq_capture),
      .ptp_irq_pps(ptp_irq_pps)
  );

  // rx
  wts_rx #(
      .NUM_PORTS(NUM_PORTS)
  ) u_rx (
      .clk(clk),
      .rst_n(rst_n),
      .rx_e_tvalid(rx_e_tvalid),
      .rx_e_tready(rx_e_tready),
      .rx_e_tdata(rx_e_tdata),
      .rx_e_tkeep(rx_e_tkeep),
      .rx_e_tlast(rx_e_tlast),
      .rx_e_tuser(rx_e_tuser),
      .rx_e_sof(rx_e_sof),
      .rx_e_sof_offset(rx_e_sof_offset),
      .rx_p_tvalid(rx_p_tvalid),
      .rx_p_tready(rx_p_tready),
      .rx_p_tdata(rx_p_tdata),
      .rx_p_tkeep(rx_p_tkeep),
      .rx_p_tlast(rx_p_tlast),
      .rx_p_tuser(rx_p_tuser),
      .rx_p_sof(rx_p_sof),
      .rx_p_sof_offset(rx_p_sof_offset),
      .ptp_time(ptp_time),
      .ptp_resid(ptp_resid),
      .ptp_addend(ptp_addend),
      .csr_init_done(csr_init_done),
      .csr_tbl_slot_req(csr_tbl_slot_req),
      .csr_port_rx_en(csr_port_rx_en),
      .csr_port_rst(csr_port_rst),
      .csr_port_max_len(csr_port_max_len),
      .csr_port_rx_latency(csr_port_rx_latency),
      .rx_beat_valid(rx_beat_valid),
      .rx_beat(rx_beat),
      .rx_hdr_valid(rx_hdr_valid),
      .rx_hdr(rx_hdr),
      .rx_end_valid(rx_end_valid),
      .rx_end(rx_end),
      .rx_slot_first(rx_slot_first),
      .rx_stat_valid(rx_stat_valid),
      .rx_stat(rx_stat)
  );

  // prs
  wts_prs #(
      .NUM_PORTS(NUM_PORTS)
  ) u_prs (
      .clk(clk),
      .rst_n(rst_n),
      .rx_hdr_valid(rx_hdr_valid),
      .rx_hdr(rx_hdr),
      .rx_end_valid(rx_end_valid),
      .rx_end(rx_end),
      .rx_slot_first(rx_slot_first),
      .csr_port_stag(csr_port_stag),
      .csr_port_pvid(csr_port_pvid),
      .csr_port_default_pcp(csr_port_default_pcp),
      .csr_rtag_etype(csr_rtag_etype),
      .csr_tbl_valid(csr_tbl_valid),
      .csr_tbl_id(csr_tbl_id),
      .csr_tbl_op(csr_tbl_op),
      .csr_tbl_index(csr_tbl_index),
      .csr_tbl_wdata(csr_tbl_wdata),
      .prs_ph_valid(prs_ph_valid),
      .prs_ph(prs_ph),
      .prs_end_valid(prs_end_valid),
      .prs_end(prs_end),
      .prs_tbl_ack(prs_tbl_ack),
      .prs_tbl_rdata(prs_tbl_rdata),
      .prs_tbl_status(prs_tbl_status),
      .prs_init_done(prs_init_done)
  );

  // fdb
  wts_fdb #(
      .NUM_PORTS(NUM_PORTS)
  ) u_fdb (
      .clk(clk),
      .rst_n(rst_n),
      .prs_ph_valid(prs_ph_valid),
      .prs_ph(prs_ph),
      .rx_slot_first(rx_slot_first),
      .csr_port_learn_en(csr_port_learn_en),
      .csr_port_ingress_filter(csr_port_ingress_filter),
      .csr_learn_en(csr_learn_en),
      .csr_aging_en(csr_aging_en),
      .csr_aging_time(csr_aging_time),
      .csr_tbl_valid(csr_tbl_valid),
      .csr_tbl_id(csr_tbl_id),
      .csr_tbl_op(csr_tbl_op),
      .csr_tbl_index(csr_tbl_index),
      .csr_tbl_wdata(csr_tbl_wdata),
      .fdb_fr_valid(fdb_fr_valid),
      .fdb_fr(fdb_fr),
      .fdb_tbl_ack(fdb_tbl_ack),
      .fdb_tbl_rdata(fdb_tbl_rdata),
      .fdb_tbl_status(fdb_tbl_status),
      .fdb_init_done(fdb_init_done),
      .fdb_learn_fail(fdb_learn_fail)
  );

  // psfp
  wts_psfp #(
      .NUM_PORTS(NUM_PORTS)
  ) u_psfp (
      .clk(clk),
      .rst_n(rst_n),
      .csr_reg_valid(csr_reg_valid),
      .csr_reg_write(csr_reg_write),
      .csr_reg_addr(csr_reg_addr),
      .csr_reg_wdata(csr_reg_wdata),
      .csr_reg_sel(csr_reg_sel[WTS_REG_SEL_PSFP]),
      .csr_tbl_valid(csr_tbl_valid),
      .csr_tbl_id(csr_tbl_id),
      .csr_tbl_op(csr_tbl_op),
      .csr_tbl_index(csr_tbl_index),
      .csr_tbl_wdata(csr_tbl_wdata),
      .prs_ph_valid(prs_ph_valid),
      .prs_ph(prs_ph),
      .prs_end_valid(prs_end_valid),
      .prs_end(prs_end),
      .rx_slot_first(rx_slot_first),
      .ptp_time(ptp_time),
      .ptp_lead_time(ptp_lead_time),
      .ptp_lead_step(ptp_lead_step),
      .psfp_reg_ack(psfp_reg_ack),
      .psfp_reg_rdata(psfp_reg_rdata),
      .psfp_reg_err(psfp_reg_err),
      .psfp_tbl_ack(psfp_tbl_ack),
      .psfp_tbl_rdata(psfp_tbl_rdata),
      .psfp_tbl_status(psfp_tbl_status),
      .psfp_sf_valid(psfp_sf_valid),
      .psfp_sf(psfp_sf),
      .psfp_end_valid(psfp_end_valid),
      .psfp_end(psfp_end),
      .psfp_stat_valid(psfp_stat_valid),
      .psfp_stat(psfp_stat),
      .psfp_init_done(psfp_init_done),
      .psfp_irq_blocked(psfp_irq_blocked)
  );

  // frer
  wts_frer #(
      .NUM_PORTS(NUM_PORTS)
  ) u_frer (
      .clk(clk),
      .rst_n(rst_n),
      .csr_reg_valid(csr_reg_valid),
      .csr_reg_write(csr_reg_write),
      .csr_reg_addr(csr_reg_addr),
      .csr_reg_wdata(csr_reg_wdata),
      .csr_reg_sel(csr_reg_sel[WTS_REG_SEL_FRER]),
      .csr_tbl_valid(csr_tbl_valid),
      .csr_tbl_id(csr_tbl_id),
      .csr_tbl_op(csr_tbl_op),
      .csr_tbl_index(csr_tbl_index),
      .csr_tbl_wdata(csr_tbl_wdata),
      .prs_ph_valid(prs_ph_valid),
      .prs_ph(prs_ph),
      .psfp_sf_valid(psfp_sf_valid),
      .psfp_sf(psfp_sf),
      .fdb_fr_valid(fdb_fr_valid),
      .fdb_fr(fdb_fr),
      .psfp_end_valid(psfp_end_valid),
      .psfp_end(psfp_end),
      .rx_slot_first(rx_slot_first),
      .ptp_time(ptp_time),
      .frer_reg_ack(frer_reg_ack),
      .frer_reg_rdata(frer_reg_rdata),
      .frer_reg_err(frer_reg_err),
      .frer_tbl_ack(frer_tbl_ack),
      .frer_tbl_rdata(frer_tbl_rdata),
      .frer_tbl_status(frer_tbl_status),
      .frer_dec_valid(frer_dec_valid),
      .frer_dec(frer_dec),
      .frer_end_valid(frer_end_valid),
      .frer_end(frer_end),
      .frer_stat_valid(frer_stat_valid),
      .frer_stat(frer_stat),
      .frer_init_done(frer_init_done),
      .frer_irq_latent(frer_irq_latent)
  );

  // bm
  wts_bm #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_CELLS(NUM_CELLS)
  ) u_bm (
      .clk(clk),
      .rst_n(rst_n),
      .rx_beat_valid(rx_beat_valid),
      .rx_beat(rx_beat),
      .frer_dec_valid(frer_dec_valid),
      .frer_dec(frer_dec),
      .frer_end_valid(frer_end_valid),
      .frer_end(frer_end),
      .qm_deq_valid(qm_deq_valid),
      .qm_deq_stream(qm_deq_stream),
      .qm_deq_drop(qm_deq_drop),
      .qm_deq_desc(qm_deq_desc),
      .qm_pf_valid(qm_pf_valid),
      .qm_pf_desc(qm_pf_desc),
      .qm_queue_busy(qm_queue_busy),
      .tas_pf_valid(tas_pf_valid),
      .tas_pf_tc(tas_pf_tc),
      .tas_pf_release(tas_pf_release),
      .tx_credit(tx_credit),
      .tx_stream_busy(tx_stream_busy),
      .pre_tc_pmac(pre_tc_pmac),
      .csr_port_ct_mode(csr_port_ct_mode),
      .csr_port_speed(csr_port_speed),
      .csr_port_max_len(csr_port_max_len),
      .csr_port_pcp_map(csr_port_pcp_map),
      .csr_port_sched_tc(csr_port_sched_tc),
      .csr_port_cell_limit(csr_port_cell_limit),
      .csr_port_desc_limit(csr_port_desc_limit),
      .csr_class_cell_limit(csr_class_cell_limit),
      .csr_class_desc_limit(csr_class_desc_limit),
      .csr_class_max_sdu(csr_class_max_sdu),
      .csr_sched_cell_reserve(csr_sched_cell_reserve),
      .csr_sched_desc_reserve(csr_sched_desc_reserve),
      .csr_port_rst_req(csr_port_rst_req),
      .csr_port_rst(csr_port_rst),
      .bm_enq_valid(bm_enq_valid),
      .bm_enq_desc(bm_enq_desc),
      .bm_rd_valid(bm_rd_valid),
      .bm_rd(bm_rd),
      .bm_rd_mask(bm_rd_mask),
      .bm_rd_ctx_free(bm_rd_ctx_free),
      .bm_pf_hold(bm_pf_hold),
      .bm_pf_discard(bm_pf_discard),
      .bm_pf_busy(bm_pf_busy),
      .bm_drop_valid(bm_drop_valid),
      .bm_drop(bm_drop),
      .bm_init_done(bm_init_done),
      .bm_port_flushed(bm_port_flushed),
      .bm_free_count(bm_free_count),
      .bm_used_count(bm_used_count),
      .bm_inflight_count(bm_inflight_count)
  );

  // qm
  wts_qm #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_CELLS(NUM_CELLS)
  ) u_qm (
      .clk(clk),
      .rst_n(rst_n),
      .bm_enq_valid(bm_enq_valid),
      .bm_enq_desc(bm_enq_desc),
      .tas_deq_req(tas_deq_req),
      .tas_deq_tc(tas_deq_tc),
      .tas_deq_drop(tas_deq_drop),
      .bm_rd_ctx_free(bm_rd_ctx_free),
      .csr_port_rst(csr_port_rst),
      .tas_pf_valid(tas_pf_valid),
      .tas_pf_tc(tas_pf_tc),
      .bm_pf_busy(bm_pf_busy),
      .qm_deq_valid(qm_deq_valid),
      .qm_deq_stream(qm_deq_stream),
      .qm_deq_drop(qm_deq_drop),
      .qm_deq_desc(qm_deq_desc),
      .qm_deq_grant(qm_deq_grant),
      .qm_head_valid(qm_head_valid),
      .qm_head_len(qm_head_len),
      .qm_head_ct(qm_head_ct),
      .qm_queue_busy(qm_queue_busy),
      .qm_pf_valid(qm_pf_valid),
      .qm_pf_desc(qm_pf_desc),
      .qm_init_done(qm_init_done)
  );

  // tas
  wts_tas #(
      .NUM_PORTS(NUM_PORTS)
  ) u_tas (
      .clk(clk),
      .rst_n(rst_n),
      .csr_reg_valid(csr_reg_valid),
      .csr_reg_write(csr_reg_write),
      .csr_reg_addr(csr_reg_addr),
      .csr_reg_wdata(csr_reg_wdata),
      .csr_reg_sel(csr_reg_sel[WTS_REG_SEL_TAS]),
      .csr_tbl_valid(csr_tbl_valid),
      .csr_tbl_id(csr_tbl_id),
      .csr_tbl_op(csr_tbl_op),
      .csr_tbl_index(csr_tbl_index),
      .csr_tbl_wdata(csr_tbl_wdata),
      .ptp_time(ptp_time),
      .ptp_lead_time(ptp_lead_time),
      .ptp_step(ptp_step),
      .ptp_lead_step(ptp_lead_step),
      .qm_head_valid(qm_head_valid),
      .qm_head_len(qm_head_len),
      .qm_head_ct(qm_head_ct),
      .qm_deq_grant(qm_deq_grant),
      .bm_rd_ctx_free(bm_rd_ctx_free),
      .tx_stream_busy(tx_stream_busy),
      .tx_frame_start(tx_frame_start),
      .tx_frame_drop(tx_frame_drop),
      .mac_e_accept(tx_e_tvalid & tx_e_tready),
      .mac_e_last(tx_e_tlast),
      .mac_e_keep(tx_e_tkeep),
      .pre_tc_pmac(pre_tc_pmac),
      .csr_class_max_sdu(csr_class_max_sdu),
      .csr_class_idle_slope(csr_class_idle_slope),
      .csr_port_speed(csr_port_speed),
      .csr_port_hold_advance(csr_port_hold_advance),
      .csr_port_release_advance(csr_port_release_advance),
      .csr_port_tx_en(csr_port_tx_en),
      .csr_port_rst(csr_port_rst),
      .tas_reg_ack(tas_reg_ack),
      .tas_reg_rdata(tas_reg_rdata),
      .tas_reg_err(tas_reg_err),
      .tas_tbl_ack(tas_tbl_ack),
      .tas_tbl_rdata(tas_tbl_rdata),
      .tas_tbl_status(tas_tbl_status),
      .tas_deq_req(tas_deq_req),
      .tas_deq_tc(tas_deq_tc),
      .tas_deq_drop(tas_deq_drop),
      .tas_gate_state(tas_gate_state),
      .tas_gate_hold(tas_gate_hold),
      .tas_pf_valid(tas_pf_valid),
      .tas_pf_tc(tas_pf_tc),
      .tas_pf_release(tas_pf_release),
      .tas_start_ok(tas_start_ok),
      .tas_start_drop(tas_start_drop),
      .tas_overrun_valid(tas_overrun_valid),
      .tas_overrun_port(tas_overrun_port),
      .tas_overrun_class(tas_overrun_class),
      .tas_init_done(tas_init_done),
      .tas_irq_change(tas_irq_change),
      .tas_irq_error(tas_irq_error)
  );

  // pre
  wts_pre #(
      .NUM_PORTS(NUM_PORTS)
  ) u_pre (
      .clk(clk),
      .rst_n(rst_n),
      .csr_port_preempt_en(csr_port_preempt_en),
      .csr_port_preempt_class(csr_port_preempt_class),
      .mac_verify_status(mac_verify_status),
      .tas_gate_hold(tas_gate_hold),
      .tx_stream_busy(tx_stream_busy),
      .csr_port_rst(csr_port_rst),
      .pre_tc_pmac(pre_tc_pmac),
      .pre_active(pre_active),
      .mac_hold_req(mac_hold_req)
  );

  // tx
  wts_tx #(
      .NUM_PORTS(NUM_PORTS)
  ) u_tx (
      .clk(clk),
      .rst_n(rst_n),
      .csr_reg_valid(csr_reg_valid),
      .csr_reg_write(csr_reg_write),
      .csr_reg_addr(csr_reg_addr),
      .csr_reg_wdata(csr_reg_wdata),
      .csr_reg_sel(csr_reg_sel[WTS_REG_SEL_TX]),
      .bm_rd_valid(bm_rd_valid),
      .bm_rd(bm_rd),
      .bm_rd_mask(bm_rd_mask),
      .bm_pf_hold(bm_pf_hold),
      .bm_pf_discard(bm_pf_discard),
      .tas_start_ok(tas_start_ok),
      .tas_start_drop(tas_start_drop),
      .tx_e_tvalid(tx_e_tvalid),
      .tx_e_tready(tx_e_tready),
      .tx_e_tdata(tx_e_tdata),
      .tx_e_tkeep(tx_e_tkeep),
      .tx_e_tlast(tx_e_tlast),
      .tx_e_tuser(tx_e_tuser),
      .tx_e_sof(tx_e_sof),
      .tx_e_sof_offset(tx_e_sof_offset),
      .tx_p_tvalid(tx_p_tvalid),
      .tx_p_tready(tx_p_tready),
      .tx_p_tdata(tx_p_tdata),
      .tx_p_tkeep(tx_p_tkeep),
      .tx_p_tlast(tx_p_tlast),
      .tx_p_tuser(tx_p_tuser),
      .tx_p_sof(tx_p_sof),
      .tx_p_sof_offset(tx_p_sof_offset),
      .ptp_time(ptp_time),
      .ptp_lead_time(ptp_lead_time),
      .ptp_resid(ptp_resid),
      .ptp_resid_lead(ptp_resid_lead),
      .ptp_addend(ptp_addend),
      .csr_port_stag(csr_port_stag),
      .csr_port_speed(csr_port_speed),
      .csr_rtag_etype(csr_rtag_etype),
      .csr_port_one_step(csr_port_one_step),
      .csr_port_tx_latency(csr_port_tx_latency),
      .csr_port_rst_req(csr_port_rst_req),
      .csr_port_rst(csr_port_rst),
      .tx_reg_ack(tx_reg_ack),
      .tx_reg_rdata(tx_reg_rdata),
      .tx_reg_err(tx_reg_err),
      .tx_credit(tx_credit),
      .tx_stream_busy(tx_stream_busy),
      .tx_port_quiesced(tx_port_quiesced),
      .tx_frame_start(tx_frame_start),
      .tx_frame_drop(tx_frame_drop),
      .tx_stat_valid(tx_stat_valid),
      .tx_stat(tx_stat),
      .tx_irq_two_step(tx_irq_two_step)
  );

  // csr
  wts_csr #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_CELLS(NUM_CELLS),
      .FAST_PORT_BASE(FAST_PORT_BASE)
  ) u_csr (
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
      .csr_tbl_slot_req(csr_tbl_slot_req),
      .csr_tbl_op(csr_tbl_op),
      .csr_tbl_index(csr_tbl_index),
      .csr_tbl_wdata(csr_tbl_wdata),
      .ptp_reg_ack(ptp_reg_ack),
      .ptp_reg_rdata(ptp_reg_rdata),
      .ptp_reg_err(ptp_reg_err),
      .tx_reg_ack(tx_reg_ack),
      .tx_reg_rdata(tx_reg_rdata),
      .tx_reg_err(tx_reg_err),
      .tas_reg_ack(tas_reg_ack),
      .tas_reg_rdata(tas_reg_rdata),
      .tas_reg_err(tas_reg_err),
      .psfp_reg_ack(psfp_reg_ack),
      .psfp_reg_rdata(psfp_reg_rdata),
      .psfp_reg_err(psfp_reg_err),
      .frer_reg_ack(frer_reg_ack),
      .frer_reg_rdata(frer_reg_rdata),
      .frer_reg_err(frer_reg_err),
      .prs_tbl_ack(prs_tbl_ack),
      .prs_tbl_rdata(prs_tbl_rdata),
      .prs_tbl_status(prs_tbl_status),
      .fdb_tbl_ack(fdb_tbl_ack),
      .fdb_tbl_rdata(fdb_tbl_rdata),
      .fdb_tbl_status(fdb_tbl_status),
      .psfp_tbl_ack(psfp_tbl_ack),
      .psfp_tbl_rdata(psfp_tbl_rdata),
      .psfp_tbl_status(psfp_tbl_status),
      .frer_tbl_ack(frer_tbl_ack),
      .frer_tbl_rdata(frer_tbl_rdata),
      .frer_tbl_status(frer_tbl_status),
      .tas_tbl_ack(tas_tbl_ack),
      .tas_tbl_rdata(tas_tbl_rdata),
      .tas_tbl_status(tas_tbl_status),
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

endmodule

// psfp unit

module wts_psfp (
    clk,
    rst_n,
    csr_reg_valid,
    csr_reg_write,
    csr_reg_addr,
    csr_reg_wdata,
    csr_reg_sel,
    csr_tbl_valid,
    csr_tbl_id,
    csr_tbl_op,
    csr_tbl_index,
    csr_tbl_wdata,
    prs_ph_valid,
    prs_ph,
    prs_end_valid,
    prs_end,
    rx_slot_first,
    ptp_time,
    ptp_lead_time,
    psfp_reg_ack,
    psfp_reg_rdata,
    psfp_reg_err,
    psfp_tbl_ack,
    psfp_tbl_rdata,
    psfp_tbl_status,
    psfp_sf_valid,
    psfp_sf,
    psfp_end_valid,
    psfp_end,
    psfp_stat_valid,
    psfp_stat,
    psfp_init_done,
    psfp_irq_blocked
);

  parameter integer NUM_PORTS = 12;

  `include "wts_defs.vh"
  `include "wts_regs.vh"

  input wire clk;
  input wire rst_n;
  input wire csr_reg_valid;
  input wire csr_reg_write;
  input wire [WTS_AXI_ADDR_W-1:0] csr_reg_addr;
  input wire [WTS_AXI_DATA_W-1:0] csr_reg_wdata;
  input wire csr_reg_sel;
  input wire csr_tbl_valid;
  input wire [WTS_TBL_ID_W-1:0] csr_tbl_id;
  input wire [WTS_TBL_OP_W-1:0] csr_tbl_op;
  input wire [WTS_TBL_INDEX_W-1:0] csr_tbl_index;
  input wire [WTS_TBL_DATA_W-1:0] csr_tbl_wdata;
  input wire prs_ph_valid;
  input wire [WTS_PH_W-1:0] prs_ph;
  input wire prs_end_valid;
  input wire [WTS_END_W-1:0] prs_end;
  input wire rx_slot_first;
  input wire [WTS_TIME_W-1:0] ptp_time;
  input wire [WTS_TIME_W-1:0] ptp_lead_time;
  output wire psfp_reg_ack;
  output wire [WTS_AXI_DATA_W-1:0] psfp_reg_rdata;
  output wire psfp_reg_err;
  output wire psfp_tbl_ack;
  output wire [WTS_TBL_DATA_W-1:0] psfp_tbl_rdata;
  output wire [WTS_TBL_STATUS_W-1:0] psfp_tbl_status;
  output wire psfp_sf_valid;
  output wire [WTS_SF_W-1:0] psfp_sf;
  output wire psfp_end_valid;
  output wire [WTS_END_W-1:0] psfp_end;
  output wire psfp_stat_valid;
  output wire [WTS_PSFPS_W-1:0] psfp_stat;
  output wire psfp_init_done;
  output wire psfp_irq_blocked;

  `include "wts_psfp.vh"

  // Stream gates and their register window
  wire gate_tbl_valid = csr_tbl_valid && (csr_tbl_id == WTS_TBL_SGATE_LIST);
  wire gate_tbl_ack;
  wire [WTS_TBL_DATA_W-1:0] gate_tbl_rdata;
  wire [WTS_TBL_STATUS_W-1:0] gate_tbl_status;
  wire [WTS_NUM_SGATES*WTS_SGATE_STATE_W-1:0] gate_state;
  wire gate_init_done;

  wts_psfp_gate u_gate (
      .clk(clk),
      .rst_n(rst_n),
      .ptp_time(ptp_time),
      .ptp_lead_time(ptp_lead_time),
      .gate_reg_valid(csr_reg_valid && csr_reg_sel),
      .csr_reg_write(csr_reg_write),
      .csr_reg_addr(csr_reg_addr),
      .csr_reg_wdata(csr_reg_wdata),
      .gate_reg_ack(psfp_reg_ack),
      .gate_reg_rdata(psfp_reg_rdata),
      .gate_reg_err(psfp_reg_err),
      .gate_tbl_valid(gate_tbl_valid),
      .csr_tbl_op(csr_tbl_op),
      .csr_tbl_index(csr_tbl_index),
      .csr_tbl_wdata(csr_tbl_wdata),
      .gate_tbl_ack(gate_tbl_ack),
      .gate_tbl_rdata(gate_tbl_rdata),
      .gate_tbl_status(gate_tbl_status),
      .gate_state(gate_state),
      .gate_init_done(gate_init_done)
  );

  // Stream filters
  wire filter_tbl_valid = csr_tbl_valid && (csr_tbl_id == WTS_TBL_FILTER);
  wire filter_tbl_ack;
  wire [WTS_TBL_DATA_W-1:0] filter_tbl_rdata;
  wire [WTS_TBL_STATUS_W-1:0] filter_tbl_status;
  wire filter_init_done;
  wire meter_valid;
  wire [WTS_METER_W-1:0] meter_id;
  wire [WTS_LEN_W-1:0] meter_len;
  wire meter_dei;
  wire meter_consume;
  wire meter_drop;

  wts_psfp_filter #(
      .NUM_PORTS(NUM_PORTS)
  ) u_filter (
      .clk(clk),
      .rst_n(rst_n),
      .prs_ph_valid(prs_ph_valid),
      .prs_ph(prs_ph),
      .prs_end_valid(prs_end_valid),
      .prs_end(prs_end),
      .filter_tbl_valid(filter_tbl_valid),
      .csr_tbl_op(csr_tbl_op),
      .csr_tbl_index(csr_tbl_index),
      .csr_tbl_wdata(csr_tbl_wdata),
      .filter_tbl_ack(filter_tbl_ack),
      .filter_tbl_rdata(filter_tbl_rdata),
      .filter_tbl_status(filter_tbl_status),
      .psfp_sf_valid(psfp_sf_valid),
      .psfp_sf(psfp_sf),
      .psfp_end_valid(psfp_end_valid),
      .psfp_end(psfp_end),
      .psfp_stat_valid(psfp_stat_valid),
      .psfp_stat(psfp_stat),
      .psfp_init_done(filter_init_done),
      .psfp_irq_blocked(psfp_irq_blocked),
      .gate_state(gate_state),
      .meter_valid(meter_valid),
      .meter_id(meter_id),
      .meter_len(meter_len),
      .meter_dei(meter_dei),
      .meter_consume(meter_consume),
      .meter_drop(meter_drop)
  );

  // Flow meters
  wire meter_tbl_valid = csr_tbl_valid && (csr_tbl_id == WTS_TBL_METER);
  wire meter_tbl_ack;
  wire [WTS_TBL_DATA_W-1:0] meter_tbl_rdata;
  wire [WTS_TBL_STATUS_W-1:0] meter_tbl_status;
  wire meter_init_done;

  wts_psfp_meter u_meter (
      .clk(clk),
      .rst_n(rst_n),
      .rx_slot_first(rx_slot_first),
      .frame_valid(meter_valid),
      .frame_meter(meter_id),
      .frame_len(meter_len),
      .frame_dei(meter_dei),
      .frame_consume(meter_consume),
      .meter_tbl_valid(meter_tbl_valid),
      .csr_tbl_op(csr_tbl_op),
      .csr_tbl_index(csr_tbl_index),
      .csr_tbl_wdata(csr_tbl_wdata),
      .meter_tbl_ack(meter_tbl_ack),
      .meter_tbl_rdata(meter_tbl_rdata),
      .meter_tbl_status(meter_tbl_status),
      .meter_drop(meter_drop),
      .meter_init_done(meter_init_done)
  );

  // Table answers, only the owner of the request acks
  assign psfp_init_done = filter_init_done && gate_init_done && meter_init_done;
  assign psfp_tbl_ack = filter_tbl_ack || gate_tbl_ack || meter_tbl_ack;
  assign psfp_tbl_rdata = gate_tbl_ack ? gate_tbl_rdata : meter_tbl_ack ? meter_tbl_rdata :
      filter_tbl_ack ? filter_tbl_rdata : {WTS_TBL_DATA_W{1'b0}};
  assign psfp_tbl_status = gate_tbl_ack ? gate_tbl_status : meter_tbl_ack ? meter_tbl_status :
      filter_tbl_status;

endmodule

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

  // Register window, nothing mapped yet
  reg reg_ack_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_ack_q <= 1'b0;
    end else begin
      reg_ack_q <= csr_reg_valid && csr_reg_sel;
    end
  end

  assign psfp_reg_ack   = reg_ack_q;
  assign psfp_reg_rdata = {WTS_AXI_DATA_W{1'b0}};
  assign psfp_reg_err   = reg_ack_q;

  wire unused_reg_request = &{1'b0, csr_reg_write, csr_reg_addr, csr_reg_wdata};
  wire unused_time = &{1'b0, rx_slot_first, ptp_time, ptp_lead_time};

  // Stream filters
  wire filter_tbl_valid = csr_tbl_valid && (csr_tbl_id == WTS_TBL_FILTER);
  wire filter_tbl_ack;
  wire [WTS_TBL_DATA_W-1:0] filter_tbl_rdata;
  wire [WTS_TBL_STATUS_W-1:0] filter_tbl_status;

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
      .psfp_init_done(psfp_init_done),
      .psfp_irq_blocked(psfp_irq_blocked)
  );

  // Gate list and meter tables answer BAD_OP until built
  wire reserved_request = csr_tbl_valid &&
      ((csr_tbl_id == WTS_TBL_SGATE_LIST) || (csr_tbl_id == WTS_TBL_METER));
  reg reserved_pending;
  reg reserved_ack_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved_pending <= 1'b0;
      reserved_ack_q   <= 1'b0;
    end else begin
      reserved_ack_q <= reserved_pending && psfp_init_done;
      if (reserved_request) begin
        reserved_pending <= 1'b1;
      end else if (psfp_init_done) begin
        reserved_pending <= 1'b0;
      end
    end
  end

  assign psfp_tbl_ack = filter_tbl_ack || reserved_ack_q;
  assign psfp_tbl_rdata = filter_tbl_ack ? filter_tbl_rdata : {WTS_TBL_DATA_W{1'b0}};
  assign psfp_tbl_status = reserved_ack_q ? WTS_TBL_BAD_OP : filter_tbl_status;

endmodule

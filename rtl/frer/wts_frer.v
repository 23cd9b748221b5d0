// frer unit

module wts_frer (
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
    psfp_sf_valid,
    psfp_sf,
    fdb_fr_valid,
    fdb_fr,
    psfp_end_valid,
    psfp_end,
    rx_slot_first,
    ptp_time,
    frer_reg_ack,
    frer_reg_rdata,
    frer_reg_err,
    frer_tbl_ack,
    frer_tbl_rdata,
    frer_tbl_status,
    frer_dec_valid,
    frer_dec,
    frer_end_valid,
    frer_end,
    frer_stat_valid,
    frer_stat,
    frer_init_done,
    frer_irq_latent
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
  input wire psfp_sf_valid;
  input wire [WTS_SF_W-1:0] psfp_sf;
  input wire fdb_fr_valid;
  input wire [WTS_FR_W-1:0] fdb_fr;
  input wire psfp_end_valid;
  input wire [WTS_END_W-1:0] psfp_end;
  input wire rx_slot_first;
  input wire [WTS_TIME_W-1:0] ptp_time;
  output wire frer_reg_ack;
  output wire [WTS_AXI_DATA_W-1:0] frer_reg_rdata;
  output wire frer_reg_err;
  output wire frer_tbl_ack;
  output wire [WTS_TBL_DATA_W-1:0] frer_tbl_rdata;
  output wire [WTS_TBL_STATUS_W-1:0] frer_tbl_status;
  output wire frer_dec_valid;
  output wire [WTS_DEC_W-1:0] frer_dec;
  output wire frer_end_valid;
  output wire [WTS_END_W-1:0] frer_end;
  output wire frer_stat_valid;
  output wire [WTS_FRERS_W-1:0] frer_stat;
  output wire frer_init_done;
  output wire frer_irq_latent;

  `include "wts_frer.vh"

  // Register window, nothing mapped
  reg reg_ack_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_ack_q <= 1'b0;
    end else begin
      reg_ack_q <= csr_reg_valid && csr_reg_sel;
    end
  end

  assign frer_reg_ack   = reg_ack_q;
  assign frer_reg_rdata = {WTS_AXI_DATA_W{1'b0}};
  assign frer_reg_err   = reg_ack_q;

  wire unused_inputs = &{1'b0, csr_reg_write, csr_reg_addr, csr_reg_wdata, ptp_time};

  // Generation table
  wire gen_tbl_valid = csr_tbl_valid && (csr_tbl_id == WTS_TBL_GEN);
  wire gen_tbl_ack;
  wire [WTS_TBL_DATA_W-1:0] gen_tbl_rdata;
  wire [WTS_TBL_STATUS_W-1:0] gen_tbl_status;
  wire gen_rd_valid;
  wire [WTS_HANDLE_W-1:0] gen_rd_handle;
  wire [WTS_GEN_E_W-1:0] gen_entry;
  wire gen_wb_valid;
  wire [WTS_HANDLE_W-1:0] gen_wb_handle;
  wire [WTS_GEN_E_W-1:0] gen_wb_entry;
  wire [WTS_RCV_MAP_W-1:0] map_entry;
  wire gen_init_done;

  wts_frer_gen u_gen (
      .clk(clk),
      .rst_n(rst_n),
      .gen_rd_valid(gen_rd_valid),
      .gen_rd_handle(gen_rd_handle),
      .gen_entry(gen_entry),
      .gen_wb_valid(gen_wb_valid),
      .gen_wb_handle(gen_wb_handle),
      .gen_wb_entry(gen_wb_entry),
      .map_rd_valid(prs_ph_valid),
      .map_rd_handle(prs_ph[WTS_PH_HANDLE_LSB+:WTS_HANDLE_W]),
      .map_entry(map_entry),
      .gen_tbl_valid(gen_tbl_valid),
      .csr_tbl_op(csr_tbl_op),
      .csr_tbl_index(csr_tbl_index),
      .csr_tbl_wdata(csr_tbl_wdata),
      .gen_tbl_ack(gen_tbl_ack),
      .gen_tbl_rdata(gen_tbl_rdata),
      .gen_tbl_status(gen_tbl_status),
      .gen_init_done(gen_init_done)
  );

  // Decision record
  wire dec_valid;
  wire [WTS_STREAM_W-1:0] dec_stream;
  wire [WTS_FRAME_TAG_W-1:0] dec_tag;
  wire dec_drop;
  wire gen_stat_valid;
  wire [WTS_FRERS_HANDLE_W-1:0] gen_stat;

  wts_frer_dec #(
      .NUM_PORTS(NUM_PORTS)
  ) u_dec (
      .clk(clk),
      .rst_n(rst_n),
      .prs_ph_valid(prs_ph_valid),
      .prs_ph(prs_ph),
      .psfp_sf_valid(psfp_sf_valid),
      .psfp_sf(psfp_sf),
      .fdb_fr_valid(fdb_fr_valid),
      .fdb_fr(fdb_fr),
      .gen_rd_valid(gen_rd_valid),
      .gen_rd_handle(gen_rd_handle),
      .gen_entry(gen_entry),
      .gen_wb_valid(gen_wb_valid),
      .gen_wb_handle(gen_wb_handle),
      .gen_wb_entry(gen_wb_entry),
      .frer_dec_valid(frer_dec_valid),
      .frer_dec(frer_dec),
      .dec_valid(dec_valid),
      .dec_stream(dec_stream),
      .dec_tag(dec_tag),
      .dec_drop(dec_drop),
      .gen_stat_valid(gen_stat_valid),
      .gen_stat(gen_stat)
  );

  // Recovery functions and the end record
  wire rcv_tbl_valid = csr_tbl_valid && (csr_tbl_id == WTS_TBL_RECOVERY);
  wire rcv_tbl_ack;
  wire [WTS_TBL_DATA_W-1:0] rcv_tbl_rdata;
  wire [WTS_TBL_STATUS_W-1:0] rcv_tbl_status;
  wire rcv_event_valid;
  wire [WTS_RCV_EV_W-1:0] rcv_event;
  wire rcv_init_done;

  wts_frer_rcv u_rcv (
      .clk(clk),
      .rst_n(rst_n),
      .rx_slot_first(rx_slot_first),
      .prs_ph_valid(prs_ph_valid),
      .prs_ph(prs_ph),
      .map_entry(map_entry),
      .dec_valid(dec_valid),
      .dec_stream(dec_stream),
      .dec_tag(dec_tag),
      .dec_drop(dec_drop),
      .psfp_end_valid(psfp_end_valid),
      .psfp_end(psfp_end),
      .rcv_tbl_valid(rcv_tbl_valid),
      .csr_tbl_op(csr_tbl_op),
      .csr_tbl_index(csr_tbl_index),
      .csr_tbl_wdata(csr_tbl_wdata),
      .rcv_tbl_ack(rcv_tbl_ack),
      .rcv_tbl_rdata(rcv_tbl_rdata),
      .rcv_tbl_status(rcv_tbl_status),
      .frer_end_valid(frer_end_valid),
      .frer_end(frer_end),
      .rcv_event_valid(rcv_event_valid),
      .rcv_event(rcv_event),
      .rcv_irq_latent(frer_irq_latent),
      .rcv_init_done(rcv_init_done)
  );

  assign frer_init_done = gen_init_done && rcv_init_done;

  // Statistics events
  wts_frer_stat u_stat (
      .clk(clk),
      .rst_n(rst_n),
      .gen_stat_valid(gen_stat_valid),
      .gen_stat(gen_stat),
      .rcv_event_valid(rcv_event_valid),
      .rcv_event(rcv_event),
      .frer_stat_valid(frer_stat_valid),
      .frer_stat(frer_stat)
  );

  // Table answers
  assign frer_tbl_ack = gen_tbl_ack || rcv_tbl_ack;
  assign frer_tbl_rdata = gen_tbl_ack ? gen_tbl_rdata : rcv_tbl_rdata;
  assign frer_tbl_status = gen_tbl_ack ? gen_tbl_status : rcv_tbl_status;

endmodule

// Transmission selection

module wts_tas (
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
    ptp_time,
    ptp_lead_time,
    ptp_step,
    qm_head_valid,
    qm_head_len,
    qm_head_ct,
    qm_deq_grant,
    bm_rd_ctx_free,
    tx_stream_busy,
    pre_tc_pmac,
    csr_class_max_sdu,
    csr_class_idle_slope,
    csr_port_speed,
    csr_port_hold_advance,
    csr_port_release_advance,
    csr_port_tx_en,
    csr_port_rst,
    tas_reg_ack,
    tas_reg_rdata,
    tas_reg_err,
    tas_tbl_ack,
    tas_tbl_rdata,
    tas_tbl_status,
    tas_deq_req,
    tas_deq_tc,
    tas_deq_drop,
    tas_gate_state,
    tas_gate_hold,
    tas_init_done,
    tas_irq_change,
    tas_irq_error
);

  parameter integer NUM_PORTS = 12;

  `include "wts_defs.vh"
  `include "wts_regs.vh"
  `include "wts_tas.vh"

  input wire clk;
  input wire rst_n;
  input wire csr_reg_valid;
  input wire csr_reg_write;
  input wire [WTS_AXI_ADDR_W-1:0] csr_reg_addr;
  input wire [WTS_AXI_DATA_W-1:0] csr_reg_wdata;
  input wire csr_reg_sel;
  input wire csr_tbl_valid;
  input wire [WTS_TBL_ID_W-1:0] csr_tbl_id;
  // Table fields, time and port timing wait for the gate sequencer
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [WTS_TBL_OP_W-1:0] csr_tbl_op;
  input wire [WTS_TBL_INDEX_W-1:0] csr_tbl_index;
  input wire [WTS_TBL_DATA_W-1:0] csr_tbl_wdata;
  input wire [WTS_TIME_W-1:0] ptp_time;
  input wire [WTS_TIME_W-1:0] ptp_lead_time;
  input wire ptp_step;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [NUM_PORTS * WTS_NUM_TC-1:0] qm_head_valid;
  input wire [NUM_PORTS * WTS_NUM_TC * WTS_LEN_W-1:0] qm_head_len;
  input wire [NUM_PORTS * WTS_NUM_TC-1:0] qm_head_ct;
  input wire [2 * NUM_PORTS-1:0] qm_deq_grant;
  input wire [2 * NUM_PORTS-1:0] bm_rd_ctx_free;
  input wire [2 * NUM_PORTS-1:0] tx_stream_busy;
  input wire [NUM_PORTS * WTS_NUM_TC-1:0] pre_tc_pmac;
  input wire [NUM_PORTS * WTS_NUM_TC * WTS_LEN_W-1:0] csr_class_max_sdu;
  input wire [NUM_PORTS * WTS_NUM_TC * 32-1:0] csr_class_idle_slope;
  // Port rate and advances wait for the guard band and hold timing
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [NUM_PORTS * WTS_SPEED_W-1:0] csr_port_speed;
  input wire [NUM_PORTS * 16-1:0] csr_port_hold_advance;
  input wire [NUM_PORTS * 16-1:0] csr_port_release_advance;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [NUM_PORTS-1:0] csr_port_tx_en;
  input wire [NUM_PORTS-1:0] csr_port_rst;
  output wire tas_reg_ack;
  output wire [WTS_AXI_DATA_W-1:0] tas_reg_rdata;
  output wire tas_reg_err;
  output wire tas_tbl_ack;
  output wire [WTS_TBL_DATA_W-1:0] tas_tbl_rdata;
  output wire [WTS_TBL_STATUS_W-1:0] tas_tbl_status;
  output wire [2 * NUM_PORTS-1:0] tas_deq_req;
  output wire [2 * NUM_PORTS * WTS_TC_W-1:0] tas_deq_tc;
  output wire [2 * NUM_PORTS-1:0] tas_deq_drop;
  output wire [NUM_PORTS * WTS_NUM_TC-1:0] tas_gate_state;
  output wire [NUM_PORTS-1:0] tas_gate_hold;
  output wire tas_init_done;
  output wire tas_irq_change;
  output wire tas_irq_error;

  wire [NUM_PORTS*WTS_NUM_TC-1:0] tas_gate_open = {NUM_PORTS{WTS_TAS_GATES_OPEN}};
  wire [NUM_PORTS*WTS_NUM_TC-1:0] tas_shaper_ok;
  wire [NUM_PORTS*WTS_NUM_TC-1:0] tas_backlog;
  wire [NUM_PORTS-1:0] tas_charge_valid;
  wire [NUM_PORTS*WTS_TC_W-1:0] tas_charge_tc;
  wire [NUM_PORTS*WTS_LEN_W-1:0] tas_charge_len;
  wire [NUM_PORTS-1:0] tas_charge_ct;
  reg tas_init_done_q;
  genvar p;

  // Selection and shapers per port
  generate
    for (p = 0; p < NUM_PORTS; p = p + 1) begin : g_port
      localparam integer CLASS_LSB = p * WTS_NUM_TC;

      wts_tas_sel u_sel (
          .clk(clk),
          .rst_n(rst_n),
          .head_valid(qm_head_valid[CLASS_LSB+:WTS_NUM_TC]),
          .head_len(qm_head_len[CLASS_LSB*WTS_LEN_W+:WTS_NUM_TC*WTS_LEN_W]),
          .head_ct(qm_head_ct[CLASS_LSB+:WTS_NUM_TC]),
          .gate_open(tas_gate_open[CLASS_LSB+:WTS_NUM_TC]),
          .class_pmac(pre_tc_pmac[CLASS_LSB+:WTS_NUM_TC]),
          .class_max_sdu(csr_class_max_sdu[CLASS_LSB*WTS_LEN_W+:WTS_NUM_TC*WTS_LEN_W]),
          .shaper_ok(tas_shaper_ok[CLASS_LSB+:WTS_NUM_TC]),
          .deq_grant(qm_deq_grant[2*p+:2]),
          .ctx_free(bm_rd_ctx_free[2*p+:2]),
          .stream_busy(tx_stream_busy[2*p+:2]),
          .port_rst(csr_port_rst[p]),
          .tx_en(csr_port_tx_en[p]),
          .deq_req(tas_deq_req[2*p+:2]),
          .deq_tc(tas_deq_tc[2*p*WTS_TC_W+:2*WTS_TC_W]),
          .deq_drop(tas_deq_drop[2*p+:2]),
          .charge_valid(tas_charge_valid[p]),
          .charge_tc(tas_charge_tc[p*WTS_TC_W+:WTS_TC_W]),
          .charge_len(tas_charge_len[p*WTS_LEN_W+:WTS_LEN_W]),
          .charge_ct(tas_charge_ct[p]),
          .backlog(tas_backlog[CLASS_LSB+:WTS_NUM_TC])
      );

      wts_tas_cbs u_cbs (
          .clk(clk),
          .rst_n(rst_n),
          .idle_slope(csr_class_idle_slope[CLASS_LSB*WTS_TAS_SLOPE_W+:WTS_NUM_TC*WTS_TAS_SLOPE_W]),
          .class_max_sdu(csr_class_max_sdu[CLASS_LSB*WTS_LEN_W+:WTS_NUM_TC*WTS_LEN_W]),
          .gate_open(tas_gate_open[CLASS_LSB+:WTS_NUM_TC]),
          .backlog(tas_backlog[CLASS_LSB+:WTS_NUM_TC]),
          .charge_valid(tas_charge_valid[p]),
          .charge_tc(tas_charge_tc[p*WTS_TC_W+:WTS_TC_W]),
          .charge_len(tas_charge_len[p*WTS_LEN_W+:WTS_LEN_W]),
          .charge_ct(tas_charge_ct[p]),
          .port_rst(csr_port_rst[p]),
          .shaper_ok(tas_shaper_ok[CLASS_LSB+:WTS_NUM_TC])
      );
    end
  endgenerate

  wts_tas_regs #(
      .NUM_PORTS(NUM_PORTS)
  ) u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .csr_reg_valid(csr_reg_valid),
      .csr_reg_write(csr_reg_write),
      .csr_reg_addr(csr_reg_addr),
      .csr_reg_wdata(csr_reg_wdata),
      .csr_reg_sel(csr_reg_sel),
      .csr_tbl_valid(csr_tbl_valid),
      .csr_tbl_id(csr_tbl_id),
      .oper_gate_state(tas_gate_open),
      .tas_reg_ack(tas_reg_ack),
      .tas_reg_rdata(tas_reg_rdata),
      .tas_reg_err(tas_reg_err),
      .tas_tbl_ack(tas_tbl_ack),
      .tas_tbl_rdata(tas_tbl_rdata),
      .tas_tbl_status(tas_tbl_status)
  );

  // Nothing to sweep, so init completes in the first cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tas_init_done_q <= 1'b0;
    end else begin
      tas_init_done_q <= 1'b1;
    end
  end

  assign tas_gate_state = tas_gate_open;
  assign tas_gate_hold  = {NUM_PORTS{1'b0}};
  assign tas_init_done  = tas_init_done_q;
  assign tas_irq_change = 1'b0;
  assign tas_irq_error  = 1'b0;

endmodule

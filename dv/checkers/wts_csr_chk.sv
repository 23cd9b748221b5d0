// csr checker

module wts_csr_chk #(
    parameter int NUM_PORTS = 12,
    parameter int REG_ACK_BOUND = 4096,
    parameter int TBL_ACK_BOUND = 131072,
    localparam int UNITS = 5,
    localparam int OWNERS = 5,
    localparam int IRQS = 11
) (
    input logic clk,
    input logic rst_n,
    input logic s_axil_awvalid,
    input logic s_axil_awready,
    input logic s_axil_wvalid,
    input logic s_axil_wready,
    input logic s_axil_bvalid,
    input logic s_axil_bready,
    input logic [1:0] s_axil_bresp,
    input logic s_axil_arvalid,
    input logic s_axil_arready,
    input logic s_axil_rvalid,
    input logic s_axil_rready,
    input logic [31:0] s_axil_rdata,
    input logic [1:0] s_axil_rresp,
    input logic irq,
    input logic [IRQS-1:0] irq_status,
    input logic [IRQS-1:0] irq_enable,
    input logic csr_reg_valid,
    input logic [UNITS-1:0] csr_reg_sel,
    input logic [UNITS-1:0] unit_ack,
    input logic csr_tbl_valid,
    input logic tbl_issue_pending,
    input logic [OWNERS-1:0] owner_sel,
    input logic [OWNERS-1:0] owner_ack,
    input logic [6:0] unit_init_done,
    input logic stat_init_done,
    input logic csr_init_done,
    input logic [NUM_PORTS-1:0] csr_port_rst,
    input logic [NUM_PORTS-1:0] csr_port_rst_req,
    input logic [NUM_PORTS-1:0] tx_port_quiesced,
    input logic [NUM_PORTS-1:0] bm_port_flushed
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // No transfer accepted in reset
  a_no_ready_in_reset :
  assert property (@(posedge clk) disable iff (1'b0)
      !rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready)
  else $error("wts_csr: AXI4-Lite ready while in reset");

  // Responses hold until taken
  a_bvalid_stable :
  assert property (s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp))
  else $error("wts_csr: write response dropped or changed before bready");

  a_rvalid_stable :
  assert property (s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ))
  else $error("wts_csr: read response dropped or changed before rready");

  a_bresp_legal :
  assert property (s_axil_bvalid |-> s_axil_bresp inside {2'b00, 2'b10})
  else $error("wts_csr: write response other than OKAY or SLVERR");

  a_rresp_legal :
  assert property (s_axil_rvalid |-> s_axil_rresp inside {2'b00, 2'b10})
  else $error("wts_csr: read response other than OKAY or SLVERR");

  // Every response answers exactly one accepted request, in order
  int aw_open;
  int w_open;
  int ar_open;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_open <= 0;
      w_open  <= 0;
      ar_open <= 0;
    end else begin
      aw_open <= aw_open + int'(s_axil_awvalid && s_axil_awready) - int'(s_axil_bvalid && s_axil_bready);
      w_open <= w_open + int'(s_axil_wvalid && s_axil_wready) - int'(s_axil_bvalid && s_axil_bready);
      ar_open <= ar_open + int'(s_axil_arvalid && s_axil_arready) - int'(s_axil_rvalid && s_axil_rready);
    end
  end

  a_bresp_has_request :
  assert property (s_axil_bvalid |-> aw_open > 0 && w_open > 0)
  else $error("wts_csr: write response without an accepted address and data");

  a_rresp_has_request :
  assert property (s_axil_rvalid |-> ar_open > 0)
  else $error("wts_csr: read response without an accepted address");

  a_outstanding_bound :
  assert property (aw_open <= 2 && w_open <= 2 && ar_open <= 2)
  else $error("wts_csr: more than one write or read waiting behind a response");

  // Register bus
  int   reg_wait;
  logic reg_open;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_open <= 1'b0;
      reg_wait <= 0;
    end else if (csr_reg_valid) begin
      reg_open <= 1'b1;
      reg_wait <= 0;
    end else if (reg_open && |(unit_ack & csr_reg_sel)) begin
      reg_open <= 1'b0;
    end else if (reg_open) begin
      reg_wait <= reg_wait + 1;
    end
  end

  a_reg_valid_pulse :
  assert property (csr_reg_valid |=> !csr_reg_valid)
  else $error("wts_csr: csr_reg_valid longer than one cycle");

  a_reg_sel_onehot :
  assert property (csr_reg_valid |-> $onehot(csr_reg_sel))
  else $error("wts_csr: csr_reg_sel 0x%0h not one-hot", csr_reg_sel);

  a_reg_one_request :
  assert property (csr_reg_valid |-> !reg_open)
  else $error("wts_csr: register request before the previous ack");

  a_reg_ack_expected :
  assert property (|(unit_ack & csr_reg_sel) |-> reg_open && !csr_reg_valid)
  else $error("wts_csr: unit ack without a request");

  a_reg_ack_bound :
  assert property (reg_wait < REG_ACK_BOUND)
  else $error("wts_csr: unit gave no ack within %0d cycles", REG_ACK_BOUND);

  // Table port
  int   tbl_wait;
  logic tbl_open;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_open <= 1'b0;
      tbl_wait <= 0;
    end else if (csr_tbl_valid) begin
      tbl_open <= 1'b1;
      tbl_wait <= 0;
    end else if (tbl_open && |(owner_ack & owner_sel)) begin
      tbl_open <= 1'b0;
    end else if (tbl_open) begin
      tbl_wait <= tbl_wait + 1;
    end
  end

  a_tbl_valid_pulse :
  assert property (csr_tbl_valid |=> !csr_tbl_valid)
  else $error("wts_csr: csr_tbl_valid longer than one cycle");

  a_tbl_one_request :
  assert property (csr_tbl_valid |-> !tbl_open)
  else $error("wts_csr: table request before the previous ack");

  a_tbl_owner_ready :
  assert property (csr_tbl_valid |-> $onehot(owner_sel) && |(owner_sel & unit_init_done[4:0]))
  else $error("wts_csr: table request to an owner still in its sweep");

  a_tbl_ack_expected :
  assert property (|owner_ack |-> tbl_open && !csr_tbl_valid && $onehot(
      owner_ack & owner_sel
  ) && (owner_ack & ~owner_sel) == '0)
  else $error("wts_csr: table ack 0x%0h without a request to that owner", owner_ack);

  a_tbl_ack_bound :
  assert property (tbl_wait < TBL_ACK_BOUND)
  else $error("wts_csr: table owner gave no ack within %0d cycles", TBL_ACK_BOUND);

  // Interrupt and init outputs
  a_irq_level :
  assert property (1'b1 |=> irq == |($past(irq_status) & $past(irq_enable)))
  else $error("wts_csr: irq does not follow IRQ_STATUS and IRQ_ENABLE");

  a_init_done :
  assert property (csr_init_done |-> (&unit_init_done) && stat_init_done)
  else $error("wts_csr: csr_init_done before every sweep finished");

  // Port reset sequence
  genvar p;
  for (p = 0; p < NUM_PORTS; p++) begin : g_port
    a_enter_after_quiesce :
    assert property ($rose(csr_port_rst[p]) |-> $past(csr_port_rst_req[p] && tx_port_quiesced[p]))
    else $error("wts_csr: port %0d entered reset without request and quiesce", p);

    a_leave_after_flush :
    assert property ($fell(csr_port_rst[p]) |-> $past(!csr_port_rst_req[p] && bm_port_flushed[p]))
    else $error("wts_csr: port %0d left reset before release and flush", p);
  end

  // Table command held by its owner's sweep
  wire sweep_wait = tbl_issue_pending && !(|(owner_sel & unit_init_done[4:0]));

  c_table_waits_for_sweep :
  cover property (sweep_wait);

endmodule

bind wts_csr wts_csr_chk #(
    .NUM_PORTS(NUM_PORTS)
) u_wts_csr_chk (
    .clk(clk),
    .rst_n(rst_n),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_wvalid(s_axil_wvalid),
    .s_axil_wready(s_axil_wready),
    .s_axil_bvalid(s_axil_bvalid),
    .s_axil_bready(s_axil_bready),
    .s_axil_bresp(s_axil_bresp),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_rvalid(s_axil_rvalid),
    .s_axil_rready(s_axil_rready),
    .s_axil_rdata(s_axil_rdata),
    .s_axil_rresp(s_axil_rresp),
    .irq(irq),
    .irq_status(u_regs.irq_status),
    .irq_enable(u_regs.irq_enable),
    .csr_reg_valid(csr_reg_valid),
    .csr_reg_sel(csr_reg_sel),
    .unit_ack({frer_reg_ack, psfp_reg_ack, tas_reg_ack, tx_reg_ack, ptp_reg_ack}),
    .csr_tbl_valid(csr_tbl_valid),
    .tbl_issue_pending(u_tbl.issue_pending),
    .owner_sel(u_tbl.owner_sel),
    .owner_ack({tas_tbl_ack, frer_tbl_ack, psfp_tbl_ack, prs_tbl_ack, fdb_tbl_ack}),
    .unit_init_done({
      qm_init_done,
      bm_init_done,
      tas_init_done,
      frer_init_done,
      psfp_init_done,
      prs_init_done,
      fdb_init_done
    }),
    .stat_init_done(stat_init_done),
    .csr_init_done(csr_init_done),
    .csr_port_rst(csr_port_rst),
    .csr_port_rst_req(csr_port_rst_req),
    .tx_port_quiesced(tx_port_quiesced),
    .bm_port_flushed(bm_port_flushed)
);

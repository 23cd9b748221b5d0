// Register bus to the unit windows

module wts_csr_bus (
    clk,
    rst_n,
    access_valid,
    access_write,
    access_addr,
    access_wdata,
    access_unit,
    access_done,
    access_rdata,
    access_err,
    csr_reg_valid,
    csr_reg_write,
    csr_reg_addr,
    csr_reg_wdata,
    csr_reg_sel,
    unit_ack,
    unit_rdata,
    unit_err
);

  `include "wts_regs.vh"

  input wire clk;
  input wire rst_n;
  input wire access_valid;
  input wire access_write;
  input wire [WTS_AXI_ADDR_W-1:0] access_addr;
  input wire [WTS_AXI_DATA_W-1:0] access_wdata;
  input wire [WTS_REG_UNITS-1:0] access_unit;
  output reg access_done;
  output reg [WTS_AXI_DATA_W-1:0] access_rdata;
  output reg access_err;
  output reg csr_reg_valid;
  output reg csr_reg_write;
  output reg [WTS_AXI_ADDR_W-1:0] csr_reg_addr;
  output reg [WTS_AXI_DATA_W-1:0] csr_reg_wdata;
  output reg [WTS_REG_UNITS-1:0] csr_reg_sel;
  input wire [WTS_REG_UNITS-1:0] unit_ack;
  input wire [WTS_REG_UNITS*WTS_AXI_DATA_W-1:0] unit_rdata;
  input wire [WTS_REG_UNITS-1:0] unit_err;

  reg waiting;

  // Pick the answer of the selected unit
  reg [WTS_AXI_DATA_W-1:0] sel_rdata;
  integer unit;

  always @(*) begin
    sel_rdata = {WTS_AXI_DATA_W{1'b0}};
    for (unit = 0; unit < WTS_REG_UNITS; unit = unit + 1) begin
      if (csr_reg_sel[unit]) begin
        sel_rdata = unit_rdata[unit*WTS_AXI_DATA_W+:WTS_AXI_DATA_W];
      end
    end
  end

  wire sel_ack = |(unit_ack & csr_reg_sel);
  wire sel_err = |(unit_err & csr_reg_sel);

  // Issue one request and wait for its ack
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting <= 1'b0;
      csr_reg_valid <= 1'b0;
      csr_reg_write <= 1'b0;
      csr_reg_addr <= {WTS_AXI_ADDR_W{1'b0}};
      csr_reg_wdata <= {WTS_AXI_DATA_W{1'b0}};
      csr_reg_sel <= {WTS_REG_UNITS{1'b0}};
      access_done <= 1'b0;
      access_rdata <= {WTS_AXI_DATA_W{1'b0}};
      access_err <= 1'b0;
    end else begin
      csr_reg_valid <= 1'b0;
      access_done   <= 1'b0;
      if (access_valid) begin
        waiting <= 1'b1;
        csr_reg_valid <= 1'b1;
        csr_reg_write <= access_write;
        csr_reg_addr <= access_addr;
        csr_reg_wdata <= access_wdata;
        csr_reg_sel <= access_unit;
      end else if (waiting && sel_ack) begin
        waiting <= 1'b0;
        access_done <= 1'b1;
        access_err <= sel_err;
        access_rdata <= (sel_err || csr_reg_write) ? {WTS_AXI_DATA_W{1'b0}} : sel_rdata;
      end
    end
  end

endmodule

// Gate control register window

module wts_tas_regs (
    clk,
    rst_n,
    csr_reg_valid,
    csr_reg_write,
    csr_reg_addr,
    csr_reg_wdata,
    csr_reg_sel,
    csr_tbl_valid,
    csr_tbl_id,
    oper_gate_state,
    tas_reg_ack,
    tas_reg_rdata,
    tas_reg_err,
    tas_tbl_ack,
    tas_tbl_rdata,
    tas_tbl_status
);

  parameter integer NUM_PORTS = 12;

  `include "wts_defs.vh"
  `include "wts_regs.vh"
  `include "wts_tas.vh"

  localparam integer WINDOW_PORT_LSB = 12;
  localparam integer WINDOW_OFFSET_W = 12;
  localparam integer WINDOW_UNIT_LSB = 16;
  localparam integer WINDOW_UNIT_W = WTS_AXI_ADDR_W - WINDOW_UNIT_LSB;
  localparam [WTS_PORT_W-1:0] LAST_PORT = NUM_PORTS[WTS_PORT_W-1:0] - 1'b1;
  localparam integer PORT_INDEX_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;
  localparam [WINDOW_UNIT_W-1:0] TAS_UNIT = WTS_WIN_TAS[WTS_AXI_ADDR_W-1:WINDOW_UNIT_LSB];
  localparam [WTS_AXI_DATA_W-1:0] ZERO_WORD = {WTS_AXI_DATA_W{1'b0}};

  input wire clk;
  input wire rst_n;
  input wire csr_reg_valid;
  input wire csr_reg_write;
  input wire [WTS_AXI_ADDR_W-1:0] csr_reg_addr;
  input wire [WTS_AXI_DATA_W-1:0] csr_reg_wdata;
  input wire csr_reg_sel;
  input wire csr_tbl_valid;
  input wire [WTS_TBL_ID_W-1:0] csr_tbl_id;
  input wire [NUM_PORTS*WTS_NUM_TC-1:0] oper_gate_state;
  output wire tas_reg_ack;
  output wire [WTS_AXI_DATA_W-1:0] tas_reg_rdata;
  output wire tas_reg_err;
  output wire tas_tbl_ack;
  output wire [WTS_TBL_DATA_W-1:0] tas_tbl_rdata;
  output wire [WTS_TBL_STATUS_W-1:0] tas_tbl_status;

  // Admin parameters per port
  reg [NUM_PORTS-1:0] regs_gate_enable;
  reg [NUM_PORTS*WTS_NUM_TC-1:0] regs_admin_gates;
  reg [NUM_PORTS*WTS_TAS_LIST_LEN_W-1:0] regs_admin_list_len;
  reg [NUM_PORTS*WTS_AXI_DATA_W-1:0] regs_admin_cycle_time;
  reg [NUM_PORTS*WTS_AXI_DATA_W-1:0] regs_admin_cycle_ext;
  reg [NUM_PORTS*WTS_AXI_DATA_W-1:0] regs_admin_base_ns;
  reg [NUM_PORTS*WTS_AXI_DATA_W-1:0] regs_admin_base_sec_lo;
  reg [NUM_PORTS*WTS_TAS_SEC_HI_W-1:0] regs_admin_base_sec_hi;

  // Response registers
  reg regs_ack_q;
  reg regs_err_q;
  reg [WTS_AXI_DATA_W-1:0] regs_rdata_q;
  reg regs_tbl_ack_q;

  reg [WTS_AXI_DATA_W-1:0] regs_read_word;
  reg regs_mapped;
  reg regs_writable;

  wire [WINDOW_UNIT_W-1:0] regs_unit = csr_reg_addr[WTS_AXI_ADDR_W-1:WINDOW_UNIT_LSB];
  wire [WTS_PORT_W-1:0] regs_port = csr_reg_addr[WINDOW_PORT_LSB+:WTS_PORT_W];
  wire [PORT_INDEX_W-1:0] regs_port_index = regs_port[PORT_INDEX_W-1:0];
  wire [WINDOW_OFFSET_W-1:0] regs_offset = csr_reg_addr[WINDOW_OFFSET_W-1:0];
  wire regs_request = csr_reg_valid && csr_reg_sel;
  wire regs_port_ok = (regs_unit == TAS_UNIT) && (regs_port <= LAST_PORT);
  wire regs_write = regs_request && csr_reg_write && regs_port_ok && regs_mapped && regs_writable;

  // Decode the offset and build the read word
  always @(*) begin
    regs_read_word = ZERO_WORD;
    regs_mapped = 1'b1;
    regs_writable = 1'b0;
    case (regs_offset)
      WTS_TAS_REG_GATE_CTRL: begin
        regs_writable = 1'b1;
        regs_read_word[WTS_TAS_GATE_CTRL_ENABLE] = regs_gate_enable[regs_port_index];
      end
      WTS_TAS_REG_ADMIN_GATE_STATES: begin
        regs_writable = 1'b1;
        regs_read_word[WTS_NUM_TC-1:0] = regs_admin_gates[regs_port_index*WTS_NUM_TC+:WTS_NUM_TC];
      end
      WTS_TAS_REG_ADMIN_LIST_LEN: begin
        regs_writable = 1'b1;
        regs_read_word[WTS_TAS_LIST_LEN_W-1:0] =
            regs_admin_list_len[regs_port_index*WTS_TAS_LIST_LEN_W+:WTS_TAS_LIST_LEN_W];
      end
      WTS_TAS_REG_ADMIN_CYCLE_TIME: begin
        regs_writable  = 1'b1;
        regs_read_word = regs_admin_cycle_time[regs_port_index*WTS_AXI_DATA_W+:WTS_AXI_DATA_W];
      end
      WTS_TAS_REG_ADMIN_CYCLE_EXT: begin
        regs_writable  = 1'b1;
        regs_read_word = regs_admin_cycle_ext[regs_port_index*WTS_AXI_DATA_W+:WTS_AXI_DATA_W];
      end
      WTS_TAS_REG_ADMIN_BASE_NS: begin
        regs_writable  = 1'b1;
        regs_read_word = regs_admin_base_ns[regs_port_index*WTS_AXI_DATA_W+:WTS_AXI_DATA_W];
      end
      WTS_TAS_REG_ADMIN_BASE_SEC_LO: begin
        regs_writable  = 1'b1;
        regs_read_word = regs_admin_base_sec_lo[regs_port_index*WTS_AXI_DATA_W+:WTS_AXI_DATA_W];
      end
      WTS_TAS_REG_ADMIN_BASE_SEC_HI: begin
        regs_writable = 1'b1;
        regs_read_word[WTS_TAS_SEC_HI_W-1:0] =
            regs_admin_base_sec_hi[regs_port_index*WTS_TAS_SEC_HI_W+:WTS_TAS_SEC_HI_W];
      end
      WTS_TAS_REG_OPER_GATE_STATES: begin
        regs_read_word[WTS_NUM_TC-1:0] = oper_gate_state[regs_port_index*WTS_NUM_TC+:WTS_NUM_TC];
      end
      WTS_TAS_REG_OPER_LIST_LEN, WTS_TAS_REG_OPER_CYCLE_TIME, WTS_TAS_REG_OPER_CYCLE_EXT,
          WTS_TAS_REG_OPER_BASE_NS, WTS_TAS_REG_OPER_BASE_SEC_LO, WTS_TAS_REG_OPER_BASE_SEC_HI,
          WTS_TAS_REG_CHANGE_TIME_NS, WTS_TAS_REG_CHANGE_TIME_SEC_LO,
          WTS_TAS_REG_CHANGE_TIME_SEC_HI, WTS_TAS_REG_STATUS, WTS_TAS_REG_CHANGE_ERRORS: begin
        regs_read_word = ZERO_WORD;
      end
      default: begin
        regs_mapped = 1'b0;
      end
    endcase
  end

  // Store admin parameters
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_gate_enable <= {NUM_PORTS{1'b0}};
      regs_admin_gates <= {NUM_PORTS{WTS_TAS_GATES_OPEN}};
      regs_admin_list_len <= {NUM_PORTS * WTS_TAS_LIST_LEN_W{1'b0}};
      regs_admin_cycle_time <= {NUM_PORTS * WTS_AXI_DATA_W{1'b0}};
      regs_admin_cycle_ext <= {NUM_PORTS * WTS_AXI_DATA_W{1'b0}};
      regs_admin_base_ns <= {NUM_PORTS * WTS_AXI_DATA_W{1'b0}};
      regs_admin_base_sec_lo <= {NUM_PORTS * WTS_AXI_DATA_W{1'b0}};
      regs_admin_base_sec_hi <= {NUM_PORTS * WTS_TAS_SEC_HI_W{1'b0}};
    end else if (regs_write) begin
      case (regs_offset)
        WTS_TAS_REG_GATE_CTRL: begin
          regs_gate_enable[regs_port_index] <= csr_reg_wdata[WTS_TAS_GATE_CTRL_ENABLE];
        end
        WTS_TAS_REG_ADMIN_GATE_STATES: begin
          regs_admin_gates[regs_port_index*WTS_NUM_TC+:WTS_NUM_TC] <= csr_reg_wdata[WTS_NUM_TC-1:0];
        end
        WTS_TAS_REG_ADMIN_LIST_LEN: begin
          regs_admin_list_len[regs_port_index*WTS_TAS_LIST_LEN_W+:WTS_TAS_LIST_LEN_W] <=
              csr_reg_wdata[WTS_TAS_LIST_LEN_W-1:0];
        end
        WTS_TAS_REG_ADMIN_CYCLE_TIME: begin
          regs_admin_cycle_time[regs_port_index*WTS_AXI_DATA_W+:WTS_AXI_DATA_W] <= csr_reg_wdata;
        end
        WTS_TAS_REG_ADMIN_CYCLE_EXT: begin
          regs_admin_cycle_ext[regs_port_index*WTS_AXI_DATA_W+:WTS_AXI_DATA_W] <= csr_reg_wdata;
        end
        WTS_TAS_REG_ADMIN_BASE_NS: begin
          regs_admin_base_ns[regs_port_index*WTS_AXI_DATA_W+:WTS_AXI_DATA_W] <= csr_reg_wdata;
        end
        WTS_TAS_REG_ADMIN_BASE_SEC_LO: begin
          regs_admin_base_sec_lo[regs_port_index*WTS_AXI_DATA_W+:WTS_AXI_DATA_W] <= csr_reg_wdata;
        end
        WTS_TAS_REG_ADMIN_BASE_SEC_HI: begin
          regs_admin_base_sec_hi[regs_port_index*WTS_TAS_SEC_HI_W+:WTS_TAS_SEC_HI_W] <=
              csr_reg_wdata[WTS_TAS_SEC_HI_W-1:0];
        end
        default: begin
        end
      endcase
    end
  end

  // Answer one cycle after the request
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_ack_q <= 1'b0;
      regs_err_q <= 1'b0;
      regs_rdata_q <= ZERO_WORD;
      regs_tbl_ack_q <= 1'b0;
    end else begin
      regs_ack_q <= regs_request;
      regs_err_q <= regs_request && !(regs_port_ok && regs_mapped);
      regs_rdata_q <= (regs_request && !csr_reg_write && regs_port_ok) ? regs_read_word : ZERO_WORD;
      regs_tbl_ack_q <= csr_tbl_valid && (csr_tbl_id == WTS_TBL_GATE_LIST);
    end
  end

  assign tas_reg_ack = regs_ack_q;
  assign tas_reg_err = regs_err_q;
  assign tas_reg_rdata = regs_rdata_q;

  // Gate list operations are refused until the sequencer owns the table
  assign tas_tbl_ack = regs_tbl_ack_q;
  assign tas_tbl_rdata = {WTS_TBL_DATA_W{1'b0}};
  assign tas_tbl_status = regs_tbl_ack_q ? WTS_TBL_BAD_OP : WTS_TBL_OK;

endmodule

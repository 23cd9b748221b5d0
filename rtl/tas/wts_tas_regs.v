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
    csr_tbl_op,
    csr_tbl_index,
    csr_tbl_wdata,
    oper_gate_state,
    port_status,
    port_oper_len,
    port_oper_cycle,
    port_oper_ext,
    port_oper_base,
    port_change_time,
    port_change_errors,
    port_late_frames,
    port_oper_max_sdu,
    port_init_done,
    port_tbl_done,
    port_tbl_rdata,
    port_tbl_status,
    admin_enable,
    admin_gates,
    admin_len,
    admin_cycle,
    admin_ext,
    admin_base,
    change_req,
    tbl_valid,
    tbl_write,
    tbl_oper,
    tbl_entry,
    tbl_wdata,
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
  input wire [WTS_TBL_OP_W-1:0] csr_tbl_op;
  input wire [WTS_TBL_INDEX_W-1:0] csr_tbl_index;
  // An entry uses TBL_DATA0 bits 9:0 and TBL_DATA1 only
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [WTS_TBL_DATA_W-1:0] csr_tbl_wdata;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [NUM_PORTS*WTS_NUM_TC-1:0] oper_gate_state;
  input wire [NUM_PORTS*WTS_TAS_STATUS_W-1:0] port_status;
  input wire [NUM_PORTS*WTS_TAS_LIST_LEN_W-1:0] port_oper_len;
  input wire [NUM_PORTS*WTS_TAS_INTERVAL_W-1:0] port_oper_cycle;
  input wire [NUM_PORTS*WTS_TAS_INTERVAL_W-1:0] port_oper_ext;
  input wire [NUM_PORTS*WTS_TAS_TIME_W-1:0] port_oper_base;
  input wire [NUM_PORTS*WTS_TAS_TIME_W-1:0] port_change_time;
  input wire [NUM_PORTS*WTS_TAS_COUNT_W-1:0] port_change_errors;
  input wire [NUM_PORTS*WTS_TAS_COUNT_W-1:0] port_late_frames;
  input wire [NUM_PORTS*WTS_NUM_TC*WTS_LEN_W-1:0] port_oper_max_sdu;
  input wire port_init_done;
  input wire [NUM_PORTS-1:0] port_tbl_done;
  input wire [NUM_PORTS*WTS_TAS_WORD_W-1:0] port_tbl_rdata;
  input wire [NUM_PORTS*WTS_TBL_STATUS_W-1:0] port_tbl_status;
  output wire [NUM_PORTS-1:0] admin_enable;
  output wire [NUM_PORTS*WTS_NUM_TC-1:0] admin_gates;
  output wire [NUM_PORTS*WTS_TAS_LIST_LEN_W-1:0] admin_len;
  output wire [NUM_PORTS*WTS_TAS_INTERVAL_W-1:0] admin_cycle;
  output wire [NUM_PORTS*WTS_TAS_INTERVAL_W-1:0] admin_ext;
  output wire [NUM_PORTS*WTS_TAS_TIME_W-1:0] admin_base;
  output wire [NUM_PORTS-1:0] change_req;
  output wire [NUM_PORTS-1:0] tbl_valid;
  output wire tbl_write;
  output wire tbl_oper;
  output wire [WTS_TAS_ENTRY_INDEX_W-1:0] tbl_entry;
  output wire [WTS_TAS_WORD_W-1:0] tbl_wdata;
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
  reg [NUM_PORTS-1:0] regs_change_q;

  // Table request in progress
  reg tbl_busy_q;
  reg tbl_local_q;
  reg [PORT_INDEX_W-1:0] tbl_port_q;
  reg [WTS_TBL_STATUS_W-1:0] tbl_local_status_q;
  reg [NUM_PORTS-1:0] tbl_valid_q;
  reg tbl_write_q;
  reg tbl_oper_q;
  reg [WTS_TAS_ENTRY_INDEX_W-1:0] tbl_entry_q;
  reg [WTS_TAS_WORD_W-1:0] tbl_wdata_q;
  reg tbl_ack_q;
  reg [WTS_TAS_WORD_W-1:0] tbl_rdata_q;
  reg [WTS_TBL_STATUS_W-1:0] tbl_status_q;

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
  wire [WTS_TAS_TIME_W-1:0] oper_base_port =
      port_oper_base[regs_port_index*WTS_TAS_TIME_W+:WTS_TAS_TIME_W];
  wire [WTS_TAS_TIME_W-1:0] change_time_port =
      port_change_time[regs_port_index*WTS_TAS_TIME_W+:WTS_TAS_TIME_W];

  // One OPER_MAX_SDU word per class
  localparam integer SDU_SPAN_LSB = WTS_TC_W + 2;
  wire regs_sdu_hit = (regs_offset[WINDOW_OFFSET_W-1:SDU_SPAN_LSB] ==
      WTS_TAS_REG_OPER_MAX_SDU[WINDOW_OFFSET_W-1:SDU_SPAN_LSB]) && (regs_offset[1:0] == 2'b00);
  wire [WTS_TC_W-1:0] regs_sdu_tc = regs_offset[2+:WTS_TC_W];
  wire [WTS_NUM_TC*WTS_LEN_W-1:0] regs_sdu_port =
      port_oper_max_sdu[regs_port_index*WTS_NUM_TC*WTS_LEN_W+:WTS_NUM_TC*WTS_LEN_W];
  wire [WTS_LEN_W-1:0] regs_sdu_value = regs_sdu_port[regs_sdu_tc*WTS_LEN_W+:WTS_LEN_W];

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
      WTS_TAS_REG_OPER_LIST_LEN: begin
        regs_read_word[WTS_TAS_LIST_LEN_W-1:0] =
            port_oper_len[regs_port_index*WTS_TAS_LIST_LEN_W+:WTS_TAS_LIST_LEN_W];
      end
      WTS_TAS_REG_OPER_CYCLE_TIME: begin
        regs_read_word = port_oper_cycle[regs_port_index*WTS_TAS_INTERVAL_W+:WTS_TAS_INTERVAL_W];
      end
      WTS_TAS_REG_OPER_CYCLE_EXT: begin
        regs_read_word = port_oper_ext[regs_port_index*WTS_TAS_INTERVAL_W+:WTS_TAS_INTERVAL_W];
      end
      WTS_TAS_REG_OPER_BASE_NS: begin
        regs_read_word[WTS_TAS_NS_W-1:0] = oper_base_port[WTS_TAS_NS_W-1:0];
      end
      WTS_TAS_REG_OPER_BASE_SEC_LO: begin
        regs_read_word = oper_base_port[WTS_TAS_NS_W+:WTS_AXI_DATA_W];
      end
      WTS_TAS_REG_OPER_BASE_SEC_HI: begin
        regs_read_word[WTS_TAS_SEC_HI_W-1:0] =
            oper_base_port[WTS_TAS_NS_W+WTS_AXI_DATA_W+:WTS_TAS_SEC_HI_W];
      end
      WTS_TAS_REG_CHANGE_TIME_NS: begin
        regs_read_word[WTS_TAS_NS_W-1:0] = change_time_port[WTS_TAS_NS_W-1:0];
      end
      WTS_TAS_REG_CHANGE_TIME_SEC_LO: begin
        regs_read_word = change_time_port[WTS_TAS_NS_W+:WTS_AXI_DATA_W];
      end
      WTS_TAS_REG_CHANGE_TIME_SEC_HI: begin
        regs_read_word[WTS_TAS_SEC_HI_W-1:0] =
            change_time_port[WTS_TAS_NS_W+WTS_AXI_DATA_W+:WTS_TAS_SEC_HI_W];
      end
      WTS_TAS_REG_STATUS: begin
        regs_read_word[WTS_TAS_STATUS_W-1:0] =
            port_status[regs_port_index*WTS_TAS_STATUS_W+:WTS_TAS_STATUS_W];
      end
      WTS_TAS_REG_CHANGE_ERRORS: begin
        regs_read_word = port_change_errors[regs_port_index*WTS_TAS_COUNT_W+:WTS_TAS_COUNT_W];
      end
      WTS_TAS_REG_LATE_FRAMES: begin
        regs_read_word = port_late_frames[regs_port_index*WTS_TAS_COUNT_W+:WTS_TAS_COUNT_W];
      end
      default: begin
        regs_mapped = regs_sdu_hit;
        regs_read_word[WTS_LEN_W-1:0] = regs_sdu_hit ? regs_sdu_value : {WTS_LEN_W{1'b0}};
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

  // Configuration change pulse, a cycle after the write
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_change_q <= {NUM_PORTS{1'b0}};
    end else begin
      regs_change_q <= {NUM_PORTS{1'b0}};
      if (regs_write && regs_offset == WTS_TAS_REG_GATE_CTRL &&
          csr_reg_wdata[WTS_TAS_GATE_CTRL_CONFIG_CHANGE]) begin
        regs_change_q[regs_port_index] <= 1'b1;
      end
    end
  end

  // Answer one cycle after the request
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_ack_q   <= 1'b0;
      regs_err_q   <= 1'b0;
      regs_rdata_q <= ZERO_WORD;
    end else begin
      regs_ack_q <= regs_request;
      regs_err_q <= regs_request && !(regs_port_ok && regs_mapped);
      regs_rdata_q <= (regs_request && !csr_reg_write && regs_port_ok) ? regs_read_word : ZERO_WORD;
    end
  end

  // Decode a gate list request
  wire tbl_request = csr_tbl_valid && (csr_tbl_id == WTS_TBL_GATE_LIST);
  wire [WTS_PORT_W-1:0] tbl_req_port = csr_tbl_index[WTS_TAS_TBL_PORT_LSB+:WTS_PORT_W];
  wire tbl_req_index_ok = (tbl_req_port <= LAST_PORT) &&
      (csr_tbl_index[WTS_TAS_TBL_OPER_BIT-1:WTS_TAS_TBL_PORT_LSB+WTS_PORT_W] == 3'd0);
  wire tbl_req_op_ok = (csr_tbl_op == WTS_TBL_OP_READ) || (csr_tbl_op == WTS_TBL_OP_WRITE);
  wire [WTS_TAS_WORD_W-1:0] tbl_req_word = {
    csr_tbl_wdata[WTS_TAS_ENTRY_INTERVAL_LSB+:WTS_TAS_INTERVAL_W],
    csr_tbl_wdata[WTS_TAS_ENTRY_OP_LSB+:WTS_TAS_ENTRY_OP_W],
    csr_tbl_wdata[WTS_TAS_ENTRY_GATES_LSB+:WTS_NUM_TC]
  };
  wire tbl_port_done = |port_tbl_done;
  wire [WTS_TAS_WORD_W-1:0] tbl_port_word = port_tbl_rdata[tbl_port_q*WTS_TAS_WORD_W+:WTS_TAS_WORD_W];
  wire [WTS_TBL_STATUS_W-1:0] tbl_port_status =
      port_tbl_status[tbl_port_q*WTS_TBL_STATUS_W+:WTS_TBL_STATUS_W];

  // Forward to the port, or answer a bad request once init is done
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_busy_q <= 1'b0;
      tbl_local_q <= 1'b0;
      tbl_port_q <= {PORT_INDEX_W{1'b0}};
      tbl_local_status_q <= WTS_TBL_OK;
      tbl_valid_q <= {NUM_PORTS{1'b0}};
      tbl_write_q <= 1'b0;
      tbl_oper_q <= 1'b0;
      tbl_entry_q <= {WTS_TAS_ENTRY_INDEX_W{1'b0}};
      tbl_ack_q <= 1'b0;
      tbl_status_q <= WTS_TBL_OK;
    end else begin
      tbl_valid_q <= {NUM_PORTS{1'b0}};
      tbl_ack_q   <= 1'b0;
      if (tbl_request) begin
        tbl_busy_q <= 1'b1;
        tbl_local_q <= !tbl_req_op_ok || !tbl_req_index_ok;
        tbl_local_status_q <= !tbl_req_op_ok ? WTS_TBL_BAD_OP : WTS_TBL_BAD_INDEX;
        tbl_port_q <= tbl_req_port[PORT_INDEX_W-1:0];
        tbl_write_q <= (csr_tbl_op == WTS_TBL_OP_WRITE);
        tbl_oper_q <= csr_tbl_index[WTS_TAS_TBL_OPER_BIT];
        tbl_entry_q <= csr_tbl_index[WTS_TAS_ENTRY_INDEX_W-1:0];
        if (tbl_req_op_ok && tbl_req_index_ok) begin
          tbl_valid_q[tbl_req_port[PORT_INDEX_W-1:0]] <= 1'b1;
        end
      end else if (tbl_busy_q && tbl_local_q && port_init_done) begin
        tbl_busy_q <= 1'b0;
        tbl_ack_q <= 1'b1;
        tbl_status_q <= tbl_local_status_q;
      end else if (tbl_busy_q && !tbl_local_q && tbl_port_done) begin
        tbl_busy_q <= 1'b0;
        tbl_ack_q <= 1'b1;
        tbl_status_q <= tbl_port_status;
      end
    end
  end

  always @(posedge clk) begin
    if (tbl_request) begin
      tbl_wdata_q <= tbl_req_word;
    end
    if (tbl_busy_q && !tbl_local_q && tbl_port_done) begin
      tbl_rdata_q <= tbl_port_word;
    end else if (tbl_request) begin
      tbl_rdata_q <= {WTS_TAS_WORD_W{1'b0}};
    end
  end

  // Spread the list word over the fields of a table entry
  wire [WTS_TBL_DATA_W-1:0] tbl_entry_rdata = {
    {(WTS_TBL_DATA_W - WTS_TAS_ENTRY_INTERVAL_LSB - WTS_TAS_INTERVAL_W) {1'b0}},
    tbl_rdata_q[WTS_TAS_WORD_INTERVAL_LSB+:WTS_TAS_INTERVAL_W],
    {(WTS_TAS_ENTRY_INTERVAL_LSB - WTS_TAS_ENTRY_OP_LSB - WTS_TAS_ENTRY_OP_W) {1'b0}},
    tbl_rdata_q[WTS_TAS_WORD_OP_LSB+:WTS_TAS_ENTRY_OP_W],
    tbl_rdata_q[WTS_TAS_WORD_GATES_LSB+:WTS_NUM_TC]
  };

  assign tas_reg_ack = regs_ack_q;
  assign tas_reg_err = regs_err_q;
  assign tas_reg_rdata = regs_rdata_q;
  assign tas_tbl_ack = tbl_ack_q;
  assign tas_tbl_rdata = tbl_entry_rdata;
  assign tas_tbl_status = tbl_status_q;

  // Admin values to the ports, nanoseconds at or above 10^9 kept invalid
  genvar p;
  generate
    for (p = 0; p < NUM_PORTS; p = p + 1) begin : g_admin
      wire [WTS_AXI_DATA_W-1:0] base_ns = regs_admin_base_ns[p*WTS_AXI_DATA_W+:WTS_AXI_DATA_W];
      wire base_ns_ok = base_ns < {2'd0, WTS_TAS_NS_PER_SEC};
      assign admin_base[p*WTS_TAS_TIME_W+:WTS_TAS_TIME_W] = {
        regs_admin_base_sec_hi[p*WTS_TAS_SEC_HI_W+:WTS_TAS_SEC_HI_W],
        regs_admin_base_sec_lo[p*WTS_AXI_DATA_W+:WTS_AXI_DATA_W],
        base_ns_ok ? base_ns[WTS_TAS_NS_W-1:0] : {WTS_TAS_NS_W{1'b1}}
      };
    end
  endgenerate

  assign admin_enable = regs_gate_enable;
  assign admin_gates = regs_admin_gates;
  assign admin_len = regs_admin_list_len;
  assign admin_cycle = regs_admin_cycle_time;
  assign admin_ext = regs_admin_cycle_ext;
  assign change_req = regs_change_q;
  assign tbl_valid = tbl_valid_q;
  assign tbl_write = tbl_write_q;
  assign tbl_oper = tbl_oper_q;
  assign tbl_entry = tbl_entry_q;
  assign tbl_wdata = tbl_wdata_q;

endmodule

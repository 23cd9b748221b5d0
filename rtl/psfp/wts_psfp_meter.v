// Flow meters

module wts_psfp_meter (
    clk,
    rst_n,
    rx_slot_first,
    frame_valid,
    frame_meter,
    frame_len,
    frame_dei,
    frame_consume,
    meter_tbl_valid,
    csr_tbl_op,
    csr_tbl_index,
    csr_tbl_wdata,
    meter_tbl_ack,
    meter_tbl_rdata,
    meter_tbl_status,
    meter_drop,
    meter_init_done
);

  `include "wts_defs.vh"
  `include "wts_regs.vh"
  `include "wts_psfp.vh"

  localparam [WTS_METER_W-1:0] LAST_METER = WTS_NUM_METERS[WTS_METER_W-1:0] - 1'b1;
  localparam integer LEN_UNITS_W = WTS_LEN_W + 1 + WTS_METER_FRAC_W;
  localparam integer SUM_W = WTS_METER_BUCKET_W + 4;

  // Management states
  localparam [1:0] MGMT_IDLE = 2'd0;
  localparam [1:0] MGMT_CHECK = 2'd1;
  localparam [1:0] MGMT_ISSUE = 2'd2;
  localparam [1:0] MGMT_WAIT = 2'd3;

  input wire clk;
  input wire rst_n;
  input wire rx_slot_first;
  input wire frame_valid;
  input wire [WTS_METER_W-1:0] frame_meter;
  input wire [WTS_LEN_W-1:0] frame_len;
  input wire frame_dei;
  input wire frame_consume;
  input wire meter_tbl_valid;
  input wire [WTS_TBL_OP_W-1:0] csr_tbl_op;
  input wire [WTS_TBL_INDEX_W-1:0] csr_tbl_index;
  input wire [WTS_TBL_DATA_W-1:0] csr_tbl_wdata;
  output reg meter_tbl_ack;
  output reg [WTS_TBL_DATA_W-1:0] meter_tbl_rdata;
  output reg [WTS_TBL_STATUS_W-1:0] meter_tbl_status;
  output wire meter_drop;
  output reg meter_init_done;

  reg [1:0] mgmt_state;
  reg [WTS_TBL_OP_W-1:0] mgmt_op;
  reg [WTS_TBL_INDEX_W-1:0] mgmt_index;
  reg [WTS_TBL_DATA_W-1:0] mgmt_wdata;
  reg [1:0] mgmt_wait;
  reg [WTS_METER_W-1:0] sweep_index;
  reg [WTS_METER_W-1:0] scan_index;
  reg scan_skip;

  // Operation issue: refresh in the first cycle of a slot, frame or table
  // request in the second
  wire mgmt_state_index = mgmt_index[WTS_METER_TBL_STATE_BIT];
  wire mgmt_issue = meter_init_done && (mgmt_state == MGMT_ISSUE) && rx_slot_first && !frame_valid;
  reg [WTS_METER_OP_W-1:0] op_p0;
  reg [WTS_METER_W-1:0] meter_p0;

  always @(*) begin
    op_p0 = WTS_METER_OP_NONE;
    meter_p0 = scan_index;
    if (meter_init_done) begin
      if (!rx_slot_first) begin
        op_p0 = scan_skip ? WTS_METER_OP_NONE : WTS_METER_OP_REFRESH;
      end else if (frame_valid) begin
        op_p0 = WTS_METER_OP_FRAME;
        meter_p0 = frame_meter;
      end else if (mgmt_issue) begin
        meter_p0 = mgmt_index[WTS_METER_W-1:0];
        if (mgmt_op == WTS_TBL_OP_READ) begin
          op_p0 = WTS_METER_OP_READ;
        end else if (mgmt_state_index) begin
          op_p0 = WTS_METER_OP_WRITE_STATE;
        end else begin
          op_p0 = WTS_METER_OP_WRITE_CONFIG;
        end
      end
    end
  end

  // A refresh of the meter just used by the frame or table request is folded
  // into that operation, because its result would come too late to forward.
  wire fold_p0 = rx_slot_first && (op_p0 != WTS_METER_OP_NONE) && (meter_p0 == scan_index);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_index <= {WTS_METER_W{1'b0}};
      scan_skip  <= 1'b0;
    end else begin
      if (!rx_slot_first) begin
        scan_index <= scan_index + 1'b1;
        scan_skip  <= 1'b0;
      end else begin
        scan_skip <= fold_p0;
      end
    end
  end

  // Stage 1: RAM data and forwarding
  reg [WTS_METER_OP_W-1:0] op_p1;
  reg [WTS_METER_W-1:0] meter_p1;
  reg [WTS_LEN_W-1:0] len_p1;
  reg dei_p1;
  reg fold_p1;
  reg [WTS_METER_OP_W-1:0] op_p2;
  reg [WTS_METER_W-1:0] meter_p2;
  reg [WTS_LEN_W-1:0] len_p2;
  reg dei_p2;
  reg [WTS_METER_E_W-1:0] word_p2;
  reg write_p3;
  reg [WTS_METER_W-1:0] meter_p3;
  reg [WTS_METER_E_W-1:0] word_p3;
  reg [WTS_METER_E_W-1:0] word_p4;
  reg forward_p2;
  reg forward_p3;
  reg forward_p4;
  wire [WTS_METER_E_W-1:0] ram_rdata;

  // Match the meter against the operations ahead a cycle early, so that the
  // forwarding selects come from flops.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_p1 <= WTS_METER_OP_NONE;
      op_p2 <= WTS_METER_OP_NONE;
      write_p3 <= 1'b0;
      forward_p2 <= 1'b0;
      forward_p3 <= 1'b0;
      forward_p4 <= 1'b0;
    end else begin
      op_p1 <= op_p0;
      op_p2 <= op_p1;
      write_p3 <= (op_p2 != WTS_METER_OP_NONE);
      forward_p2 <= (op_p1 == WTS_METER_OP_REFRESH) && (meter_p1 == meter_p0);
      forward_p3 <= (op_p2 != WTS_METER_OP_NONE) && (meter_p2 == meter_p0);
      forward_p4 <= write_p3 && (meter_p3 == meter_p0);
    end
  end

  always @(posedge clk) begin
    meter_p1 <= meter_p0;
    len_p1   <= frame_len;
    dei_p1   <= frame_dei;
    fold_p1  <= fold_p0;
  end

  wire [WTS_METER_E_W-1:0] word_p1 = forward_p2 ? word_p2 : forward_p3 ? word_p3 :
      forward_p4 ? word_p4 : ram_rdata;

  // Refresh: add CIR to the committed bucket, its overflow (when coupled) and
  // EIR to the excess bucket, each limited to its burst size
  wire [WTS_METER_RATE_W-1:0] cir_p1 = word_p1[WTS_METER_E_CIR_LSB+:WTS_METER_RATE_W];
  wire [WTS_METER_RATE_W-1:0] eir_p1 = word_p1[WTS_METER_E_EIR_LSB+:WTS_METER_RATE_W];
  wire [WTS_METER_BUCKET_W-1:0] cbs_units_p1 = {
    word_p1[WTS_METER_E_CBS_LSB+:WTS_METER_BURST_W], {WTS_METER_FRAC_W{1'b0}}
  };
  wire [WTS_METER_BUCKET_W-1:0] ebs_units_p1 = {
    word_p1[WTS_METER_E_EBS_LSB+:WTS_METER_BURST_W], {WTS_METER_FRAC_W{1'b0}}
  };
  wire [WTS_METER_BUCKET_W-1:0] c_p1 = word_p1[WTS_METER_E_C_LSB+:WTS_METER_BUCKET_W];
  wire [WTS_METER_BUCKET_W-1:0] e_p1 = word_p1[WTS_METER_E_E_LSB+:WTS_METER_BUCKET_W];
  wire coupling_p1 = word_p1[WTS_METER_E_COUPLING_LSB];

  // Widen the operands, so that ~x adds as -x - 1 and a margin is negative
  // exactly when its sum does not exceed the burst size
  wire [SUM_W-1:0] cir_wide_p1 = {{(SUM_W - WTS_METER_RATE_W) {1'b0}}, cir_p1};
  wire [SUM_W-1:0] eir_wide_p1 = {{(SUM_W - WTS_METER_RATE_W) {1'b0}}, eir_p1};
  wire [SUM_W-1:0] c_wide_p1 = {{(SUM_W - WTS_METER_BUCKET_W) {1'b0}}, c_p1};
  wire [SUM_W-1:0] e_wide_p1 = {{(SUM_W - WTS_METER_BUCKET_W) {1'b0}}, e_p1};
  wire [SUM_W-1:0] cbs_wide_p1 = {{(SUM_W - WTS_METER_BUCKET_W) {1'b0}}, cbs_units_p1};
  wire [SUM_W-1:0] ebs_wide_p1 = {{(SUM_W - WTS_METER_BUCKET_W) {1'b0}}, ebs_units_p1};

  // Form every candidate sum and margin in parallel and select by the signs,
  // to keep the stage one add deep. A sum is only kept when it does not
  // exceed its burst size, so its upper bits go unused.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SUM_W-1:0] c_sum_p1 = c_wide_p1 + cir_wide_p1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SUM_W-1:0] c_margin_p1 = c_wide_p1 + cir_wide_p1 + ~cbs_wide_p1;
  wire [SUM_W-1:0] e_plain_p1 = e_wide_p1 + eir_wide_p1;
  wire [SUM_W-1:0] e_plain_margin_p1 = e_wide_p1 + eir_wide_p1 + ~ebs_wide_p1;
  wire [SUM_W-1:0] e_coupled_p1 = e_wide_p1 + eir_wide_p1 + c_wide_p1 + cir_wide_p1 +
      ~cbs_wide_p1 + 1'b1;
  wire [SUM_W-1:0] e_coupled_margin_p1 = e_wide_p1 + eir_wide_p1 + c_wide_p1 + cir_wide_p1 +
      ~cbs_wide_p1 + ~ebs_wide_p1 + 1'b1;

  // Choose the buckets by the signs of the margins
  wire c_full_p1 = !c_margin_p1[SUM_W-1];
  wire take_overflow_p1 = coupling_p1 && c_full_p1;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SUM_W-1:0] e_sum_p1 = take_overflow_p1 ? e_coupled_p1 : e_plain_p1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire e_full_p1 = take_overflow_p1 ? !e_coupled_margin_p1[SUM_W-1] : !e_plain_margin_p1[SUM_W-1];
  wire refresh_p1 = (op_p1 == WTS_METER_OP_REFRESH) || fold_p1;
  reg [WTS_METER_E_W-1:0] refreshed_p1;

  always @(*) begin
    refreshed_p1 = word_p1;
    if (refresh_p1) begin
      refreshed_p1[WTS_METER_E_C_LSB+:WTS_METER_BUCKET_W] =
          c_full_p1 ? cbs_units_p1 : c_sum_p1[WTS_METER_BUCKET_W-1:0];
      refreshed_p1[WTS_METER_E_E_LSB+:WTS_METER_BUCKET_W] =
          e_full_p1 ? ebs_units_p1 : e_sum_p1[WTS_METER_BUCKET_W-1:0];
    end
  end

  always @(posedge clk) begin
    meter_p2 <= meter_p1;
    len_p2   <= len_p1;
    dei_p2   <= dei_p1;
    word_p2  <= refreshed_p1;
  end

  // Stage 2: color the frame, or apply the table request
  wire [WTS_METER_BUCKET_W-1:0] c_p2 = word_p2[WTS_METER_E_C_LSB+:WTS_METER_BUCKET_W];
  wire [WTS_METER_BUCKET_W-1:0] e_p2 = word_p2[WTS_METER_E_E_LSB+:WTS_METER_BUCKET_W];
  wire [WTS_LEN_W:0] wire_len_p2 = {1'b0, len_p2} + WTS_FCS_BYTES[WTS_LEN_W:0];
  wire [WTS_METER_BUCKET_W-1:0] len_units_p2 = {
    {(WTS_METER_BUCKET_W - LEN_UNITS_W) {1'b0}}, wire_len_p2, {WTS_METER_FRAC_W{1'b0}}
  };
  wire declared_yellow_p2 = dei_p2 && word_p2[WTS_METER_E_AWARE_LSB];
  wire mark_red_p2 = word_p2[WTS_METER_E_MARK_RED_LSB];
  wire green_p2 = !mark_red_p2 && !declared_yellow_p2 && (len_units_p2 <= c_p2);
  wire yellow_p2 = !mark_red_p2 && !green_p2 && (len_units_p2 <= e_p2);
  wire red_p2 = !green_p2 && !yellow_p2;
  wire take_p2 = (op_p2 == WTS_METER_OP_FRAME) && frame_consume;

  assign meter_drop = take_p2 && (red_p2 || (yellow_p2 && word_p2[WTS_METER_E_DROP_YELLOW_LSB]));

  reg [WTS_METER_E_W-1:0] result_p2;

  always @(*) begin
    result_p2 = word_p2;
    case (op_p2)
      WTS_METER_OP_FRAME: begin
        if (take_p2 && green_p2) begin
          result_p2[WTS_METER_E_C_LSB+:WTS_METER_BUCKET_W] = c_p2 - len_units_p2;
        end else if (take_p2 && yellow_p2) begin
          result_p2[WTS_METER_E_E_LSB+:WTS_METER_BUCKET_W] = e_p2 - len_units_p2;
        end else if (take_p2 && word_p2[WTS_METER_E_MARK_RED_EN_LSB]) begin
          result_p2[WTS_METER_E_MARK_RED_LSB] = 1'b1;
        end
      end
      WTS_METER_OP_WRITE_CONFIG: begin
        result_p2[WTS_METER_E_CIR_LSB+:WTS_METER_RATE_W] =
            mgmt_wdata[WTS_METER_T_CIR_LSB+:WTS_METER_RATE_W];
        result_p2[WTS_METER_E_EIR_LSB+:WTS_METER_RATE_W] =
            mgmt_wdata[WTS_METER_T_EIR_LSB+:WTS_METER_RATE_W];
        result_p2[WTS_METER_E_CBS_LSB+:WTS_METER_BURST_W] =
            mgmt_wdata[WTS_METER_T_CBS_LSB+:WTS_METER_BURST_W];
        result_p2[WTS_METER_E_EBS_LSB+:WTS_METER_BURST_W] =
            mgmt_wdata[WTS_METER_T_EBS_LSB+:WTS_METER_BURST_W];
        result_p2[WTS_METER_E_COUPLING_LSB] = mgmt_wdata[WTS_METER_T_COUPLING_LSB];
        result_p2[WTS_METER_E_AWARE_LSB] = mgmt_wdata[WTS_METER_T_AWARE_LSB];
        result_p2[WTS_METER_E_DROP_YELLOW_LSB] = mgmt_wdata[WTS_METER_T_DROP_YELLOW_LSB];
        result_p2[WTS_METER_E_MARK_RED_EN_LSB] = mgmt_wdata[WTS_METER_T_MARK_RED_EN_LSB];
        result_p2[WTS_METER_E_C_LSB+:WTS_METER_BUCKET_W] = {
          mgmt_wdata[WTS_METER_T_CBS_LSB+:WTS_METER_BURST_W], {WTS_METER_FRAC_W{1'b0}}
        };
        result_p2[WTS_METER_E_E_LSB+:WTS_METER_BUCKET_W] = {
          mgmt_wdata[WTS_METER_T_EBS_LSB+:WTS_METER_BURST_W], {WTS_METER_FRAC_W{1'b0}}
        };
        result_p2[WTS_METER_E_MARK_RED_LSB] = 1'b0;
      end
      WTS_METER_OP_WRITE_STATE: begin
        result_p2[WTS_METER_E_C_LSB+:WTS_METER_BUCKET_W] =
            mgmt_wdata[WTS_METER_T_C_LSB+:WTS_METER_BUCKET_W];
        result_p2[WTS_METER_E_E_LSB+:WTS_METER_BUCKET_W] =
            mgmt_wdata[WTS_METER_T_E_LSB+:WTS_METER_BUCKET_W];
        result_p2[WTS_METER_E_MARK_RED_LSB] = mgmt_wdata[WTS_METER_T_MARK_RED_LSB];
      end
      default: begin
      end
    endcase
  end

  // Stages 3 and 4: write back, and keep the written word for forwarding
  always @(posedge clk) begin
    meter_p3 <= meter_p2;
    word_p3  <= result_p2;
    word_p4  <= word_p3;
  end

  wire sweep = !meter_init_done;

  wts_ram_1r1w #(
      .WIDTH(WTS_METER_E_W),
      .DEPTH(WTS_NUM_METERS)
  ) u_meters (
      .clk(clk),
      .rd_en(op_p0 != WTS_METER_OP_NONE),
      .rd_addr(meter_p0),
      .rd_data(ram_rdata),
      .wr_en(sweep || write_p3),
      .wr_addr(sweep ? sweep_index : meter_p3),
      .wr_data(sweep ? {WTS_METER_E_W{1'b0}} : word_p3)
  );

  // Init sweep
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_index <= {WTS_METER_W{1'b0}};
      meter_init_done <= 1'b0;
    end else if (sweep) begin
      sweep_index <= sweep_index + 1'b1;
      if (sweep_index == LAST_METER) begin
        meter_init_done <= 1'b1;
      end
    end
  end

  // Table requests
  wire mgmt_op_known = (mgmt_op == WTS_TBL_OP_READ) || (mgmt_op == WTS_TBL_OP_WRITE);
  wire mgmt_index_ok = (mgmt_index[WTS_METER_TBL_STATE_BIT-1:WTS_METER_W] == 0);
  reg [WTS_TBL_DATA_W-1:0] read_data;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mgmt_state <= MGMT_IDLE;
      mgmt_wait <= 2'd0;
      meter_tbl_ack <= 1'b0;
      meter_tbl_status <= WTS_TBL_OK;
    end else begin
      meter_tbl_ack <= 1'b0;
      case (mgmt_state)
        MGMT_IDLE: begin
          if (meter_tbl_valid) begin
            mgmt_state <= MGMT_CHECK;
          end
        end
        MGMT_CHECK: begin
          if (meter_init_done) begin
            if (!mgmt_op_known) begin
              meter_tbl_ack <= 1'b1;
              meter_tbl_status <= WTS_TBL_BAD_OP;
              mgmt_state <= MGMT_IDLE;
            end else if (!mgmt_index_ok) begin
              meter_tbl_ack <= 1'b1;
              meter_tbl_status <= WTS_TBL_BAD_INDEX;
              mgmt_state <= MGMT_IDLE;
            end else begin
              mgmt_state <= MGMT_ISSUE;
            end
          end
        end
        MGMT_ISSUE: begin
          if (mgmt_issue) begin
            mgmt_state <= MGMT_WAIT;
            mgmt_wait  <= 2'd2;
          end
        end
        default: begin
          mgmt_wait <= mgmt_wait - 1'b1;
          if (mgmt_wait == 2'd0) begin
            meter_tbl_ack <= 1'b1;
            meter_tbl_status <= WTS_TBL_OK;
            mgmt_state <= MGMT_IDLE;
          end
        end
      endcase
    end
  end

  // Read data is the entry after the refresh a read may have folded in
  always @(*) begin
    read_data = {WTS_TBL_DATA_W{1'b0}};
    if (mgmt_state_index) begin
      read_data[WTS_METER_T_C_LSB+:WTS_METER_BUCKET_W] =
          word_p2[WTS_METER_E_C_LSB+:WTS_METER_BUCKET_W];
      read_data[WTS_METER_T_E_LSB+:WTS_METER_BUCKET_W] =
          word_p2[WTS_METER_E_E_LSB+:WTS_METER_BUCKET_W];
      read_data[WTS_METER_T_MARK_RED_LSB] = word_p2[WTS_METER_E_MARK_RED_LSB];
    end else begin
      read_data[WTS_METER_T_CIR_LSB+:WTS_METER_RATE_W] =
          word_p2[WTS_METER_E_CIR_LSB+:WTS_METER_RATE_W];
      read_data[WTS_METER_T_EIR_LSB+:WTS_METER_RATE_W] =
          word_p2[WTS_METER_E_EIR_LSB+:WTS_METER_RATE_W];
      read_data[WTS_METER_T_CBS_LSB+:WTS_METER_BURST_W] =
          word_p2[WTS_METER_E_CBS_LSB+:WTS_METER_BURST_W];
      read_data[WTS_METER_T_EBS_LSB+:WTS_METER_BURST_W] =
          word_p2[WTS_METER_E_EBS_LSB+:WTS_METER_BURST_W];
      read_data[WTS_METER_T_COUPLING_LSB] = word_p2[WTS_METER_E_COUPLING_LSB];
      read_data[WTS_METER_T_AWARE_LSB] = word_p2[WTS_METER_E_AWARE_LSB];
      read_data[WTS_METER_T_DROP_YELLOW_LSB] = word_p2[WTS_METER_E_DROP_YELLOW_LSB];
      read_data[WTS_METER_T_MARK_RED_EN_LSB] = word_p2[WTS_METER_E_MARK_RED_EN_LSB];
    end
  end

  always @(posedge clk) begin
    if (mgmt_state == MGMT_IDLE && meter_tbl_valid) begin
      mgmt_op <= csr_tbl_op;
      mgmt_index <= csr_tbl_index;
      mgmt_wdata <= csr_tbl_wdata;
    end
    if (op_p2 == WTS_METER_OP_READ) begin
      meter_tbl_rdata <= read_data;
    end else if (meter_tbl_ack) begin
      meter_tbl_rdata <= {WTS_TBL_DATA_W{1'b0}};
    end
  end

endmodule

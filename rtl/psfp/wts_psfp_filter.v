// Stream filters

module wts_psfp_filter (
    clk,
    rst_n,
    prs_ph_valid,
    prs_ph,
    prs_end_valid,
    prs_end,
    filter_tbl_valid,
    csr_tbl_op,
    csr_tbl_index,
    csr_tbl_wdata,
    filter_tbl_ack,
    filter_tbl_rdata,
    filter_tbl_status,
    psfp_sf_valid,
    psfp_sf,
    psfp_end_valid,
    psfp_end,
    psfp_stat_valid,
    psfp_stat,
    psfp_init_done,
    psfp_irq_blocked,
    gate_state,
    invalid_valid,
    invalid_gate,
    charge_select,
    charge_valid,
    charge_gate,
    charge_len,
    charge_exceeded,
    meter_valid,
    meter_id,
    meter_len,
    meter_dei,
    meter_consume,
    meter_drop
);

  parameter integer NUM_PORTS = 12;

  `include "wts_defs.vh"
  `include "wts_regs.vh"
  `include "wts_psfp.vh"

  localparam integer NUM_STREAMS = 2 * NUM_PORTS;
  localparam integer STREAM_SEL_W = $clog2(NUM_STREAMS);
  localparam integer FILTER_W = WTS_HANDLE_W;
  localparam [FILTER_W-1:0] LAST_FILTER = WTS_NUM_FILTERS[FILTER_W-1:0] - 1'b1;
  localparam [WTS_TBL_INDEX_W-1:0] INDEX_LIMIT = WTS_NUM_FILTERS[WTS_TBL_INDEX_W-1:0];

  // Management states
  localparam [1:0] MGMT_IDLE = 2'd0;
  localparam [1:0] MGMT_CHECK = 2'd1;
  localparam [1:0] MGMT_ACCESS = 2'd2;
  localparam [1:0] MGMT_CAPTURE = 2'd3;

  input wire clk;
  input wire rst_n;
  input wire prs_ph_valid;
  input wire [WTS_PH_W-1:0] prs_ph;
  input wire prs_end_valid;
  input wire [WTS_END_W-1:0] prs_end;
  input wire filter_tbl_valid;
  input wire [WTS_TBL_OP_W-1:0] csr_tbl_op;
  input wire [WTS_TBL_INDEX_W-1:0] csr_tbl_index;
  input wire [WTS_TBL_DATA_W-1:0] csr_tbl_wdata;
  output reg filter_tbl_ack;
  output reg [WTS_TBL_DATA_W-1:0] filter_tbl_rdata;
  output reg [WTS_TBL_STATUS_W-1:0] filter_tbl_status;
  output reg psfp_sf_valid;
  output reg [WTS_SF_W-1:0] psfp_sf;
  output reg psfp_end_valid;
  output reg [WTS_END_W-1:0] psfp_end;
  output reg psfp_stat_valid;
  output reg [WTS_PSFPS_W-1:0] psfp_stat;
  output reg psfp_init_done;
  output reg psfp_irq_blocked;
  input wire [WTS_NUM_SGATES*WTS_SGATE_STATE_W-1:0] gate_state;
  output wire invalid_valid;
  output wire [WTS_SGATE_W-1:0] invalid_gate;
  output wire [WTS_SGATE_W-1:0] charge_select;
  output wire charge_valid;
  output wire [WTS_SGATE_W-1:0] charge_gate;
  output wire [WTS_LEN_W-1:0] charge_len;
  input wire charge_exceeded;
  output wire meter_valid;
  output wire [WTS_METER_W-1:0] meter_id;
  output wire [WTS_LEN_W-1:0] meter_len;
  output wire meter_dei;
  output reg meter_consume;
  input wire meter_drop;

  reg [WTS_NUM_FILTERS-1:0] filter_blocked;
  reg [1:0] mgmt_state;
  reg [WTS_TBL_OP_W-1:0] mgmt_op;
  reg [FILTER_W-1:0] mgmt_index;
  reg [WTS_TBL_DATA_W-1:0] mgmt_wdata;
  reg mgmt_index_ok;
  reg [FILTER_W-1:0] sweep_index;

  // Header stage 1
  reg hdr_valid_h1;
  reg sid_hit_h1;
  reg [WTS_HANDLE_W-1:0] handle_h1;
  reg [STREAM_SEL_W-1:0] stream_h1;
  reg [WTS_PCP_W-1:0] pcp_h1;
  reg dei_h1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_valid_h1 <= 1'b0;
    end else begin
      hdr_valid_h1 <= prs_ph_valid;
    end
  end

  always @(posedge clk) begin
    sid_hit_h1 <= prs_ph[WTS_PH_SID_HIT_LSB];
    handle_h1 <= prs_ph[WTS_PH_HANDLE_LSB+:WTS_HANDLE_W];
    stream_h1 <= prs_ph[WTS_PH_STREAM_LSB+:STREAM_SEL_W];
    pcp_h1 <= prs_ph[WTS_PH_PCP_LSB+:WTS_PCP_W];
    dei_h1 <= prs_ph[WTS_PH_DEI_LSB];
  end

  // Filter RAM, headers read in the second cycle of their slot
  wire mgmt_go = (mgmt_state == MGMT_ACCESS) && !hdr_valid_h1;
  wire mgmt_write_go = mgmt_go && (mgmt_op == WTS_TBL_OP_WRITE);
  wire sweep = !psfp_init_done;
  wire [WTS_FILTER_E_W-1:0] ram_rdata;

  wire [WTS_FILTER_E_W-1:0] wdata_entry = {
    mgmt_wdata[WTS_FILTER_T_METER_ID_LSB+:WTS_METER_W],
    mgmt_wdata[WTS_FILTER_T_METER_EN_LSB],
    mgmt_wdata[WTS_FILTER_T_GATE_ID_LSB+:WTS_SGATE_W],
    mgmt_wdata[WTS_FILTER_T_GATE_EN_LSB],
    mgmt_wdata[WTS_FILTER_T_MAX_SDU_LSB+:WTS_LEN_W],
    mgmt_wdata[WTS_FILTER_T_PMASK_LSB+:WTS_PMASK_W],
    mgmt_wdata[WTS_FILTER_T_BLOCK_EN_LSB],
    mgmt_wdata[WTS_FILTER_T_VALID_LSB]
  };

  wire ram_en = sweep || hdr_valid_h1 || mgmt_go;
  wire ram_we = sweep || (!hdr_valid_h1 && mgmt_write_go);
  wire [FILTER_W-1:0] ram_addr = sweep ? sweep_index : hdr_valid_h1 ? handle_h1 : mgmt_index;
  wire [WTS_FILTER_E_W-1:0] ram_wdata = sweep ? {WTS_FILTER_E_W{1'b0}} : wdata_entry;

  wts_ram_1rw #(
      .WIDTH(WTS_FILTER_E_W),
      .DEPTH(WTS_NUM_FILTERS)
  ) u_filters (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // Header stage 2: does the filter apply, is it blocked
  reg hdr_valid_h2;
  reg sid_hit_h2;
  reg [WTS_HANDLE_W-1:0] handle_h2;
  reg [STREAM_SEL_W-1:0] stream_h2;
  reg [WTS_PCP_W-1:0] pcp_h2;
  reg dei_h2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_valid_h2 <= 1'b0;
    end else begin
      hdr_valid_h2 <= hdr_valid_h1;
    end
  end

  always @(posedge clk) begin
    sid_hit_h2 <= sid_hit_h1;
    handle_h2 <= handle_h1;
    stream_h2 <= stream_h1;
    pcp_h2 <= pcp_h1;
    dei_h2 <= dei_h1;
  end

  wire [WTS_PMASK_W-1:0] pmask_h2 = ram_rdata[WTS_FILTER_E_PMASK_LSB+:WTS_PMASK_W];
  wire applies_h2 = sid_hit_h2 && ram_rdata[WTS_FILTER_E_VALID_LSB] && pmask_h2[pcp_h2];
  wire blocked_h2 = applies_h2 && filter_blocked[handle_h2];

  // Stream gate of the filter, as it stands for the ptp_time of prs_ph
  wire [WTS_SGATE_W-1:0] gate_id_h2 = ram_rdata[WTS_FILTER_E_GATE_ID_LSB+:WTS_SGATE_W];
  wire [WTS_SGATE_STATE_W-1:0] gate_h2 = gate_state[gate_id_h2*WTS_SGATE_STATE_W+:WTS_SGATE_STATE_W];
  wire gated_h2 = applies_h2 && ram_rdata[WTS_FILTER_E_GATE_EN_LSB];
  wire gate_closed_h2 = gated_h2 && !gate_h2[WTS_SGATE_OPEN];
  wire ipv_valid_h2 = gated_h2 && !blocked_h2 && gate_h2[WTS_SGATE_OPEN] &&
      gate_h2[WTS_SGATE_IPV_VALID];
  wire metered_h2 = applies_h2 && ram_rdata[WTS_FILTER_E_METER_EN_LSB];

  // A header that finds its gate closed may close it for good
  assign invalid_valid = hdr_valid_h2 && gate_closed_h2 && !blocked_h2;
  assign invalid_gate  = gate_id_h2;
  wire [WTS_METER_W-1:0] meter_id_h2 = ram_rdata[WTS_FILTER_E_METER_ID_LSB+:WTS_METER_W];

  // Per-stream context for the end token
  reg [NUM_STREAMS-1:0] ctx_applies;
  reg [NUM_STREAMS-1:0] ctx_pass;
  reg [NUM_STREAMS-1:0] ctx_block_en;
  reg [NUM_STREAMS-1:0] ctx_blocked;
  reg [NUM_STREAMS-1:0] ctx_gate_closed;
  reg [NUM_STREAMS-1:0] ctx_gated;
  reg [NUM_STREAMS-1:0] ctx_metered;
  reg [NUM_STREAMS-1:0] ctx_dei;
  reg [WTS_HANDLE_W-1:0] ctx_handle[0:NUM_STREAMS-1];
  reg [WTS_LEN_W-1:0] ctx_max_sdu[0:NUM_STREAMS-1];
  reg [WTS_METER_W-1:0] ctx_meter[0:NUM_STREAMS-1];
  reg [WTS_SGATE_W-1:0] ctx_gate[0:NUM_STREAMS-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_applies <= {NUM_STREAMS{1'b0}};
      ctx_pass <= {NUM_STREAMS{1'b0}};
      ctx_block_en <= {NUM_STREAMS{1'b0}};
      ctx_blocked <= {NUM_STREAMS{1'b0}};
      ctx_gate_closed <= {NUM_STREAMS{1'b0}};
      ctx_gated <= {NUM_STREAMS{1'b0}};
      ctx_metered <= {NUM_STREAMS{1'b0}};
    end else if (hdr_valid_h2) begin
      ctx_applies[stream_h2] <= applies_h2;
      ctx_pass[stream_h2] <= !blocked_h2 && !gate_closed_h2;
      ctx_block_en[stream_h2] <= ram_rdata[WTS_FILTER_E_BLOCK_EN_LSB];
      ctx_blocked[stream_h2] <= blocked_h2;
      ctx_gate_closed[stream_h2] <= gate_closed_h2;
      ctx_gated[stream_h2] <= gated_h2;
      ctx_metered[stream_h2] <= metered_h2;
    end
  end

  always @(posedge clk) begin
    if (hdr_valid_h2) begin
      ctx_handle[stream_h2] <= handle_h2;
      ctx_max_sdu[stream_h2] <= ram_rdata[WTS_FILTER_E_MAX_SDU_LSB+:WTS_LEN_W];
      ctx_meter[stream_h2] <= meter_id_h2;
      ctx_gate[stream_h2] <= gate_id_h2;
      ctx_dei[stream_h2] <= dei_h2;
    end
  end

  // Header stage 3 and the filter result
  reg hdr_valid_h3;
  reg blocked_h3;
  reg gate_closed_h3;
  reg ipv_valid_h3;
  reg [WTS_PCP_W-1:0] ipv_h3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_valid_h3  <= 1'b0;
      psfp_sf_valid <= 1'b0;
    end else begin
      hdr_valid_h3  <= hdr_valid_h2;
      psfp_sf_valid <= hdr_valid_h3;
    end
  end

  always @(posedge clk) begin
    blocked_h3 <= blocked_h2;
    gate_closed_h3 <= gate_closed_h2;
    ipv_valid_h3 <= ipv_valid_h2;
    ipv_h3 <= gate_h2[WTS_SGATE_IPV_LSB+:WTS_PCP_W];
    psfp_sf <= {WTS_SF_W{1'b0}};
    psfp_sf[WTS_SF_PASS_LSB] <= !blocked_h3 && !gate_closed_h3;
    psfp_sf[WTS_SF_REASON_LSB+:WTS_REASON_W] <= blocked_h3 ? WTS_DROP_PSFP_BLOCKED :
        gate_closed_h3 ? WTS_DROP_PSFP_GATE : WTS_DROP_NONE;
    psfp_sf[WTS_SF_IPV_VALID_LSB] <= ipv_valid_h3;
    psfp_sf[WTS_SF_IPV_LSB+:WTS_PCP_W] <= ipv_valid_h3 ? ipv_h3 : {WTS_PCP_W{1'b0}};
  end

  // End stages 1 and 2
  reg end_valid_e1;
  reg end_valid_e2;
  reg [WTS_END_W-1:0] end_e1;
  reg [WTS_END_W-1:0] end_e2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_valid_e1 <= 1'b0;
      end_valid_e2 <= 1'b0;
    end else begin
      end_valid_e1 <= prs_end_valid;
      end_valid_e2 <= end_valid_e1;
    end
  end

  always @(posedge clk) begin
    end_e1 <= prs_end;
    end_e2 <= end_e1;
  end

  // Meter request in the first end stage. A header in its second stage for
  // the same stream has not written the context yet, so take its values.
  wire [STREAM_SEL_W-1:0] context_e1 = end_e1[WTS_END_STREAM_LSB+:STREAM_SEL_W];
  wire bypass_e1 = hdr_valid_h2 && (stream_h2 == context_e1);

  assign meter_valid = end_valid_e1 && (bypass_e1 ? metered_h2 : ctx_metered[context_e1]);
  assign meter_id = bypass_e1 ? meter_id_h2 : ctx_meter[context_e1];
  assign meter_dei = bypass_e1 ? dei_h2 : ctx_dei[context_e1];
  assign meter_len = end_e1[WTS_END_LEN_LSB+:WTS_LEN_W];
  assign charge_select = bypass_e1 ? gate_id_h2 : ctx_gate[context_e1];

  // Maximum SDU check against the header-time context
  wire [STREAM_SEL_W-1:0] context_e2 = end_e2[WTS_END_STREAM_LSB+:STREAM_SEL_W];
  wire [WTS_LEN_W-1:0] len_e2 = end_e2[WTS_END_LEN_LSB+:WTS_LEN_W];
  wire rx_error_e2 = end_e2[WTS_END_FCS_LSB] || end_e2[WTS_END_OVERSIZE_LSB] ||
      end_e2[WTS_END_MACERR_LSB] || end_e2[WTS_END_OVERFLOW_LSB];
  wire applies_e2 = ctx_applies[context_e2];
  wire [WTS_LEN_W-1:0] max_sdu_e2 = ctx_max_sdu[context_e2];
  wire [WTS_HANDLE_W-1:0] handle_e2 = ctx_handle[context_e2];
  wire oversize_e2 = (max_sdu_e2 != {WTS_LEN_W{1'b0}}) && (len_e2 > max_sdu_e2);
  wire sdu_drop_e2 = applies_e2 && !rx_error_e2 && oversize_e2;
  wire header_pass_e2 = ctx_pass[context_e2];
  wire filter_blocked_e2 = ctx_blocked[context_e2];

  // Charge a frame that passed its gate to the gate's octet budget
  assign charge_valid = end_valid_e2 && applies_e2 && ctx_gated[context_e2] && header_pass_e2 &&
      !rx_error_e2 && !sdu_drop_e2;
  assign charge_gate = ctx_gate[context_e2];
  assign charge_len = len_e2;

  wire octets_drop_e2 = charge_exceeded;
  wire pass_e2 = !applies_e2 || (header_pass_e2 && !sdu_drop_e2 && !octets_drop_e2);
  wire gate_drop_e2 = applies_e2 && !sdu_drop_e2 &&
      ((ctx_gate_closed[context_e2] && !filter_blocked_e2) || octets_drop_e2);
  wire set_latch_e2 = end_valid_e2 && sdu_drop_e2 && ctx_block_en[context_e2];

  // Blocked latches, an end-token set wins over a table write
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filter_blocked <= {WTS_NUM_FILTERS{1'b0}};
    end else begin
      if (mgmt_write_go) begin
        filter_blocked[mgmt_index] <= mgmt_wdata[WTS_FILTER_T_BLOCKED_LSB];
      end
      if (set_latch_e2) begin
        filter_blocked[handle_e2] <= 1'b1;
      end
    end
  end

  // End stage 3: the meter colors a frame that passed everything else
  reg end_valid_e3;
  reg [WTS_END_W-1:0] end_e3;
  reg applies_e3;
  reg pass_e3;
  reg rx_error_e3;
  reg sdu_drop_e3;
  reg gate_drop_e3;
  reg set_irq_e3;
  reg [WTS_HANDLE_W-1:0] handle_e3;
  wire meter_drop_e3 = meter_consume && meter_drop;
  wire good_e3 = pass_e3 && !meter_drop_e3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_valid_e3 <= 1'b0;
      applies_e3 <= 1'b0;
      set_irq_e3 <= 1'b0;
      meter_consume <= 1'b0;
      psfp_end_valid <= 1'b0;
      psfp_stat_valid <= 1'b0;
      psfp_irq_blocked <= 1'b0;
    end else begin
      end_valid_e3 <= end_valid_e2;
      applies_e3 <= end_valid_e2 && applies_e2;
      set_irq_e3 <= set_latch_e2 && !filter_blocked[handle_e2];
      meter_consume <= end_valid_e2 && pass_e2 && applies_e2 && !rx_error_e2 &&
          ctx_metered[context_e2];
      psfp_end_valid <= end_valid_e3;
      psfp_stat_valid <= applies_e3;
      psfp_irq_blocked <= set_irq_e3;
    end
  end

  always @(posedge clk) begin
    end_e3 <= end_e2;
    pass_e3 <= pass_e2;
    rx_error_e3 <= rx_error_e2;
    sdu_drop_e3 <= sdu_drop_e2;
    gate_drop_e3 <= gate_drop_e2;
    handle_e3 <= handle_e2;
    end_e3[WTS_END_REASON_LSB+:WTS_REASON_W] <= sdu_drop_e2 ? WTS_DROP_PSFP_SDU :
        filter_blocked_e2 ? WTS_DROP_PSFP_BLOCKED : WTS_DROP_PSFP_GATE;
    psfp_end <= end_e3;
    psfp_end[WTS_END_GOOD_LSB] <= good_e3;
    if (good_e3) begin
      psfp_end[WTS_END_REASON_LSB+:WTS_REASON_W] <= WTS_DROP_NONE;
    end else if (pass_e3) begin
      psfp_end[WTS_END_REASON_LSB+:WTS_REASON_W] <= WTS_DROP_PSFP_METER;
    end
    psfp_stat <= {WTS_PSFPS_W{1'b0}};
    psfp_stat[WTS_PSFPS_FILTER_LSB+:WTS_HANDLE_W] <= handle_e3;
    psfp_stat[WTS_PSFPS_MATCH_LSB] <= 1'b1;
    psfp_stat[WTS_PSFPS_PASS_LSB] <= good_e3 && !rx_error_e3;
    psfp_stat[WTS_PSFPS_GATE_DROP_LSB] <= gate_drop_e3;
    psfp_stat[WTS_PSFPS_SDU_DROP_LSB] <= sdu_drop_e3;
    psfp_stat[WTS_PSFPS_METER_DROP_LSB] <= meter_drop_e3;
  end

  // Init sweep
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_index <= {FILTER_W{1'b0}};
      psfp_init_done <= 1'b0;
    end else if (sweep) begin
      sweep_index <= sweep_index + 1'b1;
      if (sweep_index == LAST_FILTER) begin
        psfp_init_done <= 1'b1;
      end
    end
  end

  // Table requests
  wire mgmt_op_known = (mgmt_op == WTS_TBL_OP_READ) || (mgmt_op == WTS_TBL_OP_WRITE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mgmt_state <= MGMT_IDLE;
      filter_tbl_ack <= 1'b0;
      filter_tbl_status <= WTS_TBL_OK;
    end else begin
      filter_tbl_ack <= 1'b0;
      case (mgmt_state)
        MGMT_IDLE: begin
          if (filter_tbl_valid) begin
            mgmt_state <= MGMT_CHECK;
          end
        end
        MGMT_CHECK: begin
          if (psfp_init_done) begin
            if (!mgmt_op_known) begin
              filter_tbl_ack <= 1'b1;
              filter_tbl_status <= WTS_TBL_BAD_OP;
              mgmt_state <= MGMT_IDLE;
            end else if (!mgmt_index_ok) begin
              filter_tbl_ack <= 1'b1;
              filter_tbl_status <= WTS_TBL_BAD_INDEX;
              mgmt_state <= MGMT_IDLE;
            end else begin
              mgmt_state <= MGMT_ACCESS;
            end
          end
        end
        MGMT_ACCESS: begin
          if (mgmt_write_go) begin
            filter_tbl_ack <= 1'b1;
            filter_tbl_status <= WTS_TBL_OK;
            mgmt_state <= MGMT_IDLE;
          end else if (mgmt_go) begin
            mgmt_state <= MGMT_CAPTURE;
          end
        end
        default: begin
          filter_tbl_ack <= 1'b1;
          filter_tbl_status <= WTS_TBL_OK;
          mgmt_state <= MGMT_IDLE;
        end
      endcase
    end
  end

  reg [WTS_TBL_DATA_W-1:0] read_data;

  always @(*) begin
    read_data = {WTS_TBL_DATA_W{1'b0}};
    read_data[WTS_FILTER_T_VALID_LSB] = ram_rdata[WTS_FILTER_E_VALID_LSB];
    read_data[WTS_FILTER_T_BLOCK_EN_LSB] = ram_rdata[WTS_FILTER_E_BLOCK_EN_LSB];
    read_data[WTS_FILTER_T_BLOCKED_LSB] = filter_blocked[mgmt_index];
    read_data[WTS_FILTER_T_PMASK_LSB+:WTS_PMASK_W] = ram_rdata[WTS_FILTER_E_PMASK_LSB+:WTS_PMASK_W];
    read_data[WTS_FILTER_T_MAX_SDU_LSB+:WTS_LEN_W] = ram_rdata[WTS_FILTER_E_MAX_SDU_LSB+:WTS_LEN_W];
    read_data[WTS_FILTER_T_GATE_ID_LSB+:WTS_SGATE_W] =
        ram_rdata[WTS_FILTER_E_GATE_ID_LSB+:WTS_SGATE_W];
    read_data[WTS_FILTER_T_GATE_EN_LSB] = ram_rdata[WTS_FILTER_E_GATE_EN_LSB];
    read_data[WTS_FILTER_T_METER_ID_LSB+:WTS_METER_W] =
        ram_rdata[WTS_FILTER_E_METER_ID_LSB+:WTS_METER_W];
    read_data[WTS_FILTER_T_METER_EN_LSB] = ram_rdata[WTS_FILTER_E_METER_EN_LSB];
  end

  always @(posedge clk) begin
    if (mgmt_state == MGMT_IDLE && filter_tbl_valid) begin
      mgmt_op <= csr_tbl_op;
      mgmt_index <= csr_tbl_index[FILTER_W-1:0];
      mgmt_index_ok <= (csr_tbl_index < INDEX_LIMIT);
      mgmt_wdata <= csr_tbl_wdata;
    end
    filter_tbl_rdata <= (mgmt_state == MGMT_CAPTURE) ? read_data : {WTS_TBL_DATA_W{1'b0}};
  end

endmodule

// prs unit

module wts_prs (
    clk,
    rst_n,
    rx_hdr_valid,
    rx_hdr,
    rx_end_valid,
    rx_end,
    rx_slot_first,
    csr_port_stag,
    csr_port_pvid,
    csr_port_default_pcp,
    csr_rtag_etype,
    csr_tbl_valid,
    csr_tbl_id,
    csr_tbl_op,
    csr_tbl_index,
    csr_tbl_wdata,
    prs_ph_valid,
    prs_ph,
    prs_end_valid,
    prs_end,
    prs_tbl_ack,
    prs_tbl_rdata,
    prs_tbl_status,
    prs_init_done
);

  parameter integer NUM_PORTS = 12;

  `include "wts_defs.vh"
  `include "wts_regs.vh"

  input wire clk;
  input wire rst_n;
  input wire rx_hdr_valid;
  input wire [WTS_HDR_W-1:0] rx_hdr;
  input wire rx_end_valid;
  input wire [WTS_END_W-1:0] rx_end;
  input wire rx_slot_first;
  input wire [NUM_PORTS-1:0] csr_port_stag;
  input wire [NUM_PORTS * WTS_VID_W-1:0] csr_port_pvid;
  input wire [NUM_PORTS * WTS_PCP_W-1:0] csr_port_default_pcp;
  input wire [WTS_ETYPE_W-1:0] csr_rtag_etype;
  input wire csr_tbl_valid;
  input wire [WTS_TBL_ID_W-1:0] csr_tbl_id;
  input wire [WTS_TBL_OP_W-1:0] csr_tbl_op;
  input wire [WTS_TBL_INDEX_W-1:0] csr_tbl_index;
  input wire [WTS_TBL_DATA_W-1:0] csr_tbl_wdata;
  output wire prs_ph_valid;
  output wire [WTS_PH_W-1:0] prs_ph;
  output wire prs_end_valid;
  output wire [WTS_END_W-1:0] prs_end;
  output wire prs_tbl_ack;
  output wire [WTS_TBL_DATA_W-1:0] prs_tbl_rdata;
  output wire [WTS_TBL_STATUS_W-1:0] prs_tbl_status;
  output wire prs_init_done;

  `include "wts_prs.vh"

  localparam integer END_DELAY = WTS_PRS_LATENCY;
  localparam integer PORT_SEL_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;

  // Header token stage 1
  reg hdr_valid_s1;
  reg [WTS_HDR_DATA_W-1:0] data_s1;
  reg [WTS_STREAM_W-1:0] stream_s1;
  reg [WTS_FRAME_TAG_W-1:0] tag_s1;
  reg [WTS_TIME_W-1:0] ts_s1;
  reg [WTS_RESID_W-1:0] resid_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_valid_s1 <= 1'b0;
    end else begin
      hdr_valid_s1 <= rx_hdr_valid;
    end
  end

  always @(posedge clk) begin
    data_s1 <= rx_hdr[WTS_HDR_DATA_LSB+:WTS_HDR_DATA_W];
    stream_s1 <= rx_hdr[WTS_HDR_STREAM_LSB+:WTS_STREAM_W];
    tag_s1 <= rx_hdr[WTS_HDR_TAG_LSB+:WTS_FRAME_TAG_W];
    ts_s1 <= rx_hdr[WTS_HDR_TS_LSB+:WTS_TIME_W];
    resid_s1 <= rx_hdr[WTS_HDR_RESID_LSB+:WTS_RESID_W];
  end

  // Big-endian field of two bytes
  function [15:0] field16;
    input [WTS_HDR_DATA_W-1:0] data;
    input integer offset;
    begin
      field16 = {data[8*offset+:8], data[8*(offset+1)+:8]};
    end
  endfunction

  function is_vlan;
    input [15:0] etype;
    begin
      is_vlan = (etype == WTS_ETYPE_CTAG) || (etype == WTS_ETYPE_STAG);
    end
  endfunction

  // Walk the VLAN tags
  wire [PORT_SEL_W-1:0] port_sel_s1 = stream_s1[PORT_SEL_W:1];
  wire [15:0] etype12_s1 = field16(data_s1, WTS_ETYPE_OFFSET);
  wire [15:0] etype16_s1 = field16(data_s1, WTS_ETYPE_OFFSET + WTS_VLAN_TAG_BYTES);
  wire [15:0] etype20_s1 = field16(data_s1, WTS_ETYPE_OFFSET + 2 * WTS_VLAN_TAG_BYTES);
  wire [15:0] tci_s1 = field16(data_s1, WTS_ETYPE_OFFSET + 2);
  wire outer_tag_s1 = is_vlan(etype12_s1);
  wire inner_tag_s1 = outer_tag_s1 && is_vlan(etype16_s1);
  wire third_tag_s1 = inner_tag_s1 && is_vlan(etype20_s1);

  // Classify on the outer tag if it is of the port's type
  wire port_stag_s1 = csr_port_stag[port_sel_s1];
  wire [15:0] port_tpid_s1 = port_stag_s1 ? WTS_ETYPE_STAG : WTS_ETYPE_CTAG;
  wire cls_tag_s1 = outer_tag_s1 && (etype12_s1 == port_tpid_s1);
  wire prio_tagged_s1 = cls_tag_s1 && (tci_s1[WTS_VID_W-1:0] == {WTS_VID_W{1'b0}});
  wire [WTS_VID_W-1:0] pvid_s1 = csr_port_pvid[port_sel_s1*WTS_VID_W+:WTS_VID_W];
  wire [WTS_PCP_W-1:0] default_pcp_s1 = csr_port_default_pcp[port_sel_s1*WTS_PCP_W+:WTS_PCP_W];
  wire [WTS_MAC_W-1:0] da_s1 = {
    data_s1[0+:8], data_s1[8+:8], data_s1[16+:8], data_s1[24+:8], data_s1[32+:8], data_s1[40+:8]
  };
  wire [WTS_MAC_W-1:0] sa_s1 = {
    data_s1[48+:8], data_s1[56+:8], data_s1[64+:8], data_s1[72+:8], data_s1[80+:8], data_s1[88+:8]
  };

  // Stage 2 registers
  reg hdr_valid_s2;
  reg [WTS_HDR_DATA_W-1:0] data_s2;
  reg [WTS_STREAM_W-1:0] stream_s2;
  reg [WTS_FRAME_TAG_W-1:0] tag_s2;
  reg [WTS_TIME_W-1:0] ts_s2;
  reg [WTS_RESID_W-1:0] resid_s2;
  reg [WTS_MAC_W-1:0] da_s2;
  reg [WTS_MAC_W-1:0] sa_s2;
  reg [WTS_VID_W-1:0] vid_s2;
  reg [WTS_PCP_W-1:0] pcp_s2;
  reg dei_s2;
  reg cls_tag_s2;
  reg prio_tagged_s2;
  reg [WTS_NUM_TAGS_W-1:0] num_tags_s2;
  reg parse_error_s2;
  reg link_local_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_valid_s2 <= 1'b0;
    end else begin
      hdr_valid_s2 <= hdr_valid_s1;
    end
  end

  always @(posedge clk) begin
    data_s2 <= data_s1;
    stream_s2 <= stream_s1;
    tag_s2 <= tag_s1;
    ts_s2 <= ts_s1;
    resid_s2 <= resid_s1;
    da_s2 <= da_s1;
    sa_s2 <= sa_s1;
    vid_s2 <= (cls_tag_s1 && !prio_tagged_s1) ? tci_s1[WTS_VID_W-1:0] : pvid_s1;
    pcp_s2 <= cls_tag_s1 ? tci_s1[15:13] : default_pcp_s1;
    dei_s2 <= cls_tag_s1 && tci_s1[12];
    cls_tag_s2 <= cls_tag_s1;
    prio_tagged_s2 <= prio_tagged_s1;
    num_tags_s2 <= inner_tag_s1 ? 2'd2 : {1'b0, outer_tag_s1};
    parse_error_s2 <= third_tag_s1;
    link_local_s2 <= (da_s1[WTS_MAC_W-1:4] == WTS_LINK_LOCAL_PREFIX);
  end

  // EtherType after the tags, then the R-TAG
  reg [15:0] etype_tags_s2;
  reg [15:0] rtag_seq_s2;
  reg [15:0] etype_rtag_s2;

  always @(*) begin
    case (num_tags_s2)
      2'd0: begin
        etype_tags_s2 = field16(data_s2, WTS_ETYPE_OFFSET);
        rtag_seq_s2   = field16(data_s2, WTS_ETYPE_OFFSET + WTS_RTAG_SEQ_OFFSET);
        etype_rtag_s2 = field16(data_s2, WTS_ETYPE_OFFSET + WTS_RTAG_BYTES);
      end
      2'd1: begin
        etype_tags_s2 = field16(data_s2, WTS_ETYPE_OFFSET + WTS_VLAN_TAG_BYTES);
        rtag_seq_s2 = field16(data_s2, WTS_ETYPE_OFFSET + WTS_VLAN_TAG_BYTES + WTS_RTAG_SEQ_OFFSET);
        etype_rtag_s2 = field16(data_s2, WTS_ETYPE_OFFSET + WTS_VLAN_TAG_BYTES + WTS_RTAG_BYTES);
      end
      default: begin
        etype_tags_s2 = field16(data_s2, WTS_ETYPE_OFFSET + 2 * WTS_VLAN_TAG_BYTES);
        rtag_seq_s2 =
            field16(data_s2, WTS_ETYPE_OFFSET + 2 * WTS_VLAN_TAG_BYTES + WTS_RTAG_SEQ_OFFSET);
        etype_rtag_s2 =
            field16(data_s2, WTS_ETYPE_OFFSET + 2 * WTS_VLAN_TAG_BYTES + WTS_RTAG_BYTES);
      end
    endcase
  end

  wire rtag_s2 = (etype_tags_s2 == csr_rtag_etype);
  wire [15:0] etype_s2 = rtag_s2 ? etype_rtag_s2 : etype_tags_s2;
  wire ptp_s2 = (etype_s2 == WTS_ETYPE_PTP);

  // Locate the PTP header
  reg [WTS_PTP_OFFSET_W-1:0] ptp_offset_s2;
  reg [3:0] ptp_msgtype_s2;
  reg [7:0] ptp_domain_s2;
  reg [15:0] ptp_flags_s2;
  reg [15:0] ptp_seq_s2;

  always @(*) begin
    case ({
      rtag_s2, num_tags_s2
    })
      3'b000:  ptp_offset_s2 = 6'd14;
      3'b001:  ptp_offset_s2 = 6'd18;
      3'b010:  ptp_offset_s2 = 6'd22;
      3'b100:  ptp_offset_s2 = 6'd20;
      3'b101:  ptp_offset_s2 = 6'd24;
      default: ptp_offset_s2 = 6'd28;
    endcase
  end

  always @(*) begin
    case (ptp_offset_s2)
      6'd14: begin
        ptp_msgtype_s2 = data_s2[8*14+:4];
        ptp_domain_s2 = data_s2[8*(14+WTS_PTP_DOMAIN_OFFSET)+:8];
        ptp_flags_s2 = field16(data_s2, 14 + WTS_PTP_FLAGS_OFFSET);
        ptp_seq_s2 = field16(data_s2, 14 + WTS_PTP_SEQ_OFFSET);
      end
      6'd18: begin
        ptp_msgtype_s2 = data_s2[8*18+:4];
        ptp_domain_s2 = data_s2[8*(18+WTS_PTP_DOMAIN_OFFSET)+:8];
        ptp_flags_s2 = field16(data_s2, 18 + WTS_PTP_FLAGS_OFFSET);
        ptp_seq_s2 = field16(data_s2, 18 + WTS_PTP_SEQ_OFFSET);
      end
      6'd20: begin
        ptp_msgtype_s2 = data_s2[8*20+:4];
        ptp_domain_s2 = data_s2[8*(20+WTS_PTP_DOMAIN_OFFSET)+:8];
        ptp_flags_s2 = field16(data_s2, 20 + WTS_PTP_FLAGS_OFFSET);
        ptp_seq_s2 = field16(data_s2, 20 + WTS_PTP_SEQ_OFFSET);
      end
      6'd22: begin
        ptp_msgtype_s2 = data_s2[8*22+:4];
        ptp_domain_s2 = data_s2[8*(22+WTS_PTP_DOMAIN_OFFSET)+:8];
        ptp_flags_s2 = field16(data_s2, 22 + WTS_PTP_FLAGS_OFFSET);
        ptp_seq_s2 = field16(data_s2, 22 + WTS_PTP_SEQ_OFFSET);
      end
      6'd24: begin
        ptp_msgtype_s2 = data_s2[8*24+:4];
        ptp_domain_s2 = data_s2[8*(24+WTS_PTP_DOMAIN_OFFSET)+:8];
        ptp_flags_s2 = field16(data_s2, 24 + WTS_PTP_FLAGS_OFFSET);
        ptp_seq_s2 = field16(data_s2, 24 + WTS_PTP_SEQ_OFFSET);
      end
      default: begin
        ptp_msgtype_s2 = data_s2[8*28+:4];
        ptp_domain_s2 = data_s2[8*(28+WTS_PTP_DOMAIN_OFFSET)+:8];
        ptp_flags_s2 = field16(data_s2, 28 + WTS_PTP_FLAGS_OFFSET);
        ptp_seq_s2 = field16(data_s2, 28 + WTS_PTP_SEQ_OFFSET);
      end
    endcase
  end

  // Assemble the parsed record, stream identification added at stage 5
  reg [WTS_PH_W-1:0] ph_s2;

  always @(*) begin
    ph_s2 = {WTS_PH_W{1'b0}};
    ph_s2[WTS_PH_STREAM_LSB+:WTS_STREAM_W] = stream_s2;
    ph_s2[WTS_PH_TAG_LSB+:WTS_FRAME_TAG_W] = tag_s2;
    ph_s2[WTS_PH_TS_LSB+:WTS_TIME_W] = ts_s2;
    ph_s2[WTS_PH_RESID_LSB+:WTS_RESID_W] = resid_s2;
    ph_s2[WTS_PH_DA_LSB+:WTS_MAC_W] = da_s2;
    ph_s2[WTS_PH_SA_LSB+:WTS_MAC_W] = sa_s2;
    ph_s2[WTS_PH_VID_LSB+:WTS_VID_W] = vid_s2;
    ph_s2[WTS_PH_PCP_LSB+:WTS_PCP_W] = pcp_s2;
    ph_s2[WTS_PH_DEI_LSB] = dei_s2;
    ph_s2[WTS_PH_CLS_TAG_LSB] = cls_tag_s2;
    ph_s2[WTS_PH_PRIO_TAGGED_LSB] = prio_tagged_s2;
    ph_s2[WTS_PH_NUM_TAGS_LSB+:WTS_NUM_TAGS_W] = num_tags_s2;
    ph_s2[WTS_PH_RTAG_LSB] = rtag_s2;
    ph_s2[WTS_PH_RTAG_SEQ_LSB+:WTS_SEQ_W] = rtag_s2 ? rtag_seq_s2 : {WTS_SEQ_W{1'b0}};
    ph_s2[WTS_PH_ETYPE_LSB+:WTS_ETYPE_W] = etype_s2;
    ph_s2[WTS_PH_PTP_LSB] = ptp_s2;
    if (ptp_s2) begin
      ph_s2[WTS_PH_PTP_EVENT_LSB] = (ptp_msgtype_s2 <= WTS_PTP_LAST_EVENT);
      ph_s2[WTS_PH_PTP_MSGTYPE_LSB+:4] = ptp_msgtype_s2;
      ph_s2[WTS_PH_PTP_DOMAIN_LSB+:8] = ptp_domain_s2;
      ph_s2[WTS_PH_PTP_FLAGS_LSB+:16] = ptp_flags_s2;
      ph_s2[WTS_PH_PTP_SEQ_LSB+:16] = ptp_seq_s2;
      ph_s2[WTS_PH_PTP_OFFSET_LSB+:WTS_PTP_OFFSET_W] = ptp_offset_s2;
    end
    ph_s2[WTS_PH_LINK_LOCAL_LSB] = link_local_s2;
    ph_s2[WTS_PH_DROP_LSB] = parse_error_s2;
  end

  // Stream identification
  wire sid_hit_s5;
  wire [WTS_HANDLE_W-1:0] sid_handle_s5;

  wts_prs_sid u_sid (
      .clk(clk),
      .rst_n(rst_n),
      .prs_lookup_valid_s2(hdr_valid_s2),
      .prs_da_s2(da_s2),
      .prs_sa_s2(sa_s2),
      .prs_vid_s2(vid_s2),
      .prs_sid_hit_s5(sid_hit_s5),
      .prs_sid_handle_s5(sid_handle_s5),
      .csr_tbl_valid(csr_tbl_valid),
      .csr_tbl_id(csr_tbl_id),
      .csr_tbl_op(csr_tbl_op),
      .csr_tbl_index(csr_tbl_index),
      .csr_tbl_wdata(csr_tbl_wdata),
      .prs_tbl_ack(prs_tbl_ack),
      .prs_tbl_rdata(prs_tbl_rdata),
      .prs_tbl_status(prs_tbl_status),
      .prs_init_done(prs_init_done)
  );

  // Carry the record to the output
  reg hdr_valid_s3;
  reg hdr_valid_s4;
  reg hdr_valid_s5;
  reg ph_valid_q;
  reg [WTS_PH_W-1:0] ph_s3;
  reg [WTS_PH_W-1:0] ph_s4;
  reg [WTS_PH_W-1:0] ph_s5;
  reg [WTS_PH_W-1:0] ph_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_valid_s3 <= 1'b0;
      hdr_valid_s4 <= 1'b0;
      hdr_valid_s5 <= 1'b0;
      ph_valid_q   <= 1'b0;
    end else begin
      hdr_valid_s3 <= hdr_valid_s2;
      hdr_valid_s4 <= hdr_valid_s3;
      hdr_valid_s5 <= hdr_valid_s4;
      ph_valid_q   <= hdr_valid_s5;
    end
  end

  always @(posedge clk) begin
    ph_s3 <= ph_s2;
    ph_s4 <= ph_s3;
    ph_s5 <= ph_s4;
    ph_q <= ph_s5;
    ph_q[WTS_PH_SID_HIT_LSB] <= sid_hit_s5;
    ph_q[WTS_PH_HANDLE_LSB+:WTS_HANDLE_W] <= sid_hit_s5 ? sid_handle_s5 : {WTS_HANDLE_W{1'b0}};
  end

  assign prs_ph_valid = ph_valid_q;
  assign prs_ph = ph_q;

  // Delay the end token
  reg [END_DELAY-1:0] end_valid_pipe;
  reg [WTS_END_W-1:0] end_pipe[0:END_DELAY-1];
  integer i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_valid_pipe <= {END_DELAY{1'b0}};
    end else begin
      end_valid_pipe <= {end_valid_pipe[END_DELAY-2:0], rx_end_valid};
    end
  end

  always @(posedge clk) begin
    end_pipe[0] <= rx_end;
    for (i = 1; i < END_DELAY; i = i + 1) begin
      end_pipe[i] <= end_pipe[i-1];
    end
  end

  assign prs_end_valid = end_valid_pipe[END_DELAY-1];
  assign prs_end = end_pipe[END_DELAY-1];

  // Slot phase is implied by the fixed latency
  wire unused_slot_first = rx_slot_first;

endmodule

// Decision assembly

module wts_frer_dec (
    clk,
    rst_n,
    prs_ph_valid,
    prs_ph,
    psfp_sf_valid,
    psfp_sf,
    fdb_fr_valid,
    fdb_fr,
    gen_rd_valid,
    gen_rd_handle,
    gen_entry,
    gen_wb_valid,
    gen_wb_handle,
    gen_wb_entry,
    frer_dec_valid,
    frer_dec,
    dec_valid,
    dec_stream,
    dec_tag,
    dec_drop,
    gen_stat_valid,
    gen_stat
);

  parameter integer NUM_PORTS = 12;

  `include "wts_defs.vh"
  `include "wts_frer.vh"

  // Header record delayed to the gen read (stage 6) and the assembly (stage 7)
  localparam integer HDR_DELAY = WTS_FRER_LATENCY - 1;
  localparam integer READ_STAGE = WTS_FDB_LATENCY;
  localparam integer EARLY_FI_LSB = 0;
  localparam integer EARLY_STREAM_LSB = WTS_FI_W;
  localparam integer EARLY_TAG_LSB = EARLY_STREAM_LSB + WTS_STREAM_W;
  localparam integer EARLY_DROP_LSB = EARLY_TAG_LSB + WTS_FRAME_TAG_W;
  localparam integer EARLY_W = EARLY_DROP_LSB + 1;
  localparam integer MASK_W = WTS_MAX_PORTS;
  localparam [MASK_W-1:0] PORT_MASK = {MASK_W{1'b1}} >> (MASK_W - NUM_PORTS);

  input wire clk;
  input wire rst_n;
  input wire prs_ph_valid;
  input wire [WTS_PH_W-1:0] prs_ph;
  input wire psfp_sf_valid;
  input wire [WTS_SF_W-1:0] psfp_sf;
  input wire fdb_fr_valid;
  input wire [WTS_FR_W-1:0] fdb_fr;
  output wire gen_rd_valid;
  output wire [WTS_HANDLE_W-1:0] gen_rd_handle;
  input wire [WTS_GEN_E_W-1:0] gen_entry;
  output wire gen_wb_valid;
  output wire [WTS_HANDLE_W-1:0] gen_wb_handle;
  output reg [WTS_GEN_E_W-1:0] gen_wb_entry;
  output reg frer_dec_valid;
  output reg [WTS_DEC_W-1:0] frer_dec;
  output wire dec_valid;
  output wire [WTS_STREAM_W-1:0] dec_stream;
  output wire [WTS_FRAME_TAG_W-1:0] dec_tag;
  output wire dec_drop;
  output wire gen_stat_valid;
  output wire [WTS_FRERS_HANDLE_W-1:0] gen_stat;

  // Frame info from the parsed header
  reg [WTS_FI_W-1:0] fi_in;

  always @(*) begin
    fi_in = {WTS_FI_W{1'b0}};
    fi_in[WTS_FI_VID_LSB+:WTS_VID_W] = prs_ph[WTS_PH_VID_LSB+:WTS_VID_W];
    fi_in[WTS_FI_PCP_LSB+:WTS_PCP_W] = prs_ph[WTS_PH_PCP_LSB+:WTS_PCP_W];
    fi_in[WTS_FI_DEI_LSB] = prs_ph[WTS_PH_DEI_LSB];
    fi_in[WTS_FI_CLS_TAG_LSB] = prs_ph[WTS_PH_CLS_TAG_LSB];
    fi_in[WTS_FI_NUM_TAGS_LSB+:WTS_NUM_TAGS_W] = prs_ph[WTS_PH_NUM_TAGS_LSB+:WTS_NUM_TAGS_W];
    fi_in[WTS_FI_RTAG_LSB] = prs_ph[WTS_PH_RTAG_LSB];
    fi_in[WTS_FI_RTAG_SEQ_LSB+:WTS_SEQ_W] = prs_ph[WTS_PH_RTAG_SEQ_LSB+:WTS_SEQ_W];
    fi_in[WTS_FI_PTP_EVENT_LSB] = prs_ph[WTS_PH_PTP_EVENT_LSB];
    fi_in[WTS_FI_PTP_OFFSET_LSB+:WTS_PTP_OFFSET_W] =
        prs_ph[WTS_PH_PTP_OFFSET_LSB+:WTS_PTP_OFFSET_W];
    fi_in[WTS_FI_PTP_MSGTYPE_LSB+:4] = prs_ph[WTS_PH_PTP_MSGTYPE_LSB+:4];
    fi_in[WTS_FI_PTP_DOMAIN_LSB+:8] = prs_ph[WTS_PH_PTP_DOMAIN_LSB+:8];
    fi_in[WTS_FI_PTP_SEQ_LSB+:16] = prs_ph[WTS_PH_PTP_SEQ_LSB+:16];
    fi_in[WTS_FI_TS_LSB+:WTS_FI_TS_W] = prs_ph[WTS_PH_TS_LSB+:WTS_FI_TS_W];
    fi_in[WTS_FI_RESID_LSB+:WTS_RESID_W] = prs_ph[WTS_PH_RESID_LSB+:WTS_RESID_W];
    fi_in[WTS_FI_HANDLE_VALID_LSB] = prs_ph[WTS_PH_SID_HIT_LSB];
    fi_in[WTS_FI_HANDLE_LSB+:WTS_HANDLE_W] = prs_ph[WTS_PH_HANDLE_LSB+:WTS_HANDLE_W];
  end

  wire [EARLY_W-1:0] early_in = {
    prs_ph[WTS_PH_DROP_LSB],
    prs_ph[WTS_PH_TAG_LSB+:WTS_FRAME_TAG_W],
    prs_ph[WTS_PH_STREAM_LSB+:WTS_STREAM_W],
    fi_in
  };

  // Delay the header record
  reg [HDR_DELAY:1] hdr_valid_d;
  reg [EARLY_W-1:0] early_d[1:HDR_DELAY];
  integer i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_valid_d <= {HDR_DELAY{1'b0}};
    end else begin
      hdr_valid_d <= {hdr_valid_d[HDR_DELAY-1:1], prs_ph_valid};
    end
  end

  always @(posedge clk) begin
    early_d[1] <= early_in;
    for (i = 2; i <= HDR_DELAY; i = i + 1) begin
      early_d[i] <= early_d[i-1];
    end
  end

  // Align the filter result and the forwarding result with stage 7
  reg [WTS_SF_W-1:0] sf_d5;
  reg [WTS_SF_W-1:0] sf_d6;
  reg [WTS_SF_W-1:0] sf_d7;
  reg [WTS_FR_W-1:0] fr_d7;

  always @(posedge clk) begin
    sf_d5 <= psfp_sf;
    sf_d6 <= sf_d5;
    sf_d7 <= sf_d6;
    fr_d7 <= fdb_fr;
  end

  // Read the generation entry at stage 6
  wire [EARLY_W-1:0] early_d6 = early_d[READ_STAGE];
  assign gen_rd_valid  = hdr_valid_d[READ_STAGE] && early_d6[EARLY_FI_LSB+WTS_FI_HANDLE_VALID_LSB];
  assign gen_rd_handle = early_d6[EARLY_FI_LSB+WTS_FI_HANDLE_LSB+:WTS_HANDLE_W];

  // Stage 7 fields
  wire valid_d7 = hdr_valid_d[HDR_DELAY];
  wire [EARLY_W-1:0] early_d7 = early_d[HDR_DELAY];
  wire [WTS_FI_W-1:0] fi_d7 = early_d7[EARLY_FI_LSB+:WTS_FI_W];
  wire [WTS_STREAM_W-1:0] stream_d7 = early_d7[EARLY_STREAM_LSB+:WTS_STREAM_W];
  wire [WTS_FRAME_TAG_W-1:0] tag_d7 = early_d7[EARLY_TAG_LSB+:WTS_FRAME_TAG_W];
  wire parse_drop_d7 = early_d7[EARLY_DROP_LSB];
  wire handle_valid_d7 = fi_d7[WTS_FI_HANDLE_VALID_LSB];
  wire [WTS_HANDLE_W-1:0] handle_d7 = fi_d7[WTS_FI_HANDLE_LSB+:WTS_HANDLE_W];
  wire rtag_d7 = fi_d7[WTS_FI_RTAG_LSB];
  wire [WTS_GEN_E_W-1:0] entry_d7 = handle_valid_d7 ? gen_entry : {WTS_GEN_E_W{1'b0}};
  wire [MASK_W-1:0] split_d7 = entry_d7[WTS_GEN_E_SPLIT_LSB+:MASK_W];
  wire [MASK_W-1:0] strip_d7 = entry_d7[WTS_GEN_E_STRIP_LSB+:MASK_W];
  wire [WTS_SEQ_W-1:0] seq_d7 = entry_d7[WTS_GEN_E_SEQ_LSB+:WTS_SEQ_W];

  // Destinations, a split mask replaces the forwarding result
  wire [MASK_W-1:0] ingress_bit_d7 = {{(MASK_W - 1) {1'b0}}, 1'b1} << stream_d7[WTS_STREAM_W-1:1];
  wire split_active_d7 = (split_d7 != {MASK_W{1'b0}});
  wire [MASK_W-1:0] fdb_dest_d7 = fr_d7[WTS_FR_DEST_LSB+:MASK_W];
  wire [WTS_REASON_W-1:0] fdb_reason_d7 = fr_d7[WTS_FR_REASON_LSB+:WTS_REASON_W];
  wire fdb_no_dest_d7 = fr_d7[WTS_FR_DROP_LSB] && (fdb_reason_d7 == WTS_DROP_NO_DEST);
  wire fdb_early_drop_d7 = fr_d7[WTS_FR_DROP_LSB] && !fdb_no_dest_d7;
  wire [MASK_W-1:0] dest_d7 = split_active_d7 ? (split_d7 & PORT_MASK & ~ingress_bit_d7) : fdb_dest_d7;
  wire no_dest_d7 = (dest_d7 == {MASK_W{1'b0}}) || (!split_active_d7 && fdb_no_dest_d7);

  // Drop reason, first wins
  reg drop_d7;
  reg [WTS_REASON_W-1:0] reason_d7;

  always @(*) begin
    drop_d7   = 1'b1;
    reason_d7 = WTS_DROP_NONE;
    if (parse_drop_d7) begin
      reason_d7 = WTS_DROP_PARSE;
    end else if (fdb_early_drop_d7) begin
      reason_d7 = fdb_reason_d7;
    end else if (!sf_d7[WTS_SF_PASS_LSB]) begin
      reason_d7 = sf_d7[WTS_SF_REASON_LSB+:WTS_REASON_W];
    end else if (no_dest_d7) begin
      reason_d7 = WTS_DROP_NO_DEST;
    end else begin
      drop_d7 = 1'b0;
    end
  end

  // Sequence generation
  wire generate_d7 = valid_d7 && entry_d7[WTS_GEN_E_GEN_EN_LSB] && !rtag_d7 && !drop_d7;

  assign gen_wb_valid  = generate_d7;
  assign gen_wb_handle = handle_d7;

  always @(*) begin
    gen_wb_entry = entry_d7;
    gen_wb_entry[WTS_GEN_E_SEQ_LSB+:WTS_SEQ_W] = seq_d7 + 1'b1;
  end

  // Assemble the decision record
  wire [MASK_W-1:0] kept_dest_d7 = drop_d7 ? {MASK_W{1'b0}} : dest_d7;
  wire [WTS_PCP_W-1:0] prio_d7 = sf_d7[WTS_SF_IPV_VALID_LSB] ? sf_d7[WTS_SF_IPV_LSB+:WTS_PCP_W] :
      fi_d7[WTS_FI_PCP_LSB+:WTS_PCP_W];
  wire express_d7 = (stream_d7[0] == WTS_STREAM_EXPRESS[0]);
  reg [WTS_DEC_W-1:0] dec_d7;

  always @(*) begin
    dec_d7 = {WTS_DEC_W{1'b0}};
    dec_d7[WTS_DEC_STREAM_LSB+:WTS_STREAM_W] = stream_d7;
    dec_d7[WTS_DEC_TAG_LSB+:WTS_FRAME_TAG_W] = tag_d7;
    dec_d7[WTS_DEC_DROP_LSB] = drop_d7;
    dec_d7[WTS_DEC_REASON_LSB+:WTS_REASON_W] = reason_d7;
    dec_d7[WTS_DEC_DEST_LSB+:MASK_W] = kept_dest_d7;
    dec_d7[WTS_DEC_PRIO_LSB+:WTS_PCP_W] = prio_d7;
    dec_d7[WTS_DEC_CT_OK_LSB] = express_d7 && !entry_d7[WTS_GEN_E_RCV_EN_LSB];
    dec_d7[WTS_DEC_UNTAG_LSB+:MASK_W] = fr_d7[WTS_FR_UNTAG_LSB+:MASK_W] & kept_dest_d7;
    dec_d7[WTS_DEC_RTAG_STRIP_LSB+:MASK_W] = rtag_d7 ? (strip_d7 & kept_dest_d7) : {MASK_W{1'b0}};
    dec_d7[WTS_DEC_RTAG_INSERT_LSB+:MASK_W] = generate_d7 ? kept_dest_d7 : {MASK_W{1'b0}};
    dec_d7[WTS_DEC_FI_LSB+:WTS_FI_W] = fi_d7;
    if (generate_d7) begin
      dec_d7[WTS_DEC_FI_LSB+WTS_FI_RTAG_SEQ_LSB+:WTS_SEQ_W] = seq_d7;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frer_dec_valid <= 1'b0;
    end else begin
      frer_dec_valid <= valid_d7;
    end
  end

  always @(posedge clk) begin
    frer_dec <= dec_d7;
  end

  // Header verdict for recovery, and the generation event
  assign dec_valid = valid_d7;
  assign dec_stream = stream_d7;
  assign dec_tag = tag_d7;
  assign dec_drop = drop_d7;
  assign gen_stat_valid = generate_d7;
  assign gen_stat = handle_d7;

  wire unused_valids = &{1'b0, psfp_sf_valid, fdb_fr_valid};

endmodule

// Stream identification table

module wts_prs_sid (
    clk,
    rst_n,
    prs_lookup_valid_s2,
    prs_da_s2,
    prs_sa_s2,
    prs_vid_s2,
    prs_sid_hit_s5,
    prs_sid_handle_s5,
    csr_tbl_valid,
    csr_tbl_id,
    csr_tbl_op,
    csr_tbl_index,
    csr_tbl_wdata,
    prs_tbl_ack,
    prs_tbl_rdata,
    prs_tbl_status,
    prs_init_done
);

  `include "wts_defs.vh"
  `include "wts_regs.vh"
  `include "wts_prs.vh"

  localparam [WTS_SID_SET_W-1:0] LAST_SET = WTS_SID_SETS[WTS_SID_SET_W-1:0] - 1'b1;
  localparam [WTS_TBL_INDEX_W-1:0] INDEX_LIMIT = WTS_SID_ENTRIES[WTS_TBL_INDEX_W-1:0];

  // Management states
  localparam [2:0] MGMT_IDLE = 3'd0;
  localparam [2:0] MGMT_CHECK = 3'd1;
  localparam [2:0] MGMT_READ = 3'd2;
  localparam [2:0] MGMT_CAPTURE = 3'd3;
  localparam [2:0] MGMT_WRITE = 3'd4;

  input wire clk;
  input wire rst_n;
  input wire prs_lookup_valid_s2;
  input wire [WTS_MAC_W-1:0] prs_da_s2;
  input wire [WTS_MAC_W-1:0] prs_sa_s2;
  input wire [WTS_VID_W-1:0] prs_vid_s2;
  output reg prs_sid_hit_s5;
  output reg [WTS_HANDLE_W-1:0] prs_sid_handle_s5;
  input wire csr_tbl_valid;
  input wire [WTS_TBL_ID_W-1:0] csr_tbl_id;
  input wire [WTS_TBL_OP_W-1:0] csr_tbl_op;
  input wire [WTS_TBL_INDEX_W-1:0] csr_tbl_index;
  input wire [WTS_TBL_DATA_W-1:0] csr_tbl_wdata;
  output reg prs_tbl_ack;
  output reg [WTS_TBL_DATA_W-1:0] prs_tbl_rdata;
  output reg [WTS_TBL_STATUS_W-1:0] prs_tbl_status;
  output reg prs_init_done;

  // Match one stored way against a key
  function entry_match;
    input [WTS_SID_E_W-1:0] entry;
    input [WTS_SID_KEY_W-1:0] key;
    begin
      entry_match = entry[WTS_SID_E_VALID_LSB] &&
          ({entry[WTS_SID_E_TYPE_LSB], entry[WTS_SID_E_VID_LSB+:WTS_VID_W],
            entry[WTS_SID_E_MAC_LSB+:WTS_MAC_W]} == key);
    end
  endfunction

  // Search four ways, half 0 way 0 first
  function [WTS_HANDLE_W:0] search;
    input [WTS_SID_WORD_W-1:0] word0;
    input [WTS_SID_WORD_W-1:0] word1;
    input [WTS_SID_KEY_W-1:0] key;
    reg [2*WTS_SID_WORD_W-1:0] words;
    reg [WTS_SID_E_W-1:0] entry;
    integer w;
    begin
      words  = {word1, word0};
      search = {(WTS_HANDLE_W + 1) {1'b0}};
      for (w = 2 * WTS_SID_WAYS - 1; w >= 0; w = w - 1) begin
        entry = words[w*WTS_SID_E_W+:WTS_SID_E_W];
        if (entry_match(entry, key)) begin
          search = {1'b1, entry[WTS_SID_E_HANDLE_LSB+:WTS_HANDLE_W]};
        end
      end
    end
  endfunction

  wire [WTS_SID_KEY_W-1:0] null_key_s2 = {WTS_SID_TYPE_NULL, prs_vid_s2, prs_da_s2};
  wire [WTS_SID_KEY_W-1:0] smac_key_s2 = {WTS_SID_TYPE_SMAC, prs_vid_s2, prs_sa_s2};
  wire [WTS_SID_SET_W-1:0] null_set0_s2;
  wire [WTS_SID_SET_W-1:0] null_set1_s2;
  wire [WTS_SID_SET_W-1:0] smac_set0_s2;
  wire [WTS_SID_SET_W-1:0] smac_set1_s2;

  reg lookup_valid_s3;
  reg lookup_valid_s4;
  reg [WTS_SID_KEY_W-1:0] null_key_s3;
  reg [WTS_SID_KEY_W-1:0] smac_key_s3;
  reg [WTS_SID_KEY_W-1:0] smac_key_s4;
  reg [WTS_SID_SET_W-1:0] smac_set0_s3;
  reg [WTS_SID_SET_W-1:0] smac_set1_s3;
  reg null_hit_s4;
  reg [WTS_HANDLE_W-1:0] null_handle_s4;

  reg [2:0] mgmt_state;
  reg [WTS_TBL_OP_W-1:0] mgmt_op;
  reg [WTS_TBL_INDEX_W-1:0] mgmt_index;
  reg [WTS_SID_E_W-1:0] mgmt_entry;
  reg [WTS_SID_WORD_W-1:0] mgmt_word;
  reg [WTS_SID_SET_W-1:0] sweep_set;

  wire [WTS_SID_WORD_W-1:0] ram_rdata0;
  wire [WTS_SID_WORD_W-1:0] ram_rdata1;

  // Hash both keys for both halves
  wts_prs_hash #(
      .POLY(WTS_SID_POLY_HALF0)
  ) u_null_hash0 (
      .key  (null_key_s2),
      .index(null_set0_s2)
  );

  wts_prs_hash #(
      .POLY(WTS_SID_POLY_HALF1)
  ) u_null_hash1 (
      .key  (null_key_s2),
      .index(null_set1_s2)
  );

  wts_prs_hash #(
      .POLY(WTS_SID_POLY_HALF0)
  ) u_smac_hash0 (
      .key  (smac_key_s2),
      .index(smac_set0_s2)
  );

  wts_prs_hash #(
      .POLY(WTS_SID_POLY_HALF1)
  ) u_smac_hash1 (
      .key  (smac_key_s2),
      .index(smac_set1_s2)
  );

  // RAM access by slot phase
  wire ram_lookup = prs_lookup_valid_s2 || lookup_valid_s3;
  wire mgmt_half = mgmt_index[WTS_SID_SET_W+1];
  wire [WTS_SID_SET_W-1:0] mgmt_set = mgmt_index[WTS_SID_SET_W:1];
  wire mgmt_way = mgmt_index[0];
  wire mgmt_read_go = (mgmt_state == MGMT_READ) && !ram_lookup;
  wire mgmt_write_go = (mgmt_state == MGMT_WRITE) && !ram_lookup;
  wire sweep = !prs_init_done;

  reg ram_en0;
  reg ram_en1;
  reg ram_we;
  reg [WTS_SID_SET_W-1:0] ram_addr0;
  reg [WTS_SID_SET_W-1:0] ram_addr1;
  reg [WTS_SID_WORD_W-1:0] ram_wdata;

  always @(*) begin
    ram_en0 = 1'b0;
    ram_en1 = 1'b0;
    ram_we = 1'b0;
    ram_addr0 = mgmt_set;
    ram_addr1 = mgmt_set;
    ram_wdata = mgmt_word;
    if (sweep) begin
      ram_en0 = 1'b1;
      ram_en1 = 1'b1;
      ram_we = 1'b1;
      ram_addr0 = sweep_set;
      ram_addr1 = sweep_set;
      ram_wdata = {WTS_SID_WORD_W{1'b0}};
    end else if (prs_lookup_valid_s2) begin
      ram_en0   = 1'b1;
      ram_en1   = 1'b1;
      ram_addr0 = null_set0_s2;
      ram_addr1 = null_set1_s2;
    end else if (lookup_valid_s3) begin
      ram_en0   = 1'b1;
      ram_en1   = 1'b1;
      ram_addr0 = smac_set0_s3;
      ram_addr1 = smac_set1_s3;
    end else if (mgmt_read_go || mgmt_write_go) begin
      ram_en0 = !mgmt_half;
      ram_en1 = mgmt_half;
      ram_we  = mgmt_write_go;
    end
  end

  wts_ram_1rw #(
      .WIDTH(WTS_SID_WORD_W),
      .DEPTH(WTS_SID_SETS)
  ) u_half0 (
      .clk  (clk),
      .en   (ram_en0),
      .we   (ram_we),
      .addr (ram_addr0),
      .wdata(ram_wdata),
      .rdata(ram_rdata0)
  );

  wts_ram_1rw #(
      .WIDTH(WTS_SID_WORD_W),
      .DEPTH(WTS_SID_SETS)
  ) u_half1 (
      .clk  (clk),
      .en   (ram_en1),
      .we   (ram_we),
      .addr (ram_addr1),
      .wdata(ram_wdata),
      .rdata(ram_rdata1)
  );

  // Search null key, then source-MAC key
  wire [WTS_HANDLE_W:0] null_result_s3 = search(ram_rdata0, ram_rdata1, null_key_s3);
  wire [WTS_HANDLE_W:0] smac_result_s4 = search(ram_rdata0, ram_rdata1, smac_key_s4);
  wire smac_hit_s4 = smac_result_s4[WTS_HANDLE_W];

  // Lookup pipeline valids
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_valid_s3 <= 1'b0;
      lookup_valid_s4 <= 1'b0;
      prs_sid_hit_s5  <= 1'b0;
    end else begin
      lookup_valid_s3 <= prs_lookup_valid_s2 && prs_init_done;
      lookup_valid_s4 <= lookup_valid_s3;
      prs_sid_hit_s5  <= lookup_valid_s4 && (null_hit_s4 || smac_hit_s4);
    end
  end

  always @(posedge clk) begin
    null_key_s3 <= null_key_s2;
    smac_key_s3 <= smac_key_s2;
    smac_set0_s3 <= smac_set0_s2;
    smac_set1_s3 <= smac_set1_s2;
    smac_key_s4 <= smac_key_s3;
    null_hit_s4 <= null_result_s3[WTS_HANDLE_W];
    null_handle_s4 <= null_result_s3[WTS_HANDLE_W-1:0];
    prs_sid_handle_s5 <= null_hit_s4 ? null_handle_s4 : smac_result_s4[WTS_HANDLE_W-1:0];
  end

  // Init sweep over both halves
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_set <= {WTS_SID_SET_W{1'b0}};
      prs_init_done <= 1'b0;
    end else if (sweep) begin
      sweep_set <= sweep_set + 1'b1;
      if (sweep_set == LAST_SET) begin
        prs_init_done <= 1'b1;
      end
    end
  end

  // Table requests
  wire mgmt_request = csr_tbl_valid && (csr_tbl_id == WTS_TBL_SID);
  wire mgmt_op_known = (mgmt_op == WTS_TBL_OP_READ) || (mgmt_op == WTS_TBL_OP_WRITE);
  wire mgmt_index_ok = (mgmt_index < INDEX_LIMIT);
  wire [WTS_SID_WORD_W-1:0] mgmt_rdata = mgmt_half ? ram_rdata1 : ram_rdata0;
  wire [WTS_SID_E_W-1:0] mgmt_way_rdata = mgmt_rdata[mgmt_way*WTS_SID_E_W+:WTS_SID_E_W];

  wire [WTS_SID_E_W-1:0] wdata_entry = {
    csr_tbl_wdata[WTS_SID_T_VALID_LSB],
    csr_tbl_wdata[WTS_SID_T_TYPE_LSB],
    csr_tbl_wdata[WTS_SID_T_HANDLE_LSB+:WTS_HANDLE_W],
    csr_tbl_wdata[WTS_SID_T_VID_LSB+:WTS_VID_W],
    csr_tbl_wdata[WTS_SID_T_MAC_LSB+:WTS_MAC_W]
  };

  reg [WTS_TBL_DATA_W-1:0] read_data;

  always @(*) begin
    read_data = {WTS_TBL_DATA_W{1'b0}};
    read_data[WTS_SID_T_MAC_LSB+:WTS_MAC_W] = mgmt_way_rdata[WTS_SID_E_MAC_LSB+:WTS_MAC_W];
    read_data[WTS_SID_T_VID_LSB+:WTS_VID_W] = mgmt_way_rdata[WTS_SID_E_VID_LSB+:WTS_VID_W];
    read_data[WTS_SID_T_HANDLE_LSB+:WTS_HANDLE_W] =
        mgmt_way_rdata[WTS_SID_E_HANDLE_LSB+:WTS_HANDLE_W];
    read_data[WTS_SID_T_TYPE_LSB] = mgmt_way_rdata[WTS_SID_E_TYPE_LSB];
    read_data[WTS_SID_T_VALID_LSB] = mgmt_way_rdata[WTS_SID_E_VALID_LSB];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mgmt_state <= MGMT_IDLE;
      prs_tbl_ack <= 1'b0;
      prs_tbl_status <= WTS_TBL_OK;
    end else begin
      prs_tbl_ack <= 1'b0;
      case (mgmt_state)
        MGMT_IDLE: begin
          if (mgmt_request) begin
            mgmt_state <= MGMT_CHECK;
          end
        end
        MGMT_CHECK: begin
          if (prs_init_done) begin
            if (!mgmt_op_known) begin
              prs_tbl_ack <= 1'b1;
              prs_tbl_status <= WTS_TBL_BAD_OP;
              mgmt_state <= MGMT_IDLE;
            end else if (!mgmt_index_ok) begin
              prs_tbl_ack <= 1'b1;
              prs_tbl_status <= WTS_TBL_BAD_INDEX;
              mgmt_state <= MGMT_IDLE;
            end else begin
              mgmt_state <= MGMT_READ;
            end
          end
        end
        MGMT_READ: begin
          if (mgmt_read_go) begin
            mgmt_state <= MGMT_CAPTURE;
          end
        end
        MGMT_CAPTURE: begin
          if (mgmt_op == WTS_TBL_OP_READ) begin
            prs_tbl_ack <= 1'b1;
            prs_tbl_status <= WTS_TBL_OK;
            mgmt_state <= MGMT_IDLE;
          end else begin
            mgmt_state <= MGMT_WRITE;
          end
        end
        MGMT_WRITE: begin
          if (mgmt_write_go) begin
            prs_tbl_ack <= 1'b1;
            prs_tbl_status <= WTS_TBL_OK;
            mgmt_state <= MGMT_IDLE;
          end
        end
        default: mgmt_state <= MGMT_IDLE;
      endcase
    end
  end

  // Request fields and the merged set word
  always @(posedge clk) begin
    if (mgmt_state == MGMT_IDLE && mgmt_request) begin
      mgmt_op <= csr_tbl_op;
      mgmt_index <= csr_tbl_index;
      mgmt_entry <= wdata_entry;
    end
    if (mgmt_state == MGMT_CAPTURE) begin
      mgmt_word <= mgmt_rdata;
      mgmt_word[mgmt_way*WTS_SID_E_W+:WTS_SID_E_W] <= mgmt_entry;
    end
    prs_tbl_rdata <= (mgmt_state == MGMT_CAPTURE && mgmt_op == WTS_TBL_OP_READ) ?
        read_data : {WTS_TBL_DATA_W{1'b0}};
  end

endmodule

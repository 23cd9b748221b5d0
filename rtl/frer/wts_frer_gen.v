// Sequence generation table

module wts_frer_gen (
    clk,
    rst_n,
    gen_rd_valid,
    gen_rd_handle,
    gen_entry,
    gen_wb_valid,
    gen_wb_handle,
    gen_wb_entry,
    map_rd_valid,
    map_rd_handle,
    map_entry,
    gen_tbl_valid,
    csr_tbl_op,
    csr_tbl_index,
    csr_tbl_wdata,
    gen_tbl_ack,
    gen_tbl_rdata,
    gen_tbl_status,
    gen_init_done
);

  `include "wts_defs.vh"
  `include "wts_regs.vh"
  `include "wts_frer.vh"

  localparam [WTS_HANDLE_W-1:0] LAST_ENTRY = WTS_NUM_GENERATORS[WTS_HANDLE_W-1:0] - 1'b1;
  localparam [WTS_TBL_INDEX_W-1:0] INDEX_LIMIT = WTS_NUM_GENERATORS[WTS_TBL_INDEX_W-1:0];

  // Management states
  localparam [1:0] MGMT_IDLE = 2'd0;
  localparam [1:0] MGMT_CHECK = 2'd1;
  localparam [1:0] MGMT_ACCESS = 2'd2;
  localparam [1:0] MGMT_CAPTURE = 2'd3;

  input wire clk;
  input wire rst_n;
  input wire gen_rd_valid;
  input wire [WTS_HANDLE_W-1:0] gen_rd_handle;
  output wire [WTS_GEN_E_W-1:0] gen_entry;
  input wire gen_wb_valid;
  input wire [WTS_HANDLE_W-1:0] gen_wb_handle;
  input wire [WTS_GEN_E_W-1:0] gen_wb_entry;
  input wire map_rd_valid;
  input wire [WTS_HANDLE_W-1:0] map_rd_handle;
  output wire [WTS_RCV_MAP_W-1:0] map_entry;
  input wire gen_tbl_valid;
  input wire [WTS_TBL_OP_W-1:0] csr_tbl_op;
  input wire [WTS_TBL_INDEX_W-1:0] csr_tbl_index;
  input wire [WTS_TBL_DATA_W-1:0] csr_tbl_wdata;
  output reg gen_tbl_ack;
  output reg [WTS_TBL_DATA_W-1:0] gen_tbl_rdata;
  output reg [WTS_TBL_STATUS_W-1:0] gen_tbl_status;
  output reg gen_init_done;

  reg [1:0] mgmt_state;
  reg [WTS_TBL_OP_W-1:0] mgmt_op;
  reg [WTS_HANDLE_W-1:0] mgmt_index;
  reg mgmt_index_ok;
  reg [WTS_GEN_E_W-1:0] mgmt_entry;
  reg [WTS_HANDLE_W-1:0] sweep_index;

  wire sweep = !gen_init_done;
  wire mgmt_access = (mgmt_state == MGMT_ACCESS);
  wire mgmt_is_write = (mgmt_op == WTS_TBL_OP_WRITE);
  wire mgmt_read_go = mgmt_access && !mgmt_is_write && !gen_rd_valid;
  wire mgmt_write_go = mgmt_access && mgmt_is_write && !gen_wb_valid;

  wire [WTS_GEN_E_W-1:0] wdata_entry = {
    csr_tbl_wdata[WTS_GEN_T_SEQ_LSB+:WTS_SEQ_W],
    csr_tbl_wdata[WTS_GEN_T_STRIP_LSB+:WTS_MAX_PORTS],
    csr_tbl_wdata[WTS_GEN_T_SPLIT_LSB+:WTS_MAX_PORTS],
    csr_tbl_wdata[WTS_GEN_T_RCV_INDEX_LSB+:WTS_RECOVERY_W],
    csr_tbl_wdata[WTS_GEN_T_RCV_EN_LSB],
    csr_tbl_wdata[WTS_GEN_T_GEN_EN_LSB]
  };

  // Read port for lookups first, write port for write-backs first
  wire ram_rd_en = gen_rd_valid || mgmt_read_go;
  wire [WTS_HANDLE_W-1:0] ram_rd_addr = gen_rd_valid ? gen_rd_handle : mgmt_index;
  wire ram_wr_en = sweep || gen_wb_valid || mgmt_write_go;
  wire [WTS_HANDLE_W-1:0] ram_wr_addr = sweep ? sweep_index :
      gen_wb_valid ? gen_wb_handle : mgmt_index;
  wire [WTS_GEN_E_W-1:0] ram_wr_data = sweep ? {WTS_GEN_E_W{1'b0}} :
      gen_wb_valid ? gen_wb_entry : mgmt_entry;
  wire [WTS_GEN_E_W-1:0] ram_rd_data;

  wts_ram_1r1w #(
      .WIDTH(WTS_GEN_E_W),
      .DEPTH(WTS_NUM_GENERATORS)
  ) u_entries (
      .clk(clk),
      .rd_en(ram_rd_en),
      .rd_addr(ram_rd_addr),
      .rd_data(ram_rd_data),
      .wr_en(ram_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data(ram_wr_data)
  );

  // Copy of the recovery fields for the header contexts, read at prs_ph
  wire map_wr_en = sweep || mgmt_write_go;
  wire [WTS_RCV_MAP_W-1:0] map_wr_data = sweep ? {WTS_RCV_MAP_W{1'b0}} : {
    mgmt_entry[WTS_GEN_E_RCV_INDEX_LSB+:WTS_RECOVERY_W], mgmt_entry[WTS_GEN_E_RCV_EN_LSB]
  };

  wts_ram_1r1w #(
      .WIDTH(WTS_RCV_MAP_W),
      .DEPTH(WTS_NUM_GENERATORS)
  ) u_map (
      .clk(clk),
      .rd_en(map_rd_valid),
      .rd_addr(map_rd_handle),
      .rd_data(map_entry),
      .wr_en(map_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data(map_wr_data)
  );

  // Forward a write that meets a read of the same entry in one cycle
  reg lookup_forward_q;
  reg mgmt_forward_q;
  reg [WTS_GEN_E_W-1:0] forward_entry_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_forward_q <= 1'b0;
      mgmt_forward_q   <= 1'b0;
    end else begin
      lookup_forward_q <= gen_rd_valid && mgmt_write_go && (gen_rd_handle == mgmt_index);
      mgmt_forward_q   <= mgmt_read_go && gen_wb_valid && (gen_wb_handle == mgmt_index);
    end
  end

  always @(posedge clk) begin
    forward_entry_q <= gen_wb_valid ? gen_wb_entry : mgmt_entry;
  end

  assign gen_entry = lookup_forward_q ? forward_entry_q : ram_rd_data;
  wire [WTS_GEN_E_W-1:0] mgmt_rd_entry = mgmt_forward_q ? forward_entry_q : ram_rd_data;

  // Init sweep
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_index   <= {WTS_HANDLE_W{1'b0}};
      gen_init_done <= 1'b0;
    end else if (sweep) begin
      sweep_index <= sweep_index + 1'b1;
      if (sweep_index == LAST_ENTRY) begin
        gen_init_done <= 1'b1;
      end
    end
  end

  // Table requests
  wire mgmt_op_known = (mgmt_op == WTS_TBL_OP_READ) || mgmt_is_write;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mgmt_state <= MGMT_IDLE;
      gen_tbl_ack <= 1'b0;
      gen_tbl_status <= WTS_TBL_OK;
    end else begin
      gen_tbl_ack <= 1'b0;
      case (mgmt_state)
        MGMT_IDLE: begin
          if (gen_tbl_valid) begin
            mgmt_state <= MGMT_CHECK;
          end
        end
        MGMT_CHECK: begin
          if (gen_init_done) begin
            if (!mgmt_op_known) begin
              gen_tbl_ack <= 1'b1;
              gen_tbl_status <= WTS_TBL_BAD_OP;
              mgmt_state <= MGMT_IDLE;
            end else if (!mgmt_index_ok) begin
              gen_tbl_ack <= 1'b1;
              gen_tbl_status <= WTS_TBL_BAD_INDEX;
              mgmt_state <= MGMT_IDLE;
            end else begin
              mgmt_state <= MGMT_ACCESS;
            end
          end
        end
        MGMT_ACCESS: begin
          if (mgmt_write_go) begin
            gen_tbl_ack <= 1'b1;
            gen_tbl_status <= WTS_TBL_OK;
            mgmt_state <= MGMT_IDLE;
          end else if (mgmt_read_go) begin
            mgmt_state <= MGMT_CAPTURE;
          end
        end
        default: begin
          gen_tbl_ack <= 1'b1;
          gen_tbl_status <= WTS_TBL_OK;
          mgmt_state <= MGMT_IDLE;
        end
      endcase
    end
  end

  reg [WTS_TBL_DATA_W-1:0] read_data;

  always @(*) begin
    read_data = {WTS_TBL_DATA_W{1'b0}};
    read_data[WTS_GEN_T_GEN_EN_LSB] = mgmt_rd_entry[WTS_GEN_E_GEN_EN_LSB];
    read_data[WTS_GEN_T_RCV_EN_LSB] = mgmt_rd_entry[WTS_GEN_E_RCV_EN_LSB];
    read_data[WTS_GEN_T_RCV_INDEX_LSB+:WTS_RECOVERY_W] =
        mgmt_rd_entry[WTS_GEN_E_RCV_INDEX_LSB+:WTS_RECOVERY_W];
    read_data[WTS_GEN_T_SEQ_LSB+:WTS_SEQ_W] = mgmt_rd_entry[WTS_GEN_E_SEQ_LSB+:WTS_SEQ_W];
    read_data[WTS_GEN_T_SPLIT_LSB+:WTS_MAX_PORTS] = mgmt_rd_entry[WTS_GEN_E_SPLIT_LSB+:WTS_MAX_PORTS];
    read_data[WTS_GEN_T_STRIP_LSB+:WTS_MAX_PORTS] = mgmt_rd_entry[WTS_GEN_E_STRIP_LSB+:WTS_MAX_PORTS];
  end

  always @(posedge clk) begin
    if (mgmt_state == MGMT_IDLE && gen_tbl_valid) begin
      mgmt_op <= csr_tbl_op;
      mgmt_index <= csr_tbl_index[WTS_HANDLE_W-1:0];
      mgmt_index_ok <= (csr_tbl_index < INDEX_LIMIT);
      mgmt_entry <= wdata_entry;
    end
    gen_tbl_rdata <= (mgmt_state == MGMT_CAPTURE) ? read_data : {WTS_TBL_DATA_W{1'b0}};
  end

endmodule

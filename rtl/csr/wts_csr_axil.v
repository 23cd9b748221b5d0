// AXI4-Lite slave front end

module wts_csr_axil (
    clk,
    rst_n,
    s_axil_awvalid,
    s_axil_awready,
    s_axil_awaddr,
    s_axil_wvalid,
    s_axil_wready,
    s_axil_wdata,
    s_axil_wstrb,
    s_axil_bvalid,
    s_axil_bready,
    s_axil_bresp,
    s_axil_arvalid,
    s_axil_arready,
    s_axil_araddr,
    s_axil_rvalid,
    s_axil_rready,
    s_axil_rdata,
    s_axil_rresp,
    access_valid,
    access_write,
    access_addr,
    access_wdata,
    access_wstrb,
    access_done,
    access_rdata,
    access_err
);

  `include "wts_regs.vh"
  `include "wts_csr.vh"

  input wire clk;
  input wire rst_n;
  input wire s_axil_awvalid;
  output wire s_axil_awready;
  input wire [WTS_AXI_ADDR_W-1:0] s_axil_awaddr;
  input wire s_axil_wvalid;
  output wire s_axil_wready;
  input wire [WTS_AXI_DATA_W-1:0] s_axil_wdata;
  input wire [4-1:0] s_axil_wstrb;
  output wire s_axil_bvalid;
  input wire s_axil_bready;
  output wire [2-1:0] s_axil_bresp;
  input wire s_axil_arvalid;
  output wire s_axil_arready;
  input wire [WTS_AXI_ADDR_W-1:0] s_axil_araddr;
  output wire s_axil_rvalid;
  input wire s_axil_rready;
  output wire [WTS_AXI_DATA_W-1:0] s_axil_rdata;
  output wire [2-1:0] s_axil_rresp;
  output reg access_valid;
  output reg access_write;
  output reg [WTS_AXI_ADDR_W-1:0] access_addr;
  output reg [WTS_AXI_DATA_W-1:0] access_wdata;
  output reg [4-1:0] access_wstrb;
  input wire access_done;
  input wire [WTS_AXI_DATA_W-1:0] access_rdata;
  input wire access_err;

  reg live;
  reg aw_full;
  reg [WTS_AXI_ADDR_W-1:0] aw_addr;
  reg w_full;
  reg [WTS_AXI_DATA_W-1:0] w_data;
  reg [4-1:0] w_strb;
  reg ar_full;
  reg [WTS_AXI_ADDR_W-1:0] ar_addr;
  reg busy;
  reg last_was_write;
  reg bvalid_q;
  reg [1:0] bresp_q;
  reg rvalid_q;
  reg [WTS_AXI_DATA_W-1:0] rdata_q;
  reg [1:0] rresp_q;

  // Open the channels one cycle after reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live <= 1'b0;
    end else begin
      live <= 1'b1;
    end
  end

  wire aw_take = s_axil_awvalid && s_axil_awready;
  wire w_take = s_axil_wvalid && s_axil_wready;
  wire ar_take = s_axil_arvalid && s_axil_arready;

  // Start a write or a read, taking turns when both wait
  wire write_ready = aw_full && w_full && !bvalid_q;
  wire read_ready = ar_full && !rvalid_q;
  wire start_write = !busy && write_ready && (!read_ready || !last_was_write);
  wire start_read = !busy && read_ready && !start_write;

  // Hold the address and data channels
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_full <= 1'b0;
      w_full  <= 1'b0;
      ar_full <= 1'b0;
    end else begin
      if (aw_take) begin
        aw_full <= 1'b1;
      end else if (start_write) begin
        aw_full <= 1'b0;
      end
      if (w_take) begin
        w_full <= 1'b1;
      end else if (start_write) begin
        w_full <= 1'b0;
      end
      if (ar_take) begin
        ar_full <= 1'b1;
      end else if (start_read) begin
        ar_full <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (aw_take) begin
      aw_addr <= s_axil_awaddr;
    end
    if (w_take) begin
      w_data <= s_axil_wdata;
      w_strb <= s_axil_wstrb;
    end
    if (ar_take) begin
      ar_addr <= s_axil_araddr;
    end
  end

  // Run one access at a time
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= 1'b0;
      last_was_write <= 1'b0;
      access_valid <= 1'b0;
      access_write <= 1'b0;
      access_addr <= {WTS_AXI_ADDR_W{1'b0}};
      access_wdata <= {WTS_AXI_DATA_W{1'b0}};
      access_wstrb <= 4'd0;
    end else begin
      access_valid <= start_write || start_read;
      if (start_write || start_read) begin
        busy <= 1'b1;
        last_was_write <= start_write;
        access_write <= start_write;
        access_addr <= start_write ? aw_addr : ar_addr;
        access_wdata <= w_data;
        access_wstrb <= start_write ? w_strb : 4'd0;
      end else if (access_done) begin
        busy <= 1'b0;
      end
    end
  end

  // Responses
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bvalid_q <= 1'b0;
      bresp_q  <= WTS_AXI_OKAY;
      rvalid_q <= 1'b0;
      rdata_q  <= {WTS_AXI_DATA_W{1'b0}};
      rresp_q  <= WTS_AXI_OKAY;
    end else begin
      if (access_done && busy && access_write) begin
        bvalid_q <= 1'b1;
        bresp_q  <= access_err ? WTS_AXI_SLVERR : WTS_AXI_OKAY;
      end else if (s_axil_bready) begin
        bvalid_q <= 1'b0;
      end
      if (access_done && busy && !access_write) begin
        rvalid_q <= 1'b1;
        rdata_q  <= access_rdata;
        rresp_q  <= access_err ? WTS_AXI_SLVERR : WTS_AXI_OKAY;
      end else if (s_axil_rready) begin
        rvalid_q <= 1'b0;
      end
    end
  end

  assign s_axil_awready = live && !aw_full;
  assign s_axil_wready  = live && !w_full;
  assign s_axil_arready = live && !ar_full;
  assign s_axil_bvalid  = bvalid_q;
  assign s_axil_bresp   = bresp_q;
  assign s_axil_rvalid  = rvalid_q;
  assign s_axil_rdata   = rdata_q;
  assign s_axil_rresp   = rresp_q;

endmodule

// AXI4-Lite master tasks
//
// Included inside a testbench module that declares clk and the s_axil_*
// signals. Every task starts and ends at a falling clock edge, where the
// inputs are driven and the outputs are sampled.

localparam int AXIL_TOGETHER = 0;
localparam int AXIL_AW_FIRST = 1;
localparam int AXIL_W_FIRST = 2;

int axil_gap = 3;

task automatic axil_init();
  s_axil_awvalid = 1'b0;
  s_axil_awaddr = '0;
  s_axil_awprot = '0;
  s_axil_wvalid = 1'b0;
  s_axil_wdata = '0;
  s_axil_wstrb = '0;
  s_axil_bready = 1'b0;
  s_axil_arvalid = 1'b0;
  s_axil_araddr = '0;
  s_axil_arprot = '0;
  s_axil_rready = 1'b0;
endtask

task automatic axil_send_aw(input logic [19:0] addr);
  s_axil_awvalid = 1'b1;
  s_axil_awaddr = addr;
  while (!s_axil_awready) @(negedge clk);
  @(negedge clk);
  s_axil_awvalid = 1'b0;
endtask

task automatic axil_send_w(input logic [31:0] data, input logic [3:0] strb);
  s_axil_wvalid = 1'b1;
  s_axil_wdata = data;
  s_axil_wstrb = strb;
  while (!s_axil_wready) @(negedge clk);
  @(negedge clk);
  s_axil_wvalid = 1'b0;
endtask

task automatic axil_write_full(input logic [19:0] addr, input logic [31:0] data,
                               input logic [3:0] strb, input int order,
                               output logic [1:0] resp);
  fork
    begin
      if (order == AXIL_W_FIRST) repeat (axil_gap) @(negedge clk);
      axil_send_aw(addr);
    end
    begin
      if (order == AXIL_AW_FIRST) repeat (axil_gap) @(negedge clk);
      axil_send_w(data, strb);
    end
  join
  s_axil_bready = 1'b1;
  while (!s_axil_bvalid) @(negedge clk);
  resp = s_axil_bresp;
  @(negedge clk);
  s_axil_bready = 1'b0;
endtask

task automatic axil_write(input logic [19:0] addr, input logic [31:0] data,
                          output logic [1:0] resp);
  axil_write_full(addr, data, 4'hF, AXIL_TOGETHER, resp);
endtask

task automatic axil_read(input logic [19:0] addr, output logic [31:0] data,
                         output logic [1:0] resp);
  s_axil_arvalid = 1'b1;
  s_axil_araddr = addr;
  while (!s_axil_arready) @(negedge clk);
  @(negedge clk);
  s_axil_arvalid = 1'b0;
  s_axil_rready = 1'b1;
  while (!s_axil_rvalid) @(negedge clk);
  data = s_axil_rdata;
  resp = s_axil_rresp;
  @(negedge clk);
  s_axil_rready = 1'b0;
endtask

// Read both halves of a 64-bit counter, low word first
task automatic axil_read64(input logic [19:0] addr, output logic [63:0] value,
                           output logic [1:0] resp);
  logic [31:0] low;
  logic [31:0] high;
  logic [1:0] resp_high;
  axil_read(addr, low, resp);
  axil_read(addr + 20'd4, high, resp_high);
  value = {high, low};
  if (resp == 2'b00) resp = resp_high;
endtask

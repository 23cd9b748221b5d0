// Direct AXI4-Lite drive

localparam int AXIL_TOGETHER = 0;
localparam int AXIL_AW_FIRST = 1;
localparam int AXIL_W_FIRST = 2;

int direct_gap = 3;

// Take both channels from the master of the environment
task automatic direct_init();
  direct_awvalid = 1'b0;
  direct_awaddr = '0;
  direct_awprot = '0;
  direct_wvalid = 1'b0;
  direct_wdata = '0;
  direct_wstrb = '0;
  direct_bready = 1'b0;
  direct_arvalid = 1'b0;
  direct_araddr = '0;
  direct_arprot = '0;
  direct_rready = 1'b0;
  direct_on = 1'b1;
endtask

// Every task starts and ends at a falling edge, where inputs are driven and outputs sampled
task automatic direct_send_aw(input logic [19:0] addr);
  direct_awvalid = 1'b1;
  direct_awaddr = addr;
  direct_awprot = 3'($urandom);
  while (!s_axil_awready) @(negedge clk);
  @(negedge clk);
  direct_awvalid = 1'b0;
endtask

task automatic direct_send_w(input logic [31:0] data, input logic [3:0] strb);
  direct_wvalid = 1'b1;
  direct_wdata = data;
  direct_wstrb = strb;
  while (!s_axil_wready) @(negedge clk);
  @(negedge clk);
  direct_wvalid = 1'b0;
endtask

task automatic direct_write_full(input logic [19:0] addr, input logic [31:0] data,
                                 input logic [3:0] strb, input int order, output logic [1:0] resp);
  fork
    begin
      if (order == AXIL_W_FIRST) repeat (direct_gap) @(negedge clk);
      direct_send_aw(addr);
    end
    begin
      if (order == AXIL_AW_FIRST) repeat (direct_gap) @(negedge clk);
      direct_send_w(data, strb);
    end
  join
  direct_bready = 1'b1;
  while (!s_axil_bvalid) @(negedge clk);
  resp = s_axil_bresp;
  @(negedge clk);
  direct_bready = 1'b0;
endtask

task automatic direct_write(input logic [19:0] addr, input logic [31:0] data,
                            output logic [1:0] resp);
  direct_write_full(addr, data, 4'hF, AXIL_TOGETHER, resp);
endtask

task automatic direct_read(input logic [19:0] addr, output logic [31:0] data,
                           output logic [1:0] resp);
  direct_arvalid = 1'b1;
  direct_araddr = addr;
  direct_arprot = 3'($urandom);
  while (!s_axil_arready) @(negedge clk);
  @(negedge clk);
  direct_arvalid = 1'b0;
  direct_rready = 1'b1;
  while (!s_axil_rvalid) @(negedge clk);
  data = s_axil_rdata;
  resp = s_axil_rresp;
  @(negedge clk);
  direct_rready = 1'b0;
endtask

// Read with the response checked
task automatic direct_expect_read(input logic [19:0] addr, input logic [31:0] expected,
                                  input logic [1:0] expected_resp, input string what);
  logic [31:0] got;
  logic [1:0] got_resp;
  direct_read(addr, got, got_resp);
  check(got_resp == expected_resp && (expected_resp != WTS_AXI_OKAY || got == expected),
        $sformatf("%s: read 0x%05x got 0x%08x resp %0d, expected 0x%08x resp %0d", what, addr, got,
                  got_resp, expected, expected_resp));
endtask

task automatic direct_expect_write(input logic [19:0] addr, input logic [31:0] wdata,
                                   input logic [1:0] expected_resp, input string what);
  logic [1:0] got_resp;
  direct_write(addr, wdata, got_resp);
  check(got_resp == expected_resp,
        $sformatf("%s: write 0x%05x resp %0d, expected %0d", what, addr, got_resp, expected_resp));
endtask

// AXI4-Lite master

module wts_axil_master (
    input logic clk,
    output logic awvalid,
    input logic awready,
    output logic [19:0] awaddr,
    output logic [2:0] awprot,
    output logic wvalid,
    input logic wready,
    output logic [31:0] wdata,
    output logic [3:0] wstrb,
    input logic bvalid,
    output logic bready,
    input logic [1:0] bresp,
    output logic arvalid,
    input logic arready,
    output logic [19:0] araddr,
    output logic [2:0] arprot,
    input logic rvalid,
    output logic rready,
    input logic [31:0] rdata,
    input logic [1:0] rresp
);

  import wts_env_pkg::*;

  localparam int TOGETHER = 0;
  localparam int ADDRESS_FIRST = 1;
  localparam int DATA_FIRST = 2;
  localparam int RESPONSE_TIMEOUT = 200000;

  int max_gap = 3;

  // Write with the address and data channels in a random order
  task automatic do_write(input wts_axil_request request);
    int order = request.together ? TOGETHER : $urandom_range(0, 2);
    int address_wait = (order == DATA_FIRST) ? $urandom_range(1, max_gap) : 0;
    int data_wait = (order == ADDRESS_FIRST) ? $urandom_range(1, max_gap) : 0;
    bit address_done = 0;
    bit data_done = 0;
    int waited = 0;
    awaddr = request.addr;
    awprot = 3'($urandom);
    wdata  = request.data;
    wstrb  = request.strb;

    // Offer each channel after its own delay until it is taken
    while (!address_done || !data_done) begin
      awvalid = !address_done && address_wait == 0;
      wvalid  = !data_done && data_wait == 0;
      @(posedge clk);
      if (awvalid && awready) address_done = 1;
      if (wvalid && wready) data_done = 1;
      if (address_wait > 0) address_wait--;
      if (data_wait > 0) data_wait--;
      @(negedge clk);
    end
    awvalid = 1'b0;
    wvalid  = 1'b0;

    // Collect the response
    repeat ($urandom_range(0, 1)) @(negedge clk);
    bready = 1'b1;
    do begin
      @(posedge clk);
      waited++;
    end while (!bvalid && waited < RESPONSE_TIMEOUT);
    check(bvalid, $sformatf("axil write %05x: no response", request.addr));
    request.resp = bresp;
    @(negedge clk);
    bready = 1'b0;
  endtask

  task automatic do_read(input wts_axil_request request);
    int waited = 0;
    arvalid = 1'b1;
    araddr  = request.addr;
    arprot  = 3'($urandom);
    do @(posedge clk); while (!arready);
    @(negedge clk);
    arvalid = 1'b0;

    // Collect the data
    repeat ($urandom_range(0, 1)) @(negedge clk);
    rready = 1'b1;
    do begin
      @(posedge clk);
      waited++;
    end while (!rvalid && waited < RESPONSE_TIMEOUT);
    check(rvalid, $sformatf("axil read %05x: no response", request.addr));
    request.data = rdata;
    request.resp = rresp;
    @(negedge clk);
    rready = 1'b0;
  endtask

  // Serve the queued accesses one at a time
  initial begin
    awvalid = 1'b0;
    awaddr  = '0;
    awprot  = '0;
    wvalid  = 1'b0;
    wdata   = '0;
    wstrb   = '0;
    bready  = 1'b0;
    arvalid = 1'b0;
    araddr  = '0;
    arprot  = '0;
    rready  = 1'b0;
    forever begin
      @(negedge clk);
      if (axil_requests.size() != 0) begin
        automatic wts_axil_request request = axil_requests.pop_front();

        // A request can release the core reset in the cycle it is raised, or wait for a port
        // or a cycle
        if (request.release_reset) core_reset = 0;
        while (request.after_port_ready >= 0 && !rx_ready_now[request.after_port_ready])
          @(negedge clk);
        while (cycle < request.not_before) @(negedge clk);
        request.raised = cycle;
        if (request.write) do_write(request);
        else do_read(request);
        request.done = 1;
      end
    end
  end

endmodule

// Synchronizer and reset synchronizer test

module tb_wts_sync #(
    parameter int WIDTH = 8,
    parameter logic [WIDTH-1:0] RESET_VALUE = 8'ha5,
    parameter int OPERATIONS = 5000
);

  logic clk;
  logic rst_n;
  logic [WIDTH-1:0] d;
  logic [WIDTH-1:0] q;
  logic rst_sync_n;

  logic [WIDTH-1:0] history[2];
  int passed = 0;
  int failed = 0;
  int seed;

  // Clock, and a reset edge right after time zero
  initial begin
    clk   = 1'b0;
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
  end

  always #5 clk = ~clk;

  wts_sync #(
      .WIDTH(WIDTH),
      .RESET_VALUE(RESET_VALUE)
  ) u_sync (
      .clk(clk),
      .rst_n(rst_n),
      .d(d),
      .q(q)
  );

  wts_reset_sync u_reset_sync (
      .clk(clk),
      .rst_n(rst_n),
      .rst_sync_n(rst_sync_n)
  );

  task automatic check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 10) $display("FAIL at %0t: %s", $time, what);
    end
  endtask

  // Assert reset between edges and release it again
  task automatic pulse_reset(int cycles);
    #($urandom_range(1, 4));
    rst_n = 1'b0;
    #1;
    check(!rst_sync_n, "reset output not asserted at once");
    check(q == RESET_VALUE, $sformatf("q %h in reset, expected %h", q, RESET_VALUE));
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;

    // Release on the second rising edge
    @(posedge clk);
    #1;
    check(!rst_sync_n, "reset released on the first edge");
    check(q == RESET_VALUE, $sformatf("q %h one edge after reset, expected %h", q, RESET_VALUE));
    @(posedge clk);
    #1;
    check(rst_sync_n, "reset not released on the second edge");
    check(q == d, $sformatf("q %h two edges after reset, expected %h", q, d));
    @(negedge clk);
    history[1] = d;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    $display("tb_wts_sync: WIDTH %0d seed %0d", WIDTH, seed);

    d = '0;
    @(negedge clk);
    pulse_reset(3);

    // Data follows two edges later, with a reset now and then
    for (int op = 0; op < OPERATIONS; op++) begin
      if ($urandom_range(199) == 0) begin
        d = WIDTH'($urandom);
        pulse_reset($urandom_range(1, 5));
      end
      d = WIDTH'($urandom);
      @(posedge clk);
      history[0] = history[1];
      history[1] = d;
      #1;
      check(q == history[0], $sformatf("q %h, expected %h", q, history[0]));
      check(rst_sync_n, "reset output low in operation");
      @(negedge clk);
      if ((op + 1) % 1000 == 0) begin
        $display("tb_wts_sync: %0d cycles, %0d passed, %0d failed", op + 1, passed, failed);
      end
    end

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule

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
  logic clk_run;
  string test_name;

  // Clock, and a reset edge right after time zero
  initial begin
    clk = 1'b0;
    clk_run = !$test$plusargs("test=reset_pulse");
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
  end

  // Stop the clock low while clk_run is clear
  always #5 if (clk_run) clk = ~clk;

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

  // Pulse reset while the clock is stopped, so no edge sees it low
  task automatic pulse_reset_stopped();
    d = ~RESET_VALUE;
    @(negedge clk);
    clk_run = 1'b0;
    #3 rst_n = 1'b0;
    #1;
    check(!rst_sync_n, "reset output not asserted at once with the clock stopped");
    check(q == RESET_VALUE, $sformatf("q %h in reset, expected %h", q, RESET_VALUE));
    #3 rst_n = 1'b1;
    #4 clk_run = 1'b1;

    // Release on the second rising edge
    @(posedge clk);
    #1;
    check(!rst_sync_n, "reset released on the first edge after a stopped-clock pulse");
    check(q == RESET_VALUE, $sformatf("q %h one edge after reset, expected %h", q, RESET_VALUE));
    @(posedge clk);
    #1;
    check(rst_sync_n, "reset not released on the second edge after a stopped-clock pulse");
    check(q == d, $sformatf("q %h two edges after reset, expected %h", q, d));
    @(negedge clk);
    history[1] = d;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    $display("tb_wts_sync: WIDTH %0d seed %0d test %s", WIDTH, seed, test_name);

    d = '0;
    if (test_name == "reset_pulse") begin
      // Power up with the clock idle until the first reset pulse is over
      #4 rst_n = 1'b1;
      #2 clk_run = 1'b1;
      repeat (2) @(posedge clk);
      #1;
      check(rst_sync_n, "reset not released two edges after power-up");

      // Pulse between edges after at least three edges with reset high
      for (int pulse = 0; pulse < 20; pulse++) begin
        repeat ($urandom_range(3, 8)) @(negedge clk);
        pulse_reset_stopped();
      end
      $display("tb_wts_sync: 20 stopped-clock reset pulses, %0d passed, %0d failed", passed,
               failed);
    end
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

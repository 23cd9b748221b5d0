// Round-robin arbiter test

module tb_wts_rr_arb #(
    parameter int N = 5,
    parameter int OPERATIONS = 20000
);

  localparam int INDEX_W = (N > 1) ? $clog2(N) : 1;

  logic clk;
  logic rst_n;
  logic [N-1:0] req;
  logic advance;
  logic [N-1:0] grant;
  logic [INDEX_W-1:0] grant_index;

  int last_granted;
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

  wts_rr_arb #(
      .N(N)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .req(req),
      .advance(advance),
      .grant(grant),
      .grant_index(grant_index)
  );

  task automatic check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 10) $display("FAIL at %0t: %s", $time, what);
    end
  endtask

  // First requester after the last grant, -1 for none
  function automatic int expected_winner(logic [N-1:0] requests);
    for (int step = 1; step <= N; step++) begin
      int candidate = (last_granted + step) % N;
      if (requests[candidate]) return candidate;
    end
    return -1;
  endfunction

  // One cycle with a random request vector of the given density
  task automatic cycle(int req_percent, int advance_percent);
    int winner;
    for (int i = 0; i < N; i++) req[i] = ($urandom_range(99) < req_percent);
    advance = ($urandom_range(99) < advance_percent);
    #1;
    winner = expected_winner(req);
    if (winner < 0) begin
      check(grant == '0, $sformatf("grant %b without requests", grant));
    end else begin
      check(grant == (N'(1) << winner), $sformatf(
            "req %b after %0d: grant %b, expected %0d", req, last_granted, grant, winner));
      check(int'(grant_index) == winner, $sformatf(
            "grant_index %0d, expected %0d", grant_index, winner));
    end
    @(posedge clk);
    if (advance && winner >= 0) last_granted = winner;
    @(negedge clk);
  endtask

  task automatic reset_arbiter();
    rst_n = 1'b0;
    last_granted = N - 1;
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    $display("tb_wts_rr_arb: N %0d seed %0d", N, seed);

    req = '0;
    advance = 1'b0;
    @(negedge clk);
    reset_arbiter();

    // All requesting and always advancing visits each in turn
    for (int op = 0; op < 3 * N; op++) cycle(100, 100);
    $display("tb_wts_rr_arb: rotation done, %0d passed, %0d failed", passed, failed);

    // Random densities, with resets now and then
    for (int op = 0; op < OPERATIONS; op++) begin
      if ($urandom_range(999) == 0) reset_arbiter();
      case ((op / 1000) % 4)
        0: cycle(10, 80);
        1: cycle(50, 50);
        2: cycle(90, 90);
        default: cycle(30, 20);
      endcase
      if ((op + 1) % 5000 == 0) begin
        $display("tb_wts_rr_arb: %0d cycles, %0d passed, %0d failed", op + 1, passed, failed);
      end
    end

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule

// FIFO test, flop and RAM variants

module tb_wts_fifo #(
    parameter int WIDTH = 16,
    parameter int DEPTH = 5,
    parameter bit RAM_FIFO = 1'b0,
    parameter int OPERATIONS = 20000
);

  localparam int COUNT_W = $clog2(DEPTH + 1);

  logic clk;
  logic rst_n;
  logic push;
  logic [WIDTH-1:0] push_data;
  logic full;
  logic pop;
  logic [WIDTH-1:0] pop_data;
  logic empty;
  logic [COUNT_W-1:0] count;

  logic [WIDTH-1:0] model[$];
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

  generate
    if (RAM_FIFO) begin : g_ram
      wts_fifo_ram #(
          .WIDTH(WIDTH),
          .DEPTH(DEPTH)
      ) dut (
          .clk(clk),
          .rst_n(rst_n),
          .push(push),
          .push_data(push_data),
          .full(full),
          .pop(pop),
          .pop_data(pop_data),
          .empty(empty),
          .count(count)
      );
    end else begin : g_flops
      wts_fifo #(
          .WIDTH(WIDTH),
          .DEPTH(DEPTH)
      ) dut (
          .clk(clk),
          .rst_n(rst_n),
          .push(push),
          .push_data(push_data),
          .full(full),
          .pop(pop),
          .pop_data(pop_data),
          .empty(empty),
          .count(count)
      );
    end
  endgenerate

  function automatic logic [WIDTH-1:0] random_word();
    logic [63:0] word;
    word = {$urandom, $urandom};
    return word[WIDTH-1:0];
  endfunction

  task automatic check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 10) $display("FAIL at %0t: %s", $time, what);
    end
  endtask

  // Compare flags, count and head with the model
  task automatic check_state(string where);
    check(count == model.size(), $sformatf("%s: count %0d, model %0d", where, count, model.size()));
    check(empty == (model.size() == 0), $sformatf(
          "%s: empty %0b, model %0d", where, empty, model.size()));
    check(full == (model.size() == DEPTH), $sformatf(
          "%s: full %0b, model %0d", where, full, model.size()));
    if (model.size() != 0) begin
      check(pop_data == model[0], $sformatf(
            "%s: pop_data %h, expected %h", where, pop_data, model[0]));
    end
  endtask

  // One cycle of traffic with the given push and pop chances in percent
  task automatic cycle(int push_percent, int pop_percent);
    push = !full && ($urandom_range(99) < push_percent);
    pop = !empty && ($urandom_range(99) < pop_percent);
    push_data = random_word();
    @(posedge clk);
    if (pop) void'(model.pop_front());
    if (push) model.push_back(push_data);
    @(negedge clk);
    push = 1'b0;
    pop  = 1'b0;
    check_state("traffic");
  endtask

  // Push and pop in every one of 200 cycles
  task automatic full_rate();
    int streak = 0;
    for (int op = 0; op < 200; op++) begin
      push = !full;
      pop = !empty;
      push_data = random_word();
      if (push && pop) streak++;
      @(posedge clk);
      if (pop) void'(model.pop_front());
      if (push) model.push_back(push_data);
      @(negedge clk);
      check_state("full rate");
    end
    push = 1'b0;
    pop  = 1'b0;
    check(streak == 200, $sformatf("push and pop together in %0d of 200 cycles", streak));
    $display("tb_wts_fifo: full rate, push and pop together in %0d of 200 cycles", streak);
  endtask

  task automatic reset_fifo();
    rst_n = 1'b0;
    #2;
    model.delete();
    check(empty && !full && count == 0, "flags not cleared at once by reset");
    @(negedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    check_state("after reset");
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    $display("tb_wts_fifo: %s WIDTH %0d DEPTH %0d seed %0d",
             RAM_FIFO ? "wts_fifo_ram" : "wts_fifo", WIDTH, DEPTH, seed);

    push = 1'b0;
    pop = 1'b0;
    push_data = '0;
    @(negedge clk);
    reset_fifo();

    // Random traffic, alternating between filling, draining and balance
    for (int op = 0; op < OPERATIONS; op++) begin
      case ((op / 500) % 3)
        0: cycle(80, 30);
        1: cycle(30, 80);
        default: cycle(60, 60);
      endcase
      if ((op + 1) % 5000 == 0) begin
        $display("tb_wts_fifo: %0d cycles, %0d passed, %0d failed", op + 1, passed, failed);
      end
    end

    // Push and pop every cycle from a partly filled FIFO
    while (model.size() > DEPTH / 2) cycle(0, 100);
    while (model.size() < DEPTH / 2) cycle(100, 0);
    if (DEPTH < 2) begin
      $display("tb_wts_fifo: full rate skipped, a push needs a free entry at DEPTH 1");
    end else begin
      full_rate();
    end



    // Reset in mid-traffic, then traffic again from the first cycle
    for (int round = 0; round < 20; round++) begin
      repeat ($urandom_range(1, 3 * DEPTH)) cycle(70, 40);
      reset_fifo();
      repeat (50) cycle(60, 60);
    end
    $display("tb_wts_fifo: 20 resets in mid-traffic done");

    // Drain
    while (model.size() != 0) cycle(0, 100);
    check_state("drained");

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule

// Single-port RAM wrapper test

module tb_wts_ram_1rw #(
    parameter int WIDTH = 16,
    parameter int DEPTH = 8,
    parameter int EXPECT_MACRO = -1,
    parameter int OPERATIONS = 20000
);

  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int WORDS32 = (WIDTH + 31) / 32;
  localparam string MACRO_NAMES[9] = '{
      "fakeram7_64x21",
      "fakeram7_64x25",
      "fakeram7_64x28",
      "fakeram7_64x256",
      "fakeram7_128x64",
      "fakeram7_256x32",
      "fakeram7_256x34",
      "fakeram7_256x256",
      "fakeram7_2048x39"
  };

  logic clk;
  logic en;
  logic we;
  logic [ADDR_W-1:0] addr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;

  logic [WIDTH-1:0] model[DEPTH];
  logic [WIDTH-1:0] expected;
  bit checking = 1'b0;
  int passed = 0;
  int failed = 0;
  int seed;

  // Clock
  initial clk = 1'b0;
  always #5 clk = ~clk;

  wts_ram_1rw #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .clk(clk),
      .en(en),
      .we(we),
      .addr(addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WORDS32*32-1:0] word;
    for (int i = 0; i < WORDS32; i++) begin
      word[i*32+:32] = $urandom;
    end
    return word[WIDTH-1:0];
  endfunction

  task automatic check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 10) $display("FAIL %s", what);
    end
  endtask

  // Apply one access and check the read data a cycle later
  task automatic access (bit access_en, bit access_we, int access_addr, logic [WIDTH-1:0] data);
    en = access_en;
    we = access_we;
    addr = ADDR_W'(access_addr);
    wdata = data;
    @(posedge clk);
    if (access_en) begin
      expected = model[access_addr];
      if (access_we) model[access_addr] = data;
    end
    @(negedge clk);
    // Take the unknown initial contents as they come while filling
    if (!checking) begin
      expected = rdata;
    end else begin
      check(rdata === expected, $sformatf(
            "addr %0d: rdata %h, expected %h", access_addr, rdata, expected));
    end
  endtask

  initial begin
    int last_addr;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    $display("tb_wts_ram_1rw: WIDTH %0d DEPTH %0d seed %0d", WIDTH, DEPTH, seed);

    // Check the implementation choice
    if (EXPECT_MACRO < 0) begin
      check(dut.USE_MACROS == 0, "expected the behavioural model");
      $display("tb_wts_ram_1rw: behavioural model");
    end else begin
      check(dut.USE_MACROS == 1 && dut.MACRO == EXPECT_MACRO, $sformatf(
            "expected %s, got macro %0d", MACRO_NAMES[EXPECT_MACRO], dut.MACRO));
      $display("tb_wts_ram_1rw: %0d x %0d tiles of %s", dut.ROWS, dut.COLUMNS,
               MACRO_NAMES[dut.MACRO]);
    end

    // Fill every word
    en = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    @(negedge clk);
    for (int a = 0; a < DEPTH; a++) begin
      access (1'b1, 1'b1, a, random_word());
    end
    $display("tb_wts_ram_1rw: filled %0d words", DEPTH);
    checking  = 1'b1;

    // Random accesses, a quarter of them to the last address
    last_addr = 0;
    for (int op = 0; op < OPERATIONS; op++) begin
      int a;
      a = ($urandom_range(3) == 0) ? last_addr : $urandom_range(DEPTH - 1);
      access ($urandom_range(9) < 7, $urandom_range(1), a, random_word());
      last_addr = a;
      if ((op + 1) % 5000 == 0) begin
        $display("tb_wts_ram_1rw: %0d accesses, %0d passed, %0d failed", op + 1, passed, failed);
      end
    end

    // Read back every word
    for (int a = 0; a < DEPTH; a++) begin
      access (1'b1, 1'b0, a, random_word());
    end

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule

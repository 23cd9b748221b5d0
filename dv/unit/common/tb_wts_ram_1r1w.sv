// Two-port RAM wrapper test

module tb_wts_ram_1r1w #(
    parameter int WIDTH = 16,
    parameter int DEPTH = 8,
    parameter bit EXPECT_MACROS = 1'b0,
    parameter int OPERATIONS = 20000
);

  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int WORDS32 = (WIDTH + 31) / 32;

  logic clk;
  logic rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic [WIDTH-1:0] rd_data;
  logic wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [WIDTH-1:0] wr_data;

  logic [WIDTH-1:0] model[DEPTH];
  logic [WIDTH-1:0] expected;
  bit checking = 1'b0;
  int passed = 0;
  int failed = 0;
  int collisions = 0;
  int seed;

  // Clock
  initial clk = 1'b0;
  always #5 clk = ~clk;

  wts_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .clk(clk),
      .rd_en(rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data),
      .wr_en(wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data)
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

  // Apply one read and one write, check the read data a cycle later
  task automatic access (bit read, int read_addr, bit write, int write_addr,
                         logic [WIDTH-1:0] data);
    rd_en   = read;
    rd_addr = ADDR_W'(read_addr);
    wr_en   = write;
    wr_addr = ADDR_W'(write_addr);
    wr_data = data;
    @(posedge clk);
    if (read) expected = model[read_addr];
    if (write) model[write_addr] = data;
    if (read && write && read_addr == write_addr) collisions++;
    @(negedge clk);
    // Take the unknown initial contents as they come while filling
    if (!checking) begin
      expected = rd_data;
    end else begin
      check(rd_data === expected, $sformatf(
            "read %0d: rd_data %h, expected %h", read_addr, rd_data, expected));
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    $display("tb_wts_ram_1r1w: WIDTH %0d DEPTH %0d seed %0d", WIDTH, DEPTH, seed);

    // Check the implementation choice
    check(dut.USE_MACROS == EXPECT_MACROS, $sformatf("expected USE_MACROS %0d", EXPECT_MACROS));
    if (dut.USE_MACROS != 0) begin
      $display("tb_wts_ram_1r1w: %0d x %0d tiles of fakeregfile_128x64", dut.ROWS, dut.COLUMNS);
    end else begin
      $display("tb_wts_ram_1r1w: behavioural model");
    end

    // Fill every word
    rd_en   = 1'b0;
    rd_addr = '0;
    wr_en   = 1'b0;
    wr_addr = '0;
    wr_data = '0;
    @(negedge clk);
    for (int a = 0; a < DEPTH; a++) begin
      access (1'b0, 0, 1'b1, a, random_word());
    end
    $display("tb_wts_ram_1r1w: filled %0d words", DEPTH);
    checking = 1'b1;

    // Random traffic, a quarter of it reading the address being written
    for (int op = 0; op < OPERATIONS; op++) begin
      int write_addr;
      int read_addr;
      write_addr = $urandom_range(DEPTH - 1);
      read_addr  = ($urandom_range(3) == 0) ? write_addr : $urandom_range(DEPTH - 1);
      access ($urandom_range(9) < 7, read_addr, $urandom_range(9) < 7, write_addr, random_word());
      if ((op + 1) % 5000 == 0) begin
        $display("tb_wts_ram_1r1w: %0d cycles, %0d collisions, %0d passed, %0d failed", op + 1,
                 collisions, passed, failed);
      end
    end
    check(collisions > 0, "no read met a write to the same address");

    // Read back every word
    for (int a = 0; a < DEPTH; a++) begin
      access (1'b1, a, 1'b0, 0, random_word());
    end

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule

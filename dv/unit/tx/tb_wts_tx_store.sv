// Egress beat store testbench

module tb_wts_tx_store #(
    parameter int NUM_PORTS = 4,
    parameter int CYCLES = 40000
);

  `include "wts_defs.vh"
  `include "wts_tx.vh"

  localparam int NUM_STREAMS = 2 * NUM_PORTS;
  localparam int READ_PORTS = (NUM_PORTS + WTS_TX_PORTS_PER_READ - 1) / WTS_TX_PORTS_PER_READ;
  // Entries a stream may hold in the store, as when two of its 12 are staged
  localparam int STREAM_LIMIT = WTS_TX_FIFO_DEPTH - WTS_TX_STAGE_DEPTH;

  typedef struct {
    bit bank;
    logic [WTS_TX_ENTRY_W-1:0] addr;
    logic [WTS_TXQ_W-1:0] entry;
  } slot_t;

  logic clk;
  logic rst_n;

  always begin
    clk = 1'b0;
    #1;
    clk = 1'b1;
    #1;
  end

  logic push0;
  logic push1;
  logic [WTS_TXQ_W-1:0] push_entry0;
  logic [WTS_TXQ_W-1:0] push_entry1;
  logic [NUM_STREAMS-1:0] claim0;
  logic [NUM_STREAMS-1:0] claim1;
  logic push0_bank;
  logic [WTS_TX_ENTRY_W-1:0] alloc_addr0;
  logic [WTS_TX_ENTRY_W-1:0] alloc_addr1;
  logic [NUM_STREAMS-1:0] fetch_req;
  logic [NUM_STREAMS*WTS_TX_URGENCY_W-1:0] fetch_urgency;
  logic [NUM_STREAMS-1:0] fetch_bank;
  logic [NUM_STREAMS*WTS_TX_ENTRY_W-1:0] fetch_addr;
  logic [NUM_STREAMS-1:0] fetch_grant;
  logic [READ_PORTS*WTS_TXQ_W-1:0] read_entry0;
  logic [READ_PORTS*WTS_TXQ_W-1:0] read_entry1;

  wts_tx_store #(
      .NUM_PORTS(NUM_PORTS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .push0(push0),
      .push1(push1),
      .push_entry0(push_entry0),
      .push_entry1(push_entry1),
      .claim0(claim0),
      .claim1(claim1),
      .push0_bank(push0_bank),
      .alloc_addr0(alloc_addr0),
      .alloc_addr1(alloc_addr1),
      .fetch_req(fetch_req),
      .fetch_urgency(fetch_urgency),
      .fetch_bank(fetch_bank),
      .fetch_addr(fetch_addr),
      .fetch_grant(fetch_grant),
      .read_entry0(read_entry0),
      .read_entry1(read_entry1)
  );

  int passed;
  int failed;
  int reads;
  int shared_writes;
  int max_readers;
  int urgent_wins;
  slot_t queue[NUM_STREAMS][$];
  bit [NUM_STREAMS-1:0] want;
  logic [WTS_TX_URGENCY_W-1:0] hurry[NUM_STREAMS];
  logic [WTS_TXQ_W-1:0] expect_entry[2][READ_PORTS];
  bit expect_valid[2][READ_PORTS];
  bit expect_valid_next[2][READ_PORTS];
  int shared_reads;
  int expect_stream[2][READ_PORTS];

  // Read port of a stream, by its port
  function automatic int read_port(int s);
    return (s / 2) % READ_PORTS;
  endfunction

  task automatic check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) $display("FAIL %0t %s", $time, what);
    end
  endtask

  function automatic logic [WTS_TXQ_W-1:0] random_entry();
    logic [WTS_TXQ_W-1:0] value;
    for (int w = 0; w < WTS_TXQ_W; w += 32) value[w+:32] = $urandom;
    return value;
  endfunction

  // Present the head slot of every stream that wants a read
  always_comb begin
    fetch_req = '0;
    fetch_urgency = '0;
    fetch_bank = '0;
    fetch_addr = '0;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (queue[s].size() != 0 && want[s]) begin
        fetch_req[s] = 1'b1;
        fetch_urgency[WTS_TX_URGENCY_W*s+:WTS_TX_URGENCY_W] = hurry[s];
        fetch_bank[s] = queue[s][0].bank;
        fetch_addr[WTS_TX_ENTRY_W*s+:WTS_TX_ENTRY_W] = queue[s][0].addr;
      end
    end
  end

  // Choose the streams that take the next write, each one below its limit.
  // A stream may take the second entry alone, as when the first is staged.
  task automatic drive_push();
    automatic bit two = ($urandom_range(0, 3) == 0);
    push0 <= 1'b0;
    push1 <= 1'b0;
    claim0 <= '0;
    claim1 <= '0;
    if ($urandom_range(0, 99) < 70) begin
      automatic logic [NUM_STREAMS-1:0] first = '0;
      automatic logic [NUM_STREAMS-1:0] second = '0;
      automatic int mode = $urandom_range(0, 9);
      for (int s = 0; s < NUM_STREAMS; s++) begin
        if (queue[s].size() + 2 <= STREAM_LIMIT) begin
          if (mode == 0) first[s] = 1'b1;
          else if (mode < 3) first[s] = ($urandom_range(0, 1) == 0);
        end
      end
      if (first == '0) begin
        automatic int s = $urandom_range(0, NUM_STREAMS - 1);
        if (queue[s].size() + 2 <= STREAM_LIMIT) first[s] = 1'b1;
      end
      if (two) begin
        second = first;
        for (int s = 0; s < NUM_STREAMS; s++) begin
          if (queue[s].size() + 2 <= STREAM_LIMIT && $urandom_range(0, 9) == 0) begin
            first[s]  = 1'b0;
            second[s] = 1'b1;
          end
        end
      end
      if (first != '0 || second != '0) begin
        push0 <= 1'b1;
        push1 <= two;
        push_entry0 <= random_entry();
        push_entry1 <= random_entry();
        claim0 <= first;
        claim1 <= second;
      end
    end
  endtask

  // Queue the slots of a write as the streams of the RTL do
  always @(posedge clk) begin
    if (rst_n && push0) begin
      if ($countones(claim0) > 1) shared_writes++;
      if ($countones(claim0) > max_readers) max_readers = $countones(claim0);
      for (int s = 0; s < NUM_STREAMS; s++) begin
        if (claim0[s]) queue[s].push_back('{push0_bank, alloc_addr0, push_entry0});
        if (push1 && claim1[s]) queue[s].push_back('{!push0_bank, alloc_addr1, push_entry1});
      end
    end
  end

  // Check the read data of every read port of both banks and pop the granted slots
  always @(posedge clk) begin
    if (rst_n) begin
      for (int k = 0; k < 2; k++) begin
        for (int r = 0; r < READ_PORTS; r++) begin
          if (expect_valid[k][r]) begin
            reads++;
            check((k ? read_entry1[WTS_TXQ_W*r+:WTS_TXQ_W] : read_entry0[WTS_TXQ_W*r+:WTS_TXQ_W]) ==
                  expect_entry[k][r], $sformatf(
                  "stream %0d read the entry it wrote from bank %0d port %0d", expect_stream[k][r], k,
                  r));
          end
          expect_valid[k][r] <= 1'b0;
        end
      end
      for (int k = 0; k < 2; k++) begin
        for (int r = 0; r < READ_PORTS; r++) begin
          automatic int top = -1;
          automatic int won = -1;
          automatic int grants = 0;
          automatic logic [WTS_TX_ENTRY_W-1:0] addr = '0;
          for (int s = 0; s < NUM_STREAMS; s++) begin
            if (read_port(s) == r) begin
              if (fetch_req[s] && fetch_bank[s] == k[0] && int'(hurry[s]) > top) top = int'(hurry[s]);
              if (fetch_grant[s] && fetch_bank[s] == k[0]) begin
                if (int'(hurry[s]) > won) won = int'(hurry[s]);
                addr = queue[s][0].addr;
                grants++;
              end
            end
          end
          if (top > 0 && won == top) urgent_wins++;
          if (grants > 1) shared_reads++;
          check(top < 0 || won == top, $sformatf(
                "bank %0d port %0d read granted at urgency %0d while %0d waits", k, r, won, top));
          // Every stream of the port that asks for the granted entry takes the read
          for (int s = 0; s < NUM_STREAMS; s++) begin
            if (read_port(s) == r && fetch_req[s] && fetch_bank[s] == k[0] && grants != 0) begin
              check(fetch_grant[s] == (queue[s][0].addr == addr), $sformatf(
                    "stream %0d shares the read of entry %0d in bank %0d", s, addr, k));
            end
          end
        end
      end
      for (int s = 0; s < NUM_STREAMS; s++) begin
        if (fetch_grant[s]) begin
          automatic int k = queue[s][0].bank;
          automatic int r = read_port(s);
          check(fetch_req[s], $sformatf("stream %0d granted without a request", s));
          if (expect_valid_next[k][r]) begin
            check(expect_entry[k][r] == queue[s][0].entry, $sformatf(
                  "streams granted one read in bank %0d port %0d expect one entry", k, r));
          end
          expect_valid_next[k][r] = 1'b1;
          expect_valid[k][r] <= 1'b1;
          expect_entry[k][r] = queue[s][0].entry;
          expect_stream[k][r] <= s;
          void'(queue[s].pop_front());
        end
      end
      for (int k = 0; k < 2; k++) for (int r = 0; r < READ_PORTS; r++) expect_valid_next[k][r] = 1'b0;
    end
  end

  initial begin
    automatic int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_wts_tx_store: %0d streams, %0d cycles, seed %0d", NUM_STREAMS, CYCLES, seed);
    rst_n = 1'b0;
    push0 = 1'b0;
    push1 = 1'b0;
    claim0 = '0;
    claim1 = '0;
    push_entry0 = '0;
    push_entry1 = '0;
    want = '0;
    for (int s = 0; s < NUM_STREAMS; s++) hurry[s] = '0;
    for (int k = 0; k < 2; k++) begin
      for (int r = 0; r < READ_PORTS; r++) begin
        expect_valid[k][r] = 1'b0;
        expect_valid_next[k][r] = 1'b0;
      end
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Random writes to random reader sets, with reads held back at times so
    // that the store fills to its bound
    for (int c = 0; c < CYCLES; c++) begin
      drive_push();
      for (int s = 0; s < NUM_STREAMS; s++) begin
        want[s] <= ((c / 2000) % 3 == 2) ? ($urandom_range(0, 9) == 0) : ($urandom_range(0, 2) != 0);
        hurry[s] <= WTS_TX_URGENCY_W'($urandom_range(0, 3));
      end
      @(posedge clk);
      if (c % 10000 == 0) $display("cycle %0d: %0d reads, %0d shared writes", c, reads, shared_writes);
    end

    // Drain every stream
    push0 <= 1'b0;
    push1 <= 1'b0;
    claim0 <= '0;
    claim1 <= '0;
    want <= '1;
    for (int i = 0; i < 5000; i++) begin
      automatic bit empty = 1'b1;
      for (int s = 0; s < NUM_STREAMS; s++) if (queue[s].size() != 0) empty = 1'b0;
      if (empty) break;
      @(posedge clk);
    end
    repeat (4) @(posedge clk);
    for (int s = 0; s < NUM_STREAMS; s++) begin
      check(queue[s].size() == 0, $sformatf("stream %0d drained", s));
    end
    check(dut.g_bank[0].u_bank.free_map == '1 && dut.g_bank[1].u_bank.free_map == '1,
          "every entry is free after the drain");
    check(shared_writes > 100 && max_readers == NUM_STREAMS, $sformatf(
          "%0d writes for several readers, at most %0d readers", shared_writes, max_readers));
    check(urgent_wins > 100 && shared_reads > 100, $sformatf(
          "%0d urgent reads, %0d reads for several streams", urgent_wins, shared_reads));
    $display("%0d reads, %0d of them for several streams, %0d writes for several readers, up to %0d readers",
             reads, shared_reads, shared_writes, max_readers);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule

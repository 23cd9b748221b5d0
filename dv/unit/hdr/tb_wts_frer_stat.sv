// Recovery event flood on wts_frer_stat

module tb_wts_frer_stat #(
    parameter int RECORDS = 2000
);

  `include "wts_defs.vh"
  `include "wts_frer.vh"

  localparam int KEYS = 1 << WTS_FRERS_W;
  localparam int DRAIN_LIMIT = 64 * RECORDS;
  localparam int QUIET_CYCLES = 200;

  logic clk;
  logic rst_n;
  logic gen_stat_valid;
  logic [WTS_FRERS_W-1:0] gen_stat;
  logic rcv_event_valid;
  logic [WTS_RCV_EV_W-1:0] rcv_event;
  logic frer_stat_valid;
  logic [WTS_FRERS_W-1:0] frer_stat;

  longint expected[KEYS];
  longint observed[KEYS];
  int passed = 0;
  int failed = 0;
  int seed;
  int quiet;

  initial begin
    clk   = 1'b0;
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
  end

  always #5 clk = ~clk;

  wts_frer_stat dut (
      .clk(clk),
      .rst_n(rst_n),
      .gen_stat_valid(gen_stat_valid),
      .gen_stat(gen_stat),
      .rcv_event_valid(rcv_event_valid),
      .rcv_event(rcv_event),
      .frer_stat_valid(frer_stat_valid),
      .frer_stat(frer_stat)
  );

  task automatic check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 10) $display("FAIL at %0t: %s", $time, what);
    end
  endtask

  function automatic int counter_key(bit recovery, int index, logic [3:0] kind);
    logic [WTS_FRERS_W-1:0] key;
    key = '0;
    key[WTS_FRERS_INDEX_LSB+:WTS_FRERS_INDEX_W] = index[WTS_FRERS_INDEX_W-1:0];
    key[WTS_FRERS_RECOVERY_LSB] = recovery;
    key[WTS_FRERS_KIND_LSB+:4] = kind;
    return int'(key);
  endfunction

  // Count what leaves the unit
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet <= 0;
    end else if (frer_stat_valid) begin
      observed[int'(frer_stat)] += 1;
      quiet <= 0;
    end else begin
      quiet <= quiet + 1;
    end
  end

  // Send one record with every kind set and the longest LOST run
  task automatic send_record();
    logic [3:0] kinds[4] = '{WTS_FRER_PASSED, WTS_FRER_DISCARDED, WTS_FRER_ROGUE, WTS_FRER_TAGLESS};
    int index = $urandom_range(WTS_NUM_RECOVERY - 1);
    logic [3:0] kind = kinds[$urandom_range(3)];
    rcv_event = '0;
    rcv_event[WTS_RCV_EV_INDEX_LSB+:WTS_RECOVERY_W] = index[WTS_RECOVERY_W-1:0];
    rcv_event[WTS_RCV_EV_RESET_LSB] = 1'b1;
    rcv_event[WTS_RCV_EV_KIND_LSB+:4] = kind;
    rcv_event[WTS_RCV_EV_OOO_LSB] = 1'b1;
    rcv_event[WTS_RCV_EV_LOST_LSB+:WTS_RCV_LOST_W] = WTS_RCV_HIST_MAX[WTS_RCV_LOST_W-1:0];
    rcv_event[WTS_RCV_EV_LATENT_LSB] = 1'b1;
    rcv_event[WTS_RCV_EV_LATENT_RESET_LSB] = 1'b1;
    rcv_event_valid = 1'b1;
    expected[counter_key(1'b1, index, WTS_FRER_RESET)] += 1;
    expected[counter_key(1'b1, index, kind)] += 1;
    expected[counter_key(1'b1, index, WTS_FRER_OUT_OF_ORDER)] += 1;
    expected[counter_key(1'b1, index, WTS_FRER_LOST)] += WTS_RCV_HIST_MAX;
    expected[counter_key(1'b1, index, WTS_FRER_LATENT_ERROR)] += 1;
    expected[counter_key(1'b1, index, WTS_FRER_LATENT_RESET)] += 1;
  endtask

  task automatic send_generation();
    int handle = $urandom_range(WTS_NUM_HANDLES - 1);
    gen_stat = '0;
    gen_stat[WTS_FRERS_INDEX_LSB+:WTS_FRERS_INDEX_W] = handle[WTS_FRERS_INDEX_W-1:0];
    gen_stat[WTS_FRERS_KIND_LSB+:4] = WTS_FRER_GEN_FRAME;
    gen_stat_valid = 1'b1;
    expected[counter_key(1'b0, handle, WTS_FRER_GEN_FRAME)] += 1;
  endtask

  initial begin
    int cycles;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    foreach (expected[key]) begin
      expected[key] = 0;
      observed[key] = 0;
    end
    gen_stat_valid = 1'b0;
    gen_stat = '0;
    rcv_event_valid = 1'b0;
    rcv_event = '0;

    // Release reset
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // Alternate records and generation events, one each per header slot
    $display("tb_wts_frer_stat: flood of %0d records, seed %0d", RECORDS, seed);
    for (int record = 0; record < RECORDS; record++) begin
      send_record();
      @(negedge clk);
      rcv_event_valid = 1'b0;
      send_generation();
      @(negedge clk);
      gen_stat_valid = 1'b0;
      if ((record + 1) % 500 == 0) begin
        $display("tb_wts_frer_stat: %0d records sent", record + 1);
      end
    end

    // Drain the queue
    cycles = 0;
    while (quiet < QUIET_CYCLES && cycles < DRAIN_LIMIT) begin
      @(negedge clk);
      cycles++;
    end
    $display("tb_wts_frer_stat: drained after %0d cycles", cycles);
    check(quiet >= QUIET_CYCLES, $sformatf("events still leaving after %0d cycles", cycles));

    // Compare every counter with the model
    begin
      longint sent;
      longint counted;
      sent = 0;
      counted = 0;
      foreach (expected[key]) begin
        sent += expected[key];
        counted += observed[key];
        if (expected[key] != 0 || observed[key] != 0) begin
          check(observed[key] == expected[key], $sformatf(
                "counter %h (kind %0d, index %0d): %0d counted, %0d expected", key,
                key >> WTS_FRERS_KIND_LSB, key & ((1 << WTS_FRERS_INDEX_W) - 1), observed[key],
                expected[key]));
        end
      end
      $display("tb_wts_frer_stat: %0d counts sent, %0d counted", sent, counted);
    end

    $display("tb_wts_frer_stat: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule

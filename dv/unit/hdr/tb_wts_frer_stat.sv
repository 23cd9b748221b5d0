// Recovery event flood on the FRER counters

module tb_wts_frer_stat #(
    parameter int READ_CYCLES = 10000
);

  `include "wts_defs.vh"
  `include "wts_regs.vh"
  `include "wts_csr.vh"
  `include "wts_frer.vh"

  localparam int NUM_PORTS = 12;
  localparam int HOT_FUNCTIONS = 4;
  localparam int DRAIN_CYCLES = 200;
  localparam int ACCESS_LIMIT = 100;
  localparam int MODE_RECORDS = 1000;
  // A count reaches the read copy within a few cycles of its event, so a read
  // may miss only the events of the last EVENT_LAG cycles before it starts
  localparam int EVENT_LAG = 16;
  localparam int HISTORY = 64;

  logic clk;
  logic rst_n;
  logic gen_stat_valid;
  logic [WTS_FRERS_HANDLE_W-1:0] gen_stat;
  logic rcv_event_valid;
  logic [WTS_RCV_EV_W-1:0] rcv_event;
  logic frer_stat_valid;
  logic [WTS_FRERS_W-1:0] frer_stat;
  logic access_valid;
  logic [WTS_AXI_ADDR_W-1:0] access_addr;
  logic access_done;
  logic [WTS_AXI_DATA_W-1:0] access_rdata;
  logic access_err;
  logic stat_init_done;

  longint gen_expected[WTS_NUM_HANDLES];
  longint rcv_expected[WTS_STAT_FRER_KINDS][WTS_NUM_RECOVERY];
  int passed = 0;
  int failed = 0;
  int seed;
  int cycle;
  bit flood_on;
  int records_sent;
  longint hot_history[HISTORY][WTS_STAT_FRER_KINDS][HOT_FUNCTIONS];
  int idle_latency;
  int worst_latency;
  int reads_done;

  initial begin
    clk   = 1'b0;
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
  end

  always #5 clk = ~clk;

  wts_frer_stat u_frer_stat (
      .clk(clk),
      .rst_n(rst_n),
      .gen_stat_valid(gen_stat_valid),
      .gen_stat(gen_stat),
      .rcv_event_valid(rcv_event_valid),
      .rcv_event(rcv_event),
      .frer_stat_valid(frer_stat_valid),
      .frer_stat(frer_stat)
  );

  wts_csr_stat #(
      .NUM_PORTS(NUM_PORTS)
  ) u_stat (
      .clk(clk),
      .rst_n(rst_n),
      .access_valid(access_valid),
      .access_write(1'b0),
      .access_addr(access_addr),
      .access_done(access_done),
      .access_rdata(access_rdata),
      .access_err(access_err),
      .rx_stat_valid(1'b0),
      .rx_stat('0),
      .tx_stat_valid(1'b0),
      .tx_stat('0),
      .bm_drop_valid(1'b0),
      .bm_drop('0),
      .psfp_stat_valid(1'b0),
      .psfp_stat('0),
      .frer_stat_valid(frer_stat_valid),
      .frer_stat(frer_stat),
      .fdb_learn_fail(1'b0),
      .tas_overrun_valid(1'b0),
      .tas_overrun_port('0),
      .tas_overrun_class('0),
      .stat_init_done(stat_init_done)
  );

  task automatic check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 10) $display("FAIL at %0t: %s", $time, what);
    end
  endtask

  function automatic longint model_value(int kind, int index);
    return (kind == WTS_FRER_GEN_FRAME) ? gen_expected[index] : rcv_expected[kind][index];
  endfunction

  function automatic int counter_addr(int kind, int index);
    if (kind == WTS_FRER_GEN_FRAME) return WTS_WIN_STAT_GEN + index * WTS_STAT_GEN_STRIDE;
    return WTS_WIN_STAT_FRER + index * WTS_STAT_FRER_STRIDE + kind * 8;
  endfunction

  // Keep the recent model values of the hot counters
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
      foreach (hot_history[0][kind, index]) begin
        hot_history[cycle%HISTORY][kind][index] <= model_value(kind, index);
      end
    end
  end

  // Pick a function, often one of a few so that counters repeat
  function automatic int pick_function();
    if ($urandom_range(1) == 0) return $urandom_range(HOT_FUNCTIONS - 1);
    return $urandom_range(WTS_NUM_RECOVERY - 1);
  endfunction

  // Drive one record with every counter kind and the longest LOST run
  task automatic drive_record();
    logic [3:0] kinds[4] = '{WTS_FRER_PASSED, WTS_FRER_DISCARDED, WTS_FRER_ROGUE, WTS_FRER_TAGLESS};
    int index = pick_function();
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
    rcv_expected[WTS_FRER_RESET][index] += 1;
    rcv_expected[kind][index] += 1;
    rcv_expected[WTS_FRER_OUT_OF_ORDER][index] += 1;
    rcv_expected[WTS_FRER_LOST][index] += WTS_RCV_HIST_MAX;
    rcv_expected[WTS_FRER_LATENT_ERROR][index] += 1;
    rcv_expected[WTS_FRER_LATENT_RESET][index] += 1;
  endtask

  task automatic drive_generation();
    int handle = ($urandom_range(1) == 0) ? $urandom_range(HOT_FUNCTIONS - 1) :
        $urandom_range(WTS_NUM_HANDLES - 1);
    gen_stat = handle[WTS_FRERS_HANDLE_W-1:0];
    gen_stat_valid = 1'b1;
    gen_expected[handle] += 1;
  endtask

  // Read one 64-bit counter, low word first
  task automatic read_counter(int addr, output longint value, output int latency);
    logic [WTS_AXI_DATA_W-1:0] low;
    latency = 0;
    for (int half = 0; half < 2; half++) begin
      int wait_cycles = 0;
      access_addr = WTS_AXI_ADDR_W'(addr + 4 * half);
      access_valid = 1'b1;
      @(negedge clk);
      access_valid = 1'b0;
      while (!access_done && wait_cycles < ACCESS_LIMIT) begin
        @(negedge clk);
        wait_cycles++;
      end
      check(access_done && !access_err, $sformatf("read of %h not answered", addr));
      if (wait_cycles > latency) latency = wait_cycles;
      if (half == 0) low = access_rdata;
      else value = {access_rdata, low};
      @(negedge clk);
    end
  endtask

  // Send records until the reader is done, one per header slot, with the
  // generation event in the other cycle or in the same one by turns
  task automatic flood();
    records_sent = 0;
    while (flood_on) begin
      if ((records_sent / MODE_RECORDS) % 2 == 0) begin
        drive_record();
        @(negedge clk);
        rcv_event_valid = 1'b0;
        drive_generation();
        @(negedge clk);
        gen_stat_valid = 1'b0;
      end else begin
        drive_record();
        drive_generation();
        @(negedge clk);
        rcv_event_valid = 1'b0;
        gen_stat_valid = 1'b0;
        @(negedge clk);
      end
      records_sent++;
    end
  endtask

  // Read the hot counters of one engine back to back for READ_CYCLES
  task automatic read_engine(int kind);
    int start = cycle;
    int reads = 0;
    int late = 0;
    int wrong = 0;
    while (cycle - start < READ_CYCLES) begin
      longint value;
      longint lowest;
      longint highest;
      int latency;
      int index = reads % HOT_FUNCTIONS;
      @(negedge clk);
      lowest = hot_history[(cycle-EVENT_LAG)%HISTORY][kind][index];
      read_counter(counter_addr(kind, index), value, latency);
      highest = model_value(kind, index);
      if (latency > worst_latency) worst_latency = latency;
      if (latency > idle_latency) late++;
      if (value < lowest || value > highest) begin
        wrong++;
        if (wrong <= 5)
          $display("  kind %0d function %0d read %0d at %0t, model %0d to %0d", kind, index,
                   value, $time, lowest, highest);
      end
      reads++;
    end
    reads_done += reads;
    check(late == 0, $sformatf("kind %0d: %0d reads slower than %0d cycles", kind, late,
                               idle_latency));
    check(wrong == 0, $sformatf("kind %0d: %0d of %0d reads outside the model", kind, wrong,
                                reads));
    $display("tb_wts_frer_stat: kind %0d read %0d times in %0d cycles, %0d records sent", kind,
             reads, cycle - start, records_sent);
  endtask

  initial begin
    int sent;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    foreach (gen_expected[handle]) gen_expected[handle] = 0;
    foreach (rcv_expected[kind, index]) rcv_expected[kind][index] = 0;
    gen_stat_valid = 1'b0;
    gen_stat = '0;
    rcv_event_valid = 1'b0;
    rcv_event = '0;
    access_valid = 1'b0;
    access_addr = '0;

    // Release reset and wait for the counter sweep
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    wait (stat_init_done);
    @(negedge clk);
    $display("tb_wts_frer_stat: counters cleared at %0t", $time);

    // Measure a read without events
    begin
      longint value;
      read_counter(counter_addr(WTS_FRER_PASSED, 0), value, idle_latency);
      check(value == 0, "counter not cleared");
      $display("tb_wts_frer_stat: idle read answered after %0d cycles", idle_latency);
    end

    // Flood while each engine is read back to back in turn
    $display("tb_wts_frer_stat: flood with %0d cycles of reads per engine, seed %0d", READ_CYCLES,
             seed);
    flood_on = 1'b1;
    fork
      flood();
      begin
        for (int kind = 0; kind < WTS_STAT_FRER_KINDS; kind++) read_engine(kind);
        flood_on = 1'b0;
      end
    join
    repeat (DRAIN_CYCLES) @(negedge clk);
    $display("tb_wts_frer_stat: %0d records sent, %0d reads, slowest %0d cycles", records_sent,
             reads_done, worst_latency);

    // Read every FRER counter and compare it with the model
    sent = 0;
    for (int kind = 1; kind < WTS_STAT_FRER_KINDS; kind++) begin
      for (int index = 0; index < WTS_NUM_RECOVERY; index++) begin
        longint value;
        int latency;
        read_counter(counter_addr(kind, index), value, latency);
        check(value == rcv_expected[kind][index], $sformatf(
              "kind %0d of function %0d: %0d counted, %0d expected", kind, index, value,
              rcv_expected[kind][index]));
        sent += rcv_expected[kind][index];
      end
      $display("tb_wts_frer_stat: kind %0d read back", kind);
    end
    for (int handle = 0; handle < WTS_NUM_HANDLES; handle++) begin
      longint value;
      int latency;
      read_counter(counter_addr(WTS_FRER_GEN_FRAME, handle), value, latency);
      check(value == gen_expected[handle], $sformatf(
            "generated frames of handle %0d: %0d counted, %0d expected", handle, value,
            gen_expected[handle]));
      sent += gen_expected[handle];
    end
    $display("tb_wts_frer_stat: %0d counts sent, %0d counters compared", sent,
             (WTS_STAT_FRER_KINDS - 1) * WTS_NUM_RECOVERY + WTS_NUM_HANDLES);

    $display("tb_wts_frer_stat: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule

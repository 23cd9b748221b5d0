// Recovery event flood on the FRER counters

module tb_wts_frer_stat #(
    parameter int RECORDS = 4000
);

  `include "wts_defs.vh"
  `include "wts_regs.vh"
  `include "wts_csr.vh"
  `include "wts_frer.vh"

  localparam int NUM_PORTS = 12;
  localparam int HOT_FUNCTIONS = 4;
  localparam int DRAIN_CYCLES = 200;
  localparam int ACCESS_LIMIT = 100;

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
  task automatic read_counter(int addr, output longint value);
    logic [WTS_AXI_DATA_W-1:0] low;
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
      if (half == 0) low = access_rdata;
      else value = {access_rdata, low};
      @(negedge clk);
    end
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

    // Records and generation events in alternate cycles, then together
    $display("tb_wts_frer_stat: flood of %0d records, seed %0d", RECORDS, seed);
    for (int record = 0; record < RECORDS; record++) begin
      if (record < RECORDS / 2) begin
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
      if ((record + 1) % 1000 == 0) $display("tb_wts_frer_stat: %0d records sent", record + 1);
    end
    repeat (DRAIN_CYCLES) @(negedge clk);

    // Read every FRER counter and compare it with the model
    sent = 0;
    for (int kind = 1; kind < WTS_STAT_FRER_KINDS; kind++) begin
      for (int index = 0; index < WTS_NUM_RECOVERY; index++) begin
        longint value;
        read_counter(WTS_WIN_STAT_FRER + index * WTS_STAT_FRER_STRIDE + kind * 8, value);
        check(value == rcv_expected[kind][index], $sformatf(
              "kind %0d of function %0d: %0d counted, %0d expected", kind, index, value,
              rcv_expected[kind][index]));
        sent += rcv_expected[kind][index];
      end
      $display("tb_wts_frer_stat: kind %0d read back", kind);
    end
    for (int handle = 0; handle < WTS_NUM_HANDLES; handle++) begin
      longint value;
      read_counter(WTS_WIN_STAT_GEN + handle * WTS_STAT_GEN_STRIDE, value);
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

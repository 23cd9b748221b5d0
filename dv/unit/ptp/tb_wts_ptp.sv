// ptp unit testbench

module tb_wts_ptp;

  `include "wts_defs.vh"
  `include "wts_regs.vh"
  `include "wts_ptp.vh"

  localparam int HISTORY = 1 << 16;
  localparam logic [63:0] NS_FRAC_PER_SEC = 64'd1_000_000_000 << 32;

  logic clk;
  logic rst_n;
  logic csr_reg_valid;
  logic csr_reg_write;
  logic [WTS_AXI_ADDR_W-1:0] csr_reg_addr;
  logic [WTS_AXI_DATA_W-1:0] csr_reg_wdata;
  logic csr_reg_sel;
  logic [1:0] ptp_capture_in;
  wire ptp_reg_ack;
  wire [WTS_AXI_DATA_W-1:0] ptp_reg_rdata;
  wire ptp_reg_err;
  wire [WTS_TIME_W-1:0] ptp_time;
  wire [WTS_TIME_W-1:0] ptp_lead_time;
  wire [WTS_RESID_W-1:0] ptp_resid;
  wire [WTS_RESID_W-1:0] ptp_resid_lead;
  wire [WTS_ADDEND_W-1:0] ptp_addend;
  wire ptp_step;
  wire ptp_lead_step;
  wire ptp_pps_out;
  wire [1:0] ptp_irq_capture;
  wire ptp_irq_pps;

  wts_ptp dut (.*);

  always #1 clk = ~clk;

  int passed;
  int failed;
  int unsigned seed;

  task automatic check(input bit ok, input string what);
    if (ok) passed++;
    else begin
      failed++;
      if (failed < 30) $display("[%0d] FAIL %s", cycle, what);
    end
  endtask

  // Model of the lead counter, indexed by cycle (index 0 is the reset value)
  int cycle;
  logic [WTS_TIME_W-1:0] lead[HISTORY];
  logic [63:0] resid[HISTORY];
  logic [39:0] inc[HISTORY];
  bit stepped[HISTORY];
  logic [39:0] addend_now;
  logic [39:0] addend_at[int];
  logic [31:0] slew_amount;
  int slew_from;
  int slew_to;
  int step_kind[int];
  logic [WTS_TIME_W-1:0] step_value[int];

  // Time plus a normalized signed offset
  function automatic logic [WTS_TIME_W-1:0] time_add(logic [WTS_TIME_W-1:0] t, logic [63:0] nsfrac_add,
                                                     logic [47:0] sec_add);
    logic [64:0] nsfrac = {1'b0, t[63:0]} + {1'b0, nsfrac_add};
    logic [47:0] sec = t[111:64] + sec_add;
    while (nsfrac >= {1'b0, NS_FRAC_PER_SEC}) begin
      nsfrac -= {1'b0, NS_FRAC_PER_SEC};
      sec += 1;
    end
    return {sec, nsfrac[63:0]};
  endfunction

  function automatic int hi(int n);
    return (n + 1) % HISTORY;
  endfunction

  // Compute the model for cycle n from cycle n-1
  task automatic model_cycle(int n);
    logic [39:0] increment;
    if (addend_at.exists(n)) addend_now = addend_at[n];
    increment = addend_now;
    if (n >= slew_from && n < slew_to) increment += {{8{slew_amount[31]}}, slew_amount};
    inc[hi(n)] = increment;
    resid[hi(n + 1)] = resid[hi(n)] + {24'h0, increment};
    stepped[hi(n + 1)] = 0;
    if (step_kind.exists(n + 1) && step_kind[n+1] == 1) begin
      lead[hi(n + 1)] = step_value[n+1];
      stepped[hi(n + 1)] = 1;
    end else begin
      lead[hi(n + 1)] = time_add(lead[hi(n)], {24'h0, increment}, 48'h0);
      if (step_kind.exists(n + 1)) begin
        lead[hi(n + 1)] = time_add(lead[hi(n + 1)], step_value[n+1][63:0], step_value[n+1][111:64]);
        stepped[hi(n + 1)] = 1;
      end
    end
  endtask

  // Compare the outputs of cycle n
  task automatic check_cycle(int n);
    int d = n - WTS_PTP_LEAD;
    check(ptp_lead_time == lead[hi(n)], $sformatf("lead time %h expected %h", ptp_lead_time, lead[hi(n)]));
    check(ptp_resid_lead == resid[hi(n)], "resid lead");
    if (d < -1) d = -1;
    check(ptp_time == lead[hi(d)], $sformatf("time %h expected %h", ptp_time, lead[hi(d)]));
    check(ptp_resid == resid[hi(d)], "resid");
    check(ptp_step == (d >= 0 && stepped[hi(d)]), "step pulse");
    check(ptp_lead_step == (n >= 0 && stepped[hi(n)]), "lead step pulse");
    check(ptp_addend == inc[hi((n - 9 < -1) ? -1 : n - 9)], "addend of the distributed time");
    pps_model(n);
    check(ptp_pps_out == pps_level, $sformatf("periodic output %0b expected %0b", ptp_pps_out, pps_level));
    check(ptp_irq_pps == pps_irq_model, $sformatf("periodic interrupt %0b expected %0b", ptp_irq_pps,
                                                   pps_irq_model));
  endtask

  // Periodic output model: an edge comes in the first cycle whose distributed
  // time reaches its scheduled time, at least 3 cycles after the previous one
  bit pps_on;
  bit pps_level;
  bit pps_irq_model;
  bit pps_next_rise;
  int pps_earliest;
  int pps_off_from;
  logic [79:0] pps_target;
  logic [79:0] pps_rise_at;
  logic [47:0] pps_start_sec;
  logic [31:0] pps_start_ns;
  logic [31:0] pps_period;
  logic [31:0] pps_width;
  bit pps_wave;
  int pps_rises;
  int pps_falls;

  function automatic logic [79:0] pps_add(logic [79:0] t, logic [31:0] ns);
    logic [32:0] sum = {1'b0, t[31:0]} + {1'b0, ns};
    logic [47:0] sec = t[79:32];
    if (sum >= 33'd1_000_000_000) begin
      sum -= 33'd1_000_000_000;
      sec += 1;
    end
    return {sec, sum[31:0]};
  endfunction

  task automatic pps_model(int n);
    logic [79:0] now_time;
    pps_irq_model = 0;
    if (!pps_on) begin
      if (n >= pps_off_from) pps_level = 0;
      return;
    end
    if (n < pps_earliest || n - WTS_PTP_LEAD < -1) return;
    now_time = lead[hi(n-WTS_PTP_LEAD)][111:32];
    if (now_time < pps_target) return;
    if (pps_next_rise) begin
      pps_level = 1;
      pps_irq_model = 1;
      pps_rise_at = pps_target;
      pps_target = pps_add(pps_target, pps_wave ? pps_period >> 1 : pps_width);
      pps_rises++;
    end else begin
      pps_level = 0;
      pps_target = pps_add(pps_rise_at, pps_period);
      pps_falls++;
    end
    pps_next_rise = !pps_next_rise;
    pps_earliest = n + 3;
  endtask

  // Register access over the internal bus
  logic [31:0] read_data;
  bit read_err;
  int access_cycle;

  task automatic tick();
    @(negedge clk);
    cycle++;
    model_cycle(cycle - 1);
    check_cycle(cycle);
  endtask

  task automatic access(input bit write, input logic [11:0] offset, input logic [31:0] data);
    csr_reg_valid = 1;
    csr_reg_write = write;
    csr_reg_addr = WTS_WIN_PTP | {8'h00, offset};
    csr_reg_wdata = data;
    csr_reg_sel = 1;
    access_cycle = cycle;
    tick();
    csr_reg_valid = 0;
    check(ptp_reg_ack, "ack one cycle after the request");
    read_data = ptp_reg_rdata;
    read_err = ptp_reg_err;
    tick();
    check(!ptp_reg_ack, "single ack pulse");
  endtask

  task automatic write_addend(logic [39:0] value);
    access(1, WTS_PTP_REG_ADDEND_LO, value[31:0]);
    addend_at[cycle+4] = value;
    access(1, WTS_PTP_REG_ADDEND_HI, {24'h0, value[39:32]});
  endtask

  // Register the step before the write so the model sees it in time
  task automatic step(int kind, logic [WTS_TIME_W-1:0] value);
    access(1, WTS_PTP_REG_STEP_SEC_LO, value[95:64]);
    access(1, WTS_PTP_REG_STEP_SEC_HI, {16'h0, value[111:96]});
    access(1, WTS_PTP_REG_STEP_NS, value[63:32]);
    access(1, WTS_PTP_REG_STEP_FRAC, value[31:0]);
    step_kind[cycle+WTS_PTP_STEP_DELAY] = kind;
    step_value[cycle+WTS_PTP_STEP_DELAY] = value;
    access(1, WTS_PTP_REG_STEP_CMD, kind);
  endtask

  task automatic slew(logic [31:0] amount, int count);
    access(1, WTS_PTP_REG_SLEW_AMOUNT, amount);
    slew_amount = amount;
    slew_from = cycle + 4;
    slew_to = slew_from + count;
    access(1, WTS_PTP_REG_SLEW_COUNT, count);
  endtask

  // Program and start the periodic output; the write of CTRL is cycle w
  task automatic pps_start(logic [79:0] start, logic [31:0] period, logic [31:0] width, bit wave);
    access(1, WTS_PTP_REG_CTRL, 32'h0);
    pps_on = 0;
    pps_off_from = cycle + 1;
    access(1, WTS_PTP_REG_PPS_START_SEC_LO, start[63:32]);
    access(1, WTS_PTP_REG_PPS_START_SEC_HI, {16'h0, start[79:64]});
    access(1, WTS_PTP_REG_PPS_START_NS, start[31:0]);
    access(1, WTS_PTP_REG_PPS_PERIOD, period);
    access(1, WTS_PTP_REG_PPS_WIDTH, width);
    pps_period = period;
    pps_width = width;
    pps_wave = wave;
    pps_target = start;
    pps_next_rise = 1;
    pps_level = 0;
    pps_on = 1;
    pps_earliest = cycle + 10;
    access(1, WTS_PTP_REG_CTRL, wave ? 32'hC : 32'h4);
  endtask

  task automatic pps_stop();
    pps_on = 0;
    pps_off_from = cycle + 2;
    access(1, WTS_PTP_REG_CTRL, 32'h0);
  endtask

  function automatic logic [39:0] random_addend();
    longint ppm_scaled = longint'($urandom % 400001) - 200000;
    return 40'(longint'(WTS_ADDEND_NOMINAL) + (longint'(WTS_ADDEND_NOMINAL) * ppm_scaled) / 1000000000);
  endfunction

  function automatic logic [WTS_TIME_W-1:0] near_second(int below_ns);
    return {48'($urandom), 32'(1_000_000_000 - below_ns), 32'($urandom)};
  endfunction

  initial begin
    logic [WTS_TIME_W-1:0] snap;
    passed = 0;
    failed = 0;
    cycle = -1;
    clk = 0;
    rst_n = 0;
    csr_reg_valid = 0;
    csr_reg_write = 0;
    csr_reg_addr = 0;
    csr_reg_wdata = 0;
    csr_reg_sel = 0;
    ptp_capture_in = 0;
    slew_from = 0;
    slew_to = 0;
    slew_amount = 0;
    pps_on = 0;
    pps_level = 0;
    pps_irq_model = 0;
    pps_off_from = 0;
    pps_rises = 0;
    pps_falls = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_wts_ptp: seed %0d", seed);
    addend_now = WTS_ADDEND_NOMINAL;
    lead[hi(-1)] = '0;
    resid[hi(-1)] = '0;
    inc[hi(-1)] = WTS_ADDEND_NOMINAL;
    stepped[hi(-1)] = 0;
    repeat (3) @(negedge clk);
    rst_n = 1;

    // Reset values and register map
    $display("[%0d] reset values and register map", cycle);
    repeat (20) tick();
    access(0, WTS_PTP_REG_ADDEND_LO, 0);
    check(read_data == WTS_ADDEND_NOMINAL[31:0], "addend low reset value");
    access(0, WTS_PTP_REG_ADDEND_HI, 0);
    check(read_data == 32'(WTS_ADDEND_NOMINAL[39:32]), "addend high reset value");
    access(0, 12'h7F0, 0);
    check(read_err, "unmapped offset answers with an error");
    access(1, 12'h7F0, 0);
    check(read_err, "unmapped write answers with an error");
    access(0, WTS_PTP_REG_PPS_PERIOD, 0);
    check(!read_err && read_data == 0, "periodic output period resets to zero");
    access(1, WTS_PTP_REG_PPS_WIDTH, 32'h1234_5678);
    access(0, WTS_PTP_REG_PPS_WIDTH, 0);
    check(!read_err && read_data == 32'h1234_5678, "periodic output width reads back");
    access(1, WTS_PTP_REG_PPS_START_SEC_HI, 32'hFFFF_ABCD);
    access(0, WTS_PTP_REG_PPS_START_SEC_HI, 0);
    check(!read_err && read_data == 32'h0000_ABCD, "periodic output start seconds 47:32 read back");

    // Time base across second wraps with random addends and steps
    $display("[%0d] random addends within 200 ppm, steps and slews", cycle);
    for (int round = 0; round < 60; round++) begin
      automatic int pick = $urandom % 5;
      if (pick == 0) write_addend(random_addend());
      else if (pick == 1) step(WTS_PTP_STEP_SET, near_second(1 + $urandom % 3000));
      else if (pick == 2)
        step(WTS_PTP_STEP_ADD, {($urandom % 2) ? 48'hFFFF_FFFF_FFFF : 48'h0,
                                32'($urandom % 1_000_000_000), 32'($urandom)});
      else if (pick == 3) slew(($urandom % 2) ? 32'($urandom % 32'h0100_0000) : -32'($urandom % 32'h0100_0000),
                               int'($urandom % 40) + 1);
      else begin
        access(0, WTS_PTP_REG_TIME_SEC_LO, 0);
        snap = lead[hi(access_cycle - WTS_PTP_LEAD)];
        check(read_data == snap[95:64], "seconds low read");
        access(0, WTS_PTP_REG_TIME_NS, 0);
        check(read_data == snap[63:32], "nanoseconds from the snapshot");
        access(0, WTS_PTP_REG_TIME_FRAC, 0);
        check(read_data == snap[31:0], "fraction from the snapshot");
        access(0, WTS_PTP_REG_TIME_SEC_HI, 0);
        check(read_data == {16'h0, snap[111:96]}, "seconds high from the snapshot");
      end
      repeat ($urandom % 400 + 50) tick();
    end

    // Steps below one increment still pulse both step outputs
    $display("[%0d] steps of -1 ns, +0.5 ns and zero", cycle);
    begin
      automatic int lead_pulses = 0;
      automatic int time_pulses = 0;
      step(WTS_PTP_STEP_ADD, {48'hFFFF_FFFF_FFFF, 32'd999_999_999, 32'h0});
      repeat (20) begin
        tick();
        lead_pulses += int'(ptp_lead_step);
        time_pulses += int'(ptp_step);
      end
      step(WTS_PTP_STEP_ADD, {48'h0, 32'd0, 32'h8000_0000});
      repeat (20) begin
        tick();
        lead_pulses += int'(ptp_lead_step);
        time_pulses += int'(ptp_step);
      end
      step(WTS_PTP_STEP_ADD, '0);
      repeat (20) begin
        tick();
        lead_pulses += int'(ptp_lead_step);
        time_pulses += int'(ptp_step);
      end
      check(lead_pulses == 3 && time_pulses == 3, $sformatf(
            "small steps pulse %0d lead and %0d distributed steps, 3 each expected", lead_pulses,
            time_pulses));
    end

    // Seconds wrap from 2^48 - 1 to 0
    $display("[%0d] set to 2^48 - 1 s and 999,999,990 ns and run across the wrap", cycle);
    step(WTS_PTP_STEP_SET, {48'hFFFF_FFFF_FFFF, 32'd999_999_990, 32'h0});
    repeat (40) tick();
    check(ptp_time[111:64] == 48'd0, $sformatf("seconds %h after the wrap, 0 expected",
                                               ptp_time[111:64]));

    // Event capture
    $display("[%0d] event capture", cycle);
    access(1, WTS_PTP_REG_CTRL, 32'h3);
    repeat (5) tick();
    @(negedge clk);
    ptp_capture_in = 2'b01;
    cycle++;
    model_cycle(cycle - 1);
    check_cycle(cycle);
    snap = lead[hi(cycle + 2 - WTS_PTP_LEAD)];
    repeat (4) tick();
    access(0, WTS_PTP_REG_STATUS, 0);
    check(read_data[1:0] == 2'b01, "capture 0 valid");
    access(0, WTS_PTP_REG_CAP0_NS, 0);
    check(read_data == snap[63:32], "capture 0 nanoseconds");
    access(0, WTS_PTP_REG_CAP0_FRAC, 0);
    check(read_data == snap[31:0], "capture 0 fraction");
    access(1, WTS_PTP_REG_STATUS, 32'h1);
    access(0, WTS_PTP_REG_STATUS, 0);
    check(read_data[1:0] == 2'b00, "capture valid cleared");
    ptp_capture_in = 0;

    // Periodic output across second wraps, rate changes and steps
    $display("[%0d] periodic output with a programmed width", cycle);
    snap = lead[hi(cycle)];
    pps_start(pps_add(snap[111:32], 32'd20_000), 32'd7_777, 32'd1_234, 0);
    repeat (3000) tick();
    write_addend(random_addend());
    repeat (3000) tick();
    $display("[%0d] step back by 5 us and forward by 20 us while running", cycle);
    step(WTS_PTP_STEP_ADD, {48'hFFFF_FFFF_FFFF, 32'd999_995_000, 32'h0});
    repeat (4000) tick();
    step(WTS_PTP_STEP_ADD, {48'h0, 32'd20_000, 32'h8000_0000});
    repeat (4000) tick();
    pps_stop();
    repeat (50) tick();
    check(!ptp_pps_out, "periodic output low after disable");

    $display("[%0d] 50 percent output across a second wrap with slewing", cycle);
    step(WTS_PTP_STEP_SET, near_second(40_000));
    repeat (20) tick();
    snap = lead[hi(cycle)];
    pps_start(pps_add(snap[111:32], 32'd3_000), 32'd4_001, 32'd0, 1);
    repeat (3000) tick();
    slew(32'h0100_0000, 2000);
    repeat (6000) tick();
    write_addend(WTS_ADDEND_NOMINAL + 40'h0000_4000);
    repeat (3000) tick();
    pps_stop();

    $display("[%0d] narrow pulses and a start time already past", cycle);
    snap = lead[hi(cycle - 300)];
    pps_start(snap[111:32], 32'd400, 32'd3, 0);
    repeat (3000) tick();
    pps_stop();
    repeat (20) tick();
    check(pps_rises > 20 && pps_falls > 20, $sformatf("periodic output gave %0d rises and %0d falls",
                                                      pps_rises, pps_falls));
    $display("[%0d] periodic output: %0d rises, %0d falls", cycle, pps_rises, pps_falls);

    repeat (2000) tick();
    $display("[%0d] done", cycle);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule

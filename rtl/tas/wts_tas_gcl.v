// Gate control list of one port

module wts_tas_gcl (
    clk,
    rst_n,
    lead_time,
    lead_off,
    lead_off_prev,
    lead_step,
    guard_off,
    admin_enable,
    admin_gates,
    admin_len,
    admin_cycle,
    admin_ext,
    admin_base,
    change_req,
    hold_advance,
    release_advance,
    job_req,
    job_request,
    job_base,
    job_cycle,
    job_ext,
    job_taken,
    result_valid,
    result_change,
    result_skip,
    result_past,
    tbl_valid,
    tbl_write,
    tbl_oper,
    tbl_entry,
    tbl_wdata,
    tbl_done,
    tbl_rdata,
    tbl_status,
    gate_state,
    gate_ahead,
    gate_hold,
    guard_on,
    never_close,
    oper_window,
    close_valid,
    close_report,
    next_valid,
    next_ns,
    next_gates,
    irq_change,
    irq_error,
    status,
    oper_len,
    oper_cycle,
    oper_ext,
    oper_base,
    change_time,
    change_errors,
    init_done
);

  parameter integer LIST_DEPTH = 256;

  `include "wts_defs.vh"
  `include "wts_regs.vh"
  `include "wts_tas.vh"

  localparam integer INDEX_W = (LIST_DEPTH > 1) ? $clog2(LIST_DEPTH) : 1;
  localparam integer RAM_DEPTH = 2 * LIST_DEPTH;
  localparam integer ADDR_W = INDEX_W + 1;
  localparam [INDEX_W-1:0] LAST_INDEX = LIST_DEPTH[INDEX_W-1:0] - 1'b1;
  localparam [ADDR_W-1:0] LAST_ADDR = RAM_DEPTH[ADDR_W-1:0] - 1'b1;
  localparam [WTS_TAS_LIST_LEN_W-1:0] MAX_LEN = LIST_DEPTH[WTS_TAS_LIST_LEN_W-1:0];
  localparam integer DELAY = WTS_TAS_OUT_DELAY;
  localparam integer HOLD_DELAY = WTS_TAS_HOLD_DELAY;
  localparam integer OFF_W = WTS_TAS_OFF_W;
  localparam [2:0] CONVERT_WAIT = 3'd4;
  // The lead register of wts_tas comes first
  localparam integer STEP_DELAY = WTS_PTP_LEAD - 1;

  input wire clk;
  input wire rst_n;
  input wire [WTS_TAS_TIME_W-1:0] lead_time;
  input wire [OFF_W-1:0] lead_off;
  input wire [OFF_W-1:0] lead_off_prev;
  input wire lead_step;
  input wire [OFF_W-1:0] guard_off;
  input wire admin_enable;
  input wire [WTS_NUM_TC-1:0] admin_gates;
  input wire [WTS_TAS_LIST_LEN_W-1:0] admin_len;
  input wire [WTS_TAS_INTERVAL_W-1:0] admin_cycle;
  input wire [WTS_TAS_INTERVAL_W-1:0] admin_ext;
  input wire [WTS_TAS_TIME_W-1:0] admin_base;
  input wire change_req;
  input wire [WTS_TAS_ADVANCE_W-1:0] hold_advance;
  input wire [WTS_TAS_ADVANCE_W-1:0] release_advance;
  output wire job_req;
  output wire [WTS_TAS_TIME_W-1:0] job_request;
  output wire [WTS_TAS_TIME_W-1:0] job_base;
  output wire [WTS_TAS_INTERVAL_W-1:0] job_cycle;
  output wire [WTS_TAS_INTERVAL_W-1:0] job_ext;
  input wire job_taken;
  input wire result_valid;
  input wire [WTS_TAS_TIME_W-1:0] result_change;
  input wire [WTS_TAS_TIME_W-1:0] result_skip;
  input wire result_past;
  input wire tbl_valid;
  input wire tbl_write;
  input wire tbl_oper;
  input wire [WTS_TAS_ENTRY_INDEX_W-1:0] tbl_entry;
  // Held by wts_tas_regs from tbl_valid until tbl_done
  input wire [WTS_TAS_WORD_W-1:0] tbl_wdata;
  output wire tbl_done;
  output wire [WTS_TAS_WORD_W-1:0] tbl_rdata;
  output wire [WTS_TBL_STATUS_W-1:0] tbl_status;
  output wire [WTS_NUM_TC-1:0] gate_state;
  output wire [WTS_NUM_TC-1:0] gate_ahead;
  output wire gate_hold;
  output wire guard_on;
  output wire [WTS_NUM_TC-1:0] never_close;
  output wire [WTS_NUM_TC*WTS_TAS_WINDOW_W-1:0] oper_window;
  output wire close_valid;
  output wire [WTS_NUM_TC*WTS_TAS_REPORT_W-1:0] close_report;
  output wire next_valid;
  output wire [WTS_TAS_NS_W-1:0] next_ns;
  output wire [WTS_NUM_TC-1:0] next_gates;
  output wire irq_change;
  output wire irq_error;
  output wire [WTS_TAS_STATUS_W-1:0] status;
  output wire [WTS_TAS_LIST_LEN_W-1:0] oper_len;
  output wire [WTS_TAS_INTERVAL_W-1:0] oper_cycle;
  output wire [WTS_TAS_INTERVAL_W-1:0] oper_ext;
  output wire [WTS_TAS_TIME_W-1:0] oper_base;
  output wire [WTS_TAS_TIME_W-1:0] change_time;
  output wire [WTS_TAS_COUNT_W-1:0] change_errors;
  output wire init_done;

  // Init sweep
  reg gcl_init_done_q;
  reg [ADDR_W-1:0] gcl_init_addr_q;

  // Pending change or re-anchor
  reg pend_active_q;
  reg pend_known_q;
  reg pend_swap_q;
  reg pend_bank_q;
  reg [WTS_TAS_LIST_LEN_W-1:0] pend_len_q;
  reg [WTS_TAS_INTERVAL_W-1:0] pend_cycle_q;
  reg [WTS_TAS_INTERVAL_W-1:0] pend_ext_q;
  reg [WTS_TAS_TIME_W-1:0] pend_base_q;
  reg [WTS_TAS_TIME_W-1:0] pend_request_q;
  reg [WTS_TAS_TIME_W-1:0] pend_change_q;
  reg [WTS_TAS_TIME_W-1:0] pend_skip_q;
  reg job_req_q;
  reg job_busy_q;
  reg job_stale_q;
  reg judge_wait_q;
  reg judge_busy_q;
  reg step_q;

  // Change and skip times as offsets. The tracker takes the change once both
  // are converted, the event generators once the skip point comes within
  // 2^20 ns, and until then every walk lies before the skip point.
  reg [OFF_W-1:0] change_off_q;
  reg [OFF_W-1:0] skip_off_q;
  reg change_ok_q;
  reg skip_ok_q;
  reg skip_near_q;
  reg convert_busy_q;
  reg convert_skip_q;
  reg [1:0] convert_line_q;
  reg [2:0] convert_wait_q;
  reg track_armed_q;
  reg gens_armed_q;
  reg arm_track_q;
  reg arm_gens_q;
  wire [OFF_W-1:0] convert_off;
  wire convert_valid;
  wire convert_near;

  // Signalled time step, delayed to the distributed time
  reg [STEP_DELAY-1:0] step_line_q;

  // Operational schedule
  reg oper_valid_q;
  reg oper_bank_q;
  reg [WTS_TAS_LIST_LEN_W-1:0] oper_len_q;
  reg [WTS_TAS_INTERVAL_W-1:0] oper_cycle_q;
  reg [WTS_TAS_INTERVAL_W-1:0] oper_ext_q;
  reg [WTS_TAS_TIME_W-1:0] oper_base_q;
  reg [WTS_TAS_COUNT_W-1:0] error_count_q;
  reg irq_error_q;
  reg enable_q;

  // Copy-back of the new operational list into the admin bank
  reg copy_active_q;
  reg copy_have_q;
  reg [INDEX_W-1:0] copy_index_q;
  reg [WTS_TAS_WORD_W-1:0] copy_word_q;

  // Table access
  reg tbl_pending_q;
  reg tbl_write_q;
  reg tbl_oper_q;
  reg [INDEX_W-1:0] tbl_entry_q;
  reg tbl_done_q;
  reg [WTS_TBL_STATUS_W-1:0] tbl_status_q;
  reg [WTS_TAS_WORD_W-1:0] tbl_rdata_q;

  // RAM read owners of the previous cycle
  reg read_table_q;
  reg read_copy_q;

  // Tracker reads owed to a waiting table access or copy-back
  reg track_owed_q;

  // Lead-domain gates and the delay to the distributed time
  reg lead_run_q;
  reg [WTS_NUM_TC-1:0] lead_gates_q;
  reg lead_change_q;
  reg lead_idle_q;
  reg [DELAY*WTS_NUM_TC-1:0] delay_gates_q;
  reg [DELAY-1:0] delay_change_q;
  reg [DELAY-1:0] delay_idle_q;
  reg [WTS_NUM_TC-1:0] out_gates_q;
  reg out_change_q;
  reg out_idle_q;
  reg out_hold_q;
  reg [WTS_NUM_TC-1:0] out_held_q;

  // Hold request in the lead domain and its delay
  reg [HOLD_DELAY-1:0] delay_hold_q;
  reg out_hold_req_q;
  reg guard_on_q;
  reg guard_block_q;
  reg [WTS_NUM_TC-1:0] oper_open_q;
  reg [WTS_NUM_TC-1:0] never_close_q;
  wire gen_next_valid;

  wire gen_rd_req;
  wire [WTS_TAS_RAM_ADDR_W-1:0] gen_rd_addr;
  wire [WTS_TAS_WORD_W-1:0] ram_rdata;
  wire pop_valid;
  wire [WTS_NUM_TC-1:0] pop_gates;
  wire pop_change;
  wire hold_rd_req;
  wire [WTS_TAS_RAM_ADDR_W-1:0] hold_rd_addr;
  wire release_rd_req;
  wire [WTS_TAS_RAM_ADDR_W-1:0] release_rd_addr;
  wire lead_hold;
  // The hold request comes from wts_tas_hold, not from this generator
  /* verilator lint_off UNUSEDSIGNAL */
  wire gate_hold_set;
  wire [WTS_TAS_CLOSE_W-1:0] gate_hold_set_time;
  wire gate_hold_clear;
  wire [WTS_TAS_CLOSE_W-1:0] gate_hold_clear_time;
  /* verilator lint_on UNUSEDSIGNAL */
  wire scan_rd_req;
  wire [WTS_TAS_RAM_ADDR_W-1:0] scan_rd_addr;
  wire scan_done;
  wire [WTS_NUM_TC-1:0] scan_open;
  wire [WTS_NUM_TC*WTS_TAS_WINDOW_W-1:0] scan_window;
  reg [WTS_NUM_TC*WTS_TAS_WINDOW_W-1:0] oper_window_q;
  wire track_rd_req;
  wire [WTS_TAS_RAM_ADDR_W-1:0] track_rd_addr;
  wire track_valid;

  // Request checks
  wire enable_fall = enable_q && !admin_enable;
  wire schedule = oper_valid_q || pend_active_q;
  wire step_seen = step_line_q[STEP_DELAY-1];
  wire step_now = step_seen && admin_enable && schedule;
  wire admin_ok = (admin_len != {WTS_TAS_LIST_LEN_W{1'b0}}) && (admin_len <= MAX_LEN) &&
      (admin_cycle >= WTS_TAS_MIN_INTERVAL) &&
      (admin_base[WTS_TAS_NS_W-1:0] < WTS_TAS_NS_PER_SEC);
  wire change_start = change_req && admin_enable && !pend_active_q && !copy_active_q && admin_ok;
  wire change_refused = change_req && admin_enable && !change_start;
  wire switch_now = out_change_q && !step_seen && admin_enable && pend_active_q;
  wire result_use = result_valid && !job_stale_q && pend_active_q && !step_q;

  // A change is judged once, by the first change time computed for it
  wire past_error = result_valid && judge_busy_q && result_past;

  // Table service, refused or waiting
  wire tbl_refuse = tbl_write_q && (tbl_oper_q || pend_active_q);
  wire tbl_blocked = !tbl_oper_q && copy_active_q;
  // The gate events come first, then the hold and release events, the scan
  // and the tracker
  wire hold_grant = !gen_rd_req;
  wire release_grant = !gen_rd_req && !hold_rd_req;
  wire gens_rd_req = gen_rd_req || hold_rd_req || release_rd_req;
  wire scan_grant = scan_rd_req && gcl_init_done_q && !gens_rd_req;
  wire track_grant = track_rd_req && gcl_init_done_q && !gens_rd_req && !scan_rd_req &&
      !track_owed_q;
  wire tbl_serve = tbl_pending_q && gcl_init_done_q && !tbl_refuse && !tbl_blocked &&
      !gens_rd_req && !scan_rd_req && !track_grant;
  wire tbl_bank = tbl_oper_q ? oper_bank_q : !oper_bank_q;

  // Copy-back takes the idle cycles
  wire copy_read = copy_active_q && !copy_have_q && !read_copy_q && !gens_rd_req &&
      !scan_rd_req && !track_grant && !tbl_serve;
  wire copy_write = copy_active_q && copy_have_q && !gens_rd_req && !scan_rd_req &&
      !track_grant && !tbl_serve;

  // Hold the tracker back after each of its reads while a table access or the
  // copy-back waits, so that their wait stays bounded
  wire lower_wait = (tbl_pending_q && gcl_init_done_q && !tbl_refuse && !tbl_blocked) ||
      (copy_active_q && (copy_have_q || !read_copy_q));
  wire lower_served = tbl_serve || copy_read || copy_write;

  // RAM port
  reg ram_en;
  reg ram_we;
  reg [ADDR_W-1:0] ram_addr;
  reg [WTS_TAS_WORD_W-1:0] ram_wdata;

  always @(*) begin
    ram_en = 1'b0;
    ram_we = 1'b0;
    ram_addr = {ADDR_W{1'b0}};
    ram_wdata = {WTS_TAS_WORD_W{1'b0}};
    if (!gcl_init_done_q) begin
      ram_en   = 1'b1;
      ram_we   = 1'b1;
      ram_addr = gcl_init_addr_q;
    end else if (gen_rd_req) begin
      ram_en   = 1'b1;
      ram_addr = {gen_rd_addr[WTS_TAS_RAM_ADDR_W-1], gen_rd_addr[INDEX_W-1:0]};
    end else if (hold_rd_req) begin
      ram_en   = 1'b1;
      ram_addr = {hold_rd_addr[WTS_TAS_RAM_ADDR_W-1], hold_rd_addr[INDEX_W-1:0]};
    end else if (release_rd_req) begin
      ram_en   = 1'b1;
      ram_addr = {release_rd_addr[WTS_TAS_RAM_ADDR_W-1], release_rd_addr[INDEX_W-1:0]};
    end else if (scan_grant) begin
      ram_en   = 1'b1;
      ram_addr = {scan_rd_addr[WTS_TAS_RAM_ADDR_W-1], scan_rd_addr[INDEX_W-1:0]};
    end else if (track_grant) begin
      ram_en   = 1'b1;
      ram_addr = {track_rd_addr[WTS_TAS_RAM_ADDR_W-1], track_rd_addr[INDEX_W-1:0]};
    end else if (tbl_serve) begin
      ram_en = 1'b1;
      ram_we = tbl_write_q;
      ram_addr = {tbl_bank, tbl_entry_q};
      ram_wdata = tbl_wdata;
    end else if (copy_read) begin
      ram_en   = 1'b1;
      ram_addr = {oper_bank_q, copy_index_q};
    end else if (copy_write) begin
      ram_en = 1'b1;
      ram_we = 1'b1;
      ram_addr = {!oper_bank_q, copy_index_q};
      ram_wdata = copy_word_q;
    end
  end

  wts_ram_1rw #(
      .WIDTH(WTS_TAS_WORD_W),
      .DEPTH(RAM_DEPTH)
  ) u_ram (
      .clk(clk),
      .en(ram_en),
      .we(ram_we),
      .addr(ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  wts_tas_gen #(
      .GATE_OUTPUTS(1),
      .HOLD_ACTIONS(0),
      .RELEASE_ACTIONS(0)
  ) u_gen (
      .clk(clk),
      .rst_n(rst_n),
      .lead_off(lead_off),
      .flush(step_now || enable_fall),
      .change_arm(arm_gens_q),
      .change_time(change_off_q),
      .change_skip(skip_off_q),
      .change_bank(pend_bank_q),
      .change_len(pend_len_q),
      .change_cycle(pend_cycle_q),
      .restart(change_start),
      .run_len(oper_len_q),
      .run_cycle(oper_cycle_q),
      .ram_rd_grant(1'b1),
      .ram_rd_req(gen_rd_req),
      .ram_rd_addr(gen_rd_addr),
      .ram_rd_data(ram_rdata),
      .pop_valid(pop_valid),
      .pop_gates(pop_gates),
      .pop_change(pop_change),
      .hold_set(gate_hold_set),
      .hold_set_time(gate_hold_set_time),
      .hold_clear(gate_hold_clear),
      .hold_clear_time(gate_hold_clear_time),
      .next_valid(gen_next_valid),
      .next_ns(next_ns),
      .next_gates(next_gates)
  );

  wts_tas_hold u_hold (
      .clk(clk),
      .rst_n(rst_n),
      .lead_off(lead_off),
      .admin_enable(admin_enable),
      .flush(step_now || enable_fall),
      .change_arm(arm_gens_q),
      .change_time(change_off_q),
      .change_skip(skip_off_q),
      .change_bank(pend_bank_q),
      .change_len(pend_len_q),
      .change_cycle(pend_cycle_q),
      .restart(change_start),
      .run_len(oper_len_q),
      .run_cycle(oper_cycle_q),
      .hold_advance(hold_advance),
      .release_advance(release_advance),
      .hold_grant(hold_grant),
      .release_grant(release_grant),
      .ram_rd_data(ram_rdata),
      .hold_rd_req(hold_rd_req),
      .hold_rd_addr(hold_rd_addr),
      .release_rd_req(release_rd_req),
      .release_rd_addr(release_rd_addr),
      .hold_level(lead_hold)
  );

  wts_tas_scan u_scan (
      .clk(clk),
      .rst_n(rst_n),
      .scan_start(change_start),
      .scan_bank(pend_bank_q),
      .scan_len(pend_len_q),
      .scan_cycle(admin_cycle),
      .ram_grant(scan_grant),
      .ram_rd_data(ram_rdata),
      .ram_rd_req(scan_rd_req),
      .ram_rd_addr(scan_rd_addr),
      .scan_done(scan_done),
      .scan_open(scan_open),
      .scan_window(scan_window)
  );

  wts_tas_track u_track (
      .clk(clk),
      .rst_n(rst_n),
      .lead_off(lead_off),
      .now_off(guard_off),
      .flush(step_now || enable_fall),
      .restart(change_start),
      .change_arm(arm_track_q),
      .change_time(change_off_q),
      .change_skip(skip_off_q),
      .change_bank(pend_bank_q),
      .change_len(pend_len_q),
      .change_cycle(pend_cycle_q),
      .change_far(!gens_armed_q),
      .never_close(never_close_q),
      .ram_grant(track_grant),
      .ram_rd_data(ram_rdata),
      .ram_rd_req(track_rd_req),
      .ram_rd_addr(track_rd_addr),
      .close_valid(track_valid),
      .close_report(close_report)
  );

  // Convert the change and the skip time in turn
  wts_tas_offset u_offset (
      .clk(clk),
      .rst_n(rst_n),
      .time_full(convert_skip_q ? pend_skip_q : pend_change_q),
      .lead_time(lead_time),
      .lead_off_prev(lead_off_prev),
      .off(convert_off),
      .valid(convert_valid),
      .near(convert_near)
  );

  // Clear both banks after reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gcl_init_done_q <= 1'b0;
      gcl_init_addr_q <= {ADDR_W{1'b0}};
    end else if (!gcl_init_done_q) begin
      gcl_init_addr_q <= gcl_init_addr_q + 1'b1;
      if (gcl_init_addr_q == LAST_ADDR) begin
        gcl_init_done_q <= 1'b1;
      end
    end
  end

  // Delay the step so the hold starts from a register in the step cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_line_q <= {STEP_DELAY{1'b0}};
    end else begin
      step_line_q <= {step_line_q[STEP_DELAY-2:0], lead_step};
    end
  end

  // Arm the tracker once both offsets are converted, and the generators once
  // the skip point is near
  wire convert_drop = change_start || step_now || step_q || enable_fall;
  wire arm_track = convert_busy_q && (convert_wait_q == 3'd0) && !track_armed_q;
  wire arm_gens = convert_busy_q && (convert_wait_q == 3'd0) && change_ok_q && skip_ok_q &&
      skip_near_q;

  // Change requests, divider jobs and the switchover
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_active_q <= 1'b0;
      pend_known_q <= 1'b0;
      pend_swap_q <= 1'b0;
      pend_bank_q <= 1'b0;
      job_req_q <= 1'b0;
      job_busy_q <= 1'b0;
      job_stale_q <= 1'b0;
      judge_wait_q <= 1'b0;
      judge_busy_q <= 1'b0;
      step_q <= 1'b0;
      oper_valid_q <= 1'b0;
      oper_bank_q <= 1'b0;
      oper_len_q <= {WTS_TAS_LIST_LEN_W{1'b0}};
      oper_cycle_q <= {WTS_TAS_INTERVAL_W{1'b0}};
      oper_ext_q <= {WTS_TAS_INTERVAL_W{1'b0}};
      oper_base_q <= {WTS_TAS_TIME_W{1'b0}};
      error_count_q <= {WTS_TAS_COUNT_W{1'b0}};
      irq_error_q <= 1'b0;
      enable_q <= 1'b0;
    end else begin
      enable_q <= admin_enable;
      irq_error_q <= change_refused || past_error;
      step_q <= step_now;
      if (change_refused || past_error) begin
        error_count_q <= error_count_q + 1'b1;
      end

      // Divider queue
      if (job_taken) begin
        job_req_q    <= 1'b0;
        job_busy_q   <= 1'b1;
        judge_wait_q <= 1'b0;
        judge_busy_q <= judge_wait_q;
      end
      if (result_valid) begin
        job_busy_q   <= 1'b0;
        job_stale_q  <= 1'b0;
        judge_busy_q <= 1'b0;
        if (job_stale_q && pend_active_q) begin
          job_req_q <= 1'b1;
        end
      end
      if (arm_track) begin
        pend_known_q <= 1'b1;
      end

      // New configuration from the admin registers
      if (change_start) begin
        pend_active_q <= 1'b1;
        pend_known_q <= 1'b0;
        pend_swap_q <= 1'b1;
        pend_bank_q <= !oper_bank_q;
        job_req_q <= 1'b1;
        judge_wait_q <= oper_valid_q;
      end

      // A step re-anchors the running list or recomputes the pending change
      if (step_q && pend_active_q) begin
        pend_known_q <= 1'b0;
        if (job_busy_q && !result_valid) begin
          job_stale_q <= 1'b1;
        end else begin
          job_req_q <= 1'b1;
        end
      end else if (step_q && oper_valid_q) begin
        pend_active_q <= 1'b1;
        pend_known_q <= 1'b0;
        pend_swap_q <= 1'b0;
        pend_bank_q <= oper_bank_q;
        job_req_q <= 1'b1;
      end

      // Switch at the distributed time
      if (switch_now) begin
        pend_active_q <= 1'b0;
        pend_known_q <= 1'b0;
        oper_valid_q <= 1'b1;
        oper_len_q <= pend_len_q;
        oper_cycle_q <= pend_cycle_q;
        oper_ext_q <= pend_ext_q;
        oper_base_q <= pend_base_q;
        if (pend_swap_q) begin
          oper_bank_q <= pend_bank_q;
        end
      end

      // Disable drops the list and any pending change
      if (enable_fall) begin
        pend_active_q <= 1'b0;
        pend_known_q <= 1'b0;
        oper_valid_q <= 1'b0;
        job_req_q <= 1'b0;
        job_stale_q <= job_busy_q && !result_valid;
        judge_wait_q <= 1'b0;
        judge_busy_q <= 1'b0;
      end
    end
  end

  // Pending parameters
  always @(posedge clk) begin
    if (change_start) begin
      pend_len_q <= admin_len;
      pend_cycle_q <= admin_cycle;
      pend_ext_q <= admin_ext;
      pend_base_q <= admin_base;
      pend_request_q <= lead_time;
    end else if (step_q && (pend_active_q || oper_valid_q)) begin
      pend_request_q <= lead_time;
      if (!pend_active_q) begin
        pend_len_q   <= oper_len_q;
        pend_cycle_q <= oper_cycle_q;
        pend_ext_q   <= oper_ext_q;
        pend_base_q  <= oper_base_q;
      end
    end
    if (result_use) begin
      pend_skip_q <= result_skip;
    end
  end

  // Change time, read back by software
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_change_q <= {WTS_TAS_TIME_W{1'b0}};
    end else if (result_use) begin
      pend_change_q <= result_change;
    end
  end

  // Convert until the generators are armed
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      convert_busy_q <= 1'b0;
      convert_skip_q <= 1'b0;
      convert_line_q <= 2'b00;
      convert_wait_q <= 3'd0;
      track_armed_q <= 1'b0;
      gens_armed_q <= 1'b0;
      arm_track_q <= 1'b0;
      arm_gens_q <= 1'b0;
      change_ok_q <= 1'b0;
      skip_ok_q <= 1'b0;
      skip_near_q <= 1'b0;
    end else begin
      convert_skip_q <= !convert_skip_q;
      convert_line_q <= {convert_line_q[0], convert_skip_q};
      arm_track_q <= arm_track && !convert_drop;
      arm_gens_q <= arm_gens && !convert_drop;
      if (convert_wait_q != 3'd0) begin
        convert_wait_q <= convert_wait_q - 1'b1;
      end
      if (arm_track) begin
        track_armed_q <= 1'b1;
      end
      if (arm_gens) begin
        gens_armed_q   <= 1'b1;
        convert_busy_q <= 1'b0;
      end
      if (convert_busy_q && (convert_wait_q <= 3'd2)) begin
        if (convert_line_q[1]) begin
          skip_ok_q   <= convert_valid;
          skip_near_q <= convert_near;
        end else begin
          change_ok_q <= convert_valid;
        end
      end
      if (result_use) begin
        convert_busy_q <= 1'b1;
        convert_wait_q <= CONVERT_WAIT;
        track_armed_q  <= 1'b0;
        gens_armed_q   <= 1'b0;
      end
      if (convert_drop) begin
        convert_busy_q <= 1'b0;
        track_armed_q  <= 1'b0;
        gens_armed_q   <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (convert_busy_q && (convert_wait_q <= 3'd2)) begin
      if (convert_line_q[1]) begin
        skip_off_q <= convert_off;
      end else begin
        change_off_q <= convert_off;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_owed_q <= 1'b0;
    end else if (!lower_wait || lower_served) begin
      track_owed_q <= 1'b0;
    end else if (track_grant) begin
      track_owed_q <= 1'b1;
    end
  end

  // Copy-back after a swap
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_active_q <= 1'b0;
      copy_have_q   <= 1'b0;
      copy_index_q  <= {INDEX_W{1'b0}};
      read_copy_q   <= 1'b0;
    end else begin
      read_copy_q <= copy_read;
      if (switch_now && pend_swap_q) begin
        copy_active_q <= 1'b1;
        copy_have_q   <= 1'b0;
        copy_index_q  <= {INDEX_W{1'b0}};
      end else begin
        if (read_copy_q) begin
          copy_have_q <= 1'b1;
        end
        if (copy_write) begin
          copy_have_q  <= 1'b0;
          copy_index_q <= copy_index_q + 1'b1;
          if (copy_index_q == LAST_INDEX) begin
            copy_active_q <= 1'b0;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (read_copy_q) begin
      copy_word_q <= ram_rdata;
    end
  end

  // Table requests, one at a time
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_pending_q <= 1'b0;
      tbl_write_q <= 1'b0;
      tbl_oper_q <= 1'b0;
      tbl_entry_q <= {INDEX_W{1'b0}};
      tbl_done_q <= 1'b0;
      tbl_status_q <= WTS_TBL_OK;
      read_table_q <= 1'b0;
    end else begin
      tbl_done_q   <= 1'b0;
      read_table_q <= tbl_serve && !tbl_write_q;
      if (tbl_valid) begin
        tbl_pending_q <= 1'b1;
        tbl_write_q <= tbl_write;
        tbl_oper_q <= tbl_oper;
        tbl_entry_q <= tbl_entry[INDEX_W-1:0];
      end else if (tbl_pending_q && gcl_init_done_q && tbl_refuse) begin
        tbl_pending_q <= 1'b0;
        tbl_done_q <= 1'b1;
        tbl_status_q <= WTS_TBL_BAD_OP;
      end else if (tbl_serve) begin
        tbl_pending_q <= 1'b0;
        tbl_done_q <= tbl_write_q;
        tbl_status_q <= WTS_TBL_OK;
      end else if (read_table_q) begin
        tbl_done_q <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (read_table_q) begin
      tbl_rdata_q <= ram_rdata;
    end else if (tbl_serve) begin
      tbl_rdata_q <= {WTS_TAS_WORD_W{1'b0}};
    end
  end

  // Gates in the lead domain
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lead_run_q <= 1'b0;
      lead_gates_q <= WTS_TAS_GATES_OPEN;
      lead_change_q <= 1'b0;
      lead_idle_q <= 1'b1;
    end else begin
      lead_change_q <= pop_change && admin_enable && !step_now;
      lead_idle_q   <= !admin_enable;
      if (!admin_enable) begin
        lead_run_q   <= 1'b0;
        lead_gates_q <= admin_gates;
      end else if (pop_valid) begin
        lead_run_q   <= lead_run_q || pop_change;
        lead_gates_q <= pop_gates;
      end else if (!lead_run_q) begin
        lead_gates_q <= admin_gates;
      end
    end
  end

  // Delay to the cycle whose distributed time matches
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delay_gates_q <= {DELAY{WTS_TAS_GATES_OPEN}};
      delay_change_q <= {DELAY{1'b0}};
      delay_idle_q <= {DELAY{1'b1}};
      out_gates_q <= WTS_TAS_GATES_OPEN;
      out_change_q <= 1'b0;
      out_idle_q <= 1'b1;
      out_hold_q <= 1'b0;
      out_held_q <= WTS_TAS_GATES_OPEN;
    end else begin
      delay_gates_q <= {delay_gates_q[(DELAY-1)*WTS_NUM_TC-1:0], lead_gates_q};
      delay_change_q <= {delay_change_q[DELAY-2:0], lead_change_q} & {DELAY{!step_now}};
      delay_idle_q <= {delay_idle_q[DELAY-2:0], lead_idle_q};
      out_gates_q <= delay_gates_q[(DELAY-1)*WTS_NUM_TC+:WTS_NUM_TC];
      out_change_q <= delay_change_q[DELAY-1] && !step_now;
      out_idle_q <= delay_idle_q[DELAY-1];
      out_held_q <= gate_state;
      if (step_now) begin
        out_hold_q <= 1'b1;
      end else if (out_change_q || out_idle_q) begin
        out_hold_q <= 1'b0;
      end
    end
  end

  wire hold_now = step_now || (out_hold_q && !out_change_q && !out_idle_q);

  // Predict gate_state two cycles ahead from the delay line. A hold that no
  // change or idle ends within two cycles keeps its gates, and a step due in
  // one or two cycles holds the gates of this or the next cycle.
  localparam integer STEP_SOON = STEP_DELAY - 3;
  wire hold_ends_soon = out_change_q || out_idle_q || delay_change_q[DELAY-1] ||
      delay_change_q[DELAY-2] || delay_idle_q[DELAY-1] || delay_idle_q[DELAY-2];
  wire step_soon = admin_enable && schedule &&
      (step_line_q[STEP_SOON] || step_line_q[STEP_SOON+1]);
  wire [WTS_NUM_TC-1:0] ahead_next = delay_gates_q[(DELAY-1)*WTS_NUM_TC+:WTS_NUM_TC];
  wire [WTS_NUM_TC-1:0] ahead_second = delay_gates_q[(DELAY-2)*WTS_NUM_TC+:WTS_NUM_TC];
  wire [WTS_NUM_TC-1:0] held_gates = hold_now ? out_held_q : out_gates_q;
  reg [WTS_NUM_TC-1:0] gate_ahead_c;

  always @(*) begin
    if ((hold_now && !hold_ends_soon) || step_now) begin
      gate_ahead_c = held_gates;
    end else if (step_soon) begin
      gate_ahead_c = held_gates & ahead_next;
    end else begin
      gate_ahead_c = ahead_second;
    end
  end

  // Delay the hold request to the distributed time
  integer hold_stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delay_hold_q   <= {HOLD_DELAY{1'b0}};
      out_hold_req_q <= 1'b0;
    end else begin
      delay_hold_q[0] <= lead_hold;
      for (hold_stage = 1; hold_stage < HOLD_DELAY; hold_stage = hold_stage + 1) begin
        delay_hold_q[hold_stage] <= delay_hold_q[hold_stage-1];
      end
      out_hold_req_q <= delay_hold_q[HOLD_DELAY-1];
    end
  end

  // A new list counts as known once its scan has finished as well
  wire change_known = pend_known_q && (!pend_swap_q || scan_done);

  // Classes open in every running entry of the list, taken over at a swap
  wire [WTS_NUM_TC-1:0] pend_open = scan_done ? scan_open : {WTS_NUM_TC{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      oper_open_q <= {WTS_NUM_TC{1'b0}};
    end else if (switch_now && pend_swap_q) begin
      oper_open_q <= pend_open;
    end
  end

  // Longest window of each class that opens and closes, 0 for no limit
  integer window_tc;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      oper_window_q <= {WTS_NUM_TC * WTS_TAS_WINDOW_W{1'b0}};
    end else if (switch_now && pend_swap_q) begin
      for (window_tc = 0; window_tc < WTS_NUM_TC; window_tc = window_tc + 1) begin
        oper_window_q[window_tc*WTS_TAS_WINDOW_W+:WTS_TAS_WINDOW_W] <=
            (scan_done && !scan_open[window_tc]) ?
            scan_window[window_tc*WTS_TAS_WINDOW_W+:WTS_TAS_WINDOW_W] :
            {WTS_TAS_WINDOW_W{1'b0}};
      end
    end
  end

  // Guard band applies while a list runs or waits for its change time
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      guard_on_q <= 1'b0;
      guard_block_q <= 1'b0;
      never_close_q <= {WTS_NUM_TC{1'b0}};
    end else begin
      guard_on_q <= admin_enable && schedule;
      guard_block_q <= pend_active_q && !change_known;
      never_close_q <= (oper_valid_q ? oper_open_q : {WTS_NUM_TC{1'b1}}) &
          ((pend_active_q && pend_swap_q) ? pend_open : {WTS_NUM_TC{1'b1}}) &
          {WTS_NUM_TC{schedule}};
    end
  end

  assign gate_state = held_gates;
  assign gate_ahead = gate_ahead_c;
  assign gate_hold = out_hold_req_q;
  assign guard_on = guard_on_q;
  assign never_close = never_close_q;
  assign oper_window = oper_valid_q ? oper_window_q : {WTS_NUM_TC * WTS_TAS_WINDOW_W{1'b0}};
  assign close_valid = track_valid && !guard_block_q;
  assign next_valid = gen_next_valid && !guard_block_q;
  assign irq_change = switch_now && pend_swap_q;
  assign irq_error = irq_error_q;
  assign job_req = job_req_q;
  assign job_request = pend_request_q;
  assign job_base = pend_base_q;
  assign job_cycle = pend_cycle_q;
  assign job_ext = pend_swap_q ? pend_ext_q : {WTS_TAS_INTERVAL_W{1'b0}};
  assign tbl_done = tbl_done_q;
  assign tbl_rdata = tbl_rdata_q;
  assign tbl_status = tbl_status_q;
  assign status = {
    out_hold_q, change_known, copy_active_q, oper_valid_q, pend_active_q || copy_active_q
  };
  assign oper_len = oper_len_q;
  assign oper_cycle = oper_cycle_q;
  assign oper_ext = oper_ext_q;
  assign oper_base = oper_base_q;
  assign change_time = pend_change_q;
  assign change_errors = error_count_q;
  assign init_done = gcl_init_done_q;

endmodule

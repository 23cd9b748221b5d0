// Hold and release timing of one port

module wts_tas_hold (
    clk,
    rst_n,
    lead_early,
    admin_enable,
    flush,
    change_arm,
    change_time,
    change_skip,
    change_bank,
    change_len,
    change_cycle,
    hold_advance,
    release_advance,
    hold_grant,
    release_grant,
    ram_rd_data,
    hold_rd_req,
    hold_rd_addr,
    release_rd_req,
    release_rd_addr,
    hold_level
);

  `include "wts_defs.vh"
  `include "wts_tas.vh"

  localparam integer NS_W = WTS_TAS_NS_W;
  localparam integer PAD_W = WTS_TAS_NS_W + 1 - WTS_TAS_ADVANCE_W;

  input wire clk;
  input wire rst_n;
  input wire [WTS_TAS_TIME_W-1:0] lead_early;
  input wire admin_enable;
  input wire flush;
  input wire change_arm;
  input wire [WTS_TAS_TIME_W-1:0] change_time;
  input wire [WTS_TAS_TIME_W-1:0] change_skip;
  input wire change_bank;
  input wire [WTS_TAS_LIST_LEN_W-1:0] change_len;
  input wire [WTS_TAS_INTERVAL_W-1:0] change_cycle;
  input wire [WTS_TAS_ADVANCE_W-1:0] hold_advance;
  input wire [WTS_TAS_ADVANCE_W-1:0] release_advance;
  input wire hold_grant;
  input wire release_grant;
  input wire [WTS_TAS_WORD_W-1:0] ram_rd_data;
  output wire hold_rd_req;
  output wire [WTS_TAS_RAM_ADDR_W-1:0] hold_rd_addr;
  output wire release_rd_req;
  output wire [WTS_TAS_RAM_ADDR_W-1:0] release_rd_addr;
  output wire hold_level;

  // Lead times moved ahead by the advances
  reg [NS_W:0] hold_wrap_q;
  reg [NS_W:0] release_wrap_q;
  reg [WTS_TAS_TIME_W-1:0] hold_lead_q;
  reg [WTS_TAS_TIME_W-1:0] release_lead_q;
  reg hold_level_q;

  wire hold_set;
  wire [WTS_TAS_TIME_W-1:0] hold_set_time;
  wire release_clear;
  wire [WTS_TAS_TIME_W-1:0] release_clear_time;

  // Each run serves one kind of action, so the rest of its outputs stay unused
  /* verilator lint_off UNUSEDSIGNAL */
  wire hold_pop_valid;
  wire [WTS_NUM_TC-1:0] hold_pop_gates;
  wire hold_pop_change;
  wire hold_clear;
  wire [WTS_TAS_TIME_W-1:0] hold_clear_time;
  wire hold_next_valid;
  wire [WTS_TAS_NS_W-1:0] hold_next_ns;
  wire [WTS_NUM_TC-1:0] hold_next_gates;
  wire release_pop_valid;
  wire [WTS_NUM_TC-1:0] release_pop_gates;
  wire release_pop_change;
  wire release_set;
  wire [WTS_TAS_TIME_W-1:0] release_set_time;
  wire release_next_valid;
  wire [WTS_TAS_NS_W-1:0] release_next_ns;
  wire [WTS_NUM_TC-1:0] release_next_gates;
  /* verilator lint_on UNUSEDSIGNAL */

  // Add each advance with and without the wrap, both in one stage
  wire [WTS_TAS_SEC_W-1:0] early_sec = lead_early[NS_W+:WTS_TAS_SEC_W];
  wire [NS_W-1:0] early_ns = lead_early[NS_W-1:0];
  wire [NS_W-1:0] hold_plain = early_ns + {{(PAD_W - 1) {1'b0}}, hold_advance};
  wire [NS_W:0] hold_wrapped = {1'b0, early_ns} + hold_wrap_q;
  wire [NS_W-1:0] release_plain = early_ns + {{(PAD_W - 1) {1'b0}}, release_advance};
  wire [NS_W:0] release_wrapped = {1'b0, early_ns} + release_wrap_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_wrap_q <= {(NS_W + 1) {1'b0}};
      release_wrap_q <= {(NS_W + 1) {1'b0}};
      hold_lead_q <= {WTS_TAS_TIME_W{1'b0}};
      release_lead_q <= {WTS_TAS_TIME_W{1'b0}};
    end else begin
      hold_wrap_q <= {{PAD_W{1'b0}}, hold_advance} - {1'b0, WTS_TAS_NS_PER_SEC};
      release_wrap_q <= {{PAD_W{1'b0}}, release_advance} - {1'b0, WTS_TAS_NS_PER_SEC};
      hold_lead_q <= hold_wrapped[NS_W] ? {early_sec, hold_plain} :
          {early_sec + 1'b1, hold_wrapped[NS_W-1:0]};
      release_lead_q <= release_wrapped[NS_W] ? {early_sec, release_plain} :
          {early_sec + 1'b1, release_wrapped[NS_W-1:0]};
    end
  end

  // Run the list on the advanced lead times, so its actions come at t minus the advance
  wts_tas_gen u_hold_gen (
      .clk(clk),
      .rst_n(rst_n),
      .lead_time(hold_lead_q),
      .flush(flush),
      .change_arm(change_arm),
      .change_time(change_time),
      .change_skip(change_skip),
      .change_bank(change_bank),
      .change_len(change_len),
      .change_cycle(change_cycle),
      .ram_rd_grant(hold_grant),
      .ram_rd_req(hold_rd_req),
      .ram_rd_addr(hold_rd_addr),
      .ram_rd_data(ram_rd_data),
      .pop_valid(hold_pop_valid),
      .pop_gates(hold_pop_gates),
      .pop_change(hold_pop_change),
      .hold_set(hold_set),
      .hold_set_time(hold_set_time),
      .hold_clear(hold_clear),
      .hold_clear_time(hold_clear_time),
      .next_valid(hold_next_valid),
      .next_ns(hold_next_ns),
      .next_gates(hold_next_gates)
  );

  wts_tas_gen u_release_gen (
      .clk(clk),
      .rst_n(rst_n),
      .lead_time(release_lead_q),
      .flush(flush),
      .change_arm(change_arm),
      .change_time(change_time),
      .change_skip(change_skip),
      .change_bank(change_bank),
      .change_len(change_len),
      .change_cycle(change_cycle),
      .ram_rd_grant(release_grant),
      .ram_rd_req(release_rd_req),
      .ram_rd_addr(release_rd_addr),
      .ram_rd_data(ram_rd_data),
      .pop_valid(release_pop_valid),
      .pop_gates(release_pop_gates),
      .pop_change(release_pop_change),
      .hold_set(release_set),
      .hold_set_time(release_set_time),
      .hold_clear(release_clear),
      .hold_clear_time(release_clear_time),
      .next_valid(release_next_valid),
      .next_ns(release_next_ns),
      .next_gates(release_next_gates)
  );

  // Take the later entry when a hold and a release come in one cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_level_q <= 1'b0;
    end else if (!admin_enable) begin
      hold_level_q <= 1'b0;
    end else if (hold_set && release_clear) begin
      hold_level_q <= (hold_set_time > release_clear_time);
    end else if (hold_set || release_clear) begin
      hold_level_q <= hold_set;
    end
  end

  assign hold_level = hold_level_q;

endmodule

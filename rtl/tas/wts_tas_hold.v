// Hold and release timing of one port

module wts_tas_hold (
    clk,
    rst_n,
    lead_off,
    admin_enable,
    flush,
    change_arm,
    change_time,
    change_skip,
    change_bank,
    change_len,
    change_cycle,
    restart,
    run_len,
    run_cycle,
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

  localparam integer OFF_W = WTS_TAS_OFF_W;
  localparam integer PAD_W = OFF_W - WTS_TAS_ADVANCE_W;

  input wire clk;
  input wire rst_n;
  input wire [OFF_W-1:0] lead_off;
  input wire admin_enable;
  input wire flush;
  input wire change_arm;
  input wire [OFF_W-1:0] change_time;
  input wire [OFF_W-1:0] change_skip;
  input wire change_bank;
  input wire [WTS_TAS_LIST_LEN_W-1:0] change_len;
  input wire [WTS_TAS_INTERVAL_W-1:0] change_cycle;
  input wire restart;
  input wire [WTS_TAS_LIST_LEN_W-1:0] run_len;
  input wire [WTS_TAS_INTERVAL_W-1:0] run_cycle;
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

  // Lead times moved ahead by the advances. They run one cycle behind the
  // lead time, which the shorter hold delay of wts_tas_gcl makes up.
  reg [OFF_W-1:0] hold_lead_q;
  reg [OFF_W-1:0] release_lead_q;
  reg hold_level_q;

  wire hold_set;
  wire [WTS_TAS_CLOSE_W-1:0] hold_set_time;
  wire release_clear;
  wire [WTS_TAS_CLOSE_W-1:0] release_clear_time;

  // Each run serves one kind of action, so the rest of its outputs stay unused
  /* verilator lint_off UNUSEDSIGNAL */
  wire hold_pop_valid;
  wire [WTS_NUM_TC-1:0] hold_pop_gates;
  wire hold_pop_change;
  wire hold_clear;
  wire [WTS_TAS_CLOSE_W-1:0] hold_clear_time;
  wire hold_next_valid;
  wire [WTS_TAS_NS_W-1:0] hold_next_ns;
  wire [WTS_NUM_TC-1:0] hold_next_gates;
  wire release_pop_valid;
  wire [WTS_NUM_TC-1:0] release_pop_gates;
  wire release_pop_change;
  wire release_set;
  wire [WTS_TAS_CLOSE_W-1:0] release_set_time;
  wire release_next_valid;
  wire [WTS_TAS_NS_W-1:0] release_next_ns;
  wire [WTS_NUM_TC-1:0] release_next_gates;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_lead_q <= {OFF_W{1'b0}};
      release_lead_q <= {OFF_W{1'b0}};
    end else begin
      hold_lead_q <= lead_off + {{PAD_W{1'b0}}, hold_advance};
      release_lead_q <= lead_off + {{PAD_W{1'b0}}, release_advance};
    end
  end

  // Run the list on the advanced lead times, so its actions come at t minus the advance
  wts_tas_gen #(
      .GATE_OUTPUTS(0),
      .HOLD_ACTIONS(1),
      .RELEASE_ACTIONS(0)
  ) u_hold_gen (
      .clk(clk),
      .rst_n(rst_n),
      .lead_off(hold_lead_q),
      .flush(flush),
      .change_arm(change_arm),
      .change_time(change_time),
      .change_skip(change_skip),
      .change_bank(change_bank),
      .change_len(change_len),
      .change_cycle(change_cycle),
      .restart(restart),
      .run_len(run_len),
      .run_cycle(run_cycle),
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

  wts_tas_gen #(
      .GATE_OUTPUTS(0),
      .HOLD_ACTIONS(0),
      .RELEASE_ACTIONS(1)
  ) u_release_gen (
      .clk(clk),
      .rst_n(rst_n),
      .lead_off(release_lead_q),
      .flush(flush),
      .change_arm(change_arm),
      .change_time(change_time),
      .change_skip(change_skip),
      .change_bank(change_bank),
      .change_len(change_len),
      .change_cycle(change_cycle),
      .restart(restart),
      .run_len(run_len),
      .run_cycle(run_cycle),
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

  // Take the later entry when a hold and a release come in one cycle. Both
  // entries lie within the longest advance of the lead time, so the low bits
  // of their offsets order them.
  wire [WTS_TAS_CLOSE_W-1:0] hold_minus_release = release_clear_time - hold_set_time;
  wire hold_later = hold_minus_release[WTS_TAS_CLOSE_W-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_level_q <= 1'b0;
    end else if (!admin_enable) begin
      hold_level_q <= 1'b0;
    end else if (hold_set && release_clear) begin
      hold_level_q <= hold_later;
    end else if (hold_set || release_clear) begin
      hold_level_q <= hold_set;
    end
  end

  assign hold_level = hold_level_q;

endmodule

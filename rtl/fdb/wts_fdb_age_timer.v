// Aging sweep timer

module wts_fdb_age_timer (
    clk,
    rst_n,
    enable,
    aging_time,
    visit_taken,
    visit_owed
);

  `include "wts_defs.vh"
  `include "wts_fdb.vh"

  localparam integer TIME_W = 32;
  localparam integer PRESCALE_LAST_INT = WTS_FDB_AGE_PRESCALE - 1;
  localparam [WTS_FDB_AGE_PRESCALE_W-1:0] PRESCALE_LAST =
      PRESCALE_LAST_INT[WTS_FDB_AGE_PRESCALE_W-1:0];
  localparam [WTS_FDB_AGE_OWED_W-1:0] OWED_CEILING = {WTS_FDB_AGE_OWED_W{1'b1}} - 1'b1;
  localparam [WTS_FDB_AGE_OWED_W-1:0] VISITS_PER_TICK =
      WTS_FDB_AGE_SETS_PER_TICK[WTS_FDB_AGE_OWED_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire enable;
  input wire [TIME_W-1:0] aging_time;
  input wire visit_taken;
  output wire visit_owed;

  reg [WTS_FDB_AGE_PRESCALE_W-1:0] prescale_count;
  reg [TIME_W-1:0] unit_count;
  reg [TIME_W-1:0] unit_last;
  reg running;
  reg [WTS_FDB_AGE_OWED_W-1:0] owed;

  wire unit_tick = running && (prescale_count == PRESCALE_LAST);
  wire sweep_tick = unit_tick && (unit_count >= unit_last);

  assign visit_owed = (owed != {WTS_FDB_AGE_OWED_W{1'b0}});

  // Register the period so the compare starts from a flop
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unit_last <= {TIME_W{1'b0}};
      running   <= 1'b0;
    end else begin
      unit_last <= aging_time - 1'b1;
      running   <= enable && (aging_time != {TIME_W{1'b0}});
    end
  end

  // Count cycles and units
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prescale_count <= {WTS_FDB_AGE_PRESCALE_W{1'b0}};
      unit_count <= {TIME_W{1'b0}};
    end else if (!running) begin
      prescale_count <= {WTS_FDB_AGE_PRESCALE_W{1'b0}};
      unit_count <= {TIME_W{1'b0}};
    end else begin
      prescale_count <= unit_tick ? {WTS_FDB_AGE_PRESCALE_W{1'b0}} : prescale_count + 1'b1;
      if (sweep_tick) begin
        unit_count <= {TIME_W{1'b0}};
      end else if (unit_tick) begin
        unit_count <= unit_count + 1'b1;
      end
    end
  end

  // Keep the visits owed, saturating
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed <= {WTS_FDB_AGE_OWED_W{1'b0}};
    end else if (!running) begin
      owed <= {WTS_FDB_AGE_OWED_W{1'b0}};
    end else if (sweep_tick && owed < OWED_CEILING) begin
      owed <= owed + VISITS_PER_TICK - {{(WTS_FDB_AGE_OWED_W - 1) {1'b0}}, visit_taken};
    end else if (visit_taken) begin
      owed <= owed - 1'b1;
    end
  end

endmodule

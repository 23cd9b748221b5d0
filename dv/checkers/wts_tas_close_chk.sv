// Announced close checker of one gate list

module wts_tas_close_chk (
    input logic clk,
    input logic rst_n,
    input logic [77:0] guard_time,
    input logic [7:0] gate_state,
    input logic hold_now,
    input logic admin_enable,
    input logic change_start,
    input logic step_now,
    input logic close_valid,
    input logic [8*78-1:0] close_time
);

  // A report of cycle k serves the decision of cycle k + 4, whose time is guard_time of cycle k
  localparam int DECIDE = 4;

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic [DECIDE-1:0] valid_line;
  logic [77:0] report_line[DECIDE][8];
  logic [77:0] now_line[DECIDE];
  logic [77:0] latest[8];
  logic [7:0] have;
  logic [7:0] gate_prev;

  // Reports made before a change request, a step or a disable may be overtaken by it
  wire drop = change_start || step_now || !admin_enable || hold_now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_line <= '0;
      have <= '0;
      gate_prev <= '1;
    end else begin
      valid_line <= drop ? '0 : {valid_line[DECIDE-2:0], close_valid};
      gate_prev <= gate_state;
      for (int tc = 0; tc < 8; tc++) begin
        if (drop || (gate_prev[tc] && !gate_state[tc])) begin
          have[tc] <= 1'b0;
        end else if (valid_line[DECIDE-1] && gate_state[tc]) begin
          have[tc] <= 1'b1;
          if (!have[tc] || report_line[DECIDE-1][tc] > latest[tc])
            latest[tc] <= report_line[DECIDE-1][tc];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    now_line[0] <= guard_time;
    for (int tc = 0; tc < 8; tc++) report_line[0][tc] <= close_time[tc*78+:78];
    for (int d = 1; d < DECIDE; d++) begin
      now_line[d] <= now_line[d-1];
      report_line[d] <= report_line[d-1];
    end
  end

  genvar c;
  generate
    for (c = 0; c < 8; c = c + 1) begin : g_class
      // Every report made while the gate was open lies at or before the close
      a_close_announced :
      assert property (gate_prev[c] && !gate_state[c] && !drop && have[c] |->
                       latest[c] <= now_line[DECIDE-1])
      else $error("wts_tas_gcl: class %0d closed at %0h after a reported close of %0h", c,
                  now_line[DECIDE-1], latest[c]);

      c_close_announced :
      cover property (gate_prev[c] && !gate_state[c] && !drop && have[c]);
    end
  endgenerate

endmodule

bind wts_tas_gcl wts_tas_close_chk u_wts_tas_close_chk (
    .clk(clk),
    .rst_n(rst_n),
    .guard_time(guard_time),
    .gate_state(gate_state),
    .hold_now(hold_now),
    .admin_enable(admin_enable),
    .change_start(change_start),
    .step_now(step_now),
    .close_valid(close_valid),
    .close_time(close_time)
);

// Announced close checker of one gate list

module wts_tas_close_chk (
    input logic clk,
    input logic rst_n,
    input logic [35:0] guard_off,
    input logic [35:0] lead_off,
    input logic [7:0] track_fresh,
    input logic [7:0] gate_state,
    input logic hold_now,
    input logic admin_enable,
    input logic change_start,
    input logic step_now,
    input logic close_valid,
    input logic [8*20-1:0] close_report,
    input logic [2:0] pop_count,
    input logic [1:0] slot_head,
    input logic [4*36-1:0] slot_time,
    input logic [4*8-1:0] slot_gates,
    input logic track_write_back,
    input logic [3:0] track_ctx,
    input logic [7:0] track_gates,
    input logic [8:0] track_open,
    input logic [8:0] track_pending,
    input logic [8*18-1:0] track_close
);

  // A report of cycle k serves the decision of cycle k + 4, whose time is the
  // guard offset of cycle k. Offsets compare through the sign of their
  // difference.
  localparam int DECIDE = 4;
  localparam logic [35:0] HORIZON = 36'd65536;

  function automatic bit earlier(input logic [35:0] first, input logic [35:0] second);
    logic [35:0] difference = first - second;
    return difference[35];
  endfunction

  // Full offset of a close given by its low bits, near a reference offset
  function automatic logic [35:0] widen(input logic [17:0] low, input logic [35:0] near);
    logic [17:0] difference = low - near[17:0];
    return near + {{18{difference[17]}}, difference};
  endfunction

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic [DECIDE-1:0] valid_line;
  logic [35:0] report_line[DECIDE][8];
  logic [7:0] claim_line[DECIDE];
  logic [35:0] now_line[DECIDE];
  logic [35:0] latest[8];
  logic [7:0] have;
  logic [7:0] gate_prev;
  logic [35:0] report_ref[8];

  // A report says the close lies at its offset, at or beyond the horizon of
  // the lead time it was made with, or in the past, which claims nothing
  logic [35:0] claim[8];
  logic [7:0] claims;

  always_ff @(posedge clk) begin
    for (int tc = 0; tc < 8; tc++) if (track_fresh[tc]) report_ref[tc] <= lead_off;
  end

  always_comb begin
    for (int tc = 0; tc < 8; tc++) begin
      automatic logic [19:0] report = close_report[tc*20+:20];
      claims[tc] = !report[18];
      claim[tc] = report[19] ? report_ref[tc] + HORIZON : widen(report[17:0], report_ref[tc]);
    end
  end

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
        end else if (valid_line[DECIDE-1] && gate_state[tc] && claim_line[DECIDE-1][tc]) begin
          have[tc] <= 1'b1;
          if (!have[tc] || earlier(latest[tc], report_line[DECIDE-1][tc]))
            latest[tc] <= report_line[DECIDE-1][tc];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    now_line[0] <= guard_off;
    claim_line[0] <= claims;
    for (int tc = 0; tc < 8; tc++) report_line[0][tc] <= claim[tc];
    for (int d = 1; d < DECIDE; d++) begin
      now_line[d] <= now_line[d-1];
      claim_line[d] <= claim_line[d-1];
      report_line[d] <= report_line[d-1];
    end
  end

  // Times at which a popped event left each class closed, newest last
  localparam int RING = 64;
  logic [35:0] closed_pop[8][RING];
  int closed_fill[8];
  int closed_next[8];
  logic [35:0] ring_floor[8];
  logic [7:0] floor_valid;
  logic [35:0] last_pop;
  logic pop_seen;

  // Held closes that the tracker found by reading, and those let go but not yet matched
  logic [7:0] found_read;
  logic [7:0] pending_prev;
  logic dropped_prev;
  logic [7:0] verify;
  logic [35:0] verify_time[8];
  logic [7:0] exact_fail;

  wire list_flush = step_now || !admin_enable;

  // Record the popped events in schedule order
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n || list_flush) begin
      for (int tc = 0; tc < 8; tc++) begin
        closed_fill[tc] = 0;
        closed_next[tc] = 0;
      end
      floor_valid = '0;
      pop_seen = 1'b0;
    end else begin
      for (int k = 0; k < int'(pop_count); k++) begin
        automatic int slot = (int'(slot_head) + k) % 4;
        automatic logic [35:0] at = slot_time[slot*36+:36];
        last_pop = at;
        pop_seen = 1'b1;
        for (int tc = 0; tc < 8; tc++) begin
          if (!slot_gates[slot*8+tc]) begin
            if (closed_fill[tc] == RING) begin
              ring_floor[tc] = closed_pop[tc][closed_next[tc]];
              floor_valid[tc] = 1'b1;
            end
            closed_pop[tc][closed_next[tc]] = at;
            closed_next[tc] = (closed_next[tc] + 1) % RING;
            if (closed_fill[tc] < RING) closed_fill[tc]++;
          end
        end
      end
    end
  end

  // Match every held close that the tracker let go with a popped closing event
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      found_read = '0;
      pending_prev = '0;
      dropped_prev = 1'b0;
      verify = '0;
      exact_fail = '0;
    end else begin
      exact_fail = '0;
      for (int tc = 0; tc < 8; tc++) begin
        if (pending_prev[tc] && !track_pending[tc] && !dropped_prev && found_read[tc]) begin
          verify[tc] = 1'b1;
          verify_time[tc] = widen(track_close[tc*18+:18], guard_off);
        end
        if (verify[tc]) begin
          automatic bit matched = 0;
          for (int i = 0; i < closed_fill[tc]; i++)
            if (closed_pop[tc][i] == verify_time[tc]) matched = 1;
          if (matched || (floor_valid[tc] && !earlier(ring_floor[tc], verify_time[tc]))) begin
            verify[tc] = 1'b0;
          end else if (pop_seen && earlier(verify_time[tc], last_pop)) begin
            exact_fail[tc] = 1'b1;
            verify[tc] = 1'b0;
          end
        end
      end
      if (step_now || !admin_enable || change_start) begin
        found_read = '0;
        verify = '0;
      end else if (track_write_back && track_ctx < 4'd8 && track_open[track_ctx] &&
                   !track_gates[track_ctx[2:0]]) begin
        found_read[track_ctx[2:0]] = 1'b1;
      end
      pending_prev = track_pending[7:0];
      dropped_prev = step_now || !admin_enable || change_start;
    end
  end

  genvar c;
  generate
    for (c = 0; c < 8; c = c + 1) begin : g_class
      // A held close is the time of an event that closes the class
      a_held_close_exact :
      assert property (!exact_fail[c])
      else $error("wts_tas_gcl: class %0d held a close at %0h that no event applied",
                  c, verify_time[c]);

      // Every report made while the gate was open lies at or before the close
      a_close_announced :
      assert property (gate_prev[c] && !gate_state[c] && !drop && have[c] |->
                       !earlier(now_line[DECIDE-1], latest[c]))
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
    .guard_off(guard_off),
    .lead_off(lead_off),
    .track_fresh(u_track.fresh[7:0]),
    .gate_state(gate_state),
    .hold_now(hold_now),
    .admin_enable(admin_enable),
    .change_start(change_start),
    .step_now(step_now),
    .close_valid(close_valid),
    .close_report(close_report),
    .pop_count(u_gen.pop_count),
    .slot_head(u_gen.slot_head_q),
    .slot_time({
      u_gen.slot_time_q[3], u_gen.slot_time_q[2], u_gen.slot_time_q[1], u_gen.slot_time_q[0]
    }),
    .slot_gates({
      u_gen.g_gates.slot_gates_q[3],
      u_gen.g_gates.slot_gates_q[2],
      u_gen.g_gates.slot_gates_q[1],
      u_gen.g_gates.slot_gates_q[0]
    }),
    .track_write_back(u_track.write_back),
    .track_ctx(u_track.s3_ctx_q),
    .track_gates(u_track.s3_gates_q),
    .track_open(u_track.ctx_open_q),
    .track_pending(u_track.ctx_pending_q),
    .track_close({
      u_track.ctx_close_q[7],
      u_track.ctx_close_q[6],
      u_track.ctx_close_q[5],
      u_track.ctx_close_q[4],
      u_track.ctx_close_q[3],
      u_track.ctx_close_q[2],
      u_track.ctx_close_q[1],
      u_track.ctx_close_q[0]
    })
);

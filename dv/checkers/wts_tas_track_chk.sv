// Next close tracker checker

module wts_tas_track_chk (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic restart,
    input logic change_arm,
    input logic [35:0] now_off,
    input logic [35:0] lead_off,
    input logic issue,
    input logic [3:0] pick,
    input logic [35:0] pick_time,
    input logic barrier_q,
    input logic [35:0] barrier_off_q,
    input logic [2:0] settle_q,
    input logic [8:0] ctx_busy_q,
    input logic [8:0] ctx_pending_q,
    input logic [8:0] ctx_open_q,
    input logic [8:0] fresh,
    input logic [8*18-1:0] class_close,
    input logic [8*20-1:0] close_report,
    input logic close_valid
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Reads
  a_one_read_per_context :
  assert property (issue |-> !ctx_busy_q[pick])
  else $error("wts_tas_track: context %0d read while its last read was in flight", pick);

  // Offsets compare through the sign of their difference
  wire [35:0] barrier_difference = pick_time - barrier_off_q;

  a_no_read_past_barrier :
  assert property (issue && barrier_q && settle_q == 3'd0 |-> barrier_difference[35])
  else $error("wts_tas_track: read at %0h past the barrier %0h before the change was known",
              pick_time, barrier_off_q);

  a_no_report_while_settling :
  assert property (settle_q != 3'd0 |=> !close_valid)
  else $error("wts_tas_track: closes reported before the compares settled");

  // Contexts whose next report may lie earlier: after a flush, restart or arm
  logic [7:0] rebased;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rebased <= '1;
    end else if (flush || restart || change_arm) begin
      rebased <= '1;
    end else begin
      rebased <= rebased & ~fresh[7:0];
    end
  end

  genvar c;
  generate
    for (c = 0; c < 8; c = c + 1) begin : g_class
      wire [17:0] close_of = class_close[c*18+:18];
      wire [19:0] report_of = close_report[c*20+:20];
      logic [17:0] close_prev;
      logic [35:0] report_full;
      logic [35:0] report_prev;
      logic report_exact;
      logic exact_prev;
      logic [35:0] now_prev;
      logic [35:0] now_prev2;
      logic [35:0] report_ref;
      logic pending_prev;
      logic valid_prev;
      logic rebased_prev;
      logic dropped_prev;

      // Reports without a flag give the close by its low bits near the lead
      // time they were made with
      logic [17:0] report_low_difference;
      logic [35:0] report_move;
      logic [17:0] passed_difference;
      assign report_low_difference = report_of[17:0] - report_ref[17:0];
      assign report_full = report_ref + {{18{report_low_difference[17]}}, report_low_difference};
      assign report_exact = !report_of[18] && !report_of[19];
      assign report_move = report_full - report_prev;
      assign passed_difference = now_prev2[17:0] - close_prev;

      always_ff @(posedge clk) begin
        if (fresh[c]) report_ref <= lead_off;
        close_prev <= close_of;
        report_prev <= report_full;
        exact_prev <= report_exact;
        now_prev <= now_off;
        now_prev2 <= now_prev;
        pending_prev <= ctx_pending_q[c];
        valid_prev <= close_valid;
        rebased_prev <= rebased[c];
        dropped_prev <= flush || restart;
      end

      // A held close goes only once the distributed time has passed it. The
      // pass compare is registered, so the time is the one of the cycle before.
      a_close_held_until_passed :
      assert property (pending_prev && !ctx_pending_q[c] && !dropped_prev |->
                       !passed_difference[17])
      else $error("wts_tas_track: class %0d let its close go before the time passed it", c);

      // Reading further only adds knowledge, so a report only moves later
      a_report_only_later :
      assert property (close_valid && valid_prev && report_exact && exact_prev &&
                       report_move[35] |-> rebased_prev)
      else $error("wts_tas_track: class %0d report moved from %0h back to %0h", c, report_prev,
                  report_full);

      c_close_found :
      cover property (ctx_pending_q[c] && !ctx_open_q[c] && fresh[c]);
      c_open_after_found :
      cover property (ctx_pending_q[c] && ctx_open_q[c] && fresh[c]);
    end
  endgenerate

  c_barrier_wait :
  cover property (barrier_q && settle_q == 3'd0 && close_valid);

endmodule

bind wts_tas_track wts_tas_track_chk u_wts_tas_track_chk (
    .clk(clk),
    .rst_n(rst_n),
    .flush(flush),
    .restart(restart),
    .change_arm(change_arm),
    .now_off(now_off),
    .lead_off(lead_off),
    .issue(issue),
    .pick(pick),
    .pick_time(pick_time),
    .barrier_q(barrier_q),
    .barrier_off_q(barrier_off_q),
    .settle_q(settle_q),
    .ctx_busy_q(ctx_busy_q),
    .ctx_pending_q(ctx_pending_q),
    .ctx_open_q(ctx_open_q),
    .fresh(fresh),
    .class_close({
      ctx_close_q[7],
      ctx_close_q[6],
      ctx_close_q[5],
      ctx_close_q[4],
      ctx_close_q[3],
      ctx_close_q[2],
      ctx_close_q[1],
      ctx_close_q[0]
    }),
    .close_report(close_report),
    .close_valid(close_valid)
);

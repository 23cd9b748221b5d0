// Next close tracker checker

module wts_tas_track_chk (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic restart,
    input logic change_arm,
    input logic [77:0] now_time,
    input logic issue,
    input logic [3:0] pick,
    input logic [77:0] pick_time,
    input logic barrier_q,
    input logic [77:0] barrier_time_q,
    input logic [2:0] settle_q,
    input logic [8:0] ctx_busy_q,
    input logic [8:0] ctx_pending_q,
    input logic [8:0] ctx_open_q,
    input logic [8:0] fresh,
    input logic [8*78-1:0] class_close,
    input logic [8*78-1:0] close_time,
    input logic close_valid
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Reads
  a_one_read_per_context :
  assert property (issue |-> !ctx_busy_q[pick])
  else $error("wts_tas_track: context %0d read while its last read was in flight", pick);

  a_no_read_past_barrier :
  assert property (issue && barrier_q && settle_q == 3'd0 |-> pick_time < barrier_time_q)
  else $error("wts_tas_track: read at %0h past the barrier %0h before the change was known",
              pick_time, barrier_time_q);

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
      wire [77:0] close_of = class_close[c*78+:78];
      wire [77:0] report_of = close_time[c*78+:78];
      logic [77:0] close_prev;
      logic [77:0] report_prev;
      logic [77:0] now_prev;
      logic pending_prev;
      logic valid_prev;
      logic rebased_prev;
      logic dropped_prev;

      always_ff @(posedge clk) begin
        close_prev <= close_of;
        report_prev <= report_of;
        now_prev <= now_time;
        pending_prev <= ctx_pending_q[c];
        valid_prev <= close_valid;
        rebased_prev <= rebased[c];
        dropped_prev <= flush || restart;
      end

      // A held close goes only once the distributed time has passed it. The
      // pass compare is registered, so the time is the one of the cycle before.
      a_close_held_until_passed :
      assert property (pending_prev && !ctx_pending_q[c] && !dropped_prev |->
                       $past(now_prev) >= close_prev)
      else $error("wts_tas_track: class %0d let its close go before the time passed it", c);

      // Reading further only adds knowledge, so a report only moves later
      a_report_only_later :
      assert property (close_valid && valid_prev && report_of < report_prev |-> rebased_prev)
      else $error("wts_tas_track: class %0d report moved from %0h back to %0h", c, report_prev,
                  report_of);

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
    .now_time(now_time),
    .issue(issue),
    .pick(pick),
    .pick_time(pick_time),
    .barrier_q(barrier_q),
    .barrier_time_q(barrier_time_q),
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
    .close_time(close_time),
    .close_valid(close_valid)
);

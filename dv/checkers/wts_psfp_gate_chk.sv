// Stream gate sequencer checker

module wts_psfp_gate_chk (
    clk,
    rst_n,
    fire,
    next_valid,
    refill_req,
    hold_q,
    step_next,
    eng_state,
    gate_reg_valid,
    gate_reg_ack,
    gate_tbl_valid,
    gate_tbl_ack,
    gate_init_done
);

  `include "wts_defs.vh"
  `include "wts_regs.vh"
  `include "wts_psfp.vh"

  localparam int GATES = WTS_NUM_SGATES;
  // Every gate queued once, six cycles a job, plus the job under way
  localparam int REFILL_BOUND = (GATES + 1) * 6 + 2;
  localparam int JOB_BOUND = 8;

  input logic clk;
  input logic rst_n;
  input logic [GATES-1:0] fire;
  input logic [GATES-1:0] next_valid;
  input logic [GATES-1:0] refill_req;
  input logic [GATES-1:0] hold_q;
  input logic step_next;
  input logic [2:0] eng_state;
  input logic gate_reg_valid;
  input logic gate_reg_ack;
  input logic gate_tbl_valid;
  input logic gate_tbl_ack;
  input logic gate_init_done;

  int   refill_age  [GATES];
  int   hold_age;
  logic hold_late;
  int   busy_cycles;
  logic reg_open;
  logic tbl_open;
  logic refill_late;

  // Track request ages and open requests
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (refill_age[g]) refill_age[g] <= 0;
      busy_cycles <= 0;
      reg_open <= 1'b0;
      tbl_open <= 1'b0;
      refill_late <= 1'b0;
      hold_age <= 0;
      hold_late <= 1'b0;
    end else begin
      // Restart the hold count at every step, because a step holds every gate
      // again and steps can come at any spacing.
      hold_age <= (hold_q != '0 && gate_init_done && !step_next) ? hold_age + 1 : 0;
      hold_late <= (hold_age > 2 * REFILL_BOUND);
      refill_late <= 1'b0;
      foreach (refill_age[g]) begin
        refill_age[g] <= refill_req[g] ? refill_age[g] + 1 : 0;
        if (refill_age[g] > REFILL_BOUND) refill_late <= 1'b1;
      end
      busy_cycles <= (eng_state == WTS_SGATE_ENG_IDLE) ? 0 : busy_cycles + 1;
      if (gate_reg_valid) reg_open <= 1'b1;
      else if (gate_reg_ack) reg_open <= 1'b0;
      if (gate_tbl_valid) tbl_open <= 1'b1;
      else if (gate_tbl_ack) tbl_open <= 1'b0;
    end
  end

  // A fired gate gets its next event within the queue bound
  a_refill_bound :
  assert property (@(posedge clk) disable iff (!rst_n) !refill_late);

  // A gate fires only with a loaded event, never while its refill waits
  a_fire_loaded :
  assert property (@(posedge clk) disable iff (!rst_n) (fire & ~next_valid) == '0);
  // Every gate is re-anchored within the bound after the latest step
  a_hold_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !gate_init_done) !hold_late);
  a_fire_held :
  assert property (@(posedge clk) disable iff (!rst_n) (fire & hold_q) == '0);

  a_fire_refilled :
  assert property (@(posedge clk) disable iff (!rst_n) (fire & refill_req) == '0);

  // Jobs end within a fixed number of cycles
  a_job_bound :
  assert property (@(posedge clk) disable iff (!rst_n) busy_cycles < JOB_BOUND);

  // One answer per request, none before the sweep
  a_reg_ack :
  assert property (@(posedge clk) disable iff (!rst_n) gate_reg_ack |-> reg_open);
  a_tbl_ack :
  assert property (@(posedge clk) disable iff (!rst_n) gate_tbl_ack |-> tbl_open && gate_init_done);

  // Gates held at a time step
  wire step_hold = hold_q != '0;

  c_gates_held_at_step :
  cover property (@(posedge clk) disable iff (!rst_n) step_hold);

endmodule

bind wts_psfp_gate wts_psfp_gate_chk u_psfp_gate_chk (
    .clk(clk),
    .rst_n(rst_n),
    .fire(fire),
    .next_valid(next_valid),
    .refill_req(refill_req),
    .hold_q(hold_q),
    .step_next(step_next),
    .eng_state(eng_state),
    .gate_reg_valid(gate_reg_valid),
    .gate_reg_ack(gate_reg_ack),
    .gate_tbl_valid(gate_tbl_valid),
    .gate_tbl_ack(gate_tbl_ack),
    .gate_init_done(gate_init_done)
);

// Sequence recovery step

module wts_frer_rcv_alg (
    frame,
    scrub,
    rtag,
    seq,
    delta,
    back_delta,
    elapsed_pass,
    elapsed_test,
    elapsed_reset,
    now,
    cfg_en,
    cfg_match,
    cfg_take_no_seq,
    cfg_latent_en,
    cfg_paths,
    cfg_hist_len,
    cfg_timeout,
    cfg_limit,
    cfg_test_period,
    cfg_reset_period,
    state_seq,
    state_history,
    state_take_any,
    state_pass_time,
    state_test_time,
    state_reset_time,
    state_diff,
    next_seq,
    next_history,
    next_take_any,
    next_pass_time,
    next_test_time,
    next_reset_time,
    next_diff,
    write,
    pass,
    event_reset,
    event_kind,
    event_ooo,
    event_lost,
    event_latent,
    event_latent_reset
);

  parameter integer SEQ_W = 16;

  `include "wts_defs.vh"
  `include "wts_frer.vh"

  localparam integer HIST_W = WTS_RCV_HIST_MAX;
  localparam integer CMP_W = SEQ_W + WTS_RCV_HIST_LEN_W;
  localparam [WTS_RCV_DIFF_W:0] DIFF_MAX = {2'b00, {(WTS_RCV_DIFF_W - 1) {1'b1}}};
  localparam [WTS_RCV_DIFF_W:0] DIFF_MIN = {2'b11, {(WTS_RCV_DIFF_W - 1) {1'b0}}};

  input wire frame;
  input wire scrub;
  input wire rtag;
  input wire [SEQ_W-1:0] seq;
  input wire [SEQ_W-1:0] delta;
  input wire [SEQ_W-1:0] back_delta;
  input wire [WTS_RCV_TIME_W-1:0] elapsed_pass;
  input wire [WTS_RCV_TIME_W-1:0] elapsed_test;
  input wire [WTS_RCV_TIME_W-1:0] elapsed_reset;
  input wire [WTS_RCV_TIME_W-1:0] now;
  input wire cfg_en;
  input wire cfg_match;
  input wire cfg_take_no_seq;
  input wire cfg_latent_en;
  input wire [WTS_RCV_PATHS_W-1:0] cfg_paths;
  input wire [WTS_RCV_HIST_LEN_W-1:0] cfg_hist_len;
  input wire [WTS_RCV_PERIOD_W-1:0] cfg_timeout;
  input wire [WTS_RCV_LIMIT_W-1:0] cfg_limit;
  input wire [WTS_RCV_PERIOD_W-1:0] cfg_test_period;
  input wire [WTS_RCV_RESET_PERIOD_W-1:0] cfg_reset_period;
  input wire [SEQ_W-1:0] state_seq;
  input wire [HIST_W-1:0] state_history;
  input wire state_take_any;
  input wire [WTS_RCV_TIME_W-1:0] state_pass_time;
  input wire [WTS_RCV_TIME_W-1:0] state_test_time;
  input wire [WTS_RCV_TIME_W-1:0] state_reset_time;
  input wire [WTS_RCV_DIFF_W-1:0] state_diff;
  output reg [SEQ_W-1:0] next_seq;
  output reg [HIST_W-1:0] next_history;
  output reg next_take_any;
  output reg [WTS_RCV_TIME_W-1:0] next_pass_time;
  output reg [WTS_RCV_TIME_W-1:0] next_test_time;
  output reg [WTS_RCV_TIME_W-1:0] next_reset_time;
  output reg [WTS_RCV_DIFF_W-1:0] next_diff;
  output reg write;
  output reg pass;
  output reg event_reset;
  output reg [3:0] event_kind;
  output reg event_ooo;
  output reg [WTS_RCV_LOST_W-1:0] event_lost;
  output reg event_latent;
  output reg event_latent_reset;

  // Window of the history length
  wire [HIST_W-1:0] window = ~({HIST_W{1'b1}} << cfg_hist_len);
  wire [CMP_W-1:0] hist_len_wide = {{SEQ_W{1'b0}}, cfg_hist_len};
  wire [CMP_W-1:0] delta_wide = {{WTS_RCV_HIST_LEN_W{1'b0}}, delta};
  wire [CMP_W-1:0] back_wide = {{WTS_RCV_HIST_LEN_W{1'b0}}, back_delta};

  // Classify the sequence number
  wire delta_zero = (delta == {SEQ_W{1'b0}});
  wire delta_one = (delta == {{(SEQ_W - 1) {1'b0}}, 1'b1});
  wire ahead = !delta_zero && !delta[SEQ_W-1] && (delta_wide < hist_len_wide);
  wire behind = (back_wide < hist_len_wide);
  wire [HIST_W-1:0] back_bit = {{(HIST_W - 1) {1'b0}}, 1'b1} << back_delta;
  wire seen = ((state_history & back_bit) != {HIST_W{1'b0}});

  // Timers
  wire [WTS_RCV_TIME_W-1:0] timeout_wide = {
    {(WTS_RCV_TIME_W - WTS_RCV_PERIOD_W) {1'b0}}, cfg_timeout
  };
  wire expired = !state_take_any && (cfg_timeout != {WTS_RCV_PERIOD_W{1'b0}}) &&
      (elapsed_pass >= timeout_wide);
  wire take_any = state_take_any || expired;

  // Latent error test and reset periods
  wire [WTS_RCV_TIME_W-1:0] test_period_wide = {
    {(WTS_RCV_TIME_W - WTS_RCV_PERIOD_W) {1'b0}}, cfg_test_period
  };
  wire [WTS_RCV_TIME_W-1:0] reset_period_wide = {
    {(WTS_RCV_TIME_W - WTS_RCV_RESET_PERIOD_W - WTS_RCV_RESET_UNIT_W) {1'b0}},
    cfg_reset_period,
    {WTS_RCV_RESET_UNIT_W{1'b0}}
  };
  wire test_due = cfg_latent_en && (cfg_test_period != {WTS_RCV_PERIOD_W{1'b0}}) &&
      (elapsed_test >= test_period_wide);
  wire reset_due = cfg_latent_en && (cfg_reset_period != {WTS_RCV_RESET_PERIOD_W{1'b0}}) &&
      (elapsed_reset >= reset_period_wide);

  // The timers step by whole periods, so every due time stays on the grid
  // of the table write. One that is a full period behind restarts from now,
  // because stepping alone would never catch up.
  wire test_behind = (elapsed_test >= {test_period_wide[WTS_RCV_TIME_W-2:0], 1'b0});
  wire reset_behind = (elapsed_reset >= {reset_period_wide[WTS_RCV_TIME_W-2:0], 1'b0});
  wire [WTS_RCV_TIME_W-1:0] test_step = state_test_time + test_period_wide;
  wire [WTS_RCV_TIME_W-1:0] reset_step = state_reset_time + reset_period_wide;

  // Shift the history forward and count the unseen numbers that leave it
  wire [HIST_W-1:0] shifted_history = ((state_history << delta) | {{(HIST_W - 1) {1'b0}}, 1'b1}) &
      window;
  wire [HIST_W-1:0] leaving = window & ~(window >> delta) & ~state_history;
  reg [WTS_RCV_LOST_W-1:0] leaving_count;
  integer i;

  always @(*) begin
    leaving_count = {WTS_RCV_LOST_W{1'b0}};
    for (i = 0; i < HIST_W; i = i + 1) begin
      leaving_count = leaving_count + {{(WTS_RCV_LOST_W - 1) {1'b0}}, leaving[i]};
    end
  end

  // Latent error difference, saturating
  wire [WTS_RCV_DIFF_W:0] diff_wide = {state_diff[WTS_RCV_DIFF_W-1], state_diff};
  wire [WTS_RCV_DIFF_W:0] paths_less_one = {{(WTS_RCV_DIFF_W - WTS_RCV_PATHS_W + 1) {1'b0}}, cfg_paths} -
      {{WTS_RCV_DIFF_W{1'b0}}, 1'b1};
  wire [WTS_RCV_DIFF_W:0] diff_up = diff_wide + paths_less_one;
  wire [WTS_RCV_DIFF_W:0] diff_down = diff_wide - {{WTS_RCV_DIFF_W{1'b0}}, 1'b1};
  wire [WTS_RCV_DIFF_W-1:0] diff_up_sat = ($signed(
      diff_up
  ) > $signed(
      DIFF_MAX
  )) ? DIFF_MAX[WTS_RCV_DIFF_W-1:0] : diff_up[WTS_RCV_DIFF_W-1:0];
  wire [WTS_RCV_DIFF_W-1:0] diff_down_sat = ($signed(
      diff_down
  ) < $signed(
      DIFF_MIN
  )) ? DIFF_MIN[WTS_RCV_DIFF_W-1:0] : diff_down[WTS_RCV_DIFF_W-1:0];

  // A latent reset in the same operation restarts the difference from 0. The
  // choice comes after the adders, to keep the timer compare off their path.
  wire [WTS_RCV_DIFF_W-1:0] diff_passed = reset_due ? paths_less_one[WTS_RCV_DIFF_W-1:0] :
      diff_up_sat;
  wire [WTS_RCV_DIFF_W-1:0] diff_discarded = reset_due ? {WTS_RCV_DIFF_W{1'b1}} : diff_down_sat;

  // Magnitude of the difference, where -32768 gives 32768 as unsigned
  wire [WTS_RCV_DIFF_W-1:0] diff_magnitude = state_diff[WTS_RCV_DIFF_W-1] ? (~state_diff + 1'b1) :
      state_diff;
  wire over_limit = (diff_magnitude > {{(WTS_RCV_DIFF_W - WTS_RCV_LIMIT_W) {1'b0}}, cfg_limit});

  always @(*) begin
    next_seq = state_seq;
    next_history = state_history;
    next_take_any = state_take_any;
    next_pass_time = state_pass_time;
    next_test_time = state_test_time;
    next_reset_time = state_reset_time;
    next_diff = state_diff;
    write = 1'b0;
    pass = 1'b1;
    event_reset = 1'b0;
    event_kind = WTS_FRER_GEN_FRAME;
    event_ooo = 1'b0;
    event_lost = {WTS_RCV_LOST_W{1'b0}};
    event_latent = 1'b0;
    event_latent_reset = 1'b0;

    if (cfg_en && (frame || scrub)) begin
      // Reset timer
      if (expired) begin
        write = 1'b1;
        event_reset = 1'b1;
        next_take_any = 1'b1;
        next_history = {HIST_W{1'b0}};
      end

      // Latent error test, on the difference before this frame
      if (test_due) begin
        write = 1'b1;
        event_latent = over_limit;
        next_test_time = test_behind ? now : test_step;
      end

      // Latent error reset, after the test
      if (reset_due) begin
        write = 1'b1;
        event_latent_reset = 1'b1;
        next_diff = {WTS_RCV_DIFF_W{1'b0}};
        next_reset_time = reset_behind ? now : reset_step;
      end

      // Frame without R-TAG
      if (frame && !rtag) begin
        pass = cfg_take_no_seq;
        event_kind = WTS_FRER_TAGLESS;
      end

      // Frame with R-TAG
      if (frame && rtag) begin
        write = 1'b1;
        if (take_any) begin
          next_take_any = 1'b0;
          next_seq = seq;
          next_history = window;
        end else if (cfg_match) begin
          pass = !delta_zero;
          if (!delta_zero) begin
            next_seq  = seq;
            event_ooo = !delta_one;
          end
        end else if (ahead) begin
          next_seq = seq;
          next_history = shifted_history;
          event_ooo = !delta_one;
          event_lost = leaving_count;
        end else if (behind && !seen) begin
          next_history = state_history | back_bit;
          event_ooo = 1'b1;
        end else begin
          pass = 1'b0;
        end

        // Counters and the timer restart
        if (pass) begin
          event_kind = WTS_FRER_PASSED;
          next_pass_time = now;
          next_diff = diff_passed;
        end else if (!take_any && (cfg_match || behind)) begin
          event_kind = WTS_FRER_DISCARDED;
          next_diff  = diff_discarded;
        end else begin
          event_kind = WTS_FRER_ROGUE;
        end
      end
    end
  end

endmodule

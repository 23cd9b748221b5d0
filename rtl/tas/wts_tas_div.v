// Change time divider

module wts_tas_div (
    clk,
    rst_n,
    job_valid,
    job_ready,
    job_request,
    job_base,
    job_cycle,
    job_ext,
    result_valid,
    result_change,
    result_skip,
    result_past
);

  `include "wts_defs.vh"
  `include "wts_tas.vh"
  `include "wts_tas_time.vh"

  localparam integer STATE_W = 5;
  localparam [4:0] S_IDLE = 5'd0;
  localparam [4:0] S_SETUP_ADD = 5'd1;
  localparam [4:0] S_SETUP_NORM = 5'd2;
  localparam [4:0] S_COMPARE = 5'd3;
  localparam [4:0] S_SUB = 5'd4;
  localparam [4:0] S_BORROW = 5'd5;
  localparam [4:0] S_MUL_PRODUCT = 5'd6;
  localparam [4:0] S_MUL_LOW = 5'd7;
  localparam [4:0] S_MUL_HIGH = 5'd8;
  localparam [4:0] S_NS_LOW = 5'd9;
  localparam [4:0] S_NS_HIGH = 5'd10;
  localparam [4:0] S_REMAINDER = 5'd11;
  localparam [4:0] S_DISTANCE = 5'd12;
  localparam [4:0] S_CHANGE_ADD = 5'd13;
  localparam [4:0] S_CHANGE_NORM = 5'd14;
  localparam [4:0] S_SKIP_SUB = 5'd15;
  localparam [4:0] S_SKIP_NORM = 5'd16;
  localparam [4:0] S_SKIP_MAX = 5'd17;
  localparam [4:0] S_DONE = 5'd18;

  localparam integer HALF_W = 40;
  localparam integer ACC_W = 2 * HALF_W;
  localparam integer PRODUCT_W = WTS_TAS_DIV_CHUNK_W + WTS_TAS_NS_W;
  localparam integer MULTIPLE_W = WTS_TAS_INTERVAL_W + 3;
  localparam integer NS_SUM_W = WTS_TAS_NS_SUM_W;
  localparam integer SEC_LSB = WTS_TAS_NS_W;
  localparam [NS_SUM_W-1:0] SUB_BIAS = 34'd5000000000;
  localparam [WTS_TAS_SEC_W-1:0] SUB_BIAS_SEC = 48'd5;
  localparam [4:0] LAST_DIGIT = WTS_TAS_DIV_DIGITS[4:0] - 5'd1;
  localparam [1:0] LAST_CHUNK = WTS_TAS_DIV_CHUNKS[1:0] - 2'd1;

  input wire clk;
  input wire rst_n;
  input wire job_valid;
  output wire job_ready;
  input wire [WTS_TAS_TIME_W-1:0] job_request;
  input wire [WTS_TAS_TIME_W-1:0] job_base;
  input wire [WTS_TAS_INTERVAL_W-1:0] job_cycle;
  input wire [WTS_TAS_INTERVAL_W-1:0] job_ext;
  output wire result_valid;
  output wire [WTS_TAS_TIME_W-1:0] result_change;
  output wire [WTS_TAS_TIME_W-1:0] result_skip;
  output wire result_past;

  reg [STATE_W-1:0] div_state_q;
  reg [WTS_TAS_TIME_W-1:0] div_base_q;
  reg [WTS_TAS_INTERVAL_W-1:0] div_cycle_q;
  reg [WTS_TAS_INTERVAL_W-1:0] div_ext_q;
  reg [WTS_TAS_TIME_W-1:0] div_earliest_q;
  reg [WTS_TAS_TIME_W-1:0] div_change_q;
  reg [WTS_TAS_TIME_W-1:0] div_skip_q;
  reg div_past_q;
  reg [NS_SUM_W-1:0] div_ns_sum_q;
  reg [WTS_TAS_SEC_W-1:0] div_sec_q;
  reg [WTS_TAS_NS_W:0] div_ns_diff_q;
  reg [ACC_W-1:0] div_acc_q;
  reg div_carry_q;
  reg [PRODUCT_W-1:0] div_product_q;
  reg [1:0] div_chunk_q;
  reg [4:0] div_digit_q;
  reg [WTS_TAS_DIV_W-1:0] div_dividend_q;
  reg [WTS_TAS_INTERVAL_W-1:0] div_rem_q;
  reg [MULTIPLE_W-1:0] div_times3_q;
  reg [MULTIPLE_W-1:0] div_times5_q;
  reg [MULTIPLE_W-1:0] div_times7_q;
  reg div_result_valid_q;

  wire [WTS_TAS_NS_W-1:0] req_ns = job_request[WTS_TAS_NS_W-1:0];
  wire [WTS_TAS_SEC_W-1:0] earliest_sec = div_earliest_q[SEC_LSB+:WTS_TAS_SEC_W];
  wire [WTS_TAS_NS_W-1:0] earliest_ns = div_earliest_q[WTS_TAS_NS_W-1:0];
  wire [WTS_TAS_SEC_W-1:0] base_sec = div_base_q[SEC_LSB+:WTS_TAS_SEC_W];
  wire [WTS_TAS_NS_W-1:0] base_ns = div_base_q[WTS_TAS_NS_W-1:0];
  wire [2:0] ns_carry = wts_tas_sec_carry(div_ns_sum_q);

  // Radix-8 remainder step
  wire [MULTIPLE_W-1:0] rem_shifted = {div_rem_q, div_dividend_q[WTS_TAS_DIV_W-1-:3]};
  wire [MULTIPLE_W-1:0] times1 = {3'd0, div_cycle_q};
  wire [MULTIPLE_W-1:0] times2 = {2'd0, div_cycle_q, 1'b0};
  wire [MULTIPLE_W-1:0] times4 = {1'b0, div_cycle_q, 2'b0};
  wire [MULTIPLE_W-1:0] times6 = {div_times3_q[MULTIPLE_W-2:0], 1'b0};
  // A remainder is below the cycle time, so its top bits are zero
  /* verilator lint_off UNUSEDSIGNAL */
  reg [MULTIPLE_W-1:0] rem_next;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(*) begin
    if (rem_shifted >= div_times7_q) rem_next = rem_shifted - div_times7_q;
    else if (rem_shifted >= times6) rem_next = rem_shifted - times6;
    else if (rem_shifted >= div_times5_q) rem_next = rem_shifted - div_times5_q;
    else if (rem_shifted >= times4) rem_next = rem_shifted - times4;
    else if (rem_shifted >= div_times3_q) rem_next = rem_shifted - div_times3_q;
    else if (rem_shifted >= times2) rem_next = rem_shifted - times2;
    else if (rem_shifted >= times1) rem_next = rem_shifted - times1;
    else rem_next = rem_shifted;
  end

  wire [WTS_TAS_DIV_CHUNK_W-1:0] chunk =
      div_sec_q[div_chunk_q*WTS_TAS_DIV_CHUNK_W+:WTS_TAS_DIV_CHUNK_W];
  wire [HALF_W:0] low_sum = {1'b0, div_acc_q[HALF_W-1:0]} + {1'b0, div_product_q[HALF_W-1:0]};
  wire [HALF_W:0] ns_low_sum = {1'b0, div_acc_q[HALF_W-1:0]} +
      {{(HALF_W - WTS_TAS_NS_W) {1'b0}}, div_ns_diff_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      div_state_q <= S_IDLE;
      div_result_valid_q <= 1'b0;
      div_chunk_q <= 2'd0;
      div_digit_q <= 5'd0;
      div_past_q <= 1'b0;
    end else begin
      div_result_valid_q <= 1'b0;
      case (div_state_q)
        S_IDLE: begin
          if (job_valid) begin
            div_state_q <= S_SETUP_ADD;
          end
        end

        // Earliest change time, request plus setup
        S_SETUP_ADD:  div_state_q <= S_SETUP_NORM;
        S_SETUP_NORM: div_state_q <= S_COMPARE;

        // Base time already far enough ahead
        S_COMPARE: begin
          div_past_q  <= !(div_base_q >= div_earliest_q);
          div_state_q <= (div_base_q >= div_earliest_q) ? S_SKIP_SUB : S_SUB;
        end

        // Distance from the base in nanoseconds
        S_SUB: div_state_q <= S_BORROW;
        S_BORROW: begin
          div_chunk_q <= LAST_CHUNK;
          div_state_q <= S_MUL_PRODUCT;
        end
        S_MUL_PRODUCT: div_state_q <= S_MUL_LOW;
        S_MUL_LOW: div_state_q <= S_MUL_HIGH;
        S_MUL_HIGH: begin
          div_chunk_q <= div_chunk_q - 2'd1;
          div_state_q <= (div_chunk_q == 2'd0) ? S_NS_LOW : S_MUL_PRODUCT;
        end
        S_NS_LOW: div_state_q <= S_NS_HIGH;
        S_NS_HIGH: begin
          div_digit_q <= 5'd0;
          div_state_q <= S_REMAINDER;
        end

        // Remainder modulo the cycle time, three bits a cycle
        S_REMAINDER: begin
          div_digit_q <= div_digit_q + 5'd1;
          if (div_digit_q == LAST_DIGIT) begin
            div_state_q <= S_DISTANCE;
          end
        end

        // Next boundary of the new schedule
        S_DISTANCE: div_state_q <= S_CHANGE_ADD;
        S_CHANGE_ADD: div_state_q <= S_CHANGE_NORM;
        S_CHANGE_NORM: div_state_q <= S_SKIP_SUB;

        // Earliest boundary that an extension may skip
        S_SKIP_SUB: div_state_q <= S_SKIP_NORM;
        S_SKIP_NORM: div_state_q <= S_SKIP_MAX;
        S_SKIP_MAX: div_state_q <= S_DONE;
        S_DONE: begin
          div_result_valid_q <= 1'b1;
          div_state_q <= S_IDLE;
        end
        default: div_state_q <= S_IDLE;
      endcase
    end
  end

  // Datapath, always written before use
  always @(posedge clk) begin
    case (div_state_q)
      S_IDLE: begin
        if (job_valid) begin
          div_base_q <= job_base;
          div_cycle_q <= job_cycle;
          div_ext_q <= job_ext;
          div_sec_q <= job_request[SEC_LSB+:WTS_TAS_SEC_W];
          div_ns_sum_q <= {4'd0, req_ns} + {2'd0, WTS_TAS_SETUP_NS};
        end
      end
      S_SETUP_ADD: begin
        div_earliest_q <= {div_sec_q + {45'd0, ns_carry}, wts_tas_ns_rest(div_ns_sum_q, ns_carry)};
        div_times3_q   <= times1 + times2;
      end
      S_SETUP_NORM: begin
        div_change_q <= div_base_q;
        div_times5_q <= times1 + times4;
      end
      S_COMPARE: begin
        div_times7_q <= div_times3_q + times4;
      end
      S_SUB: begin
        div_sec_q <= earliest_sec - base_sec;
        div_ns_diff_q <= {1'b0, earliest_ns} - {1'b0, base_ns};
      end
      S_BORROW: begin
        if (div_ns_diff_q[WTS_TAS_NS_W]) begin
          div_sec_q <= div_sec_q - 48'd1;
          div_ns_diff_q <= div_ns_diff_q + {1'b0, WTS_TAS_NS_PER_SEC};
        end
        div_acc_q <= {ACC_W{1'b0}};
      end
      S_MUL_PRODUCT: begin
        div_product_q <= chunk * WTS_TAS_NS_PER_SEC;
        div_acc_q <= div_acc_q << WTS_TAS_DIV_CHUNK_W;
      end
      S_MUL_LOW: begin
        div_acc_q[HALF_W-1:0] <= low_sum[HALF_W-1:0];
        div_carry_q <= low_sum[HALF_W];
      end
      S_MUL_HIGH: begin
        div_acc_q[ACC_W-1:HALF_W] <= div_acc_q[ACC_W-1:HALF_W] +
            {{(ACC_W - PRODUCT_W) {1'b0}}, div_product_q[PRODUCT_W-1:HALF_W]} +
            {{(HALF_W - 1) {1'b0}}, div_carry_q};
      end
      S_NS_LOW: begin
        div_acc_q[HALF_W-1:0] <= ns_low_sum[HALF_W-1:0];
        div_carry_q <= ns_low_sum[HALF_W];
      end
      S_NS_HIGH: begin
        div_dividend_q <= {
          1'b0,
          div_acc_q[ACC_W-1:HALF_W] + {{(HALF_W - 1) {1'b0}}, div_carry_q},
          div_acc_q[HALF_W-1:0]
        };
        div_rem_q <= {WTS_TAS_INTERVAL_W{1'b0}};
      end
      S_REMAINDER: begin
        div_rem_q <= rem_next[WTS_TAS_INTERVAL_W-1:0];
        div_dividend_q <= div_dividend_q << 3;
      end
      S_DISTANCE: begin
        div_ns_sum_q <= (div_rem_q == {WTS_TAS_INTERVAL_W{1'b0}}) ? {NS_SUM_W{1'b0}} :
            {2'd0, div_cycle_q - div_rem_q};
      end
      S_CHANGE_ADD: begin
        div_ns_sum_q <= div_ns_sum_q + {4'd0, earliest_ns};
      end
      S_CHANGE_NORM: begin
        div_change_q <= {earliest_sec + {45'd0, ns_carry}, wts_tas_ns_rest(div_ns_sum_q, ns_carry)};
      end
      S_SKIP_SUB: begin
        div_ns_sum_q <= {4'd0, div_change_q[WTS_TAS_NS_W-1:0]} + SUB_BIAS - {2'd0, div_ext_q};
      end
      S_SKIP_NORM: begin
        // A skip point before the epoch is clamped to zero
        if (div_change_q[SEC_LSB+:WTS_TAS_SEC_W] + {45'd0, ns_carry} < SUB_BIAS_SEC) begin
          div_skip_q <= {WTS_TAS_TIME_W{1'b0}};
        end else begin
          div_skip_q <= {
            div_change_q[SEC_LSB+:WTS_TAS_SEC_W] + {45'd0, ns_carry} - SUB_BIAS_SEC,
            wts_tas_ns_rest(div_ns_sum_q, ns_carry)
          };
        end
      end
      S_SKIP_MAX: begin
        if (div_skip_q < div_earliest_q) begin
          div_skip_q <= div_earliest_q;
        end
      end
      default: begin
      end
    endcase
  end

  assign job_ready = (div_state_q == S_IDLE);
  assign result_valid = div_result_valid_q;
  assign result_change = div_change_q;
  assign result_skip = div_skip_q;
  assign result_past = div_past_q;

endmodule

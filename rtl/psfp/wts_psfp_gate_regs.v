// Stream gate register view

module wts_psfp_gate_regs (
    reg_write,
    reg_offset,
    reg_wdata,
    eng_word,
    oper_state,
    copy_back,
    read_value,
    written_word
);

  `include "wts_defs.vh"
  `include "wts_regs.vh"
  `include "wts_psfp.vh"

  localparam integer TW = WTS_SGATE_TIME_W;
  localparam integer NSW = WTS_SGATE_NS_W;

  input wire reg_write;
  input wire [5:0] reg_offset;
  input wire [WTS_AXI_DATA_W-1:0] reg_wdata;
  input wire [WTS_SGATE_C_W-1:0] eng_word;
  input wire [WTS_SGATE_STATE_W-1:0] oper_state;
  input wire copy_back;
  output reg [WTS_AXI_DATA_W-1:0] read_value;
  output reg [WTS_SGATE_C_W-1:0] written_word;

  // Context fields
  wire word_running = eng_word[WTS_SGATE_C_RUNNING_LSB];
  wire word_pending = eng_word[WTS_SGATE_C_PENDING_LSB];
  wire word_known = eng_word[WTS_SGATE_C_KNOWN_LSB];
  wire [TW-1:0] word_change = eng_word[WTS_SGATE_C_CHANGE_LSB+:TW];
  wire [TW-1:0] word_base = eng_word[WTS_SGATE_C_ADMIN_BASE_LSB+:TW];
  wire [WTS_SGATE_LEN_W-1:0] admin_len = eng_word[WTS_SGATE_C_ADMIN_LEN_LSB+:WTS_SGATE_LEN_W];
  wire [NSW-1:0] admin_cycle = eng_word[WTS_SGATE_C_ADMIN_CYCLE_LSB+:NSW];

  // Read data
  always @(*) begin
    read_value = {WTS_AXI_DATA_W{1'b0}};
    case (reg_offset)
      WTS_SGATE_REG_CTRL: read_value[WTS_SGATE_CTRL_ENABLE] = eng_word[WTS_SGATE_C_ENABLE_LSB];
      WTS_SGATE_REG_ADMIN_STATE:
      read_value[WTS_SGATE_STATE_W-1:0] = eng_word[WTS_SGATE_C_ADMIN_STATE_LSB+:WTS_SGATE_STATE_W];
      WTS_SGATE_REG_ADMIN_LIST_LEN: read_value[WTS_SGATE_LEN_W-1:0] = admin_len;
      WTS_SGATE_REG_ADMIN_CYCLE_TIME: read_value[NSW-1:0] = admin_cycle;
      WTS_SGATE_REG_ADMIN_BASE_NS: read_value[NSW-1:0] = word_base[NSW-1:0];
      WTS_SGATE_REG_ADMIN_BASE_SEC_LO: read_value = word_base[NSW+:32];
      WTS_SGATE_REG_ADMIN_BASE_SEC_HI: read_value[15:0] = word_base[TW-1-:16];
      WTS_SGATE_REG_OPER_STATE: read_value[WTS_SGATE_STATE_W-1:0] = oper_state;
      WTS_SGATE_REG_OPER_LIST_LEN:
      read_value[WTS_SGATE_LEN_W-1:0] = eng_word[WTS_SGATE_C_OPER_LEN_LSB+:WTS_SGATE_LEN_W];
      WTS_SGATE_REG_OPER_CYCLE_TIME:
      read_value[NSW-1:0] = eng_word[WTS_SGATE_C_OPER_CYCLE_LSB+:NSW];
      WTS_SGATE_REG_CHANGE_TIME_NS: read_value[NSW-1:0] = word_change[NSW-1:0];
      WTS_SGATE_REG_CHANGE_TIME_SEC_LO: read_value = word_change[NSW+:32];
      WTS_SGATE_REG_CHANGE_TIME_SEC_HI: read_value[15:0] = word_change[TW-1-:16];
      WTS_SGATE_REG_STATUS: begin
        read_value[WTS_SGATE_STATUS_PENDING] = word_pending;
        read_value[WTS_SGATE_STATUS_RUNNING] = word_running;
        read_value[WTS_SGATE_STATUS_KNOWN] = word_pending && word_known;
        read_value[WTS_SGATE_STATUS_COPY_BACK] = copy_back;
        read_value[WTS_SGATE_STATUS_HOLD] = eng_word[WTS_SGATE_C_HOLD_LSB];
      end
      default: read_value = {WTS_AXI_DATA_W{1'b0}};
    endcase
  end

  // Writes into the word
  wire [NSW-1:0] wdata_ns = (reg_wdata[NSW-1:0] > WTS_SGATE_NS_MAX) ? WTS_SGATE_NS_MAX :
      reg_wdata[NSW-1:0];
  wire wdata_ns_high = (reg_wdata[31:NSW] != 0);
  wire [NSW-1:0] write_ns = wdata_ns_high ? WTS_SGATE_NS_MAX : wdata_ns;

  always @(*) begin
    written_word = eng_word;
    if (reg_write) begin
      case (reg_offset)
        WTS_SGATE_REG_ADMIN_STATE:
        written_word[WTS_SGATE_C_ADMIN_STATE_LSB+:WTS_SGATE_STATE_W] =
            reg_wdata[WTS_SGATE_STATE_W-1:0];
        WTS_SGATE_REG_ADMIN_LIST_LEN:
        written_word[WTS_SGATE_C_ADMIN_LEN_LSB+:WTS_SGATE_LEN_W] = reg_wdata[WTS_SGATE_LEN_W-1:0];
        WTS_SGATE_REG_ADMIN_CYCLE_TIME: written_word[WTS_SGATE_C_ADMIN_CYCLE_LSB+:NSW] = write_ns;
        WTS_SGATE_REG_ADMIN_BASE_NS: written_word[WTS_SGATE_C_ADMIN_BASE_LSB+:NSW] = write_ns;
        WTS_SGATE_REG_ADMIN_BASE_SEC_LO:
        written_word[WTS_SGATE_C_ADMIN_BASE_LSB+NSW+:32] = reg_wdata;
        WTS_SGATE_REG_ADMIN_BASE_SEC_HI:
        written_word[WTS_SGATE_C_ADMIN_BASE_LSB+TW-16+:16] = reg_wdata[15:0];
        default: begin
        end
      endcase
    end
  end

endmodule

// Switch reference model

package wts_model_pkg;

  import wts_env_pkg::*;

  `include "wts_defs.vh"
  `include "wts_regs.vh"
  `include "wts_prs.vh"

  localparam int NUM_VLANS = 4096;
  localparam int NUM_HANDLES = 1024;
  localparam int FDB_WAYS = 4;
  localparam int CYCLES_PER_MS = 384000;
  // Cycles allowed for a pending aging visit to be carried out
  localparam int AGING_SLACK = 20000;
  // Core cycles of one microsecond of the recovery timers
  localparam longint RECOVERY_TICK_CYCLES = 384;
  // Uncertainty of a recovery frame against its timer, and of the background scan per test
  localparam longint TIMER_SLACK = 2 * RECOVERY_TICK_CYCLES + 200;
  localparam longint LATENT_SCAN_SLACK = 1500;

  typedef struct {
    bit [11:0] member;
    bit [11:0] untag;
    bit [11:0] fid;
    bit learn;
  } vlan_entry_t;

  typedef struct {
    bit [11:0] ports;
    bit is_static;
    longint last_seen;
  } mac_entry_t;

  typedef struct {
    bit valid;
    bit block_en;
    bit blocked;
    bit [7:0] pmask;
    int max_sdu;
    bit gate_en;
    int gate_id;
    bit meter_en;
    int meter_id;
  } filter_t;

  // Stream gate while no list runs
  typedef struct {
    bit open;
    bit ipv_valid;
    int ipv;
  } stream_gate_t;

  // Flow meter with zero rates, so its buckets only drain
  typedef struct {
    longint committed;
    longint excess;
    bit drop_yellow;
  } meter_t;

  typedef struct {
    bit gen_en;
    bit rcv_en;
    int rcv_index;
    bit [15:0] seq;
    bit [11:0] split;
    bit [11:0] strip;
  } generator_t;

  typedef struct {
    bit en;
    bit match;
    bit take_no_seq;
    int hist_len;
    bit take_any;
    bit [15:0] seq;
    bit [31:0] history;
  } recovery_t;

  typedef struct {
    bit [15:0] tpid;
    int pcp;
    bit dei;
    int vid;
  } tag_t;

  // One expected copy on an egress stream
  class wts_copy;
    int port;
    int stream;
    int tc;
    int ingress_stream;
    int frame_id;
    byte unsigned data[$];
    bit err;
    // Header fields for the independent decode
    tag_t tags[$];
    bit rtag;
    bit [15:0] rtag_etype;
    int rtag_seq;
    bit [15:0] etype;
    bit ptp;
    longint correction;
    bit cut_through;
    // PTP event fields, and the output position of the correction field
    bit ptp_event;
    bit one_step;
    int correction_pos;
    longint correction_in;
    int ptp_msgtype;
    int ptp_domain;
    int ptp_seq;
    wts_frame ingress;
    // Matched frame
    wts_frame seen;
  endclass

  // Outcome of one received frame
  class wts_verdict;
    int ingress_stream;
    int frame_id;
    bit runt;
    int reason;
    bit uncertain;
    bit [11:0] dest;
    bit cut_through;
    wts_copy copies[$];
    int queue_drops;
  endclass

  // Parsed header
  typedef struct {
    int num_tags;
    bit cls_tag;
    bit prio_tagged;
    int vid;
    int pcp;
    bit dei;
    bit parse_drop;
    bit rtag;
    int rtag_seq;
    int rtag_pos;
    bit [15:0] etype;
    bit ptp;
    bit ptp_event;
    int ptp_offset;
    int ptp_msgtype;
    int ptp_domain;
    int ptp_seq;
    bit link_local;
    bit sid_hit;
    int handle;
  } header_t;

  class wts_model;
    int num_ports;
    int fast_port_base;
    bit [11:0] port_mask;

    // Register mirror
    bit [31:0] port_ctrl[MAX_PORTS];
    int pvid[MAX_PORTS];
    int default_pcp[MAX_PORTS];
    int max_len[MAX_PORTS];
    bit [23:0] pcp_map[MAX_PORTS];
    bit [7:0] preempt_classes[MAX_PORTS];
    int class_max_sdu[MAX_PORTS][8];
    bit [31:0] rx_latency[MAX_PORTS];
    bit [31:0] tx_latency[MAX_PORTS];
    bit learn_en;
    bit aging_en;
    longint aging_time;
    bit [15:0] rtag_etype;

    // Tables
    vlan_entry_t vlans[NUM_VLANS];
    mac_entry_t macs[bit [59:0]];
    int sid[bit [60:0]];
    filter_t filters[NUM_HANDLES];
    stream_gate_t gates[64];
    meter_t meters[512];
    generator_t generators[NUM_HANDLES];
    recovery_t recoveries[256];

    // Expected statistics
    longint rx_frames[MAX_PORTS];
    longint rx_octets[MAX_PORTS];
    longint rx_fcs[MAX_PORTS];
    longint rx_runts[MAX_PORTS];
    longint rx_oversize[MAX_PORTS];
    longint rx_macerr[MAX_PORTS];
    longint tx_frames[MAX_PORTS];
    longint tx_octets[MAX_PORTS];
    longint tx_errors[MAX_PORTS];
    longint drops[MAX_PORTS][WTS_NUM_REASONS];
    longint queue_drops[MAX_PORTS][8];
    // Copies offered to each egress queue, refused ones included
    longint queue_offered[MAX_PORTS][8];
    longint filter_matching[NUM_HANDLES];
    longint filter_passing[NUM_HANDLES];
    longint filter_sdu_drop[NUM_HANDLES];
    longint filter_gate_drop[NUM_HANDLES];
    longint filter_meter_drop[NUM_HANDLES];
    longint generated[NUM_HANDLES];
    longint recovery_passed[256];
    longint recovery_discarded[256];
    longint recovery_rogue[256];
    longint recovery_ooo[256];
    longint recovery_lost[256];
    longint recovery_tagless[256];
    longint recovery_resets[256];
    longint recovery_latent[256];
    longint recovery_latent_resets[256];
    // Recovery timers and latent error state, times in cycles
    longint recovery_timeout_us[256];
    bit recovery_latent_en[256];
    int recovery_paths[256];
    int recovery_limit[256];
    longint recovery_period_us[256];
    longint recovery_last_pass[256];
    int recovery_diff[256];
    longint latent_low[256];
    longint latent_high[256];
    // Latent resets, due at whole reset periods after the write
    longint recovery_reset_us[256];
    longint recovery_written[256];
    longint latent_reset_due[256];
    // Set by a test for the next frame, which then exceeds the octet limit of its gate
    bit octets_exceeded;
    // Cycle at which the next recovery frame reaches its function, set by timed tests
    longint recovery_at;
    longint learn_fail;
    int blocked_events;

    function new(input int ports, input int fast_base);
      num_ports = ports;
      fast_port_base = fast_base;
      port_mask = 12'((1 << ports) - 1);
      reset();
    endfunction

    // Reset values of every register and table
    function void reset();
      for (int p = 0; p < MAX_PORTS; p++) begin
        port_ctrl[p] = (p >= fast_port_base) ? 32'h3C3 : 32'h1C3;
        pvid[p] = 1;
        default_pcp[p] = 0;
        max_len[p] = WTS_DEFAULT_MAX_FRAME;
        pcp_map[p] = WTS_PCP_MAP_DEFAULT;
        preempt_classes[p] = 0;
        rx_latency[p] = 0;
        tx_latency[p] = 0;
        for (int tc = 0; tc < 8; tc++) class_max_sdu[p][tc] = 0;
      end
      learn_en   = 1;
      aging_en   = 1;
      aging_time = WTS_AGING_TIME_DEFAULT;
      rtag_etype = WTS_RTAG_ETYPE_DEFAULT;
      foreach (vlans[v]) vlans[v] = '{member: 0, untag: 0, fid: 0, learn: 0};
      vlans[1] = '{member: 12'hFFF, untag: 12'hFFF, fid: 1, learn: 1};
      macs.delete();
      sid.delete();
      foreach (filters[f]) filters[f] = '{default: 0};
      foreach (gates[g]) gates[g] = '{open: 1, ipv_valid: 0, ipv: 0};
      foreach (meters[m]) meters[m] = '{committed: 0, excess: 0, drop_yellow: 0};
      foreach (generators[g])
      generators[g] = '{gen_en: 0, rcv_en: 0, rcv_index: 0, seq: 0, split: 0, strip: 0};
      foreach (recoveries[i]) begin
        recoveries[i] = '{
            en: 0,
            match: 0,
            take_no_seq: 0,
            hist_len: 2,
            take_any: 1,
            seq: 0,
            history: 0
        };
        recovery_passed[i] = 0;
        recovery_discarded[i] = 0;
        recovery_rogue[i] = 0;
        recovery_ooo[i] = 0;
        recovery_lost[i] = 0;
        recovery_tagless[i] = 0;
        recovery_resets[i] = 0;
        recovery_latent[i] = 0;
        recovery_latent_resets[i] = 0;
        recovery_timers(i, 0, 0, 1, 0, 0, 0);
      end
      recovery_at = 0;
      octets_exceeded = 0;
      for (int p = 0; p < MAX_PORTS; p++) begin
        rx_frames[p] = 0;
        rx_octets[p] = 0;
        rx_fcs[p] = 0;
        rx_runts[p] = 0;
        rx_oversize[p] = 0;
        rx_macerr[p] = 0;
        tx_frames[p] = 0;
        tx_octets[p] = 0;
        tx_errors[p] = 0;
        for (int r = 0; r < WTS_NUM_REASONS; r++) drops[p][r] = 0;
        for (int tc = 0; tc < 8; tc++) queue_drops[p][tc] = 0;
        for (int tc = 0; tc < 8; tc++) queue_offered[p][tc] = 0;
      end
      foreach (filter_matching[f]) begin
        filter_matching[f] = 0;
        filter_passing[f] = 0;
        filter_sdu_drop[f] = 0;
        filter_gate_drop[f] = 0;
        filter_meter_drop[f] = 0;
        generated[f] = 0;
      end
      learn_fail = 0;
      blocked_events = 0;
    endfunction

    function bit port_stag(input int p);
      return port_ctrl[p][WTS_PORT_CTRL_STAG];
    endfunction

    function bit preempt_active(input int p);
      return port_ctrl[p][WTS_PORT_CTRL_PREEMPT_EN] &&
          (tx_verify_status[p] == WTS_VERIFY_DISABLED || tx_verify_status[p] == WTS_VERIFY_SUCCEEDED);
    endfunction

    function int traffic_class(input int p, input int prio);
      return int'(pcp_map[p][3*prio+:3]);
    endfunction

    function int port_rate_mbps(input int p);
      case (port_ctrl[p][WTS_PORT_CTRL_SPEED_LSB+:2])
        WTS_SPEED_1G: return 1000;
        WTS_SPEED_2G5: return 2500;
        WTS_SPEED_5G: return 5000;
        default: return 10000;
      endcase
    endfunction

    // Longest time in ns that a class stays open in one cycle of a list, -1 when the class is
    // open in every running entry or in none. Entries last at least 64 ns, the last running
    // entry lasts to the cycle end, and a window that reaches the cycle end joins the one that
    // begins with entry 0.
    static function longint window_length(input int tc, input bit [7:0] list_gates[$],
                                          input longint intervals[$], input longint cycle_time);
      longint starts[$];
      bit open[$];
      longint at = 0;
      longint run = 0;
      longint leading = -1;
      longint longest = 0;
      int opened = 0;
      foreach (intervals[i]) begin
        if (at >= cycle_time) break;
        starts.push_back(at);
        open.push_back(list_gates[i][tc]);
        if (list_gates[i][tc]) opened++;
        at += (intervals[i] < 64) ? 64 : intervals[i];
      end
      if (opened == 0 || opened == open.size()) return -1;

      // Sum each run of open entries
      foreach (starts[k]) begin
        longint length = ((k + 1 < starts.size()) ? starts[k+1] : cycle_time) - starts[k];
        if (open[k]) begin
          run += length;
        end else begin
          if (leading < 0) leading = run;
          if (run > longest) longest = run;
          run = 0;
        end
      end

      // Join the run at the cycle end with the run from entry 0
      run += leading;
      return (run > longest) ? run : longest;
    endfunction

    // Operational maximum SDU of a class, 0 for no limit. A running list limits an express class
    // to what its longest window carries at the port rate after the 103 ns start of the guard
    // band, less FCS, preamble, gap and the largest edit (34 bytes).
    function int oper_max_sdu(input int p, input int tc, input bit list_runs,
                              input bit [7:0] list_gates[$], input longint intervals[$],
                              input longint cycle_time);
      int limit = class_max_sdu[p][tc];
      bit express = !(preempt_active(p) && preempt_classes[p][tc]);
      longint window;
      longint bytes;
      longint window_sdu;
      if (!list_runs || !express) return limit;
      window = window_length(tc, list_gates, intervals, cycle_time);
      if (window < 0) return limit;
      bytes = (window - 103) * longint'(port_rate_mbps(p));
      bytes = (bytes < 0) ? -1 : bytes / 8000;
      if (bytes > 4095) bytes = 4095;
      window_sdu = bytes - 34;
      if (window_sdu < 1) window_sdu = 1;
      if (window_sdu > 2047) window_sdu = 2047;
      return (limit == 0 || window_sdu < limit) ? int'(window_sdu) : limit;
    endfunction

    // MAC table set of a key, as the fdb section defines it
    static function bit [10:0] mac_set(input bit [11:0] fid, input bit [47:0] mac);
      bit [59:0] key = {fid, mac};
      return key[10:0] ^ key[21:11] ^ key[32:22] ^ key[43:33] ^ key[54:44] ^ {6'b0, key[59:55]};
    endfunction

    // Stream identification hash, a CRC over the 61-bit key
    static function bit [8:0] sid_hash(input bit [60:0] key, input bit [8:0] poly);
      bit [8:0] crc = 0;
      for (int i = 60; i >= 0; i--) begin
        bit feedback = crc[8] ^ key[i];
        crc = {crc[7:0], 1'b0};
        if (feedback) crc ^= poly;
      end
      return crc;
    endfunction

    function int set_fill(input bit [11:0] fid, input bit [47:0] mac);
      int count = 0;
      bit [10:0] set = mac_set(fid, mac);
      foreach (macs[key]) if (mac_set(key[59:48], key[47:0]) == set) count++;
      return count;
    endfunction

    // Dynamic entries age out between P and 2P after the last frame
    function int mac_state(input bit [59:0] key, input longint now);
      longint period;
      if (!macs.exists(key)) return 0;
      if (macs[key].is_static || !aging_en || aging_time == 0) return 1;
      period = aging_time * CYCLES_PER_MS;
      if (now <= macs[key].last_seen + period) return 1;
      if (now > macs[key].last_seen + 2 * period + AGING_SLACK) begin
        macs.delete(key);
        return 0;
      end
      return 2;
    endfunction

    // Recovery function on a good frame, 1 when it passes
    function bit recover(input int index, input bit has_rtag, input int rtag_seq);
      bit [15:0] d;
      bit [15:0] b;
      int length = recoveries[index].hist_len;
      bit [31:0] mask = (length >= 32) ? 32'hFFFF_FFFF : ((32'h1 << length) - 1);
      latent_catch_up(index, recovery_at);

      // Reset timer
      if (!recoveries[index].take_any && recovery_timeout_us[index] != 0 &&
          recovery_at - recovery_last_pass[index] >= recovery_timeout_us[index] * RECOVERY_TICK_CYCLES) begin
        recoveries[index].take_any = 1;
        recoveries[index].history = 0;
        recovery_resets[index]++;
      end
      if (!has_rtag) begin
        recovery_tagless[index]++;
        return recoveries[index].take_no_seq;
      end
      if (recoveries[index].take_any) begin
        recoveries[index].take_any = 0;
        recoveries[index].seq = 16'(rtag_seq);
        recoveries[index].history = mask;
        recovery_passed[index]++;
        recovery_pass_at(index);
        return 1;
      end
      d = 16'(rtag_seq) - recoveries[index].seq;
      b = recoveries[index].seq - 16'(rtag_seq);
      if (recoveries[index].match) begin
        if (d == 0) begin
          recovery_discarded[index]++;
          recovery_diff_add(index, -1);
          return 0;
        end
        if (d != 1) recovery_ooo[index]++;
        recoveries[index].seq = 16'(rtag_seq);
        recovery_passed[index]++;
        recovery_pass_at(index);
        return 1;
      end
      if (d != 0 && d < length && d < 16'h8000) begin
        for (int k = length - int'(d); k < length; k++)
          if (!recoveries[index].history[k]) recovery_lost[index]++;
        if (d != 1) recovery_ooo[index]++;
        recoveries[index].history = ((recoveries[index].history << d) | 32'h1) & mask;
        recoveries[index].seq = 16'(rtag_seq);
        recovery_passed[index]++;
        recovery_pass_at(index);
        return 1;
      end
      if (b < length) begin
        if (recoveries[index].history[b]) begin
          recovery_discarded[index]++;
          recovery_diff_add(index, -1);
          return 0;
        end
        recoveries[index].history[b] = 1'b1;
        recovery_ooo[index]++;
        recovery_passed[index]++;
        recovery_pass_at(index);
        return 1;
      end
      recovery_rogue[index]++;
      return 0;
    endfunction

    // Passed frame with an R-TAG: restart the timer, count towards the latent difference
    function void recovery_pass_at(input int index);
      recovery_last_pass[index] = recovery_at;
      recovery_diff_add(index, recovery_paths[index] - 1);
    endfunction

    function void recovery_diff_add(input int index, input int delta);
      int value = recovery_diff[index] + delta;
      recovery_diff[index] = (value > 32767) ? 32767 : (value < -32768) ? -32768 : value;
    endfunction

    // Timers and latent test periods after a table write at a cycle
    function void recovery_timers(input int index, input longint timeout_us, input bit latent_en,
                                  input int paths, input int limit, input longint period_us,
                                  input longint written, input longint reset_periods = 0);
      recovery_timeout_us[index] = timeout_us;
      recovery_latent_en[index] = latent_en;
      recovery_paths[index] = paths;
      recovery_limit[index] = limit;
      recovery_period_us[index] = period_us;
      recovery_last_pass[index] = written;
      recovery_diff[index] = 0;
      latent_low[index] = written + (period_us - 1) * RECOVERY_TICK_CYCLES;
      latent_high[index] = written + (period_us + 1) * RECOVERY_TICK_CYCLES + LATENT_SCAN_SLACK;
      recovery_written[index] = written;
      recovery_reset_us[index] = reset_periods * 256;
      latent_reset_due[index] = reset_periods * 256;
    endfunction

    // Window of cycles in which the next latent reset is carried out
    function longint reset_low(input int index);
      return recovery_written[index] + (latent_reset_due[index] - 1) * RECOVERY_TICK_CYCLES;
    endfunction

    function longint reset_high(input int index);
      return recovery_written[index] + (latent_reset_due[index] + 1) * RECOVERY_TICK_CYCLES +
          LATENT_SCAN_SLACK;
    endfunction

    function bit resets_on(input int index);
      return recovery_latent_en[index] && recovery_reset_us[index] != 0;
    endfunction

    // Take every latent test and reset that surely came before a cycle. A test compares
    // the magnitude of the difference and leaves it as it is, a reset clears it. Tests
    // and resets go in the order of their due times, a test first when both fall due
    // together.
    function void latent_catch_up(input int index, input longint at);
      bit testing = recovery_latent_en[index] && recovery_period_us[index] != 0;
      forever begin
        bit test_first = testing && (!resets_on(index) || latent_low[index] <= reset_low(index));
        if (test_first ? latent_high[index] >= at : !resets_on(index) || reset_high(index) >= at)
          break;
        if (test_first) begin
          if (recovery_diff[index] > recovery_limit[index] ||
              -recovery_diff[index] > recovery_limit[index])
            recovery_latent[index]++;
          latent_low[index] += (recovery_period_us[index] - 1) * RECOVERY_TICK_CYCLES;
          latent_high[index] += (recovery_period_us[index] + 1) * RECOVERY_TICK_CYCLES +
              LATENT_SCAN_SLACK;
        end else begin
          recovery_diff[index] = 0;
          recovery_latent_resets[index]++;
          latent_reset_due[index] += recovery_reset_us[index];
        end
      end
    endfunction

    // A recovery frame at this cycle could meet its timer or a latent test either way
    function bit recovery_doubt(input int index, input longint at);
      latent_catch_up(index, at);
      if (recovery_latent_en[index] && recovery_period_us[index] != 0 &&
          at >= latent_low[index] - TIMER_SLACK && at <= latent_high[index] + TIMER_SLACK)
        return 1;
      if (resets_on(index) && at >= reset_low(index) - TIMER_SLACK &&
          at <= reset_high(index) + TIMER_SLACK)
        return 1;
      return timer_doubt(index, at);
    endfunction

    function bit timer_doubt(input int index, input longint at);
      longint elapsed = at - recovery_last_pass[index];
      longint limit = recovery_timeout_us[index] * RECOVERY_TICK_CYCLES;
      if (recoveries[index].take_any || limit == 0) return 0;
      return elapsed > limit - TIMER_SLACK && elapsed < limit + TIMER_SLACK;
    endfunction

    // Cycle by which the background scan has surely expired an idle timer, 0 for none
    function longint timer_expiry(input int index);
      if (recoveries[index].take_any || recovery_timeout_us[index] == 0) return 0;
      return recovery_last_pass[index] + recovery_timeout_us[index] * RECOVERY_TICK_CYCLES +
          TIMER_SLACK;
    endfunction

    // Count the reset of an idle timer that has surely expired
    function void timer_settle(input int index, input longint at);
      longint expiry = timer_expiry(index);
      if (expiry != 0 && at >= expiry) begin
        recoveries[index].take_any = 1;
        recoveries[index].history = 0;
        recovery_resets[index]++;
      end
    endfunction

    // Parse the received header
    function header_t parse(input byte unsigned bytes[$], input int p);
      header_t h;
      bit [15:0] type0 = {bytes[12], bytes[13]};
      bit [15:0] type1 = {bytes[16], bytes[17]};
      bit [15:0] type2 = {bytes[20], bytes[21]};
      bit [15:0] own_type = port_stag(p) ? 16'h88A8 : 16'h8100;
      int pos;
      h = '{default: 0};
      if (type0 == 16'h8100 || type0 == 16'h88A8) begin
        h.num_tags = 1;
        if (type1 == 16'h8100 || type1 == 16'h88A8) begin
          h.num_tags = 2;
          if (type2 == 16'h8100 || type2 == 16'h88A8) h.parse_drop = 1;
        end
      end

      // Classification
      if (h.num_tags > 0 && type0 == own_type) begin
        h.cls_tag = 1;
        h.pcp = bytes[14] >> 5;
        h.dei = bytes[14][4];
        h.vid = {bytes[14][3:0], bytes[15]};
        if (h.vid == 0) begin
          h.prio_tagged = 1;
          h.vid = pvid[p];
        end
      end else begin
        h.vid = pvid[p];
        h.pcp = default_pcp[p];
        h.dei = 0;
      end

      // R-TAG and EtherType
      pos = 12 + 4 * h.num_tags;
      h.rtag_pos = pos;
      if ({bytes[pos], bytes[pos+1]} == rtag_etype) begin
        h.rtag = 1;
        h.rtag_seq = {bytes[pos+4], bytes[pos+5]};
        pos += 6;
      end
      h.etype = {bytes[pos], bytes[pos+1]};
      if (h.etype == 16'h88F7) begin
        h.ptp = 1;
        h.ptp_offset = pos + 2;
        h.ptp_event = (bytes[pos+2] & 8'h0F) <= 3;
        h.ptp_msgtype = bytes[pos+2] & 8'h0F;
        h.ptp_domain = bytes[pos+2+4];
        h.ptp_seq = {bytes[pos+2+30], bytes[pos+2+31]};
      end
      h.link_local = ({bytes[0], bytes[1], bytes[2], bytes[3], bytes[4], bytes[5][7:4]} ==
                      WTS_LINK_LOCAL_PREFIX);

      // Stream identification, null key before source MAC key
      begin
        bit [47:0] da = {bytes[0], bytes[1], bytes[2], bytes[3], bytes[4], bytes[5]};
        bit [47:0] sa = {bytes[6], bytes[7], bytes[8], bytes[9], bytes[10], bytes[11]};
        bit [60:0] null_key = {1'b0, 12'(h.vid), da};
        bit [60:0] smac_key = {1'b1, 12'(h.vid), sa};
        if (sid.exists(null_key)) begin
          h.sid_hit = 1;
          h.handle  = sid[null_key];
        end else if (sid.exists(smac_key)) begin
          h.sid_hit = 1;
          h.handle  = sid[smac_key];
        end
      end
      return h;
    endfunction

    // Egress edits of one copy
    function void edit(input byte unsigned stored[$], input header_t h, input int egress,
                       input bit untag, input bit strip, input bit insert, input int seq,
                       input wts_copy copy);
      int start;
      copy.data = {};
      copy.tags = {};
      for (int i = 0; i < 12; i++) copy.data.push_back(stored[i]);

      // Classified tag: push, rewrite or pop
      if (!untag) begin
        bit [15:0] tpid = port_stag(egress) ? 16'h88A8 : 16'h8100;
        bit [15:0] tci = {3'(h.pcp), h.dei, 12'(h.vid)};
        copy.data.push_back(tpid[15:8]);
        copy.data.push_back(tpid[7:0]);
        copy.data.push_back(tci[15:8]);
        copy.data.push_back(tci[7:0]);
        copy.tags.push_back('{tpid: tpid, pcp: h.pcp, dei: h.dei, vid: h.vid});
      end

      // Inner tags unchanged
      for (int t = int'(h.cls_tag); t < h.num_tags; t++) begin
        int at = 12 + 4 * t;
        for (int i = 0; i < 4; i++) copy.data.push_back(stored[at+i]);
        copy.tags.push_back('{tpid: {stored[at], stored[at+1]}, pcp: stored[at+2] >> 5,
                            dei: stored[at+2][4], vid: {stored[at+2][3:0], stored[at+3]}});
      end

      // R-TAG inserted, kept or stripped
      copy.rtag = 0;
      if (insert) begin
        copy.data.push_back(8'hF1);
        copy.data.push_back(8'hC1);
        copy.data.push_back(8'h00);
        copy.data.push_back(8'h00);
        copy.data.push_back(8'(seq >> 8));
        copy.data.push_back(8'(seq));
        copy.rtag = 1;
        copy.rtag_etype = 16'hF1C1;
        copy.rtag_seq = seq;
      end else if (h.rtag && !strip) begin
        for (int i = 0; i < 6; i++) copy.data.push_back(stored[h.rtag_pos+i]);
        copy.rtag = 1;
        copy.rtag_etype = {stored[h.rtag_pos], stored[h.rtag_pos+1]};
        copy.rtag_seq = h.rtag_seq;
      end

      // Rest of the frame, then padding
      start = h.rtag_pos + (h.rtag ? 6 : 0);
      copy.correction_pos = copy.data.size() + h.ptp_offset + 8 - start;
      for (int i = start; i < stored.size(); i++) copy.data.push_back(stored[i]);
      while (copy.data.size() < 60) copy.data.push_back(8'h00);

      copy.etype = h.etype;
      copy.ptp   = h.ptp;
      if (h.ptp) begin
        bit [63:0] field;
        for (int i = 0; i < 8; i++) field = {field[55:0], stored[h.ptp_offset+8+i]};
        copy.correction = longint'(field);
        copy.correction_in = longint'(field);
        copy.ptp_event = h.ptp_event;
        copy.ptp_msgtype = h.ptp_msgtype;
        copy.ptp_domain = h.ptp_domain;
        copy.ptp_seq = h.ptp_seq;
        copy.one_step = h.ptp_event && port_ctrl[egress][WTS_PORT_CTRL_ONE_STEP];
      end
    endfunction

    // Forward one frame received on a stream at a cycle
    function wts_verdict process(input wts_frame frame, input int stream, input longint now);
      wts_verdict verdict = new();
      int p = stream / 2;
      int total = frame.data.size() + FCS_BYTES;
      bit oversize;
      bit fcs_error;
      bit mac_error;
      bit rx_error;
      byte unsigned stored[$];
      header_t h;
      vlan_entry_t vlan;
      bit [11:0] fdb_dest;
      int fdb_reason;
      bit [11:0] dest;
      bit [11:0] untag;
      bit [11:0] strip_mask;
      bit [11:0] insert_mask;
      int reason;
      bit applies;
      bit blocked;
      bit sdu_over;
      generator_t gen;
      int seq;
      bit [59:0] da_key;
      bit cut_through;
      bit header_drop;
      bit gated;
      bit meter_drop;
      bit octet_drop;
      int prio;

      verdict.ingress_stream = stream;
      verdict.frame_id = frame.id;
      verdict.reason = WTS_DROP_NONE;

      // Receive checks
      if (frame.wire_limit > 0 && frame.wire_limit < total) total = frame.wire_limit;
      if (total < WTS_MIN_FRAME) begin
        rx_runts[p]++;
        verdict.runt   = 1;
        verdict.reason = -1;
        return verdict;
      end
      oversize = total > max_len[p];
      stored   = frame.data;
      if (oversize) while (stored.size() > max_len[p] - FCS_BYTES) void'(stored.pop_back());
      fcs_error = frame.bad_fcs && !oversize;
      mac_error = frame.mac_error && !oversize;
      rx_error  = oversize || fcs_error || mac_error;
      if (oversize) rx_oversize[p]++;
      if (fcs_error) rx_fcs[p]++;
      if (mac_error) rx_macerr[p]++;
      if (!rx_error) begin
        rx_frames[p]++;
        rx_octets[p] += stored.size() + FCS_BYTES;
      end

      // Header bytes beyond the stored frame read as the FCS, which no field reaches
      while (stored.size() < 64) stored.push_back(8'h00);
      h = parse(stored, p);
      stored = frame.data;
      if (oversize) while (stored.size() > max_len[p] - FCS_BYTES) void'(stored.pop_back());

      // Forwarding database
      vlan = vlans[h.vid];
      fdb_reason = WTS_DROP_NONE;
      fdb_dest = 0;
      if (port_ctrl[p][WTS_PORT_CTRL_INGRESS_FILTER] && !vlan.member[p]) begin
        fdb_reason = WTS_DROP_VLAN_INGRESS;
      end else begin
        int state;
        bit [11:0] ports;
        bit hit_static = 0;
        da_key = {vlan.fid, frame.da()};
        state  = mac_state(da_key, now);
        if (state == 2) verdict.uncertain = 1;
        if (state != 0) begin
          ports = macs[da_key].ports;
          hit_static = macs[da_key].is_static;
        end else begin
          ports = vlan.member;
        end
        if (h.link_local && !hit_static) begin
          fdb_reason = WTS_DROP_LINK_LOCAL;
        end else begin
          fdb_dest = ports & vlan.member & ~(12'(1) << p) & port_mask;
          if (fdb_dest == 0) fdb_reason = WTS_DROP_NO_DEST;
        end
        if (fdb_reason != WTS_DROP_NONE) fdb_dest = 0;
      end

      // Learning at header time
      if (learn_en && port_ctrl[p][WTS_PORT_CTRL_LEARN_EN] && vlan.learn && !frame.sa()[40] &&
          !h.parse_drop && fdb_reason != WTS_DROP_VLAN_INGRESS) begin
        bit [59:0] sa_key = {vlan.fid, frame.sa()};
        int state = mac_state(sa_key, now);
        if (state != 0 && macs[sa_key].is_static) begin
          // static entries never learn
        end else if (state != 0) begin
          macs[sa_key].ports = 12'(1) << p;
          macs[sa_key].last_seen = now;
        end else if (set_fill(vlan.fid, frame.sa()) < FDB_WAYS) begin
          macs[sa_key] = '{ports: 12'(1) << p, is_static: 0, last_seen: now};
        end else begin
          learn_fail++;
        end
      end

      // Stream filter and gate at header time
      applies = h.sid_hit && filters[h.handle].valid && filters[h.handle].pmask[h.pcp];
      blocked = applies && filters[h.handle].blocked;
      gated = applies && !blocked && filters[h.handle].gate_en && !gates[filters[h.handle].gate_id].open;
      prio = h.pcp;
      if (applies && !blocked && !gated && filters[h.handle].gate_en &&
          gates[filters[h.handle].gate_id].ipv_valid)
        prio = gates[filters[h.handle].gate_id].ipv;

      // Replication and decision
      gen = h.sid_hit ? generators[h.handle] : '{
          gen_en: 0,
          rcv_en: 0,
          rcv_index: 0,
          seq: 0,
          split: 0,
          strip: 0
      };
      if (gen.split != 0) dest = gen.split & ~(12'(1) << p) & port_mask;
      else dest = fdb_dest;
      if (h.parse_drop) reason = WTS_DROP_PARSE;
      else if (fdb_reason != WTS_DROP_NONE && fdb_reason != WTS_DROP_NO_DEST) reason = fdb_reason;
      else if (blocked) reason = WTS_DROP_PSFP_BLOCKED;
      else if (gated) reason = WTS_DROP_PSFP_GATE;
      else if (dest == 0) reason = WTS_DROP_NO_DEST;
      else reason = WTS_DROP_NONE;
      seq = h.rtag_seq;
      if (gen.gen_en && !h.rtag && reason == WTS_DROP_NONE) begin
        seq = generators[h.handle].seq;
        generators[h.handle].seq++;
        generated[h.handle]++;
      end
      if (reason != WTS_DROP_NONE) dest = 0;

      // The untagged set of the VLAN applies to the final destinations, split ports included
      untag = vlan.untag & dest;

      // Cut-through rule, checked at the decision
      cut_through = reason == WTS_DROP_NONE && stream % 2 == 0 && !gen.rcv_en;
      for (int egress = 0; egress < num_ports; egress++) begin
        int tc = traffic_class(egress, prio);
        if (!dest[egress]) continue;
        if (!port_ctrl[egress][WTS_PORT_CTRL_CUT_THROUGH] ||
            port_ctrl[egress][WTS_PORT_CTRL_SPEED_LSB+:2] > port_ctrl[p][WTS_PORT_CTRL_SPEED_LSB+:2] ||
            (class_max_sdu[egress][tc] != 0 && class_max_sdu[egress][tc] < max_len[p] - FCS_BYTES))
          cut_through = 0;
      end
      header_drop = reason != WTS_DROP_NONE;
      strip_mask = h.rtag ? (gen.strip & dest) : 0;
      insert_mask = (gen.gen_en && !h.rtag) ? dest : 0;

      // Stream filter and meter at the end of the frame
      sdu_over = applies && !rx_error && filters[h.handle].max_sdu != 0 &&
          stored.size() > filters[h.handle].max_sdu;
      octet_drop = applies && filters[h.handle].gate_en && !blocked && !gated && !sdu_over &&
          !rx_error && octets_exceeded;
      octets_exceeded = 0;
      meter_drop = 0;
      if (applies && filters[h.handle].meter_en && !blocked && !gated && !sdu_over && !rx_error &&
          !octet_drop) begin
        int m = filters[h.handle].meter_id;
        longint charge = 1024 * longint'(stored.size() + FCS_BYTES);
        if (charge <= meters[m].committed) begin
          meters[m].committed -= charge;
        end else if (charge <= meters[m].excess) begin
          meters[m].excess -= charge;
          meter_drop = meters[m].drop_yellow;
        end else begin
          meter_drop = 1;
        end
      end
      if (applies) begin
        filter_matching[h.handle]++;
        if (!blocked && !gated && !sdu_over && !octet_drop && !meter_drop && !rx_error)
          filter_passing[h.handle]++;
        if (sdu_over) filter_sdu_drop[h.handle]++;
        if ((gated && !sdu_over) || octet_drop) filter_gate_drop[h.handle]++;
        if (meter_drop) filter_meter_drop[h.handle]++;
      end
      if (sdu_over && filters[h.handle].block_en) begin
        if (!filters[h.handle].blocked) blocked_events++;
        filters[h.handle].blocked = 1;
      end

      // Final verdict, header reasons first
      if (reason == WTS_DROP_NONE) begin
        if (rx_error) reason = WTS_DROP_RX_ERROR;
        else if (sdu_over) reason = WTS_DROP_PSFP_SDU;
        else if (octet_drop) reason = WTS_DROP_PSFP_GATE;
        else if (meter_drop) reason = WTS_DROP_PSFP_METER;
        else if (gen.rcv_en && recoveries[gen.rcv_index].en && !recover(
                gen.rcv_index, h.rtag, h.rtag_seq
            ))
          reason = WTS_DROP_FRER_DISCARD;
      end
      verdict.reason = reason;
      verdict.cut_through = cut_through;
      if (reason != WTS_DROP_NONE) begin
        drops[p][reason]++;

        // A cut-through copy is under way and leaves with the error marker
        if (header_drop || !cut_through) return verdict;
      end
      verdict.dest = dest;

      // One copy per destination
      for (int egress = 0; egress < num_ports; egress++) begin
        wts_copy copy;
        if (!dest[egress]) continue;
        copy = new();
        copy.port = egress;
        copy.tc = traffic_class(egress, prio);
        copy.ingress_stream = stream;
        copy.frame_id = frame.id;
        copy.cut_through = cut_through;
        queue_offered[egress][copy.tc]++;
        if (!cut_through && class_max_sdu[egress][copy.tc] != 0 &&
            stored.size() > class_max_sdu[egress][copy.tc]) begin
          queue_drops[egress][copy.tc]++;
          verdict.queue_drops++;
          continue;
        end
        copy.stream = 2 * egress +
            ((preempt_active(egress) && preempt_classes[egress][copy.tc]) ? 1 : 0);
        edit(stored, h, egress, untag[egress], strip_mask[egress], insert_mask[egress], seq, copy);
        copy.ingress = frame;
        copy.err = reason != WTS_DROP_NONE;
        if (copy.err) begin
          tx_errors[egress]++;
        end else begin
          tx_frames[egress]++;
          tx_octets[egress] += copy.data.size() + FCS_BYTES;
        end
        verdict.copies.push_back(copy);
      end
      return verdict;
    endfunction

    // Ingress timestamp and residence value of a frame, from its strobe
    function bit [111:0] ingress_time(input wts_frame frame);
      longint at = frame.sof_cycle;
      logic signed [127:0] count = wts_time_log::total(time_log.time_at[at]) +
          $signed({64'b0, time_log.subcycle(at, frame.sof_offset)}) -
          $signed({64'b0, 64'(rx_latency[frame.stream/2]) << 16});
      return wts_time_log::from_total(count);
    endfunction

    function bit [63:0] ingress_resid(input wts_frame frame);
      longint at = frame.sof_cycle;
      return time_log.resid_at[at] + time_log.subcycle(at, frame.sof_offset) -
          (64'(rx_latency[frame.stream/2]) << 16);
    endfunction

    // Correction field of a one-step copy whose first word was taken in a cycle
    function bit [63:0] one_step_field(input wts_copy copy, input longint accepted);
      bit [63:0] resid_out = time_log.resid_at[accepted] + (64'(tx_latency[copy.port]) << 16);
      bit [63:0] residence = resid_out - ingress_resid(copy.ingress);
      return 64'(copy.correction_in) + (residence >> 16);
    endfunction

    // Egress timestamp of a two-step frame, from the strobe of the egress MAC
    function bit [111:0] egress_time(input wts_frame seen);
      longint at = seen.tx_sof_cycle;
      return wts_time_log::from_total(
          wts_time_log::total(time_log.time_at[at]) +
          $signed({64'b0, time_log.subcycle(at, seen.tx_sof_offset)}));
    endfunction

    // A copy refused at admission or flushed is a copy drop of its queue
    function void refuse(input wts_copy copy);
      queue_drops[copy.port][copy.tc]++;
      tx_frames[copy.port]--;
      tx_octets[copy.port] -= copy.data.size() + FCS_BYTES;
    endfunction
  endclass

  // Scoreboard of the egress streams
  class wts_scoreboard;
    wts_copy expected[MAX_STREAMS][$];
    wts_copy matched[$];
    int unexpected;
    // Set by tests that check one-step corrections against the time log
    wts_model model;
    // Set by tests whose frames have more than one outcome, which they judge themselves
    bit collect_unmatched;
    wts_frame unmatched[$];
    // Set by tests that lose whole frames they cannot predict, which settle the order later
    bit defer_order;
    wts_copy order_doubts[$];
    string order_notes[$];

    function void add(input wts_verdict verdict);
      foreach (verdict.copies[i]) expected[verdict.copies[i].stream].push_back(verdict.copies[i]);
    endfunction

    function int pending();
      int count = 0;
      foreach (expected[s]) count += expected[s].size();
      return count;
    endfunction

    static function bit same(input byte unsigned a[$], input byte unsigned b[$]);
      if (a.size() != b.size()) return 0;
      foreach (a[i]) if (a[i] != b[i]) return 0;
      return 1;
    endfunction

    // A one-step correction field is left out of the match and checked after it
    function bit copy_matches(input wts_copy copy, input wts_frame frame);
      if (copy.err != frame.err || copy.data.size() != frame.data.size()) return 0;
      foreach (copy.data[i]) begin
        if (model != null && copy.one_step && i >= copy.correction_pos &&
            i < copy.correction_pos + 8)
          continue;
        if (copy.data[i] != frame.data[i]) return 0;
      end
      return 1;
    endfunction

    function void check_correction(input wts_copy copy, input wts_frame frame);
      bit [63:0] expected_field;
      bit [63:0] seen_field;
      if (model == null || !copy.one_step) return;
      if (!time_log.known(copy.ingress.sof_cycle) || !time_log.known(frame.first_cycle)) begin
        check(0, $sformatf("frame %0d: time base not recorded for its correction", copy.frame_id));
        return;
      end
      expected_field = model.one_step_field(copy, frame.first_cycle);
      for (int i = 0; i < 8; i++) seen_field = {seen_field[55:0], frame.data[copy.correction_pos+i]};
      check(seen_field == expected_field, $sformatf(
            "tx stream %0d: frame %0d correction %016x, expected %016x (in %016x, residence %0d ns)",
            frame.stream,
            copy.frame_id,
            seen_field,
            expected_field,
            copy.correction_in,
            longint'(expected_field - 64'(copy.correction_in)) >>> 16
            ));
      copy.correction = longint'(expected_field);
      for (int i = 0; i < 8; i++) copy.data[copy.correction_pos+i] = expected_field[63-8*i-:8];
    endfunction

    function void observe(input wts_frame frame);
      int s = frame.stream;
      int found = -1;
      foreach (expected[s][i]) begin
        if (copy_matches(expected[s][i], frame)) begin
          found = i;
          break;
        end
      end
      if (found < 0 && collect_unmatched) begin
        unmatched.push_back(frame);
        return;
      end
      if (found < 0) begin
        int other = s ^ 1;
        string where = "";
        foreach (expected[other][i])
        if (same(expected[other][i].data, frame.data)) where = " (expected on the other stream)";
        unexpected++;
        check(0, $sformatf(
              "tx stream %0d: unexpected frame%s, %0d bytes, err %0d: %s",
              s,
              where,
              frame.data.size(),
              frame.err,
              frame.hex(
                  96
              )
              ));
        if (expected[s].size() != 0)
          note($sformatf(
               "  oldest expected on stream %0d: frame %0d, %0d bytes: %s",
               s,
               expected[s][0].frame_id,
               expected[s][0].data.size(),
               hex_of(
                   expected[s][0].data
               )
               ));
        return;
      end

      // Frames of one ingress stream and class leave in order
      for (int i = 0; i < found; i++) begin
        if (expected[s][i].ingress_stream == expected[s][found].ingress_stream &&
            expected[s][i].tc == expected[s][found].tc) begin
          string text = $sformatf(
              "tx stream %0d: frame %0d from stream %0d left before frame %0d",
              s,
              expected[s][found].frame_id,
              expected[s][found].ingress_stream,
              expected[s][i].frame_id
          );
          if (defer_order) begin
            order_doubts.push_back(expected[s][i]);
            order_notes.push_back(text);
          end else begin
            check(0, text);
          end
          break;
        end
      end
      check(1, "");
      check_correction(expected[s][found], frame);
      expected[s][found].seen = frame;
      matched.push_back(expected[s][found]);
      expected[s].delete(found);
    endfunction

    static function string hex_of(input byte unsigned bytes[$]);
      string text = "";
      foreach (bytes[i]) begin
        if (i >= 96) begin
          text = {text, "..."};
          break;
        end
        text = {text, $sformatf("%02x", bytes[i])};
        if (i % 4 == 3) text = {text, " "};
      end
      return text;
    endfunction

    // An overtaken copy that left after all was reordered, one that was lost was not
    function void settle_order();
      foreach (order_doubts[i]) if (order_doubts[i].seen != null) check(0, order_notes[i]);
      order_doubts = {};
      order_notes = {};
      defer_order = 0;
    endfunction

    // Take back the expectation of one copy that the switch refuses
    function void withdraw(input wts_copy copy);
      foreach (expected[copy.stream][i]) begin
        if (expected[copy.stream][i] == copy) begin
          expected[copy.stream].delete(i);
          return;
        end
      end
    endfunction

    function void clear();
      foreach (expected[s]) expected[s] = {};
      matched = {};
      unexpected = 0;
    endfunction

    function void report_missing();
      foreach (expected[s]) begin
        foreach (expected[s][i]) begin
          check(0, $sformatf(
                "tx stream %0d: frame %0d from stream %0d never left (%0d bytes)",
                s,
                expected[s][i].frame_id,
                expected[s][i].ingress_stream,
                expected[s][i].data.size()
                ));
        end
        expected[s] = {};
      end
    endfunction
  endclass

endpackage

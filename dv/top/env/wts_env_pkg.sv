// Top-level testbench environment

package wts_env_pkg;

  localparam int MAX_PORTS = 12;
  localparam int MAX_STREAMS = 2 * MAX_PORTS;
  localparam int FCS_BYTES = 4;
  localparam int WIRE_OVERHEAD = 20;
  localparam real CORE_GBPS = 24.576;

  // Core cycles since time zero, counted at every rising clock edge
  longint cycle;

  // Triggered at every falling clock edge, where class code drives and samples
  event tick;

  // Core reset request, and whether the egress monitor runs
  bit core_reset;
  bit monitor_on;

  // AXI4-Lite accesses waiting for the master
  class wts_axil_request;
    bit write;
    logic [19:0] addr;
    logic [31:0] data;
    logic [3:0] strb;
    logic [1:0] resp;
    bit release_reset;
    // Port whose receive ready must be high before the request is raised, -1 for none
    int after_port_ready = -1;
    // First cycle in which the request may be raised, and a write with both channels at once,
    // for accesses timed to the cycle
    longint not_before = -1;
    bit together;
    longint raised;
    bit done;
  endclass

  wts_axil_request axil_requests[$];

  // Express receive ready of every port, as it stands in the current cycle, and the
  // cycle in which it last rose
  bit [MAX_PORTS-1:0] rx_ready_now;
  longint rx_ready_rise[MAX_PORTS];

  // Cycle in which the reset request of each port last rose (csr_port_rst_req of wts_top)
  longint reset_request_rise[MAX_PORTS];

  // Line rate of every port in Mb/s, shared by the MAC models
  int port_mbps[MAX_PORTS];

  // Check tally
  int passed;
  int failed;
  int fail_print_limit = 60;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= fail_print_limit) $display("[%0d] FAIL: %s", cycle, what);
      if (failed == fail_print_limit) $display("[%0d] further failures are counted only", cycle);
    end
  endfunction

  function automatic void note(input string what);
    $display("[%0d] %s", cycle, what);
  endfunction

  // Ethernet frame as seen at a MAC client interface, without FCS
  class wts_frame;
    byte unsigned data[$];
    int id;
    int stream;
    bit bad_fcs;
    bit mac_error;
    bit err;
    int sof_offset;
    longint sof_cycle;
    longint first_cycle;
    longint last_cycle;
    // Ingress cycle of the word with byte 64, egress cycle of the first valid word
    longint byte64_cycle;
    longint valid_cycle;
    // Egress cycle of every accepted word
    longint accept_cycles[$];
    // Start-of-frame strobe of the egress MAC
    longint tx_sof_cycle;
    int tx_sof_offset;
    // Bytes of a runt that reach the wire, FCS included, when it is cut short (0 for whole)
    int wire_limit;
    // Time in ns at which an express frame and its gap end on the line of the MAC model, -1
    // when the time log did not record its start
    real wire_end;

    function new();
      id = -1;
      wire_limit = 0;
      stream = -1;
      bad_fcs = 0;
      mac_error = 0;
      err = 0;
    endfunction

    function wts_frame clone();
      wts_frame other = new();
      other.data = data;
      other.id = id;
      other.stream = stream;
      other.bad_fcs = bad_fcs;
      other.mac_error = mac_error;
      other.err = err;
      other.wire_limit = wire_limit;
      return other;
    endfunction

    function bit [47:0] da();
      return {data[0], data[1], data[2], data[3], data[4], data[5]};
    endfunction

    function bit [47:0] sa();
      return {data[6], data[7], data[8], data[9], data[10], data[11]};
    endfunction

    function string hex(input int limit = 80);
      string text = "";
      for (int i = 0; i < data.size() && i < limit; i++) begin
        text = {text, $sformatf("%02x", data[i])};
        if (i % 4 == 3) text = {text, " "};
      end
      if (data.size() > limit) text = {text, "..."};
      return text;
    endfunction
  endclass

  // CRC-32 of IEEE 802.3, returned as the FCS value (bits 7:0 go first)
  function automatic bit [31:0] crc32(input byte unsigned bytes[$]);
    bit [31:0] crc = 32'hFFFF_FFFF;
    foreach (bytes[i]) begin
      crc ^= 32'(bytes[i]);
      repeat (8) crc = crc[0] ? ((crc >> 1) ^ 32'hEDB8_8320) : (crc >> 1);
    end
    return ~crc;
  endfunction

  // Frame bytes on the wire, FCS appended and broken when asked
  function automatic void wire_bytes(input wts_frame frame, output byte unsigned bytes[$]);
    bit [31:0] fcs;
    bytes = frame.data;
    fcs   = crc32(frame.data);
    if (frame.bad_fcs) fcs ^= 32'h0000_0100;
    for (int i = 0; i < FCS_BYTES; i++) bytes.push_back(fcs[8*i+:8]);
    if (frame.wire_limit > 0) while (bytes.size() > frame.wire_limit) void'(bytes.pop_back());
  endfunction

  // Frames offered to the rx streams and frames collected from the tx streams
  wts_frame rx_pending[MAX_STREAMS][$];
  bit rx_busy[MAX_STREAMS];
  wts_frame tx_collected[MAX_STREAMS][$];
  bit tx_open[MAX_STREAMS];
  longint tx_last_activity;

  // Merge sublayer settings per port
  int tx_stall_percent[MAX_PORTS];
  bit tx_blocked[MAX_PORTS];
  bit [1:0] tx_verify_status[MAX_PORTS];
  bit tx_preempt_active[MAX_PORTS];
  longint tx_hold_cycles[MAX_PORTS];
  int tx_preemptions[MAX_PORTS];

  // Transmit MAC that takes words as fast as the transmit contract allows, with random
  // holds so that a full allowance of 8 words comes as a burst in mid-frame
  bit tx_contract_bursts[MAX_PORTS];
  // Count the first word of a frame as word 1 in the contract bound, the other reading of the
  // transmit contract, set with +tx_contract_from_one
  bit tx_contract_from_one;
  int tx_burst_hold_percent[MAX_PORTS];
  // Longest run of words accepted in consecutive cycles, and holds started in mid-frame
  int tx_longest_run[MAX_PORTS];
  longint tx_holds_in_frame[MAX_PORTS];

  // rx ready is expected high while a port is in operation
  bit rx_expect_ready[MAX_PORTS];
  int rx_gap_cycles[MAX_STREAMS];

  // The two rx streams of a port share one wire, free from this time on (1/256 cycle)
  longint rx_wire_free[MAX_PORTS];

  // A port whose MAC delivers each stream on its own time line, as a MAC with receive
  // buffers may, so that both streams can present words in one cycle
  bit rx_own_timelines[MAX_PORTS];

  // Cycle in which the next frame of a stream presents the word with byte 64, 0 for any
  longint rx_byte64_at[MAX_STREAMS];

  // Receive preemption: an express frame may interrupt the preemptable frame on the wire,
  // which then pauses from each recorded start (1/256 cycle) for the recorded length
  bit rx_preempt_enable[MAX_PORTS];
  longint rx_pmac_start[MAX_PORTS];
  longint rx_pause_from[MAX_PORTS][$];
  longint rx_pause_length[MAX_PORTS][$];

  function automatic bit rx_idle();
    for (int s = 0; s < MAX_STREAMS; s++) if (rx_pending[s].size() != 0 || rx_busy[s]) return 0;
    return 1;
  endfunction

  // Frame builder: DA, SA, a list of 32-bit tags, EtherType, payload length
  function automatic wts_frame make_frame(input bit [47:0] da, input bit [47:0] sa,
                                          input bit [31:0] tags[$], input bit [15:0] etype,
                                          input int length, input int id);
    wts_frame frame = new();
    for (int i = 5; i >= 0; i--) frame.data.push_back(da[8*i+:8]);
    for (int i = 5; i >= 0; i--) frame.data.push_back(sa[8*i+:8]);
    foreach (tags[t]) for (int i = 3; i >= 0; i--) frame.data.push_back(tags[t][8*i+:8]);
    frame.data.push_back(etype[15:8]);
    frame.data.push_back(etype[7:0]);

    // Mark the payload with the frame id, then a counting pattern
    for (int i = 3; i >= 0; i--) frame.data.push_back(8'(id >> (8 * i)));
    while (frame.data.size() < length) frame.data.push_back(8'(frame.data.size() ^ id));
    while (frame.data.size() > length && length > 0) void'(frame.data.pop_back());
    frame.id = id;
    return frame;
  endfunction

  function automatic bit [31:0] ctag(input int pcp, input int vid, input bit dei = 0);
    return {16'h8100, 3'(pcp), dei, 12'(vid)};
  endfunction

  function automatic bit [31:0] stag(input int pcp, input int vid, input bit dei = 0);
    return {16'h88A8, 3'(pcp), dei, 12'(vid)};
  endfunction

  function automatic bit [47:0] station(input int index);
    return 48'h02_00_00_00_00_00 | 48'(index);
  endfunction

  // pcap files, microsecond or nanosecond, little or big endian
  function automatic int read_pcap(input string path, output wts_frame frames[$]);
    int fd;
    byte unsigned header[24];
    bit swap;
    frames = {};
    fd = $fopen(path, "rb");
    if (fd == 0) return -1;
    foreach (header[i]) header[i] = 8'($fgetc(fd));
    if ({header[3], header[2], header[1], header[0]} inside {32'hA1B2C3D4, 32'hA1B23C4D}) begin
      swap = 0;
    end else if ({header[0], header[1], header[2], header[3]} inside {32'hA1B2C3D4, 32'hA1B23C4D})
    begin
      swap = 1;
    end else begin
      $fclose(fd);
      return -1;
    end
    forever begin
      byte unsigned record[16];
      int code;
      int length;
      wts_frame frame;
      code = $fgetc(fd);
      if (code < 0) break;
      record[0] = 8'(code);
      for (int i = 1; i < 16; i++) record[i] = 8'($fgetc(fd));
      length = swap ? {record[8], record[9], record[10], record[11]}
                    : {record[11], record[10], record[9], record[8]};
      frame = new();
      frame.id = frames.size();
      for (int i = 0; i < length; i++) frame.data.push_back(8'($fgetc(fd)));
      frames.push_back(frame);
    end
    $fclose(fd);
    return frames.size();
  endfunction

  class wts_pcap_writer;
    int fd;
    int count;

    function new(input string path);
      fd = $fopen(path, "wb");
      count = 0;
      if (fd == 0) begin
        check(0, {"cannot open ", path});
        return;
      end

      // Nanosecond magic, version 2.4, snap length 65535, Ethernet
      put32(32'hA1B2_3C4D);
      put32(32'h0004_0002);
      put32(0);
      put32(0);
      put32(65535);
      put32(1);
    endfunction

    function void put32(input bit [31:0] value);
      for (int i = 0; i < 4; i++) $fwrite(fd, "%c", value[8*i+:8]);
    endfunction

    function void write(input wts_frame frame, input longint time_ns);
      if (fd == 0) return;
      put32(32'(time_ns / 1000000000));
      put32(32'(time_ns % 1000000000));
      put32(frame.data.size());
      put32(frame.data.size());
      foreach (frame.data[i]) $fwrite(fd, "%c", frame.data[i]);
      count++;
    endfunction

    function void close();
      if (fd != 0) $fclose(fd);
      fd = 0;
    endfunction
  endclass

  // Distributed time of every recorded cycle, with the increment that produced
  // it and a residence count that is never stepped
  class wts_time_log;
    bit recording;
    bit [111:0] time_at[longint];
    bit [39:0] increment_at[longint];
    bit [63:0] resid_at[longint];
    bit [8*MAX_PORTS-1:0] gates_at[longint];
    longint step_cycles[$];
    logic signed [127:0] step_jumps[$];

    // Time as one count of 2^-32 ns
    static function logic signed [127:0] total(input bit [111:0] value);
      logic signed [127:0] seconds = $signed({80'b0, value[111:64]});
      logic signed [127:0] nanoseconds = $signed({96'b0, value[63:32]});
      return ((seconds * 128'sd1000000000 + nanoseconds) <<< 32) + $signed({96'b0, value[31:0]});
    endfunction

    static function bit [111:0] from_total(input logic signed [127:0] count);
      logic signed [127:0] nanoseconds = count >>> 32;
      bit [111:0] value;
      value[31:0] = count[31:0];
      value[63:32] = 32'(nanoseconds % 128'sd1000000000);
      value[111:64] = 48'(nanoseconds / 128'sd1000000000);
      return value;
    endfunction

    function void clear();
      time_at.delete();
      increment_at.delete();
      resid_at.delete();
      gates_at.delete();
      step_cycles = {};
      step_jumps = {};
    endfunction

    // A change outside 0.5 to 16 ns is a step, and the increment then stays as before
    function void sample(input longint now, input bit [111:0] value);
      logic signed [127:0] change;
      if (!recording) return;
      time_at[now] = value;
      if (!time_at.exists(now - 1)) begin
        increment_at[now] = 0;
        resid_at[now] = 0;
        return;
      end
      change = total(value) - total(time_at[now-1]);
      if (change >= 128'sh8000_0000 && change < 128'sh10_0000_0000) begin
        increment_at[now] = 40'(change);
      end else begin
        increment_at[now] = increment_at[now-1];
        step_cycles.push_back(now);
        step_jumps.push_back(change - $signed({88'b0, increment_at[now-1]}));
      end
      resid_at[now] = resid_at[now-1] + 64'(increment_at[now]);
    endfunction

    function void sample_gates(input longint now, input bit [8*MAX_PORTS-1:0] gates);
      if (recording) gates_at[now] = gates;
    endfunction

    function bit known(input longint at);
      return time_at.exists(at) && time_at.exists(at - 1);
    endfunction

    // Whole nanoseconds of a recorded cycle
    function longint nanoseconds(input longint at);
      return longint'(total(time_at[at]) >>> 32);
    endfunction

    // (offset * addend) >> 8 of a strobe
    function bit [63:0] subcycle(input longint at, input int offset);
      return 64'((64'(offset) * 64'(increment_at[at])) >> 8);
    endfunction
  endclass

  wts_time_log time_log = new();

  // Cycle count to nanoseconds at 384 MHz
  function automatic longint cycle_ns(input longint cycles);
    return (cycles * 1000) / 384;
  endfunction

endpackage

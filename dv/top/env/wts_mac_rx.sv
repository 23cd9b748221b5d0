// MAC client model for one receive stream

module wts_mac_rx #(
    parameter int STREAM = 0
) (
    input logic clk,
    input logic rst_n,
    input logic tready,
    output logic tvalid,
    output logic [63:0] tdata,
    output logic [7:0] tkeep,
    output logic tlast,
    output logic tuser,
    output logic sof,
    output logic [7:0] sof_offset
);

  import wts_env_pkg::*;

  localparam int PORT = STREAM / 2;
  localparam bit PREEMPTABLE = STREAM % 2;
  // mCRC of the interrupted fragment and the preamble of its continuation
  localparam int FRAGMENT_OVERHEAD = 12;

  // Times are kept in 1/256 of a core cycle
  wts_frame frame;
  byte unsigned bytes[$];
  longint start_time;
  longint next_start;
  real byte_time;
  int word_index;
  int word_count;
  longint now;
  bit taken;
  bit stall_reported;

  function automatic longint word_ready(input int index);
    int last_byte = (index + 1) * 8;
    longint ready_at;
    if (last_byte > bytes.size()) last_byte = bytes.size();
    ready_at = start_time + longint'($ceil(last_byte * byte_time));

    // Shift the bytes that follow each express interruption
    if (PREEMPTABLE)
      foreach (rx_pause_from[PORT][i])
        if (ready_at > rx_pause_from[PORT][i]) ready_at += rx_pause_length[PORT][i];
    return ready_at;
  endfunction

  function automatic bit interrupts();
    if (PREEMPTABLE || !rx_preempt_enable[PORT] || !rx_busy[STREAM+1]) return 0;
    return start_time < rx_wire_free[PORT] &&
        start_time >= rx_pmac_start[PORT] + longint'($ceil(64 * byte_time));
  endfunction

  function automatic longint paused_total();
    longint total = 0;
    if (PREEMPTABLE) foreach (rx_pause_length[PORT][i]) total += rx_pause_length[PORT][i];
    return total;
  endfunction

  task automatic present_word(input int index);
    tvalid = 1'b1;
    tdata  = '0;
    tkeep  = '0;
    for (int i = 0; i < 8; i++) begin
      if (index * 8 + i < bytes.size()) begin
        tdata[8*i+:8] = bytes[index*8+i];
        tkeep[i] = 1'b1;
      end
    end
    tlast = (index == word_count - 1);
    tuser = tlast && frame.mac_error;
  endtask

  task automatic idle_outputs();
    tvalid = 1'b0;
    tdata  = '0;
    tkeep  = '0;
    tlast  = 1'b0;
    tuser  = 1'b0;
  endtask

  initial begin
    idle_outputs();
    sof = 1'b0;
    sof_offset = '0;
    frame = null;
    next_start = 0;
    rx_busy[STREAM] = 0;
    rx_wire_free[PORT] = 0;

    forever begin
      // Sample the handshake of the cycle that ends here
      @(posedge clk);
      taken = tvalid && tready;
      if (!rst_n) begin
        if (frame != null)
          note($sformatf("rx stream %0d: frame %0d cut by reset", STREAM, frame.id));
        frame = null;
        rx_busy[STREAM] = 0;
      end else if (taken && frame != null) begin
        if (word_index == 0) frame.first_cycle = now;
        if (word_index == 7) frame.byte64_cycle = now;
        word_index++;
        if (word_index == word_count) begin
          frame.last_cycle = now;
          next_start = start_time + longint'($ceil((bytes.size() + WIRE_OVERHEAD) * byte_time)) +
              paused_total() + 256 * rx_gap_cycles[STREAM];
          frame = null;
          rx_busy[STREAM] = 0;
        end
      end else if (tvalid && !tready && rx_expect_ready[PORT]) begin
        if (!stall_reported)
          check(0, $sformatf("rx stream %0d: tready low during operation", STREAM));
        stall_reported = 1;
      end

      // Drive the next cycle
      @(negedge clk);
      now = cycle;
      sof = 1'b0;
      if (!rst_n) begin
        idle_outputs();
        continue;
      end

      // Start the next frame at a random point of the wire
      if (frame == null && rx_pending[STREAM].size() != 0) begin
        longint earliest;
        frame = rx_pending[STREAM].pop_front();
        rx_busy[STREAM] = 1;
        wire_bytes(frame, bytes);
        byte_time  = 256.0 * 8.0 * (CORE_GBPS / 64.0) / (real'(port_mbps[PORT]) / 1000.0);
        earliest   = now * 256 + longint'($urandom_range(0, 255));
        start_time = (next_start > earliest) ? next_start : earliest;

        // Place the word with byte 64 in the cycle a test asks for
        if (rx_byte64_at[STREAM] != 0) begin
          automatic int head_bytes = (bytes.size() < 64) ? bytes.size() : 64;
          start_time = rx_byte64_at[STREAM] * 256 - longint'($ceil(head_bytes * byte_time));
          check(start_time >= now * 256 && (rx_wire_free[PORT] <= start_time || interrupts() ||
                                            rx_own_timelines[PORT]),
                $sformatf(
                "rx stream %0d: frame %0d cannot reach byte 64 in cycle %0d",
                STREAM,
                frame.id,
                rx_byte64_at[STREAM]
                ));
          if (start_time < now * 256) start_time = now * 256;
          rx_byte64_at[STREAM] = 0;
        end

        // Take the wire of the port, so both streams together stay within the line rate.
        // An express frame may instead interrupt a preemptable frame past its first 64 bytes.
        // A stream on its own time line keeps only its own spacing.
        if (rx_own_timelines[PORT]) begin
          rx_wire_free[PORT] = 0;
        end else if (interrupts()) begin
          automatic longint pause = longint'($ceil(
              (bytes.size() + WIRE_OVERHEAD + FRAGMENT_OVERHEAD) * byte_time));
          rx_pause_from[PORT].push_back(start_time);
          rx_pause_length[PORT].push_back(pause);
          rx_wire_free[PORT] += pause;
        end else begin
          if (rx_wire_free[PORT] > start_time) start_time = rx_wire_free[PORT];
          rx_wire_free[PORT] = start_time +
              longint'($ceil((bytes.size() + WIRE_OVERHEAD) * byte_time));
        end
        if (PREEMPTABLE) begin
          rx_pmac_start[PORT] = start_time;
          rx_pause_from[PORT] = {};
          rx_pause_length[PORT] = {};
        end
        word_index = 0;
        stall_reported = 0;
        word_count = (bytes.size() + 7) / 8;
        frame.stream = STREAM;
        frame.sof_offset = int'(start_time % 256);
        frame.sof_cycle = start_time / 256;
      end

      if (frame != null) begin
        if (now == frame.sof_cycle) begin
          sof = 1'b1;
          sof_offset = 8'(frame.sof_offset);
        end
        if (tvalid && !taken) begin
          // hold the word until it is taken
        end else if (now * 256 >= word_ready(word_index)) begin
          present_word(word_index);
        end else begin
          idle_outputs();
        end
      end else begin
        idle_outputs();
      end
    end
  end

endmodule

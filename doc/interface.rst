Winterthur-TSN interface specification
======================================

Winterthur-TSN is a 12-port time-sensitive Ethernet switch. Every port ends at
the IEEE 802.3 MAC merge service interface with an express and a preemptable
MAC client stream in each direction. Management is a 32-bit AXI4-Lite slave.
Everything runs in one core clock ``clk`` (384 MHz nominal, period 2.604 ns)
with one active-low asynchronous reset ``rst_n``. This document gives what you
see at the ports and registers, fully enough to build a reference model and
tests from it. Sections per unit are included at the end.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Full build
     - Layout build
     - Meaning
   * - ``NUM_PORTS``
     - 12
     - 4
     - Number of ports
   * - ``NUM_CELLS``
     - 8,192
     - 1,024
     - Buffer cells of 128 bytes
   * - ``FAST_PORT_BASE``
     - 8
     - 2
     - First port capable of 5 and 10 Gb/s

Ports from ``FAST_PORT_BASE`` upwards run at 2.5, 5 or 10 Gb/s, the others at
1 or 2.5 Gb/s.

Ports
-----

Vectors hold one field per port, port ``p`` in bits ``[W*p+W-1:W*p]``.
Stream ``s`` of a port is ``2*p`` for express and ``2*p+1`` for preemptable.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Core clock
   * - ``rst_n``
     - in
     - 1
     - Core reset, active low, asynchronous assertion. Its release must be
       synchronous to ``clk`` and meet the input delays of the other inputs,
       for example through ``wts_reset_sync``.
   * - ``rx_e_tvalid``, ``rx_p_tvalid``
     - in
     - P
     - Receive express and preemptable stream, word valid
   * - ``rx_e_tready``, ``rx_p_tready``
     - out
     - P
     - Word accepted. Low only while the core or the port is in reset or
       initializing. A port with receive disabled keeps it high
   * - ``rx_e_tdata``, ``rx_p_tdata``
     - in
     - 64 P
     - Frame bytes, first byte in bits ``[7:0]``, FCS included
   * - ``rx_e_tkeep``, ``rx_p_tkeep``
     - in
     - 8 P
     - Byte enables, contiguous from bit 0. All ones except on the last word
   * - ``rx_e_tlast``, ``rx_p_tlast``
     - in
     - P
     - Last word of the frame
   * - ``rx_e_tuser``, ``rx_p_tuser``
     - in
     - P
     - MAC error, sampled on the last word
   * - ``rx_e_sof``, ``rx_p_sof``
     - in
     - P
     - Start-of-frame strobe, one cycle per frame
   * - ``rx_e_sof_offset``, ``rx_p_sof_offset``
     - in
     - 8 P
     - Sub-cycle offset of the start of frame, in 1/256 of a cycle, valid
       with the strobe
   * - ``tx_e_tvalid``, ``tx_p_tvalid``
     - out
     - P
     - Transmit express and preemptable stream, word valid
   * - ``tx_e_tready``, ``tx_p_tready``
     - in
     - P
     - Word accepted by the MAC
   * - ``tx_e_tdata``, ``tx_p_tdata``
     - out
     - 64 P
     - Frame bytes without FCS, first byte in bits ``[7:0]``
   * - ``tx_e_tkeep``, ``tx_p_tkeep``
     - out
     - 8 P
     - Byte enables, contiguous from bit 0, all ones except on the last word
   * - ``tx_e_tlast``, ``tx_p_tlast``
     - out
     - P
     - Last word of the frame
   * - ``tx_e_tuser``, ``tx_p_tuser``
     - out
     - P
     - Error marker, valid on the last word. The MAC ends the frame with a
       bad FCS
   * - ``tx_e_sof``, ``tx_p_sof``
     - in
     - P
     - Start-of-frame strobe from the MAC when the frame starts on the wire
   * - ``tx_e_sof_offset``, ``tx_p_sof_offset``
     - in
     - 8 P
     - Sub-cycle offset of that start, valid with the strobe
   * - ``mac_hold_req``
     - out
     - P
     - Hold request to the merge sublayer
   * - ``mac_verify_status``
     - in
     - 2 P
     - Verify status of the merge sublayer (see below)
   * - ``s_axil_*``
     - 
     - 
     - AXI4-Lite slave, 20-bit address, 32-bit data, ``awprot`` and
       ``arprot`` ignored
   * - ``irq``
     - out
     - 1
     - Interrupt, active high, level
   * - ``ptp_time_out``
     - out
     - 112
     - Distributed time: seconds ``[111:64]``, nanoseconds ``[63:32]``,
       fraction ``[31:0]``
   * - ``gate_state``
     - out
     - 8 P
     - Operational gate state per port and traffic class, 1 = open
   * - ``ptp_capture_in``
     - in
     - 2
     - Event capture inputs, asynchronous, rising edge, each level held for
       at least two ``clk`` cycles
   * - ``ptp_pps_out``
     - out
     - 1
     - Periodic output

The verify status encodings are 0 disabled (verification not used), 1
verifying, 2 succeeded and 3 failed. Preemption is active on a port when
``PORT_CTRL.PREEMPT_EN`` is set and the status is 0 or 2.

MAC receive contract
--------------------

The MAC delivers one frame at a time per stream, with any gaps between words.
It sends the strobe ``rx_*_sof`` in the cycle of the frame's first word or
earlier, and after the previous frame's last word. The core never deasserts
``rx_*_tready`` while the port is in operation.

MAC transmit contract
---------------------

The core keeps ``tx_*_tvalid`` high from the first word of a frame to its last
word: there is no valid gap inside a frame. A word, once valid, stays valid
and unchanged until accepted. The MAC accepts at most one word per cycle.
Over any window of ``n`` cycles it accepts at most ``ceil(n * R / 24.576
Gb/s) + 8`` words, where ``R`` is the port's line rate. The express
stream's MAC starts a frame on the line no later than the cycle in which it
accepts the frame's first word, or at the end of the frame before with its
gap, and sends it at ``R`` without a pause. The guard band counts the bytes
that the express MAC holds on this rule (see the start control of
``wts_tas``), so a MAC that starts later or pauses can end a frame after its
gate closes. The preemptable
stream's MAC may additionally hold ``tready`` low for any time while the
merge sublayer sends express traffic, including in the middle of a frame.
The MAC gives one ``tx_*_sof`` strobe per frame, in the cycle it accepts the
frame's first word or later, and before it accepts the next frame's first
word on that stream.

Frame processing rules
----------------------

Lengths
~~~~~~~

The frame length is counted from the first byte of the destination address to
the last byte of the FCS. The stored length excludes the FCS. A frame shorter
than 64 bytes is a runt and is dropped on ingress without any other effect
than the runt counter, unless the port's receive is disabled. A runt that
starts while its stream has no free header or end entry, or that fills a beat
while the beat queue is full, is dropped as an overflow and counted in
``RX_OVERFLOW``, not in ``RX_RUNTS``. A frame longer than the port's
``PORT_MAX_LEN`` is oversize: its first ``PORT_MAX_LEN - 4`` bytes are stored
and it is dropped as a receive error. The maximum SDU checks of the stream
filter and of ``CLASS_MAX_SDU`` compare the stored length.

Receive errors
~~~~~~~~~~~~~~

A frame with a bad FCS, a MAC error (``tuser`` on its last word), an oversize
length, or a staging overflow is a receive error. It is never forwarded by
store-and-forward. A cut-through copy already under way leaves with the error
marker on its last word.

Stream numbering and header slots
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The header pipeline runs in two-cycle slots. A header token is issued when a
frame's 64th byte (FCS included) has been received. Express header tokens win
the slot over preemptable ones, and round-robin applies within each group.
While a table command of the parser or the forwarding unit waits, the first
slot of every period of 16 slots carries no header, so that the command gets
a free slot within a known time (see the section of ``wts_csr``). A frame of
one stream waits at most 11 slots for its header slot when all twelve express
streams reach byte 64 together, and at most 12 while a table command waits.

Forwarding
----------

A frame is classified to a VLAN by the outermost tag when that tag is of the
ingress port's type (``PORT_CTRL.STAG``: S-tag 0x88A8, otherwise C-tag
0x8100). That tag is the classified tag and always sits at byte 12. A frame
without it takes ``PORT_VLAN.PVID`` and the default priority. A
priority-tagged frame (classified tag with VID 0) takes the PVID and the PCP
of its tag. The VLAN table gives the member set, the untagged set and the
filtering database (FID) of the VID.

The destination MAC address is looked up in the MAC table under the FID. A
hit gives the destination ports. A miss floods the frame to the VLAN's member
set. The result is always limited to the member set and never contains the
ingress port. Learning, aging, static entries and the table operations are
specified in the section of ``wts_fdb``.

A frame that matches a stream identification entry gets a stream handle. The
stream filter of that handle applies its maximum SDU and blocking rules, and
the generator of that handle adds an R-TAG sequence number and may split the
frame to a port set. These are specified in the sections of ``wts_prs``,
``wts_psfp`` and ``wts_frer``.

Each copy is queued in the traffic class that ``PORT_PCP_MAP`` of the egress
port gives for the frame's priority. The priority is the stream filter's
internal priority value where one is set, and the classified PCP otherwise.

While ``PORT_CTRL.TX_EN`` of an egress port is clear, copies to the port are
still admitted and queued, but none is selected for transmission until the
bit is set again. The queued copies keep counting against the port's and
their classes' cell and descriptor limits, so later copies can be refused
with ``ADMIT_CELLS`` or ``ADMIT_DESC``. A frame already in transmission is
finished, and every copy that the port has dequeued or requested before the
clear still starts, so each of the port's two streams can start up to 5 more
copies after the clear.

Drop reasons
~~~~~~~~~~~~

Every frame that is not forwarded at all, and every copy that is refused or
dropped while other copies of its frame may still leave, has exactly one
reason. Frame drops are counted per ingress port and reason, copy drops per
egress queue, and nothing is counted twice. A frame whose every copy is
refused at admission therefore counts once in the queue of each refused copy
and not as a frame drop. A frame that arrives while its port's receive is
disabled counts as a frame drop with reason ``PORT_DOWN``, and a copy that
the egress discards because its port enters reset counts in the port's
``TX_DISCARDS`` counter (see the csr section).
Where several reasons apply at header time, the first in this table wins. At
the end of the frame the order is receive error, maximum SDU, blocking, stream
gate, meter, recovery.

.. list-table::
   :header-rows: 1

   * - Code
     - Reason
     - Where
     - Meaning
   * - 17
     - ``PARSE``
     - header
     - The header cannot be parsed
   * - 3
     - ``VLAN_INGRESS``
     - header
     - Ingress filtering is on and the ingress port is not a member of the VLAN
   * - 4
     - ``LINK_LOCAL``
     - header
     - Link-local destination (01-80-C2-00-00-00 to -0F) without a static entry
   * - 8
     - ``PSFP_BLOCKED``
     - header, end
     - The stream filter is blocked after an oversize frame
   * - 6
     - ``PSFP_GATE``
     - header
     - The stream gate is closed
   * - 5
     - ``NO_DEST``
     - header
     - No destination port remains
   * - 1
     - ``RX_ERROR``
     - end
     - Bad FCS, MAC error, oversize or staging overflow
   * - 7
     - ``PSFP_SDU``
     - end
     - Stored length above the stream filter's maximum SDU
   * - 9
     - ``PSFP_METER``
     - end
     - The flow meter marked the frame red
   * - 10
     - ``FRER_DISCARD``
     - end
     - The recovery function discarded the frame as a duplicate or rogue
   * - 11
     - ``ADMIT_CELLS``
     - decision
     - A copy found no cells within its queue, port or pool limits
   * - 12
     - ``ADMIT_DESC``
     - decision
     - A copy found no descriptor within its limits
   * - 13
     - ``REPL_FULL``
     - decision
     - The replication FIFO of the frame's pool was full
   * - 14
     - ``BUFFER_FULL``
     - ingress
     - No free cell was left while the frame was being written
   * - 15
     - ``QUEUE_MAX_SDU``
     - queue head
     - A stored copy is longer than ``CLASS_MAX_SDU`` of its class
   * - 16
     - ``PORT_FLUSH``
     - decision, queue
     - The egress port is in reset
   * - 2
     - ``PORT_DOWN``
     - ingress
     - The ingress port's receive is disabled

Cut-through
~~~~~~~~~~~

An egress port with ``PORT_CTRL.CUT_THROUGH`` set sends a copy before the
frame has been received completely when every one of these holds. Otherwise
the frame is stored and forwarded.

- The frame arrived on an express stream.
- Every destination port is in cut-through mode.
- The ingress port's speed code is at least every destination's speed code.
- No recovery function applies to the frame's stream.
- On every destination, ``CLASS_MAX_SDU`` of the copy's class is 0 or at
  least the ingress port's ``PORT_MAX_LEN - 4``.

The last rule exists because a cut-through copy has no length when it is
selected, so its guard band can only rely on the class's maximum SDU. A
cut-through frame that fails after it has started leaves with the error
marker on its last word, and the MAC ends it with a bad FCS. A frame cut for
lack of a cell (``BUFFER_FULL``) fails the same way, and every copy carries
all the bytes stored before the cut.

With the egress idle and its gate open, a cut-through express frame's first
egress word is valid within 64 cycles of the ingress cycle that carried its
64th byte. The budget is 4 cycles in ``wts_rx``, up to 22 cycles of header
slot wait (11 slots), 14 cycles of header pipeline, 6 cycles of commit and
enqueue, up to 10 cycles for the eleventh copy of a multicast frame, and 4
cycles from eligible to the first word, 60 in all. A table command of the
parser or the forwarding unit that waits for a management slot adds up to 2
cycles of slot wait.

Time and timestamps
-------------------

The time base counts seconds (48 bits), nanoseconds (32 bits, wrapping at
10^9) and fractional nanoseconds (32 bits). Every cycle it adds the addend, an
8.32 fixed-point number of nanoseconds (nominal 0x2_9AAA_AAAB at 384 MHz). The
distributed time is visible on ``ptp_time_out``. A free-running residence
counter (32-bit nanoseconds and 32-bit fraction) adds the same increments but
is never stepped or set. Residence times are measured with it, so a step of
the time base while a frame is inside the switch never changes that frame's
correction.

Ingress timestamp
~~~~~~~~~~~~~~~~~

For a frame whose start-of-frame strobe comes in cycle ``c`` with offset
``o``, the ingress timestamp is::

   T_in = time(c) + ((o * addend(c)) >> 8) - PORT_RX_LATENCY

and the ingress residence value is::

   R_in = resid(c) + ((o * addend(c)) >> 8) - PORT_RX_LATENCY   (mod 2^64)

where ``time(c)`` and ``resid(c)`` are the distributed values of cycle ``c``,
``addend(c)`` is the increment that produced them, the shift truncates, and
``PORT_RX_LATENCY`` is a 16.16 number of nanoseconds extended to 32.32. The
nanoseconds of ``T_in`` wrap at 10^9 with a carry or borrow into seconds.

One-step correction
~~~~~~~~~~~~~~~~~~~

In one-step mode (``PORT_CTRL.ONE_STEP``) every PTP event message
(messageType 0 to 3) that leaves the port has its correction field increased
by its residence time. If the MAC accepts the frame's first word in cycle
``a``, then::

   R_out = resid(a) + PORT_TX_LATENCY                      (mod 2^64)
   correction_out = correction_in + ((R_out - R_in) mod 2^64) >> 16

with the correction field read and written as a signed 64-bit number of
2^-16 ns and the shift truncating. In two-step mode frames leave unchanged and
the egress unit reports timestamps through its two-step FIFO (see the section
of ``wts_tx``).

Scheduled traffic
-----------------

Each port has a gate control list of up to 256 entries with a gate state per
traffic class, an interval and an operation (set, set-and-hold,
set-and-release). A gate transition takes effect in the first cycle whose
distributed time reaches its scheduled time, and ``gate_state`` shows it in
that cycle.

A class is a candidate for selection when its queue is not empty, its gate is
open, its credit-based shaper allows it, and, for an express frame while a
list runs, the frame fits before the gate closes. The frame fits when::

   t_start + (max(L + 4, 64) + 20) * 8 / R  <=  t_close

where ``t_start`` is the distributed time of the decision cycle in whole
nanoseconds plus 100 ns, ``L`` is the stored length (``CLASS_MAX_SDU`` for a
cut-through copy, or 1,996 when that is 0), ``R`` the port rate and
``t_close`` the time at which the class's gate next closes. While the
sequencer has not yet read the list as far as that close, it takes an
earlier time, which can only hold a frame back. A preemptable frame needs no guard band
because it can be preempted. While a list runs, an express frame is only
selected when the express stream is idle (``tx_stream_busy`` low). The
section of ``wts_tas`` gives the exact rule.

Entries with set-and-hold raise ``mac_hold_req`` ``PORT_HOLD_ADVANCE`` ns
before they start, and entries with set-and-release lower it
``PORT_RELEASE_ADVANCE`` ns before they start, in the first cycle whose
distributed time reaches that point, while preemption is active.

A configuration change, and the re-anchoring of a list after a time step,
take effect at the first cycle boundary of the new schedule at or after the
request time plus a setup time of 2,000 ns. Every step command of the time
base is a time step for the gate lists and the stream gates, whatever its
size and direction. A change time already in the past
is moved forward by whole admin cycle times to that boundary.

Resets
------

``rst_n`` resets the whole core. While it is low, every AXI4-Lite ready and
every ``rx_*_tready`` is low and every ``tx_*_tvalid`` is low. The MAC
wrappers share ``rst_n`` and discard any open transmit frame when it asserts,
because the core cannot mark a frame while it is itself in reset. After
``rst_n`` rises, the RAM-backed tables are cleared by sweeps. Plain registers
answer from the first cycle after reset. A table command issued before the
sweeps are done keeps ``TBL_STATUS`` busy until they are, and a counter read
is answered only then. ``STATUS`` shows the progress. No ``rx_*_tready`` is high before then.

A per-port reset is requested by setting the port's bit in ``PORT_RESET``.
An egress frame in progress on the port is first ended with an error-marked
last word, held valid until the MAC accepts it. The port then enters reset:
its receive streams discard frames in progress and are not ready from the
first cycle of the reset, its queued copies are released, its shapers are
cleared and its transmit streams are not valid. Copies that had already left
their queue but had not started on the MAC are discarded and counted in
``TX_DISCARDS``, each once, wherever the reset finds them. A frame held ahead
of its dequeue (an express prefetch or an opened cut-through copy) has not
left its queue, so it is not counted there, and its copy is released from
the queue with ``PORT_FLUSH``. An express prefetch that the selection has
released (``tas_pf_release``) has left its queue once its first beat has been
read. ``wts_tx`` then counts it as any other copy, in ``TX_DISCARDS`` or, if it
had started on the MAC, as a sent frame (in ``TX_ERRORS`` when the reset ended
it with the error word), and its drop dequeue in the reset gives no
``PORT_FLUSH`` drop. A released prefetch that has read no beat yet is
released from its queue with ``PORT_FLUSH``. The rest of the switch keeps
running. Copies to the port are dropped with ``PORT_FLUSH`` while it is in
reset. The port leaves reset when software clears its bit and every queued
copy has been released. ``PORT_RESET_STATUS`` shows the ports in reset. The
port's registers keep their values.

Register map
------------

The map is divided into windows. Addresses not listed in a unit's section
answer with SLVERR.

.. list-table::
   :header-rows: 1

   * - Base
     - Size
     - Contents
   * - 0x00000
     - 4 KiB
     - Global registers
   * - 0x01000
     - 4 KiB
     - Table access
   * - 0x02000
     - 4 KiB
     - Time base
   * - 0x03000
     - 4 KiB
     - Egress timestamps
   * - 0x04000
     - 16 KiB
     - Per-port registers, 0x100 per port
   * - 0x08000
     - 16 KiB
     - Per-class registers, 0x100 per port and 0x10 per class
   * - 0x10000
     - 64 KiB
     - Gate control, 0x1000 per port
   * - 0x20000
     - 64 KiB
     - Stream filters, gates and meters
   * - 0x30000
     - 64 KiB
     - Replication and elimination
   * - 0x40000
     - 128 KiB
     - Per-port statistics, 0x400 per port
   * - 0x60000
     - 64 KiB
     - Per-filter statistics, 0x40 per filter
   * - 0x70000
     - 32 KiB
     - Per-recovery-function statistics, 0x80 each
   * - 0x78000
     - 8 KiB
     - Generated-frame counters, 8 bytes per stream handle

The register header ``sw/include/wts_regs.h`` gives the same map for
software.

Unit sections
-------------

.. include:: interface/csr.rst
.. include:: interface/rx.rst
.. include:: interface/ptp.rst
.. include:: interface/prs.rst
.. include:: interface/fdb.rst
.. include:: interface/psfp.rst
.. include:: interface/frer.rst
.. include:: interface/bm.rst
.. include:: interface/qm.rst
.. include:: interface/tas.rst
.. include:: interface/pre.rst
.. include:: interface/tx.rst

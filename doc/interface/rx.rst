wts_rx
======

The receive unit takes the 24 MAC client streams (express and preemptable of
every port), packs their 64-bit words into 256-bit beats, checks and removes
the FCS, and issues beats, header tokens and end tokens to the rest of the
switch. Each stream has its own front end with the packing word, the FCS
check, an end queue and a few beats held in flops. Every beat is staged in a
beat RAM shared by the 24 streams, and beats 0 and 1 of a frame are also
staged in a header RAM. One timestamp pipeline serves all streams and keeps
each frame's timestamps in a timestamp RAM. Shared arbiters put at most one beat
per cycle on the beat bus and one header token and one end token per two-cycle
slot.

Normal operation
----------------

You must present every word but the last with all eight bytes valid. The last
word carries 0 to 8 bytes, valid from byte 0 upwards. ``tuser`` on the last
word marks a MAC error.

A frame is committed when its 64th byte (FCS included) arrives. From then on
its beats may go on the beat bus, and its header token may be issued once its
first beat has been granted (in the same cycle or earlier). The FCS is removed,
so the stored length is the frame length minus 4. Every beat but the last
holds 32 bytes.

The header token carries bytes 0 to 63 as received (including FCS bytes of a
64-byte frame), the stream, the frame tag and the ingress timestamps. The tag
counts the stream's header tokens modulo 16, and the end token repeats it.
Header tokens appear only in cycles with ``rx_slot_first`` high and end tokens
only in the other cycles. ``rx_slot_first`` is 1 in the first cycle after reset
and toggles every cycle.

Frame outcomes
--------------

.. list-table::
   :header-rows: 1

   * - Case
     - Beats and tokens
     - End flags
     - ``rx_stat``
   * - Good frame
     - all, ``err`` 0
     - none
     - good
   * - Bad FCS
     - all, last beat ``err``
     - fcs
     - fcs
   * - ``tuser`` on the last word
     - all, last beat ``err``
     - macerr
     - macerr
   * - Fewer than 64 bytes (runt)
     - none
     - none
     - runt, len 0
   * - More than ``PORT_MAX_LEN`` bytes
     - first ``PORT_MAX_LEN - 4`` bytes, last beat ``err``
     - oversize
     - oversize
   * - Beat queue full after commit
     - cut at the full beat, last beat ``err``
     - overflow
     - overflow
   * - Beat queue full before commit, or no free header or end entry
     - none
     - none
     - overflow, len 0
   * - ``PORT_CTRL.RX_EN`` clear at the first word, a runt included
     - none
     - none
     - down, len 0

An oversize frame ends as soon as its ``PORT_MAX_LEN + 1``-th byte arrives. Its
FCS is not checked and the rest of the frame is discarded. Both fcs and macerr
can be set for one frame. ``PORT_MAX_LEN`` is clamped to 64..2,000.

Timestamps
----------

For a frame whose strobe comes in cycle ``c`` with offset ``o``::

   ts    = ptp_time(c)  + ((o * ptp_addend(c)) >> 8) - PORT_RX_LATENCY
   resid = ptp_resid(c) + ((o * ptp_addend(c)) >> 8) - PORT_RX_LATENCY  (mod 2^64)

The shift truncates. ``PORT_RX_LATENCY`` is 16.16 ns extended to 32.32.
Nanoseconds wrap at 10^9 with a carry or borrow into seconds (module
``wts_ptp_time_add``). The first strobe after a frame's last word belongs to the
next frame, and further strobes before that frame's first word are ignored. A
frame without a strobe is stamped with the cycle of its first word and offset 0.

Latencies
---------

.. list-table::
   :header-rows: 1

   * - Path
     - Cycles
   * - Word accepted to the first possible beat on the bus
     - 3 (input register, commit, registered grant)
   * - Word carrying byte 64 to the header token, no contention
     - 4 or 5, depending on the slot phase
   * - Last word to the last beat
     - 4 (FCS check over two cycles, then the queue)
   * - Strobe to timestamp written
     - 9 plus the wait for the shared pipeline (at most 23), and a first beat
       is not granted before it

Arbitration
-----------

The two staging RAMs share one write grant per cycle, and a beat that is
granted is written to the beat RAM and, if it is beat 0 or 1 of its frame, to
the header RAM in the same cycle. A stream that holds two beats goes first,
then express streams, then preemptable streams, each level round-robin. Until
it is written, a beat stays in the holding flops of its stream, and the beat
bus and the header token take it from there.

Beats on the bus are granted in four levels, round-robin within each:

#. express streams whose head beat is a first beat or whose beat queue holds
   4 or more beats,
#. preemptable streams whose beat queue holds 4 or more beats,
#. other express streams,
#. other preemptable streams.

A preemptable beat therefore never takes the bus from an express beat unless
its stream nears overflow. Header tokens use round-robin among express
streams and, only when no express stream is eligible, round-robin among
preemptable streams, so twelve aligned express frames are all issued within
11 slots of the first. A stream's header token is not issued before the end
token of its previous frame. A header is chosen in the first cycle of the
slot before its own, because its two rows of the header RAM are read one per
cycle. While ``csr_tbl_slot_req`` is high (a table command of the parser or the forwarding
unit waits), the first slot of every period of 16 slots is a management slot
and carries no header, and the twelve are issued within 12 slots.
End tokens and statistics use plain round-robin.

Staging sizes
-------------

.. list-table::
   :header-rows: 1

   * - Storage
     - Entries
     - Where
   * - Header rows (beats 0 and 1)
     - 4 headers per stream
     - Header RAM, 2 rows of 256 bits per header
   * - Beats
     - 8 per stream
     - Beat RAM, 270 bits per beat
   * - Beats waiting for the write port
     - 3 per stream
     - Flops
   * - Timestamps
     - 4 per stream, one per header entry
     - Timestamp RAM, 176 bits each
   * - Time values of past cycles
     - 32 cycles
     - Time ring RAM, 216 bits per cycle
   * - End entries
     - 8 per stream
     - Flops
   * - Statistics records
     - 8 per stream
     - Flops

Each stream owns a fixed region of each RAM (8 beat rows and 8 header rows),
addressed by its stream number and its own pointers, so each RAM holds 192
rows in the full build. The sizes assume every port at its line rate, shared
by its two streams, with each stream sized as if it alone carried the whole
rate. At 384 MHz a 10 Gb/s stream delivers 3.26 bytes per cycle, a beat every
9.8 cycles and a minimum frame every 25.8 cycles (84 bytes on the wire).

Header slots: at most 12 express and about 12 preemptable headers become
pending at once. The management slot, in the worst case of a table command
always waiting, leaves 15 of every 16 slots for headers,
so they are ``0.465 * 16 / 15 = 49.6%`` busy, and any header is issued within
one busy period of ``24 / (1 - 0.496) = 48`` slots, with 3 management slots
among them, 51 slots (102 cycles) in all. In 102 cycles a 10 Gb/s stream
commits at most 3.95 minimum frames, which the 4 header entries hold, because
the frame in progress takes a free entry only when it starts. Express
headers wait at most 13 slots (26 cycles), so they use at most 2 entries.

Beats on the bus: the aligned release of two beats on every stream is at most
48 beats, and the bus drains 0.34 beats per cycle net, so the backlog is gone
within 141 cycles. A stream reaching 4 beats becomes urgent. At most 12
streams can be urgent with 48 beats pending, so an urgent stream is served at
least once every 12 cycles, while it gains at most 1.2 beats in that time. Its
region stays at or below 7 of 8 beats, and the last one is kept for the
closing beat of a frame cut by an overflow.

Write port: the arithmetic of both staging RAMs and the bound on the holding
flops are given in the receive staging section of the design document.

Timestamps: the request order, the wait bound and the depth of the time ring
are given in the receive timestamps section of the design document.

Statistics: a runt of n bytes occupies ``n + 20`` bytes on the wire, so with
shared line rate all ports end at most 0.93 frames per cycle, below the one
record per cycle that ``rx_stat`` takes. A stream waits at most 23 cycles for
its turn, in which a 10 Gb/s stream ends at most 5 frames.

Resets and disabled ports
-------------------------

``tready`` is low in core reset, until ``csr_init_done``, and in every cycle
in which ``csr_port_rst`` is high for the port, starting with the first. It
rises in the cycle after ``csr_port_rst`` falls. A disabled port
(``PORT_CTRL.RX_EN`` clear) keeps ``tready`` high and drops whole frames,
decided at each frame's first word. Each such frame gives one statistics
record with the ``down`` flag, which ``wts_csr`` counts as a frame drop with
reason ``PORT_DOWN``.

When ``csr_port_rst`` rises, a frame in progress on that port ends. If it was
committed, its last beat carries ``err``, holding the words received so far,
and its end token has the macerr flag. If not, nothing is issued. Either way
one macerr statistics record is sent. Frames already complete are issued
normally. After the reset the first accepted word starts a new frame.

Known limits
------------

The staging sizes are derived for 10 Gb/s on every port, because the unit has
no ``FAST_PORT_BASE`` parameter. Traffic above the line rate, such as every
stream sending a word in every cycle, overflows the holding flops within a few
beats.

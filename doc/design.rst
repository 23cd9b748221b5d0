Winterthur-TSN design
=====================

Winterthur-TSN is a shared-buffer, output-queued switch in one core clock.
Frames enter on 24 ingress streams (an express and a preemptable stream per
port), are written once into a cell buffer, get a forwarding decision made on
their first 64 bytes, and leave through per-port queues. Three flows never
wait on each other. Data beats go from ``wts_rx`` straight into the buffer.
Tokens go through the header pipeline, which has a fixed latency and never
stalls. Descriptors go through the queues to the egress, which pulls data
from the buffer at its own pace. This document describes how the units meet.
What you see at the ports and registers is in ``interface.rst``.

.. code-block:: text

    rx streams (24 x 64 bit)
        |
     wts_rx ---- beats, 256 bit, 1 per cycle ----------------------> wts_bm (write)
        |                                                              |
        | header and end tokens, 2-cycle slots                         | cells, links,
        v                                                              | counts, frame info
     wts_prs --+--> wts_fdb ----------------+                          |
               +--> wts_psfp --> wts_frer <--+--- decision, end ------> wts_bm (commit)
                                                                       |
                                               copies, 1 per cycle     v
                                                                    wts_qm (96 queues)
                                                                       | 1 dequeue per cycle
                                         wts_tas + wts_pre (selection per egress stream)
                                                                       |
     tx streams (24 x 64 bit) <--- wts_tx (edit, gearbox) <--- wts_bm (read, 1 beat per cycle)

     wts_ptp: time to rx, psfp, frer, tas, tx       wts_csr: AXI4-Lite, tables, counters, irq

Shared definitions
------------------

Every unit and the testbench include ``rtl/include/wts_defs.vh`` (widths,
record layouts, drop reasons, pipeline latencies) and
``rtl/include/wts_regs.vh`` (register map, table identifiers and
operations). Records between units are packed vectors, and a field is read as
``rec[WTS_X_LSB +: width]``. Byte ``i`` of a frame is in bits ``[8i+7:8i]``
of every data bus. MAC addresses inside records keep their first byte on the
wire in bits ``[47:40]``. Stream ``s`` is ``2*port`` for express and
``2*port+1`` for preemptable.

Beats and tokens
----------------

``wts_rx`` holds the first 64 bytes of each frame in its staging and issues
nothing until byte 64 (FCS included) has arrived, so runts never reach the
buffer. It then sends beats of 32 bytes on the beat bus, at most one per
cycle. Every beat but the last of a frame is full. The FCS is removed. The
buffer always accepts a beat.

The header pipeline runs in two-cycle slots, marked by ``rx_slot_first``. A
header token may only be issued in the first cycle of a slot and an end token
only in the second. For one stream, tokens come in frame order, and a frame's
end token comes after its header token and before the next frame's header
token. The first beat of a frame reaches the buffer no later than its header
token is issued.

Receive staging
---------------

``wts_rx`` stages frames in two RAMs shared by its 24 streams, both behind
``wts_ram_1r1w`` and each with its own write port. The beat RAM takes every
beat and the header RAM takes beats 0 and 1 of every frame, and a beat that
is granted is written to both in the same cycle. Each stream owns 8 rows of
each RAM (8 beats, or 4 headers of 2 rows). In flops a stream keeps its
packing word, CRC, byte counts, end entries and statistics records, its
timestamp request, and the beats that wait for the write port, 3 of them, one
of which is kept for the closing beat of a frame. Timestamps are computed by
one pipeline for all streams and kept in a third RAM (see below).

The write port grants a stream that holds two beats first, then express
streams, then preemptable ones, round-robin at each level. The beat bus
serves express streams first as well: express streams with a first beat or a
backlog of 4 beats, preemptable streams with such a backlog, then the other
express and preemptable streams. The beat bus and
the header token take a beat that is not written yet from the holding flops,
and the header token takes beat 1 from the packing word until the word
after it completes the beat, so the write grant never delays a frame. A
closing beat is pushed into the holding flops when its frame ends and is
written once the FCS check has set its error flag, two cycles later. The
header token reads its two rows in the two cycles before its slot, which
adds one cycle (the RAM read register) to the header path. A beat is read in
its grant cycle, and the beat bus is driven from the RAM's read register
instead of an output register of its own, so the beat path keeps its
latency.

A header is chosen in the cycle in which end tokens are granted and leaves a
cycle after it. A stream whose previous end token has not been granted is
therefore not eligible for a header, so the header of its next frame can
never pass that end token (the order that ``wts_psfp`` and ``wts_frer``
rely on).

.. list-table::
   :header-rows: 1

   * - RAM
     - Rows x bits (full build)
     - Writes per cycle
     - Reads per cycle
   * - Beat RAM
     - 192 x 270
     - 0.66
     - 0.66
   * - Header RAM
     - 192 x 256
     - 0.44
     - at most 1, 2 per header slot
   * - Time ring
     - 32 x 216
     - 1
     - 0.22, at most 1
   * - Timestamp RAM
     - 96 x 176
     - 0.22, at most 1
     - at most 1 per header slot

The rates are those of all ports at 60 Gb/s with 65-byte frames (69 bytes
with the FCS, 89 on the wire): 0.22 frames end per cycle, each with 3 beats,
2 header rows and one timestamp. Header reads come 2 per two-cycle slot at
most, whatever the load.

A stream overflows its staging only when a beat completes while two others
wait for the write port. When all 24 streams complete a beat in one cycle, the
express beats are written within 12 cycles and the preemptable ones within
24, unless a stream holding two beats goes first. A 10 Gb/s port completes a
beat at most every 9.8 cycles, and its two streams share that rate, so at
most one stream of each 10 Gb/s port (four ports in the full build) gains a
second beat within 19.6 cycles. Such a stream is written within 4 cycles,
before its third beat can complete, and slower ports take at least 19.6
cycles per beat. This bound is reasoned, not proved. ``rx_unit`` runs the
case at 1, 2.5, 5 and 10 Gb/s and with a 10 Gb/s preemptable stream under
express load, and ``wts_rx_stream_chk`` asserts that no stream overflows. A
frame that does overflow is still cut with the overflow flag.

Receive timestamps
~~~~~~~~~~~~~~~~~~

The time ring holds the distributed time, the residence value and the addend
of each of the last 32 cycles, one row written every cycle. At a frame's
strobe (or at its first word when it has none) the stream records a request:
the ring row of that cycle, the sub-cycle offset and the header entry that the
frame will take. One request is granted per cycle, express streams first and
the highest port first within each group, because the fast ports have the
highest numbers. The granted request reads its ring row, and the shared
timestamp pipeline writes the timestamp and the residence value to the row of
that stream and header entry in the timestamp RAM 7 cycles after the grant.
The header token reads that row in the second cycle of its choice, beside the
beat 1 row.

A first beat does not go on the beat bus until its frame's timestamp is
written. A header is only eligible once its first beat has been granted, so
no header waits for a timestamp and the header order is unchanged. A
timestamp is written 9 cycles after the strobe plus the wait for the grant.
A 10 Gb/s stream takes at least 17 cycles from the strobe to its 64th byte,
so only a request that waits more than 8 cycles can delay a first beat.

Each port starts at most one frame per 25.8 cycles on each stream at 10 Gb/s
(84 bytes on the wire), so no stream has a second request while others are
served, and a request waits at most 23 cycles, even when all 24 streams start
a frame in the same cycle. The ring keeps a row for 32 cycles, of which the
request's registration and the read take 2, so a wait of up to 29 cycles is
covered. ``wts_rx_stream_chk`` asserts the bound (``a_stamp_ring_age``).

A request still waiting when its stream starts the next frame belongs to a
frame that has ended. If that frame took no header entry (a runt or a dropped
frame), the new request replaces it. If it did, or if all four header entries
are taken, the new request is dropped and its frame would carry a stale
timestamp. Neither can happen at line rate, and ``wts_rx_stream_chk`` asserts
it (``a_stamp_accepted``).

Header pipeline
---------------

Every stage has a fixed, even latency, so the slot phase is the same
everywhere and a stage that sees a header record in cycle ``t`` knows that the
next can come at ``t+2`` at the earliest. Tables on single-port RAMs are read
in fixed phases of the slot, and management, learning and aging use cycles
that no token needs.

.. list-table::
   :header-rows: 1

   * - Record
     - From
     - Cycles after its input
   * - ``prs_ph``, ``prs_end``
     - ``wts_prs``
     - 6 after ``rx_hdr`` and ``rx_end``
   * - ``fdb_fr``
     - ``wts_fdb``
     - 6 after ``prs_ph``
   * - ``psfp_sf``, ``psfp_end``
     - ``wts_psfp``
     - 4 after ``prs_ph`` and ``prs_end``
   * - ``frer_dec``, ``frer_end``
     - ``wts_frer``
     - 8 after ``prs_ph`` and ``prs_end``

The decision therefore leaves 14 cycles after the header token, and a frame's
end record never leaves before its decision. ``wts_frer`` merges the parsed
header, the forwarding result and the filter result into the decision record
and applies the drop reason order of ``interface.rst``.

Buffer, queues and egress
-------------------------

``wts_bm`` allocates cells as beats arrive and keeps per-stream write
contexts with the frames waiting for their decision and end record. At the
decision it admits each copy against the queue, port and pool limits for
cells and descriptors, and settles to the real size at the end record. Copies
go through replication FIFOs to ``wts_qm``, one enqueue per cycle, cut-through
copies first, then scheduled ones, then bulk. A store-and-forward copy is
enqueued when the end record is good, and a cut-through copy at the decision.

``wts_qm`` accepts every enqueue (admission has reserved the descriptor) and
grants at most one dequeue request per cycle. ``wts_tas`` requests a dequeue
for an egress stream only when the buffer's read context for that stream is
free, choosing by strict priority among candidate classes.
``pre_tc_pmac`` tells it which classes belong to the preemptable stream.
``wts_bm`` reads the copies into ``wts_tx`` on one read port, at most one
beat per cycle, within the credits that ``wts_tx`` returns
(``WTS_TX_CREDITS`` beats per stream). One read can serve several copies:
every read context that waits for the same beat of the same frame takes it
(see Shared reads). ``wts_tx`` edits each beat once in one shared pipeline,
then writes each output beat once into a beat store shared by all streams,
from which the streams that took it feed their 256-to-64 gearboxes. The start control of
``wts_tas`` keeps the granted frames of each stream in order and tells
``wts_tx`` when the next one may start, so an express frame never starts
after its latest start time under the guard band and the first word of a
preemptable frame is never valid on a closed gate.

The read side of ``wts_bm`` is made of these modules:

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``wts_bm_read``
     - Read contexts, dequeue and prefetch decode, read eligibility and
       arbitration, beat read issue, cell finish records, read ends of
       cut-through copies
   * - ``wts_bm_read_group``
     - Pair comparisons of the read contexts, takers of the granted beat,
       count of finishing takers per context
   * - ``wts_bm_read_held``
     - Held copies (express prefetches and opened cut-through copies) and
       the cell finishes they owe
   * - ``wts_bm_read_open``
     - Opening of the copies of a cut-through decision, writer lookup
   * - ``wts_bm_read_beat``
     - Registered beat with its frame info on ``bm_rd`` and ``bm_rd_mask``

Shared reads
------------

A multicast frame has one copy per destination, each in its own queue and
read context, and all copies read the same beats from the cell RAM. Reading
them one copy at a time costs one read-port cycle per copy and beat. The
read side therefore lets read contexts that stand at the same beat of the
same frame take that beat together.

Groups
~~~~~~

When the read arbiter picks a context, every other context that waits for
the same beat, the same cell and beat index (so the same frame) with the
same edit bits, and that could read in that cycle takes the beat too.
``bm_rd_mask`` names all of them next to the beat on ``bm_rd``. Each taker
uses one of its credits, moves to the next beat and, at a cell boundary,
follows the same link. The contexts that stand at one beat form a group for
as long as they keep taking the same beats. A context that could not read
(no credit because its port is slower or its MAC is not ready, a port reset,
a held copy at its limit, an abort) stays at its beat while the others move
on. It has left the group and reads on with reads of its own, so no copy
ever waits for a slower one and no stream underruns for the sake of another.
It shares reads again only with contexts that come to stand at its beat,
such as copies that fell behind with it. A read that ends a cell finishes it
for all takers that are not held in one record with the number of copies,
and the release unit's reference count drops by that number at once.

The takers are decided from registered state. Every pair of contexts
compares its cell, beat index and edit bits once, 276 comparisons of 18 bits
in the full build, and the result serves both contexts of the pair. The
comparisons run beside the eligibility and arbitration logic. In the same
cycle, also before the grant, each context counts the takers that would
finish the cell if it were granted: itself and every eligible context that
matches it, leaving out held copies. The arbiter's one-hot grant then only
selects a row of the comparisons with one AND-OR per context, and the count
of that row with one AND-OR of 24 counts into the done FIFO. The read port's
path therefore grows by a few gate levels, and no cell address passes
through a multiplexer and a comparator, and no count of 24 takers is formed,
after the grant.

Opening the copies of a cut-through decision
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Groups are formed from the copies of a cut-through decision. At the commit,
the read side sees every admitted copy with its port, class and edit bits.
A copy whose queue held nothing at the commit, whose port is not in reset
and whose egress stream (express or preemptable from ``pre_tc_pmac``) is
idle, no read context busy and nothing in ``wts_tx``, is opened: its read
context is loaded in the first cycle after the commit in which no
cut-through dequeue or prefetch uses the writer lookup, all opened copies of
the decision in the same cycle, so they all wait for the frame's first beat and
the copies with equal edit bits read it, and every later beat, together. An opened copy is held like
an express prefetch: ``bm_pf_hold`` of its stream is high, it reads the
frame as the writer stores it up to ``WTS_TX_CREDITS`` beats (two cells), and
``wts_tx`` keeps the beats in the stream's output queue without starting the
frame.
These reads finish no cell and take no queue charge.

The copies still go through their queues. When the dequeue of an opened copy
arrives on its stream, it takes the context over: the hold falls, the frame
starts as soon as its held beats meet the start rule, the cells the held
reads have ended are finished, and the context reads on. Each copy's start
therefore waits only for its own dequeue, not for reads behind the other
copies. Any other dequeue on the stream, the same copy dequeued on the port's
other stream (a class map change) or a port reset aborts the held copy as an
aborted prefetch is aborted, and it is read again from its dequeue, so an
opened copy never changes the order of a queue. A reset request that falls
before the port enters reset parks the aborted copy instead, and a copy
opened during the request is parked at once. A parked copy is held again from
its head once the request has fallen, so a withdrawn request does not delay
its start. A copy that cannot be opened (busy stream, queued copies ahead of
it) is read from its dequeue on, on its own, unless it is an express copy
that the prefetch of its port takes once it heads its queue and its stream
is idle (see Express prefetch).

Edits of shared beats
~~~~~~~~~~~~~~~~~~~~~

The per-copy edits are the tag (untag bit), the R-TAG (strip and insert
bits), the TPID of the port (``PORT_CTRL.STAG``) and the one-step
correction (``PORT_CTRL.ONE_STEP``, ``PORT_TX_LATENCY``). The edit pipeline
of ``wts_tx`` serves several streams from one beat rather than moving the
edits behind the fan-out. Moving them would need an edit pipeline per
stream, 24 copies of the 256-bit first-beat editor and funnel shifter, while
the copies of a frame nearly always share their edits. A shared read
therefore only goes to copies with the same edit bits, so the byte layout of the output
frame (the shift, the tag and R-TAG regions) is the same for every member,
and the pipeline edits the beat once and writes its entries into the beat
store once for all members. What depends on the port is applied per stream
after the read: the gearbox writes the stream's own TPID over bytes 12 and
13 of the first output entry when the frame leaves with a tag, and the
stream applies its port's one-step setting and forms the constant
``PORT_TX_LATENCY - R_in`` when it reads the frame's timestamp record. The per-stream frame
state (shift, output beat index, carry) is written for every taker, and
because the takers have all taken the same beats of the frame before, it is
the same in each, which ``wts_tx_edit_chk`` asserts, so a copy that falls
behind continues from its own state. A multicast whose copies have different
edit bits reads its beats once per distinct set of edit bits.

Beat store
~~~~~~~~~~

The output entries of ``wts_tx`` are kept in a store of two banks
(``wts_tx_store``, ``wts_tx_bank``), each of 12 entries per stream and one
per read port (291 at full size). The edit pipeline writes an entry once,
whatever the number of streams that take it, and gives it a reader count,
the number of streams that did not stage it directly. The entry is freed when the count reaches
zero, that is, after the read of its last reader, which ``wts_tx_bank_chk``
asserts against a reader mask per entry. The first entry of a write goes to
the two banks in turn, and a second entry of the same cycle (a frame end
that spills into one more beat) to the other bank.

The count is lowered one cycle after the read is granted. Each bank
registers the address and the number of readers of every read port's grant
(``release_en``, ``release_addr``, ``release_count``) and applies them in the
next cycle to the reader counts and the free map. This keeps the read
arbitration and the per-entry count compare out of one cycle, which missed
2,604 ps by 184 ps at full size (``make synth``). An entry whose release is pending is not yet
on the free map, so the allocation cannot hand it out. The read itself and
the grant to the stream are not delayed, so the read bandwidth and the
credits of the streams are unchanged.

The bank depth follows from the stream queues. An entry is referenced by a
slot of a stream queue until its read is granted, and a queue holds at most
12 slots, so at most 24 x 12 = 288 entries of a bank are referenced at once.
The delayed release adds the entries whose last read was granted in the
previous cycle and which are not yet free, at most one per read port. A
fetched entry keeps its slot until its stream pops it, no earlier than the
cycle of its release, but an entry that is dropped unfetched leaves its
slot in the cycle of its grant, and that slot can be filled again in the
same cycle. Each bank therefore holds 12 entries per stream and one per
read port (291 at full size, 97 at layout size). Both depths fit the same
rows of 128 as before, so the copies need no extra macro.

Each stream keeps a queue of 12 slots in flops, in frame order. A slot holds
the bank and address of its entry and the few fields needed to drop it
unread (first, last and the credits it returns). The two oldest entries are
staged in flops, the head for the gearbox and the next one. A pushed entry
goes straight into the stage when every older entry of the stream is staged
and a stage slot is free. Otherwise the stream fetches its oldest entry that
is not staged as soon as a stage slot frees, and the read lands one cycle
after its grant, straight into the gearbox when the entry is the head. A
held frame is the only frame of its stream, because the hold rises only on
an idle stream, so its first two entries are staged directly and a release
starts it without a read. The same holds for the held beats of an opened
cut-through copy.

A running frame asks for its third entry when the head has been sent, and
the read must be granted while the second entry is sent, within 4 cycles at
one word per cycle. When the MACs of all ports take their burst allowance in
the same cycles, as after a stall of every port in ``top_buffer_full``, every
port needs such a read within the same 4 cycles. Two read ports grant only 8
of the 12, and the first version of the store ended the other copies with
the error word after 8 words. Each bank therefore keeps one copy of its
entries per read port, with one read port for every 4 egress ports (3 copies
at full size, 1 at layout size). Port ``p`` reads through port ``p mod 3``,
so each read port serves at most 4 frames in any burst, even when all their
entries lie in one bank. Each read port grants by urgency, then round robin,
and a read serves every stream of the port that asks for the same entry:

.. list-table::
   :header-rows: 1

   * - Urgency
     - Stream state
   * - 3
     - Sending, with the head not staged or at most 2 of its words left
   * - 2
     - Sending, with 3 or 4 words of the head left
   * - 1
     - Idle, with a first entry at the head waiting for the second
   * - 0
     - Otherwise, including entries that are read only to be dropped

An entry that is dropped (a port reset, a discarded held frame or the rest
of a frame cut by an underrun) is either popped from the stage or, when it
was never fetched, popped in the cycle its read is granted, which releases it
without landing.

Timestamp records
~~~~~~~~~~~~~~~~~

The timestamp record of an event frame (``R_in``, the field position and the
two-step report, 178 bits) is written once into a record store
(``wts_tx_rec``) of 5 records per stream, with a reader count like the beat
store. Each stream keeps a queue of 4 record pointers, each with the one-step
setting of its port when the frame's first beat passed the edits. The stream
reads its oldest one-step record into flops, forms ``PORT_TX_LATENCY - R_in``
in two steps and starts its correction pipeline, which takes
``correction_in`` from the two staged beats of the frame rather than from a
copy in the record. A two-step frame hands its record pointer to the strobe
capture when its first word is accepted, and ``wts_tx_ts`` reads the report
from the store when it takes the capture, which frees the record. Records
that a port reset, a discarded held frame or a missing strobe leave behind
are released through the same read port, one per grant. The timestamp unit
has priority on that port and the streams share the rest round robin.

A strobe capture holds the number of its cycle in a 32-entry history of the
time base and addend, a RAM that ``wts_tx_ts`` writes in every cycle and
reads when it takes the capture, at most 24 cycles after the strobe.

Egress latency
--------------

A copy takes this path from its enqueue to its first word on the MAC
interface. The figures hold for an idle egress stream, a free read port and a
stored copy or a cut-through copy whose writer is ahead.

.. list-table::
   :header-rows: 1

   * - Step
     - Cycles
   * - ``bm_enq`` to ``qm_head_valid``
     - 1
   * - Head valid to ``tas_deq_req`` and its grant
     - 1
   * - Grant to ``qm_deq_valid``
     - 1
   * - ``qm_deq_valid`` to the first beat on ``bm_rd``
     - 2
   * - Last beat on ``bm_rd`` to first word valid, frame of up to 4 output
       beats
     - 4
   * - Fifth beat on ``bm_rd`` to first word valid, longer frame
     - 2
   * - ``qm_deq_valid`` of a held copy (prefetched or opened) whose held
       beats meet the start rule to first word valid
     - 2

``wts_qm`` keeps the whole head descriptor of every queue in its head cache
(96 descriptors of 41 bits), and its link RAM holds with each link the
descriptor it points to, so the next head comes with the link read and a
grant hands its descriptor out of the cache in the next cycle, where it
took three cycles through a descriptor RAM read before. Before the
arbiter, each egress stream selects the head of the queue it would take,
by its requested class or by the class a port flush takes, with an 8-to-1
multiplexer of 41 bits. The one-hot grant then picks one of the 24 heads
with an AND-OR into the output register. The head-valid flop of each queue
is cleared from the grants and classes of its port's two streams, so no
queue index is decoded after the grant either. The descriptor still leaves
one cycle after the grant.

The start rule of ``wts_tx`` counts the beats that have passed ``bm_rd`` but
not yet reached the output queue, so a long frame starts while its fourth
output beat is still in the edit pipeline. Below 10 Gb/s a frame can also
start with 3 output beats in the queue, after the wait of its port speed. A copy longer than 128 bytes that
is read from its dequeue on thus waits for five beats from the one read
port. An opened cut-through copy has its beats in the queue, the first two
staged, before its dequeue, so it waits for nothing but the dequeue.

Cut-through budget
------------------

The target is the first egress word of every copy within 64 cycles of the
ingress beat that carries the frame's 64th byte, with the egress idle and
its gate open. The hardest case is ``top_ct_multicast``: twelve frames reach
byte 64 in the same cycle ``B`` and the last header served is a 1,000-byte
broadcast to the eleven other ports. The table derives the stages of its
eleventh copy, and the read chain that runs beside the enqueues. The stage
lengths after the receive row were measured in that test (port 11 round)
before the receive staging moved into RAM, where the header token left one
cycle earlier, so the table adds that cycle to every later stage. The present
RTL leaves at 59 cycles in the port 11 round and 60 in the port 8 round
(``top_ct_multicast``).

.. list-table::
   :header-rows: 1

   * - Stage
     - Cycles
     - After ``B``
   * - Receive: byte 64 in the staging of ``wts_rx`` to its header token
       ready, both header rows read (beats not yet written come from the
       holding flops and the packing word)
     - 5
     - 5
   * - Slot wait: eleven headers ahead, one per two-cycle slot
     - 22
     - 27
   * - Header pipeline: header token to ``frer_dec``
     - 14
     - 41
   * - Commit: ``frer_dec`` to the commit of the cut-through copies
     - 2
     - 43
   * - Commit to the first copy on ``bm_enq``
     - 2
     - 45
   * - The eleventh enqueue, one copy per cycle
     - 10
     - 55
   * - ``qm_head_valid``, request and grant of the eleventh copy
     - 2
     - 57
   * - Grant to ``qm_deq_valid``, which releases the opened copy
     - 1
     - 58
   * - Hold released to first word valid, the start rule already met
     - 2
     - 60

Read chain, beside the enqueues:

.. list-table::
   :header-rows: 1

   * - Stage
     - Cycles
     - After ``B``
   * - Open: commit to the eleven copies' contexts loaded together
     - 1
     - 44
   * - Read: the first four beats, each read once for all eleven copies
     - 4
     - 48
   * - Read: the fifth beat, once the writer has stored the sixth
     - 2
     - 50
   * - Edit: a beat on ``bm_rd`` one cycle after its read, in the eleven
       output queues 3 cycles later
     - 4
     - fourth beat 51, fifth 53
   * - Start rule: met by the beats in the queue and those still in the edit
       pipeline, the first copy's first word valid
     -
     - 51

By this derivation the eleven copies leave 51 to 60 cycles after ``B``, one
per cycle in their enqueue order. The first copy's start waits for its held
beats (dequeue at 48, first word at 51), every later copy only for its own
dequeue. The read chain no longer adds to the eleventh copy,
which before the shared reads waited for its own five reads behind those of
the ten copies ahead of it and left 80 to 110 cycles after ``B``. What
remains is serial: the eleventh enqueue (10 cycles) and the slot wait (22
cycles) are the largest stages, and the margin to 64 is 4 cycles.

With twelve aligned unicast cut-through frames (``top_ct_aligned``), each
copy is opened at its commit as well, and the copy served last leaves 62
cycles after its 64th byte, 6 cycles later than with the flop staging. The
margin to 64 is 2 cycles.

Lower port speeds
~~~~~~~~~~~~~~~~~

The tables above are for 10 Gb/s ports. Below 10 Gb/s the start rule of
``wts_tx`` sets the latency of a copy, because the beats that the rule waits
for arrive at the ingress rate. A cut-through read context for such a port
reads each beat in the cycle after the writer stored it, and ``wts_rx``
issues a beat one word after its last byte, so the third output beat of a
copy without edits is read when the ingress has delivered byte 104. That is
40 bytes after byte 64, or ``123 / R`` cycles with ``R`` in Gb/s. The queue
write follows about 8 cycles later, and the first word is valid one cycle
after the wait of the port speed, or as soon as the queue holds the beats of
the port speed. A copy whose edits remove bytes (a popped tag in the test)
waits for one ingress beat more, ``98.3 / R`` cycles.

The wait cannot be shorter while a copy starts from whole beats. The MAC
may take the first 9 words of a frame at once, the gearbox must present each
word as soon as the one before is taken,
and the last beat of a cut-through copy waits about 14 cycles for the end
record, so the MAC must have 22 cycles of its line rate banked when the
frame starts (8 of them margin). With 3 output beats banked the MAC has one
word time less than nothing beyond its burst, so the wait is 22 cycles plus
one word time (47, 32 and 27 cycles at 1, 2.5 and 5 Gb/s). A read context
that trails the writer by one beat banks the same time, so at 10 Gb/s, where
the writer is ahead of every opened copy by the time of the header pipeline,
it still trails and the copy starts as a stored one.

Between two 1 Gb/s ports the target cannot be met by any start rule that
keeps the transmit contract, whole beats or not. Once the MAC has taken the
burst of 9 words, which it can do in the first 9 cycles of the frame,
``tvalid`` must stay high, so word 10 must be valid 9 cycles after the first
word. Word 10 holds ingress bytes up to 80 (84 with a popped tag), and these
are known to be frame data rather than FCS only when ingress word 11 has
arrived, 3 word times or 73.7 cycles after the word with byte 64. The first
word can therefore come no earlier than about 65 cycles after byte 64 plus
the path from the ingress word to the gearbox. At 2.5 and 5 Gb/s the same
bound is 20.5 and 5.7 cycles plus that path, so there it is the beat
granularity, not the contract, that misses the target.

``top_ct_start_speeds`` sends one 600- to 603-byte express frame at a time
between two idle cut-through ports of the same speed, with the egress MAC
of the testbench taking every word at its earliest cycle in the transmit
contract. The table gives the worst first word of each set of four frames.

.. list-table::
   :header-rows: 1

   * - Speed
     - Start rule of a cut-through copy
     - Untagged frame, cycles after byte 64
     - Popped tag, cycles after byte 64
   * - 10 Gb/s
     - as a stored copy
     - 39
     - 49
   * - 5 Gb/s
     - 5 beats, or 3 and 27 cycles
     - 61
     - 80
   * - 2.5 Gb/s
     - 4 beats, or 3 and 32 cycles
     - 90
     - 130
   * - 1 Gb/s
     - 4 beats, or 3 and 47 cycles
     - 179
     - 277

10 Gb/s, and 5 Gb/s for a copy without edits that remove bytes, meet the
target of 64 cycles. The others are listed in the known issues.

All 24 streams at byte 64
~~~~~~~~~~~~~~~~~~~~~~~~~

In ``top_ct_aligned_streams`` the twelve express frames of ``top_ct_aligned``
reach byte 64 in cycle ``B`` while a 64-byte preemptable frame on every port
completes in the same cycle, so 24 first beats and 24 headers compete. The
preemptable frames go to a station of their own port and take no egress. The
table gives the stages of the worst copy, the 600-byte frame of round 1 from
port 11 to port 8, as printed by the testbench with ``+trace_ct``. The first
column is the flop staging when every first beat was urgent at one level, the
second the flop staging with express beats first, the third the staging RAM
with express beats first.

.. list-table::
   :header-rows: 1

   * - Stage, cycles after ``B``
     - Flop staging, one urgent level
     - Flop staging, express first
     - Staging RAM, express first
   * - First beat of the frame on the beat bus
     - 26
     - 14
     - 14
   * - Header token (``rx_hdr``)
     - 27
     - 25
     - 27
   * - ``frer_dec``
     - 41
     - 39
     - 41
   * - ``bm_enq`` of the copy
     - 45
     - 43
     - 45
   * - ``qm_deq_valid`` of the copy
     - 46
     - 44
     - 46
   * - Beats 1 to 4 of the frame on the beat bus
     - 30, 46, 56, 61
     - 16, 28, 32, 36
     - 16, 28, 32, 36
   * - First word valid
     - 69
     - 56
     - 62

With one urgent level the round robin interleaved the 24 first beats, so the
last express first beat went out 12 cycles late. A preemptable header took
the first slot before any express header was eligible, and the preemptable
last beats and the first beats of the long frames shared the normal level,
so beat 2 of the long frames came 18 cycles late and the start rule waited
for it. With express beats first, every express first beat is out within 12
cycles of ``B``, every express header within 11 slots of the first, the
preemptable headers follow the last express header, and the long frames'
beats come as the MAC delivers them. The worst copy then leaves as in
``top_ct_aligned``, at 56 cycles with the flop staging and 62 with the
staging RAM. In the staging RAM the header leaves 2 cycles later (the header
RAM read) and the copy waits 16 cycles from its dequeue to its first word
against 12, which was not traced further into the read side of ``wts_bm``.
``top_ct_multicast_streams`` leaves its broadcast copies within 60 cycles, as
``top_ct_multicast`` does.

No preemptable token takes a shared resource on the express path ahead of an
express one: the beat bus grants express beats first unless a preemptable
stream holds 4 beats, the header arbiter grants a preemptable header only in
a slot with no express header eligible, so an express header waits at most
for one preemptable slot already chosen, and the end tokens have slots of
their own. The preemptable frames' decisions and end records reach
``wts_bm`` after the last express decision, and being filtered they have no
copy to enqueue.

Express prefetch
----------------

Gate lists on several ports can open express classes in the same cycle, and
one dequeue and one beat read per cycle cannot then start every port's
express frame in time. The first beats of each port's next express frame are
therefore fetched into its express output queue before the gate opens, and the
gate event only releases them.

Bound
~~~~~

Let ``g`` be the first cycle in which ``tas_gate_state`` shows an express
class ``c`` of port ``p`` open. If in cycle ``g`` all of these hold, the
express stream of ``p`` has its first word valid (``tx_e_tvalid``) in one of
the cycles ``g`` to ``g + 4``:

- ``c`` is the highest express class of ``p`` that is a candidate in cycle
  ``g`` (head valid, gate open, shaper and guard band passed);
- the head of queue ``(p, c)`` has been the same copy since cycle ``g - 160``,
  its gate state in the coming list entry has been known since then, and no
  other head of the port's express classes has changed since then;
- ``csr_port_rst_req[p]`` and ``csr_port_rst[p]`` have been low since cycle
  ``g - 160``;
- the express stream of ``p`` is idle, that is, no express copy is being read,
  is in the output queue or is on the MAC interface, while the preemptable
  stream may be sending;
- the copy is stored, or it is cut through, has been the head since cycle
  ``g - 250`` and by then had its frame ended or ``WTS_TX_CREDITS`` beats of
  it stored.

The bound holds for every port at once, so twelve ports whose class 7 gates
open in the same cycle all meet it. The MAC's ``tready`` does not enter the
bound.

Design
~~~~~~

Each port of ``wts_tas`` chooses the express class that the coming gate
event opens, from the head cache and the gates of the first event in its
lookahead window (``tas_pf_valid``, ``tas_pf_tc``). The window runs on the
lead time, so its first event changes about four cycles before the gates do,
and the gates of an event that has just left the window are kept for 8
cycles to hold the choice steady across the change. ``wts_qm`` reads the head
descriptor of that class in a cycle without a grant and passes it to
``wts_bm`` on ``qm_pf_valid`` from its head cache in the next cycle,
without popping it.
``wts_bm`` loads the idle express read context of the port, raises
``bm_pf_hold`` and reads the first five beats of the copy, following the
link of the head cell for the fifth. The start rule of ``wts_tx`` asks for
four output beats, and a frame whose edits remove bytes (a popped tag, a
stripped R-TAG or both, at most 10 bytes) gives its first output beat only
with its second read beat, so five read beats meet the rule whatever the
edits are, and a shorter frame is held whole. A cut-through express copy
whose stream was idle at its decision is held the same way by its opening
(see Shared reads). One that was not opened, because its stream was busy or
its queue held another copy, is prefetched once it heads its queue. Its
context follows the writer as that of a dequeued cut-through copy does, or
takes the stored size from the end record when the frame has retired, and it
holds up to ``WTS_TX_CREDITS`` beats like an opened copy, because a
cut-through copy below 10 Gb/s needs up to 5 output beats to start. The
prefetch uses the writer lookup in the cycle of its descriptor, and an
opening waits for the next cycle. These reads finish no cell and take no
queue charge, and ``wts_tx`` keeps the beats in the express output FIFO
without starting the frame.

In cycle ``g`` the express selector sees the gate open and chooses the
class. In cycle ``g + 1`` its request rises together with
``tas_pf_release``, unless the request discards the head for its length.
Such a request must not release the held frame, because ``wts_tx`` would
start it without an entry in the start list. The choice falls instead and
the prefetch is aborted. ``wts_bm`` lowers the hold in cycle ``g + 2``, and
``wts_tx`` has the first word valid in cycle ``g + 3`` because the held
beats meet its start rule. The request then takes its turn among the other
streams, and when its dequeue reaches ``wts_bm`` with the prefetched head
cell, the context settles the queue charges and reads on. The cells whose
last beat the prefetch has read (the head cell, and the second cell of a
frame of five beats) are finished then, one per cycle, ahead of any other
cell finish. The dequeue bookkeeping thus lags the selection by up to one
grant per port, about 15 cycles for twelve ports, which the held beats
cover: five beats less the 10 bytes that edits can remove are 150 bytes, 46
cycles at 10 Gb/s.

When the choice changes or its head is taken before the release (the
choice falls for at least one cycle, another express copy is dequeued, or
the port enters reset), ``wts_bm`` aborts the prefetch. It stops the reads
and, once the last held beat has passed the edit pipeline of ``wts_tx``,
discards the held frame with ``bm_pf_discard``. ``wts_tx`` drops the held
beats and returns their credits without a statistics event. The new choice
is then fetched again. The discard waits only for the reads of the last 3
cycles, so a prefetch whose beats were all read before the abort is idle 2
cycles after it, and a choice that changes back and forth is fetched again
about 5 cycles after each change. A copy dequeued on the stream in the cycle
of the abort is read from the next cycle on, and its first beat reaches the
output queue after the discard, so the discard never drops it. When the
aborted copy reads the last beat of a cell in that cycle, the link it fetches
is not followed, so the new copy keeps its own head cell. Because
``wts_pre`` does not see a held frame as busy, a class map change can take
place while a frame is held, and the choice falls with it.

A reset request of the port aborts a held prefetch too, because ``wts_tx``
empties the output queue from its rise. When the request falls before the
port enters reset and nothing else has ended the prefetch, ``wts_bm`` holds
it again from its own context, without a new choice or descriptor, because
``wts_qm`` sends a choice only once. A descriptor that comes during the
request is kept for the same reason. A prefetch that the selection has
released is no longer held, so ``wts_tx`` discards or cuts its frame at the
request and counts it. ``wts_bm`` keeps such a prefetch, reset or not, until
its dequeue, which the request of the selection brings. If the port has
entered reset by then, the dequeue is a drop, and ``wts_bm`` releases the
cells without a copy drop when the prefetch has read a beat, so the copy is
counted once.

Twelve ports need up to 60 beat reads for stored prefetches. A prefetch
context is urgent while its FIFO is nearly empty, so these reads go before
the others. With the read port loaded by other streams at 60 Gb/s (0.61 beats
per cycle) the 60 reads fit in 160 cycles, so the bound asks for the head to
stand that long. Cut-through prefetches of 8 beats need up to 96 reads,
which take 250 cycles at the same load.

Gate sequencer
--------------

Each port of ``wts_tas`` keeps the two banks of its gate control list in one
single-port RAM (``wts_tas_gcl``). The event generator ``wts_tas_gen`` walks
the operational list on the lead time and keeps the next four events in
lookahead slots, from which the gates and the prefetch choice are taken. Two
more generators (``wts_tas_hold``) walk the same list on the lead time plus
the hold advance and plus the release advance, so each advance acts on time
whatever its length. The scan ``wts_tas_scan`` reads a new list once after
``CONFIG_CHANGE`` to find the classes open in every running entry. The close
tracker ``wts_tas_track`` gives the guard band the next close of every
class.

The generators keep no copy of the length and cycle time of their list. A
generator that has taken the change reads those of the pending list from
``wts_tas_gcl``, and one that has not reads those of the operational list.
The pending values stay until the next ``CONFIG_CHANGE`` is accepted, which
happens only after the switchover has copied them into the operational
ones, so every walk sees the values of its own list. The scan also reads the
length and bank of the pending list there.

The RAM port is granted in a fixed order: the event generator, the hold run,
the release run, the scan, the close tracker, table requests and the
copy-back. After a tracker read in a cycle in which a table request or the
copy-back waits, the tracker stays off the port until the waiting access
has been served, so their wait grows by at most one cycle per access.

Window limits
~~~~~~~~~~~~~

The scan also measures the longest window of every class. It hands each
running entry to a second stage with its length (the interval with its 64 ns
minimum, or the rest of the cycle for the last running entry and for one
that reaches the cycle end), and that stage adds the length to a 15-bit
run per class while the class is open. The run saturates at 32,767 ns,
which is enough because every window from 16,751 ns on gives the largest
limit of 2,047 bytes even at 1 Gb/s. When a class closes, the
run is compared with its best window, and the first run of the cycle is kept
apart. After the last entry the run that is still open is added to the first
run, which joins the window across the cycle end. The three registers per
class cost 360 flops a port, and the result takes 2 cycles more before
``STATUS.CHANGE_KNOWN`` rises.

At the switchover ``wts_tas_gcl`` keeps the windows of the new list, with 0
for a class that is open in every entry or in none, and clears them while no
list runs. ``wts_tas_sdu`` turns each window into bytes at the present port
speed, with the conversion of the guard band, and registers the limit.
The selector discards a head above the limit in the same way as a head above
``CLASS_MAX_SDU``, but only on the express stream, and it compares the
two limits side by side so that the smaller of them costs no extra stage
in front of the winner.

A late express frame is already in the output FIFO of ``wts_tx`` when it
waits. When its length is above the limit of its class, the start control
raises ``tas_start_drop``, and the express stream pops the frame as it pops
a discarded held frame, with its timestamp record, and reports it on
``tx_frame_drop``. The entry then leaves the start list, its bytes leave the
waiting express bytes, and the overrun event waits for a cycle in which no
discard at the head is reported.

Schedule offsets
~~~~~~~~~~~~~~~~

The generators and the tracker hold no full schedule time. ``wts_tas``
counts the lead time as a 36-bit nanosecond offset, which all ports share:
the offset follows the nanoseconds of ``ptp_lead_time`` and gains 10^9 at
every wrap into the next second. Its origin is the anchor of every walk. It
moves forward by 2^36 ns whenever the count wraps, and it moves by an
arbitrary amount at a time step. Every walk position, entry start, cycle end,
lookahead slot, change time and skip point is held as an offset, and two
offsets are compared through the sign of their difference. The compare is
exact while the two lie less than 2^35 ns (34 s) apart. An interval or a
cycle time is at most 2^32 - 1 ns, so the four lookahead slots reach at most
about 21 s ahead of the lead time, and every compare stays inside that
window. The hold and release runs add their advance to the offset of the
lead time in a register, so they walk one cycle behind it, and their hold
request takes one delay stage less on its way to ``tas_gate_hold``.

A time step moves the offset of the lead time by a different amount than its
full time, so the offsets of a schedule are only valid between two steps.
This costs nothing, because a step already flushes every walk and re-anchors
the schedule through the divider. The divider still computes the change
time and the skip point as full times, which ``STATUS`` and ``CHANGE_TIME``
read back. The converter ``wts_tas_offset`` turns them into offsets against
the lead time of the same cycle, in two stages (whole seconds from -16 to 15,
then nanoseconds), one time in each cycle in turn, so both offsets are known
5 cycles after the divider's result. The tracker then takes the change, and
``STATUS.CHANGE_KNOWN`` rises with it.

The event generators, the hold and release runs among them, take the change
only once its skip point lies less than 2^20 ns (about 1 ms) ahead of the
lead time, and the converter runs on until then. Until that cycle no
generator and no tracker context compares with the change time. The tracker
reads no further than the horizon of 65,536 ns, so every event it reads
before then lies before the skip point. A generator may by then hold
lookahead slots at or after the skip point, and it drops them as it does for
every change (trim). A change time or skip point 16 s or more ahead is not
converted until it comes nearer.

The held closes of the tracker lie within the horizon and are let go once
passed, so a context keeps only the low 18 bits of its held close offset and
a flag that the distributed time has passed it. The flag is set when the
close is read behind the distributed time, or by the compare of the low bits
once the context is next free to read, which is at most a few cycles later.
The reports to the guard band carry 20 bits per class: the low 18 bits of
the close offset, a flag for a close that has passed and one for a close at
or beyond the horizon. The guard band subtracts the low bits of its own time
offset, so the unflagged reports, which lie within 2^17 ns of it, give the
exact distance. A class whose report says beyond the horizon gets the whole
budget, and one whose close has passed gets none. The hold and release runs
order two actions of one cycle by the low 18 bits of their entry offsets.

Close tracker
~~~~~~~~~~~~~

The tracker has nine walk contexts, one per traffic class and an anchor.
Each context holds a position in the list as the generator does (bank,
entry index, start of the next entry and end of the cycle). The length and
cycle time are those of the list that the anchor walked at the last restart,
or those of the change once the context has taken it. A context decides its
next event with the generator's rules: the next entry while it starts before
the cycle end, else the start of a new cycle, and the change event once a
change time is armed, with the same truncation and extension. A context
advances one event per read. The classes share one pipeline of issue, RAM
data and add, and their compares with the change time, the skip point, the
read limit and the distributed time are registered. A context can therefore read again 6 cycles after its last read.
The anchor goes first, and the classes take the remaining reads in round
robin. A class that the scan found open in every entry never closes and does
not read.

A class context remembers whether the class was open at the last event it
read. When it reads an event that closes an open class, it holds that time
as the class's close, and it stops once it has read an event that opens the
class again. Once the distributed time has passed the held close, it goes
on reading until it finds the next close. The close reported for a class is the held close, or,
while the class is open and no close is held, the start of the next event
the context has not read. That start is never later than the true close, so
a context that has not caught up holds frames back but never lets one run
into a close. The reports are registered, so the guard band sees the state
of the cycle before.

Contexts stop reading at a limit. It is normally the lead time plus 65,536
ns (the horizon), which is more than the 32,860 ns at which the room of the
slowest speed saturates at 4,095 bytes, so a close beyond it never changes a
decision. The anchor reads an event only once the lead time has reached it,
so it always stands at the running entry.

A ``CONFIG_CHANGE`` write restarts every class context from the anchor, with
the gates of the anchor's last event as the class state. Until the change
time is known, the limit is the request time plus the setup time, 2,000 ns.
No event before that time can be changed by the new list, because both the
change time and the skip point of the extension lie at or after it. When
both offsets of the change are known, every context is armed and takes the
change event the way the generator does, once the generators have it. The compares settle for 5 cycles
after a restart or an arm, during which the closes are reported as unknown
and no express class fits. A time step clears all contexts together with the
generators, and the change time of the re-anchored list arms them with the
change event as their first event.

A class context reads at most one entry in 6 cycles, and one in 8 while all
eight classes read. With entries of the minimum interval of 64 ns (24.6
cycles), the generators and the anchor take at most 4 reads per entry, so
each reading class still gets at least two reads per entry and moves ahead
of the lead time by at least one interval per interval. During the copy-back
after a switchover, which can take every other cycle for about 1,000 cycles,
and during a table request, the tracker gets fewer reads. After a restart, a
class that must see ``D`` ns ahead for a frame therefore needs at most about
``D`` ns to get there, and frames of that class wait meanwhile. This rate is
reasoned from the grant order and has not been measured.

Guard band
~~~~~~~~~~

``wts_tas_guard`` turns the reported closes into a room in wire bytes per
class in four registered stages: the distance from the start time, a budget
in ns saturated at 16 bits, the wire bytes at the port rate saturated at
4,095, and the length limit after the frame overhead. The selector compares
each head with that limit, alone and behind the waiting bytes ``P`` of the
start control.

The start control keeps ``P`` as the wire bytes of the express frames it has
granted and the MAC has not taken, and ``wts_tas_wire`` adds the bytes that
the MAC has taken and not yet sent. A MAC may take its 8-word burst ahead of
the line, and the FCS, preamble and gap of a frame follow its last word, so
without that count the next frame was planned up to 88 bytes too early
(``top_sched_mac_burst``).

``wts_tas_wire`` models the line as a leaky bucket in 1/16 bytes. Each
accepted word adds its bytes, taken from ``tx_e_tkeep``, the first word of a
frame adds 24 more, and the advance of the distributed time drains ``R / 8``
bytes per ns. The rates 2, 5, 10 and 20 sixteenths per ns are exact and
``wts_tx`` pads every frame to 60 bytes, so the count runs above the bytes
that the MAC holds only by the delay of its registers. The count has to be
exact, because an excess stays in it for as long as the line is busy. A
count of 8 bytes for every word gains up to 7 bytes at each short last word,
so under traffic that keeps the line busy it grows with every frame until
it saturates. Frames then miss their latest start and wait for the next
opening of their class. This is reasoned, and it explains the busy share,
latency and margin that such a count cost (see the review table). A fixed count of 88 bytes is
not used either, because it would hold back every frame behind an idle MAC.

The start control moves the 24 bytes of FCS, preamble and gap of the frame
on the MAC over to the held count with its first word, so the two never
count them twice. The latest start check adds the line time of the rest of
the frame on the MAC and of the held bytes to the lead time, converted with
the rounded-down scale of the latest start and rounded up. The conversion
lags by three cycles. The sum rises only at a frame start, at least 7 cycles
before the next frame of the stream can load. At the last word the rest of
the frame, planned with the largest edit, is never below the bytes of that
word, so the sum does not rise there.

Stream gate events
------------------

``wts_psfp_gate`` keeps the context of its 64 stream gates in one RAM word
each, full schedule times included, and one engine computes every next
event from it. Only the next event of each gate stays in flops, because all
64 are compared with ``ptp_time`` in every cycle. It is held as an offset
from the last boundary of 8 s: the low 3 bits of its seconds and its
nanoseconds, 33 bits in all. An event is reached once its seconds lie 1 to
3 s behind those of ``ptp_time`` (modulo 8), or they are equal and its
nanoseconds are reached. This is exact while the event lies less than 4 s
from the time base. The engine rebuilds the full time of an event from the
registered seconds of the time base when it picks the gate. A refill reads
its event a few microseconds after it fired, and a step or register job
reads one that still lies ahead, so every rebuilt time is exact. The jobs
of a gate whose event is far (see below) do not use its time.

Entries, cycle ends and the switch of a running list lie less than 1 s ahead,
because intervals and cycle times stay below 1 s. Only the first switch of a
gate, or a switch moved by a time step, can lie further ahead, when its base
time does. An event loaded 3 s or more ahead is marked far and never fires.
At every change of the seconds of ``ptp_time``, a far gate whose event
seconds lie 2 ahead modulo 8 asks the engine to load its switch again from
the change time in its context word, with the job of a time step that
leaves ``STATUS.HOLD`` alone. The reload finds the switch near, or marks it
far again for another 8 s.

Registers, tables and counters
------------------------------

``wts_csr`` terminates AXI4-Lite, holds the plain registers and drives them to
the units as configuration buses. Units with registers of their own (time
base, egress timestamps, gate control, stream filters, replication) get the
access over a register bus: a one-cycle request with a one-hot unit select,
answered by a one-cycle acknowledge one or more cycles later. Tables are
reached through the table engine over a table port with the same handshake.
Only the owner of a table identifier answers, and it answers only after its
own initialization sweep. Statistics arrive as one-cycle event records from
``wts_rx``, ``wts_tx``, ``wts_bm``, ``wts_psfp`` and ``wts_frer``, at most one
per cycle from each source, and ``wts_csr`` counts every one.

Counter engines
~~~~~~~~~~~~~~~

A counter engine has one RAM read port for two users. An event needs a read
for its read-modify-write, and a management read takes the port for one
cycle. A read whose ``arvalid`` is high in cycle ``r`` reaches its engine in
cycle ``r + 4`` and answers in ``r + 7``. The slave starts the next read only
after ``rvalid`` has been taken, so the next engine read comes in cycle
``r + 11`` at the earliest, and reads take at most one cycle in 7. An engine
whose source can send an event in every cycle therefore needs
1 + 1/7 = 1.14 RAM reads per cycle if the reads share its port. A plain event
FIFO grows by 1/7 entry per cycle then, and no finite FIFO helps. The
engines are built in one of three ways, chosen by what their source can send.

Source rates
^^^^^^^^^^^^

The largest rate of each source follows from the RTL of the unit that drives
it, not from the frame rate of the ports:

.. list-table::
   :header-rows: 1

   * - Source
     - Largest rate
     - Limit in the RTL
   * - ``rx_stat``, ``tx_stat``, ``tas_overrun``, ``fdb_learn_fail``
     - 1 event per cycle
     - One registered valid, any counter in any cycle
   * - Frame drops of ``bm_drop``
     - 1 per cycle
     - ``wts_bm_drop`` registers a drop of the admission decision or of
       retirement. The two never meet in one cycle, but nothing keeps them
       from following each other, and each names any port and reason.
   * - ``psfp_stat``
     - 1 in any 2 consecutive cycles
     - ``psfp_stat_valid`` is ``prs_end_valid`` delayed by a fixed number of
       cycles, and ``wts_rx`` places an end token only in the second cycle
       of a header slot
   * - ``frer_stat``
     - 1 per cycle to each FRER engine
     - ``wts_frer_stat`` registers the generation event and the recovery
       record of a cycle side by side in one word, with no queue. A record
       can arrive in every header slot and names at most one counter of each
       recovery kind, with its ``LOST`` run (up to 32) as one increment.

The FRER counters have one engine per kind, ten in all, so a whole record
enters the engines in one cycle, one event in each engine it names. A record
counted one event at a time would need up to 37 cycles (5 single counters
and 32 lost numbers) in a header slot of 2 cycles, and no queue in front of
a single engine could keep up.

Each engine sees the events of one source. The rule of ``psfp_stat`` is
asserted by ``a_filter_event_spacing`` of ``wts_csr_stat_chk``, and the
spacing of the engine reads by ``a_engine_read_spacing``.

Pending store
^^^^^^^^^^^^^

The engines with at most 8 * ``NUM_PORTS`` counters keep a pending count per
counter in flops and a queue of counter addresses. An event adds to the
count of its counter and queues the address when the count leaves zero. A
cycle without a read pops the head and sends its whole count down the
pipeline as one update, with the increment of an event for the same counter
in that cycle added in. Because an address is queued at most once, the queue
needs ``N`` entries for ``N`` counters and cannot overflow, whatever the
events and reads.

An address waits behind at most ``N - 1`` others, so it is popped in the
``N``-th cycle without a read after it was queued. In ``m`` consecutive
cycles at most ``ceil(m / 7)`` are reads, and ``m - ceil(m / 7) >= N`` holds
for ``m = N + ceil(N / 6)``. A count is therefore applied within
``N + ceil(N / 6)`` cycles, which gives the bound ``L`` of the specification.
During the sweep after reset nothing is applied for ``N`` cycles. The count
is sized for the events of ``3 * N + 8`` cycles at the largest increment
that the event field can carry:

.. list-table::
   :header-rows: 1

   * - Engine
     - ``N``
     - Largest increment
     - Count bits
   * - ``RX_OCTETS``, ``TX_OCTETS``
     - 12
     - 4,095
     - 18
   * - Other per-port engines
     - 12
     - 1
     - 6
   * - ``QUEUE_DROP`` of one port
     - 8
     - 1
     - 6
   * - ``TX_OVERRUN``
     - 96
     - 1
     - 9
   * - ``LEARN_FAIL``
     - 1
     - 1
     - 4

The checker of the engine asserts that no count wraps and that the queue
never overflows.

Read copy
^^^^^^^^^

The drop and FRER engines have too many counters for a pending count each
(384 for drops, 256 or 1,024 for each FRER kind), and their sources name a
new counter in every cycle. They
keep a second RAM, written in the same cycle with the same word as the
first, and management reads use only its read port. The update pipeline
owns the read port of the first RAM, so it takes an event in every cycle
whatever the reads do. A read of the copy in the cycle of a write to the
same counter returns the old word, which is a value the counter has held.

Events still pass the 16-entry event FIFO (see below), which holds the
events that arrive during the sweep after reset. After the sweep the FIFO
issues its oldest entry in every cycle in which it holds one, and it takes
at most one new entry per cycle, so its level never rises above the larger
of 1 and its level at the end of the sweep. An entry waits behind at most
15 others, so ``L`` is 16 cycles.

Event FIFO
^^^^^^^^^^

The filter engines share the port and keep an 8-entry event FIFO. A new
event for the counter of the newest entry is added to it, unless that entry
is issued in the same cycle. The FIFO issues its oldest entry in every
cycle without a read of the engine. Over any ``n`` consecutive cycles
``psfp_stat`` brings at most ``ceil(n / 2)`` entries and the reads take at
most ``ceil(n / 7)`` cycles, so the backlog is at most
``ceil(n / 2) + ceil(n / 7) - n``, which is 1 for ``n = 1`` and never more.
Step by step, an entry taken in cycle ``t`` is issued in ``t + 1``, or in
``t + 2`` when a read takes ``t + 1``. The next event arrives in ``t + 2`` at
the earliest, and the next read in ``t + 8``, so a filter FIFO that is empty
after the sweep never holds more than one entry.

``dv/formal/csr/wts_csr_evq.sby`` proves both results on ``wts_csr_evq``
with 8 entries, a 5-bit merged increment and 4 counters, unbounded with
``abc pdr``. Its ``shared`` task issues as a filter engine does, with events
at least 2 cycles and reads at least 7 cycles apart, and its ``copy`` task
issues in every cycle with an entry and takes an event in every cycle. In
both, the increments taken and not yet issued never exceed 1, so the FIFO
holds at most one entry and never loses an event. ``a_fifo_backlog`` of
``wts_csr_stat_chk`` asserts the same level on all sixteen FIFOs in
simulation, once each has drained after the sweep.

The merged increment is 5 bits wider than the event increment. After the
sweep an entry of the drop and FRER engines is issued in the cycle after it
was taken, which is the earliest cycle of the next event. A filter entry can
wait one more cycle under a read, and the next event of ``psfp_stat`` comes
no earlier than that. Events therefore merge only during the sweep. The specification allows at most 8
events before ``csr_init_done``, which the 5 bits hold (``a_merge_fits``).
The unit tests therefore send their runs of events to one counter during
the sweep.

Latency and cost
^^^^^^^^^^^^^^^^

A counter read takes 7 cycles from ``arvalid`` to ``rvalid``, against the
bound of 8, because a read never waits for the event side. The recovery
counters are held kind by kind, an engine of 256 for each of the 9
recovery kinds and one of 1,024 for the generated frames, 3,328 counters in
all. By the macro size, each recovery engine needs 2 ``fakeregfile_128x64``
macros and its read copy 2 more, and the generation engine 8 and 8, which
gives 52 macros for the FRER counters. The read copies of the drop engine
add 3 macros. Each FRER engine has its own 16-entry event FIFO, so the ten
hold about 2,000 flops more than one FIFO would. The pending stores of the
26 small engines hold about 4,800 flops (1,650 of them
in ``TX_OVERRUN``).

Per-port reset
--------------

``csr_port_rst_req`` follows ``PORT_RESET``. ``wts_tx`` ends an open transmit
frame of that port with an error-marked word and raises
``tx_port_quiesced``. ``csr_port_rst`` then holds the port in reset in every
unit until software clears the request and ``wts_bm`` reports that no queued
copy of the port is left (``bm_port_flushed``). ``wts_qm`` drains the port's
queues as drop dequeues, and ``wts_bm`` releases their cells.

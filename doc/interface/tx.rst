Egress unit (wts_tx)
~~~~~~~~~~~~~~~~~~~~

The egress unit takes the read beats of the buffer manager, edits the
header of each copy in one shared pipeline, and sends the result on the
express or preemptable MAC stream of the egress port. Each of the 24 streams
has its own output queue of 12 beats and a 256-to-64-bit gearbox. The queued
beats are kept in a beat store shared by all streams, where each beat is
written once with the number of streams that read it, and each stream holds
its two oldest beats in its own stage. The beats of
different streams can arrive interleaved in any order, so every stream keeps
its own edit state between beats. One beat can go to several streams at once,
the copies of a multicast frame that the buffer manager reads once for all of
them.

Read beats and credits
^^^^^^^^^^^^^^^^^^^^^^

``bm_rd`` carries at most one beat per cycle, and ``bm_rd_mask`` names the
streams that take it, at least the stream in ``bm_rd``. The unit relies on
these properties of the beats of one stream:

- they arrive in frame order, and every beat but the last of a frame holds
  32 bytes;
- the first beat carries the frame info (FI) and the copy's edit bits;
- the stored length is at least 60 bytes, so the first beat is full;
- ``err`` is set on the last beat of a copy that must leave with the error
  marker;
- a beat that goes to several streams goes to streams that are all at the
  same beat of the same frame with the same edit bits, that is, each of them
  took every earlier beat of the frame in a read shared with the others or
  in reads of its own.

The edit pipeline edits such a beat once and stores each output beat once
for all the streams that take it. The edits that depend on the port, the
TPID of the output tag and the one-step correction with ``PORT_TX_LATENCY``
and ``PORT_CTRL.ONE_STEP``, are applied per stream in the gearbox and as the
timestamp records are written, so every copy leaves exactly as if its beats
had come alone.

A beat of a stream that has no open frame (its first beat was never seen)
is discarded. A beat of a port whose ``csr_port_rst_req`` or ``csr_port_rst``
is high is discarded too, and so is the rest of the frame it belongs to.

``tx_credit[s]`` pulses once for every beat of stream ``s``, that is, for
every beat whose ``bm_rd_mask`` names ``s``. The credit of a
beat is returned when the gearbox has taken the last word of the queue entry
that holds the beat's last byte, or when that entry or the beat itself is
discarded, so the unit never holds more than
``WTS_TX_CREDITS`` (8) beats of a stream. Credits freed in the same cycle are
queued and pulse one per cycle. An edit adds at most 10 bytes to a frame of at
least 60 bytes, so 8 read beats never fill more than 12 queue entries and the
queue cannot overflow.

Frame edits
^^^^^^^^^^^

The edits use these FI fields: ``cls_tag`` (the classified tag is present at
byte 12), ``num_tags`` (the number of VLAN tags from byte 12 on, 0x8100 or
0x88A8, the classified tag included), ``rtag`` (an R-TAG follows the VLAN
tags), ``rtag_seq``, ``vid``, ``pcp`` and ``dei``. The R-TAG of the stored
frame therefore occupies bytes ``12 + 4 * num_tags`` to
``17 + 4 * num_tags``. The FI must have ``num_tags >= cls_tag``.

The edits are applied in this order:

#. The VLAN tag at byte 12 is set from the copy's untag bit, as the table
   below shows.
#. R-TAG strip removes the R-TAG when one is present.
#. R-TAG insert places a new R-TAG directly after the VLAN tags of the output
   frame. If the frame still carries an R-TAG at that point, the new one
   replaces it.
#. A frame shorter than 60 bytes is padded with zero bytes to 60.

.. list-table::
   :header-rows: 1

   * - Untag bit
     - Classified tag
     - Operation at byte 12
   * - 1
     - present
     - The tag is popped (4 bytes removed)
   * - 1
     - absent
     - None
   * - 0
     - present
     - The tag is rewritten in place
   * - 0
     - absent
     - A tag is pushed (4 bytes inserted)

A rewritten or pushed tag has the TPID of the egress port's type (0x88A8 when
``PORT_CTRL.STAG`` is set, 0x8100 otherwise) and the TCI
``pcp << 13 | dei << 12 | vid`` from the FI, both big-endian. A classified
tag of the other type is thus replaced by one of the egress port's type.
Inner tags, the EtherType and the payload are never changed.

The output frame is, in order:

.. list-table::
   :header-rows: 1

   * - Part
     - Bytes
     - Present when
   * - Destination and source address
     - stored bytes 0 to 11
     - always
   * - New tag
     - 4
     - untag bit clear
   * - Inner tags
     - stored bytes ``12 + 4 * cls_tag`` to ``11 + 4 * num_tags``
     - ``num_tags > cls_tag``
   * - New R-TAG
     - 6
     - insert bit set
   * - Stored R-TAG
     - 6
     - ``rtag`` set, strip and insert bits clear
   * - Rest of the frame
     - stored bytes from ``12 + 4 * num_tags + 6 * rtag``
     - always
   * - Zero padding
     - up to 60 bytes in all
     - the parts above are shorter than 60 bytes

The new R-TAG holds the EtherType of ``RTAG_ETYPE`` (``csr_rtag_etype``), a
reserved field of 16 zero bits and ``rtag_seq``.

The edits change the length by -10 to +10 bytes. Because the stored frame has
at least 60 bytes, padding adds at most 10 bytes and only to the second
output beat. The error marker (``tuser`` on the last word) is set when the
copy's last read beat has ``err`` set.

Transmission
^^^^^^^^^^^^

A frame starts on the MAC interface when its first output beat is at the head
of the queue, its second output beat is staged (or the first is also its
last), ``tas_start_ok`` of the stream is high (the start control of
``wts_tas``), and one of these holds:

- its last output beat is in the queue;
- for a stored copy, the queue holds 4 output beats (128 bytes) of it;
- for a stored copy, the queue entries plus the read beats of the stream
  that have passed ``bm_rd`` but have not yet reached the queue number at
  least 5;
- for a cut-through copy (its first beat carries length 0) on a port below
  10 Gb/s, the queue holds the output beats of its port speed
  (``PORT_CTRL.SPEED``) in the table below, or it has held 3 output beats of
  the frame for the wait of that speed. At 10 Gb/s a cut-through copy starts
  by the rules of a stored copy.

.. list-table::
   :header-rows: 1

   * - Port speed
     - Output beats of a cut-through copy
     - Wait after its third output beat (cycles)
   * - 1 Gb/s
     - 4
     - 47
   * - 2.5 Gb/s
     - 4
     - 32
   * - 5 Gb/s
     - 5
     - 27

The cycle in which the unit loads the first word of a frame, one cycle before
that word is valid, pulses ``tx_frame_start`` of the stream.

While ``tas_start_drop`` of a port is high and the first output beat of a
frame is at the head of the express FIFO with no frame on the MAC, the unit
discards that frame instead of starting it. It pulses ``tx_frame_drop`` of the
port in that cycle, sends none of the frame's words and removes its later
beats as they come. The discard counts in no transmit statistic.

A read beat counts as not yet in the queue until the entry that holds its last
byte is written or its credit is returned. An output beat written while every
older beat of the stream is staged and a stage slot is free is staged at
once. Any other beat is staged by a read of the beat store, which each stream
makes as soon as a stage slot frees, and which lands 1 cycle after the store
grants it. The third rule starts a frame up to
3 cycles before its fourth output beat is written. It asks for one beat more
than the second rule, because an edit can leave the last byte of one beat
waiting for the next beat, and every beat after the first entry then gives
one output beat within the 3 cycles of the edit pipeline. At 10 Gb/s a
frame of up to 128 bytes after its edits has therefore been read whole when
it starts. A PTP event frame must in addition have its timestamp record
ready, as the next sections describe. Once the
first word is valid, ``tvalid`` stays high until the last word is accepted,
and every word but the last has all 8 bytes enabled.

To keep a stored frame free of gaps, the buffer manager must deliver the
remaining beats in time. The MAC can accept word ``w`` of a frame no earlier than
``(w - 8) * 24.576 Gb/s / R`` cycles after the first word, where ``R`` is the
port's line rate, and a beat takes 4 cycles from ``bm_rd`` to the gearbox.
With 4 beats banked at the start (or due within 3 cycles) and 8 credits,
this is met when the buffer manager serves every stream that holds a credit
and has a beat ready at least once every ``floor(98.3 / R)`` cycles with
``R`` in Gb/s (9 cycles at 10 Gb/s, 19 at 5 Gb/s, 39 at 2.5 Gb/s and 98 at
1 Gb/s). A returned credit then reaches the queue as a beat at least 12 cycles
before it is needed at 10 Gb/s.

For a cut-through copy the ingress port delivers the beats, at least at the
egress rate because of the cut-through rule. Below 10 Gb/s the buffer
manager passes each beat on in the cycle after it is stored and serves such
a copy as urgent, but the last beat waits for the end record, which comes
about 14 cycles later. The MAC may take the first 9 words of a frame at
once and then one output beat every ``98.3 / R`` cycles, the rate at which
the beats of a copy from an ingress port of the same speed reach the queue,
and the gearbox must present each word as soon as the MAC takes the one
before. With ``B`` beats stored when the frame starts, the last beat is in
time if ``(4 * B - 13) * 24.576 / R`` cycles cover the wait for the end
record, and with 3 beats banked for ``w`` cycles if ``w - 24.576 / R``
does. The table gives each speed 22 cycles, which leaves 8 cycles of margin against a beat that
arrives late, behind other reads of the buffer manager, in the receive
arbitration or behind the end records of other frames. The rule of ``B``
beats starts a copy whose writer is far ahead, such as an opened copy,
without the wait. At 10 Gb/s the buffer manager holds back the newest beat
of a copy until the next one is stored, and the 4 banked beats of a stored
copy then cover the same time. Output beats are counted after the edits, so
a copy whose edits remove bytes waits for one ingress beat more.

The beat store has two banks. Each bank keeps one copy of its entries per
read port and has one read port for every 4 egress ports (3 at full size, 1
at layout size), and port ``p`` reads through port ``p mod`` the number of
read ports. Each read port grants the reads of running frames first, those
with the fewest staged words ahead of the others. One read serves every
stream of its read port that asks for the same beat. A running frame asks for
its third beat when its first beat has been sent, so at one word per cycle
the read has 4 cycles to be granted. When every MAC takes its burst at once,
each read port of a bank has at most 4 such reads to grant in those 4 cycles.

If a word is still missing when the MAC could take it, the unit ends the frame
with a one-byte word of value 0x00 with ``tlast`` and ``tuser`` set, and
discards the rest of the frame as it arrives. This keeps the MAC contract but
loses the frame. It happens when the buffer manager misses the requirement
above, or when more running frames wait for a beat store read than a read
port can grant in time, which the known issues list as a bound reasoned but
not proved.

Held frames
^^^^^^^^^^^

The express prefetch of the buffer manager fetches the first beats of a
port's next express frame before it may start, and the buffer manager opens
the copies of a cut-through frame on idle streams before they are dequeued.
The unit keeps such a frame in the stream's output queue with two inputs per
stream. Because the stream is idle when the hold rises, the first two output
beats of the held frame are staged at once, so a release needs no read of
the beat store.

.. list-table::
   :header-rows: 1

   * - Input
     - Width
     - Meaning
   * - ``bm_pf_hold``
     - 2 P
     - While high, the stream starts no frame
   * - ``bm_pf_discard``
     - 2 P
     - One-cycle pulse that drops the held frame of the stream

You may raise ``bm_pf_hold[s]`` only in a cycle after one in which
``tx_stream_busy[s]`` is low, so every beat that arrives while it is high
belongs to the held frame. While the frame is held, ``tx_stream_busy[s]``
stays low, because the selection must be able to choose it. When the hold
falls, the frame starts as soon as its start rule is met. A whole held frame
meets it, and so do 5 held beats whatever the edits remove (4 held beats
give only 3 output beats when the edits remove bytes from the frame). The
buffer manager holds 5 beats of a stored prefetch and up to 8 of a
cut-through copy, prefetched or opened. Send at most one held frame at a time.

A discard pulse, given while the hold is high and at least 3 cycles after the
last held beat was on ``bm_rd``, drops every entry of the held frame and its
timestamp record, returns their credits, and gives no ``tx_stat`` event. Later
beats of the frame are dropped as well. If the held frame had not ended, the
credit of its last beat comes back when the next first beat of the stream
passes the edit pipeline. You can keep the hold high and send the beats of
another frame, or lower it.

A per-port reset request empties the held frame with the rest of the queue.
While the hold is high, its entries and a first beat of it that the request
drops in the edit pipeline give no ``tx_stat`` event, because the buffer
manager aborts the held copy and reads it again from its head. Once a
request has seen the hold high, the hold must stay high until a discard
pulse. Do not raise the hold while ``csr_port_rst_req`` or ``csr_port_rst``
is high. A first beat that leaves the edit pipeline in the cycle of the
discard pulse belongs to the next copy and is counted.

Per-port reset
^^^^^^^^^^^^^^

When ``csr_port_rst_req[p]`` rises, the unit acts on both streams of port
``p``:

- A frame in transmission keeps its current word until the MAC accepts it.
  If that word is not the last, the unit then sends the one-byte error word
  described above and holds it until it is accepted.
- Frames not yet started are discarded, and the output queue is emptied.
- Beats that arrive while ``csr_port_rst_req[p]`` or ``csr_port_rst[p]`` is
  high are discarded. Their credits, and those of every discarded queue entry,
  are returned.

The first two actions are timed from the rise of the request and complete
even if the request falls before the MAC accepts the current word. A request
of one cycle therefore ends the frame in transmission with the error word and
discards every queued entry, as a long one does. The discarded entries are
those in the output queue while the request is high, which include the beats
that had passed the edit pipeline before the rise. A frame whose first beat
arrives after the request has fallen is sent as usual.

``tx_port_quiesced[p]`` is high while ``csr_port_rst_req[p]`` is high and
neither stream has a frame open or a word valid. ``tvalid`` stays low while
``csr_port_rst[p]`` is high. After the port leaves reset, each stream waits
for a first beat, so the rest of a frame that was cut by the reset is
discarded.

The timestamp records of the port's streams are discarded while
``csr_port_rst_req`` or ``csr_port_rst`` is high, and so is a strobe capture
that has not yet reached the timestamp FIFO. Entries already in the FIFO stay.

Statistics and status
^^^^^^^^^^^^^^^^^^^^^

Every frame that ends on the MAC interface gives one ``tx_stat`` event with
the port, ``pmac`` set for the preemptable stream, the length (the number of
bytes the MAC accepted, the one-byte error word included) and ``err`` (the
frame ended with ``tuser``). The event follows the acceptance of the last
word by at least 2 cycles. Events of different streams are issued round
robin, one per cycle, and each stream queues up to 4 of them.

Every copy gives exactly one event. A copy whose first word was valid on the
MAC interface before the reset is a sent frame and gives the event above,
with ``err`` set when the reset ended it with the error word. A copy that
a per-port reset discards before its first word is valid gives one
``tx_stat`` event with ``discard`` set, length 0 and ``err`` clear. These are
the copies whose first beat arrives while ``csr_port_rst_req`` or
``csr_port_rst`` is high, and the copies whose first beat is in the edit
pipeline or the output queue, with no word of it sent, when the reset empties
the queue, except for a held frame (see Held frames). A stream reports its
sent frames before its discards, and it counts up to 31 pending discards.

``tx_stream_busy[s]`` is high while stream ``s`` has a beat in the edit
pipeline, an open frame in the edit state, an entry in its output queue or a
word on the MAC interface.

Latency
^^^^^^^

.. list-table::
   :header-rows: 1

   * - Path
     - Cycles
   * - Beat on ``bm_rd`` to queue entry written, and staged when the
       stream is idle
     - 3
   * - Beat on ``bm_rd`` that meets the start rule, with the second output
       beat staged, to first word valid
     - 4, or 2 when it meets the rule of beats not yet in the queue
   * - Third output beat written, below 10 Gb/s, to first word valid
     - the wait of the port speed plus 1
   * - First cycle with ``bm_pf_hold`` low, for a held frame that meets the
       start rule, to first word valid
     - 1
   * - Last word of a queue entry taken to its credit pulse
     - 1, later while earlier credits are queued
   * - First beat of a one-step event frame on ``bm_rd`` to first word
       valid, at the earliest
     - 12
   * - Strobe to two-step FIFO entry readable, at the earliest
     - 8

Timestamp records
^^^^^^^^^^^^^^^^^

Every frame whose FI has ``ptp_event`` set gets a timestamp record when its
first read beat passes the edit pipeline. The record is a one-step record when
``csr_port_one_step`` of the egress port is set in that cycle, and a two-step
record otherwise, so a change of ``PORT_CTRL.ONE_STEP`` applies to frames read
after it. The record is written once into a record store shared by all
streams, for every stream that takes the beat, and each stream queues
pointers to up to 4 records, which is enough because 8 credits never hold
more than 4 frames that have not started. The store holds 5 records per
stream, the fifth being that of a started two-step frame whose strobe has
not yet reached the timestamp FIFO. A record is freed when its last stream
has used or dropped it. The records of a port are dropped when
``csr_port_rst_req`` or ``csr_port_rst`` rises, and the record of a held
frame when the frame is discarded.

An event frame starts only when its own record is the oldest of its stream
and, in addition:

- for a one-step record, the record has been read from the store and turned
  into the constant part (see below), and the constant part and the first
  two output beats of the frame have stood unchanged in the stream for 4
  cycles, which the correction pipeline needs;
- for a two-step record, the egress timestamp of the previous two-step event
  frame of the stream has been taken into the timestamp FIFO.

Frames without ``ptp_event`` are never held back.

One-step correction
^^^^^^^^^^^^^^^^^^^

A one-step event frame leaves with its correction field replaced by the value
of the section on time and timestamps, where ``a`` is the cycle in which the
MAC accepts the frame's first word. The correction field is the 8 bytes from
output byte ``ptp_offset + 8 + d``, where ``d`` is the change of length made by
the tag and R-TAG edits (-10 to +10 bytes). ``correction_in`` is read from the
stored frame, and ``R_in`` is the FI ``resid`` field. No other byte changes, and
no checksum is involved because the correction is only applied at layer 2.

The record holds ``R_in`` and the position of the field. When a one-step
record is the oldest of its stream, the stream reads it from the store and
forms the constant part ``PORT_TX_LATENCY - R_in`` with the register value of
that time, in 2 cycles. ``correction_in`` is taken from output beats 0 and 1
of the frame, which are both staged before it starts. A pipeline per stream
adds ``ptp_resid_lead`` to the constant part, shifts the sum and adds
``correction_in``, so that in every cycle it holds the corrected value for
that cycle. Acceptance of the first word freezes that value until the frame's
last word, and the field can leave as early as the third word. A change of
``PORT_TX_LATENCY`` therefore applies to the one-step frames whose record is
read after it.

The residence counter is never stepped, so a step of the time base while the
frame waits in a queue does not change its correction.

Two-step timestamps
^^^^^^^^^^^^^^^^^^^

A two-step event frame leaves unchanged. The MAC's start-of-frame strobe
``tx_*_sof`` of the frame marks its egress time::

   T_out = time(c) + ((o * addend(c)) >> 8)

where ``c`` is the strobe cycle, ``o`` is ``tx_*_sof_offset`` and ``time(c)``
and ``addend(c)`` are as for the ingress timestamp. ``PORT_TX_LATENCY`` is not
added. The unit then writes an entry into the timestamp FIFO.

Strobes are matched to frames in order, separately for each stream. The MAC
must give one strobe per frame, in the cycle it accepts the frame's first word
or later, and before it accepts the first word of the next frame of the
stream. A strobe with no started frame waiting for it is ignored. If the next
frame starts before the strobe of a two-step event frame has come, that frame
gets no entry.

Strobes of different streams are served round robin, one per cycle, so a
strobe waits at most 24 cycles. The unit keeps ``time(c)`` and
``addend(c)`` of the last 32 cycles in a RAM and reads them when the strobe is
served. An entry is written at the earliest 8 cycles after its strobe. The FIFO holds 16
entries. An entry that finds it full is dropped and sets ``TS_STATUS.OVERFLOW``.
``tx_irq_two_step`` pulses for one cycle in the cycle after an entry is written
into the empty FIFO.

Reading the FIFO
^^^^^^^^^^^^^^^^

You read ``TS_STATUS`` for the number of entries, then read ``TS_DATA0`` to
``TS_DATA7`` once per entry. The words show the oldest entry, and the read of
``TS_DATA7`` removes it, so read it last. While the FIFO is empty the data
registers read zero and a read of ``TS_DATA7`` has no effect.

The ingress timestamp carries only the low 16 bits of its seconds. You recover
the full value from the egress seconds as
``sec_out - ((sec_out - sec_in16) mod 2^16)``, which holds for residence times
below 65,536 s when the time base was not stepped meanwhile.

Registers
^^^^^^^^^

Offsets are from 0x03000. Every access is answered one cycle after the
request, and other offsets answer with SLVERR.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x000
     - TS_STATUS
     - r, w1c
     - 0
     - bits 4:0 number of entries (0 to 16), bit 8 OVERFLOW (an entry was
       dropped, write 1 to clear)
   * - 0x010
     - TS_DATA0
     - r
     - 0
     - bits 15:0 sequenceId, bits 23:16 domainNumber, bits 27:24 messageType
   * - 0x014
     - TS_DATA1
     - r
     - 0
     - bits 4:0 egress stream (``2 * port + pmac``), bits 31:16 ingress
       seconds 15:0
   * - 0x018
     - TS_DATA2
     - r
     - 0
     - ingress nanoseconds
   * - 0x01C
     - TS_DATA3
     - r
     - 0
     - ingress fraction
   * - 0x020
     - TS_DATA4
     - r
     - 0
     - egress seconds 31:0
   * - 0x024
     - TS_DATA5
     - r
     - 0
     - bits 15:0 egress seconds 47:32
   * - 0x028
     - TS_DATA6
     - r
     - 0
     - egress nanoseconds
   * - 0x02C
     - TS_DATA7
     - r
     - 0
     - egress fraction, the read removes the entry

The ingress fields are the FI ``ts`` field, and ``messageType``,
``domainNumber`` and ``sequenceId`` come from the FI as well.

Egress unit (wts_tx)
~~~~~~~~~~~~~~~~~~~~

The egress unit takes the read beats of the buffer manager, edits the
header of each copy in one shared pipeline, and sends the result on the
express or preemptable MAC stream of the egress port. Each of the 24 streams
has its own output FIFO of 12 beats and a 256-to-64-bit gearbox. The beats of
different streams can arrive interleaved in any order, so every stream keeps
its own edit state between beats.

Read beats and credits
^^^^^^^^^^^^^^^^^^^^^^

``bm_rd`` carries at most one beat per cycle. The unit relies on these
properties of the beats of one stream:

- they arrive in frame order, and every beat but the last of a frame holds
  32 bytes;
- the first beat carries the frame info (FI) and the copy's edit bits;
- the stored length is at least 60 bytes, so the first beat is full;
- ``err`` is set on the last beat of a copy that must leave with the error
  marker.

A beat of a stream that has no open frame (its first beat was never seen)
is discarded. A beat of a port whose ``csr_port_rst_req`` or ``csr_port_rst``
is high is discarded too, and so is the rest of the frame it belongs to.

``tx_credit[s]`` pulses once for every beat of stream ``s``. The credit of a
beat is returned when the gearbox has taken the last word of the FIFO entry
that holds the beat's last byte, or when that entry or the beat itself is
discarded, so the unit never holds more than
``WTS_TX_CREDITS`` (8) beats of a stream. Credits freed in the same cycle are
queued and pulse one per cycle. An edit adds at most 10 bytes to a frame of at
least 60 bytes, so 8 read beats never fill more than 12 FIFO entries and the
FIFO cannot overflow.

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

The new R-TAG holds the EtherType 0xF1C1, a reserved field of 16 zero bits
and ``rtag_seq``. The unit has no input for ``RTAG_ETYPE`` yet, so it always
uses 0xF1C1, the register's reset value.

The edits change the length by -10 to +10 bytes. Because the stored frame has
at least 60 bytes, padding adds at most 10 bytes and only to the second
output beat. The error marker (``tuser`` on the last word) is set when the
copy's last read beat has ``err`` set.

Transmission
^^^^^^^^^^^^

A frame starts on the MAC interface when its last output beat is in the FIFO
or when the FIFO holds 4 output beats (128 bytes) of it. A frame of up to 128
bytes after its edits is therefore always sent whole from the FIFO. Once the
first word is valid, ``tvalid`` stays high until the last word is accepted,
and every word but the last has all 8 bytes enabled.

To keep a frame free of gaps, the buffer manager must deliver the remaining
beats in time. The MAC can accept word ``w`` of a frame no earlier than
``(w - 8) * 24.576 Gb/s / R`` cycles after the first word, where ``R`` is the
port's line rate, and a beat takes 4 cycles from ``bm_rd`` to the gearbox.
With 4 beats banked at the start and 8 credits, this is met when the buffer
manager serves every stream that holds a credit and has a beat ready at least
once every ``floor(98.3 / R)`` cycles with ``R`` in Gb/s (9 cycles at
10 Gb/s, 19 at 5 Gb/s, 39 at 2.5 Gb/s and 98 at 1 Gb/s). A returned credit
then reaches the FIFO as a beat at least 15 cycles before it is needed at
10 Gb/s. For a cut-through copy the same holds when the ingress port delivers
at least at the egress rate, which the cut-through rule ensures.

If a word is still missing when the MAC could take it, the unit ends the frame
with a one-byte word of value 0x00 with ``tlast`` and ``tuser`` set, and
discards the rest of the frame as it arrives. This keeps the MAC contract but
loses the frame, and it happens only when the buffer manager misses the
requirement above.

Per-port reset
^^^^^^^^^^^^^^

When ``csr_port_rst_req[p]`` rises, the unit acts on both streams of port
``p``:

- A frame in transmission keeps its current word until the MAC accepts it.
  If that word is not the last, the unit then sends the one-byte error word
  described above and holds it until it is accepted.
- Frames not yet started are discarded, and the FIFO is emptied.
- Beats that arrive while ``csr_port_rst_req[p]`` or ``csr_port_rst[p]`` is
  high are discarded. Their credits, and those of every discarded FIFO entry,
  are returned.

``tx_port_quiesced[p]`` is high while ``csr_port_rst_req[p]`` is high and
neither stream has a frame open or a word valid. ``tvalid`` stays low while
``csr_port_rst[p]`` is high. After the port leaves reset, each stream waits
for a first beat, so the rest of a frame that was cut by the reset is
discarded.

Statistics and status
^^^^^^^^^^^^^^^^^^^^^

Every frame that ends on the MAC interface gives one ``tx_stat`` event with
the port, ``pmac`` set for the preemptable stream, the length (the number of
bytes the MAC accepted, the one-byte error word included) and ``err`` (the
frame ended with ``tuser``). The event follows the acceptance of the last
word by at least 2 cycles. Events of different streams are issued round
robin, one per cycle, and each stream queues up to 4 of them.

``tx_stream_busy[s]`` is high while stream ``s`` has a beat in the edit
pipeline, an open frame in the edit state, an entry in its FIFO or a word on
the MAC interface.

Latency
^^^^^^^

.. list-table::
   :header-rows: 1

   * - Path
     - Cycles
   * - Beat on ``bm_rd`` to FIFO entry written
     - 3
   * - Beat on ``bm_rd`` that meets the start rule to first word valid
     - 4
   * - Last word of a FIFO entry taken to its credit pulse
     - 1, later while earlier credits are queued

Registers
^^^^^^^^^

The unit owns the window at 0x03000, reserved for the two-step timestamp
FIFO. No register is mapped yet, so every read and write answers SLVERR one
cycle after the request, and reads return zero.

One-step correction
^^^^^^^^^^^^^^^^^^^

The one-step correction, the egress timestamps and the two-step FIFO are not
built yet, and PTP event frames leave unchanged. The correction will follow
the formula of the section on time and timestamps, using these rules:

- It applies when ``PORT_CTRL.ONE_STEP`` of the egress port is set and the FI
  marks a PTP event message (``ptp_event``).
- The correction field lies at ``ptp_offset + 8`` of the stored frame and
  moves with the frame edits.
- The constant part ``correction_in`` together with
  ``PORT_TX_LATENCY - R_in`` (the FI ``resid`` field) is formed when the
  frame's first beat arrives.
- A pipeline fed by ``ptp_resid_lead`` adds the residence counter value of
  every coming cycle, and the value for the cycle in which the MAC accepts
  the first word is frozen and written into the correction field. The field
  leaves at the earliest in the third word.

The residence counter is never stepped, so a step of the time base while the
frame waits in a queue does not change its correction.

Replication and decision (wts_frer)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The replication unit combines the parsed header, the filter result and the
forwarding result of every frame into the decision record ``frer_dec``,
exactly 8 cycles after ``prs_ph``. On the way it applies sequence generation
and splitting from the generation table. It completes every end record and
issues ``frer_end`` exactly 4 cycles after ``psfp_end`` (8 cycles after
``prs_end``). On the way it runs the 256 recovery functions of IEEE 802.1CB,
clause 7.4.3, on the end records of frames that carry recovery.

Decision
^^^^^^^^

Let ``p`` be the ingress port (``stream >> 1``) and ``G`` the generation
entry of the frame's handle, or an all-zero entry when the frame has no
handle.

1. Destinations. When the split mask of ``G`` is not 0 it replaces the
   forwarding result: the destination mask is the split mask without port
   ``p`` and without ports at or above ``NUM_PORTS``. Otherwise it is the
   ``dest`` of ``fdb_fr``.
2. Drop reason, first wins: ``PARSE`` (parsed ``drop``), the forwarding
   reason when ``fdb_fr`` drops with any reason but ``NO_DEST``, the filter
   reason when ``psfp_sf`` does not pass, and ``NO_DEST`` when the mask of
   step 1 is empty. With a split mask in use a ``NO_DEST`` drop of the
   forwarding result does not count, only the split destinations do.
3. Untagging. The untag mask is the VLAN's untagged set, which ``fdb_fr``
   carries whole, AND the destination mask of step 1. A copy that a split
   mask sends to a port outside the forwarding result therefore leaves
   without its classified tag whenever the VLAN lists that port as
   untagged. A dropped frame has an empty mask.
4. Sequence generation. The frame is generated when ``G`` has generation
   enabled, the frame carries no R-TAG and it is not dropped. A generated
   frame takes the sequence counter of ``G`` as its sequence number, and the
   counter advances by one, wrapping from 0xFFFF to 0. A frame that is
   dropped or already carries an R-TAG leaves the counter unchanged.

.. list-table:: Decision record fields
   :header-rows: 1

   * - Field
     - Value
   * - ``stream``, ``tag``
     - From the parsed header
   * - ``drop``, ``reason``
     - Step 2
   * - ``dest``
     - Step 1, 0 when dropped
   * - ``prio``
     - ``ipv`` of ``psfp_sf`` when ``ipv_valid``, else the classified PCP
   * - ``ct_ok``
     - Express ingress stream and recovery not enabled in ``G``
   * - ``untag``
     - ``untag`` of ``fdb_fr`` AND ``dest``
   * - ``rtag_strip``
     - Strip mask of ``G`` AND ``dest`` when the frame carries an R-TAG,
       else 0
   * - ``rtag_insert``
     - ``dest`` when the frame is generated, else 0
   * - ``fi``
     - Frame info, below

The frame info holds the parsed VID, PCP, DEI, ``cls_tag``, ``num_tags``,
``rtag``, ``ptp_event``, ``ptp_offset``, ``ptp_msgtype``, ``ptp_domain`` and
``ptp_seq``, the low 80 bits of the ingress timestamp, the residence counter
value, ``handle_valid`` (``sid_hit``) and ``handle``. ``rtag_seq`` is the
generated sequence number for a generated frame and the parsed R-TAG sequence
number otherwise. ``rtag`` always describes the received frame.

Each generated frame sets ``gen`` and its ``handle`` in the ``frer_stat``
word of the next cycle (see Statistics under recovery).

Two frames of one handle in consecutive slots get consecutive numbers, because
the counter is written back before the next slot reads it.

End record
^^^^^^^^^^

``good`` is 1 when the end token has no receive error flag, ``psfp_end`` is
good and recovery, if it runs, passes the frame. ``reason`` is ``RX_ERROR``
for a receive error, else the reason of ``psfp_end``, else ``FRER_DISCARD``
when recovery discards the frame, else ``NONE``. All other fields are passed
on unchanged.

Recovery
^^^^^^^^

A frame is offered to recovery function ``i`` when all of these hold:

* the frame has a stream handle and its generation entry has ``rcv_en`` set
  and ``rcv_index`` equal to ``i``, both as read at ``prs_ph``
* the decision record of the frame does not drop it
* the end token has no receive error and ``psfp_end`` is good
* function ``i`` is enabled

Any other frame leaves recovery untouched, so a corrupted or filtered copy
never consumes the sequence number of a good one. The function works on the
R-TAG sequence number ``rtag_seq`` of the received frame. Frames are
processed in the order of their end tokens, and each one sees the state left
by the previous frame of any stream.

Every function holds the last accepted number ``seq``, a history bitmap
``history`` (bit ``k`` stands for ``seq - k``), a take-any flag and the time
of the last accepted frame. Let ``d = (rtag_seq - seq) mod 2^16`` and
``b = (seq - rtag_seq) mod 2^16``, and let ``L`` be the history length. The
steps below run once per frame, in this order.

1. Reset timer. When take-any is clear, the timeout is not 0 and the frame
   arrives at least ``timeout`` microseconds after the last accepted frame,
   the function is reset first: take-any is set, the history is cleared and
   a ``RESET`` event is sent.
2. A frame without R-TAG is tagless. It passes when ``take_no_seq`` is set
   and is discarded otherwise. It sends ``TAGLESS`` and changes no state.
3. With take-any set, the frame passes, ``seq`` becomes ``rtag_seq``, the
   history becomes all ones in its ``L`` bits and take-any is cleared.
4. Vector recovery, with take-any clear:

   * ``0 < d < L`` and ``d < 2^15``: the frame passes. The history moves up
     by ``d`` bits, bit 0 is set, bits from ``L`` upwards are cleared and
     ``seq`` becomes ``rtag_seq``. One ``LOST`` event is sent for every 0
     bit that leaves the ``L`` bits. ``OUT_OF_ORDER`` is sent when ``d`` is
     not 1.
   * otherwise ``b < L``: the frame passes when history bit ``b`` is 0, sets
     that bit and sends ``OUT_OF_ORDER``. When the bit is 1 the frame is a
     duplicate and is discarded.
   * otherwise the frame is rogue and is discarded.

5. Match recovery, with take-any clear: the frame is a duplicate and is
   discarded when ``d`` is 0. Otherwise it passes, ``seq`` becomes
   ``rtag_seq`` and ``OUT_OF_ORDER`` is sent when ``d`` is not 1.

A frame with an R-TAG sends exactly one of ``PASSED``, ``DISCARDED`` (a
duplicate) or ``ROGUE``. A frame that passes restarts the reset timer. A
discarded frame leaves with reason ``FRER_DISCARD``.

The history length is 2 to 32. A written value of 0 or 1 is stored as 2,
because with one bit no frame after the first could advance the function,
and a value above 32 is stored as 32. With vector recovery and ``L`` bits of
history, no function ever delivers a number twice while that number lies
within ``L`` of the newest accepted one, unless a reset (step 1 or a table
write) comes between the two copies. Match recovery keeps no history and
discards only a repeat of the last accepted number, so an older number
passes again once a newer one has been accepted.

Numbers wrap from 65,535 to 0 through the modular ``d`` and ``b``, so 0
follows 65,535 with ``d`` equal to 1. When a reset comes between two copies
of a number, the later copy is the first frame after take-any and passes.
With vector recovery it also marks the ``L - 1`` numbers below it as seen,
so for a copy of 0 to ``L - 2`` these include 65,535 and the numbers below
it.

Timer and background scan
'''''''''''''''''''''''''

Time is a free-running microsecond count of the core clock, one tick every
384 cycles (1 us at the nominal 384 MHz), started at ``rst_n``. In cycle
``k``, counted from 0 in the cycle in which ``rst_n`` rises, the count is
``k / 384`` rounded down. It is independent of the time base, so a step of
``ptp_time`` never resets a function. The count of an operation is the one
2 cycles before its ``frer_end`` for a frame, and 2 cycles before its
``frer_tbl_ack`` for a table request.

When no frame arrives, a background scan visits one function in every slot
that carries no recovery frame and no table request, and applies step 1 and
the latent error timers. A timer that expires on an idle function therefore
acts within 256 free slots of its expiry (about 1.4 us when the unit is
idle). The scan keeps every stored time within reach of the 24-bit count.

Latent error detection
''''''''''''''''''''''

Latent error detection is the latent error detection function of IEEE
802.1CB, Frame Replication and Elimination for Reliability, clause 7.4.4,
configured through the latent error objects of the sequence recovery table
in clause 10.4.1. It finds a member stream that has failed, or a surplus
copy, while recovery still delivers every number.

Each function keeps a signed difference ``D``. A frame with R-TAG that
passes adds ``paths - 1``, and a frame that is discarded as a duplicate
(``DISCARDED``) subtracts 1. Rogue and tagless frames leave ``D`` unchanged.
With ``paths`` healthy member streams every number passes once and is
discarded ``paths - 1`` times, so ``D`` stays at 0. A failed member makes it
grow, and a surplus copy makes it fall. ``D`` is the standard's difference
counted from its base difference, because a latent reset sets ``D`` to 0
where the standard takes a new base. It holds 16 bits and saturates at
-32,768 and 32,767, which no 12-bit ``limit`` can tell apart from a larger
magnitude.

Two timers act on ``D``. Both start at the table write and are disabled by
``latent_en`` 0 or by a period of 0.

.. list-table:: Latent error timers
   :header-rows: 1

   * - Timer
     - Due
     - Action
   * - Test
     - Every ``test_period`` us after the write
     - When ``|D| > limit``, one ``LATENT_ERROR`` event and a one-cycle
       pulse of ``frer_irq_latent``. ``D`` is not changed.
   * - Reset
     - Every ``reset_period`` times 256 us after the write
     - ``D`` becomes 0, and one ``LATENT_RESET`` event is sent (the latent
       error reset count of IEEE 802.1CB)

The comparison is strict and takes the magnitude, so ``D`` equal to
``limit`` or to ``-limit`` is no error, ``limit + 1`` and ``-limit - 1`` are,
and the magnitude of -32,768 is 32,768. With ``limit`` 0 any nonzero ``D`` is
an error.

A due test or reset is carried out by the first operation on the function,
a frame or a scan visit, whose count ``t`` is at or after its due time. The
test comes first, then the reset, then step 1 and the frame's own recovery
step. A frame whose ``t`` equals a due time therefore counts towards the
next interval, and a frame whose ``t`` is one less counts towards the
interval that ends. When a test and a reset fall due at one time, the test
sees the whole interval before the reset clears it. Each timer that acts
moves its due time on by exactly one period, so the due times stay at the
write time plus whole periods. A timer that finds itself at least two
periods behind acts once and restarts its due times from ``t``. This only
happens when a period is shorter than the time the scan takes to come round
(see above), or when recovery frames of other functions hold the scan off
for that long.

The reset timer of step 1 does not touch ``D`` or the latent error timers,
and a test runs on the stored ``D`` while take-any is set. For a frame, the
latent error event follows the frame's own events and
``frer_irq_latent`` pulses in the cycle of its ``frer_end``. A timer that
acts once for several periods behind sends one ``LATENT_RESET`` event.

Statistics
''''''''''

The events of one recovery operation leave as one record, in the
``frer_stat`` word of the cycle after the record. The word also carries the
generation event of that cycle, so neither waits for the other and nothing
is queued. ``wts_csr`` counts every field of the word at once.

.. list-table:: ``frer_stat`` word (34 bits)
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 0
     - ``gen``
     - A frame was generated
   * - 10:1
     - ``handle``
     - Handle of the generated frame
   * - 11
     - ``rcv``
     - A recovery record is present
   * - 19:12
     - ``index``
     - Recovery function
   * - 20
     - ``reset``
     - Count ``RESET``
   * - 24:21
     - ``kind``
     - ``PASSED``, ``DISCARDED``, ``ROGUE``, ``TAGLESS``, or ``GEN_FRAME`` for none
   * - 25
     - ``ooo``
     - Count ``OUT_OF_ORDER``
   * - 31:26
     - ``lost``
     - Lost sequence numbers to add to ``LOST``, 0 to 32
   * - 32
     - ``latent``
     - Count ``LATENT_ERROR``
   * - 33
     - ``latent_reset``
     - Count ``LATENT_RESET``

Fields of a half whose flag is 0 are 0. ``frer_stat_valid`` is high when
either flag is set. ``wts_frer_stat_chk`` asserts that every record and
generation event leaves unchanged in the next cycle and that ``lost`` stays
within 32.

Table RECOVERY
^^^^^^^^^^^^^^

The table id is ``WTS_TBL_RECOVERY`` (8). Indexes run from 0 to 255, one
entry per recovery function.

.. list-table:: Recovery entry
   :header-rows: 1

   * - Bits of TBL_DATA
     - Field
     - Meaning
   * - 0 (DATA0)
     - ``en``
     - Function enabled
   * - 1 (DATA0)
     - ``match``
     - 1 for match recovery, 0 for vector recovery
   * - 2 (DATA0)
     - ``take_no_seq``
     - Pass frames without R-TAG
   * - 3 (DATA0)
     - ``latent_en``
     - Latent error test enabled
   * - 7:4 (DATA0)
     - ``paths``
     - Number of member streams, 1 to 15, for the latent error difference
       (a written 0 is stored as 1)
   * - 13:8 (DATA0)
     - ``hist_len``
     - History length, 2 to 32
   * - 15 (DATA0)
     - ``take_any``
     - Read only, take-any flag
   * - 31:16 (DATA0)
     - ``seq``
     - Read only, last accepted sequence number
   * - 51:32 (DATA1 19:0)
     - ``timeout``
     - Reset timeout in microseconds, 0 for no timer
   * - 63:52 (DATA1 31:20)
     - ``limit``
     - Latent error difference, the largest ``|D|`` without an error
   * - 83:64 (DATA2 19:0)
     - ``test_period``
     - Latent error test period in microseconds, 0 for no test
   * - 95:84 (DATA2 31:20)
     - ``reset_period``
     - Latent error reset period in units of 256 us, 0 for no reset
   * - 127:96 (DATA3)
     - ``history``
     - Read only, history bitmap

All other bits read as 0 and are ignored on write. ``WRITE`` replaces the
configuration and restarts the function. Take-any is set, ``seq``, the
history and ``D`` are cleared, and the reset timer and both latent error
timers start from the write. ``READ`` returns the entry as stored, so a timer that has expired
but has not yet been seen by a frame or the scan still reads take-any 0.
Other operations answer ``BAD_OP``, and an index above 255 answers
``BAD_INDEX``.

Timing
''''''

The function state sits in a two-port RAM that is read 5 cycles after
``prs_end`` and written back 7 cycles after it. Frames, scans and table
requests all use the first cycle of a slot, so two operations on one
function are always 2 cycles apart and the second one gets the written
entry by forwarding. A table request waits for a slot without a recovery
frame and answers 3 cycles after it starts. A frame reads the entry as
left by the table write when its read comes after the write, and the old
entry otherwise.

The handle to function mapping (``rcv_en`` and ``rcv_index``) is a copy of
the generation table read at ``prs_ph``. A frame whose ``prs_ph`` comes
after the cycle of a generation write sees the new mapping. The decision
record still takes ``ct_ok`` from the entry read 6 cycles after ``prs_ph``.

After ``rst_n`` the unit clears every recovery entry in 256 cycles, in
parallel with the generation table, so ``frer_init_done`` still rises after
1,024 cycles.

Table GEN
^^^^^^^^^

The table id is ``WTS_TBL_GEN`` (4). Indexes run from 0 to 1,023, one entry
per stream handle.

.. list-table:: Generation entry
   :header-rows: 1

   * - Bits of TBL_DATA
     - Field
     - Meaning
   * - 0 (DATA0)
     - ``gen_en``
     - Sequence generation enable
   * - 1 (DATA0)
     - ``rcv_en``
     - Recovery enable
   * - 15:8 (DATA0)
     - ``rcv_index``
     - Recovery function of the handle
   * - 31:16 (DATA0)
     - ``seq``
     - Sequence number of the next generated frame
   * - 43:32 (DATA1 11:0)
     - ``split``
     - Split port mask, 0 for no splitting
   * - 59:48 (DATA1 27:16)
     - ``strip``
     - Ports that strip a received R-TAG

All other bits read as 0 and are ignored on write. ``READ`` returns the entry
with the present counter, ``WRITE`` replaces it (counter included), and other
operations answer ``BAD_OP``. An index above 1,023 answers ``BAD_INDEX``.

A header reads its entry 6 cycles after ``prs_ph`` and a generated frame
writes the counter back in the next cycle. A table write uses a cycle without
a write-back and a table read a cycle without a header read, so neither waits
more than one cycle. A header whose entry is read in the same cycle as a
table write, or later, sees the written entry. A table read in the cycle of a
write-back returns the advanced counter.

After ``rst_n`` the unit clears every entry in 1,024 cycles and then raises
``frer_init_done``. Table requests wait for it.

Registers
^^^^^^^^^

The window at 0x30000 holds no register. Every read and write in it answers
``SLVERR`` one cycle after the request, and a read returns 0.
``frer_irq_latent`` pulses for one cycle per latent error.

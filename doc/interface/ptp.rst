wts_ptp
=======

The time base keeps a lead counter of 48-bit seconds, 32-bit nanoseconds and
32-bit fraction and adds the increment (the addend, plus the slew amount while
a slew runs) every cycle. The distributed value ``ptp_time`` is the lead value
delayed by ``WTS_PTP_LEAD`` (8) cycles, so ``ptp_lead_time`` in cycle ``t``
equals ``ptp_time`` in cycle ``t + 8``, also across a step. The residence
counter ``ptp_resid_lead`` (64 bits, modulo 2^64) adds the same increments but
is never stepped, and ``ptp_resid`` is its delayed value. ``ptp_addend`` is the
increment that produced the current ``ptp_time``. ``ptp_step`` is high in
the cycle ``ptp_time`` first shows a step, and ``ptp_lead_step`` is high in the
cycle ``ptp_lead_time`` first shows it, 8 cycles earlier. The gate sequencers
of ``wts_tas`` and the stream gates of ``wts_psfp`` take the step from
``ptp_lead_step``. All values are zero after reset and the addend is
``0x2_9AAA_AAAB``.

Because the increment is below 16 ns, a window flag (nanoseconds at or above
999,999,984) is registered a cycle ahead, and the wrap is taken from it and
bit 9 of the sum alone.

Registers
---------

Offsets are from 0x02000. Every access is answered one cycle after the request.
Unlisted offsets answer with an error.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x000
     - CTRL
     - rw
     - 0
     - bit 0 capture 0 enable, bit 1 capture 1 enable, bit 2 periodic output
       enable (PPS_EN), bit 3 50% duty cycle (PPS_WAVE)
   * - 0x004
     - STATUS
     - r, w1c
     - 0
     - bit 0 capture 0 valid, bit 1 capture 1 valid
   * - 0x010
     - ADDEND_LO
     - rw
     - 0x9AAA_AAAB
     - write stages the low word, read returns the active addend
   * - 0x014
     - ADDEND_HI
     - rw
     - 0x2
     - bits 3:0, a write loads both words into the addend
   * - 0x020
     - TIME_SEC_LO
     - r
     - 0
     - seconds 31:0 of ``ptp_time``, and the read latches the rest
   * - 0x024, 0x028, 0x02C
     - TIME_SEC_HI, TIME_NS, TIME_FRAC
     - r
     - 0
     - latched seconds 47:32, nanoseconds and fraction
   * - 0x030, 0x034
     - RESID_NS, RESID_FRAC
     - r
     - 0
     - ``ptp_resid`` latched by the TIME_SEC_LO read
   * - 0x040 to 0x04C
     - STEP_SEC_LO, STEP_SEC_HI, STEP_NS, STEP_FRAC
     - rw
     - 0
     - step value
   * - 0x050
     - STEP_CMD
     - w
     - 0
     - 1 sets the time to the step value, 2 adds it
   * - 0x060
     - SLEW_AMOUNT
     - rw
     - 0
     - signed extra increment in 2^-32 ns
   * - 0x064
     - SLEW_COUNT
     - rw
     - 0
     - a write starts a slew of that many cycles, a read returns the cycles left
   * - 0x080 to 0x08C
     - CAP0_SEC_LO, CAP0_SEC_HI, CAP0_NS, CAP0_FRAC
     - r
     - 0
     - time of the last capture 0 event
   * - 0x090 to 0x09C
     - CAP1_SEC_LO, CAP1_SEC_HI, CAP1_NS, CAP1_FRAC
     - r
     - 0
     - time of the last capture 1 event
   * - 0x0A0, 0x0A4
     - PPS_START_SEC_LO, PPS_START_SEC_HI
     - rw
     - 0
     - seconds 31:0 and 47:32 of the first rising edge
   * - 0x0A8
     - PPS_START_NS
     - rw
     - 0
     - nanoseconds of the first rising edge, below 10^9
   * - 0x0AC
     - PPS_PERIOD
     - rw
     - 0
     - period in nanoseconds, 1 to 10^9
   * - 0x0B0
     - PPS_WIDTH
     - rw
     - 0
     - high time in nanoseconds, below PPS_PERIOD, unused with PPS_WAVE

Timing of changes
-----------------

Let ``w`` be the cycle in which the write reaches the unit.

.. list-table::
   :header-rows: 1

   * - Write
     - Effect
   * - ADDEND_HI
     - the new addend is the increment from cycle ``w + 4``
   * - SLEW_COUNT with n
     - the slew amount is added to the increments of cycles ``w + 4`` to ``w + n + 3``
   * - SLEW_AMOUNT while a slew runs
     - the new amount is added to the increments from cycle ``w + 4``
   * - STEP_CMD set
     - lead value in cycle ``w + 4`` equals the step value
   * - STEP_CMD add
     - lead value in cycle ``w + 4`` equals the lead value of ``w + 3`` plus its increment plus the step value

``ptp_lead_step`` is high in cycle ``w + 4``, and the step shows on
``ptp_time`` 8 cycles later, in cycle ``w + 12``, with ``ptp_step`` high. Every
write of STEP_CMD with 1 or 2 is a step, whatever its size, so an add of zero
or of less than one increment also raises both outputs. For an add, the step value is a normalized signed time, with
seconds in two's complement and nanoseconds below 10^9 (minus 0.5 s is seconds
-1 and 500,000,000 ns). A set value with nanoseconds at or above 10^9 is
carried once into seconds.

You must keep the addend plus the slew amount between 0.5 ns and 15.5 ns.
A write to SLEW_COUNT while a slew runs restarts the count with the amount in
SLEW_AMOUNT at that time.

Event capture
-------------

Each ``ptp_capture_in`` input passes through a two-flop synchronizer. With its
CTRL enable set, a rising edge seen in cycle ``e`` (two cycles after the input
changes) stores ``ptp_time`` of cycle ``e``, sets the valid flag and pulses
``ptp_irq_capture``. A later event overwrites the stored time.

Periodic output
---------------

``ptp_pps_out`` rises at the times ``S + k * P`` and falls at ``S + k * P +
W``, where ``S`` is the start time, ``P`` is PPS_PERIOD and ``W`` is PPS_WIDTH
(or ``floor(P / 2)`` with PPS_WAVE set), all with a zero fraction.
``ptp_irq_pps`` pulses in the cycle of every rising edge.

Each edge shows in the first cycle whose ``ptp_time`` (seconds and
nanoseconds) is at or past its scheduled time, subject to two limits. If the
write of CTRL that sets PPS_EN (from 0) reaches the unit in cycle ``w``, the
first edge comes no earlier than cycle ``w + 10``, and every later edge comes
at least 3 cycles after the one before. The edges are decided on
``ptp_lead_time`` and delayed by 8 cycles, so steps and rate changes are seen
exactly as on ``ptp_time``.

The schedule is not re-anchored after a step. After a backward step the output
holds its level until the time reaches the next edge again. After a forward
step the edges that were skipped follow each other 3 cycles apart until the
schedule has caught up, so you should restart the output with a new start time
after a large forward step. A start time in the past behaves the same way.

A write that clears PPS_EN in cycle ``w`` drops every pending edge, and the
output is low from cycle ``w + 2``. You must change the start, period and
width registers only while PPS_EN is clear.

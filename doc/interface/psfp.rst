Stream filters, gates and meters (wts_psfp)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The unit holds 1,024 stream filters indexed by stream handle, 64 stream gates
with their own gate control lists of up to 32 entries, and 512 two-rate
three-color flow meters. For every parsed header it issues the filter result
``psfp_sf`` exactly 4 cycles after ``prs_ph``, and for every end token the end
record ``psfp_end`` exactly 4 cycles after ``prs_end``. A filter selects its
gate with ``gate_id`` when ``gate_en`` is set, and its meter with
``meter_id`` when ``meter_en`` is set. Several filters can share a gate or a
meter.

Header time
^^^^^^^^^^^

A filter applies to a frame when all of these hold:

* the frame has a stream handle (``sid_hit``)
* the filter of that handle is valid
* the priority mask has the bit of the frame's classified PCP set (bit 0 for
  PCP 0)

A frame to which no filter applies passes and is not counted. Otherwise the
first matching row of this table gives ``psfp_sf``.

.. list-table:: Filter result
   :header-rows: 1

   * - Case
     - ``pass``
     - ``reason``
     - ``ipv_valid``, ``ipv``
   * - The filter's blocked latch is set
     - 0
     - ``PSFP_BLOCKED``
     - 0, 0
   * - The gate is enabled in the filter and closed
     - 0
     - ``PSFP_GATE``
     - 0, 0
   * - The gate is enabled in the filter, open and has an IPV
     - 1
     - ``NONE``
     - 1, the gate's IPV
   * - Otherwise
     - 1
     - ``NONE``
     - 0, 0

A header whose ``prs_ph`` comes in cycle ``t`` sees the gate as it stands for
the ``ptp_time`` of cycle ``t``. A gate whose closing latch is set is closed
(see Gate closing).

The unit keeps one context per ingress stream, written at header time and
read by the end token of the same frame: whether the filter applies, the
handle, the blocked and gate verdicts, the maximum SDU, the block enable, the
meter and the frame's DEI. The end check uses these values even if the filter
is written between header and end. The context relies on the order of tokens
within a stream (the end token of a frame comes before the header token of
the next frame of that stream).

End time
^^^^^^^^

The maximum SDU check runs on every frame whose filter applied and that has
no receive error (fcs, oversize, macerr or overflow flag). The frame is
oversize when the maximum SDU is not 0 and the stored length is above it. An
oversize frame is dropped with ``PSFP_SDU``, and when the filter has
blocking enabled its latch is set.

A frame is metered when its filter applied with ``meter_en``, it was neither
blocked nor gated at header time, it is not oversize, it did not exceed the
octet limit of its gate and it has no receive error. Only metered frames take
tokens.

.. list-table:: End record fields set by the unit, first matching row
   :header-rows: 1

   * - Case
     - ``good``
     - ``reason``
   * - No filter applies
     - 1
     - ``NONE``
   * - Oversize
     - 0
     - ``PSFP_SDU``
   * - Blocked at header time
     - 0
     - ``PSFP_BLOCKED``
   * - Gate closed at header time
     - 0
     - ``PSFP_GATE``
   * - Octet limit of the gate exceeded
     - 0
     - ``PSFP_GATE``
   * - Metered red, or yellow with ``drop_yellow``
     - 0
     - ``PSFP_METER``
   * - Otherwise
     - 1
     - ``NONE``

All other end record fields are passed on unchanged. The unit sets ``good``
and ``reason`` from its own verdict only, so a frame with a receive error can
leave with ``good`` 1 here. The decision unit completes the record.

Stream gates
^^^^^^^^^^^^

Every gate has an admin list that you write through the table port and an
operational list that runs. Both sit in two banks of one list RAM. A
configuration change swaps the banks at its change time, and the new
operational list is then copied back into the admin bank, so the admin list
always reads back what you wrote. An entry holds a gate state (open or
closed), an optional internal priority value (IPV) and a time interval in
nanoseconds.

While no list runs (after reset, after ``ENABLE`` is cleared, or while the
first change is pending), the gate shows ``ADMIN_STATE``. A write of
``ADMIN_STATE`` to such a gate, and a write of ``CTRL`` that disables a gate,
are seen by headers whose ``prs_ph`` comes in cycle ``a - 2`` or later, where
``a`` is the cycle of ``psfp_reg_ack``.

Schedule
''''''''

Times are whole nanoseconds with 48-bit seconds. The sequencer compares its
events with ``ptp_time`` (fraction ignored), so a transition at time ``T``
is seen by the first header whose ``prs_ph`` cycle has a ``ptp_time`` at or
after ``T``. A list that starts a cycle at ``S`` with cycle time ``C`` and
cycle end ``E = S + C`` has its entries at::

   t_0 = S,   t_i = t_(i-1) + max(interval_(i-1), 2048)

Entry ``i`` sets the gate when ``i`` is below the list length and
``t_i + 2048 <= E``. The gate keeps the state of the last entry until ``E``,
where the list starts again from entry 0. Every event is therefore at least
2,048 ns after the one before it, which is the time the sequencer needs to
serve all 64 gates at once.

Intervals, cycle times and the nanoseconds of a base time are limited to
999,999,999. A larger written value is stored as 999,999,999.

Configuration change
''''''''''''''''''''

You write the admin list and the admin registers, then write ``CTRL`` with
``ENABLE`` and ``CONFIG_CHANGE`` both set. The request time ``R`` is
``ptp_lead_time`` in the cycle the write reaches the unit, in whole
nanoseconds. With ``B = ADMIN_BASE`` and ``A = R + 4096``, the change time
is:

.. list-table::
   :header-rows: 1

   * - Case
     - Change time
   * - ``B >= A``
     - ``B``
   * - ``B < A``, no list runs
     - ``A``
   * - ``B < A``, a list runs
     - The first cycle end ``E`` of the running list with ``E >= A``

This rule needs no divider. A base time in the past therefore does not keep
the phase of ``B``. To align gates on several bridges, program a base time
in the future.

At the change time the new list starts with ``S`` equal to the change time,
using the admin list and the admin registers as they stand then. A running
cycle that reaches past the change time is truncated there. While a change
with a known change time ``X`` is pending, an event of the running list at
``t`` (an entry or a cycle start) takes effect only when ``t + 2048 <= X``.
Otherwise the gate keeps its state until ``X``. Cycle time extension is not
supported.

A change is refused with SLVERR, and nothing changes, when a change is
already pending, when ``ADMIN_LIST_LEN`` is 0 or above 32, or when
``ADMIN_CYCLE_TIME`` is below 2,048. A pending change is dropped only by a
write of ``CTRL`` with ``ENABLE`` clear. Every other register access to the
gate, a refused change and a read of ``STATUS`` included, leaves it in place,
and so does a table request. ``STATUS`` shows a pending change,
whether its change time is known, and the copy-back. ``CHANGE_TIME`` holds
the change time when it is known and ``A`` otherwise.

Time steps
''''''''''

A time step is a cycle ``c`` in which ``ptp_step`` is high, which is every
step command of ``wts_ptp`` whatever its size and direction, the same rule as
for the gate sequencers of ``wts_tas``. The unit takes the step from
``ptp_lead_step`` eight cycles ahead.

From cycle ``c`` on, every gate that runs a list or has a change pending
holds its state, and no event of its old schedule takes effect. With ``R``
the ``ptp_lead_time`` of cycle ``c`` and ``A = R + 4096``, a pending change
gets the change time ``B`` when ``B >= A`` and ``A`` otherwise, and its
change time is then known. A running list without a pending change starts
again from entry 0 at ``A``, with its cycle time unchanged, so its phase
follows the step and not the base time. To align the gates again after a
step, you request a change with a base time in the future. The gate is held
until the new list or the restarted list begins, and ``STATUS.HOLD`` shows
the hold. ``CHANGE_TIME`` holds the change time or the restart time.

A register request that still waits for the sequencer at cycle ``c`` takes
``R`` of the step as its request time. The sequencer serves every gate's
re-anchor within about 400 cycles, well inside the setup time of 4,096 ns.

Gate closing
''''''''''''

A gate can close itself and stay closed until you clear the latch that closed
it. Every gate has two latches in ``CLOSE_STATUS``, each with its own enable in
``CLOSE_CTRL``. While either latch is set, every filter on the gate finds it
closed and ``OPER_STATE`` reads with bit 0 clear. The list keeps running
underneath, so the gate shows the state of its list again as soon as you
clear the latch.

The invalid receive latch (``INVALID_RX``) is set by a header that finds the
gate closed, when ``INVALID_RX_EN`` is set. Only a header whose filter
applies with ``gate_en`` and is not blocked counts. A gate closed by its
other latch counts as closed here too.

The octets latch (``OCTETS``) works on the octet limit of the list entries. When
the gate takes the state of an entry, its octet budget is loaded with the
limit of that entry, and a limit of 0 means no limit. A gate that shows its
admin state has no limit. An end token is charged to the gate when all of
these hold:

* its filter applied with ``gate_en``
* the frame passed the gate at header time
* the frame has no receive error and is not oversize

The charge is the stored length. It goes to the entry that a header with
``prs_ph`` in the cycle of the ``prs_end`` would see, so a frame that starts in
one entry and ends in the next is charged to the next. A frame longer than
the budget left is dropped with ``PSFP_GATE`` and leaves the budget unchanged.
It also sets the latch when ``OCTETS_EN`` is set. Any other charged frame
reduces the budget by its length. A latch set by a header or an end token is
seen by every header token in a later slot.

A write of 1 to a bit of ``CLOSE_STATUS`` clears that latch. When a clear and
a set meet on one latch in the same cycle, the latch is set. Clearing an
enable leaves the latch as it is. The two closing registers answer in the
cycle after the request without waiting for the sequencer, and a write to
them acts on every ``prs_ph`` and ``prs_end`` in cycle ``a - 2`` or later,
where ``a`` is the cycle of ``psfp_reg_ack``.

Registers
'''''''''

Gate ``g`` has its registers at ``0x20000 + g * 0x40``. Offsets not in this
table, and addresses from 0x21000 upwards, answer SLVERR. A write to a
read-only register is ignored. Every access is answered within about 400
cycles, after the sequencer has served the gates waiting for their next
event.

.. list-table::
   :header-rows: 1

   * - Offset
     - Register
     - Bits
     - Reset
     - Access
     - Meaning
   * - 0x00
     - ``CTRL``
     - 0
     - 0
     - RW
     - ``ENABLE``, 0 stops the list and drops a pending change
   * - 0x00
     - ``CTRL``
     - 1
     - 0
     - W
     - ``CONFIG_CHANGE``, request a change, reads 0
   * - 0x04
     - ``ADMIN_STATE``
     - 4:0
     - 0x01
     - RW
     - Bit 0 open, bit 1 IPV valid, bits 4:2 IPV
   * - 0x08
     - ``ADMIN_LIST_LEN``
     - 5:0
     - 0
     - RW
     - Number of admin list entries, 1 to 32
   * - 0x0C
     - ``ADMIN_CYCLE_TIME``
     - 29:0
     - 0
     - RW
     - Admin cycle time in ns
   * - 0x10 to 0x18
     - ``ADMIN_BASE_NS``, ``_SEC_LO``, ``_SEC_HI``
     -
     - 0
     - RW
     - Admin base time, seconds 47:32 in ``_SEC_HI`` bits 15:0
   * - 0x1C
     - ``OPER_STATE``
     - 4:0
     - 0x01
     - RO
     - State the gate shows now, as ``ADMIN_STATE``
   * - 0x20
     - ``OPER_LIST_LEN``
     - 5:0
     - 0
     - RO
     - Length of the running list
   * - 0x24
     - ``OPER_CYCLE_TIME``
     - 29:0
     - 0
     - RO
     - Cycle time of the running list
   * - 0x28 to 0x30
     - ``CHANGE_TIME_NS``, ``_SEC_LO``, ``_SEC_HI``
     -
     - 0
     - RO
     - Change time of the pending change, or restart time after a step
   * - 0x34
     - ``STATUS``
     - 4:0
     - 0
     - RO
     - Bit 0 change pending, bit 1 list running, bit 2 change time known,
       bit 3 copy-back running, bit 4 held after a time step
   * - 0x38
     - ``CLOSE_CTRL``
     - 1:0
     - 0
     - RW
     - Bit 0 ``INVALID_RX_EN``, bit 1 ``OCTETS_EN``
   * - 0x3C
     - ``CLOSE_STATUS``
     - 1:0
     - 0
     - RW1C
     - Bit 0 ``INVALID_RX``, bit 1 ``OCTETS``, closing latches

Table SGATE_LIST
''''''''''''''''

The table id is ``WTS_TBL_SGATE_LIST`` (6). The index is ``g * 32 + entry``
for the admin list of gate ``g`` and ``0x8000 + g * 32 + entry`` for its
operational list. All bits not in this table read as 0 and are ignored on
write.

.. list-table:: Gate list entry
   :header-rows: 1

   * - Bits of TBL_DATA
     - Field
     - Meaning
   * - 4:0 (DATA0)
     - ``state``
     - Gate state, laid out as ``ADMIN_STATE``
   * - 61:32 (DATA1 29:0)
     - ``interval``
     - Time interval in ns
   * - 92:64 (DATA2 28:0)
     - ``octets``
     - Octet limit of the entry in bytes, 0 for no limit

.. list-table::
   :header-rows: 1

   * - Request
     - Answer
   * - ``READ`` of either list, ``WRITE`` of the admin list
     - ``OK``, after the copy-back of the gate has finished
   * - ``WRITE`` of the admin list while a change is pending
     - ``BAD_OP``, nothing written
   * - ``WRITE`` of the operational list, or any other operation
     - ``BAD_OP``
   * - Index bits 14:11 not 0
     - ``BAD_INDEX``

The copy-back takes 64 sequencer cycles per gate, and a register access to a
gate waits for its copy-back too.

Flow meters
^^^^^^^^^^^

Each meter has a committed bucket ``C`` and an excess bucket ``E`` that
count units of 1/1024 byte. The rates ``CIR`` and ``EIR`` are added once per
1,024 cycles, so one unit of rate is 2^-20 bytes per core cycle (about 2,930
bit/s at 384 MHz). The burst sizes ``CBS`` and ``EBS`` are in bytes.

Refresh
'''''''

A scan counter is 0 after ``rst_n`` and advances by one at the end of every
cycle in which ``rx_slot_first`` is low. In such a cycle, meter ``k mod 512``
is refreshed, with ``k`` the counter value::

   C1 = C + CIR
   O  = max(C1 - 1024 * CBS, 0)
   C  = min(C1, 1024 * CBS)
   E  = min(E + EIR + (coupling ? O : 0), 1024 * EBS)

Coloring
''''''''

The frame of an end token that comes in cycle ``t`` is colored after the
refresh in cycle ``t + 2`` and before the one in cycle ``t + 4``. With
``L = 1024 * (stored length + 4)``, the first matching row gives the color.

.. list-table::
   :header-rows: 1

   * - Condition
     - Color
     - Effect
   * - ``mark_red`` is set
     - red
     -
   * - Not (``aware`` and DEI 1), and ``L <= C``
     - green
     - ``C = C - L``
   * - ``L <= E``
     - yellow
     - ``E = E - L``
   * - Otherwise
     - red
     - ``mark_red`` is set when ``mark_red_en`` is

DEI is the classified DEI of the frame's header. A red frame is dropped with
``PSFP_METER``. A yellow frame is forwarded unchanged (its DEI is not
rewritten) unless ``drop_yellow`` is set, in which case it is dropped like a
red one. ``mark_red`` stays set until you write the meter's configuration or
state.

Table METER
'''''''''''

The table id is ``WTS_TBL_METER`` (7). Index ``m`` (0 to 511) addresses the
configuration of meter ``m`` and ``0x8000 + m`` its state. All other bits
read as 0 and are ignored on write.

.. list-table:: Meter configuration
   :header-rows: 1

   * - Bits of TBL_DATA
     - Field
     - Meaning
   * - 31:0 (DATA0)
     - ``cir``
     - Committed rate
   * - 63:32 (DATA1)
     - ``eir``
     - Excess rate
   * - 87:64 (DATA2 23:0)
     - ``cbs``
     - Committed burst size in bytes
   * - 88 (DATA2 24)
     - ``coupling``
     - Overflow of ``C`` goes to ``E``
   * - 89 (DATA2 25)
     - ``aware``
     - Color-aware mode, DEI 1 is declared yellow
   * - 90 (DATA2 26)
     - ``drop_yellow``
     - Drop yellow frames
   * - 91 (DATA2 27)
     - ``mark_red_en``
     - A red frame sets ``mark_red``
   * - 119:96 (DATA3 23:0)
     - ``ebs``
     - Excess burst size in bytes

.. list-table:: Meter state
   :header-rows: 1

   * - Bits of TBL_DATA
     - Field
     - Meaning
   * - 33:0 (DATA0, DATA1 1:0)
     - ``c``
     - Committed bucket in 1/1024 byte
   * - 97:64 (DATA2, DATA3 1:0)
     - ``e``
     - Excess bucket in 1/1024 byte
   * - 127 (DATA3 31)
     - ``mark_red``
     - All frames are marked red

A ``WRITE`` of the configuration also fills both buckets (``C = 1024 *
CBS``, ``E = 1024 * EBS``) and clears ``mark_red``. A ``WRITE`` of the state
sets ``c``, ``e`` and ``mark_red``. ``READ`` returns either part. Other
operations answer ``BAD_OP``, and index bits 14:9 not 0 answer
``BAD_INDEX``.

A table request uses the first cycle of a slot that carries no metered end
token. It acts in cycle ``a - 4``, where ``a`` is the cycle of
``psfp_tbl_ack``, after the refresh in cycle ``a - 3`` and before the one in
cycle ``a - 1``. A read returns the meter as it stands then.

Blocked latch
^^^^^^^^^^^^^

A latch set by an end token is seen by every header token in a later slot. A
header token in the same slot as that end token still sees the old value.
``psfp_irq_blocked`` pulses for one cycle, 4 cycles after ``prs_end``, when
an end token sets a latch that was clear. Writing the filter entry loads the
latch from the ``blocked`` bit of the written data, so writing 0 clears it
and writing 1 blocks the stream. When a write and an end token meet on one
latch in the same cycle, the latch is set.

Statistics
^^^^^^^^^^

The unit sends one ``psfp_stat`` event 4 cycles after every end token whose
filter applied. ``filter`` is the handle and ``match`` is 1.

.. list-table::
   :header-rows: 1

   * - Flag
     - Set when
   * - ``pass``
     - ``good`` is 1 in the end record and the frame has no receive error
   * - ``gate_drop``
     - The gate was closed at header time and the frame is neither blocked
       nor oversize, or the frame exceeded the octet limit of its gate
   * - ``sdu_drop``
     - The frame is oversize
   * - ``meter_drop``
     - The meter dropped the frame

Table FILTER
^^^^^^^^^^^^

The table id is ``WTS_TBL_FILTER`` (3). Indexes run from 0 to 1,023.

.. list-table:: Stream filter entry
   :header-rows: 1

   * - Bits of TBL_DATA
     - Field
     - Meaning
   * - 0 (DATA0)
     - ``valid``
     - The filter is in use
   * - 1 (DATA0)
     - ``block_en``
     - An oversize frame sets the blocked latch
   * - 2 (DATA0)
     - ``blocked``
     - Blocked latch
   * - 15:8 (DATA0)
     - ``pmask``
     - One bit per classified PCP
   * - 26:16 (DATA0)
     - ``max_sdu``
     - Maximum stored length in bytes, 0 for no limit
   * - 37:32 (DATA1 5:0)
     - ``gate_id``
     - Stream gate
   * - 47 (DATA1 15)
     - ``gate_en``
     - The stream gate applies
   * - 56:48 (DATA1 24:16)
     - ``meter_id``
     - Flow meter
   * - 63 (DATA1 31)
     - ``meter_en``
     - The flow meter applies

All other bits read as 0 and are ignored on write. ``READ`` returns the entry
with the present latch, ``WRITE`` replaces it, and other operations answer
``BAD_OP``. An index above 1,023 answers ``BAD_INDEX``.

A header reads its filter in the second cycle of its slot, and a table request
uses any other cycle, so it never waits more than one cycle for the RAM. A
header whose filter is read after the write cycle sees the new entry.

Reset and init
^^^^^^^^^^^^^^

After ``rst_n`` the unit clears every filter, both list banks and every meter
in 1,024 cycles and then raises ``psfp_init_done``. Table requests wait for
it. Reset clears every latch, stops every gate and sets every gate to the
reset ``ADMIN_STATE`` (open, no IPV). A cleared meter has no tokens and no
rates, so a frame on it is red.

Verification
^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Test
     - Covers
   * - ``hdr_sgate``
     - 64 gates against a model fed by a modelled time base whose increment
       changes within 200 ppm, compared in every cycle and through
       ``psfp_sf`` for every header. Base times in the future and the past,
       changes while a list runs (truncation and the next-boundary rule),
       intervals below the minimum, IPV, admin and operational list read-back
       after the copy-back, refused changes and bad requests, ``STATUS``
       reads back to back across the time of a first change, disable.
       Forward and backward time steps with lists running and changes
       pending (base ahead of and behind the new setup point), ``STATUS.HOLD``
       and the restart time. A forward step of 5 ns, backward steps of
       1 ns, half a cycle time and 1 s while a gate is open, and a forward
       step across the change time of a pending change.
       Gate closing on 8 gates with every pair of enables, octet limits in
       every list, the end record of every frame against the model, latches
       read and cleared three times under traffic
   * - ``hdr_sgate_steps``
     - Time steps of 1 us on idle gates, three of them 350 cycles apart and
       then twenty 1 to 400 cycles apart, so that some gates are still held
       from the step before. Every gate must be re-anchored after the last
       step
   * - ``hdr_sgate_far``
     - A first change whose base time lies 20 s ahead, with the time base
       running at 1 ms a cycle. The gate is compared with the model in every
       cycle through the change and two cycles of its list
   * - ``hdr_meter``
     - 12 meters against a model, random lengths and arrival times, color
       blind and aware, coupled and not, drop on yellow, mark all frames red,
       end tokens in every slot to one meter with table reads between them,
       bucket read-back
   * - ``hdr_psfp``, ``hdr_reset``
     - Filters, maximum SDU and blocking in the whole header pipeline

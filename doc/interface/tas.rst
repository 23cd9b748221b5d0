Transmission selection (wts_tas)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each port has two selectors, one for its express stream ``2 * p`` and one for
its preemptable stream ``2 * p + 1``. In every cycle each selector picks the
highest traffic class among its candidates and, when the stream can take a
frame, requests that class's head from the queue manager. A credit-based
shaper per port and class can hold a class back.

Each port also runs a gate sequencer that drives its gate states
(``tas_gate_state``) from an operational gate control list. From the same
list it holds back express frames that would not end before their gate
closes (the guard band), and it times the hold request of the MAC merge
sublayer (``tas_gate_hold``).

Selection
^^^^^^^^^

Class ``tc`` of port ``p`` is a candidate of stream ``s`` when all of these
hold:

- its head is valid (``qm_head_valid``);
- its gate is open;
- it belongs to ``s`` in the port's class map (1 = preemptable stream) and
  is not moving to the other stream (see Class map changes);
- its shaper allows it;
- on the express stream, its head fits before its gate closes behind the
  express bytes that the MAC has not taken yet (see Guard band);
- the start list of ``s`` holds fewer than 7 frames and, on the express
  stream, no frame waits for room again (see Start control).

The candidate with the highest class wins.

A stored head (``qm_head_ct`` = 0) whose length is above the operational
maximum SDU of its class (``OPER_MAX_SDU``, see below) can never be sent, so
it is discarded at the head of its queue. Such a head is a candidate of its
stream whenever it is valid, belongs to the stream and is not moving, whatever
its gate, its shaper, the guard band and the start list, and it is requested
with ``tas_deq_drop = 1``. Its queue therefore never waits on it, and the
frames behind it are selected as usual. The buffer manager releases its cells
as for a flush and reports a ``QUEUE_MAX_SDU`` copy drop. This covers a
``CLASS_MAX_SDU`` lowered after the frame was enqueued and a new list whose
windows are too short for the frame.

A cut-through head has no length at selection. The guard band plans it with
the present ``CLASS_MAX_SDU``, or 1,996 bytes when that is 0 (see Guard band),
and the selector judges this planned length in the same way. Its frame was
cut through because ``CLASS_MAX_SDU`` allowed the longest frame of its ingress
port, so it is discarded only when the window limit of a running list is
below the planned length. Every cut-through head of such a class is then
discarded, whatever its real length. To keep the frames of such a class, set
its ``CLASS_MAX_SDU`` to at most ``OPER_MAX_SDU``, so its frames are stored
and forwarded and are judged by their own length.

Operational maximum SDU
^^^^^^^^^^^^^^^^^^^^^^^

An express frame is sent only where it fits before its gate closes, so a head
that is longer than every window of its class would wait for ever. Each port
therefore limits the length of every express class to what its longest
window can carry, and ``OPER_MAX_SDU`` of the class reads the limit in force.
The value is the smaller of these two limits, and 0 when neither applies:

- ``CLASS_MAX_SDU`` of the class, when it is not 0;
- the window limit ``M`` of the class.

A class has a window limit while all of these hold: a list runs
(``STATUS.OPER_VALID``), the class belongs to the express stream in the
selectors' class map (see Class map changes), and the class is open in some
but not all running entries of the operational list. A preemptable class has
no window limit, because the guard band never holds it back, and neither has
a class that is closed in every running entry, whose frames wait for a list
that opens it.

The window limit is derived from the window length ``G``, the longest time in
ns that the gate of the class stays open in one cycle of the list. Entry
``i`` lasts from ``t_i`` to ``t_(i+1)``, and the last running entry lasts to
the cycle end ``E = S + OPER_CYCLE_TIME`` (see Gate sequencer), so the 64 ns
minimum of an interval and the truncation at ``E`` count as they do for the
gates. Consecutive running entries in which the class is open form one
window. A window that reaches ``E`` and one that begins with entry 0 join into
one window, because the gates run on across the cycle end. The extension of
a configuration change does not count. The window limit in bytes is::

   B = floor((G - 103) * R / 8),  at most 4,095
   M = B - 34,  at least 1 and at most 2,047

``R`` is 1, 2.5, 5 or 10 after ``PORT_CTRL.SPEED`` of the port, as for the
guard band. The 103 ns are the start time of the guard band (100 ns) and one
core cycle rounded up, because the first decision cycle in the window can
fall up to one cycle after the opening. The 34 bytes are the FCS, preamble and
gap (24 bytes) and the largest egress edit (10 bytes), which the guard band
adds to the stored length. A head of length ``M`` therefore fits in the
window when the MAC has no express bytes waiting at its opening.

The windows of a list are found by the scan of the new list, which already
reads every running entry before ``STATUS.CHANGE_KNOWN`` is set, and they take
effect with the list. These rules give the timing:

- At a switchover the new list's window limits apply from the second cycle
  after ``tas_irq_change``, both at the selectors (the decision cycle) and in
  ``OPER_MAX_SDU``. Until then the limits of the old list apply. While a
  change is pending the guard band already plans with the new list, but the
  discard uses the running list only.
- A re-anchor after a time step keeps the list and its window limits.
- A change of ``PORT_CTRL.SPEED`` changes ``M`` from the cycle after the new
  speed reaches the unit on ``csr_port_speed``, because ``G`` is kept in ns
  and converted at the present speed.
- A change of ``CLASS_MAX_SDU`` acts from the cycle in which it reaches the
  unit on ``csr_class_max_sdu``.
- A write of ``GATE_ENABLE`` = 0 ends the running list, and the window
  limits end with it, from the cycle after the first cycle in which
  ``STATUS.OPER_VALID`` is 0. While no list runs only ``CLASS_MAX_SDU``
  applies.
- A class map change moves a class in or out of the window limit when the
  selectors take the new map.

A late express frame of the start control (see Start control) whose planned
length is above ``OPER_MAX_SDU`` of its class is discarded too.

Each discard for length is reported once as a transmission overrun of its
port and class (IEEE 802.1Q, TransmissionOverrun of the queueMaxSDU table),
two cycles after its grant, unless the port is in reset in the cycle after
the grant (the buffer manager then counts the drop as ``PORT_FLUSH``). One
dequeue is granted per cycle, so at most one such event leaves in a cycle. The
discard of a late frame by the start control is reported in the first cycle,
from the second cycle after its ``tx_frame_drop``, in which no discard at the
head is reported, and the lowest port goes first when several wait. A port
reset before that cycle cancels the report.

.. list-table::
   :header-rows: 1

   * - Output
     - Width
     - Meaning
   * - ``tas_overrun_valid``
     - 1
     - One-cycle pulse, a head was discarded for its length
   * - ``tas_overrun_port``
     - 4
     - Egress port of the discarded head
   * - ``tas_overrun_class``
     - 3
     - Traffic class of the discarded head

A selector raises a request for stream ``s`` when the stream has no request
pending and is not waiting after a grant, ``bm_rd_ctx_free[s]`` is high, the
port is not in reset, ``PORT_CTRL.TX_EN`` is set, the stream loses no class
to a pending class map change and a candidate exists. The request is
registered, so a request in cycle ``c`` reflects the heads, gates, credits
and contexts of cycle ``c - 1``. It stays high with the same class and drop
flag until ``qm_deq_grant[s]``, and it is never withdrawn.

After a grant in cycle ``t`` the selector decides nothing for that stream
before cycle ``t + 4``, so its next request comes in cycle ``t + 5`` at the
earliest. When the grant sends the frame (drop flag 0 and the port not in
reset in cycle ``t``), the selector also waits until it has seen
``bm_rd_ctx_free[s]`` low. For every copy that it reads, the buffer manager
must therefore pull ``bm_rd_ctx_free[s]`` low no later than cycle ``t + 4``
(``qm_deq_valid`` comes in cycle ``t + 1``), and keep it low until the
stream can take its next copy.

Guard band
^^^^^^^^^^

The guard band applies to the express selector of a port while
``GATE_ENABLE`` is set and a list runs or a configuration change is pending.
Preemptable classes and ports without a list are never held back. A class
fits in decision cycle ``d`` when::

   t_start + W * 8 / R  <=  t_close
   t_start = T + 100 ns
   W       = max(L + 4, 64) + 20

``T`` is ``ptp_time`` of cycle ``d`` in whole nanoseconds (seconds and
nanoseconds, fraction ignored). The decision cycle is the cycle before the
request, as described under Selection. ``L`` is ``qm_head_len`` of the class
in cycle ``d``. For a cut-through head (``qm_head_ct`` = 1) it is the class's
``CLASS_MAX_SDU``, or 1,996 when that is 0, which is the longest stored
length that any port accepts. ``R`` is 1, 2.5, 5 or 10 Gb/s after
``PORT_CTRL.SPEED`` of the port. The comparison is exact, so ``W * 8 / R`` is
not rounded.

``t_close`` is the time of the next event after ``T`` that closes the class,
taken from the operational list and, once ``STATUS.CHANGE_KNOWN`` is set, from
the change time and the new list. An event is the start of a list entry, the
start of a cycle or the start of a new list at a change time, and it takes
effect on the gates as described under Gate sequencer. A class never closes
if it is open in every running entry of the operational list and, while a
change is pending, also in every running entry of the new list. A running
entry is an entry ``i`` below the list length whose start ``t_i - S`` lies
before the cycle time. Such a class fits whatever the length of its head.

The sequencer finds ``t_close`` with a tracker that reads the list ahead of
the lead time, one entry at a time. While it has not yet read as far as the
class's next close, it takes the start of the first event it has not read
as ``t_close``. That time is never later than the true close, so the answer
can only hold a frame back. The tracker reads no event that starts more than
65,536 ns after the lead time, because a close that far ahead gives every
speed more room than the longest frame needs, so its answer is then exact.

The classes open in every running entry are found by a scan of the admin
list, which starts at the ``CONFIG_CHANGE`` write. The scan reads each
running entry once in RAM cycles that the event generators leave free, so
it takes at most 650 cycles and ends inside the setup time.
``STATUS.CHANGE_KNOWN`` is set only when both the change time and the scan
are known.

A class that fits is an express candidate only when it also fits with
``L + 10 + P`` in place of ``L``. The 10 bytes are the most that the egress
edits add to a frame (a pushed tag and an inserted R-TAG). ``P`` is the
number of express wire bytes ahead of the frame on the line: those that the
port has granted and the MAC has not taken, and those that the MAC has taken
and not yet sent, as kept by the start control. The selector thus plans the
next frame behind the ones before it and runs ahead of the MAC while they
fit, so back-to-back express frames keep the gap they have without a list.
For this second check the time from ``t_start`` to ``t_close`` counts as
whole wire bytes at the port rate, rounded down and saturated at 4,095
bytes, and a class that never closes gets 4,095 bytes as well. A class
therefore waits while ``max(L + 10 + P + 4, 64) + 20`` is above 4,095,
however far its close lies.

In these cases ``t_close`` is earlier than the true close or no class fits,
which can only hold a frame back:

- The tracker reads each class about one entry every 8 cycles while all
  classes read. After a ``CONFIG_CHANGE`` write it starts again from the
  running entry, and after a time step from the new change time, so for a
  while after either a class whose close lies many short entries ahead
  takes an earlier ``t_close``. The design description gives its rate
  under Close tracker.
- While a change is pending and ``STATUS.CHANGE_KNOWN`` is 0, for up to 8
  cycles after it becomes known, and while the gates are held after a time
  step, no express class fits.

A change requested after a frame was decided, a time step and a write of
``GATE_ENABLE`` = 0 can close a gate before the frame ends, because the
guard band only knows the schedule of its decision cycle.

Start control
^^^^^^^^^^^^^

The guard band decides with a start time of ``T + 100 ns``, but the first
word of a frame can reach the MAC later (a busy read port, a cut-through copy
that waits for its ingress, a MAC that is not ready). The start control of
each port therefore gives every express frame decided under the guard band a
latest start time, and ``wts_tx`` starts no frame after it. It also keeps a
preemptable frame from starting while the gate of its class is closed.

Each selector hands every frame that it sends (drop flag 0) to the start
list of its stream, in grant order, where it stands from the second cycle
after its decision. ``wts_tx`` reports on ``tx_frame_start[s]`` the cycle in
which it loads the first word of the next frame of stream ``s``, which
removes the oldest entry, and ``tas_start_ok[s]`` allows that load. Both are registered, so
``tas_start_ok`` in cycle ``c`` follows the start list and the times of
cycle ``c - 1``.

.. list-table::
   :header-rows: 1

   * - Signal
     - Direction
     - Width
     - Meaning
   * - ``tas_start_ok``
     - out
     - 2 P
     - Stream ``s`` may load the first word of its next frame
   * - ``tx_frame_start``
     - in
     - 2 P
     - One-cycle pulse, stream ``s`` loads the first word of a frame
   * - ``tas_start_drop``
     - out
     - P
     - Discard the next express frame of port ``p`` instead of loading it
   * - ``tx_frame_drop``
     - in
     - P
     - One-cycle pulse, the express stream of port ``p`` discards the first
       word of a frame
   * - ``mac_e_accept``, ``mac_e_last``
     - in
     - P
     - The express MAC accepts a word (``tx_e_tvalid`` and ``tx_e_tready``),
       and that word is the last of its frame (``tx_e_tlast``)
   * - ``mac_e_keep``
     - in
     - 8 P
     - Byte enables of the word on the express stream (``tx_e_tkeep``)

The latest start time of an express frame decided in cycle ``d`` is::

   S = T + 100 + D
   D = (room - 24 - L - 10) * 8 / R, rounded down to whole ns

with ``T``, ``L``, ``R`` and ``t_close`` of the decision, so that
``S + (L + 34) * 8 / R <= t_close``. The room is the time from ``t_start``
to ``t_close`` in wire bytes at the port rate, rounded down and saturated at
4,095 bytes. ``D`` can come out 1 ns below the exact value, because the
conversion multiplies by a rounded-down constant.

The express stream may load the first word of its oldest frame only while
``ptp_time`` four cycles later, plus the line time of the express bytes
ahead of it, is not past ``S``. That time is checked one cycle before the
load, so it lies two cycles after the first word is valid. The bytes ahead
are ``A + H`` (see below) of three cycles before the check, and their line
time is ``(A + H) * 8 / R`` rounded up to whole ns. The sum rises only when
a frame starts, and every frame has at least 8 words, which keeps the next
one from loading within these cycles.
A frame that is late when it reaches the head of the stream waits there and
is counted once in ``LATE_FRAMES``. It is taken again, with a new latest
start time from that cycle, as soon as its class fits with ``L + 10`` and
nothing before it, so the frame waits for its gate to open again with room.
The frames behind it on the express stream wait with it, and the selector
raises no express request while it waits. While the guard band does not
apply, no express frame is held back.

A waiting frame whose planned length ``L`` is above a non-zero
``OPER_MAX_SDU`` of its class can never fit again, so it is discarded. The
start control raises ``tas_start_drop`` of the port in the cycle after it
finds the frame waiting with such a length, once the previous drop of the
port has been reported, and keeps it high until it sees ``tx_frame_drop``.
The express stream starts no frame in the two cycles after
``tx_frame_drop``. ``wts_tx`` then discards the frame instead of loading its
first word, sends none of its words, and reports the discard on
``tx_frame_drop``, which removes the oldest entry as a start does. The frame
is counted once in ``TX_OVERRUN`` of its class (see Selection) and neither in
``TX_FRAMES`` nor in ``TX_DISCARDS``, and the express frames behind it go on.
The buffer manager has already read the frame, so no queue drop is reported.

A preemptable frame starts only when the gate of its class is open on
``tas_gate_state`` in the cycle in which its first word becomes valid. The
decision is made two cycles earlier, so it takes the gates of that cycle from
the delay line of the gate list, which runs ahead of ``tas_gate_state``.
While the gates are held after a time step, the held gates are taken, and a
step due within the two cycles allows a start only on a gate that is open in
both. A frame whose gate has closed waits at the head of the preemptable
stream until the gate opens again, and the frames behind it wait too.

The bytes ``P`` of the guard band are ``Q + A + H``:

- ``Q`` is the sum of ``max(L + 14, 64) + 20`` over the express frames in
  the start list.
- ``A`` is ``max(L + 14, 64) + 20`` of the frame on the MAC, minus 8 for
  every word of it that the MAC has accepted and 24 more once it has
  accepted the first, and 0 once the MAC has accepted its last word or
  before the first express frame.
- ``H`` counts the bytes that the MAC holds: what it has accepted and not
  yet sent on the line. Every accepted express word adds its bytes (the set
  bits of ``tx_e_tkeep``) to ``H``, and the first word of a frame adds 24
  more for the FCS, the preamble and the gap.
  In every cycle ``H`` loses ``R / 8`` bytes for every nanosecond by which
  ``ptp_time`` advanced three cycles earlier (at most 15 ns are taken), and
  stops at 0. An accepted word counts from the second cycle after its
  acceptance, and ``H`` saturates at 4,095 bytes.

The MAC transmit contract starts every express frame on the line no later
than the cycle in which the MAC accepts its first word, or at the end of the
frame before, so ``H`` is never below the bytes that the MAC still has to
send. ``P`` bytes at the port rate from ``t_start`` are therefore the
earliest time at which the next frame can start on the line, and the guard
band holds on the line, where the next hop sees the frame. You check it
there:

- Take every express frame of a port whose dequeue was decided while the
  guard band applied. Let ``a`` be the cycle in which the MAC accepts its
  first word, and ``T_a`` the ``ptp_time`` of cycle ``a`` in whole
  nanoseconds.
- Let ``L_out`` be the number of bytes that the MAC accepts for the frame and
  ``W_out = max(L_out + 4, 64) + 20``. The frame starts on the line at
  ``T_a`` or at the end of the express frame before, whichever is later,
  and ends ``W_out * 8 / R`` after its start.
- Then it ends at or before the first time after the first cycle in which
  its first word is valid at which the gate of its class closes.

The exceptions are those of the guard band above: a change requested after
the decision, a time step, and a write of ``GATE_ENABLE`` = 0. For a
preemptable frame, check that the gate of its class is open on
``gate_state`` in the cycle in which its first word is valid.

Express prefetch
^^^^^^^^^^^^^^^^

While a gate control list runs, each port names the express class whose
frame the buffer manager should fetch ahead, so that the frame can start as
soon as its gate opens. The choice and its release leave on three outputs
per port.

.. list-table::
   :header-rows: 1

   * - Output
     - Width
     - Meaning
   * - ``tas_pf_valid``
     - P
     - Port ``p`` has a prefetch choice
   * - ``tas_pf_tc``
     - 3 P
     - Class of the choice, valid with ``tas_pf_valid``
   * - ``tas_pf_release``
     - P
     - One-cycle pulse, the express selector has chosen the class of the
       choice

A class is a prefetch candidate when its head is valid, stored or cut
through, it is not dropped for its maximum SDU, it belongs to the express
stream and is not moving, and its gate is open in the coming gate state. The
coming gate state is that of the first event in the lookahead window,
together with the gates of an event that has left the window in the last 8
cycles, which has not reached ``tas_gate_state`` yet. The highest candidate is the choice.
``tas_pf_valid`` is set in cycle ``c + 1`` when in cycle ``c`` the choice
exists, its gate is closed on ``tas_gate_state``, the guard band applies and
the window holds an event, the express stream has no candidate (whatever
its start list), no request and no wait after a grant, ``bm_rd_ctx_free``
of the express stream is high, ``tx_stream_busy`` of the express stream is
low, the port is not in reset, ``PORT_CTRL.TX_EN`` is set and the express
stream loses no class to a pending class map change. When the choice moves
to another class, ``tas_pf_valid`` is low for one cycle before it shows the
new class, so every change of the choice is seen as a fall of
``tas_pf_valid``. The head of a queue can only change through a grant, which
makes the head invalid for two cycles and thus also drops the choice.

``tas_pf_release`` is set in cycle ``c + 1`` when in cycle ``c``
``tas_pf_valid`` is high and the express selector raises a request for the
class in ``tas_pf_tc`` that sends its head (drop flag 0). A request that
discards the head releases nothing, and the choice falls with it. It therefore comes in the same cycle as that
request, one cycle after the gate of the class opens on ``tas_gate_state``.

Hold and release
^^^^^^^^^^^^^^^^

An entry with the operation set-and-hold (1) that starts at time ``t`` asks
for the hold from ``t - PORT_HOLD_ADVANCE``. An entry with set-and-release
(2) releases it from ``t - PORT_RELEASE_ADVANCE``. Entries with set (0 or 3)
leave the request as it is. The advances are in nanoseconds (16 bits), so the
merge sublayer has stopped preemptable traffic when a set-and-hold entry
begins, following IEEE 802.1Q, clause 8.6.8. Entry 0 acts in the same way at
every cycle start and at the start of a new list.

The request changes on ``mac_hold_req`` of ``wts_pre`` in the first cycle
whose ``ptp_time`` (fraction ignored) is at or after its request time, and
``tas_gate_hold`` shows it one cycle earlier. This holds for advances of any
length, however many entries lie between the request time and the entry.
When several requests fall into one cycle, the one of the latest entry wins.
A release whose request time comes before the hold of an earlier entry is
applied first, so the requests always follow their request times.

The sequencer runs the list a second and a third time, on
``ptp_lead_time`` plus ``PORT_HOLD_ADVANCE`` for the holds and plus
``PORT_RELEASE_ADVANCE`` for the releases. Each run makes one event in at
least five cycles and keeps four events ahead, so it follows any list whose
entries are at least 64 ns long. A write of an advance moves every later
request time at once. The entries of a new list, or of a list re-anchored
after a time step, reach these runs only when the change time is known.
Requests whose times have already passed when an advance grows, or when the
change time becomes known, act as the run reaches their entries, one entry
in five cycles, and always at their entry start at the latest. A request of
an entry of the old list at or after the change time acts when its time has
passed before the change time is known, even though the entry never starts.

While ``GATE_ENABLE`` is 0 the request is released, with the same latency as
the gates. While the gates are held after a time step the request keeps its
value.

Class map changes
^^^^^^^^^^^^^^^^^

The selectors use their own copy of ``pre_tc_pmac``. When ``pre_tc_pmac``
differs from the copy, the classes whose bit differs are moving, and a stream
loses a class when a moving class belongs to it in the copy. A stream is idle
when it has no request pending, does not wait after a grant or for its read,
its ``bm_rd_ctx_free`` bit is high and its ``tx_stream_busy`` bit is low.
While a change is pending:

- a stream that loses a class raises no new request;
- no stream selects a moving class, and no moving class is a prefetch
  candidate;
- a stream that loses no class goes on selecting its other classes, and the
  express prefetch goes on when the express stream loses no class.

The copy takes the value of ``pre_tc_pmac`` at the end of every cycle in
which each stream that loses a class is idle. A class is therefore never in
flight on both streams, no frame is split across the streams, and an express
frame waits for no preemptable frame when preemption is switched off (every
class moves to the express stream) or a class moves to the express stream.

Credit-based shapers
^^^^^^^^^^^^^^^^^^^^

Every port and class has a credit ``C``, a signed number of bytes with 20
fraction bits held in 40 bits. ``CLASS_IDLE_SLOPE`` gives the idle slope ``S``
in units of 2^-20 bytes per core cycle, and 0 turns the shaper off. In every
cycle the first matching rule of this table sets the credit of the next
cycle.

.. list-table::
   :header-rows: 1

   * - Condition
     - Next credit
   * - ``S`` is 0, or the port is in reset
     - 0
   * - Third cycle after a grant of the class that sends a frame
     - ``C + S - W * 2^20``
   * - Gate of the class closed
     - ``C``
   * - Class backlogged
     - ``C + S``
   * - ``C >= 0`` or ``C + S >= 0``
     - 0
   * - Otherwise
     - ``C + S``

The charge of a frame is ``W = max(L + 4, 64) + 20`` bytes, the frame with its
FCS, preamble and inter-frame gap. ``L`` is the stored length, or for a
cut-through copy the class's ``CLASS_MAX_SDU`` (1,518 when that is 0). A
grant in cycle ``t`` is charged in the update at the end of cycle ``t + 3``,
in time for the stream's next decision in cycle ``t + 4``.
A class is backlogged while its head is valid and in the three cycles after
each of its grants, which covers the reload of the head. The shaper allows
the class when ``S`` is 0 or ``C >= 0``. Sums saturate at the ends of the
40-bit range instead of wrapping.

The send slope of IEEE 802.1Q, clause 8.6.8.2, is ``S - R`` for the port rate
``R``. Charging the whole frame at once while the idle slope keeps adding
gives the same credit as the standard when the frame has left the wire, and
a lower credit before that, by at most ``W`` times the share of the frame not
yet sent. For this reason no hiCredit or loCredit clamp is applied. Right
after a charge the credit can lie below the standard's loCredit by up to
``W * S / R``.

Gate sequencer
^^^^^^^^^^^^^^

Every port keeps two banks of 256 list entries in one single-port RAM. One
bank holds the operational list that runs, the other the admin list that you
write through the table port. A configuration change swaps the banks at its
change time, and the new operational list is then copied back into the admin
bank in RAM cycles that nothing else uses, so the admin list always reads
back what you wrote.

Times are whole nanoseconds with 48-bit seconds. Cycle times, extensions and
intervals are 32-bit nanosecond values (the ns-only choice of IEEE 802.1Q,
clause 12.29). The sequencer compares its events with ``ptp_lead_time`` and
delays the result, so a gate transition scheduled at time ``T`` shows on
``tas_gate_state`` and at the selectors in the first cycle whose
``ptp_time`` (fraction ignored) is at or after ``T``. When several events
fall into one cycle, only the last one is seen.

A list that runs from a cycle start ``S`` has its entries at::

   t_0 = S,   t_i = t_(i-1) + max(interval_(i-1), 64)

Entry ``i`` sets the gates when ``i`` is below the list length and ``t_i``
is before the cycle end ``E``. The gates then keep the last state until
``E``, where the list starts again from entry 0. Normally ``E = S +
cycle time``, so an entry that would reach past the end is truncated.

While no list runs (``GATE_ENABLE`` is 0, or no configuration change has
completed yet), the gates follow ``ADMIN_GATE_STATES``.

Configuration change
^^^^^^^^^^^^^^^^^^^^

You set up the admin list and registers, then write ``GATE_CTRL`` with
``GATE_ENABLE`` and ``CONFIG_CHANGE`` both set. The admin registers are
taken at that write, and the admin list as it stands at the change time. The
request time ``R`` is ``ptp_lead_time`` in the cycle the write reaches the
unit, which equals ``ptp_time`` eight cycles later, in whole nanoseconds. The
change time is::

   A   = R + 2000
   CCT = ADMIN_BASE                                   if ADMIN_BASE >= A
   CCT = A + ((C - (A - ADMIN_BASE) mod C) mod C)     otherwise

with ``C = ADMIN_CYCLE_TIME``, so a base time already past is moved forward
by whole admin cycle times. ``CCT`` is computed by a radix-8 divider shared
by all ports, and it reads in ``CHANGE_TIME`` once ``STATUS.CHANGE_KNOWN`` is
set. The setup time of 2,000 ns covers the divider for all 12 ports queued at
once while the time base increment is at most 2.7 ns.

At ``CCT`` the new list starts with ``S = CCT``. The running cycle is
truncated there, or extended to it, following IEEE 802.1Q, clause 8.6.9:
with ``X = ADMIN_CYCLE_EXT``, a cycle start of the old list at ``S'`` is
skipped when::

   max(CCT - X, A) <= S' < CCT

and the gates then keep the state they have at ``S'`` until ``CCT``. Note
that the standard would continue a list that is longer than its cycle during
the extension, which this design does not.

A change is refused, its write answers OKAY, and it is counted in
``CHANGE_ERRORS`` with a pulse on
``tas_irq_error``, when it is requested while ``CONFIG_PENDING`` is set, or
when ``ADMIN_LIST_LEN`` is 0 or above 256, ``ADMIN_CYCLE_TIME`` is below 64
or ``ADMIN_BASE_NS`` is 10^9 or more. A change whose admin base time is
before ``A`` while a list runs is carried out and also counted, as
ConfigChangeError of the standard. Such a change is counted once, when its
first ``CCT`` is computed, so a time step that later moves its ``CCT`` does
not count it again. A change that a step reaches before the shared divider
has started on it is judged with the ``A`` of the step. ``tas_irq_change`` pulses in the cycle
``tas_gate_state`` first shows the new list. The operational registers and
``STATUS`` show the new values from the next cycle.

Time steps
^^^^^^^^^^

A time step is a cycle ``c`` in which ``ptp_step`` is high, which is every
step command of ``wts_ptp`` (set or add) whatever its size and direction. The
sequencer takes the step from ``ptp_lead_step`` eight cycles ahead, so it
holds the gates from registers in cycle ``c``.

In the cycle ``c`` of a step, a port that runs a list or has a change
pending holds its gates at their states of cycle ``c - 1``. The
request time ``R`` is then ``ptp_lead_time`` of cycle ``c``. A pending
change gets a new ``CCT`` from the same formula. Otherwise the running list
is re-anchored, with ``OPER_BASE``, ``OPER_CYCLE_TIME`` and no extension in
the formula, and starts again from entry 0 at that boundary. The gates stay
held until the new list or the re-anchored list starts. ``STATUS.HOLD``
shows the hold.

Register and gate latencies
^^^^^^^^^^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Cause in cycle ``w``
     - Effect
   * - Write of ``ADMIN_GATE_STATES`` while no list runs
     - ``tas_gate_state`` shows it in cycle ``w + 6``
   * - Write of ``GATE_ENABLE`` = 0
     - ``tas_gate_state`` shows ``ADMIN_GATE_STATES`` in cycle ``w + 6``,
       and a pending change is dropped
   * - ``CONFIG_CHANGE``
     - ``R`` is ``ptp_lead_time`` of cycle ``w``
   * - Time step on ``ptp_time`` in cycle ``w``
     - gates held from cycle ``w``

Register window
^^^^^^^^^^^^^^^

Port ``p`` has a 4 KiB window at ``0x10000 + p * 0x1000``. The admin
registers hold what you write. The operational and status registers are
read-only, and writes to them are ignored. An offset not in this table, or a
port at or above ``NUM_PORTS``, answers with SLVERR. Every access is answered
one cycle after the request. Base and change times are laid out as seconds
47:32 (``_SEC_HI``, bits 15:0), seconds 31:0 (``_SEC_LO``) and nanoseconds
(``_NS``).

.. list-table::
   :header-rows: 1

   * - Offset
     - Register
     - Bits
     - Reset
     - Access
     - Meaning
   * - 0x000
     - ``GATE_CTRL``
     - 0
     - 0
     - RW
     - ``GATE_ENABLE``, the port runs its gate control list
   * - 0x000
     - ``GATE_CTRL``
     - 1
     - 0
     - W
     - ``CONFIG_CHANGE``, request a configuration change, reads 0
   * - 0x004
     - ``ADMIN_GATE_STATES``
     - 7:0
     - 0xFF
     - RW
     - Gate states while no list runs, bit per class, 1 = open
   * - 0x008
     - ``ADMIN_LIST_LEN``
     - 8:0
     - 0
     - RW
     - Number of admin list entries, 1 to 256
   * - 0x00C
     - ``ADMIN_CYCLE_TIME``
     - 31:0
     - 0
     - RW
     - Admin cycle time in ns, at least 64
   * - 0x010
     - ``ADMIN_CYCLE_EXT``
     - 31:0
     - 0
     - RW
     - Admin cycle time extension in ns
   * - 0x014 to 0x01C
     - ``ADMIN_BASE_NS``, ``_SEC_LO``, ``_SEC_HI``
     -
     - 0
     - RW
     - Admin base time
   * - 0x020
     - ``OPER_GATE_STATES``
     - 7:0
     - 0xFF
     - RO
     - Gate states now on ``tas_gate_state``
   * - 0x024
     - ``OPER_LIST_LEN``
     - 8:0
     - 0
     - RO
     - Operational list length
   * - 0x028
     - ``OPER_CYCLE_TIME``
     - 31:0
     - 0
     - RO
     - Operational cycle time in ns
   * - 0x02C
     - ``OPER_CYCLE_EXT``
     - 31:0
     - 0
     - RO
     - Operational cycle time extension in ns
   * - 0x030 to 0x038
     - ``OPER_BASE_NS``, ``_SEC_LO``, ``_SEC_HI``
     -
     - 0
     - RO
     - Operational base time
   * - 0x03C to 0x044
     - ``CHANGE_TIME_NS``, ``_SEC_LO``, ``_SEC_HI``
     -
     - 0
     - RO
     - ``CCT`` of the pending change or re-anchor, valid with
       ``CHANGE_KNOWN``
   * - 0x048
     - ``STATUS``
     - 0
     - 0
     - RO
     - ``CONFIG_PENDING``, a change waits for its change time or its
       copy-back runs
   * - 0x048
     - ``STATUS``
     - 1
     - 0
     - RO
     - ``OPER_VALID``, an operational list runs
   * - 0x048
     - ``STATUS``
     - 2
     - 0
     - RO
     - ``COPY_BACK``, the copy-back runs
   * - 0x048
     - ``STATUS``
     - 3
     - 0
     - RO
     - ``CHANGE_KNOWN``, ``CHANGE_TIME`` holds the computed change time and
       the scan of the new list has ended
   * - 0x048
     - ``STATUS``
     - 4
     - 0
     - RO
     - ``HOLD``, gates held after a time step
   * - 0x04C
     - ``CHANGE_ERRORS``
     - 31:0
     - 0
     - RO
     - Count of refused changes and of changes with a past base time
   * - 0x050
     - ``LATE_FRAMES``
     - 31:0
     - 0
     - RO
     - Count of express frames that missed their latest start time and
       waited for their gate to open again (see Start control)
   * - 0x060 + 4 * tc
     - ``OPER_MAX_SDU[tc]``
     - 10:0
     - 0
     - RO
     - Operational maximum SDU of class ``tc`` in bytes without FCS, 0 = no
       limit (see Operational maximum SDU)

Gate control list table
^^^^^^^^^^^^^^^^^^^^^^^

The table id ``GATE_LIST`` addresses the list entries. The index is
``p * 256 + entry`` for the admin list of port ``p``, and ``0x8000 + p * 256
+ entry`` for its operational list, which is read-only. An entry keeps its
gate states in ``TBL_DATA0`` bits 7:0, its operation in ``TBL_DATA0`` bits
9:8 (0 set, 1 set-and-hold, 2 set-and-release, 3 reads back and acts as set)
and its time interval in ns in ``TBL_DATA1``. Both banks are cleared by a
sweep of 512 cycles after reset, and ``tas_init_done`` rises the cycle after
it. A table request waits for the sweep.

.. list-table::
   :header-rows: 1

   * - Request
     - Answer
   * - ``READ`` or ``WRITE`` of the admin list
     - ``OK``, after the copy-back of the port has finished
   * - ``WRITE`` of the admin list while a change is pending
     - ``BAD_OP``, nothing written. You should finish the list before you
       request the change
   * - ``READ`` of the operational list
     - ``OK``
   * - ``WRITE`` of the operational list, or any other operation
     - ``BAD_OP``
   * - Port at or above ``NUM_PORTS``, or index bits 14:12 set
     - ``BAD_INDEX``

Because an admin access waits for the copy-back, a write made right after a
switchover is never overwritten by the copy of the old value, and no new
change can start before the copy-back ends. The copy-back takes at least 512
cycles. A table request also waits while the scan of a new list runs.

The list RAM of a port has one port, which serves in this order: the gate
events, the hold and release runs, the scan, the close tracker, table
requests and the copy-back. While a table request or the copy-back waits,
the close tracker makes at most one read before the waiting access is
served, so besides the event runs and the scan a table request waits at most
one cycle for the tracker, and every copy-back step at most one.

Verification
^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Test or run
     - Covers
   * - ``tas_gcl``, ``tas_gcl_full``
     - Gate states against a model every cycle, with the increment changed
       within 200 ppm and forward and backward steps, among them backward
       steps of 1 ns, half a cycle time and 1 s while a gate is open, a
       forward step of 1 ns and a forward step across a pending change
       time. Past, mid-cycle and
       setup-edge change times, all ports queued on the divider, truncation,
       extension, admin read-back after a switchover, a change of only the
       base time, a write during the copy-back, a refused change
   * - ``tas_gcl``, ``tas_gcl_full``, last phase
     - Express fit of every class with an open gate against its true next
       close in every cycle, on ports at all four speeds with stored and cut-through heads,
       and the class of every new express request with the waiting bytes of
       the start control. ``mac_hold_req`` against the model in every cycle
   * - ``egress_express_all``
     - Class 7 opens on twelve ports in one cycle during preemptable
       frames. Every port's choice is fetched and released with its request,
       and with the hold, release and read timing of the buffer manager and
       egress sections every express frame starts within 4 cycles of the
       opening. Every prefetch descriptor is the head of its queue
   * - ``tas_gcl_long``
     - Lists of 256 entries of 100 ns on three ports and a switchover
       between two of them on two ports. Class 3 open in every entry fits a
       1,518-byte frame at 1 Gb/s in every cycle. Hold and release advances
       of 10 and 4.5 entries act at their due times. Class 5, whose next
       close is up to 200 entries ahead, fits a 1,518-byte frame at 10 Gb/s
       exactly as its true next close gives, in every cycle checked. On a 1
       ms cycle with classes 0 to 6 open for 900 us and class 7 for 100 us,
       class 0 at 1 Gb/s fits exactly as its close 900,000 ns ahead gives, in
       every cycle up to that close
   * - ``wts_tas_close_chk``, ``wts_tas_track_chk`` (bound)
     - In every test with a gate list, every close reported while a gate was
       open lies at or before the time at which that gate closes, and every
       close that the tracker held and let go is the time of an event that
       the generator applied with the class closed. No context
       reads past the request time plus the setup time before the change
       time is known, a held close is released only after the distributed
       time has passed it, and a reported close moves earlier only after a
       restart, a step or a new change time. A report flagged as passed
       claims nothing, and one flagged as beyond the horizon claims the lead
       time plus 65,536 ns
   * - ``wts_tas_chk`` (bound)
     - In every test, an express frame sent under the guard band never finds
       its gate closed before ``t_start + W * 8 / R``. A frame decided before
       a time step or the wrap of the seconds from 2^48 - 1 to 0 is not
       followed after it
   * - ``wts_tas_start_chk`` (bound)
     - In every test, no express frame loads its first word when the lead
       time is past its latest start time, no preemptable frame has its first
       word valid in a cycle in which the gate of its class is closed, and
       every start finds its entry in the start list
   * - ``egress_pmac_close``
     - A preemptable frame of class 0 is released at every cycle offset from
       6 before to 2 after a close of its gate, and its first word must be
       valid in a cycle in which the gate is open
   * - ``tas_gcl``, ``tas_gcl_full``, stalled MAC
     - With the express MAC of port 0 stalled, sends go on only while they fit
       behind the waiting bytes, and the waiting bytes equal the wire bytes of
       the frames the MAC has not ended plus the bytes it holds after the
       rule of ``H``, within 1 byte
   * - ``egress_express_gap``
     - Back-to-back 60-byte express frames at 10 Gb/s start with the same
       gaps (the MAC's 26 cycles) under a running list with the guard band as
       without a list, and no frame is late
   * - ``egress_mac_burst``
     - Express frames of 60 to 300 bytes on a 1 Gb/s port whose MAC keeps 8
       words ahead of its line, under a list that opens class 7 for 6 us of
       every 10 us. Every frame ends on that line before its gate closes,
       ``LATE_FRAMES`` reads 0, and the held count follows the rule of ``H``
       within 1 byte in every cycle
   * - ``egress_late_start``
     - An express frame whose first word is ready after its latest start time
       waits for the next opening of its class, starts there and is counted
       once in ``LATE_FRAMES``
   * - ``egress_overrun``
     - Stored heads of an express and a preemptable class behind closed
       gates are discarded within 12 cycles of a lower ``CLASS_MAX_SDU``,
       each gives one overrun event of its class, and the frames behind them
       start when their gates open
   * - ``egress_discard_offsets``
     - A prefetched express head whose ``CLASS_MAX_SDU`` falls below its
       length at every cycle offset from 8 before to 8 after its request is
       either discarded and counted once or sent and started once, never
       both, and the frame behind it is sent
   * - ``egress_window_short``
     - ``OPER_MAX_SDU`` of a class whose only window is 300 ns at 10 Gb/s,
       alone and with ``CLASS_MAX_SDU`` above and below it. Heads of 1,000
       bytes and ``M + 1`` bytes are discarded and counted, heads of ``M``
       and 100 bytes and another class are sent
   * - ``egress_window_wrap``
     - A class 6 window of 400 ns at the cycle end and 400 ns at its start
       gives ``OPER_MAX_SDU`` of the joined 800 ns. A head of ``M`` bytes,
       which neither half carries, is sent and one of ``M + 1`` is discarded
   * - ``egress_window_late``
     - Three express frames decided while their class never closes wait on a
       stalled MAC while a list with a 300 ns window of the class starts. The
       1,000-byte frame is dropped through ``tas_start_drop`` and counted once
       in ``TX_OVERRUN``, and the frames before and behind it start. The
       dropped frame and the one behind it are counted in ``LATE_FRAMES``
   * - ``egress_map_change``
     - A class map change through ``PORT_PREEMPT`` and through the verify
       status just before class 7 opens, while a preemptable frame is on the
       MAC, leaves the express frame within 4 cycles of the opening
   * - ``dv/formal/tas`` (``make formal``)
     - At 4 entries, the operational bank changes only at a switchover and
       the copy-back never overwrites an admin entry written after it

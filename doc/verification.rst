Top-level verification
======================

The top-level testbench drives the whole switch (``wts_top``) through its
ports only. Frames enter through MAC client models on all 24 receive streams
and leave through a merge sublayer model on every port. Registers and tables
are reached through an AXI4-Lite master. A transaction-level reference model,
written from the interface specification, predicts every egress frame and
every statistics counter, and a scoreboard compares them with what the
switch sends.

Environment
-----------

The testbench is plain SystemVerilog modules, tasks and classes, run in
Verilator with ``--timing`` and with the bound checkers of every unit.

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``dv/top/env/wts_env_pkg.sv``
     - Frame class, CRC-32, pcap reader and writer, state shared by the bus
       models and the check tally
   * - ``dv/top/env/wts_mac_rx.sv``
     - MAC client model of one receive stream
   * - ``dv/top/env/wts_merge_model.sv``
     - Merge sublayer model of one port, with the transmit contract checks
   * - ``dv/top/env/wts_axil_master.sv``
     - AXI4-Lite master, serving the accesses that the tests queue. It
       offers the address and data of a write in a random order, or for a
       write timed to the cycle both at once from a given cycle
   * - ``dv/top/env/wts_model_pkg.sv``
     - Reference model and scoreboard
   * - ``dv/top/env/wts_bench_pkg.sv``
     - Register, table, traffic and statistics helpers and the tshark check
   * - ``dv/top/tests/wts_top_tests_pkg.sv``
     - The tests
   * - ``dv/top/tests/wts_top_models.svh``
     - Models of the gate control lists, the stream gate lists and the flow
       meters
   * - ``dv/top/tests/wts_top_*_tests.svh``
     - Timestamp, schedule, cut-through, counter and table race, drop, review
       case and stream filter tests, included in the test class
   * - ``dv/top/env/wts_guard_band_chk.sv``
     - Guard-band checker at the MAC interface, and the record of the hold
       requests
   * - ``dv/top/system/tb_wts_system.sv``
     - Testbench top of the top-level and the system tests, egress monitor
       and watchdog (see System targets)
   * - ``dv/scripts/gen_pcaps.py``
     - scapy generator of the pcaps in ``dv/tests/cases``

The helpers and tests are class methods that run on the falling clock edge.
Verilator inlines every module task that waits on the clock into its caller,
and with a few hundred register accesses the test process grew into one
function that the C++ compiler had not finished after 25 minutes. The tests
are therefore kept in classes, which Verilator compiles as separate
functions.

MAC client model
~~~~~~~~~~~~~~~~

Each receive stream has its own model, which paces the words of a frame at
the port's line rate. The two streams of a port share one wire, so a frame
of either stream waits until the previous frame of the port has left it.
Time is kept in 1/256 of a core cycle. A frame starts at a random point of
the wire, and word ``w`` is presented in the first
cycle after its last byte has arrived, where one byte takes
``8 * 0.384 / R`` cycles at ``R`` Gb/s. The start-of-frame strobe comes in
the cycle of the frame start with the fraction as its offset. Consecutive
frames are separated by the preamble and the inter-frame gap (20 bytes). The
model appends the FCS and can break it, set ``tuser`` on the last word, and
send runts and oversize frames. A runt can also be cut short on the wire, down
to a single byte, so that minimum runts (21 bytes on the wire with the
preamble and gap) give the highest frame rate a port can carry. It reports a
failure when ``tready`` is low while its port is expected in operation.

A test can enable receive preemption on a port. An express frame of that port
may then start inside a preemptable frame once the preemptable frame has sent
64 bytes. The words of the preemptable frame that follow the interruption are
delayed by the wire time of the express frame plus 12 bytes for the mCRC of
the fragment and the preamble of its continuation, so the two receive
streams of the port present interleaved words.

A test can also give each stream of a port its own time line, as a MAC with
receive buffers may. The streams then ignore each other's frames, so an
express and a preemptable frame can both present a word in the same cycle,
for example the word with byte 64 on all 24 streams at once. While two frames
overlap, the port then runs above its line rate, so a test keeps one of them
to a minimum frame.

Merge sublayer model
~~~~~~~~~~~~~~~~~~~~

Each port has a token bucket that adds ``R / 24.576 Gb/s`` words per cycle up
to 8. It charges the bytes of every accepted word, one token for 8 bytes, and
3 more tokens per frame for the FCS, preamble and gap, so a short last word
costs only its bytes. ``tready`` is only raised while a token is left, so
the model never accepts more than ``ceil(n * R / 24.576 Gb/s) + 8`` words in
any ``n`` cycles. On top of that you can set a random stall rate or block a
port.

In the burst mode the MAC takes words exactly as early as the transmit
contract allows. Its allowance is kept in integer units: every cycle adds
``R`` in Mb/s, up to 8 words, and every accepted word costs 24,576, with
nothing charged per frame. ``tready`` is high while the allowance is not
negative. The first word of a frame counts as word 0. After an idle time
that saves the full allowance, the MAC therefore takes the first 9 words of
a frame back to back and word ``w`` in the first cycle at least
``(w - 8) * 24.576 Gb/s / R`` cycles after the first word. With
``+tx_contract_from_one`` the first word counts as word 1 instead, so the
MAC keeps one word of allowance in hand, takes the first 8 words back to
back and every later word one word time later. The test sets the share of
cycles in which the MAC starts a hold, which keeps ``tready`` low for a
random time up to twice the time that fills the allowance, so a saved
allowance of 8 words comes as a burst in mid-frame.

While preemption is active, express words go first and the
preemptable stream is held in mid-frame whenever the express stream is
valid or has a frame open, and while ``mac_hold_req`` is high. Without
preemption the frame on the wire finishes first. The verify status of each
port is set by the test and drives ``mac_verify_status``, and the model
takes preemption as active under the same rule as the switch. It also
counts the preemptions and the cycles with ``mac_hold_req`` high.

The model checks every word against the transmit contract. As a check of
the model itself, it also fails any word ``w`` that it accepts earlier than
``(w - 8) * 24.576 Gb/s / R`` cycles after the first word of its frame, with
``R`` the highest rate of the port during the frame. A frame that ends with
the error marker is reported in the log as it leaves.

The model also times every express frame on its line, as the MAC transmit
contract starts it: a frame starts at ``ptp_time`` (whole ns) of the cycle in
which its first word is accepted, or at the end of the express frame before,
whichever is later, and ends ``W * 8 / R`` ns after its start with ``W =
max(L + 4, 64) + 20`` for the ``L`` bytes accepted. The end is kept with the
frame when the time log records that cycle. Preemptable frames are not timed.

.. list-table::
   :header-rows: 1

   * - Check
     - Failure message
   * - A word offered and not accepted stays valid and unchanged
     - word withdrawn or changed before it was accepted
   * - ``tvalid`` stays high from the first to the last word of a frame
     - valid gap inside frame
   * - ``tkeep`` is contiguous from bit 0, never zero, and all ones except on
       the last word
     - bad tkeep
   * - ``tvalid`` is low during core reset
     - valid during core reset
   * - No stream has an open frame when the traffic has drained
     - left with an open frame

Accepted frames are collected with the cycle of their first valid word, the
cycle in which each word was accepted and their error marker, then passed to
the scoreboard and written to a pcap.

Reference model
~~~~~~~~~~~~~~~

The model keeps a mirror of every register and table that the tests write
and processes each frame when it is offered. It applies the receive checks
(runt, oversize with truncation to ``PORT_MAX_LEN - 4`` bytes, FCS and MAC
error), parses the tags, the R-TAG and the PTP header, classifies the frame
to a VLAN, applies ingress filtering, the MAC table with learning, static
entries and aging, the link-local rule, stream identification, the stream
filter with its latched blocking, sequence generation, splitting and the
drop reason order. For each destination it picks the traffic class from
``PORT_PCP_MAP``, drops copies above ``CLASS_MAX_SDU``, chooses the express
or preemptable stream from ``PORT_PREEMPT`` and edits the frame (tag push,
pop and rewrite, R-TAG insert and strip, padding to 60 bytes). The untagged
set of the VLAN applies to the final destinations, so a port that only a
split mask adds is untagged as well. It applies
the cut-through rule, and every copy of a cut-through frame that fails at
its end is expected with the error marker. Vector and match recovery run on
good frames in the order they are offered, with the reset timer, the latent
error test and every recovery counter (see Recovery timing). Stream gates are held in their
admin state and meters in their bucket levels, which the stream filter tests
set before each frame from their own models (see below). The model counts
every per-port, per-filter, generation and recovery counter.

For a gate control list that a test installs, the model gives
``OPER_MAX_SDU`` of every class from the list's entries, its cycle time, the
port speed, the class map and ``CLASS_MAX_SDU``. It finds the longest window
of each express class that is open in some but not all running entries, with
the 64 ns minimum interval, the last entry running to the cycle end and a
window at the cycle end joined to one that starts with entry 0, and converts
it to bytes as the transmission selection section gives.

A dynamic entry is taken as present up to one aging period after the last
frame of its station and as removed after two periods. A lookup between the
two is marked uncertain, and a test that offers such a frame fails. The
model does not predict lost learn requests. The learn queue holds 4
requests, so the tests that depend on learning space their new stations by
120 cycles, and only they compare ``LEARN_FAIL`` with the model.

Time base and gate log
~~~~~~~~~~~~~~~~~~~~~~

While a timing test runs, the testbench records ``ptp_time_out`` and
``gate_state`` in every cycle. The increment of a cycle is the difference to
the cycle before. A difference outside 0.5 to 16 ns is taken as a step, and
the increment then stays that of the cycle before. The sum of the increments
is the model's residence counter, which is never stepped. Ingress and egress
timestamps, the residence value of a frame and its one-step correction are
computed from these records with the formulas of the interface specification,
using the strobe cycle and offset that the MAC models drove.

The gate model holds every list that a test installs, with the change time
that the model computes from the request time. The request time is known only
to within the few cycles of the ``GATE_CTRL`` write, so a test issues the
write where every request time in that span gives the same change time, and
it fails otherwise. ``gate_state`` is then compared with the model in every
recorded cycle.

After a time step, a schedule test replaces the gate model of the port from
the step cycle on. The step cycle is the cycle whose increment differs from
the programmed addend, so a step smaller than one increment is found as well.
The new model holds the gates of the cycle before the step until the first
boundary at or after ``R + 2000`` ns, where ``R`` is ``ptp_time`` eight cycles
after the step. There the running list starts again from entry 0 with its
base and cycle time, or a pending change starts with its admin base and cycle
time. The model applies this rule to every step, of any size and direction.
It also gives the hold request in every cycle: each set-and-hold and
set-and-release entry requests at its start minus ``PORT_HOLD_ADVANCE`` or
``PORT_RELEASE_ADVANCE``, the latest request time at or before the cycle's
time wins, and of two equal request times the later entry wins. The advance
is applied in full, however many entries it spans.

Guard-band checker
~~~~~~~~~~~~~~~~~~

``wts_guard_band_chk`` is instantiated in ``tb_wts_top.sv`` and judges every
express frame of every port in every top-level test, once the scoreboard has
matched it to its copy. The frame starts at the time of the first cycle in
which its first word is valid, and it ends ``W * 8 / R`` later, with ``W`` its
egress length plus FCS (at least 64 bytes) plus 20 bytes of preamble and gap
and ``R`` the port rate. The gate of its class must be open in the test's
gate model at the start and must not close before the end. The comparison is
exact. An express frame is not judged, and is counted as such in the line
the checker prints at the end of the run, in these cases:

- the port has no gate model, or the model runs no list at the start;
- ``gate_state`` at the start differs from the model, which happens after a
  test switches its list off with ``GATE_ENABLE`` = 0;
- the frame would end after the close of the model, but ``gate_state`` still
  shows its class open in the first two cycles at or after that close, because a
  ``GATE_ENABLE`` = 0 write has switched the list off and the admin gates
  equal the model's gates at the start;
- the frame started before a time step that replaced the model.

A copy is judged only once the time has passed its end by 64 byte times, so
that the recorded ``gate_state`` covers the close.

The invariant exempts preemptable frames. For each of them the checker only
asks that the gate of its class was open on ``gate_state`` in the cycle in
which its first word became valid.

Express liveness
~~~~~~~~~~~~~~~~

``top_sched_random`` adds a progress check to the guard band. It applies the
fit rule of the ``wts_tas`` section with the exact next close of the class,
taken from the gate model, in place of the four-event lookahead. An express
copy is judged from the time it heads its class queue, which is the later of
64 cycles after its last ingress word and the first valid word of the copy
before it in that queue, up to its own first valid word. A cycle is a free
point of the port when its express stream is idle (no express frame between
its first valid word and its last accepted word) or when it is the cycle
after the last accepted word of an express frame, where the next frame is
planned behind nothing on the MAC. A free point is judged when a list runs
and it lies outside the span from a change request to 9 cycles after the
test reads ``STATUS.CHANGE_KNOWN``, in which no express class fits. Free
points before and after a switchover are judged alike. The copy fits with
margin at a free point when::

   T + 100 + (max(L + 14, 64) + 20) * 8 / R + 334 + 64 * 8 / R  <=  t_close

with ``T`` the time of the cycle in whole nanoseconds, ``L`` the stored
length, ``R`` the port rate and ``t_close`` the next close of the class in
the model. The 100 ns are the start latency of the fit rule, and the 14
bytes are the FCS and the 10 bytes that the egress edits can add. The 334 ns
are the bound of 128 cycles, so the copy still fits in every decision cycle
up to the bound, and the 64 bytes are the 8 words that the MAC may take ahead
of its line rate.

After every ``CONFIG_CHANGE`` write at ``t_r`` the close tracker starts
again from the running entry. The design description gives it about one
interval of catch-up per interval, and the test allows three quarters of
that: ``t_close`` is taken as at most ``T + 3 * (T - t_r) / 4`` until that
reach passes the tracker's horizon of 65,536 ns.

From every free point at which a copy fits with margin, an express frame of
the port must have its first word valid within 128 cycles. A free point that
misses this is a starvation case. The test prints the first 24 cases with
port, class, frame, length, time, next close and the fourth event of the
lookahead, and for each port the judged and starved copies and the worst
delay. Every frame is stored and the MAC takes every word at its line rate,
so no frame may miss its latest start, and ``LATE_FRAMES`` must read 0 on
every port with a list.

The check does not judge the order of classes on a busy stream. A class that
does not fit behind the frames already granted may let a lower class pass,
which the specification allows, and the testbench does not see the grants.
Preemptable copies are not judged for liveness.

Before the liveness check the test decides every express copy against the
operational maximum SDU. The grant of a copy lies after its first ingress
word and before its first valid egress word. For a copy that never left, it
lies before the first valid word of the next copy of its queue that left, and
before the write of ``GATE_ENABLE`` = 0. The model computes ``OPER_MAX_SDU``
of the class under every list that runs in that span (no list gives no window
limit), and a cut-through copy is judged by its planned length. The outcome
follows from the limits:

- A copy above the limit of every such list must not leave. It is expected
  in ``QUEUE_DROP`` and ``TX_OVERRUN`` of its port and class.
- A copy within the limit of every such list must leave.
- A copy with both outcomes in its span (a switchover while it waits) may
  have either, and the test prints how many such copies each port had.

``TX_OVERRUN`` of every port and class must equal these discards plus the
stored copies above ``CLASS_MAX_SDU``, which the switch also discards at the
head of their queue. The express copies of one queue that left must have
left in order. A discarded copy is not judged for liveness, and the next copy
of its queue is judged only from the change time of the first list that
discards it.

The receive model can place the word with byte 64 of a stream's next frame in
a given cycle, which the aligned cut-through tests use on all twelve express
streams at once.

Stream gate and meter models
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The stream gate model holds the lists of one gate with their change times,
computed from the request time as for the gate control lists. An event of a
running list that starts less than 2,048 ns before the cycle end or the next
change time is not taken. A frame is placed with its byte 64 in a chosen
cycle, and its header reaches the gate 4 to 30 cycles later. The test sends a
frame only where the gate state is the same over that span, and it predicts
the time of each coming cycle from the increment of the time base.

The meter model keeps a lower and an upper bound of both buckets, because
the testbench knows neither the refresh phase nor the coloring cycle
exactly. Meter ``m`` is refreshed in the cycles ``2 * m + 2`` to
``2 * m + 6`` after the core reset ends, and every 1,024 cycles after that.
A frame is colored 6 to 42 cycles after its last word. Between two frames
the lower bound takes every refresh that surely falls between them and the
upper bound every refresh that may. Both operations are monotone in the
bucket levels, so the bounds hold. A frame whose color differs between the
two bounds is moved 37 cycles later until its color is certain. The model
counts green, yellow and red frames, and the bucket read-back must lie
within the bounds.

Recovery timing
~~~~~~~~~~~~~~~

A recovery function works on frames in the order of their end tokens, so the
recovery tests place every frame with the receive model's byte 64 control.
Its last word comes at least 60 cycles after the last word of the frame
offered before it, on whatever port, and the end tokens then keep the order
of offering. A frame is taken to reach its function 25 cycles after its last
word. The random Qci test also starts each header only after the frame
before it has ended, because a blocked or closing latch set at an end is seen
only by later headers.

The reset timers count 384 cycles per microsecond from the core reset, and
the testbench knows neither the phase of that count nor the exact cycle of a
recovery step. A frame whose time since the last passed frame of its function
lies within 968 cycles of the timeout is moved 300 cycles later until the
outcome is certain. An idle function whose timer has run out is counted as
reset 968 cycles after its expiry, when the background scan has surely seen
it.

The background scan runs the latent error test at a time that is known only
within bounds. After the table write, test ``k`` lies between ``k * (P - 1)``
and ``k * (P + 1)`` microseconds plus 1,500 cycles per test, for a period of
``P`` microseconds. A frame of a function with latent detection is kept 968
cycles clear of such a window, and every test that surely comes before a
frame is taken with the difference counter as the earlier frames left it.
The latent reset ``j`` of a reset period of ``Q`` units of 256 us lies
between ``j * 256 * Q - 1`` and ``j * 256 * Q + 1`` microseconds plus 1,500
cycles after the write, because the specification keeps its due times at
whole periods. A frame is kept 968 cycles clear of a reset window as well.
The model takes tests and resets in the order of their due times, a test
first when both fall due together, and a reset clears the difference and
counts a latent reset. Before the counters are read, the test waits for the
first test window after the last frame and for every timer to run out, and
then until no test or reset window of any function falls within the 8,000
cycles that the readout takes.

In the random Qci test a frame is placed only where its outcome is certain.
Its header reaches the stream gate 2 to 36 cycles after byte 64, its octets
are charged to the list entry seen between 2 cycles before and 40 cycles
after its last word, and its meter colors it 3 to 42 cycles after its last
word. The test keeps the octet budget of every entry, the closing latches
and the admin states, and it hands the switch model the gate state and the
bucket level that give each frame its outcome. A register or table write
waits until the last frame has ended.

Scoreboard
~~~~~~~~~~

The scoreboard keeps the expected copies per egress stream. A frame that
leaves is matched with the oldest expected copy of the same bytes and error
marker, and an older expected copy from the same ingress stream and class
is an ordering failure. Frames that match nothing, and expected copies that
never leave, are failures. At the end of a test the counters of every port
are read through AXI4-Lite and compared with the model, and the buffer must
hold no used or in-flight cell.

A one-step event copy is matched without its correction field, which is then
compared to the bit with the model's value for the cycle in which the MAC
accepted the first word. Tests whose frames race a table operation collect
the frames that match nothing and judge them against the outcomes the
specification allows. Tests that lose whole frames to an exhausted resource
hold back the ordering failures until they know which frames were lost, and
only an overtaken copy that left after all is then a failure.

Independent decode
~~~~~~~~~~~~~~~~~~

The pcap tests write the matched egress frames to
``egress_matched.pcap`` in the test's output folder and decode it with
tshark (``-T fields``). The fields are ``frame.len``, ``vlan.id``,
``vlan.priority``, ``ieee8021ad.id``, ``ieee8021ad.svid``,
``ieee8021ad.cvid``, ``ieee8021ad.priority``, ``eth.type``, ``rtag.seqno``
and ``ptp.v2.correction.ns``. tshark 4.4 has its own R-TAG dissector for
EtherType 0xF1C1, so no ``-d`` option is needed. Each decoded line must
equal the line that the model writes from its own header fields, not from
the edited bytes. Note that tshark decodes an S-tag followed by a second
S-tag as one S-VID and C-VID pair. A missing tshark or scapy fails the test.
``top_one_step`` decodes ``ptp.v2.correction.ns`` and
``ptp.v2.correction.subns`` once more and rebuilds the whole correction field
from them, so the fraction is checked by tshark as well.

Running the tests
-----------------

The tests share one Verilator build (``top_full``) with the system tests and
are registered in ``dv/top/tests.mk``. A second build of the same testbench
(``top_layout``) takes the parameters of ``rtl/wts_layout.f`` (4 ports,
1,024 cells, fast ports from 2), and its tests, registered in
``dv/top/layout/tests.mk``, are named ``top_layout_*``. Each run ends with the line ``N passed, N failed``.

.. code-block:: sh

   make test TESTS=top_smoke
   make test TESTS=top_pcap_edits,top_rtag BUILD_DIR=build/verif

``+test`` picks the test, ``+seed`` its random seed, ``+max_cycles`` the
watchdog limit, ``+frames`` the frames per port of ``top_random_mixed``
and ``top_preemption``, and ``+rounds`` the rounds of
``top_rx_preemption``. ``+trace_port=N`` logs the reset handshake, read
context and dequeues of port ``N`` from the nets of ``wts_top``, and
``+trace_ct`` logs every beat, header and end token of ``wts_rx``, every
decision and end record, enqueue and dequeue, and the first word of every
egress frame with its cycle, to trace a cut-through copy stage by stage.
Both are meant for debugging only. Every test writes all egress frames to
``egress.pcap`` in its output folder.

The full switch simulates at about 5,000 cycles per second, so most tests
take 5 to 25 seconds. ``top_buffer_full`` fills the whole buffer and takes
about 45 seconds, and ``top_sched_pools`` fills the bulk pools twice and
drains them through the slow ports in about 80 seconds. ``top_aging`` needs
two aging periods of 1 ms (768,000 cycles) and takes about two and a half
minutes. It repeats at length the aging rules that ``fdb_aging`` checks at
unit level, so ``make test`` leaves it out and ``make test-long`` runs it.
The pcap tests need tshark and scapy on the path, which ``.ci/run``
installs. To rewrite the input pcaps, you run
``python3 dv/scripts/gen_pcaps.py``. ``top_pcap_edits`` regenerates them in
its output folder and fails when they differ from the committed files.

CI run time
-----------

``.ci/run`` installs what it needs and runs ``make ci``. The budget is 60
minutes on two cores, with an empty ``HOME`` and a cold compiler cache,
coverage included.

``make ci`` runs the tests once, in builds with coverage (``make
coverage``), on ``JOBS`` jobs, which is the number of cores by default.
Beside them it runs ``make lint``, ``make elab``, ``make formal``, ``make
checker-faults`` and ``make mutants`` one after the other on one job
(``CI_CHECK_JOBS``), each into its own log in ``build/ci``. A line marks
the start and the end of each of these checks, and their logs are printed
after the tests, so that the two outputs do not mix. Every check runs even
when another one fails.

The tests are started in the order of their time limits, longest first, so
that the run does not end on one long whole-switch test. Make starts every
simulation build before it runs a test. The whole-switch build
(``top_full``) comes first, because it and the whole-switch tests behind it
form the longest path, and the unit builds fill the other core meanwhile.

Most of the C++ of a build is the evaluation of the RTL, which for the whole
switch comes in functions of 10,000 to 17,000 lines. GCC optimizes such a
function far faster at ``-O1`` than at ``-Os``. One file of 16,000 lines of
the whole-switch build with coverage compiled in 128 s at ``-Os``, 17.6 s
at ``-O1`` and 9.1 s at ``-O0``, one compile at a time on the shared
machine. The whole switch and the gate-list and egress benches, whose tests
simulate for minutes, are therefore compiled at ``-O1``, and the other unit
benches, whose tests run for seconds, at ``-O0`` (``SIM_OPT``). ``-O2``
is not used. It doubled the CPU time of the ``tas_gcl_full`` build (396 s
against 178 s) and did not make its test faster.

The initial process of a testbench holds every module task that it calls,
because Verilator inlines a task that waits on the clock. In
``tb_wts_system`` this makes one coroutine of 80,000 lines, which compiled
in 89 s at ``-O0`` and had not finished after 110 s at ``-O1``.
``scripts/sim_build.mk``, which every build reads after its generated
makefile, compiles each file with such a process (over 5,000 lines) at the
level of the slow files (``-O0``), with their own precompiled header. A
profile of ``top_smoke`` (``perf record -e cpu-clock``) spends nearly all
of its time in the evaluation of the RTL and the assertion checks, and none
of note in that process.

Each build prints its wall and CPU time, and each test its wall and CPU
time, which ``make test`` also sums. Without a compiler cache, the
Verilator run-time files take about 45 s of each unit build, so ``.ci/run``
installs ccache, which compiles them once per set of flags. The mutants and
the checker faults build their copies of the RTL with coverage and at the
optimization level of each build, as the test step does. Their generated
C++ then differs from that of the test step only in the files that a fault
touches, and ccache compiles only those. A checker fault on the hdr,
gate-list, buffer or egress bench builds in 13 to 32 s of CPU time this way,
against 62 to 111 s for a cold build of its bench. The faults of the csr
bench gain nothing (46 to 60 s against 43 s), for a reason not yet found.

Measured figures
~~~~~~~~~~~~~~~~

.. list-table:: CPU time of each step, with coverage and a compiler cache that was empty at the start
   :header-rows: 1

   * - Step
     - CPU time
     - Wall time
   * - ``make lint``, both builds
     - 49 s
     - 52 s
   * - ``make elab``, both builds
     - 76 s
     - 107 s
   * - ``make formal``, 10 tasks
     - 120 s
     - 256 s
   * - ``top_full`` build at ``-O1``
     - 839 s, of which the Verilator front end 63 s
     - 1,476 s with three compile jobs
   * - The 48 unit builds
     - 1,796 s in all. ``egress_queues_full`` 217 s, ``ptp_unit`` 199 s
       (mostly in Verilator), ``tas_gcl_full`` 175 s, ``egress_queues`` 111
       s, ``tas_gcl`` 106 s, the others 2 to 76 s
     - 3 to 903 s each, four builds at a time
   * - 48 of the 78 whole-switch tests of CI
     - 5,554 s in all. ``system_linerate_gcl`` 501 s, ``top_sched_long_cycle``
       491 s, ``top_sched_random`` 485 s, ``top_frer_random`` 443 to 479 s,
       ``top_split_recovery`` 455 s, ``top_psfp_frer_random`` 453 s,
       ``top_stored_bcast_bursts`` 224 s, ``top_sched_pools`` 186 s,
       ``top_buffer_full`` 153 s, ``system_linerate`` 126 s, and 21 to 115 s
       for the other 38
     - About twice to three times the CPU time on one core, and three to
       five times with four tests at a time
   * - 98 of the 119 unit tests
     - 585 s in all, 0 to 63 s each (``egress_queues_full`` 63 s,
       ``csr_counter_load`` 59 s, ``tas_gcl_long`` 35 s)
     - 1 to 225 s
   * - Coverage report over 35 whole-switch tests
     - 4 s
     - 15 s
   * - ``make checker-faults``, 12 faults
     - 435 s. Builds of 12 to 60 s each, and ``csr_counter_load`` runs 60 s
       before its assertion fires
     - 1,012 s
   * - ``make mutants``, 12 of the 29 unit rows with the baselines of
       their 4 tests
     - 1,059 s. Builds of 7 to 48 s, except about 150 s for ``ptp_unit``,
       mostly in Verilator, and test runs of 0 to 90 s, because a bench that
       counts its failed checks runs to its end
     - 2,990 s
   * - ``make mutants MUTANTS=M08``, the whole-switch row
     - 251 s. ``top_full`` built in 94 s for the baseline and 88 s for the
       fault, and ``top_table_reset`` ran for 31 s
     - 662 s

The build figures are the lines that every build prints, from a cold ``make
coverage JOBS=4 SIM_BUILD_JOBS=3`` of the same RTL and testbench, which
started with an empty compiler cache. The other figures come from single
runs with ``/usr/bin/time`` under ``taskset -c N nice``, one core each, in
the same tree and with the compiler cache that the coverage run had filled,
as in CI. The whole-switch tests ran on the ``top_full`` build of that
coverage run. All ran on the shared machine of eight cores while it carried
a full-size synthesis, two layout runs and other builds, at a load of 12 to
26. On such a core a run took about twice its CPU time in wall time, and a
CPU second does less work than on an idle machine: ``top_smoke`` took 21 s
of CPU time for 21,127 cycles, about 1,000 cycles a second.

Summed, the measured steps come to about 10,800 s of CPU time, against the
7,200 s that two cores give in 60 minutes. The 30 whole-switch tests, 21
unit tests and 17 mutant rows that were not measured add about 3,700 s
more, by the figures of similar tests, among them the long schedule tests
with their time limit of 1,500 s. Under this load CI therefore needs about
twice its budget. The whole-switch tests take about 60 % of the CPU time and
the builds about 18 %. An idle machine will give lower CPU figures, by a
factor that was not measured.

On two cores the longest path is the ``top_full`` build and then the
whole-switch tests, which share both cores with the unit builds and tests
and with the checks beside them. The checks beside the tests need about
2,600 s of CPU time by the figures above, so on one job they end before the
tests when the tests take most of the run. The run ends with the last of
the long whole-switch tests, which start first, so that no test of 500 s
is left alone at the end.

.. list-table:: Cold run of CI on two cores
   :header-rows: 1

   * - Run
     - Result
   * - ``.ci/run`` from a clean clone on two cores (``taskset -c 0,1``),
       empty ``HOME`` and compiler cache, while the other six cores carried
       the full-size synthesis, layout and test runs
     - Missed. After 101 minutes 90 of the 199 tests had passed (the
       ``top_full`` build took 1,815 s), and the checks beside the tests had
       all passed, the mutants after 4,003 s. The run was stopped there. It
       was made on the tree before the counter flood tests of the recovery
       and drop counters and the coverage test ``tas_gcl_divide``.
   * - ``.ci/run`` from a clean clone on six cores (``taskset -c 2-7``),
       empty ``HOME``, with a compiler cache shared with earlier builds,
       on the same loaded machine
     - Passed in 58 minutes (3,494 s in ``make ci``). The tests with
       coverage took 2,855 s, the checks beside them ended with the mutants
       after the tests.

``make test-long`` holds the runs that repeat a covered check at length
(``top_aging`` and twelve more seeds of ``top_sched_random``), and ``make
linerate`` the line-rate runs at twice the traffic of ``make test``, so
neither is part of CI. The README gives the reason for each.

Test plan
---------

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
     - Covers
   * - ``top_smoke``
     - Broadcast and unknown unicast in the reset configuration, counters,
       cells at rest
     - Forwarding, statistics
   * - ``top_unicast_learning``
     - One station learned per port, MAC table lookups, unicast to the
       learned port only, on both receive streams
     - Learning
   * - ``top_multicast_static``
     - Static multicast groups, a static unicast station that is never
       learned elsewhere, unknown multicast flooded
     - Static entries
   * - ``top_flood_unknown``
     - Unknown unicast, broadcast and multicast flooded to the VLAN members
       only, PVID classification, tag push on tagged members
     - Flooding, egress membership
   * - ``top_station_move``
     - A station that moves is followed, a frame to a station on its own port
       is dropped with ``NO_DEST``
     - Learning, drop reasons
   * - ``top_aging``
     - With 1 ms aging a quiet station is removed within two periods and a
       station that keeps sending stays
     - Aging
   * - ``top_vlan_filtering``
     - Ingress filtering on and off, a VID without members, egress membership
     - ``VLAN_INGRESS``, ``NO_DEST``
   * - ``top_vlan_edits``
     - Tag push, pop and rewrite on C-tag and S-tag ports, priority tags, DEI,
       inner tags, padding to 60 bytes, the priority to class map seen
       through ``CLASS_MAX_SDU`` drops
     - Egress edits, traffic class mapping, ``QUEUE_MAX_SDU``
   * - ``top_pcap_edits``
     - The scapy pcaps (tags, double tags, R-TAG, gPTP Sync, Delay_Req and
       Follow_Up with each tag layout, multicast, broadcast, link-local) on a
       C-tag and an S-tag port, decoded by tshark
     - Parser, edits, link-local rule, independent decode
   * - ``top_rtag``
     - Sequence generation with a wrap, splitting to a port set, stripping of
       a received R-TAG, no second generation, source MAC identification,
       ``GEN_FRAME`` counters, decoded by tshark
     - Stream identification, generation and splitting
   * - ``top_max_sdu``
     - Maximum SDU with latched blocking, the interrupt, unblocking by a table
       write, a filter without blocking and one that does not apply to the
       PCP, per-filter counters
     - ``PSFP_SDU``, ``PSFP_BLOCKED``
   * - ``top_rx_errors``
     - Bad FCS, MAC error, both, runts, oversize at the default and a short
       ``PORT_MAX_LEN``, saturation of ``PORT_MAX_LEN``, a 1 Gb/s port
     - Receive errors, ``RX_ERROR``
   * - ``top_drop_reasons``
     - ``PARSE``, ``VLAN_INGRESS``, ``LINK_LOCAL`` with and without a static
       entry, ``NO_DEST``, ``PSFP_SDU``, ``PSFP_BLOCKED``, ``RX_ERROR``,
       ``FRER_DISCARD`` (duplicate and rogue numbers in vector recovery, with
       the recovery counters), ``PSFP_GATE`` from a closed stream gate, the
       IPV of an open gate seen through ``CLASS_MAX_SDU``, ``PSFP_METER``
       from a meter whose buckets run dry, the per-filter counters,
       ``QUEUE_MAX_SDU``, ``ADMIT_CELLS`` and ``ADMIT_DESC``
     - Drop reasons and counters, recovery, stream gates and meters
   * - ``top_port_reset``
     - Per-port reset with a frame on the wire (error-marked last word),
       queued copies and new copies flushed, the reset done interrupt, normal
       traffic after the reset
     - ``PORT_FLUSH``, review case 7
   * - ``top_core_reset``
     - Core reset in mid-traffic on every port, an access in the first cycle
       after reset, learning and forwarding after it
     - Resets, review case 7
   * - ``top_random_mixed``
     - Random sizes, tags, priorities and destinations on every port and
       both receive streams, with egress backpressure, no loss and no
       reordering within a stream and class
     - Store-and-forward under load
   * - ``top_cut_through``
     - Unicast and VLAN broadcast between 10 Gb/s cut-through ports, first
       egress word within 64 cycles of the ingress word with byte 64 and
       before the ingress frame ends, storing for a preemptable ingress, a
       slower ingress, a destination without cut-through and a short
       ``CLASS_MAX_SDU``, the error marker for bad FCS, MAC error and
       oversize frames
     - Cut-through rule and target, review case 5
   * - ``top_preemption``
     - Classes 0 to 3 preemptable with every verify status and one port
       without preemption, ``PORT_STATUS``, the same random traffic with
       the pMAC stream held while express frames pass
     - Preemption class map, pMAC backpressure
   * - ``top_one_step``
     - Sync, Delay_Req, Pdelay_Req, Pdelay_Resp, Follow_Up and Announce from
       the scapy pcap and built by the test, untagged, C-tagged,
       priority-tagged and S+C-tagged, with an R-TAG kept, stripped or
       inserted, from a 10 and a 2.5 Gb/s port to two one-step ports with
       fractional latencies. The MAC takes words in every cycle, then at
       random with a rate change of +200 ppm. Every correction is checked to
       the bit and decoded by tshark with its fraction. Two-step records are
       read through ``TS_DATA0`` to ``TS_DATA7``, with the ``TWO_STEP``
       interrupt and an overflow that keeps the oldest 16
     - Review case 6, timestamp target, two-step FIFO
   * - ``top_one_step_step``
     - The time set to 100 s, event frames held behind blocked MACs, the
       time stepped back by 1 s, every correction equal to the residence, and
       two-step records with the stepped egress time
     - Review case R1
   * - ``top_gate_list``
     - ``gate_state`` against the gate model in every cycle: a list with a
       truncated entry and its base time ahead, a switchover with a past base
       time moved on by whole cycles and an old cycle start skipped by the
       extension, a change in the middle of a cycle, and the rate moved by
       +200 and -200 ppm. ``CHANGE_TIME``, ``CHANGE_ERRORS``,
       ``OPER_CYCLE_TIME``, ``TAS_CHANGE``, and every frame started while its
       class's gate was open
     - Gate target, configuration change
   * - ``top_cbs``
     - One backlogged class against the grant cycles of the credit rules
       (within 3 cycles), two shaped classes above a saturating best-effort
       class against their idle slopes, no credit kept by an idle class
     - Credit-based shaper
   * - ``top_ct_aligned``
     - Twelve express frames reach byte 64 in one cycle, 600- to 1,000-byte
       frames between 10 Gb/s ports and 60-byte frames between 2.5 Gb/s
       ports, in three rounds, every first word within 64 cycles
     - Review case 2, cut-through target
   * - ``top_ct_multicast``
     - After a lone header from the multicast port, twelve aligned frames
       whose last is a 1,000-byte broadcast to eleven idle cut-through ports,
       every copy within 64 cycles, from port 11 and from port 8
     - Review case R4, cut-through target
   * - ``top_ct_aligned_streams``
     - The rounds of ``top_ct_aligned`` while a 64-byte preemptable frame on
       every port, sent to a station of its own port, completes its last beat
       in the same cycle, each stream on its own time line, so all 24
       streams stage a beat at once. Every cut-through copy within 64 cycles
       of byte 64, every frame delivered, and the worst figure printed
     - Review case A1, cut-through target
   * - ``top_ct_multicast_streams``
     - The rounds of ``top_ct_multicast`` with the same preemptable frames
       completing a beat in the byte-64 cycle on every port. Every copy of
       the broadcast within 64 cycles, every frame delivered
     - Review case A1, cut-through target
   * - ``top_ct_mcast_busy``
     - A 200-byte and a 1,000-byte cut-through multicast from port 11 to
       ports 0, 2, 4 and 10, which are idle, and to ports 1, 3 and 9, which
       are in the middle of 1,500-byte frames with a 100-byte frame queued
       behind. Two 64-byte frames of the same stream follow to ports 9 and 2
     - Every idle copy within 64 cycles, every busy copy after the frame on
       its wire, the later frames after the multicast, no reordering
   * - ``top_ct_mcast_stall``
     - A 1,500-byte cut-through multicast from port 11 to ports 0, 4, 8, 9
       and 10. The MAC of port 9, then of port 4, takes nothing for 400
       cycles from 60 cycles after its copy has started
     - Every other copy as long on the wire as its line rate allows (4
       cycles of slack) with no gap in valid, the stopped copy intact and
       ended after the release
   * - ``top_stored_bcast_bursts``
     - 120,000 cycles of stored broadcasts (1,518, 1,004, 260 and 64 bytes
       on the wire) from port 0 at 2.5 Gb/s line rate while each 10 Gb/s
       port sends 64- to 1,518-byte frames to the next at 70 % load, every
       MAC in the burst mode with holds started in 4 % of the cycles. No
       valid gap inside any frame on any stream, every frame delivered in
       order, counters
     - Review case A3, transmit contract
   * - ``top_ct_mcast_fcs``
     - A 1,000-byte cut-through multicast to five ports with a bad FCS, the
       same with a MAC error, and a broadcast to eleven ports with a bad FCS,
       each followed by a good frame of the same stream
     - Every copy started before the ingress ended and ends with the error
       marker, ``TX_ERRORS`` and the drop counters against the model
   * - ``top_ct_small_sdu``
     - Class 7 cut through, class 0 with a maximum SDU of 256 bytes stored,
       frames of up to 256 bytes behind a class 0 gate open 3 us of every
       5 us, each started with its gate open and fitting before it closes, a
       1,500-byte frame dropped with ``QUEUE_MAX_SDU``
     - Review case 5, guard band
   * - ``top_counters_linerate``
     - Every port at its line rate to its partner port, 64 to 1,518 bytes
       with runts, oversize frames, bad FCS and broadcasts, stream filters
       with a maximum SDU on the streams to the even ports, every port and
       filter counter against the model
     - Line-rate target, statistics, review case 8
   * - ``top_table_race``
     - MAC ``INSERT`` against learning of a moving station and frames to it,
       MAC ``DELETE``, ``LOOKUP`` and ``READ`` during learning, VLAN
       ``WRITE``, SID ``WRITE`` and removal, each while its frames flow.
       Every frame takes an outcome that the specification allows, the
       change comes once per stream, never before the command and always
       after the answer. A read raised in the first cycle after a per-port
       reset ends
     - Table operations, per-port reset
   * - ``top_buffer_full``
     - The buffer filled towards held ports, then long frames without a
       destination on the slow ports and short frames on the fast ports.
       Every lost frame is a ``BUFFER_FULL`` frame drop or an admission
       refusal. Then ``PORT_MAX_LEN`` of a 1 Gb/s port is raised from 256 to
       2000 about 500 cycles into a 1,000-byte frame, which must leave no
       copy, count one ``BUFFER_FULL`` drop and return all its cells
     - ``BUFFER_FULL``, reservation overrun
   * - ``top_repl_full``
     - Six minimum broadcasts from every port, the first ones aligned, every
       frame delivered to all ports or dropped with ``REPL_FULL``
     - ``REPL_FULL``
   * - ``top_port_down``
     - Frames on a port with ``RX_EN`` clear dropped with ``PORT_DOWN`` while
       ``tready`` stays high, a frame in flight when ``RX_EN`` clears still
       forwarded
     - ``PORT_DOWN``
   * - ``top_express_all_ports``
     - Classes 0 to 6 preemptable on every port, one list with one base time
       on all twelve ports that opens class 7 in the same cycle, in three
       rounds with express frames of 64, 300 and 600 bytes waiting behind the
       closed gate while a 1,500-byte preemptable frame is half sent. The
       opening cycle from the list and the time base equals the one on
       ``gate_state``, and every express frame's first word is valid within
       4 cycles of it
     - Review case 1, express target
   * - ``top_sched_pools``
     - Class 7 scheduled on every port, class 0 behind closed gates. 64-byte
       broadcasts from ten ports use up the bulk descriptors while a
       scheduled stream runs, then 1,996-byte bulk frames on both streams of
       every port fill the bulk cell pool while scheduled frames arrive on
       every stream. Eight split frames held on two ports through the fill,
       released one port at a time. Every scheduled and split frame
       delivered, every lost bulk copy matched by a ``QUEUE_DROP`` or a
       ``REPL_FULL`` drop, no ``BUFFER_FULL``, counters and cells at rest
     - Review cases 3 and 4, buffer exhaustion with a split frame, cell
       conservation
   * - ``top_sched_steps``
     - A list on a 10 Gb/s port with its base time 2 s in the past and
       express frames of classes 3 and 5. Backward steps of 1 ns, of half the
       8,000 ns cycle and of 1 s while class 3 is open, then a forward step
       of 60 us across the change time of a pending list. ``gate_state``
       against the model in every cycle, ``STATUS.HOLD`` while the gates are
       held, no gate change on the other ports
     - Gate target across steps, the backward-step special case
   * - ``top_sched_long_open``
     - 256 entries of 100 ns with class 3 open in every entry, 1,518-byte
       class 3 frames back to back with and without the list, class 2
       closing only 200 entries ahead, hold at entry 128 with a hold advance
       of 450 ns and a release advance of 350 ns, then a switchover to a
       second such list. The first words of the class 3 frames with a list
       at most 1% further apart than without, every class 2 frame that is
       ready 5 us before its close started within 150 cycles,
       ``gate_state`` and ``mac_hold_req`` against the model in every cycle
     - Guard band over long lists, hold advance
   * - ``top_sched_pmac_close``
     - Preemption on a 10 Gb/s port with classes 0 to 3 preemptable, a list
       that closes class 1 and holds the pMAC for 6 us of every 20 us,
       1,000- to 1,514-byte class 1 frames with 64- to 300-byte class 6
       express frames between them. Three phases with the verify status
       succeeded, failed and succeeded again, changed while the port is
       idle. Every frame delivered once, intact and in order, a pMAC frame
       suspended across a class 1 close with express frames passing in each
       succeeded phase, every frame started with its gate open,
       ``mac_hold_req`` against the model in every cycle (low while the
       verify status is failed), ``gate_state`` against the model
     - Suspended preemptable frame at gate close, hold and release
   * - ``top_sched_random``, and ``top_sched_random_2``,
       ``top_sched_random_3`` and ``top_sched_random_long_1`` to ``_10`` in
       ``make test-long``
     - Random lists on four ports and none on a fifth: 100 to 256 entries of
       mostly 100 ns on a 10 Gb/s port, 2 to 8 entries of 0.5 to 5 us on a 10
       Gb/s port with classes 0 to 3 preemptable, 2 to 16 entries of 64 ns to 5
       us on a 2.5 Gb/s port and 20 to 60 entries of 64 ns to 1 us on a 1 Gb/s
       port with classes 0 to 2 preemptable. Each list has a class open in
       every entry, one closed in every entry and one closed in a single run of
       up to four entries, and a random cycle time that truncates or extends
       the last entry. Three of the ports switch to a second random list with a
       random extension while the traffic runs. Frames of 64 to 1,518 bytes in
       random classes keep up to six copies per class queued, with a maximum
       SDU on one class of each port. ``gate_state`` against the model in every
       cycle, the guard band, every frame delivered once and in order,
       dropped for its maximum SDU or discarded above ``OPER_MAX_SDU`` of its
       lists, ``TX_OVERRUN`` of every port and class, the express liveness
       check at every free
       point of the express stream, across switchovers, and ``LATE_FRAMES``
       at 0. Each test runs its own seed
     - Guard band and gate target under random lists, express liveness
   * - ``top_sched_mac_burst``
     - A 1 Gb/s port with class 7 open 6 us of every 10 us and 60- to 300-byte
       express frames kept queued through 40 windows. Each window opens on an
       idle MAC, which takes its 8-word burst ahead of the line rate, and the
       frames behind are planned behind it. Every express frame of the port
       is judged on the line of the merge sublayer model (see Merge sublayer
       model) and must end, with its FCS, preamble and gap, at or before the
       first close of its class after its first valid cycle. The test counts
       the frames judged against the express copies of the port, asks for
       ``LATE_FRAMES`` at 0 and reports how far the unaccepted bytes of the
       frame on the MAC fall below the bytes still to go out on the line,
       which is what the MAC holds
     - Guard band on the line behind the bytes the MAC holds
   * - ``top_sched_pmac_start``
     - Class 1 frames behind a 60-byte frame held on a stopped MAC, on a
       preemption port and on a port where class 1 is express because
       preemption is off. The MAC is released so that the frame behind
       becomes eligible at each cycle offset from about 8 before to 7 after a
       class 1 close, with the cycles from release to first word calibrated
       far from the close. No first word from the close until the gate opens again, a
       preemptable frame eligible before the close valid in exactly its
       eligible cycle, every offset from 6 before to 2 after tried
     - Preemptable start at a gate close
   * - ``top_sched_map_change``
     - A class moved between the streams by the verify status and by
       ``PORT_PREEMPT`` at every cycle offset from 20 to 99 cycles after its
       frame's last ingress word, with an express and a preemptable frame of
       fixed classes, the traffic then stopping. Every copy leaves once, on
       either stream, within 600 cycles of its last ingress word. Then a
       ``PORT_PREEMPT`` change while a preemptable frame is held by the hold
       request, and the express frame behind class 7 valid within 4 cycles of
       its opening, with a third round without the change as a control
     - Class map change around a dequeue and during a suspended frame
   * - ``top_sched_prefetch_change``
     - A class 5 frame waits behind its closed gate, prefetched, and a class 6
       frame of the same opening has its last ingress word at each cycle from
       111 to 15 cycles before the opening, which moves the choice around the
       release. Every frame leaves exactly once, counters and cells at
       rest, and the class 6 frame goes first at some openings and second at
       others
     - Express prefetch across a change of its choice
   * - ``top_tx_overrun``
     - Classes 5 (express) and 1 (preemptable) hold 1,000- and 100-byte frames
       behind closed gates when their ``CLASS_MAX_SDU`` falls to 200. Then
       class 6 frames decided under a list in which the class never closes
       wait on a stopped MAC while a list is installed whose class 6 window
       of 300 ns is too short for the 1,000-byte frame. The long frames are
       discarded at the head or, the late one, by the start control, each
       counted in ``TX_OVERRUN[tc]``, and the frames behind them leave
     - Frames that can never leave
   * - ``top_sched_window_sdu``
     - A 1 Gb/s port with preemption on class 0 runs a 20 us list in which
       class 5 is open for 2 and 3 us, class 6 for 4 us before and 4 us after
       the cycle end, class 7 in every entry and classes 2 and 4 in none, with
       ``CLASS_MAX_SDU`` of 1,200 on class 1 and 1,000 on class 3.
       ``OPER_MAX_SDU`` of every class against the model without a list,
       under the list, after a change to 2.5 Gb/s and after ``GATE_ENABLE``
       is cleared. While classes 5 and 6 are closed, a 700-byte class 6
       frame, a 600-byte class 5 head with two 200-byte frames behind it and
       three class 7 frames are queued. The class 5 head is discarded and
       counted once in ``TX_OVERRUN[5]`` within 100 cycles of the last of the
       class 6 and 7 frames, which take the express stream first, no other
       class counts an overrun,
       every other frame leaves, and the 700-byte frame starts within 1 us of
       the opening of the joined window
     - Window limit of an express class, a window across the cycle end, no
       limit for a preemptable class, a class open in every entry or in none,
       the smaller of ``CLASS_MAX_SDU`` and the window limit, a speed change
   * - ``top_sched_long_cycle``
     - A 10 Gb/s port with a 1 ms cycle, classes 0 to 6 open for 900 us and
       class 7 for 100 us, classes 0 to 6 fed from two ports at line rate and
       class 7 from a third. The guard-band checker on every frame, classes 0
       to 6 at 97 % of the line rate or more in the long window and after the
       reopening, the last of them ending within 2,000 ns of the close,
       ``LATE_FRAMES`` at 0, ``gate_state`` against the model
     - Review case A4, tracker offsets over a long window
   * - ``top_rx_preemption``
     - On four ports of both speeds, preemptable frames of 400 to 1,500 bytes
       interrupted on the receive wire by one to three express frames each,
       both delivered intact and in order per stream, every express frame
       between the first and last word of its preemptable frame
     - Receive staging, MAC receive contract
   * - ``top_psfp_gates``
     - A stream gate closed by its admin state, a list with an IPV, a closed
       entry and an entry too close to the cycle end, then a change with a
       past base time that takes the next cycle end, then the list stopped.
       ``CHANGE_TIME``, ``OPER_LIST_LEN``, ``OPER_CYCLE_TIME`` and ``STATUS``,
       every frame dropped with ``PSFP_GATE`` or forwarded in the class of
       its IPV, ``GATE_DROP``, ``PASSING`` and ``MATCHING``
     - Stream gates, configuration change
   * - ``top_psfp_meters``
     - Three meters with non-zero rates on three ports at once: color blind,
       color aware with coupling and no excess rate, and drop on yellow with
       mark red, which a new configuration clears. Every frame forwarded or
       dropped with ``PSFP_METER`` as the meter model colors it, buckets and
       ``mark_red`` read back within the model's bounds, ``PASSING`` and
       ``METER_DROP``
     - Flow meters
   * - ``top_frer_random``
     - Seven R-TAG streams arriving as two or three members on different
       ports, each member with its own loss (up to 30 %, and one broken
       path), duplication and reordering by up to eight frames, 220 numbers
       per stream with two of them wrapping. Vector recovery with histories
       2, 4, 8, 17 and 32, match recovery, two individual functions on
       member VLANs, reset timers with pauses beyond the timeout, latent
       error tests and latent resets (every 512 us and 256 us) on a healthy
       and a broken path, splitting of the recovered streams to two or three
       ports with the R-TAG stripped on some. Every frame against the model,
       and the nine counters of every function
     - Recovery, reset timers, latent errors and resets, splitting
   * - ``top_frer_wrap``
     - Duplicates across the wrap from 65,535 to 0 in vector (history 8) and
       match recovery, a reset timeout between the two copies of 65,535 and
       of 0, a pause below the timeout, a timeout just before the wrap and
       old and new numbers after it. Every frame and every counter against
       the model
     - Special case: sequence wrap with duplicates across a reset timeout
   * - ``top_frer_latent_reset``
     - Three two-member streams, 60 numbers each about every 20 us, with one
       member lost whole, so the difference grows by one per number. A
       function with a 128 us test and a 256 us reset, one with the test and
       no reset, and one with a reset but no test enabled. Every frame and
       the nine counters of each function against the model, which must
       give the first function at least three latent resets and no latent
       error, and the second latent errors and no reset
     - Latent error reset, ``LATENT_RESET``
   * - ``top_psfp_frer_random``
     - Two recovered streams behind stream filters with maximum SDU and
       latched blocking (unblocked by table writes), a PCP mask, two gates
       whose admin state and IPV change at random (one of them closing on
       invalid receive), one gate running a list with octet limits that
       closes on octets exceeded, a color-aware coupled meter and a meter
       that drops yellow, with latches cleared at random. Every frame against
       the model, the recovery and filter counters
     - Qci in front of recovery
   * - ``top_split_recovery``
     - Split frames held on two ports while 1,996-byte bulk fills a bulk
       pool of 1,024 cells. One port is released while bulk keeps the pool
       full, and its split copies pass a neighbour bridge (a VID tag) to the
       receiving side of the switch. Eight more split frames are refused
       whole, the other port follows later, and 40 short split frames after
       it push the refused numbers out of the history as lost. One vector
       function (history 32) recovers both paths, every refused frame is
       matched by its copy drops, every frame and the recovery counters
       against the model
     - Special case: buffer exhaustion while a split frame holds cells on
       two ports, with recovery
   * - ``top_port_reset_withdraw``, ``top_layout_port_reset_withdraw``
     - A 1,400-byte and a 500-byte frame stored for the last port. The MAC
       stalls for 300 cycles after the first word of the long frame, and
       ``PORT_RESET`` of the port is set and cleared at once during the
       stall. The long frame must end with the error word after its
       stalled word, and the short one must leave whole or count once in
       ``TX_DISCARDS``. No frame may carry bytes of two frames
     - Withdrawn per-port reset
   * - ``top_layout_port_reset_stall``
     - Six frames of 200 to 1,400 bytes from the other ports to port 2 of
       the 4-port build. The MAC stalls for 400 cycles after the first word
       of the third frame (1,358 bytes), and the reset request is set 2
       cycles into the stall and cleared about 6 cycles later. Checked as
       above
     - Withdrawn per-port reset
   * - ``top_port_reset_pulse``
     - The case of ``top_port_reset_withdraw`` with both ``PORT_RESET``
       writes queued back to back, the shortest request the management bus
       gives
     - Withdrawn per-port reset
   * - ``top_port_reset_idle``
     - The request set and cleared on an idle last port, then three frames
       through it, which must all leave whole with ``TX_DISCARDS`` at 0
     - Withdrawn per-port reset
   * - ``top_port_reset_held``
     - Port 9 with classes 0 to 3 preemptable and class 5 closed for 6 us of
       every 8 us. A 1,200-byte preemptable frame stalls on the MAC after
       its first word, which keeps the port out of reset, while a class 5
       copy waits for its gate, a stored 300-byte copy prefetched or a
       cut-through 600-byte copy opened at its decision. ``PORT_RESET`` is
       set and cleared at once 0 to 200 cycles after the class 5 frame was
       sent, six times for each kind. The preemptable frames must end with
       the error word, every class 5 copy must leave whole when its gate
       opens or count once in ``TX_DISCARDS``, and ``PORT_RESET_DONE`` must
       stay clear
     - Withdrawn per-port reset of a held copy
   * - ``top_port_reset_held_pf``, ``top_port_reset_held_pf_2``,
       ``top_port_reset_held_pf_3``, ``top_layout_port_reset_held_pf``
     - A gate list on the second fast port closes class 5 for 14 us of every
       20 us, and classes 0 to 3 are preemptable. An express class 5 frame
       of 100 to 600 bytes is stored while its gate is closed, so it waits as
       the port's express prefetch. In a control round its first word must be
       valid within 8 cycles of the opening, which only a held copy can meet
       (a dequeued copy needs 2 cycles to its first read, 3 to its queue
       entry and 4 to its first word). In the other rounds ``PORT_RESET`` of
       the port is set and cleared while the copy is held, once on a port
       with nothing else to send and twice while a 600-byte preemptable frame
       is stalled on the MAC after its first word, which keeps the port out
       of reset (``IRQ_STATUS.PORT_RESET_DONE`` must stay clear). The stalled
       frame must end with the error word. The held copy must leave whole or
       count exactly once, in ``QUEUE_DROP`` of its class when the port
       entered reset and in ``TX_DISCARDS`` when it did not. No frame may
       carry bytes of two frames, ``TX_ERRORS`` must count the cut frames,
       and every counter must match the model at the end. A last control
       round follows. The seeds change the frame lengths, the request time
       and the gap between the two writes
     - Withdrawn per-port reset with a held copy
   * - ``top_port_reset_held_ct``, ``top_port_reset_held_ct_2``,
       ``top_port_reset_held_ct_3``
     - The rounds of ``top_port_reset_held_pf`` with a cut-through frame of
       1,300 to 1,500 bytes between two idle cut-through ports, first at
       10 Gb/s (the first two fast ports) and then at 5 Gb/s (the next two).
       Byte 64 of the frame is placed as many cycles before the opening as
       600 bytes take on the wire, so the copy is opened while its gate is
       closed and the frame still arrives when the gate opens. A control
       round must start the copy within 8 cycles of the opening and before
       its ingress ends. The request is written 60 cycles or more after
       byte 64 and before the ingress ends, and judged as above
     - Withdrawn per-port reset with an opened cut-through copy
   * - ``top_port_reset_held_again_pf``,
       ``top_layout_port_reset_held_again_pf``
     - Port 9 (port 3 in the 4-port build) with classes 0 to 6 preemptable,
       ``PORT_PCP_MAP`` 0xFAC688 and a list that closes class 7 for 8 us of
       every 14 us. Early in the closed window port 8 (port 2) sends a
       1,500-byte class 0 frame and a class 7 frame of 64 to 464 bytes at
       10 Gb/s, both stored. The MAC stalls after the first words of the
       class 0 frame while the class 7 copy waits as the express prefetch.
       ``PORT_RESET`` of the port is set and cleared 7 to 10 cycles apart,
       800 to 1,400 cycles after the close, and the MAC takes words again
       300 cycles after the request. A second class 0 frame is placed so
       that it is half sent on the preemptable stream when class 7 opens.
       The first word of the class 7 frame must be valid within 4 cycles of
       the opening on ``gate_state``, which each try prints as
       ``HELD_AGAIN ... cycles=N``. The port must never enter reset, the
       first class 0 frame must end with the error word, every other copy
       must leave whole or count exactly once, no frame may carry bytes of
       two frames, and every counter must match the model at the end. Nine
       tries with class 7 lengths 50 bytes apart, each repeated without the
       request as a control, which must also meet the 4 cycles
     - Express target after a withdrawn per-port reset of a held copy
   * - ``top_port_reset_held_again_ct``,
       ``top_layout_port_reset_held_again_ct``
     - The tries of ``top_port_reset_held_again_pf`` with the egress port
       in cut-through mode, ``PORT_MAX_LEN`` of the ingress port at 600,
       ``CLASS_MAX_SDU`` of class 7 at 596 and class 0 frames of 600 bytes
       with their FCS, so every frame is cut through and the class 7 copy
       is opened at its commit. Five tries with class 7 lengths 100 bytes
       apart and their controls, first with the egress port at 10 Gb/s and
       then at 2.5 Gb/s, the ingress port at 10 Gb/s
     - Express target after a withdrawn per-port reset of an opened
       cut-through copy
   * - ``top_express_ct_busy``, ``top_layout_express_ct_busy``
     - Port 11 (port 3 in the 4-port build) in cut-through mode with
       preemption, verify status 0, classes 6 and 7 express and the list of
       ``top_port_reset_held_again_pf``, first at 2.5 and then at 5 Gb/s.
       Ports 8 and 10 (port 2 alone) send at 10 Gb/s with ``PORT_MAX_LEN``
       600, and ``CLASS_MAX_SDU`` of class 7 is 596, so every frame is cut
       through. Early in the closed window a 600-byte class 6 frame takes
       the express MAC, a class 7 frame of 64 to 464 bytes commits half way
       through it, and the class 6 frame ends about 2,000 cycles before
       class 7 opens. A 600-byte class 1 frame is half sent on the
       preemptable stream at the opening. The first word of the class 7
       frame must be valid within 4 cycles of the opening on
       ``gate_state``, which each try prints as ``EXPRESS_BUSY ...
       cycles=N``, and every frame must match the model. Five lengths 100
       bytes apart at each speed, each repeated without the class 6 frame
       as a control, which must also meet the 4 cycles
     - Express target for a cut-through copy committed while its express
       stream is busy
   * - ``top_port_reset_opening``, ``top_layout_port_reset_opening``
     - Every port with classes 0 to 6 preemptable and the same class 7 list
       with one base time, so class 7 opens in one cycle on all ports. A
       stored class 7 frame of 64 to 264 bytes to every port waits as its
       express prefetch. ``PORT_RESET`` of one port is written with both
       bus channels in one cycle, so that the port's reset request rises
       from 4 cycles before to 6 cycles after the opening, and cleared once
       ``PORT_RESET_STATUS`` shows the port in reset. The testbench takes
       the rise from ``csr_port_rst_req`` of ``wts_top``. Every offset runs
       with the port's class 7 dequeue where the round-robin of the queue
       manager puts it, and again behind those of all other ports, because a
       60-byte preemptable frame to the port is the last dequeue before the
       opening. Ports 0, 5, 8 and 11 (all four ports in the 4-port build).
       The copy to the port must count exactly once over ``TX_FRAMES``,
       ``TX_ERRORS``, ``TX_DISCARDS`` and ``QUEUE_DROP[7]``, in the counter
       that matches what left on the MAC, and never in ``DROP[PORT_FLUSH]``.
       Every other port must deliver its frame whole. A control try on each
       port must start every frame within 8 cycles of the opening, which
       only a held copy meets. Each try prints ``PORT_RESET_OPENING ...``
       with the counts
     - Drop reasons and per-port reset of a prefetched copy at its release
   * - ``top_ct_latency_1g``, ``top_ct_latency_2g5``, ``top_ct_latency_5g``,
       ``top_ct_latency_10g`` and their ``top_layout_`` versions
     - One 600-byte express frame through a static entry between two idle
       cut-through ports of one speed (ports 0 and 1 at 1 and 2.5 Gb/s,
       the first two fast ports at 5 and 10 Gb/s). The first egress word
       must be valid within 64 cycles of the ingress word with byte 64,
       and the frame must leave whole with no valid gap and no error
       marker. Each prints ``CT_LATENCY speed=S cycles=N``
     - Cut-through target at every speed
   * - ``top_ct_start_margin``
     - 36 cut-through express frames of 600 to 1,514 bytes at each of 1, 2.5
       and 5 Gb/s, from port 3 to port 1, port 0 to port 2 and port 8 to
       port 9, one at a time when the destination is idle. A third are
       untagged, a third lose their tag and a third have it rewritten in
       place. Every destination MAC is in the burst mode without holds.
       Meanwhile ports 10 and 11 send stored 60- to 1,514-byte frames to
       each other at 10 Gb/s line rate, port 7 sends a multicast to ports 4,
       5 and 6 at 2.5 Gb/s line rate, and ports 4, 5 and 6 send stored
       frames to ports 8 and 0 at 90 % load. Every read port of the beat
       store serves one of these ports and one cut-through destination.
       Every copy must leave whole, without the error word and in order,
       and every word must be taken in its earliest cycle under the
       contract. The test prints ``CT_MARGIN speed=S`` with the number of
       whole copies and the worst and mean first-word latency after byte 64
     - Cut-through start margin below 10 Gb/s

Cut-through multicast results
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests were run with ``make test`` on the full build with the seeds in
``dv/top/tests.mk``, on the read side in which every copy reads its own
beats. A MAC model starts a frame with a full bucket of 8 words, so a copy
takes a little less time on the wire than its line rate gives.

.. list-table::
   :header-rows: 1

   * - Test
     - Result
     - Measured
   * - ``top_ct_mcast_busy``
     - Pass
     - First words of the idle copies 40 to 47 cycles after byte 64. The
       busy copies started after the frame on their wire, 187 to 188 cycles
       after byte 64 on port 9 and 1,669 to 1,670 cycles on ports 1 and 3
   * - ``top_ct_mcast_stall``
     - Pass
     - The running copies of 1,500 bytes took 443 cycles at 10 Gb/s and
       1,770 cycles at 2.5 Gb/s against 463 and 1,849 at line rate, with
       no gap. The stopped copies took 826 cycles (port 9) and 2,094 cycles
       (port 4) and arrived intact. First words 43 to 52 cycles after byte 64
   * - ``top_ct_mcast_fcs``
     - Pass
     - All 21 copies of the three frames started before their ingress ended
       and ended with the error marker

Storage change results
~~~~~~~~~~~~~~~~~~~~~~

These tests guard the move of the receive staging and the output FIFOs into
RAM. They were run on the RTL before that move, with ``make test`` or with
``scripts/run_test`` on the same full build and the seeds in
``dv/top/tests.mk``. The last two rows were run with the receive staging
in RAM and the output FIFOs still in flops. The rows of
``top_stored_bcast_bursts`` and of the cut-through tests were run again
with the output queues in the beat store and the receive staging in
flops, with the figures given, and so were ``top_buffer_full`` and
``system_split_exhaust``, which pass.

.. list-table::
   :header-rows: 1

   * - Test
     - Result
     - Measured
   * - ``top_stored_bcast_bursts``
     - Pass
     - 2,890 frames delivered in order with no valid gap: 140 broadcasts of
       11 copies and 333 to 342 frames on each 10 Gb/s stream in 120,000
       cycles of traffic
   * - ``top_frer_random``
     - Fail (``LATENT_RESET`` only)
     - The eight counters of every function match the model with latent
       resets running, among them 5 latent errors against 4 latent resets
       on the broken path and 2 against 2 on the lossy one.
       ``LATENT_RESET`` answers SLVERR
   * - ``top_frer_latent_reset``
     - Fail (``LATENT_RESET`` only)
     - Run with 60 numbers per stream (the present version sends 40 and has
       not been run). The function with a 256 us reset had
       no latent error (5 latent resets in the model), the one without a
       reset had 9, both as the model gives. ``LATENT_RESET`` answers
       SLVERR
   * - ``top_frer_wrap``, ``top_psfp_frer_random``, ``top_split_recovery``
     - Fail (``LATENT_RESET`` only)
     - Every other counter matches the model. ``LATENT_RESET`` answers
       SLVERR
   * - ``top_ct_aligned``, ``top_ct_multicast``, ``top_ct_mcast_stall``
     - Pass
     - With the changed MAC models. First words at most 56, 59 and 39
       cycles after byte 64, on the flop FIFOs and on the beat store alike
   * - ``top_ct_aligned_streams``, ``top_ct_multicast_streams``,
       ``top_ct_aligned``, ``top_ct_multicast``
     - Pass
     - With the receive staging in RAM and express beats first. First words
       at most 62, 60, 62 and 60 cycles after byte 64 (56, 59, 56 and 59
       with the flop staging and express beats first)
   * - ``system_linerate_65``
     - Pass
     - With the receive staging in RAM: 11,028 frames offered and delivered,
       none lost or reordered, no ``RX_OVERFLOW`` count

Withdrawn reset and cut-through speed results
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests were run with ``make test`` on both builds with the seeds in
``dv/top/tests.mk`` and ``dv/top/layout/tests.mk``. Note that the bus
executes one write at a time, so the two ``PORT_RESET`` writes of
``top_port_reset_pulse`` start 7 cycles apart and those of
``top_port_reset_withdraw`` 8 to 9 cycles apart. A pulse of one cycle cannot be
given from the management bus.

.. list-table::
   :header-rows: 1

   * - Test
     - Result
     - Measured
   * - ``top_port_reset_withdraw``, ``top_layout_port_reset_withdraw``,
       ``top_port_reset_pulse``
     - Pass
     - The 1,400-byte frame is cut after 24 bytes with the error word and
       the 500-byte frame leaves whole. ``TX_DISCARDS`` 0
   * - ``top_layout_port_reset_stall``
     - Pass
     - The 1,358-byte frame is cut after 16 bytes with the error word and
       the other 5 frames leave whole. ``TX_DISCARDS`` 0
   * - ``top_port_reset_idle``
     - Pass
     - Three frames whole, ``TX_DISCARDS`` 0
   * - ``top_port_reset_held``
     - Pass
     - 12 class 5 copies whole and 12 preemptable frames cut after 24 bytes
       with the error word. ``TX_DISCARDS`` 0, ``PORT_RESET_DONE`` clear
   * - ``top_port_reset_held_pf``, ``top_port_reset_held_pf_2``,
       ``top_port_reset_held_pf_3``, ``top_layout_port_reset_held_pf``
     - Pass
     - The control copy starts 3 cycles after the opening, so it was held.
       On the idle port the request enters reset and the held copy counts
       once in ``QUEUE_DROP[5]``. With the preemptable frame stalled the port
       stays out of reset, that frame is cut with the error word, and the
       held copy leaves whole at the opening with ``TX_DISCARDS`` at 0
   * - ``top_port_reset_held_ct``, ``top_port_reset_held_ct_2``,
       ``top_port_reset_held_ct_3``
     - Pass
     - The control copy starts 4 cycles after the opening, before its
       ingress ends, at 10 and 5 Gb/s. The idle port enters reset and counts
       the opened copy once in ``QUEUE_DROP[5]``. In both stalled rounds at
       each speed the opened copy is held again once the request falls and
       leaves whole 4 cycles after the opening, with ``TX_DISCARDS`` at 0
   * - ``top_port_reset_held_again_pf``,
       ``top_layout_port_reset_held_again_pf``
     - Pass
     - In all 9 tries of each build the class 7 frame starts 3 cycles after
       the opening, with the request and without it
   * - ``top_port_reset_held_again_ct``,
       ``top_layout_port_reset_held_again_ct``
     - Pass
     - In all 5 tries at each speed of each build the class 7 frame starts
       4 cycles after the opening at 10 and 2.5 Gb/s, with the request and
       without it
   * - ``top_ct_latency_10g``, ``top_layout_ct_latency_10g``
     - Pass
     - 39 cycles (``CT_LATENCY speed=10G``)
   * - ``top_ct_latency_5g``, ``top_layout_ct_latency_5g``
     - Pass
     - 61 cycles in both builds
   * - ``top_ct_latency_2g5``, ``top_layout_ct_latency_2g5``
     - Fail
     - 90 cycles in both builds
   * - ``top_ct_latency_1g``, ``top_layout_ct_latency_1g``
     - Fail
     - 179 cycles in both builds

Cut-through start margin results
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``top_ct_start_margin`` was run with ``make test`` on the full build with
seed 71 from ``dv/top/tests.mk``. The table gives the copies that left whole
and the first-word latency after the ingress word with byte 64, in cycles
(``CT_MARGIN`` lines of the log).

.. list-table::
   :header-rows: 1

   * - Speed
     - Whole copies
     - Worst untagged
     - Worst popped tag
     - Worst rewritten tag
     - Mean
   * - 1 Gb/s
     - 36 of 36
     - 179
     - 278
     - 181
     - 211.8
   * - 2.5 Gb/s
     - 36 of 36
     - 92
     - 131
     - 91
     - 103.6
   * - 5 Gb/s
     - 36 of 36
     - 62
     - 82
     - 62
     - 67.5

Busy express stream and opening reset results
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests were run with ``make test`` on both builds with the seeds in
``dv/top/tests.mk`` and ``dv/top/layout/tests.mk``. A ``PORT_RESET`` write
raised in cycle ``c`` raises the request in cycle ``c + 4`` in both builds.
The offsets count from the opening on ``gate_state`` to the rise of the
request.

.. list-table::
   :header-rows: 1

   * - Test
     - Result
     - Measured
   * - ``top_express_ct_busy``, ``top_layout_express_ct_busy``
     - Pass
     - Behind the class 6 frame the class 7 frame starts 3 cycles after
       the opening at 2.5 and 5 Gb/s, every control try after 4 cycles, in
       both builds, and every frame matches the model
   * - ``top_port_reset_opening``, ``top_layout_port_reset_opening``
     - Pass
     - Every control try starts all frames within 3 cycles of the opening.
       Every try counts the copy exactly once. Offsets -4 to 0 count it in
       ``QUEUE_DROP[7]``, offsets 1 and 2 in ``TX_DISCARDS`` and offsets 3
       to 6, which cut the frame with the error word, in ``TX_ERRORS``. With
       the dequeue behind those of all other ports, offset 1 counts in
       ``QUEUE_DROP[7]`` instead. The same holds on every port tried in both
       builds

Tests not written yet
---------------------

This test is planned for the top level and does not exist yet.

.. list-table::
   :header-rows: 1

   * - Planned test
     - What it will check
     - Covers
   * - Layout build
     - The other top-level tests with 4 ports and 1,024 cells (the build
       ``top_layout`` runs only the tests named ``top_layout_*``)
     - Both shipped builds

System targets
--------------

The system tests check the switch-level targets and the review cases that
need the whole switch: line rate, cell conservation, resets in mid-traffic
and buffer exhaustion. They run in the testbench top of the top-level tests
(``tb_wts_system``), so the whole switch is built once for both. With
``+system`` the testbench runs the system test named by ``+test`` from its
own tasks, with the scoreboard and the monitors below, and without it the
top-level test of the test class. The switch-level invariants and the
guard-band checker are bound in both. The tests also read internal
nets of ``wts_top`` by hierarchical reference (``bm_free_count``,
``bm_used_count``, ``bm_inflight_count``, ``bm_drop``, ``csr_port_rst``).
Only ``system_ct_walker`` reads a unit's own signal, the count RAM request
of the release stage in ``wts_bm`` (see the system tests below).

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``dv/top/system/tb_wts_system.sv``
     - Testbench top, egress monitor, cell and drop monitors, the management
       probe, progress and watchdog, and the choice between a system and a
       top-level test
   * - ``dv/top/system/wts_system_chk.sv``
     - Switch-level invariants, bound to ``wts_top``
   * - ``dv/top/system/wts_system_pkg.sv``
     - Scoreboard with counted losses, per-port and latency figures, length
       mix
   * - ``dv/top/system/system_*.svh``
     - Helpers and tests
   * - ``dv/top/system/tests.mk``, ``dv/top/system/linerate.mk``
     - Test registration and the ``linerate`` target

The scoreboard extends the one of the top-level tests. On streams that a
test marks as lossy, an expected copy that never leaves is counted as lost
instead of failing, and the test then requires every lost copy to be
matched by a drop that the switch counted. Around a per-port reset it also
accepts, on that port only, a frame made of whole words of an expected copy
followed by the one-byte error word. Order within an ingress stream and
class is checked by frame id on every stream.

The management probe takes over the read or the write channel of the
AXI4-Lite bus for one access, so that a request can be raised in an exact
cycle while the master is busy on the other channel. The register tests
drive both channels themselves instead, so that they can raise requests
back to back, in either order, with gaps and during a core reset.
``csr_top_regs`` and ``top_table_reset`` keep their names from the time
they had testbenches of their own.

Invariants
~~~~~~~~~~

These checks run in every system test, in every cycle.

.. list-table::
   :header-rows: 1

   * - Check
     - Where
   * - ``bm_free_count + bm_used_count + bm_inflight_count`` equals
       ``NUM_CELLS`` out of reset
     - ``a_cells_sum``, and counted by the testbench
   * - In core reset no ``rx_*_tready``, ``tx_*_tvalid`` or AXI4-Lite ready is
       high
     - ``a_core_reset_quiet``
   * - No ``rx_*_tready`` is high before ``csr_init_done``
     - ``a_init_rx_closed``
   * - While ``csr_port_rst[p]`` is high, port ``p`` has no ``rx_*_tready``
       and no ``tx_*_tvalid`` high
     - ``a_port_reset_quiet``
   * - Every AXI4-Lite access is answered within 20,000 cycles
     - Testbench

A failed assertion does not stop a system test (``+verilator+error+limit``),
so the test still reports its own checks, and the error in the log fails
it.

Tests
~~~~~

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks
   * - ``system_linerate``
     - Ports 0 to 7 at 2.5 Gb/s and 8 to 11 at 10 Gb/s, unicast between ports
       of equal speed after a learning phase, a fixed mix of 64- to
       1,518-byte frames with bursts of 64-byte frames back to back, express
       streams only
     - No loss, no reordering, counters, the line-rate figures
   * - ``system_linerate_pmac``
     - The same with preemption on every port, priority-tagged frames, 40% of
       them on the preemptable streams in classes 0 to 3
     - The same
   * - ``system_linerate_gcl``
     - Express streams with priority tags of all eight classes, first
       without a list and then with a list on every port in which classes 0
       to 3 and then 4 to 7 close for 2 us of every 100 us, under guard bands
     - No loss, no reordering, counters, both sets of line-rate figures, and
       the line busy share of each port with the lists at least 98% of the
       share without
   * - ``system_linerate_65``
     - Preemption on every port and 65-byte frames (69 bytes with the FCS,
       three beats) back to back on every port, 40% of them on the
       preemptable streams, for 50,000 cycles (200,000 in ``make linerate``)
     - No ``RX_OVERFLOW`` count, no loss, no reordering, counters, the
       line-rate figures
   * - ``system_cells``
     - Random unicast, static multicast, broadcast and unknown unicast with
       random egress stalls and three ports held at a time, then a per-port
       reset, then a core reset with held ports, then traffic again
     - Cell sum in every cycle, every cell free at idle after each phase
   * - ``system_core_reset``
     - Core reset in mid-traffic with held ports. In the first cycle after it
       an ``ID`` read and a ``TBL_CMD`` write are raised together
     - ``ID`` answered, the table command busy until the VLAN sweep is done,
       a counter read answered after the counter sweep, forwarding and
       counters after the reset
   * - ``system_port_reset``
     - Per-port reset in mid-traffic while the MAC holds a frame of the port
       with ``tready`` low. A ``PORT_CTRL`` read is raised in the first cycle
       after the port leaves reset
     - The port waits for the held word, no frame is open at the MAC in
       reset, cut frames end with the error word, lost copies counted,
       ``PORT_RESET_DONE``, forwarding and counter increments after the
       reset
   * - ``system_split_exhaust``
     - A stream identified by destination with sequence generation and a
       split to ports 9 and 10, port 9 held, bulk to every held port until
       the whole buffer is used (both reserves 0)
     - Only ``ADMIT_CELLS`` or ``BUFFER_FULL`` drops, counted, held split
       copies delivered intact after the release, filter and generation
       counters, cell sum
   * - ``system_split_hold``
     - The same split stream with ports 9 and 10 both held and bulk to
       every other held port until the cells run out. Then every port but
       port 9 is released, fresh traffic runs to the open ports, and port 9
       is released last
     - No split copy leaves while both ports are held, the used count stays
       at the cells of the copies left for port 9 through the fresh traffic,
       those copies leave intact, both ports deliver the same split frames,
       losses counted, every cell free at the end
   * - ``system_headroom``
     - Maximum-size bulk on both streams of every port to held ports, class 7
       of port 11 marked in ``PORT_SCHED_TC`` and fed with priority-tagged
       frames from every port
     - No scheduled frame lost, no ``BUFFER_FULL``, bulk refusals counted
   * - ``system_sched_bulk``
     - 64-byte broadcasts at line rate from ports 0 to 9 to held ports, a
       scheduled stream from port 10 to port 11 in its own VLAN
     - No scheduled frame lost while bulk runs out of descriptors, bulk
       refusals counted
   * - ``system_sid_linerate``
     - 64-byte frames at line rate on every port in runs on either stream,
       stream identification by destination or source for part of the
       express streams and a blocked filter for every preemptable stream,
       250 further entries that no frame matches
     - ``MATCHING`` and ``PASSING`` of every filter against the model
   * - ``csr_top_regs``
     - An ``ID`` read and a ``SCRATCH`` write in the first cycle after
       reset, then every global, per-port and per-class register written
       with all ones, all zeros and a random word, byte strobes, unmapped
       and unaligned addresses, writes with address and data in either
       order, reads and writes in flight together
     - Reset value and access type of every plain register, the clamps of
       ``PORT_MAX_LEN`` and ``SPEED``, the ``csr_port_*`` and
       ``csr_class_*`` nets, SLVERR, ``TABLE_DONE`` with its mask and
       lane-wise clear, counters read after the counter sweep
   * - ``top_table_reset``
     - The first four, the last four and 24 random entries of every table
       and list bank read after ``STATUS.INIT_DONE``, with the data
       registers filled with noise first
     - Reset contents of every table
   * - ``system_axil``
     - A core reset with a read, a write address and write data waiting.
       Reads raised back to back while the response channel is held,
       writes with address and data each at a random pace, address and data
       40 cycles apart, a read while a write waits for its data. Unmapped
       addresses of every window, and writes to a unit window without every
       strobe. A per-port reset with a frame waiting on both receive streams
     - No ready in core reset and every request taken at the second edge
       after it, responses in request order with their data, SLVERR with
       read data 0, no receive word taken while the port is in reset and
       the waiting frames delivered after it, ``PORT_CTRL`` read in reset
   * - ``system_reg_map``
     - Reset value and all ones, all zeros and a random word on the status
       and buffer registers, ``PORT_STATUS``, the table registers and the
       time base, egress timestamp, gate control and stream gate windows
       (first and last port and gate). ``ADMIN_GATE_STATES`` on
       ``gate_state``, verify status and preemption on ``PORT_STATUS``, a
       ``TBL_CMD`` write without strobe 0
     - Reset values, read-only registers ignore writes, write-one-to-clear,
       field widths, the stream gate clamp to 999,999,999, ``ADDEND_LO``
       staged until the high word, ``TBL_CMD`` read-back
   * - ``system_irq``
     - Every interrupt source raised once by its own cause: a table
       command, both capture inputs, the periodic output, a gate list
       change and a refused change, an oversize frame on a blocking filter,
       a latent error after a frame on three paths, a two-step Sync, a
       learn into a set of four static entries, a per-port reset
     - ``IRQ_STATUS`` holds only that bit, ``irq`` follows status AND
       enable, a clear of other bits or without the bit's lane keeps it,
       two bits set and one cleared. Capture times, the periodic edge at its
       start time, ``CHANGE_ERRORS``, ``TS_STATUS``, ``LEARN_FAIL``
   * - ``system_init``
     - A core reset for each table id with a ``TBL_CMD`` write in the first
       cycle and a write while it is busy, then a core reset with a counter
       read and a ``SCRATCH`` write in the first cycle
     - ``TBL_STATUS`` busy and overrun until the owner's ``STATUS`` bit,
       the entry's reset contents, ``INIT_DONE`` only with every unit done,
       the register write answered at once and the counter read only after
       the counter sweep
   * - ``system_counter_read``
     - 64-byte frames at line rate from port 8 to port 9 while
       ``RX_OCTETS`` of port 8 is read low word first, with a low-word read
       of the filter window in between
     - Every value at least the one before and at most the model's count,
       the counters against the model at the end
   * - ``system_ct_walker``
     - 64-byte cut-through frames back to back on every express stream for
       40,000 cycles, unicast between ports of equal speed
     - No loss or reordering, every copy that found its egress idle within
       64 cycles of byte 64, counters and cells at rest. The figures give the
       requests on the count port of the release stage, the walker's share
       of them and the used cells
   * - ``system_mgmt_bound``
     - 64-byte frames back to back on every express stream for 40,000
       cycles, 6% of them with a bad FCS, every stream identified by its
       source and counted by its own filter. Meanwhile a loop reads
       ``RX_FRAMES``, ``TX_OCTETS``, ``DROP[RX_ERROR]`` and a filter's
       ``MATCHING``, writes and reads ``SCRATCH``, inserts, looks up and
       deletes a static MAC entry, and writes, reads back and clears a stream
       identification entry
     - Every read from ``arvalid`` to ``rvalid``, every write from its first
       valid to ``bvalid`` and every table command from its ``TBL_CMD`` write
       to ``TABLE_DONE`` within the bounds of the register section (16
       cycles for a register or counter access, 88 for a table command),
       counter values that
       never go back and never pass the model, the table entries read back
       as written, every counter against the model at the end
   * - ``system_counter_flood``
     - 24,000 cycles of full load on every express stream in phases of 3,000
       cycles. The even phases carry 64-byte frames unicast between ports of
       equal speed, 6 % of them with a bad FCS and 15 % of all frames runts
       of 1 to 63 bytes. The odd phases carry 1-byte runts, 0.93 receive
       events per cycle at line rate (about 0.90 counted over the phases,
       whose edges the frames queued in the MAC models straddle). Meanwhile
       the low word of ``RX_RUNTS`` of port 8 is read back to back
     - Every read within 16 cycles and never backwards or above the model,
       at least 0.875 receive events per cycle in the runt phases (more than
       a reader that takes one cycle in 8 leaves), every counter of every
       port against the model at the end, cells at rest
   * - ``system_counter_flood_frer``
     - 24,000 cycles of 64-byte frames at line rate on every express stream,
       unicast between ports of equal speed. Each port feeds 16 recovery
       functions of its own (192 in all), each stream identified by its
       source, with vector recovery of history 2 to 8 or match recovery, a
       reset timeout of 10 us on a quarter of them and tagless frames passed
       on a third. Most numbers come in order, the rest are repeated, held
       back and sent late, skipped, sent 20,000 away or sent without an
       R-TAG, and a timed function pauses for 22 us now and then. One frame
       in ten goes to one of two generators of its port. Meanwhile a random
       recovery or generated-frame counter is read back to back, low word
       then high word
     - Every read within 8 cycles (no write runs meanwhile) and never
       backwards or above the model, every kind from ``PASSED`` to
       ``RESET`` moved, every recovery counter of every function (kinds 1
       to 9) and every generated-frame counter against the model at the
       end, all frames delivered as the model expects, every port counter
       against the model, cells at rest
   * - ``system_counter_flood_drop``
     - 24,000 cycles of 64-byte frames at line rate on every express stream
       in phases of 3,000 cycles. In the even phases 60 % of the frames go
       to ports 0 and 8 with a C-tag of a random priority, where the
       ``CLASS_CELL_LIMIT`` of classes 0 to 3 is 40 and the
       ``CLASS_DESC_LIMIT`` of classes 4 to 7 is 6. The other frames, and
       every frame of the odd phases, are dropped: over the maximum SDU of
       their stream filter, red at a meter with empty buckets, at a closed
       stream gate, by ingress filtering, for no destination, as link-local
       or for a bad FCS. Meanwhile ``QUEUE_DROP`` of the hot ports,
       ``DROP[r]`` of every port and the drop counters of the filters are
       read back to back
     - Every read within 8 cycles and never backwards or above the model
       (the copies offered to a queue bound its ``QUEUE_DROP``), every
       copy to another port delivered, every refused copy counted in
       ``QUEUE_DROP`` of its port and class, the flood's frame drops, queue
       drops and transmitted frames adding up to the frames offered, every
       port and filter counter against the model at the end, cells at rest

The high word of a counter cannot reach a carry in simulation, because the
fastest counter needs about 2^32 bytes, so ``system_counter_read`` checks
the snapshot only while the high word is zero.

``system_mgmt_bound`` checks every register and counter access against 16
cycles, the bound of an access queued behind one of the other channel, and
every table command against 88 cycles. A table command is timed from the
first valid channel of its ``TBL_CMD`` write to the rise of ``irq``, less
one cycle, with only ``TABLE_DONE`` enabled.

The two counter flood tests of the recovery and drop counters read while
no write runs, so they hold every counter read to the 8-cycle bound of an
access that waits for no other. In ``system_counter_flood_frer`` every
recovery function is fed from one ingress port only, so its frames reach it
in the order of offering without the placement of the recovery tests, and
the model runs them at offering. A frame is taken to reach its function 200
cycles after it is offered, and a frame of a timed function whose outcome
is in doubt is held back while the port sends a frame of another function.
A read of ``RESET`` of a timed function may be one above the model, because
the background scan can reset an idle function before its next frame. At
the end the test waits 9,680 cycles and counts the reset of every expired
timer, as in the recovery timing above.

In ``system_counter_flood_drop`` the model cannot tell which copies to the
hot ports are refused, so the scoreboard lets copies on those two egress
streams go missing. After the drain every missing copy is handed to the
model as a refused copy of its queue, which moves it from ``TX_FRAMES`` and
``TX_OCTETS`` to ``QUEUE_DROP`` of its class. Frames that are dropped at
their end (maximum SDU, meter and FCS) go to a port that no congested copy
reaches, because admission runs before the end and a frame whose every copy
was refused counts only as a copy drop.

The design documents name no busy signal of the release walker, so
``system_ct_walker`` reaches into ``wts_bm`` through a hierarchical reference
to the count RAM request of its release stage (``u_bm.u_release.c0_valid``,
the signal that the bound checker of ``wts_bm`` also watches). That port
takes both the cells that copies finish by reading their last beat and the
cells that the walker finishes. Every copy of a 64-byte frame finishes its
one cell once, so the requests less the copies that ended in the window are
the walker's. This gives the walker's request rate. Its busy share, which
also counts the cycles in which it waits, is read from the walker's busy
signal (``walker_busy`` of ``wts_bm``).

``system_ct_walker`` gave these figures over the 35,000 cycles of traffic
after the first 5,000.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - Requests on the count port
     - 0.465 a cycle, none with the ``c0_direct`` flag
   * - Requests of the walker
     - 0.232 a cycle (23.2% of the cycles)
   * - Walker busy
     - 17,786 of 35,000 cycles (50.8%)
   * - Requests over the whole run
     - 18,680 for 9,340 copies and 9,340 frames, one read and one walker
       pass per cell
   * - Used cells
     - mean 1.8 in the first half of the window and 2.2 in the second, peak 6
   * - First word after byte 64
     - at most 57 cycles

The used cells do not grow over the run and no copy is late, so the walker
does not limit the rate at 64-byte cut-through line rate.

Running the tests
~~~~~~~~~~~~~~~~~

The system tests, ``csr_top_regs`` and ``top_table_reset`` run in the build
of the top-level tests (``top_full``) and in ``make test``. Their runs pass
``+system``.

.. code-block:: sh

   make test TESTS=system_linerate,system_cells
   make linerate
   make linerate LINERATE_CYCLES=1000000

``make linerate`` runs the three line-rate tests and prints their figures. The
traffic phase lasts 200,000 cycles, which keeps each run near a minute of
wall time (the run with gate lists runs twice, with and without lists).
``LINERATE_CYCLES`` sets a longer phase. In ``make test`` the express and
the preemptable run have 100,000 cycles of traffic, to keep CI short, and the
run with gate lists keeps 200,000, because over a shorter run the start and
end of the traffic move the MAC busy share of a 2.5 Gb/s port by more than
the 2 % bound. Each test takes
``+seed`` and ``+max_cycles``, and the line-rate tests also ``+run_cycles``.

Line-rate figures
~~~~~~~~~~~~~~~~~

The table gives the figures of ``make linerate LINERATE_CYCLES=1000000``
(1,000,000 cycles of traffic, 2.6 ms, on seeds 11 and 12).

.. list-table::
   :header-rows: 1

   * - Figure
     - Express streams
     - Express and preemptable streams
   * - Frames offered and delivered
     - 79,850 and 79,850
     - 81,119 and 81,119
   * - Frames per 2.5 Gb/s port
     - 2,945 to 3,780
     - 2,856 to 3,672
   * - Frames per 10 Gb/s port
     - 13,008 to 13,534
     - 12,706 to 14,027
   * - Lost, reordered
     - 0, 0
     - 0, 0
   * - Ingress load
     - 100.00% on every port
     - 100.00% on every port
   * - Egress throughput
     - 98.27% to 98.64% of line rate
     - 98.24% to 98.72% of line rate
   * - MAC busy
     - 99.90% to 100.12%
     - 99.88% to 100.09%
   * - Worst latency, express egress
     - 19,132 cycles (49.8 us)
     - 8,410 cycles (21.9 us)
   * - Mean latency, express egress
     - 8,528 cycles
     - 463 cycles
   * - Worst latency, preemptable egress
     -
     - 163,692 cycles (426 us)
   * - Mean latency, preemptable egress
     -
     - 14,435 cycles

The 200,000-cycle runs of ``make test`` are summarized under Results.

The ingress column is the offered load over the traffic phase. The egress
column counts the frames that started within the traffic phase, after the
first 5,000 cycles. The latency runs from the last ingress word of a frame
to its first egress word.

The line busy column is the line time of the express frames of a port
inside the same window, divided by the window. A frame starts on the line
when the MAC takes its first word or when the frame before ends, whichever
is later, and takes its bytes with FCS, preamble and gap at the port rate.
The part of a frame outside the window is left out, so the figure never
exceeds 100 %. ``system_linerate_gcl`` compares this column.

The table was measured with a merge sublayer model that charged the last
word of a frame as a whole word and so accepted about 1.6% less than the
line rate for this mix. The queues then grew slowly during the run and set
most of the latency, and with preemption the growth fell on the preemptable
classes, which strict priority serves last. The model now charges the bytes
on the wire. With it the 200,000-cycle run of ``system_linerate`` gives an
egress of 99.2% to 100.1% of the line rate on every port and a worst express
latency of 1,757 cycles (mean 776). The MAC busy column still charges whole
last words, so it now reads 100.8% to 102.3%. The 1,000,000-cycle figures
above have not been taken again with the new charge.

The gate-list run ``system_linerate_gcl`` (``make test
TESTS=system_linerate_gcl``, seed 13, 200,000 cycles in each phase) sends
the same mix with priority tags of all eight classes, first without a list
and then with every port running the list of classes 0 to 3 and then 4 to 7
closed for 2 us of every 100 us.

.. list-table::
   :header-rows: 1

   * - Figure
     - Without a list
     - With gate lists
   * - Frames offered and delivered
     - 15,809 and 15,809
     - 16,313 and 16,313
   * - Lost, reordered
     - 0, 0
     - 0, 0
   * - Egress throughput
     - 98.74% to 99.84% of line rate
     - 97.58% to 99.34% of line rate
   * - MAC busy
     - 100.34% to 101.47%
     - 99.24% to 100.88%
   * - Worst latency, express egress
     - 10,930 cycles
     - 42,678 cycles
   * - Mean latency, express egress
     - 724 cycles
     - 1,699 cycles

The MAC busy share of every port with the lists was at least 98.3% of its
share without (port 7, 99.24% against 100.93%), against the 98% that the
test then required of that column. These figures predate the count of the
bytes that the express MAC holds.

With that count and the line busy column, the test was run with the seeds
1, 2 and 42041 (``SIM_SEED=1``, ``SIM_SEED=2``, and the name seed). No frame
was lost or reordered in any of them. Seed 1 offers the same frames as the
run above.

.. list-table::
   :header-rows: 1

   * - Figure
     - Seed 1
     - Seed 2
     - Seed 42041
   * - Frames without and with lists
     - 15,809 and 16,313
     - 16,856 and 16,629
     - 16,301 and 15,777
   * - Line busy without a list
     - 98.86% to 99.53%
     - 98.87% to 99.59%
     - 98.88% to 99.52%
   * - Line busy with gate lists
     - 97.59% to 99.10%
     - 96.79% to 99.09%
     - 97.30% to 98.86%
   * - Lowest share with lists against without
     - 98.1% (port 5)
     - 97.3% (port 5)
     - 97.8% (port 2)
   * - Ports below 98%
     - none
     - port 5
     - ports 1, 2 and 3
   * - Worst latency, express egress, without and with lists
     - 10,928 and 33,421 cycles
     - 10,236 and 53,752 cycles
     - 10,988 and 83,222 cycles

The MAC busy column of the same runs read 100.4% to 102.1% without a list,
because it charges in whole every frame whose first word falls in the
window. See the known issues for why the bound is missed.

Results
~~~~~~~

The system tests were run on the full build with the seeds in
``dv/top/system/tests.mk``.

.. list-table::
   :header-rows: 1

   * - Test
     - Result
     - Measured
   * - ``system_linerate``
     - Pass
     - 15,693 frames, 522 to 894 per 2.5 Gb/s port and 2,340 to 2,726 per
       10 Gb/s port, none lost or reordered
   * - ``system_linerate_pmac``
     - Pass
     - 15,664 frames, none lost or reordered
   * - ``system_linerate_gcl``
     - Pass with the name seed 42041 and seed 2, fail with seed 1 (known
       issue)
     - The same frames in both phases. None lost or reordered. Line busy
       share with the lists at most 1.79 points (42041) and 1.51 points
       (seed 2) below the share without, 2.13 points on port 5 with seed 1
   * - ``system_cells``
     - Pass
     - Cell sum held in all 272,471 cycles, at most 194 cells used, every cell
       free after each phase, 4 copies flushed by the port reset and counted
   * - ``system_core_reset``
     - Pass
     - ``ID`` and ``TBL_CMD`` raised in the first cycle after reset, the
       table command busy until 4,109 cycles after reset, the counter read
       answered after the counter sweep
   * - ``system_port_reset``
     - Pass
     - The port entered reset only after the held word was taken, one frame
       ended with the error word, 4 copies flushed and counted, the
       ``PORT_CTRL`` read of the first cycle answered
   * - ``system_split_exhaust``
     - Pass
     - Free count down to 67, 457 ``ADMIT_CELLS`` copy drops and no other,
       22 split frames delivered on both ports after the release, 16 refused
       whole
   * - ``system_headroom``
     - Pass
     - Free count down to 1,083, 346 ``ADMIT_CELLS`` copy drops, no
       ``BUFFER_FULL``, 194 of 194 scheduled frames delivered
   * - ``system_sched_bulk``
     - Pass
     - Descriptors ran out with 718 cells used. 27,850 ``ADMIT_DESC`` copy
       drops and 395 ``REPL_FULL`` frame drops account for all 31,800 lost
       broadcast copies, and 160 of 160 scheduled frames were delivered
   * - ``system_sid_linerate``
     - Pass
     - 21 filters with ``MATCHING`` and ``PASSING`` equal to the model, 4,624
       frames delivered
   * - ``system_split_hold``
     - Pass
     - Free count down to 66 with 38 split frames sent and 452
       ``ADMIT_CELLS`` copy drops. After the other ports drained, 23 split
       copies had left port 10 and 153 cells stayed used for port 9 through
       the fresh traffic, and every copy left port 9 intact
   * - ``csr_top_regs``
     - Pass
     - 541 registers at their reset value and access type, 409 checks
   * - ``top_table_reset``
     - Pass
     - 32 entries of each of the 12 tables and banks at their reset contents
   * - ``system_axil``
     - Pass
     - Every request taken at the second edge after the core reset, 9
       pipelined reads answered in order with up to 2 addresses taken while
       a response was held, 23 unmapped addresses answered SLVERR, no
       receive word taken during the per-port reset
   * - ``system_reg_map``
     - Known issue
     - Access types of every register as specified. After reset
       ``CAP0_*``, ``CAP1_*`` and ``CHANGE_TIME_*`` of ports 0 and 11 read
       non-zero words instead of 0
   * - ``system_irq``
     - Pass
     - All 11 sources raised, each alone in ``IRQ_STATUS``, with ``irq``
       following status and enable
   * - ``system_init``
     - Pass
     - Table commands of the first cycle busy until 557 (SID), 568 (gate
       lists), 1,074 (psfp and frer tables) and 4,143 cycles (fdb tables)
       after reset, the counter read answered after the counter sweep
   * - ``system_counter_read``
     - Pass
     - 2,327 frames at line rate, ``RX_OCTETS`` read 1,993 times while
       counting
   * - ``system_ct_walker``
     - Pass
     - 9,340 frames, 391 per 2.5 Gb/s port and 1,553 per 10 Gb/s port, none
       lost or reordered, every first word within 57 cycles of byte 64,
       walker busy in 50.8% of the cycles. Figures below
   * - ``system_mgmt_bound``
     - Pass
     - 64 rounds of accesses during the traffic. Worst 7 cycles for a
       counter read, 5 for a register read, 8 for a write, 40 for a MAC
       table request and 46 for a stream identification request, against
       16 and 88
   * - ``system_counter_flood``
     - Pass
     - About 500 frames in the 64-byte phases and 1,830 runts in the runt
       phases on every port, the statistics counters checked with no
       failure, all 8,192 cells free at the end (run on the read copies of
       the drop and FRER engines)
   * - ``system_counter_flood_frer``
     - Pass
     - 5,612 frames in 24,000 cycles (0.234 a cycle), 3,200 counter reads,
       worst 7 cycles. The model counted 1,882 ``PASSED``, 1,053
       ``DISCARDED``, 811 ``OUT_OF_ORDER``, 1,917 ``ROGUE``, 127 ``LOST``,
       205 ``TAGLESS`` and 152 ``RESET`` events, and every counter matched
   * - ``system_counter_flood_drop``
     - Pass
     - 5,612 frames in 24,000 cycles, 3,200 counter reads, worst 7 cycles.
       3,903 frame drops, 483 refused copies (446 at port 0 and 37 at port
       8, of 1,709 frames sent to them) and 1,226 transmitted frames add up
       to the frames offered

Counter engine load
-------------------

The whole switch cannot drive a counter engine at the worst rate of its
source, so ``csr_counter_load`` does it in the unit testbench of ``wts_csr``
(``tb_wts_csr`` with ``+load``). Every source sends its worst pattern at
once, and the AXI4-Lite master reads the low words of one engine's counters
back to back, a new read accepted while the previous one runs, for 10,000
cycles per engine. All 42 engines take their turn, the ten FRER engines
together in one turn.

Before the load starts, runs of events to two counters of the ``DROP``, FRER
and ``MATCHING`` engines are sent while the sweep after reset holds the
FIFOs (8, 8 and 4 events). Each FIFO must hold them as 2 entries (the FRER
runs go to the ``LOST`` and ``GEN_FRAME`` engines, one entry each), and the
counters must read exactly once the sweep has ended. After the sweep an
event FIFO never merges, so these runs are the only test of the merge, and
checker fault C10 fires on them. ``csr_unit`` sends the same runs.

.. list-table::
   :header-rows: 1

   * - Input
     - Pattern
   * - ``rx_stat``
     - An event in every cycle with every flag set, ports in turn and one
       event in four on a random port, lengths up to 2,047
   * - ``tx_stat``
     - An event in every cycle, with the outcome of the engine being read
   * - ``bm_drop``
     - A copy drop on every port and a frame drop in every cycle
   * - ``psfp_stat``
     - An event in every second cycle with every flag set, filters in turn,
       one event in four on the previous filter and one in four on a random
       one
   * - ``frer_stat``
     - An event to one counter in every cycle, generation and recovery
       kinds alike
   * - ``fdb_learn_fail``, ``tas_overrun``
     - A pulse in every cycle, the overruns on the queues in turn

The frame drops and FRER events follow the cycle count in periods of 2,048
cycles. For the first 1,024 each event names the next counter of a walk over
the engine (ports first for the drops), so no two neighbours can merge. For
the next 512 each counter of the walk gets a run of 1 to 12 events. In the
last 512 the counters are random, one in eight with a short run, and for
FRER a run of up to 40 ``LOST`` events to one function now and then takes
every other cycle between the other events.

Each read must lie between the model's count ``L`` cycles (the bound of the
specification) before the read was accepted and the count at the response,
and never go back, and each read must be answered within the bound of 8
cycles, counted from the later of its address and the cycle after the
previous response. After each engine's turn its counters are compared
exactly, and at the end every counter that the model touched. The checkers
of the stores assert that no event is lost (``a_queue_room``,
``a_no_event_lost``) and that every increment taken is issued or held
(``a_increments_kept``). ``wts_csr_stat_chk`` asserts the spacing of
``psfp_stat`` and of the engine reads, and that no event FIFO holds more than
one entry once it has drained after the sweep (``a_fifo_backlog``).

With the drop and FRER engines built without their read copies, the
test loses counts in the walk of the ``DROP`` engine
(``a_no_event_lost``), as the design document predicts.

.. list-table::
   :header-rows: 1

   * - Measured
     - Result
   * - Reads of each engine
     - 1,431 in 10,000 cycles, one in 7 cycles
   * - Worst read
     - 7 cycles in every engine (bound 8)
   * - Deepest backlog
     - ``RX_RUNTS`` queue 11 of 12, ``TX_OVERRUN`` queue 42 of 96, ``DROP``
       FIFO 1 of 16, every FRER FIFO 1 of 16, ``METER_DROP`` FIFO 1 of 8
   * - Latest event left out of a read
     - 36 cycles before the read for ``TX_OVERRUN`` (bound 112), at most 6
       for the other engines (bound 16)
   * - Counters compared at the end
     - 781, all exact, and no assertion failed

Recovery record flood
---------------------

``csr_counter_load`` sends one FRER counter per cycle, so it never gives
every FRER engine an event in the same cycle. ``frer_stat_flood``
(``tb_wts_frer_stat``) does. It connects ``wts_frer_stat`` to
``wts_csr_stat`` and, once the counters are cleared, sends a recovery record
in every header slot (every second cycle), each with ``RESET``, one of the
four frame kinds, ``OUT_OF_ORDER``, ``LATENT_ERROR``, ``LATENT_RESET`` and a
``LOST`` run of 32. The generation event falls in the other cycle of the
slot for 1,000 records, then in the cycle of the record for the next 1,000,
and so on. Half of the records and generation events go to 4 hot functions
and handles, and the rest are random.

While the flood runs, the testbench reads the hot counters of one FRER
engine after the other back to back, 10,000 cycles per engine, with one
access in 4 cycles at the port of ``wts_csr_stat``. Each read must take no
longer than a read without events and must lie between the model's count 16
cycles before the read and the count at its answer. After the flood every
one of the 3,328 FRER counters is read and compared exactly with the model.
``wts_frer_stat_chk`` asserts that every record and generation event leaves
``wts_frer_stat`` unchanged in the next cycle. The engine checkers assert
that no event is lost (``a_no_event_lost``, ``a_increments_kept``) and that
no event FIFO holds more than one entry after the sweep
(``a_fifo_backlog``).

.. list-table::
   :header-rows: 1

   * - Measured
     - Result
   * - Records sent
     - 50,001, with 1,900,038 counts
   * - Reads during the flood
     - 1,250 64-bit reads of each engine in 10,000 cycles, 12,500 in all,
       each access answered in 3 cycles as without events, none outside the
       model
   * - Counters compared at the end
     - 3,328, all exact, and no assertion failed

A single engine behind a 16-record queue fails this pattern. The flood
alone, run on such a ``wts_frer_stat``, fires ``a_no_push_when_full`` of
``wts_fifo_chk`` at the 17th record.

Netlist test
------------

The synthesized netlist of the layout build is meant to run one top-level
test, ``netlist_gates``, in its own testbench ``tb_wts_netlist``
(``dv/netlist``). The whole-switch testbench ``tb_wts_system`` takes the
port and cell counts as parameters, but it cannot run on the netlist. It
reads nets inside ``wts_top`` (the cell counts, the drop events and the port
reset handshake), and its build binds the checkers of ``dv/checkers`` into
RTL modules. Neither the nets nor the modules exist in the netlist. Its
``top_cut_through`` test also needs four 10 Gb/s ports, while the layout
build has two (ports 2 and 3). ``tb_wts_netlist`` connects the switch by its
ports only and reuses the environment unchanged: the MAC client and merge
sublayer models, the AXI4-Lite master, the guard-band checker, the
reference model, the scoreboard and the tasks of the top-level test class.

.. list-table:: Steps of ``netlist_gates``
   :header-rows: 1

   * - Step
     - Frames
     - Checked
   * - Initialization
     - none
     - ``STATUS.INIT_DONE`` and the ID register
   * - Flooding
     - 64-byte broadcast from port 0, 200-byte unknown unicast from the
       last port
     - Every copy against the model
   * - Learning
     - One 64-byte broadcast from a new station on every port
     - Every copy against the model
   * - Store-and-forward
     - One unicast from every port to the next, 64 to 1,518 bytes
     - The model stores each frame, and every copy starts after its
       ingress ends
   * - Cut-through
     - 64, 300 and 1,518 bytes between the first fast port and the last
       port, with cut-through on
     - The model cuts each frame through, and the first word leaves within
       64 cycles of byte 64
   * - End
     - none
     - Statistics counters of every port against the model, buffer empty

Expected frames and counters come from the reference model, and the
scoreboard matches every egress frame, so the test fails on a lost,
unexpected or changed frame as in ``make test``. Verilator simulates in two
states, so the netlist starts from random values (``--x-initial unique``
and ``+verilator+rand+reset+2``). Unknown values are checked by the Icarus
reset run, which the implementation document describes with the netlist
targets. ``make netlist-rtl`` runs the same bench on the RTL.

The test is not part of ``make test`` or of CI. It needs the netlist, whose
synthesis alone takes about an hour, and the Verilator build of the layout
netlist was stopped at 6.5 GB, still growing, before it finished (see the
implementation document).

.. list-table:: Results
   :header-rows: 1

   * - Run
     - Result
     - Details
   * - ``netlist_rtl`` (``make netlist-rtl``), RTL at layout size
     - Pass
     - 22,659 cycles, 3,465 checks, cut-through first word at most 39
       cycles after byte 64
   * - ``netlist_gates`` (``make netlist-test``), layout netlist
     - Not run
     - The Verilator build was stopped at 6.5 GB while elaborating

Formal proofs
-------------

SymbiYosys runs six proofs at small sizes, on logic where random simulation
is least likely to reach a fault. Each proof has a harness under
``dv/formal/<unit>`` that drives the unit's own RTL from free inputs. The
harness states its properties as clocked immediate assertions, because the
Yosys front end takes no richer form. The bound checkers state every one of
them again as concurrent SVA, which Verilator runs in the unit, top-level and
system tests at the size of the build.

.. list-table::
   :header-rows: 1

   * - Proof
     - Size
     - Property
     - Concurrent SVA in Verilator
   * - ``dv/formal/bm/wts_bm_free.sby``
     - 16 cells
     - No cell is handed out while it is held, free and held cells add up to
       16 in every cycle out of reset, and ``alloc_ready`` is high whenever a
       cell is free
     - ``wts_bm_free_chk.sv`` at full size, ``a_no_duplicate``,
       ``a_conservation`` and ``a_ready_when_free``
   * - ``dv/formal/bm/wts_bm_cells.sby``
     - ``wts_bm_free`` and ``wts_bm_release``, 4 cells, 2 ports
     - Free and held cells add up to 4, a cell is freed once per allocation,
       exactly when the copies counted out of it reach its copy count, and
       no free cell is counted, walked or handed out
     - ``wts_bm_cells_chk.sv``, ``a_zero_frees``, ``a_count_bound``,
       ``a_done_held``, ``a_drop_held`` and ``a_walk_held``, with
       ``a_conservation``, ``a_no_double_free`` and ``a_free_at_zero`` of
       ``wts_bm_chk.sv``
   * - ``dv/formal/qm/wts_qm.sby``
     - ``wts_qm``, 2 ports (16 queues), 4 descriptors
     - Two descriptors enqueued in order to one queue leave it in that order,
       each once and only after every older descriptor of the queue, a grant
       hands out its head in the next cycle, and the head cache shows the
       oldest descriptor and is valid when it is due
     - ``wts_qm_order_chk.sv``, ``a_deq_in_order``, ``a_grant_hands_out``,
       ``a_head_in_order`` and ``a_head_due``
   * - ``dv/formal/frer/wts_frer_rcv.sby``
     - One function, history 4, 4-bit sequence numbers
     - Vector recovery never delivers a number twice within the history since
       the last reset, and delivers a number outside the history only as the
       new newest number, 1 to 3 ahead of the previous one
     - ``wts_frer_rcv_chk.sv``, ``a_no_duplicate``
   * - ``dv/formal/tas/wts_tas_gcl.sby``
     - 4 list entries
     - The operational bank changes only at a switchover, and the copy-back
       never overwrites an admin entry that software wrote after the last
       switchover
     - ``wts_tas_gcl_chk.sv`` at 256 entries, ``a_bank_only_at_switch`` and
       ``a_copy_keeps_writes``
   * - ``dv/formal/csr/wts_csr_evq.sby``
     - ``wts_csr_evq``, 8 entries, 5-bit merged increment, 4 counters
     - Increments taken and not yet issued never exceed 1, so the FIFO holds
       at most one entry and never loses an event. The ``shared`` task
       issues in every cycle without a read, with events at least 2 and
       reads at least 7 cycles apart, and the ``copy`` task issues in every
       cycle with an entry and takes an event in every cycle.
     - ``wts_csr_stat_chk.sv``, ``a_fifo_backlog`` on all sixteen event FIFOs,
       with ``a_filter_event_spacing`` and ``a_engine_read_spacing`` for the
       premises, and ``a_no_event_lost`` of ``wts_csr_evq_chk.sv``

Running the proofs
~~~~~~~~~~~~~~~~~~

.. code-block:: sh

   make formal
   make formal FORMAL_TIME_LIMIT=600 BUILD_DIR=build/mine

``make formal`` runs the default tasks of every ``.sby`` file under
``dv/formal`` one after the other, each with one solver, and prints every
result with its bound and wall time. It ends with the line
``N passed, N failed``. A task fails when it has no result within
``FORMAL_TIME_LIMIT`` seconds (1,800 by default), and a bounded task fails
when its file states no depth. The log and any trace of a task are written to
``$(BUILD_DIR)/formal/<unit>/<file>_<task>``.

A failed induction step shows a state that need not be reachable. To get a
trace from reset instead, you run the free list's ``bmc`` task (12 steps,
about 15 s), which ``make formal`` leaves out:

.. code-block:: sh

   cd dv/formal/bm && sby -f -d ../../../build/formal/bm/wts_bm_free_bmc wts_bm_free.sby bmc

The cell accounting and queue order files also hold a ``prove`` task with
``abc pdr``, which ``make formal`` leaves out because it does not finish. You
can start it the same way to try a longer run:

.. code-block:: sh

   cd dv/formal/qm && sby -f -d ../../../build/formal/qm/wts_qm_prove wts_qm.sby prove

Results
~~~~~~~

These times were measured with one run of ``make formal`` on the shared
8-core build machine under a load of 25 to 33, which is about twice the load
of the earlier runs. The whole target took about 19 minutes, and no task
took more than 250 s. The two tasks of ``wts_csr_evq`` were added later and
run alone with ``make formal FORMAL_SBY=dv/formal/csr/wts_csr_evq.sby``.

.. list-table::
   :header-rows: 1

   * - Task
     - Engine
     - Bound
     - Result
     - Time
   * - ``wts_csr_evq`` ``shared``
     - ``abc pdr``
     - Unbounded
     - Pass
     - 3 s
   * - ``wts_csr_evq`` ``copy``
     - ``abc pdr``
     - Unbounded
     - Pass
     - 2 s
   * - ``wts_bm_cells`` ``bmc``
     - ``abc bmc3``
     - 14 steps
     - Pass
     - 154 s
   * - ``wts_bm_cells`` ``cover``
     - ``smtbmc yices``
     - 14 steps
     - All 4 cover points reached
     - 142 s
   * - ``wts_bm_free`` ``prove``
     - ``smtbmc bitwuzla``, k-induction
     - Unbounded (induction depth 2)
     - Pass
     - 249 s
   * - ``wts_bm_free`` ``cover``
     - ``smtbmc bitwuzla``
     - 24 steps
     - All 4 cover points reached
     - 85 s
   * - ``wts_frer_rcv`` ``prove``
     - ``abc pdr``
     - Unbounded
     - Pass
     - 16 s
   * - ``wts_frer_rcv`` ``bmc``
     - ``smtbmc yices``
     - 10 steps
     - Pass
     - 71 s
   * - ``wts_qm`` ``bmc``
     - ``abc bmc3``
     - 8 steps
     - Pass
     - 136 s
   * - ``wts_qm`` ``cover``
     - ``smtbmc boolector``
     - 8 steps
     - All 3 cover points reached
     - 46 s
   * - ``wts_tas_gcl`` ``prove``
     - ``abc pdr``
     - Unbounded
     - Pass
     - 50 s
   * - ``wts_tas_gcl`` ``bmc``
     - ``smtbmc yices``
     - 30 steps
     - Pass
     - 161 s

Free list proof
~~~~~~~~~~~~~~~

The harness ``wts_bm_free_fv`` instantiates ``wts_bm_free`` with 16 cells,
and the free FIFO RAM is the flop model of ``wts_ram_1r1w``. Its caller takes a
cell only while ``alloc_ready`` is high, returns any cell that it holds and
no other, and can assert reset in any cycle. A bitmap of the held cells gives
the held count. Reset starts asserted, and no assertion is checked while it is
asserted.

The properties alone are not inductive, so the harness also asserts the
invariants below, which let induction close at depth 2. They are proved along
with the properties and constrain nothing. A FIFO slot is one of the RAM words
from the read pointer up to the write pointer, the RAM read in flight, or one
of the two prefetch registers.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Invariant
   * - ``a_one_owner``
     - Every cell is exactly one of never used (at or above
       ``free_next_new``), listed in a FIFO slot, or held
   * - ``a_distinct``
     - No cell is listed in two FIFO slots
   * - ``a_count_split``
     - The FIFO count is the number of RAM words plus the read in flight plus
       the prefetch level
   * - ``a_ram_pointers``
     - The write pointer is the read pointer plus the number of RAM words
   * - ``a_no_bubble``
     - While the RAM holds a word or a read is in flight, the prefetch level
       and the read in flight add up to 2
   * - ``a_new_bound``, ``a_level_bound``, ``a_read_room``
     - The never-used counter is at most 16, the prefetch level at most 2,
       and at most 1 while a read is in flight

The ``cover`` task shows that the harness leaves the interesting states
reachable: every cell held (step 18), a take during a RAM read (step 8), four
words in the RAM (step 13) and a reset with four cells held (step 6). As a
check of the harness, four one-line faults were put into copies of
``wts_bm_free.v`` and ``wts_fifo_ram.v``: the never-used counter advanced on
a FIFO pop, read-ahead only into an empty buffer, the prefetch shift on the
wrong level and the bypass taken while the RAM holds words. The ``bmc`` task
failed on each of them.

In simulation, ``dv/checkers/wts_bm_free_chk.sv`` is bound to
``wts_bm_free`` and checks the same properties at the size of the build. It
tracks the held cells itself and asserts the caller's rules
(``a_take_ready``, ``a_return_held``) instead of assuming them. The
top-level and system tests bind it with every other checker. The unit-level
sum of free, used and in-flight cells is ``a_conservation`` in
``wts_bm_chk.sv``, which the bm unit tests run.

Cell accounting proof
~~~~~~~~~~~~~~~~~~~~~

The harness ``wts_bm_cells_fv`` takes the free list and the release of
``wts_bm`` as one sub-assembly: ``wts_bm_free`` and ``wts_bm_release`` with
the count RAM, the finished-cell FIFO, the drop and return FIFOs and the
walker, at 2 ports and 4 cells. A proof of the whole ``wts_bm`` was not
tried, because the sub-assembly alone reaches only 14 steps in the time that
``make formal`` allows, and the whole unit adds the writer, admission,
replication and the read side. The harness plays the writer, the
admission commit, the read side and retirement, and it holds the link and
share records in two ``wts_ram_1r1w`` instances as ``wts_bm`` does. Its free
inputs are limited by the contracts between these modules, as the buffer
manager section of the interface specification states them:

- A cell is taken only while ``alloc_ready`` is high. A frame has one or two
  cells, and its link is written when its second cell is taken.
- After ``init_done`` the frame is committed. A frame with copies writes its
  copy count (1 to 15, a cut-through frame's count already holding its extra
  walk) and pool into the share record at its head cell. A frame without
  copies is returned uncounted through the return FIFO.
- A finished-cell record is sent only while ``done_ready`` is high, for a
  held cell of a committed frame, with the frame's copy count and pool and
  with 1 to as many copies as have not yet finished the cell.
- A drop job or a counted return job is sent for the head of a committed
  frame whose every cell still has a copy that has not finished it, with the
  frame's cell count. Each stream has at most one drop job until
  ``drop_job_done`` names it, and a return job is sent only while
  ``return_ready`` is high.
- Nothing is finished before ``init_done``. Reset can be asserted in any
  cycle, and it starts asserted.

The harness keeps per cell whether it is held, its copy count, the copies
sent to the release and the copies that the count stage has counted, and
checks these properties in every cycle out of reset:

.. list-table::
   :header-rows: 1

   * - Assertion
     - Property
   * - ``a_conservation``
     - Free cells (``free_count``) and held cells add up to 4
   * - ``a_alloc_free_cell``, ``a_free_held``
     - Only a free cell is handed out, and only a held cell is freed, so a
       cell is freed at most once per allocation
   * - ``a_count_bound``
     - The copies counted out of a cell never pass its copy count
   * - ``a_free_at_zero``, ``a_zero_frees``
     - A counted cell is freed exactly in the cycle its count reaches the
       copy count, which is its reference count reaching zero
   * - ``a_direct_unused``
     - A cell is freed without a count only if its frame has no copies
   * - ``a_free_unreferenced``
     - A cell is freed only when no copy has a finish of it pending
   * - ``a_count_held``, ``a_walk_held``
     - The count stage and the walker never touch a free cell

The in-flight and used split is made in ``wts_bm`` itself, from the enqueue
and commit moves, so the proof covers the sum of free and held cells, and
held cells are in flight or used. The three-way sum is ``a_conservation`` of
``wts_bm_chk.sv`` in simulation.

The ``bmc`` task is bounded at 14 steps with ``abc bmc3``. The count sweep
takes 5 of them after reset, so the release runs for 9 cycles with
records, jobs and frees of the 4 cells, which are reused within that
depth. Every step past 11 took about four times as long as the one before,
and ``abc pdr`` (the ``prove`` task, not in ``make formal``) had not closed
the proof after 25 minutes. No strengthening invariants for k-induction
have been written. The ``cover`` task reaches a free by a record of several
copies (step 9), a direct free (step 9), a freed cell handed out again
(step 10) and the walker following a link to a frame's second cell
(step 11). As a check of the harness, the bypass of the count RAM was
limited to direct records in a copy of ``wts_bm_release.v``, and the ``bmc``
task failed ``a_zero_frees`` at step 10.

In simulation, ``wts_bm_cells_chk.sv`` is bound to ``wts_bm`` in the bm
unit tests and in the top-level and system builds. It tracks the held cells
and the copies counted out of each at the count stage, and asserts
``a_count_bound``, ``a_zero_frees`` (the count reaching the copies implies
``free_valid`` for that cell in the same cycle), and ``a_done_held``,
``a_drop_held`` and ``a_walk_held`` (no free cell is finished by the read
side, dropped or walked). Checker fault ``C11`` limits the bypass as above,
and ``a_zero_frees`` fires in ``bm_multicast``.

Queue order proof
~~~~~~~~~~~~~~~~~

The harness ``wts_qm_fv`` instantiates the whole ``wts_qm`` at 2 ports, the
smallest size that elaborates, with 16 queues and 4 descriptors, so the head
cache, the link RAM, the index free list and the grant path are all in the
proof. It uses the two-descriptor argument. Two descriptor values of one
queue are chosen while reset is asserted (they are held in flops, because the
Yosys front end ignores the ``anyconst`` attribute), and each may be
enqueued at most once, the second only after the first. The harness counts
the descriptors of that queue, and when the first is enqueued it notes how
many are ahead of it. Every descriptor of the queue on ``qm_deq_valid``
while the first waits lowers that number.

The free inputs are limited by the contract of the queue manager section of
the interface specification:

- A descriptor is enqueued only while fewer than 4 are held, counting every
  descriptor seen on ``qm_deq_valid`` as free again, and its port is below
  ``NUM_PORTS``.
- A stream requests only a class whose head is valid in the same cycle. The
  specification asks for the cycle before, so the proof allows more.
- ``bm_rd_ctx_free``, ``tas_deq_drop``, ``csr_port_rst`` and the prefetch
  inputs are free in every cycle. Reset can be asserted in any cycle.

Only the queue fields, the lowest length bit and the cut-through bit of an
enqueued descriptor are free, and the other bits are tied to zero.
``wts_qm`` moves those bits without looking at them, and the free bits let
the two chosen descriptors differ from each other and from every other
descriptor. These properties are checked in every cycle out of reset:

.. list-table::
   :header-rows: 1

   * - Assertion
     - Property
   * - ``a_first_once``, ``a_second_once``
     - Each chosen descriptor leaves once, and only after it was enqueued
   * - ``a_second_after_first``
     - The second leaves only after the first
   * - ``a_first_in_turn``, ``a_first_not_skipped``
     - The first leaves exactly when every older descriptor of its queue has
       left, so none is lost or passed over
   * - ``a_grant_hands_out``
     - A grant of the queue on ``qm_deq_grant`` gives ``qm_deq_valid`` of
       that queue and stream in the next cycle
   * - ``a_head_shows_first``
     - While the first is the oldest, a valid head shows its length and
       cut-through bit
   * - ``a_head_loaded``
     - While the first is the oldest, its head is valid unless the queue
       had a grant in the last two cycles

The ``bmc`` task is bounded at 8 steps with ``abc bmc3``, which is enough
for a queue to fill (step 6) and for both chosen descriptors to leave
(step 7). Every step past 6 took about three times as long as the one
before, and ``abc pdr`` (the ``prove`` task, not in ``make formal``) had not
closed the proof after 25 minutes. The ``cover`` task reaches a flush of
the first descriptor (step 4), a full list (step 6) and the second
descriptor leaving (step 7). As a check of the harness, a fault that
forwards an enqueue into a queue whose dequeue leaves another descriptor
behind, instead of one that empties it, was put into a copy of
``wts_qm.v``, and the ``bmc`` task failed ``a_head_shows_first`` at step 6.

In simulation, ``wts_qm_order_chk.sv`` is bound to ``wts_qm`` in the egress
unit tests and in the top-level and system builds. It keeps every queue's
descriptors in enqueue order as seen on ``bm_enq`` and asserts
``a_deq_in_order`` (every ``qm_deq_valid`` carries the oldest descriptor of
its queue), ``a_grant_hands_out`` (a grant implies the dequeue of its queue
and stream in the next cycle), ``a_head_in_order`` and ``a_head_due``. Checker
fault ``C12`` puts the forwarding fault above into ``wts_qm.v``, and
``a_head_in_order`` fires in ``egress_queues`` when the wrong head reaches
the cache, before it is dequeued.

Switchover proof
~~~~~~~~~~~~~~~~

The harness ``wts_tas_gcl_fv`` instantiates ``wts_tas_gcl`` with 4 list
entries. The admin registers, the time, the steps, the table port and the
divider answers are free inputs, limited to one divider job and one table
request at a time. The close tracker is cut from the harness, so its read
requests, read addresses and closes are free inputs as well, and the proof
holds whatever the tracker reads. A record of the admin entries that the table port wrote is
cleared at every switchover that swaps the banks (``switch_now`` with
``pend_swap_q``). ``a_copy_keeps_writes`` requires that no copy-back write
(``copy_write``) lands on an entry in that record.

In simulation, ``wts_tas_gcl_chk.sv`` keeps the same record from the same
signals (``switch_now``, ``pend_swap_q``, ``tbl_serve``, ``tbl_write_q``,
``tbl_oper_q``, ``tbl_entry_q``, ``copy_write`` and ``copy_index_q``) and
asserts ``a_copy_keeps_writes`` in the same form at the full list depth.

Coverage
--------

Code coverage of the RTL is measured with Verilator's own coverage. With
``--coverage-line`` Verilator places a line point on every block of
statements and a branch point on each arm of every ``if``, ``case`` and
``?:``, and ``verilator_coverage`` reports the two as line and branch
coverage. A statement inside an arm is therefore counted by the arm's branch
point. With ``--coverage-user`` the cover properties and covergroups of the
testbench and checkers are collected as well.

Running coverage
~~~~~~~~~~~~~~~~

.. code-block:: sh

   make coverage JOBS=2 SIM_BUILD_JOBS=2
   make coverage TESTS=bm_random,bm_flush BUILD_DIR=build/cov
   make coverage-report TESTS=bm_random,bm_flush

``make coverage`` runs the selected tests with ``COVERAGE=1`` and then
merges and reports their data. It is the test step of ``make ci``, so the
tests of CI run once, in builds with coverage. You can give ``COVERAGE=1``
to any test run. It adds ``COVERAGE_FLAGS`` (``--coverage-line
--coverage-user`` by default) and ``dv/coverage/scope.vlt`` to every
simulation build, and every test writes ``coverage.dat`` into its output
folder through ``+verilator+coverage+file``. These builds go to
``BUILD_DIR/sim-coverage`` and the others to ``BUILD_DIR/sim``, so a run
with and a run without coverage do not rebuild each other's builds.
``make coverage-report`` only merges and reports the data that such a run
left in ``BUILD_DIR/test``.

The report is written to ``BUILD_DIR/coverage``.

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``rtl.dat``
     - Merged points of the RTL and the cover points, after the exclusions
   * - ``rtl.info``
     - The same in lcov format, for ``genhtml`` or an editor
   * - ``annotated/``
     - Every RTL source with the hit count of each point, where ``%`` marks a
       point that was never hit
   * - ``uncovered.txt``
     - Every point that was never hit, with its file, line, kind and the
       lines it spans

What counts
~~~~~~~~~~~

Only the points in ``rtl/`` count. ``dv/coverage/scope.vlt`` leaves the
testbench and the checkers uninstrumented, which also keeps their run time
down, but their cover points are still collected. A point is identified by
its place in the source, so a statement compiled in several builds, with
other parameters or in many instances is one point, and it is covered when
any test of any build hits it. Each folder of ``rtl/`` is reported as one
unit, and ``rtl/wts_top.v`` as ``top``.

Exclusions are listed in ``dv/coverage/exclusions.txt``, one rule per line,
as a path pattern with an optional line or line range, followed by ``#`` and
the reason. A rule on a checker's line drops the cover point there, which
is only done for a point that the design cannot reach. A rule without a reason stops the report. A rule that matches no
point is reported, because its lines have probably moved and the rule must
then be updated.

.. list-table::
   :header-rows: 1

   * - Excluded
     - Reason
   * - ``rtl/asap7/*.v``
     - Simulation models of the ASAP7 macros, which are replaced by the
       platform views and are not taped out
   * - The constant functions of ``wts_ram_1rw``
     - They choose the macro tiling during elaboration and never run in
       simulation
   * - ``c_own_dequeue_while_waiting`` of ``wts_bm_open_chk``
     - The opening of a cut-through copy ends at most 5 cycles after its
       decision and the first dequeue of a copy comes at least 7 cycles after
       it, so the present queue manager never reaches the point (review
       finding E1). The assertion of that checker stays

``make coverage`` and ``make coverage-report`` fail when the line or the
branch figure of the whole RTL or of one unit is below 90%, when a cover
point of the table below was not collected or never hit, when any collected
cover point was never hit or none exists, when a test that passed left no
data, or when a step fails. It also stops on any line that it cannot parse
in a test's data, in the summary of ``verilator_coverage``, in the
exclusions or in the rows of the table below. ``verilator_coverage`` itself
skips such lines of its input silently, so the report reads every input
once before the merge. The report reads the table below from this document,
so a cover point is added to the test plan by adding its row, and
a collected point without a row is reported.

Cover points
~~~~~~~~~~~~

Every cover point is a ``cover property`` in the bound checker of the module
that it watches, so it is collected in every build that binds that checker.
A point in a generate loop (one per port or stream) counts once, and it is
hit when any instance hits it. For that reason an arbiter's grants are
covered by a record of the requesters granted since reset and not by one
point per requester. The last column names unit tests that hit each
point. Many points are hit by the whole-switch tests as well.

.. list-table::
   :header-rows: 1

   * - Checker
     - Cover point
     - Event
     - Hit by
   * - ``wts_fifo_chk``
     - ``c_full``
     - A push fills the FIFO
     - ``bm_buffer_full``, ``common_fifo_depth1``, ``common_fifo_depth5``
   * - ``wts_fifo_chk``
     - ``c_drained``
     - A pop empties the FIFO
     - The bm and tx tests, ``common_fifo_depth1``, ``common_fifo_depth5``
   * - ``wts_fifo_ram_chk``
     - ``c_full``
     - A push fills the RAM FIFO
     - ``bm_buffer_full``, ``common_fifo_ram_depth2``,
       ``common_fifo_ram_depth7``
   * - ``wts_fifo_ram_chk``
     - ``c_drained``
     - A pop empties the RAM FIFO
     - Every bm test but ``bm_buffer_full``, the egress tests,
       ``tx_ptp_back_to_back``, ``tx_ptp_random``, the common RAM FIFO tests
   * - ``wts_rr_arb_chk``
     - ``c_every_requester_granted``
     - Every requester has been granted since reset
     - The gcl, egress and tx tests, 11 of the 14 bm tests,
       ``common_rr_arb_n5``, ``common_rr_arb_n12``
   * - ``wts_rr_arb_chk``
     - ``c_all_requesting``
     - Every requester requests in one cycle
     - ``bm_buffer_full``, ``bm_flush``, ``bm_multicast``, the gcl tests,
       ``common_rr_arb_n5``, ``common_rr_arb_n12``
   * - ``wts_bm_free_chk``
     - ``c_free_list_empty``
     - No free cell is left
     - ``bm_buffer_full``
   * - ``wts_bm_free_chk``
     - ``c_refill_after_empty``
     - A cell returns to the empty free list
     - ``bm_buffer_full``
   * - ``wts_bm_chk``
     - ``c_ct_enqueue``
     - A cut-through descriptor is enqueued
     - The ``bm_ct_*`` tests
   * - ``wts_bm_chk``
     - ``c_ct_start_before_end``
     - The first beat of a cut-through copy is read while its writer has not
       finished the frame
     - The ``bm_ct_*`` tests
   * - ``wts_bm_chk``
     - ``c_error_marker``
     - A beat is read with the error marker
     - ``bm_ct_bad``, ``bm_ct_charges``, ``bm_ct_cut``, ``bm_ct_flush``,
       ``bm_ct_mixed``
   * - ``wts_bm_chk``
     - ``c_shared_read``
     - One read of the cell RAM is taken by several read contexts
     - ``bm_ct_flush``, ``bm_ct_group``, ``bm_ct_multicast``
   * - ``wts_bm_chk``
     - ``c_ct_mark``
     - A cut-through copy below 10 Gb/s ends on the marker beat of a frame
       cut after its last stored beat
     - ``bm_ct_cut``
   * - ``wts_bm_chk``
     - ``c_held_again``
     - A prefetch parked by a reset request is held again
     - ``bm_held_again``
   * - ``wts_bm_chk``
     - ``c_held_again_ct``
     - An opened cut-through copy parked by a reset request is held again
     - ``bm_held_again``, ``bm_held_reset``
   * - ``wts_bm_chk``
     - ``c_parked_prefetch``
     - A prefetch descriptor is taken during a reset request and parked
     - ``bm_held_again``
   * - ``wts_bm_chk``
     - ``c_parked_open``
     - A cut-through copy is opened during a reset request and parked
     - ``bm_held_again``
   * - ``wts_bm_chk``
     - ``c_pf_ct``
     - A cut-through copy is prefetched while its writer stores the frame
     - ``bm_pf_ct``, ``bm_released_reset``
   * - ``wts_bm_chk``
     - ``c_pf_ct_retired``
     - A cut-through copy is prefetched after its frame has retired
     - ``bm_pf_ct``
   * - ``wts_bm_chk``
     - ``c_open_waits_prefetch``
     - An opening waits while a cut-through prefetch uses the writer lookup
     - ``bm_pf_ct``
   * - ``wts_bm_chk``
     - ``c_released_drop``
     - A released prefetch is dequeued as a drop in a port reset
     - ``bm_released_reset``
   * - ``wts_tas_gcl_chk``
     - ``c_switchover``
     - A gate list switchover swaps the banks
     - ``tas_gcl``, ``tas_gcl_full``, ``tas_gcl_seed4``
   * - ``wts_tas_gcl_chk``
     - ``c_rebase_without_swap``
     - A time step re-anchors the running list without a new list
     - ``tas_gcl``, ``tas_gcl_full``, ``tas_gcl_seed4``
   * - ``wts_tas_gcl_chk``
     - ``c_copy_back_done``
     - A copy-back ends
     - ``tas_gcl``, ``tas_gcl_full``, ``tas_gcl_seed4``
   * - ``wts_tas_gcl_chk``
     - ``c_table_waits_for_copy``
     - An admin table request waits for the copy-back
     - ``tas_gcl``, ``tas_gcl_full``, ``tas_gcl_seed4``
   * - ``wts_tas_gcl_chk``
     - ``c_step_during_list``
     - A time step comes while a list runs
     - ``tas_gcl``, ``tas_gcl_full``, ``tas_gcl_seed4``
   * - ``wts_tas_gcl_chk``
     - ``c_hold_after_step``
     - The gates are held after a step
     - ``tas_gcl``, ``tas_gcl_full``, ``tas_gcl_seed4``
   * - ``wts_tas_gcl_chk``
     - ``c_class_never_closes``
     - The scan of a new list finds a class that no entry closes
     - The gcl tests, every egress test
   * - ``wts_tas_close_chk``
     - ``c_close_announced``
     - A gate closes on a class with an announced close
     - The gcl tests, the egress tests but ``egress_express_gap``
   * - ``wts_tas_track_chk``
     - ``c_close_found``
     - A fresh report of the tracker gives a close while the class is closed
     - The gcl tests, the egress tests but ``egress_express_gap``
   * - ``wts_tas_track_chk``
     - ``c_open_after_found``
     - A fresh report of the tracker gives a close while the class is open
     - The gcl tests, the egress tests but ``egress_express_gap``
   * - ``wts_tas_track_chk``
     - ``c_barrier_wait``
     - A close is reported while the tracker waits at its barrier
     - The gcl tests but ``tas_gcl_divide``, ``egress_window_late``
   * - ``wts_pre_chk``
     - ``c_hold_request``
     - ``mac_hold_req`` is asserted on a port
     - The gcl and egress tests
   * - ``wts_tas_start_chk``
     - ``c_late``
     - An express frame at the head of its stream is past its latest start
     - ``egress_late_start``
   * - ``wts_tas_start_chk``
     - ``c_rearm``
     - A late express frame is taken again with a new latest start
     - ``egress_late_start``
   * - ``wts_tas_start_chk``
     - ``c_drop``
     - A late express frame above its operational maximum SDU is dropped
     - ``egress_window_late``
   * - ``wts_tx_chk``
     - ``c_error_marker``
     - The MAC accepts a last word with the error marker
     - Every test of the ``tx_unit`` build
   * - ``wts_tx_chk``
     - ``c_preempted_resumed``
     - An express word is accepted while a preemptable frame of the port is
       open, and that frame continues later
     - Every test of the ``tx_unit`` build
   * - ``wts_tx_chk``
     - ``c_held_discarded``
     - A held frame is discarded (``bm_pf_discard``)
     - ``tx_held``, ``tx_held_reset``
   * - ``wts_tx_chk``
     - ``c_held_reset``
     - A reset request is high on a port whose express copy is held, while
       the port is not in reset
     - Hit in the complete ``make coverage`` run; the tests that reach it
       were not singled out
   * - ``wts_tx_chk``
     - ``c_shared_read``
     - A beat goes to several streams (``bm_rd_mask``)
     - ``tx_group``, ``tx_group_ptp``, ``tx_group_full``
   * - ``wts_tx_bank_chk``
     - ``c_shared_read``
     - One beat store read serves several streams
     - ``tx_store``
   * - ``wts_tx_bank_chk``
     - ``c_shared_free``
     - A read for several streams frees its entry
     - ``tx_store``
   * - ``wts_tx_stream_chk``
     - ``c_drop_unfetched``
     - An entry that was never staged is dropped at its read grant
     - ``tx_held``
   * - ``wts_tx_stream_chk``
     - ``c_land_at_head``
     - A beat read from the store lands at the head of the queue
     - ``tx_edit``, ``tx_port_reset``, ``tx_held``
   * - ``wts_tx_stream_chk``
     - ``c_ct_start_waited``
     - A cut-through frame below 10 Gb/s starts with 3 beats after the wait
       of its speed
     - ``top_ct_latency_2g5``, ``top_ct_start_speeds``
   * - ``wts_tx_edit_chk``
     - ``c_shared_beat``
     - Several streams keep one beat in the edit pipeline
     - ``tx_group``, ``tx_group_ptp``, ``tx_group_full``
   * - ``wts_tx_edit_chk``
     - ``c_shared_record``
     - One timestamp record is written for several streams
     - ``tx_group_ptp``
   * - ``wts_frer_rcv_chk``
     - ``c_recovery_discard``
     - A recovery function discards a frame
     - ``hdr_frer_rcv``, ``hdr_frer_wrap``
   * - ``wts_frer_rcv_chk``
     - ``c_recovery_reset``
     - The reset timer of a recovery function expires
     - ``hdr_frer_rcv``, ``hdr_frer_wrap``
   * - ``wts_fdb_chk``
     - ``c_learn_fail``
     - A learn request is lost (``LEARN_FAIL``)
     - ``fdb_learn``, ``fdb_reset``
   * - ``wts_fdb_chk``
     - ``c_table_waits_for_sweep``
     - A table request waits for the fdb sweep
     - ``fdb_basic``, ``fdb_reset``
   * - ``wts_frer_chk``
     - ``c_table_waits_for_sweep``
     - A table request waits for the frer sweep
     - ``hdr_reset``
   * - ``wts_frer_stat_chk``
     - ``c_both_events``
     - A generation event and a recovery record arrive in one cycle
     - ``frer_stat_flood``
   * - ``wts_psfp_gate_chk``
     - ``c_gates_held_at_step``
     - A stream gate is held at a time step
     - ``hdr_sgate``, ``hdr_sgate_steps``, ``hdr_meter``
   * - ``wts_csr_chk``
     - ``c_table_waits_for_sweep``
     - A table command waits for its owner's sweep
     - ``csr_unit``
   * - ``wts_csr_counter_chk``
     - ``c_read_under_load``
     - A counter read comes in a cycle with a counter event
     - ``csr_unit``, ``csr_counter_load``
   * - ``wts_csr_counter_chk``
     - ``c_read_with_backlog``
     - A counter read takes a cycle in which an update was ready to issue
     - ``csr_unit``, ``csr_counter_load``
   * - ``wts_csr_evq_chk``
     - ``c_merge_tail``
     - A counter event merges into the tail of the event FIFO
     - ``csr_unit``, ``csr_counter_load``
   * - ``wts_csr_pend_chk``
     - ``c_merge_head``
     - An increment merges into the head of the pending store
     - ``csr_unit``, ``csr_counter_load``
   * - ``wts_csr_pend_chk``
     - ``c_queue_full``
     - The queue of the pending store is full
     - ``csr_unit``, ``csr_counter_load``
   * - ``wts_csr_stat_chk``
     - ``c_fifo_backlog``
     - An event FIFO of a counter engine holds its largest backlog after the
       sweep
     - ``csr_unit``, ``csr_counter_load``

No cover point needs a whole-switch test. The sweep points of
``wts_fdb_chk`` and ``wts_frer_chk`` are hit only by their unit testbenches,
because in the whole switch ``wts_csr`` holds a table command until the
owner's sweep has ended (``a_tbl_owner_ready``). ``wts_psfp_chk``,
``wts_psfp_gate_chk`` and ``wts_tas_gcl_chk`` have no sweep point, because
their unit testbenches also wait for the sweep and the point could never be
hit.

Cost
~~~~

Coverage adds about 30% to the generated C++ of the whole switch (62 MB
instead of 47 MB for ``top_full``). On a shared machine at a load of 20 to
30, the ``top_full`` build with coverage took 74 minutes of wall time and
52 minutes of CPU time with two compile jobs. Compared with a build without
coverage of nearly the same tree, a top-level test took 33.4 s instead of
31.3 s of CPU time (``top_psfp_gates``) and 7.9 to 8.6 s instead of 5.1 to
5.2 s (``top_smoke``). A unit test (``egress_queues_full``) took 40 s
instead of 31 s.

Results
~~~~~~~

The figures below come from one complete ``make coverage`` run, the test
step of ``make ci`` as ``.ci/run`` started it on a clean clone, over all 220
tests of the default selection, with eight jobs. Every test passed or failed
as a listed known issue (``system_linerate_gcl`` as an unexpected pass),
every unit and the whole RTL are above 90% of their lines and branches, 33
points were never hit, and all 51 cover points of the test plan were hit.

.. list-table::
   :header-rows: 1

   * - Unit
     - Line
     - Branch
   * - ``bm``
     - 100.0% (143 of 143)
     - 98.9% (352 of 356)
   * - ``common``
     - 100.0% (25 of 25)
     - 100.0% (50 of 50)
   * - ``csr``
     - 99.4% (171 of 172)
     - 100.0% (192 of 192)
   * - ``fdb``
     - 99.0% (95 of 96)
     - 100.0% (146 of 146)
   * - ``frer``
     - 100.0% (86 of 86)
     - 98.1% (157 of 160)
   * - ``include``
     - 100.0% (14 of 14)
     - 100.0% (0 of 0)
   * - ``pre``
     - 100.0% (4 of 4)
     - 100.0% (2 of 2)
   * - ``prs``
     - 98.2% (54 of 55)
     - 98.2% (55 of 56)
   * - ``psfp``
     - 100.0% (155 of 155)
     - 98.2% (275 of 280)
   * - ``ptp``
     - 100.0% (86 of 86)
     - 100.0% (68 of 68)
   * - ``qm``
     - 100.0% (26 of 26)
     - 100.0% (36 of 36)
   * - ``rx``
     - 97.5% (77 of 79)
     - 100.0% (196 of 196)
   * - ``tas``
     - 98.7% (381 of 386)
     - 98.7% (513 of 520)
   * - ``tx``
     - 99.5% (214 of 215)
     - 99.2% (254 of 256)
   * - All
     - 99.3% (1,531 of 1,542)
     - 99.1% (2,296 of 2,318)

The points that no test hit are listed in ``uncovered.txt`` of the report.
An earlier run that merged 48 of the whole-switch tests with the unit tests
found the whole-switch tests alone at 93.9% of the lines and 95.9% of the
branches, and the unit tests alone at 95.8% and 98.6%.

An earlier run over 115 of the tests left ``frer`` at 89.5% of its
branches, the functions of ``rtl/include`` at 57.8% of their lines and 9
cover points of the test plan unhit. The ``frer`` branches and the 9 points
belonged to unit tests that had not run in it, the hdr, gcl and egress
tests among them. The
functions of ``wts_tas_time.vh`` were a real hole. Without
``tas_gcl_divide`` all other tests together reach 71.4% of their lines,
because no test puts a change time or skip point 1 to 4 whole seconds past
the second of its reference, and the arms of ``wts_tas_ns_rest`` for those
carries never run. ``tas_gcl_divide`` uses a cycle time of 4.25 s and
extensions of 0 to 4 s to place five changes 0.5 to 4.2 s after their
request, and compares each ``CHANGE_TIME`` with the model. It then steps
the time to 20 us before the last change and checks the switchover, and it
requests one more change in the last 2 us of a second, so that the setup
time carries a second. On its own it hits every counted line of the file.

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
     - AXI4-Lite master, serving the accesses that the tests queue
   * - ``dv/top/env/wts_model_pkg.sv``
     - Reference model and scoreboard
   * - ``dv/top/env/wts_bench_pkg.sv``
     - Register, table, traffic and statistics helpers and the tshark check
   * - ``dv/top/tests/wts_top_tests_pkg.sv``
     - The tests
   * - ``dv/top/tests/wts_top_models.svh``
     - Gate control list model
   * - ``dv/top/tests/wts_top_*_tests.svh``
     - Timestamp, schedule, cut-through, counter and table race, and drop tests,
       included in the test class
   * - ``dv/top/tb_wts_top.sv``
     - Testbench top, egress monitor and watchdog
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
send runts and oversize frames. It reports a failure when ``tready`` is low
while its port is expected in operation.

Merge sublayer model
~~~~~~~~~~~~~~~~~~~~

Each port has a token bucket that adds ``R / 24.576 Gb/s`` words per cycle up
to 8 and charges one word per accepted word and 3 more per frame for the
FCS, preamble and gap. ``tready`` is only raised while a token is left, so
the model never accepts more than ``ceil(n * R / 24.576 Gb/s) + 8`` words in
any ``n`` cycles. On top of that you can set a random stall rate or block a
port. While preemption is active, express words go first and the
preemptable stream is held in mid-frame whenever the express stream is
valid or has a frame open, and while ``mac_hold_req`` is high. Without
preemption the frame on the wire finishes first. The verify status of each
port is set by the test and drives ``mac_verify_status``, and the model
takes preemption as active under the same rule as the switch. It also
counts the preemptions and the cycles with ``mac_hold_req`` high.

The model checks every word against the transmit contract. A frame that
ends with the error marker is reported in the log as it leaves.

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
cycle in which that word was accepted and their error marker, then passed to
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
pop and rewrite, R-TAG insert and strip, padding to 60 bytes). It applies
the cut-through rule, and every copy of a cut-through frame that fails at
its end is expected with the error marker. Vector and match recovery run on
good frames in the order they are offered. Stream gates are modelled in
their admin state only, and meters with zero rates, so their buckets only
drain. The model counts every per-port, per-filter, generation and recovery
counter.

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

The receive model can place the word with byte 64 of a stream's next frame in
a given cycle, which the aligned cut-through tests use on all twelve express
streams at once.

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

The tests share one Verilator build and are registered in
``dv/top/tests.mk``. Each run ends with the line ``N passed, N failed``.

.. code-block:: sh

   make test TESTS=top_smoke
   make test TESTS=top_pcap_edits,top_rtag BUILD_DIR=build/verif

``+test`` picks the test, ``+seed`` its random seed, ``+max_cycles`` the
watchdog limit and ``+frames`` the frames per port of ``top_random_mixed``
and ``top_preemption``. ``+trace_port=N`` logs the reset handshake, read
context and dequeues of port ``N`` from the nets of ``wts_top``, which is
meant for debugging only. Every test writes all egress frames to
``egress.pcap`` in its output folder.

The full switch simulates at about 5,000 cycles per second, so most tests
take 5 to 25 seconds. ``top_buffer_full`` fills the whole buffer and takes
about 45 seconds. ``top_aging`` needs two aging periods of 1 ms
(768,000 cycles) and takes about two and a half minutes.
The pcap tests need tshark and scapy on the path, which ``.ci/run``
installs. To rewrite the input pcaps, you run
``python3 dv/scripts/gen_pcaps.py``. ``top_pcap_edits`` regenerates them in
its output folder and fails when they differ from the committed files.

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
       refusal, and at least one is ``BUFFER_FULL``
     - ``BUFFER_FULL``
   * - ``top_repl_full``
     - Six minimum broadcasts from every port, the first ones aligned, every
       frame delivered to all ports or dropped with ``REPL_FULL``
     - ``REPL_FULL``
   * - ``top_port_down``
     - Frames on a port with ``RX_EN`` clear dropped with ``PORT_DOWN`` while
       ``tready`` stays high, a frame in flight when ``RX_EN`` clears still
       forwarded
     - ``PORT_DOWN``

Tests not written yet
---------------------

These tests are planned for the top level and do not exist yet. Several wait
for units or features that the unit sections list as not built.

.. list-table::
   :header-rows: 1

   * - Planned test
     - What it will check
     - Covers
   * - Express latency during preemption
     - Class 7 opening on all ports at once during preemptable frames
     - Review case 1, express target
   * - Scheduled traffic and pools
     - Scheduled traffic against bulk broadcast behind closed gates, split
       frames holding cells on two ports
     - Review cases 3 and 4, cell conservation
   * - Receive preemption
     - Express frames arriving inside a preemptable frame on the same port
     - Receive staging
   * - Stream gate lists and meter rates
     - Gate control lists of the stream gates with their change times, meter
       refresh with non-zero rates, coupling and color awareness
     - Stream gates and meters
   * - Layout build
     - The same tests with 4 ports and 1,024 cells
     - Both shipped builds

System targets
--------------

The system tests check the switch-level targets and the review cases that
need the whole switch: line rate, cell conservation, resets in mid-traffic
and buffer exhaustion. They run in their own testbench top
(``tb_wts_system``), which instantiates the same MAC client models, merge
sublayer models, AXI4-Lite master, reference model and bench as the
top-level tests, and adds the pieces below. The tests also read internal
nets of ``wts_top`` by hierarchical reference (``bm_free_count``,
``bm_used_count``, ``bm_inflight_count``, ``bm_drop``, ``csr_port_rst``),
but never a unit's own signals.

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``dv/top/system/tb_wts_system.sv``
     - Testbench top, egress monitor, cell and drop monitors, the management
       probe, progress and watchdog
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
cycle while the master is busy on the other channel.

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

Running the tests
~~~~~~~~~~~~~~~~~

The system tests share one build and run in ``make test``.

.. code-block:: sh

   make test TESTS=system_linerate,system_cells
   make linerate
   make linerate LINERATE_CYCLES=1000000

``make linerate`` runs both line-rate tests and prints their figures. The
traffic phase lasts 200,000 cycles, which keeps each run near a minute of
wall time. ``LINERATE_CYCLES`` sets a longer phase. Each test takes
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
first 5,000 cycles. The merge sublayer model charges the last word of a frame
as a whole word, so it accepts about 1.6% less than the line rate for this
mix. The MAC busy column shows the egress as that model charges it, and a
value near 100% means the switch kept the MAC busy. For the same reason the
queues grow slowly during the run, and they set most of the latency. With
preemption the growth falls on the preemptable classes, which strict
priority serves last. The latency runs from the last ingress word of a frame
to its first egress word.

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

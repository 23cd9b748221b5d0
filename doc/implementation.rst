Implementation
==============

The switch is synthesized with the OpenROAD flow scripts for the ASAP7 PDK.
Everything runs in the core clock ``clk`` at 384 MHz, a period of 2,604 ps.
Synthesis maps to the slow corner (WC, 0.63 V, 100 C), and every figure
below is timed at that corner before placement. RAM wrappers larger than
4,096 bits are built from the platform's ``fakeram7`` and
``fakeregfile_128x64`` macros, as described in the common library section.

Running synthesis
-----------------

You need the flow scripts in ``$FLOW_HOME`` (``/opt/orfs/flow`` by default)
and ``yosys``, ``sta`` and ``openroad`` on the ``PATH``. Run the targets from
the repository root.

.. list-table:: Synthesis targets
   :header-rows: 1

   * - Target
     - Design
     - Parameters
     - Work folder
   * - ``make synth``
     - ``wts_top``
     - ``rtl/wts_full.f``
     - ``build/syn/full``
   * - ``make synth-units``
     - every unit on its own
     - ``rtl/wts_layout.f``
     - ``build/syn/UNIT``
   * - ``make synth-UNIT``
     - ``wts_UNIT``
     - ``rtl/wts_layout.f``
     - ``build/syn/UNIT``
   * - ``make flops-UNIT``
     - flop bits of every module instance of ``wts_UNIT``
     - ``rtl/wts_layout.f``
     - ``build/syn/UNIT``

A unit is read from ``rtl/common``, its own folder and the include folder.
``wts_rx`` and ``wts_tx`` also read ``rtl/ptp/wts_ptp_time_add.v``. A unit
takes those layout parameters that it declares and ignores the others. The
simulation models in ``rtl/asap7`` are never read, because the flow takes
the macros from their Liberty files as black boxes.

``make synth`` maps the full design hierarchically, because a flat run of
it passed 7.9 GB in technology mapping. The target sets
``SYNTH_HIERARCHICAL=1``, so every module of at least ``SYN_KEEP_SIZE`` gate
equivalents (1,000 by default, the platform's value) is mapped as a netlist
of its own and smaller modules are flattened into their parents. The slang
front end elaborates one copy of a module per instance, so the flow would
still map the 24 receive and 24 transmit stream front ends one by one. To
avoid this, ``syn/share.tcl`` runs during elaboration
(``SYNTH_CANONICALIZE_TCL``) and points every instance of the modules listed
in ``syn/share_list.tcl`` at one copy, which is then mapped once:

- ``wts_rx_stream``, ``wts_rx_stamp`` and ``wts_ptp_time_add``
- ``wts_tx_stream``
- ``wts_tas_sel``, ``wts_tas_guard`` and ``wts_tas_cbs``

A module may be listed only if it declares no parameter, because only then
are all its copies equal. The script stops the flow when a listed module
declares one, and ``make share-check``, which ``make elab`` runs, makes the
same check on the sources. The script also compares the cell statistics of
every copy, cell types included, with those of the first one and maps a copy
that differs on its own. The netlist keeps the hierarchy, and both timing
steps read it whole, so a path from one unit into another is timed like a
path inside a unit.

``make synth-units`` runs as many units at once as make has jobs, so use
``make -j2 synth-units`` on a shared machine. The largest units (``wts_rx``
and ``wts_tx``) take about 16 minutes each and up to 1.5 GB. Each design
runs the flow's ``synth`` step and is then timed twice:

#. ``sta`` times the netlist as Yosys wrote it (``synth-*`` reports).
#. ``openroad`` buffers the high-fanout nets with
   ``repair_design -pre_placement`` and times the result (``buffered-*``
   reports).

The second figure is needed because ABC cannot see the loads of macro pins,
so a net that drives the address of 56 macros leaves synthesis on one small
gate. The resizer buffers such nets after placement anyway. A path that
fails only in the first figure therefore needs no RTL change, while a path
that fails in the second one does.

.. list-table:: Reports in each work folder
   :header-rows: 1

   * - File
     - Contents
   * - ``synth.txt``, ``buffered.txt``
     - Cells, flops, macros, worst slack and total negative slack (ps)
   * - ``synth-paths.rpt``, ``buffered-paths.rpt``
     - Worst path into each of the five worst registers or RAMs
   * - ``synth-endpoints.rpt``, ``buffered-endpoints.rpt``
     - Slack of the 500 worst endpoints
   * - ``flow.log``, ``logs/``, ``reports/``
     - Flow output, with the Yosys cell statistics in ``synth_stat.txt``
   * - ``results/asap7/DESIGN/base/1_2_yosys.v``
     - Netlist

Flow settings
-------------

``syn/config.mk`` is the only flow configuration. The per-unit targets
override its design name, sources and parameters on the command line, and
``make synth`` adds the hierarchical settings described above.

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
     - Reason
   * - ``SYNTH_HDL_FRONTEND``
     - ``slang``
     - Reads the RTL with the same front end as lint and elaboration
   * - ``SYNTH_ARGS``
     - ``-noabc``
     - Skips the quick ABC pass inside ``synth``, which gave longer adder
       paths (see below)
   * - ``ADDER_MAP_FILE``
     - empty
     - Leaves adders to the flow's Kogge-Stone mapping rather than to
       full-adder cells
   * - ``CORNER``, ``CORNERS``
     - ``WC``, ``WC BC``
     - Maps and times at the slow corner, and gives layout both corners
   * - ``WC_LIB_FILES``, ``BC_LIB_FILES``
     - NLDM cell libraries and ``ADDITIONAL_LIBS``
     - Adds the macro libraries to each corner
   * - ``ADDITIONAL_LEFS``, ``ADDITIONAL_LIBS``
     - Every macro that the RAM wrappers can choose
     - The choice depends on the parameters
   * - ``VERILOG_DEFINES``
     - ``-DWTS_ASAP7_MACROS``
     - Maps large RAMs to macros
   * - ``MACRO_PLACE_HALO``
     - ``2 2``
     - The platform default of 10 um is wider than the smallest macros
   * - ``GDS_ALLOW_EMPTY``
     - ``fake.*``
     - The macros have no layout

On the layout build of ``wts_ptp`` the ``-noabc`` setting gave 1,397 ps of
worst slack with 14,633 cells, against 1,232 ps with 14,265 cells without
it. Both netlists are fully mapped, so either figure is a real timing.

Constraints
-----------

``syn/constraint.sdc`` constrains every design, whole or unit, in the same
way. The port budgets assume that a neighbouring unit drives or captures each
port through a fifth of the cycle.

.. list-table::
   :header-rows: 1

   * - Constraint
     - Value
   * - Clock ``core_clock`` on ``clk``
     - 2,604 ps
   * - Input delay, maximum
     - 520.8 ps (20 % of the period)
   * - Input delay, minimum
     - 130.2 ps (5 % of the period)
   * - Output delay, maximum
     - 520.8 ps (20 % of the period)
   * - Output delay, minimum
     - 0 ps
   * - ``rst_n``
     - False path

The reset is a false path because it reaches every flop without buffers
until placement builds its tree. Note that the false path also hides the
recovery and removal checks, so layout must drop it once the reset tree is
built.

Results
-------

The table gives the figures at the slow corner before placement. Slack is in
picoseconds, and the buffered figure is the one that decides whether the RTL
must change.

.. list-table::
   :header-rows: 1

   * - Design
     - Measured by
     - Cells
     - Flops
     - Macros
     - Worst slack
     - Worst slack, buffered
   * - ``wts_rx``
     - ``make synth-units``
     - 307,478
     - 59,771
     - 0
     - 1,077
     - 927
   * - ``wts_ptp``
     - ``make synth-units``
     - 14,687
     - 3,644
     - 0
     - 1,423
     - 1,347
   * - ``wts_prs``
     - ``make synth-units``
     - 11,756
     - 3,253
     - 112
     - -1,208
     - 1,335
   * - ``wts_psfp``
     - ``make synth-psfp``
     - 94,449
     - 11,536
     - 93
     - 295
     - 420
   * - ``wts_frer``
     - ``make synth-frer``
     - 15,129
     - 4,155
     - 24
     - 1,064
     - 1,389
   * - ``wts_qm``
     - ``make synth-qm``
     - 24,197
     - 2,304
     - 16
     - 1,100
     - 1,033
   * - ``wts_tas``
     - ``make synth-tas``
     - 243,010
     - 27,121
     - 64
     - 392
     - 200
   * - ``wts_pre``
     - ``make synth-units``
     - 133
     - 40
     - 0
     - 1,974
     - 1,972
   * - ``wts_tx``
     - ``make synth-tx``
     - 184,157
     - 20,300
     - 16
     - 729
     - 760
   * - ``wts_csr``
     - ``make synth-csr``
     - 139,474
     - 22,778
     - 94
     - 801
     - 1,403
   * - ``wts_fdb``
     - ``make synth-units``
     - 20,586
     - 2,694
     - 10
     - 1,095
     - 899
   * - ``wts_bm``
     - ``make synth-bm``
     - 103,272
     - 10,541
     - 216
     - -4,167
     - 482
   * - ``wts_top``
     - ``make synth``
     - 2,621,847
     - 268,821
     - 2,635
     - -50,682
     - 225

Every unit meets 2,604 ps at layout
size once its high-fanout nets are buffered. Before buffering, ``wts_prs`` and ``wts_bm`` fail
only on nets into macro pins, such as the write enable and address of the
stream identification table in ``wts_prs``, which reach 112 and 56 macros.
The layout build carried 697 macros in all before the read copies of
``wts_csr`` were removed, which saved 81. The read copies of the drop and
FRER engines and the denser FRER counters add 13 of them back (``make
synth-csr``), and ``wts_bm`` and ``wts_prs`` hold
more than 100 each. ``wts_tas`` maps 27,121 flops on the present RTL,
against 25,133 before the window limits of the operational maximum SDU and
47,514 when its times were full schedule times. Its worst buffered paths run
from ``csr_class_max_sdu`` into ``push_slack_q`` of the start control (200.3
ps), and the selection follows with 448.2 ps.

Each counter engine of ``wts_csr`` keeps its counters in one RAM, and the
drop and FRER engines keep a second one that serves management reads. At
layout size its 94 macros are ``fakeregfile_128x64``: 40 for the per-filter
counters, 26 for the recovery and generation counters and 26 for their
copy, and one for the drop counters and one for their copy. The per-port,
queue drop, overrun and learning counters (7,232 bits) stay in flops. An
earlier build had a read copy in every engine, and against it ``make
synth-csr`` counted 81 fewer macros and 1,214 more flops: the 2,048 counter
bits of ``TX_OVERRUN`` and its engine were added, and the read registers of
the copies (64 flops in each of 17 small engines) were gone. In the full
build those copies held 695,360 bits.
The pending stores of the small engines, which keep a merged count per
counter so that no event is lost under back-to-back reads, raised ``make
synth-csr`` from 104,748 cells and 17,625 flops to 116,176 cells and 19,028
flops, with the same 81 macros, and the worst buffered slack went from 1,553
to 1,357 ps. The read copies of the drop and FRER engines and the recovery
counters stored kind by kind (3,328 counters in place of 5,120) then gave
117,166 cells, 19,011 flops and 94 macros, with 1,443 ps of buffered slack,
with a single FRER engine. Ten FRER engines, one per kind, each taking whole
recovery records, give 139,474 cells, 22,778 flops and the same 94 macros,
with 1,403 ps of buffered slack.

Flops of wts_rx
~~~~~~~~~~~~~~~

The budget of ``wts_rx`` is 50,000 flops at full size (12 ports, 24
streams). The full-size count comes from Yosys alone, because the flow's
synthesis of the full-size unit takes longer than a run on a shared machine
allows. Run it from the repository root with::

    TMPDIR=/tmp yosys -s syn/rx_flops.ys

The script reads the unit through ``read_slang`` with the flow's defines and
the full build's parameters, runs ``synth -noabc`` with the hierarchy kept and
reports ``stat`` (about 10 to 25 minutes and 1.6 to 1.8 GB on a loaded
machine). ABC does not change the flops, but the kept hierarchy stops the
merging of equal flops across streams, so this count is a little higher than a
flattened one. The table gives the count of the present RTL by module. The
staging is in the beat and header RAMs, and the timestamps in the time ring
and the timestamp RAM (25 ``fakeregfile_128x64`` macros in all).

.. list-table::
   :header-rows: 1

   * - Module (``syn/rx_flops.ys``, 24 streams)
     - Per instance
     - Full size
   * - ``wts_rx_stream``: holding entries, input and packing word, CRC, end
       pipeline, end entries, timestamp request, pointers
     - 1,712
     - 41,088
   * - ``wts_fifo``: statistics records
     - 154
     - 3,696
   * - ``wts_rx_stamp`` and ``wts_ptp_time_add``: the shared timestamp
       pipeline
     - 761
     - 761
   * - ``wts_rx_arb``, ``wts_rx_write``, their arbiters and the RAM wrappers
     - 1,489
     - 1,489
   * - ``wts_rx``: port controls, time ring pointers, timestamp launch and
       delay registers
     - 1,132
     - 1,132
   * - Total
     -
     - 48,166

The budget is met with 1,834 flops to spare. The first RTL with the staging
RAMs held 80,041 flops. Three changes removed 31,875 of them:

- The 24 per-stream timestamp pipelines (761 flops each) became one shared
  pipeline, fed from the time ring, as the design document describes.
- The two kept timestamps of each stream (352 flops) moved into the
  timestamp RAM, and the header token reads them from there, which also
  removed the 176-bit timestamp holding register of the header arbiter.
- The three holding entries of each stream are kept in one vector, because
  Yosys mapped them as an array of four words (1,056 flops) and now maps
  three (792 flops).

In each stream the holding entries are now the largest group, followed by the
packing word (256 bits) and the end pipeline.

Flops of wts_tas
~~~~~~~~~~~~~~~~

The budget of ``wts_tas`` is 7,000 flops a port (28,000 at layout size and
84,000 at full size). ``make flops-tas`` counts the flop bits of every module
instance after Yosys has inferred the registers and before mapping, so it
also counts flops that synthesis later removes as unused, and it leaves out
the list RAMs. The table gives the count of one port at layout size, with the
shared parts (registers, divider, the divider's arbiter and the lead time
registers of ``wts_tas``) divided by the four ports. The first column is the
count before the times of the sequencer became offsets (see the schedule
offsets in the design document), when every time in the generators, the
tracker and the guard band was a full schedule time of 78 bits. The second
is the count with offsets but before the window limits of the operational
maximum SDU, and the third that of the present RTL.

.. list-table::
   :header-rows: 1

   * - Part
     - Full times
     - Offsets
     - Present
   * - Close tracker (``wts_tas_track``)
     - 4,230
     - 1,581
     - 1,581
   * - Event generator (``wts_tas_gen``)
     - 1,307
     - 541
     - 415
   * - Hold and release runs (``wts_tas_hold`` with two ``wts_tas_gen``)
     - 2,833
     - 1,155
     - 831
   * - Gate list control (``wts_tas_gcl``, with ``wts_tas_offset``)
     - 836
     - 995
     - 1,073
   * - Start control (``wts_tas_start``)
     - 719
     - 719
     - 725
   * - Guard band (``wts_tas_guard``)
     - 631
     - 519
     - 519
   * - Credit-based shapers (``wts_tas_cbs``)
     - 380
     - 380
     - 380
   * - Scan of a new list (``wts_tas_scan``)
     - 146
     - 146
     - 495
   * - Window limit (``wts_tas_sdu``)
     - 0
     - 0
     - 88
   * - Selector (``wts_tas_sel``) and the tracker's arbiter
     - 87
     - 87
     - 87
   * - Shared parts, a quarter of 2,538, 2,472 and 2,402
     - 635
     - 618
     - 601
   * - Total
     - 11,804
     - 6,741
     - 6,795

``make flops-tas`` counts 27,178 flops at layout size, 6,795 a port, so
``wts_tas`` meets its budget. The window limits had raised the count to
29,540 (7,385 a port). The following changes brought it down without
narrowing a time or changing a gate event:

- Each of the three generators of a port builds only the outputs that it
  serves. The event generator keeps the gates and the coming event and no
  hold or release action, the hold run keeps only its set-hold actions and
  the release run only its set-release actions. This takes 86 flops off
  the event generator and 122 off each run. Most of these flops drove
  outputs that no instance reads, so the flat synthesis of ``make
  synth-tas`` removes them anyway, but the count before mapping kept them.
- A generator no longer copies the length and cycle time of its list. Once
  it has taken the change it reads those of the pending list, and before
  that those of the operational list, from ``wts_tas_gcl``. Both stay
  unchanged until the next ``CONFIG_CHANGE`` is accepted, which happens only
  after the switchover. This takes 40 flops off each generator.
- The scan reads the length and bank of the pending list from the gate list
  control and counts the time left in the cycle down instead of keeping the
  cycle time and an offset.
- Windows saturate at 32,767 ns (15 bits). From 16,751 ns on every window
  gives the largest limit of 2,047 bytes at every speed, so no limit changes.
- The gate list control writes the table word that ``wts_tas_regs`` holds
  for the whole request instead of a copy of its own, and ``wts_tas_regs``
  keeps the 42 bits of a list word read instead of the whole 128-bit entry.

The scan still holds three windows per class (a running, a first and a best
window, 360 flops a port). Keeping only one would need a second pass over
the list for the window across the cycle end, which would delay
``STATUS.CHANGE_KNOWN``.

The count of the bytes that the express MAC holds was added beside these
changes. Measured on a tree without the reductions, it adds 104 flops a port
(29,540 against 29,956 flops at layout size): 34 in ``wts_tas_wire``, 61 in
the start control for the bytes ahead of the oldest express frame and their
line time, and 10 for the shared advance of the distributed time. With both,
``make flops-tas`` counts 27,594 flops at layout size, 6,899 a port, within
the budget of 7,000.

Before the window limits ``make flops-tas`` counted 26,964 flops of
``wts_tas`` in all at layout size, against 47,214 before the offsets. Most of
the saving comes from the widths: a walk position or an end is 36 bits
instead of 78, a held close 18 bits with a flag, and a report to the guard
band 20 bits. The lookahead slots keep no cycle end and the generators no
separate sums, and the nine tracker contexts share the length and cycle time
of their list. The conversion of the change and skip times and its offsets
add 159 flops to each gate list control.

``wts_psfp`` holds the next event of each of its 64 stream gates in 33 bits
(an offset from the last boundary of 8 s) and a far flag, instead of a full
schedule time of 78 bits. ``make flops-psfp`` counts 6,274 flops in
``wts_psfp_gate`` against 8,974 before, and 11,784 in ``wts_psfp`` against
14,484. ``make synth-psfp`` maps 11,536 flops, and the compare of the 64
events into ``u_gate.fire_q`` has 561 ps of buffered slack.

Flops of wts_tx
~~~~~~~~~~~~~~~

The budget of ``wts_tx`` is 50,000 flops at full size (12 ports, 24 streams).
``syn/tx_flops.ys`` reads the unit through ``read_slang`` with the full
build's parameters and the macro define, infers its registers (``proc``,
``opt -fast``, ``memory``) and reports them by module with ``stat -width``,
as ``make flops-UNIT`` does at layout size. The flop bits are the widths of
the ``$dff`` cells summed over every module but the summary of the design
hierarchy. You run it from the repository root:

.. code-block:: sh

   TMPDIR=/tmp yosys -q -l build/tx_flops.log -s syn/tx_flops.ys
   awk '/^=== / { m = ($2 == "design") ? "" : $2 }
        m != "" && $2 ~ /^\$_?(s?dff|adff|dlatch|aldff)[a-z]*_[0-9]+$/ {
          n = split($2, w, "_"); s += $1 * w[n] }
        END { print s }' build/tx_flops.log

It counts 48,633 flops, so the unit meets its budget. The same count gave
48,501 before the delayed release of the beat store, 64,364 when the output
beats first moved into the beat store and the timestamp records, strobe
captures and constants of the one-step correction were still kept per
stream, and 119,886 with the output FIFOs in flops. The
RAMs of the beat store, the record store and the time history are macros at
full size and are not counted. The two-step FIFO (16 entries of 225 bits)
stays below the 4,096 bits from which ``wts_ram_1r1w`` uses macros, so its
model is counted.

.. list-table::
   :header-rows: 1

   * - Part
     - Per stream
     - Full size
   * - Beat stages, two entries of 269 bits
     - 538
     - 12,912
   * - Queue slots, 12 of 14 bits (address, bank, first, last, credits)
     - 168
     - 4,032
   * - One-step correction pipeline, frozen value included
     - 178
     - 4,272
   * - Output word register
     - 80
     - 1,920
   * - Loaded one-step record (constant part, field position) and patch
       position
     - 77
     - 1,848
   * - Record pointers, 4 of 8 bits
     - 32
     - 768
   * - Strobe capture (cycle number, offset, record pointer)
     - 20
     - 480
   * - Queue, gearbox and record control, credit, length and discard
       counters
     - 85
     - 2,040
   * - Statistics queue, 4 records and pointers
     - 59
     - 1,416
   * - Edit pipeline: carry bank, 24 streams of 240 bits
     -
     - 5,760
   * - Edit pipeline: stage registers and frame state
     -
     - 1,757
   * - Beat store: free maps, allocation choices and reader counts of two
       banks of 291 entries, six read arbiters, release registers
     -
     - 4,340
   * - Record store: free map and reader counts of 120 records, arbiter
     -
     - 744
   * - Two-step FIFO model, its read registers and pointers
     -
     - 4,296
   * - Timestamp unit: egress time pipeline, report delay, arbiter
     -
     - 1,663
   * - Residence lead delay, cycle number, statistics output and the rest
     -
     - 385
   * - Total
     -
     - 48,633

The synthesis table above gives ``wts_tx`` at layout size with the
per-port reset actions timed from the request's rise and the start rule of
the lower port speeds. Its worst buffered path runs from a macro of the beat
store into the credit count of a stream. The full-size figures below were
measured before those two changes. You time the unit at full size in a work folder of
its own by overriding its parameters on the command line, while the target
itself keeps the layout parameters::

   nice make synth-tx SYN_DIR=build/syn_full \
     'syn_params=NUM_PORTS 12 NUM_CELLS 8192 FAST_PORT_BASE 8'

Yosys took 26 minutes with a peak of 2.2 GB. The results are given below.

.. list-table::
   :header-rows: 1

   * - Design
     - Measured by
     - Cells
     - Flops
     - Macros
     - Worst slack
     - Worst slack, buffered
   * - ``wts_tx``, full size
     - ``make synth-tx`` with the parameters of ``rtl/wts_full.f``
     - 516,082
     - 47,962
     - 96
     - 282.6
     - 605.5

The total negative slack is 0 before and after buffering (584,274 cells
buffered). The worst buffered path runs from a stream's ``fifo_rd_ptr`` to
the output ``tx_frame_start``. The read registers of the beat store banks
(``release_count``) have 703.7 ps of buffered slack, and the reader counts
and free maps of the banks are not among the 500 worst endpoints, which all
have at least 734.9 ps. Before the release moved one cycle after the read
grant, ``make synth`` failed on these endpoints by 184.0 ps (TNS -168,028 ps).

The beat store takes two banks of 291 entries of 269 bits, each kept
in 3 copies for its read ports (15 ``fakeregfile_128x64`` macros a copy, 90
in all). The record store (120 records of 178 bits) and the time history of
``wts_tx_ts`` (32 entries of 152 bits) take 3 macros each. At layout size a
bank has one copy of 97 entries (5 macros).

The buffered paths with the least margin are listed below. They are timed
without wires, so placement will take part of the margin.

.. list-table::
   :header-rows: 1

   * - Unit
     - Start
     - End
     - Slack (ps)
   * - ``wts_tas``
     - ``csr_class_max_sdu`` (input)
     - ``g_port[*].u_start.push_slack_q``
     - 196
   * - ``wts_psfp``
     - ``u_meter.u_meters`` read row
     - ``u_meter.word_p2``
     - 420
   * - ``wts_bm``
     - ``qm_deq_valid`` (input)
     - ``u_read.ctx_ended``
     - 544
   * - ``wts_rx``
     - ``g_stream[*].u_stream.frm_active``
     - ``g_stream[*].u_stream.bq_count``
     - 927

Full design
~~~~~~~~~~~

``make synth`` takes the full design through Yosys in 75 to 115 minutes
with a peak of 4.9 GB. Writing the flow's database then needs 7 GB, the
``sta`` step 10 GB and the buffering step 13 GB, so run the target alone on
a shared machine. No array of the
design exceeds the flow's memory limit of 4,096 bits
(``SYNTH_MEMORY_MAX_BITS``). The edit stage of ``wts_tx`` keeps the carry of
each of its 24 streams in a flop bank with a registered read for this
reason, because as an array of 6,144 bits it was inferred as a memory.

The figures below were measured on the present RTL. Yosys took 70 minutes
with a peak of 7.4 GB. The netlist holds 2,621,847 cells, 268,821 flops
(budget 320,000) and 2,635 macros. Before buffering the worst slack is
-50,682 ps, on nets of more than 1,000 loads that are not yet buffered.

Buffering brings the design to 3,045,096 cells. The worst slack is then
224.7 ps and the total negative slack 0, so the full build meets the clock
before placement. The worst path runs from the read row of the copy RAM of
the replication FIFOs of ``wts_bm`` (``u_bm.u_repl``) into the queue cell
counts of its admission stage (``u_bm.u_admit``).

The flops of each unit, summed over its modules from the statistics of
the run before the latest change of ``wts_bm`` and ``wts_tas`` (268,773 flops
in all, ``build/syn/full/reports/asap7/wts_top/base/synth_stat.txt``), are
78,965 in ``wts_tas`` (budget 84,000), 48,276 in ``wts_tx`` and 48,166 in
``wts_rx`` (budget 50,000 each), 42,393 in ``wts_csr``, 12,260 in
``wts_psfp``, 6,991 in ``wts_qm``, 4,247 in ``wts_frer``, 3,644 in
``wts_ptp``, 3,421 in ``wts_prs`` and 2,811 in ``wts_fdb``. The other 17,599
are those of ``wts_bm`` and ``wts_pre``, whose modules are placed directly
under the top.

The last full-size figure before the output beat store, measured on the RTL
before the close tracker of ``wts_tas``, was 3,526,227 cells, 500,001 flops
and 2,581 macros, with 191.4 ps of worst slack after buffering on the
admission stage of ``wts_bm``.

The admission stage of ``wts_bm`` failed by 95 ps at the first full-size
run and by 10.8 ps at the second, on the path into the used count. The move
of cells from in flight to used now comes one cycle after the enqueue or
commit, from a register, so the counter adders are off that path.

The check pass of the hierarchical synthesis failed an internal Yosys
assertion (``rtlil.cc:88``) at full size and at 2 ports, while the layout
build passed. The flow runs the coarse synthesis script twice, and the FSM
pass extracted ``copy_current`` of ``wts_psfp_gate`` both times. The first
extraction kept the old register, whose output
``$fsm$oldstate\copy_current`` still feeds the multiplexer of
``copy_gate``. The second one removed that wire from the module while the
register and the multiplexer still used it, and the check pass then failed
on the name of the removed wire. ``syn/share.tcl`` therefore sets
``fsm_encoding`` to ``none`` on ``copy_current``, which holds a gate index
and not a state, so the register is mapped as written.

With this setting the 2-port build (``NUM_PORTS 2 NUM_CELLS 512
FAST_PORT_BASE 0``) passes the flow's synthesis step, in 31 minutes of Yosys
with a peak of 1.7 GB and 756,591 cells, the layout build in 40 minutes
with a peak of 2.3 GB and 1,141,911 cells, and the full build as given
above.

Two modules stay off the shared netlist list (``wts_tas_start``,
``wts_tas_track``), because pointing the copies of ``wts_tas_start`` at one
netlist made the same check pass fail on an earlier RTL. That failure has
not been traced, so it is not known whether it had the same cause.

Layout
------

``make pnr`` takes each unit through the OpenROAD flow on ASAP7, from the
floorplan to the final report, with the same ``syn/config.mk`` and
``syn/constraint.sdc`` as synthesis. The switch is not laid out in one
piece. Its layout build (4 ports, 1,024 cells) is far beyond the 40,000
cells that the flow routes in a few hours on one machine, and the receive
and transmit units alone exceed that size, so every unit is laid out on its
own. ``make pnr-UNIT`` runs one unit in ``build/pnr/UNIT``. A unit takes the
layout parameters unless ``syn/pnr.mk`` gives it a reduced size of its own
parameters.

.. list-table:: Unit sizes for layout
   :header-rows: 1

   * - Unit
     - Parameters
     - Core utilization
   * - ``wts_bm``
     - 2 ports, 512 cells (reduced)
     - 20 %
   * - ``wts_tx``
     - 1 port (reduced)
     - 40 %
   * - ``wts_prs``, ``wts_csr``
     - layout parameters
     - 25 %
   * - every other unit
     - layout parameters
     - 40 %

The flow runs at both corners (``CORNERS = WC BC``) and repairs setup and
hold time at both. After the flow, ``syn/pnr_report.tcl`` reads the final
database with the extracted parasitics and writes ``build/pnr/UNIT/pnr.txt``
with the cells, macros, area, utilization, unrouted nets and the worst setup
and hold slack of each corner. ``scripts/pnr_summary`` prints one line per
unit from these files and the router's DRC report. It fails when a file or a
figure is missing, a line cannot be read, a net is unrouted, the router left
a DRC violation, or a slack is negative.

Layout times the reset input like any other input, because the resizer
builds its tree. The port delays are referred to the clock pin of one
register of the unit (``-reference_pin``). The neighbouring unit launches
and captures on the same clock tree, so a delay referred to the clock port
would charge the whole insertion delay of the tree to every input hold
check and every output setup check. With delays referred to the port,
``wts_frer`` failed hold repair on its registered inputs by 281 ps and ran
out of buffers.

.. list-table:: Layout results, ``make pnr``
   :header-rows: 1

   * - Unit
     - Cells
     - Macros
     - Area (um2)
     - Utilization
     - Setup WC (ps)
     - Hold WC (ps)
     - Setup BC (ps)
     - Hold BC (ps)
     - DRC
     - Routed
   * - ``wts_pre``
     - 318
     - 0
     - 31.4
     - 61.5 %
     - 1,937.0
     - 116.1
     - 2,017.2
     - 55.4
     - 0
     - yes
   * - ``wts_ptp``
     - 19,040
     - 0
     - 2,655.1
     - 44.7 %
     - 830.3
     - 51.2
     - 1,573.9
     - 18.5
     - 0
     - yes
   * - ``wts_frer``
     - 21,484
     - 24
     - 9,675.5
     - 41.8 %
     - 519.1
     - 40.6
     - 1,558.3
     - 11.2
     - 0
     - yes

``make pnr-ptp`` took 87 minutes on a machine shared with a full-size
synthesis and the test runs, and ``make pnr-frer`` 52 minutes for the flow
beside the test runs. Detailed routing needs far more memory than the cell
count suggests: ``wts_ptp`` held 5.5 GB and ``wts_frer`` 9.3 GB at its peak,
so only one or two units can be routed at a time on a 24 GB machine.

``wts_tx`` and ``wts_bm`` do not finish the flow even at their reduced
sizes, and the table below gives how far each gets, with the figures of its
last completed step at the slow corner. The flow buffers the long nets of
``wts_bm`` that cross its array of 100 cell data macros, and the buffers
land on top of the array, so ``syn/pnr.mk`` lets detailed placement move a
cell up to 3,000 um (``DETAIL_PLACEMENT_ARGS``). Detailed placement inside
the clock tree step takes the default distance and fails on 290 hold
buffers (14 clock buffers on an earlier RTL). The detailed router of ``wts_tx`` grows steadily through its
first pass, to 22.7 GB at half of it with four threads and 19.7 GB at 30 %
with two, and both runs were stopped before the machine ran out of memory.

.. list-table:: Units that do not finish ``make pnr``
   :header-rows: 1

   * - Unit
     - Cells
     - Macros
     - Last step completed
     - Setup WC (ps)
     - Hold WC (ps)
     - Stops in
   * - ``wts_tx``
     - 84,152
     - 13
     - Global routing, no overflow
     - 640.6
     - 16.9
     - Detailed routing, memory
   * - ``wts_bm``
     - 82,338
     - 100
     - Detailed placement, before the clock tree
     - 265.9
     - not timed
     - Clock tree, 290 hold buffers not placed

The other units have not been laid out with the present constraints.

Netlist simulation
------------------

The layout build of the whole switch (``rtl/wts_layout.f``: 4 ports, 1,024
cells, ports 2 and 3 at 10 Gb/s) is synthesized in one piece and is meant to
be simulated at gate level in two ways: a reset from unknown state in
Icarus, and one top-level test in Verilator. ``make netlist-synth`` runs the
Yosys step of ``make synth`` (hierarchical, with ``syn/share.tcl``) on
``wts_top`` with the layout parameters and writes
``build/netlist/syn/results/asap7/wts_top/base/1_2_yosys.v``. It does not
time the netlist. ``make netlist`` runs both simulations on that file and
fails when the file is missing, when a control output is unknown after the
stated cycle, or when a check of the test fails.

.. list-table:: Netlist targets
   :header-rows: 1

   * - Target
     - Simulator
     - What it runs
   * - ``make netlist-synth``
     - none
     - Yosys on ``wts_top`` into ``build/netlist/syn``
   * - ``make netlist-reset``
     - Icarus 13
     - Reset from unknown state (``dv/netlist/tb_wts_netlist_reset.v``)
   * - ``make netlist-reset-rtl``
     - Icarus 13
     - The same reset check on the RTL, to tell a bench fault from a
       netlist fault
   * - ``make netlist-test``
     - Verilator 5.052
     - The switch test ``netlist_gates`` (``dv/netlist/tb_wts_netlist.sv``)
   * - ``make netlist``
     - both
     - ``netlist-reset``, then ``netlist-test``
   * - ``make netlist-rtl``
     - Verilator 5.052
     - The same switch test on the RTL (``netlist_rtl``), to tell a bench
       fault from a netlist fault

``NETLIST_PARAMS`` sets the parameters of every target, as pairs of name and
value (``NUM_PORTS 2 NUM_CELLS 512 FAST_PORT_BASE 0``), and ``NETLIST_DIR``
the work folder. Give a reduced build its own ``BUILD_DIR`` too, because the
Verilator builds do not track the parameters.

Both simulators read the netlist as Yosys wrote it, with its hierarchy. The
macros are black boxes in the netlist and are simulated with the models in
``rtl/asap7``, because the platform's models do not match the macros (its
register file model has one port and ORs the written data). Icarus takes
the platform's standard cell models (``*RVT*.v`` and ``empty.v`` in
``$FLOW_HOME/platforms/asap7/verilog/stdcell``). Verilator cannot read their
user-defined primitives, so ``syn/netlist.mk`` has Yosys write the function
of every standard cell from the Liberty files of the slow corner
(``read_liberty -ignore_miss_func``) into ``build/netlist/asap7_cells.v``.
Yosys cannot model the clock gate cells from the Liberty files, and the
flow maps none (``ICG*`` is a dont-use cell).

Reset check
~~~~~~~~~~~

The Icarus run starts with every flop, latch and macro word unknown and
initializes nothing. Every input is idle from time 0 (``tvalid`` low,
transmit ``tready`` high, no AXI4-Lite request). ``rst_n`` is low for 8
cycles and is released on a falling clock edge. From the first cycle after
the release on, for 500 cycles, the testbench checks at every falling edge
that each of these outputs is 0 or 1:

- ``rx_e_tready``, ``rx_p_tready``, ``tx_e_tvalid`` and ``tx_p_tvalid``
- ``tx_e_tlast`` and ``tx_p_tlast`` while their valid is high
- ``mac_hold_req``, ``gate_state``, ``irq`` and ``ptp_pps_out``
- ``s_axil_awready``, ``s_axil_wready``, ``s_axil_bvalid``,
  ``s_axil_arready`` and ``s_axil_rvalid``

It then reads the ID register and expects ``0x5754534E`` with an OKAY
response. ``NETLIST_RESET_CYCLES``, ``NETLIST_KNOWN_CYCLE`` and
``NETLIST_CHECK_CYCLES`` set the three cycle counts. The log also gives the
last cycle in which any of these outputs was unknown. Data outputs are not
checked, because no frame is sent.

On the RTL at layout size (``make netlist-reset-rtl``, 10 seconds) every
checked output is known from cycle 1, while reset is still asserted,
because every control flop has an asynchronous reset, and the ID register
answers 4 cycles after the request. The netlist run has no result yet (see
below).

Results
~~~~~~~

The layout netlist was synthesized, but neither simulation of it fit in the
8 GB that one run may take on the shared build machine, so the requirement
that the layout netlist leaves reset with known outputs and passes one
top-level test is not met yet. The memory was watched during each run, and
a run was stopped by hand before it could pass 8 GB.

.. list-table:: Layout netlist (4 ports, 1,024 cells)
   :header-rows: 1

   * - Run
     - Result
     - Wall time
     - Peak memory
   * - ``make netlist-synth``
     - 1,250,113 cells as Yosys counts them with every instance of a shared
       module, 676,422 standard cell instances in the 97 MB file
     - 59 minutes, on a loaded machine
     - 2.4 GB
   * - ``make netlist-reset``, Icarus compile with the platform's cell
       models
     - Not finished. The kernel stopped ``ivl`` when the machine ran out of
       memory
     - 10 minutes
     - 5.5 GB and rising
   * - The same with the cell functions from Liberty
     - Stopped by hand while compiling
     - 1 minute
     - 7.1 GB and rising
   * - ``make netlist-test``, Verilator build
     - Stopped by hand while elaborating
     - 2 minutes
     - 6.5 GB and rising

A flat copy of the netlist for Icarus was tried too. Yosys took 6.2 GB to
read the netlist before flattening it and was stopped.

A reduced build (``NUM_PORTS 2 NUM_CELLS 512 FAST_PORT_BASE 0``) was tried
as a smaller netlist of the same RTL. Its synthesis failed after 11 minutes
(1.7 to 2.4 GB) on an internal Yosys assertion in the check pass
(``rtlil.cc:88``), both with and without ``syn/share.tcl``, and again
with ``FAST_PORT_BASE 1``, so no reduced netlist exists either. The bench
itself passes on the RTL of that build (``make netlist-rtl`` with the same
``NETLIST_PARAMS``, 19,239 cycles, 2,287 checks).
The synthesis failure was later traced to the FSM pass and removed, as
described under the full design, but no reduced netlist has been simulated
since.

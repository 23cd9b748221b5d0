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
(``SYNTH_CANONICALIZE_TCL``) and points every instance of the following
modules at one copy, which is then mapped once:

- ``wts_rx_stream``, ``wts_rx_stamp`` and ``wts_ptp_time_add``
- ``wts_tx_stream``
- ``wts_tas_sel``, ``wts_tas_guard``, ``wts_tas_gen``, ``wts_tas_track``,
  ``wts_tas_cbs`` and ``wts_tas_start``

These modules take no parameters, so all their copies are equal. A module
that gains a parameter must leave the list. The script also compares the
cell counts of every copy with those of the first one and maps a copy that
differs on its own. The netlist keeps the hierarchy, and both timing steps
read it whole, so a path from one unit into another is timed like a path
inside a unit.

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
     - ``make synth-units``
     - 17,116
     - 4,491
     - 24
     - 1,121
     - 1,274
   * - ``wts_qm``
     - ``make synth-qm``
     - 24,197
     - 2,304
     - 16
     - 1,100
     - 1,033
   * - ``wts_tas``
     - ``make synth-tas``
     - 206,309
     - 25,133
     - 64
     - 385
     - 237
   * - ``wts_pre``
     - ``make synth-units``
     - 133
     - 40
     - 0
     - 1,974
     - 1,972
   * - ``wts_tx``
     - ``make synth-units``
     - 249,672
     - 44,402
     - 0
     - 1,019
     - 983
   * - ``wts_csr``
     - ``make synth-csr``
     - 104,748
     - 17,625
     - 81
     - 23
     - 1,553
   * - ``wts_fdb``
     - ``make synth-units``
     - 20,586
     - 2,694
     - 10
     - 1,095
     - 899
   * - ``wts_bm``
     - ``make synth-bm``
     - 102,517
     - 10,512
     - 216
     - -2,950
     - 497
   * - ``wts_top``
     - ``make synth``
     - 3,526,227
     - 500,001
     - 2,581
     - -74,255
     - 191

Every unit meets 2,604 ps at layout size once its high-fanout nets are
buffered. Before buffering, ``wts_prs`` and ``wts_bm`` fail
only on nets into macro pins, such as the write enable and address of the
stream identification table in ``wts_prs``, which reach 112 and 56 macros.
The layout build carried 697 macros in all before the read copies of
``wts_csr`` were removed, which saves 81, and ``wts_bm`` and ``wts_prs`` hold
more than 100 each. ``wts_tas`` was measured on the present RTL, with its
times held as offsets. It maps 25,133 flops, against 47,514 when its times
were full schedule times, and its worst buffered path is still the one into
the start control.

Each counter engine of ``wts_csr`` keeps its counters in one RAM. At layout
size its 81 macros are ``fakeregfile_128x64``: 40 for the per-filter
counters, 40 for the recovery and generation counters and one for the drop
counters. The per-port, queue drop, overrun and learning counters (7,232 bits)
stay in flops. Against the engines with a read copy, ``make synth-csr`` counts
81 fewer macros and 1,214 more flops: the 2,048 counter bits of
``TX_OVERRUN`` and its engine are added, and the read registers of the copies
(64 flops in each of 17 small engines) are gone. In the full build the copies
held 695,360 bits.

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
tracker and the guard band was a full schedule time of 78 bits.

.. list-table::
   :header-rows: 1

   * - Part
     - Full times
     - Offsets
   * - Close tracker (``wts_tas_track``)
     - 4,230
     - 1,581
   * - Event generator (``wts_tas_gen``)
     - 1,307
     - 541
   * - Hold and release runs (``wts_tas_hold`` with two ``wts_tas_gen``)
     - 2,833
     - 1,155
   * - Gate list control (``wts_tas_gcl``, with ``wts_tas_offset``)
     - 836
     - 995
   * - Start control (``wts_tas_start``)
     - 719
     - 719
   * - Guard band (``wts_tas_guard``)
     - 631
     - 519
   * - Credit-based shapers (``wts_tas_cbs``)
     - 380
     - 380
   * - Scan of a new list (``wts_tas_scan``)
     - 146
     - 146
   * - Selector (``wts_tas_sel``) and the tracker's arbiter
     - 87
     - 87
   * - Shared parts, a quarter of 2,538 and of 2,472
     - 635
     - 618
   * - Total
     - 11,804
     - 6,741

The window limits of the operational maximum SDU came after this table.
With them ``make flops-tas`` counts 29,736 flops at layout size, 7,434 a
port, which misses the budget by 434 a port. The scan grows from 146 to 613
flops, the gate list control with ``wts_tas_offset`` from 995 to 1,123 (the
operational windows), the start control from 719 to 725, and
``wts_tas_sdu`` adds 88 a port and the shared parts 12.

Before the window limits ``make flops-tas`` counted 26,964 flops of
``wts_tas`` in all at layout size, against 47,214 before the offsets. Most of the saving comes from the widths: a walk position or an end
is 36 bits instead of 78, a held close 18 bits with a flag, and a report to
the guard band 20 bits. The lookahead slots keep no cycle end and the
generators no separate sums, and the nine tracker contexts share the length
and cycle time of their list. The conversion of the change and skip times
and its offsets add 159 flops to each gate list control.

``wts_psfp`` holds the next event of each of its 64 stream gates in 33 bits
(an offset from the last boundary of 8 s) and a far flag, instead of a full
schedule time of 78 bits. ``make flops-psfp`` counts 6,274 flops in
``wts_psfp_gate`` against 8,974 before, and 11,784 in ``wts_psfp`` against
14,484. ``make synth-psfp`` maps 11,536 flops, and the compare of the 64
events into ``u_gate.fire_q`` has 561 ps of buffered slack.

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
     - 237
   * - ``wts_psfp``
     - ``u_meter.u_meters`` read row
     - ``u_meter.word_p2``
     - 420
   * - ``wts_bm``
     - ``qm_deq_valid`` (input)
     - ``u_read.u_held`` held-copy state, ``u_read.ctx_ct``
     - 497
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

The figures below were measured on the RTL before the close tracker of
``wts_tas``, the read-side fixes and the split of ``wts_bm_read``. The
netlist holds 3,526,227 cells, 500,001 flops and 2,581 macros. Yosys took
112 minutes on a loaded machine. Before buffering the worst slack is
-74,255 ps, and the worst endpoints are macro pins, such as the data RAM of
``wts_bm`` (``u_bm.u_data_ram``) reached from the receive beat of
``wts_rx``. As for the units, this figure only shows the unbuffered nets.

Buffering brings the design to 4,007,838 cells. The worst slack is then
191.4 ps and no endpoint fails. The table lists the worst buffered paths.

.. list-table::
   :header-rows: 1

   * - Start
     - End
     - Slack (ps)
   * - ``u_bm.u_admit.s2_dest``
     - ``u_bm.u_repl.pending_count``
     - 191.4
   * - ``u_bm.u_admit.s2_dest``
     - ``u_bm.to_used_q``
     - 330.3
   * - ``u_bm.u_repl.u_copy_ram`` read row
     - ``u_bm.u_admit.queue_cells``
     - 353.2
   * - ``u_bm.u_admit.s2_dest``
     - ``u_bm.u_admit.port_cells``
     - 362.9

The admission stage of ``wts_bm`` failed by 95 ps at the first full-size
run and by 10.8 ps at the second, on the path into the used count. The move
of cells from in flight to used now comes one cycle after the enqueue or
commit, from a register, so the counter adders are off that path. Two
modules stay off the shared netlist list of ``syn/share.tcl``
(``wts_tas_start``, ``wts_tas_track``), because pointing the copies of
``wts_tas_start`` at one netlist made the check pass of the flattening
synthesis fail an internal Yosys assertion. The present RTL, with the close
tracker, has not been synthesized at full size.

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
     - 25 %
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

The other units have not been laid out with the present constraints. A run
of ``wts_ptp`` with the port delays still referred to the clock port routed
with no DRC violation and positive slack at both corners (834 ps setup at
WC, 18.7 ps hold at BC) in 134 minutes on a shared machine. It is left out
of the table because the constraints changed after it.

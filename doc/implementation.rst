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

A unit is read from ``rtl/common``, its own folder and the include folder.
``wts_rx`` and ``wts_tx`` also read ``rtl/ptp/wts_ptp_time_add.v``. A unit
takes those layout parameters that it declares and ignores the others. The
simulation models in ``rtl/asap7`` are never read, because the flow takes
the macros from their Liberty files as black boxes.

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
override its design name, sources and parameters on the command line.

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
     - ``make synth-rx``
     - 310,326
     - 59,767
     - 0
     - 1,110
     - 981
   * - ``wts_ptp``
     - ``make synth-units``
     - 14,633
     - 3,644
     - 0
     - 1,397
     - 1,200
   * - ``wts_prs``
     - ``make synth-units``
     - 11,756
     - 3,253
     - 112
     - -1,208
     - 1,335
   * - ``wts_psfp``
     - ``make synth-psfp``
     - 95,216
     - 9,837
     - 189
     - -2,539
     - 502
   * - ``wts_frer``
     - ``make synth-units``
     - 15,978
     - 4,379
     - 22
     - 1,100
     - 1,367
   * - ``wts_qm``
     - ``make synth-units``
     - 9,846
     - 1,297
     - 24
     - 885
     - 1,112
   * - ``wts_tas``
     - ``make synth-units``
     - 96,031
     - 11,098
     - 64
     - 865
     - 783
   * - ``wts_pre``
     - ``make synth-units``
     - 133
     - 40
     - 0
     - 1,974
     - 1,972
   * - ``wts_tx``
     - ``make synth-units``
     - 248,192
     - 44,099
     - 0
     - 922
     - 794
   * - ``wts_csr``
     - ``make synth-units``
     - 72,723
     - 11,551
     - 82
     - -21
     - 1,554
   * - ``wts_fdb``
     - ``make synth-units``
     - 12,010
     - 1,736
     - 10
     - 1,115
     - 921
   * - ``wts_bm``
     - ``make synth-units``
     - 101,145
     - 10,829
     - 216
     - -2,946
     - 415
   * - ``wts_top``
     - ``make synth``
     - stopped, see below
     -
     -
     -
     -

Every unit meets 2,604 ps at layout size once its high-fanout nets are
buffered. Before buffering, ``wts_prs``, ``wts_psfp``, ``wts_csr`` and
``wts_bm`` fail only on nets into macro pins, such as the write enable and
address of the stream identification table in ``wts_prs``, which reach 112
and 56 macros. The layout build carries 719 macros in all, and
``wts_psfp``, ``wts_bm`` and ``wts_prs`` hold more than 100 each.

The buffered paths with the least margin are listed below. They are timed
without wires, so placement will take part of the margin.

.. list-table::
   :header-rows: 1

   * - Unit
     - Start
     - End
     - Slack (ps)
   * - ``wts_bm``
     - ``u_admit.s2_dest``
     - ``bm_inflight_count``, ``u_admit.port_cells``
     - 415
   * - ``wts_psfp``
     - ``u_meter.u_meters`` read row
     - ``u_meter.word_p2``
     - 502
   * - ``wts_psfp``
     - ``u_gate.u_store.u_context``
     - ``u_gate.u_time.time_next_ns_s1``
     - 688
   * - ``wts_rx``
     - ``g_stream[*].u_stream.bq_rd``
     - ``u_arb.rx_hdr``
     - 981

``make synth`` stops in the flow's memory check at full size. The egress
edit stage infers ``u_tx.u_edit.st_carry`` as a memory of 24 words of 256
bits, and its 6,144 bits exceed the flow's limit of 4,096 bits
(``SYNTH_MEMORY_MAX_BITS``). At layout size the same array holds 2,048 bits
and passes.

With the limit raised to 6,144 bits on the command line, Yosys passed the
memory check but had reached 7.9 GB after 16 minutes, in technology mapping,
and the run was stopped there. A flat synthesis of the full design needs
more than 8 GB, so the unit figures above are the measured ones until the
full build fits.

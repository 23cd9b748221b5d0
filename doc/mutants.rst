Mutation testing
================

The mutation flow checks that the unit tests notice a wrong line of RTL. It
keeps 31 one-line faults in ``dv/mutants/mutants.tsv``, applies each one to a
copy of the RTL, and runs the one test that is expected to catch it. A fault
is killed when that test fails. 16 faults are in control logic and 15 in
data paths.

Drawing the faults
------------------

``dv/mutants/draw`` lists every line of every ``rtl/<unit>/*.v`` file and
shuffles the list once with ``shuf --random-source=<(yes
winterthur-tsn-mutants)``, so the draw is reproducible. The common library,
the macro models in ``rtl/asap7`` and the include files are not drawn. The
script then walks the shuffled lines in order and stops when it has 15
control and 15 data faults. A line is skipped, and the walk moves on to the
next line, in these cases:

* it is blank, a comment or inside a block comment;
* it declares something (ports, ``reg``, ``wire`` without an assignment,
  ``localparam``, ``module``, ``function``) or holds only ``begin``, ``end``,
  ``else``, ``endcase``, ``default:`` or a loop header;
* no operator of the list applies to it;
* the share of its kind is already full.

A line is control when it is an ``if`` or ``case`` condition, or when it
assigns a signal whose name marks a valid, ready, enable, state, pointer,
counter, request, grant or similar flag. Every other line is data.

The operators are listed in ``dv/mutants/operators.tsv`` as a Python regular
expression and its replacement. For each line the script tries them in list
order, starting with the one after the operator it used last, and takes the
first that changes the line. Only the first match on the line is replaced,
and a trailing comment is kept.

.. list-table:: Operators
   :header-rows: 1

   * - Operator
     - Change
   * - ``eq_to_ne``, ``ne_to_eq``
     - Swap ``==`` and ``!=``
   * - ``and_to_or``, ``or_to_and``
     - Swap ``&&`` and ``||``
   * - ``lt_to_le``, ``le_to_lt``, ``gt_to_ge``, ``ge_to_gt``
     - Move the boundary of a comparison
   * - ``add_to_sub``, ``sub_to_add``
     - Swap ``+`` and ``-``, except in a replication count
   * - ``shl_to_shr``, ``shr_to_shl``
     - Swap ``<<`` and ``>>``
   * - ``mux_swap``
     - Swap the two simple operands of ``? :``
   * - ``one_to_zero``, ``zero_to_one``
     - Replace ``1'b1`` by ``1'b0`` or the reverse
   * - ``drop_and_term``, ``drop_or_term``, ``drop_bitor_term``
     - Remove one simple term after ``&&``, ``||`` or ``|``
   * - ``constant_plus_one``
     - Add one to a sized decimal constant, or subtract one where it would overflow
   * - ``index_minus_one``
     - Subtract one from a constant bit index, or add one to index 0
   * - ``invert_if``
     - Negate the condition of an ``if``
   * - ``drop_not``
     - Remove a logical negation
   * - ``invert_value``
     - Invert the value of a plain assignment (``x <= y`` becomes ``x <= ~y``)

The test column is taken from the source file or, failing that, from the
unit.

.. list-table:: Test named for each unit and file
   :header-rows: 1

   * - Unit or file
     - Test
   * - bm
     - ``bm_random``
   * - ``wts_bm_admit.v``
     - ``bm_admission``
   * - ``wts_bm_drop.v``
     - ``bm_flush``
   * - ``wts_bm_repl.v``
     - ``bm_multicast``
   * - csr
     - ``csr_unit``
   * - fdb
     - ``fdb_random``
   * - ``wts_fdb_age_timer.v``
     - ``fdb_aging``
   * - ``wts_fdb_learn_queue.v``
     - ``fdb_learn``
   * - ``wts_fdb_update.v``
     - ``fdb_shadow``
   * - frer
     - ``hdr_frer``
   * - prs
     - ``hdr_sid``
   * - ``wts_prs.v``
     - ``hdr_parse``
   * - psfp
     - ``hdr_psfp``
   * - ptp
     - ``ptp_unit``
   * - ``wts_ptp_time_add.v``
     - ``rx_unit``
   * - qm, tas, pre
     - ``egress_queues``
   * - rx
     - ``rx_unit``
   * - tx
     - ``tx_edit``

Row M09 names ``hdr_parse`` instead of ``hdr_frer``, because its line copies
a PTP field into the frame info, and the parse test is the one that sends
every PTP message type.
Rows M08 and M31 survived the test of this table and now name the test
that kills them, ``top_table_reset`` and ``tas_gcl``.

The table has one row a fault, with the columns ``id``, ``unit``, ``file``,
``line``, ``kind``, ``operator``, ``old``, ``new`` and ``test``. ``old`` and
``new`` are the whole line without its indentation.

Running the faults
------------------

``make mutants`` runs the rows of the units listed in
``dv/mutants/active_units.txt``, one a line. A unit is added to that file
when its own tests first pass, so its share of the faults joins CI then. You
can run other rows with ``make mutants MUTANTS=M03,M07`` or every row with
``MUTANTS=all``. ``JOBS`` sets how many faults run at once and ``BUILD_DIR``
where the copies go (``BUILD_DIR/mutants``).

The runner takes the named tests one at a time. It copies the RTL unchanged
to ``BUILD_DIR/mutants/base_<test>`` and runs the test there with ``make
test``, and then runs the test's rows. A test that fails on the unchanged RTL
cannot judge its rows, so they fail. Tests on builds that few other tests
share go first, so the rows of the unit benches are done before the row of
the whole switch. Each row gets its own folder with a copy of ``rtl/`` and
links to the rest of the repository. The runner replaces the row's line in
the copy and runs ``make test TESTS=<test> COVERAGE=1`` in that folder, which
builds the test from the copied sources exactly as the test step of ``make
ci`` does, with coverage and at the optimization level of the build. The
generated C++ then differs from that of the test step only in the files
that the fault touches, and the shared ccache compiles only those.
``BUILD_DIR/mutants/base`` keeps an unchanged copy for the equivalence
proofs. Mutant builds add ``-Wno-fatal`` to Verilator on top of the normal flags,
because a fault often leaves a signal unused, and a lint warning is not what
the flow measures. The compiled model is deleted after each run, and
``build.log``, ``run.log`` and the test log stay in the row's folder.

The runner changes the line named in the ``line`` column when that line holds
the old text. Otherwise it follows the old text to the one line that holds
it and reports the line it used. When the old text occurs more than once in
the file, the ``line`` column selects the occurrence, so you must keep the
column of such a row at its present line when lines above it move (M01, M14,
M18, M20 and M26). Such a row fails as ambiguous if its line no longer holds
the old text. For every row whose text repeats, the runner prints the other
lines with the same text, so you can check that it changed the intended one.

``make mutants-check`` (``dv/mutants/run --check``) runs no fault. It reads
every row, or the rows you name, and fails each row whose ``line`` column does
not hold its old text, printing the lines that do. Run it after an RTL change
and move the column of each failing row to its present line.

Each simulation gets fifteen times the duration of its unchanged run plus
300 seconds. A mutant can run much longer than the unchanged run before the
bench's own watchdog ends it.
On a busy machine ``M02`` and ``M14`` ran 9 times as long as their unchanged
runs before the watchdog killed them, past the earlier limit of five times
plus 120 seconds, which counts as a failure and not as a kill.

.. list-table:: Outcomes
   :header-rows: 1

   * - Outcome
     - Meaning
     - Counted as
   * - killed
     - The test fails with a failed check, an assertion, an ``%Error`` or its own cycle watchdog
     - passed
   * - survived
     - The test passes
     - failed, unless the row is waived
   * - proved
     - The test passes, and the row's eqy proof shows that the fault changes nothing
     - passed
   * - not proved
     - The test passes, and the row's eqy proof fails or gives no result within 30 minutes
     - failed
   * - timed out
     - The simulation reaches the time limit
     - failed
   * - no build
     - The copy does not compile, so the row must be removed
     - failed
   * - line gone
     - The old text is no longer in the file, so the row must be removed
     - failed
   * - ambiguous
     - The old text occurs more than once and not on the row's line, so the row needs its present line
     - failed
   * - error
     - The named test fails on the unchanged RTL, or the run gave no result
     - failed

The runner prints each row as it finishes, then every row in table order and
the line ``N passed, N failed``. ``make mutants`` fails if any row failed.

A survivor needs a new test that kills it, or a proof with eqy or mcy that the
fault does not change the unit's behaviour. At most two survivors can be
waived instead. A waiver is a line of ``dv/mutants/waivers.txt`` with the row
id, a ``#`` and the reason. A waived survivor counts neither as passed nor as
failed, and the runner refuses more than two waivers or one without a
reason.

Equivalence proofs
~~~~~~~~~~~~~~~~~~

A row whose fault is equivalent gets an eqy configuration
``dv/mutants/proofs/<id>.eqy``. When the row's test passes, the runner makes a
folder ``proof`` in the row's copy with three links, ``rtl`` to the unchanged
copy of the baseline, ``gate`` to the row's copy and ``dv`` to the
repository's ``dv``, and runs ``eqy -j 1`` there. The configuration reads the
gold design from ``rtl/`` and the gate design from ``gate/rtl/``, and the
log stays in ``proof.log`` of the row's folder.

Most equivalent faults change a value that reset sets or that only matters in
states the design never reaches, so a proof must start from the reset state.
The configurations therefore load every reset value as the initial value,
with the ``sim`` pass of Yosys held in reset (``sim -clock clk -resetn rst_n
-rstlen 2 -n 1 -w``), and exclude the affected state from matching, so that
it stays inside the partitions where ``abc pdr`` can find an invariant. A
proof that relies on a property of the surrounding unit reads a small wrapper
from ``dv/mutants/proofs`` that builds the property in as logic.

Keeping the table
-----------------

The table is committed before any of its rows is run. A row leaves it only
when its fault does not build or its line is gone. New rows come from a later
draw, which shuffles the lines of the current tree with the same seed, skips
the lines already in the table and only appends. Draw a replacement of the
same kind as the row that left, so the shares stay even:

.. code-block:: sh

   dv/mutants/draw --add 1 --kind control

Results
-------

Every row was run once with ``JOBS=2``, shortly after the table was
committed. 22 rows were killed, 7 survived and one timed out. A run of
the 13 active rows took 15 minutes on a loaded machine, and the 17 other rows
took under 5 minutes on a quieter one. Each fault costs one build of its
test, which takes 10 to 40 seconds with a warm ccache, except
``top_table_reset``, which builds the whole switch in 5 to 20 minutes,
depending on the load. The copies are now built like the test step of ``make ci``, so
after that step the whole-switch build of a fault compiles only the files
that the fault changes.

The rows that did not pass were then closed as the next section describes and
run again with ``make mutants MUTANTS=<ids>``. M24 left the table because its
line is gone, and M31 was drawn in its place. M32 comes from a later draw and
stays in the table, because draws only add rows. It survived its first run
against ``egress_queues``, which never loads a gate list, and is killed by
``tas_gcl``, which counts configuration change errors. The table gives the
present result of all 31 rows: 28 rows are killed, one is proved equivalent
and two are waived. The rows in ``wts_csr_stat.v`` and ``wts_csr_tbl.v``,
M18, M20 and M32 were last run with ``make mutants
MUTANTS=M01,M05,M11,M12,M14,M26,M32,M18,M20``, and every row whose old text
repeats (M01, M14, M18, M20 and M26) changed the line that was drawn.

.. list-table:: Faults
   :header-rows: 1
   :widths: 5 6 22 30 30 7 10 8

   * - Id
     - Unit
     - Line
     - Old text
     - New text
     - Kind
     - Test
     - Result
   * - M01
     - csr
     - ``rtl/csr/wts_csr_tbl.v:160``
     - ``tbl_valid_q <= 1'b0;``
     - ``tbl_valid_q <= 1'b1;``
     - control
     - ``csr_unit``
     - killed
   * - M02
     - tx
     - ``rtl/tx/wts_tx_edit.v:393``
     - ``cur_lagged_s1 = cur_lagged_s1 | st_lagged[s];``
     - ``cur_lagged_s1 = cur_lagged_s1 | ~st_lagged[s];``
     - data
     - ``tx_edit``
     - killed
   * - M03
     - csr
     - ``rtl/csr/wts_csr_regs.v:312``
     - ``class_hit   = 1'b1;``
     - ``class_hit   = 1'b0;``
     - data
     - ``csr_unit``
     - killed
   * - M04
     - bm
     - ``rtl/bm/wts_bm_release.v:264``
     - ``walk_stream <= drop_head[CELL_W+FW+:WTS_STREAM_W];``
     - ``walk_stream <= ~drop_head[CELL_W+FW+:WTS_STREAM_W];``
     - data
     - ``bm_random``
     - killed
   * - M05
     - csr
     - ``rtl/csr/wts_csr_stat.v:776``
     - ``access_rdata <= snapshot[decode_window];``
     - ``access_rdata <= ~snapshot[decode_window];``
     - data
     - ``csr_unit``
     - killed
   * - M06
     - fdb
     - ``rtl/fdb/wts_fdb_learn_queue.v:64``
     - ``wire head_live = !queue_empty && slot_live[head_ptr];``
     - ``wire head_live = !queue_empty || slot_live[head_ptr];``
     - data
     - ``fdb_learn``
     - killed
   * - M07
     - bm
     - ``rtl/bm/wts_bm_read.v:508``
     - ``wire [SIDX_W-1:0] rd_stream = rd_use_urgent ? urgent_index : any_index;``
     - ``wire [SIDX_W-1:0] rd_stream = rd_use_urgent ? any_index : urgent_index;``
     - data
     - ``bm_random``
     - killed
   * - M08
     - psfp
     - ``rtl/psfp/wts_psfp_filter.v:411``
     - ``psfp_init_done <= 1'b0;``
     - ``psfp_init_done <= 1'b1;``
     - control
     - ``top_table_reset``
     - killed
   * - M09
     - frer
     - ``rtl/frer/wts_frer_dec.v:83``
     - ``fi_in[WTS_FI_PTP_DOMAIN_LSB+:8] = prs_ph[WTS_PH_PTP_DOMAIN_LSB+:8];``
     - ``fi_in[WTS_FI_PTP_DOMAIN_LSB+:8] = ~prs_ph[WTS_PH_PTP_DOMAIN_LSB+:8];``
     - data
     - ``hdr_parse``
     - killed
   * - M10
     - qm
     - ``rtl/qm/wts_qm.v:157``
     - ``flush_req_s0[port] = csr_port_rst[port] && (|qm_head_valid_q[port*WTS_NUM_TC+:WTS_NUM_TC]) &&``
     - ``flush_req_s0[port] = csr_port_rst[port] || (|qm_head_valid_q[port*WTS_NUM_TC+:WTS_NUM_TC]) &&``
     - control
     - ``egress_queues``
     - killed
   * - M11
     - csr
     - ``rtl/csr/wts_csr_stat.v:780``
     - ``read_window <= decode_window;``
     - ``read_window <= ~decode_window;``
     - data
     - ``csr_unit``
     - killed
   * - M12
     - csr
     - ``rtl/csr/wts_csr_stat.v:129``
     - ``drop_q <= bm_drop;``
     - ``drop_q <= ~bm_drop;``
     - control
     - ``csr_unit``
     - killed
   * - M13
     - psfp
     - ``rtl/psfp/wts_psfp_filter.v:186``
     - ``wire applies_h2 = sid_hit_h2 && ram_rdata[WTS_FILTER_E_VALID_LSB] && pmask_h2[pcp_h2];``
     - ``wire applies_h2 = sid_hit_h2 || ram_rdata[WTS_FILTER_E_VALID_LSB] && pmask_h2[pcp_h2];``
     - data
     - ``hdr_psfp``
     - killed
   * - M14
     - csr
     - ``rtl/csr/wts_csr_tbl.v:162``
     - ``if (start) begin``
     - ``if (!(start)) begin``
     - control
     - ``csr_unit``
     - killed
   * - M15
     - psfp
     - ``rtl/psfp/wts_psfp_filter.v:270``
     - ``psfp_sf[WTS_SF_PASS_LSB] <= !blocked_h3 && !gate_closed_h3;``
     - ``psfp_sf[WTS_SF_PASS_LSB] <= blocked_h3 && !gate_closed_h3;``
     - data
     - ``hdr_psfp``
     - killed
   * - M16
     - bm
     - ``rtl/bm/wts_bm_write.v:456``
     - ``if (lookup_valid && lookup_sidx == s[SIDX_W-1:0]) begin``
     - ``if (lookup_valid && lookup_sidx != s[SIDX_W-1:0]) begin``
     - control
     - ``bm_random``
     - killed
   * - M17
     - ptp
     - ``rtl/ptp/wts_ptp.v:392``
     - ``dly_time[i]  <= {WTS_TIME_W{1'b0}};``
     - ``dly_time[i]  <= {WTS_TIME_W{1'b1}};``
     - data
     - ``ptp_unit``
     - killed
   * - M18
     - fdb
     - ``rtl/fdb/wts_fdb.v:295``
     - ``if (vlan_read_wait) begin``
     - ``if (!(vlan_read_wait)) begin``
     - control
     - ``fdb_random``
     - killed
   * - M19
     - qm
     - ``rtl/qm/wts_qm.v:308``
     - ``wire [INDEX_W-1:0] enq_tail_s1 = qm_tail_index[enq_queue_s1];``
     - ``wire [INDEX_W-1:0] enq_tail_s1 = ~qm_tail_index[enq_queue_s1];``
     - data
     - ``egress_queues``
     - killed
   * - M20
     - fdb
     - ``rtl/fdb/wts_fdb_age_timer.v:73``
     - ``owed <= {WTS_FDB_AGE_OWED_W{1'b0}};``
     - ``owed <= {WTS_FDB_AGE_OWED_W{1'b1}};``
     - data
     - ``fdb_aging``
     - proved
   * - M21
     - bm
     - ``rtl/bm/wts_bm_read.v:511``
     - ``wire [CELL_W-1:0] rd_cell = ctx_cell[rd_stream];``
     - ``wire [CELL_W-1:0] rd_cell = ~ctx_cell[rd_stream];``
     - data
     - ``bm_random``
     - killed
   * - M22
     - rx
     - ``rtl/rx/wts_rx.v:192``
     - ``wire preemptable = (s % 2) == 1;``
     - ``wire preemptable = (s % 2) != 1;``
     - data
     - ``rx_unit``
     - killed
   * - M23
     - psfp
     - ``rtl/psfp/wts_psfp_filter.v:432``
     - ``if (filter_tbl_valid) begin``
     - ``if (!(filter_tbl_valid)) begin``
     - control
     - ``hdr_psfp``
     - killed
   * - M25
     - rx
     - ``rtl/rx/wts_rx_arb.v:169``
     - ``wire [STREAM_INDEX_W-1:0] beat_index = any_urgent ? urgent_index : normal_index;``
     - ``wire [STREAM_INDEX_W-1:0] beat_index = any_urgent ? normal_index : urgent_index;``
     - control
     - ``rx_unit``
     - killed
   * - M26
     - csr
     - ``rtl/csr/wts_csr_stat.v:793``
     - ``read_wait <= 1'b0;``
     - ``read_wait <= 1'b1;``
     - control
     - ``csr_unit``
     - waived
   * - M27
     - bm
     - ``rtl/bm/wts_bm_write.v:351``
     - ``wr_beat_index[s] <= {WTS_BM_BEAT_IDX_W{1'b0}};``
     - ``wr_beat_index[s] <= {WTS_BM_BEAT_IDX_W{1'b1}};``
     - control
     - ``bm_random``
     - waived
   * - M28
     - rx
     - ``rtl/rx/wts_rx_stream.v:492``
     - ``hq_count <= {HDR_COUNT_W{1'b0}};``
     - ``hq_count <= {HDR_COUNT_W{1'b1}};``
     - control
     - ``rx_unit``
     - killed
   * - M29
     - rx
     - ``rtl/rx/wts_rx_arb.v:220``
     - ``.advance(hdr_confirm && hsel_express),``
     - ``.advance(hdr_confirm || hsel_express),``
     - control
     - ``rx_unit``
     - killed
   * - M30
     - prs
     - ``rtl/prs/wts_prs_sid.v:325``
     - ``if (mgmt_write_go) begin``
     - ``if (!(mgmt_write_go)) begin``
     - control
     - ``hdr_sid``
     - killed
   * - M31
     - tas
     - ``rtl/tas/wts_tas_regs.v:149``
     - ``wire [PORT_INDEX_W-1:0] regs_port_index = regs_port[PORT_INDEX_W-1:0];``
     - ``wire [PORT_INDEX_W-1:0] regs_port_index = ~regs_port[PORT_INDEX_W-1:0];``
     - control
     - ``tas_gcl``
     - killed
   * - M32
     - tas
     - ``rtl/tas/wts_tas_gcl.v:536``
     - ``error_count_q <= error_count_q + 1'b1;``
     - ``error_count_q <= error_count_q - 1'b1;``
     - control
     - ``tas_gcl``
     - killed

Survivors
~~~~~~~~~

Eight rows did not pass the first run, and M31 survived its first run against
``egress_queues``. Six are now killed and one is proved equivalent. M26 and
M27 are equivalent without a proof and are waived.

.. list-table:: Rows that did not pass the first run
   :header-rows: 1
   :widths: 6 40 44 10

   * - Id
     - Why the fault survived
     - What closes it
     - Result
   * - M03
     - The class registers never decode, and ``csr_unit`` never touched a class register.
     - ``csr_unit`` writes and reads back the four class registers of classes 0, 3 and 7 on ports 0, 6 and 11 and checks the ``csr_class_*`` outputs.
     - killed
   * - M06
     - A dropped learn request at the head looks live while the queue is not empty. The engine takes it only when it becomes idle in the cycle the dropped request reaches the head, which needs three queued requests for the key of a management insert.
     - ``fdb_learn`` inserts a station while two to four learn requests for it wait behind traffic, with or without another station ahead of them, and then looks the station up.
     - killed
   * - M08
     - ``psfp_init_done`` starts high, so the filter sweep never runs and every filter keeps its random start value. No test read an unwritten filter.
     - ``top_table_reset`` reads the first four, the last four and 24 random entries of every table after ``STATUS.INIT_DONE`` and expects their reset contents.
     - killed
   * - M20
     - ``owed`` is cleared at the first clock edge after reset, because ``running`` starts low, and the engine starts no job before ``init_done``.
     - ``M20.eqy`` compares ``wts_fdb_update`` behind a wrapper that drives ``init_done`` from a flop cleared by reset, as ``wts_fdb`` does. The proof takes 4 to 7 minutes.
     - proved
   * - M26
     - ``read_wait`` stays set after an answer, but it only gates an engine acknowledge. An engine acknowledges only the read it was given in the cycle before, and ``wts_csr_axil`` sends the next access only after the answer.
     - Waived. To stay within the proof time, an eqy proof keeps the counter RAMs as black boxes, and the read strobes of the engines with a read copy then become free inputs of the proof, because they are also the read enables of those RAMs.
     - waived
   * - M27
     - The start value of a beat index is read only by a beat without the first flag ahead of its stream's first frame, which ``wts_rx`` never sends.
     - Waived. The proof would need ``wts_rx`` in front of ``wts_bm_write``.
     - waived
   * - M29
     - The express header arbiter also advances in the choice cycle of a slot, so an eligible express stream can be passed over, and the test checked header content but not order.
     - ``rx_unit`` checks every header against round-robin from the port served last, with a stream eligible once its first beat is out, and sends bursts on six express ports.
     - killed
   * - M30
     - The stream identification table never answers while no lookup takes the RAM, and the testbench waited for each answer and carried on.
     - The ``hdr`` testbench stops at the first unanswered table request.
     - killed
   * - M31
     - Register writes and reads use the same inverted port index, so the read-back in ``egress_queues`` stays consistent.
     - ``tas_gcl`` checks the gate states of every port against its model, which shows the swapped port.
     - killed

Checker faults
--------------

A bound checker that never fires proves nothing, so the checkers of the
invariants are tried against faults of their own. The faults of
``dv/mutants/checker_faults.tsv`` are deliberate test bugs. They are never
part of the product and never rows of the mutation table. ``make
checker-faults`` applies each one to a copy of the RTL in
``BUILD_DIR/checker_faults/<id>``, runs its test there and passes the fault
only when the test log holds a failure of the named assertion. A fault whose
test fails for another reason, or passes, fails the run. The copies are
built with coverage, like the mutants, so that ccache compiles only the
files that the fault changes.

.. list-table:: Checker faults (deliberate test bugs)
   :header-rows: 1
   :widths: 5 13 25 25 10 14 8

   * - Id
     - File
     - Old text
     - New text
     - Test
     - Assertion
     - Result
   * - C01
     - ``rtl/frer/wts_frer_rcv_alg.v``
     - ``next_history = state_history | back_bit;``
     - ``next_history = state_history;``
     - ``hdr_frer_rcv``
     - ``a_no_duplicate``
     - fired
   * - C02
     - ``rtl/frer/wts_frer_rcv_alg.v``
     - ``pass = !delta_zero;``
     - ``pass = 1'b1;``
     - ``hdr_frer_rcv``
     - ``a_no_duplicate``
     - fired
   * - C03
     - ``rtl/frer/wts_frer_rcv_alg.v``
     - ``wire over_limit = (diff_magnitude > ...``
     - ``wire over_limit = (diff_magnitude >= ...``
     - ``hdr_frer_latent``
     - ``a_latent_test``
     - fired
   * - C04
     - ``rtl/tas/wts_tas_track.v``
     - ``passed_q[c] <= close_passed(now_off[...], ...``
     - ``passed_q[c] <= close_passed(lead_off[...], ...``
     - ``tas_gcl``
     - ``a_close_held_until_passed``
     - fired
   * - C05
     - ``rtl/tas/wts_tas_track.v``
     - ``if (ctx_pending_q[c] || !ctx_open_q[c]) begin``
     - ``if (!ctx_open_q[c]) begin``
     - ``tas_gcl``
     - ``a_close_announced``
     - fired
   * - C06
     - ``rtl/tas/wts_tas_track.v``
     - ``ctx_close_q[s3_ctx_q] <= s3_time_q;``
     - ``ctx_close_q[s3_ctx_q] <= s3_time_q - 1'b1;``
     - ``tas_gcl``
     - ``a_report_only_later``
     - fired
   * - C07
     - ``rtl/csr/wts_csr_counter.v``
     - ``assign issue_event = sweep_done && issue_ready && !read_valid;``
     - ``assign issue_event = sweep_done && issue_ready;``
     - ``csr_unit``
     - ``a_read_holds_event``
     - fired
   * - C08
     - ``rtl/frer/wts_frer_rcv_alg.v``
     - ``event_latent_reset = 1'b1;``
     - ``event_latent_reset = 1'b0;``
     - ``hdr_frer_latent``
     - ``a_latent_reset_event``
     - fired
   * - C09
     - ``rtl/csr/wts_csr_pend.v``
     - ``(merge_head ? event_inc_wide : ...``
     - ``{(PEND_W + 1) {1'b0}};``
     - ``csr_unit``
     - ``a_increments_kept``
     - fired
   * - C10
     - ``rtl/csr/wts_csr_evq.v``
     - ``entry_inc[tail_ptr] <= merge_sum[...];``
     - ``entry_inc[tail_ptr] <= entry_inc[tail_ptr];``
     - ``csr_counter_load``
     - ``a_increments_kept``
     - fired
   * - C11
     - ``rtl/bm/wts_bm_release.v``
     - ``(last_wr_valid && last_wr_cell == c1_cell) ? ...``
     - ``(last_wr_valid && last_wr_cell == c1_cell && c1_direct) ? ...``
     - ``bm_multicast``
     - ``a_zero_frees``
     - fired
   * - C12
     - ``rtl/qm/wts_qm.v``
     - ``wire enq_forward_s1 = enq_same_s1 && deq_last_s1;``
     - ``wire enq_forward_s1 = enq_same_s1 && !deq_last_s1;``
     - ``egress_queues``
     - ``a_head_in_order``
     - fired
   * - C13
     - ``rtl/frer/wts_frer_stat.v``
     - ``frer_stat_valid <= gen_stat_valid || rcv_event_valid;``
     - ``frer_stat_valid <= gen_stat_valid;``
     - ``frer_stat_flood``
     - ``a_record_passed``
     - fired
   * - C14
     - ``rtl/bm/wts_bm_read_held.v``
     - ``hs_flushed[s] = hs_hold[s] && (port_rst_req[s/2] || port_rst[s/2]);``
     - ``hs_flushed[s] = hs_hold[s] && (port_rst[s/2] || (port_rst_req[s/2] && 1'b0));``
     - ``bm_held_reset``
     - ``a_held_reset_abort``
     - fired
   * - C15
     - ``rtl/bm/wts_bm_read_held.v``
     - ``(deq_head == hs_head[deq_sidx]) && !hs_flushed[deq_sidx];``
     - ``(deq_head == hs_head[deq_sidx]);``
     - ``bm_held_reset``
     - ``a_held_reset_merge``
     - fired
   * - C16
     - ``rtl/bm/wts_bm_read_held.v``
     - ``hs_restart[s] = ... && !port_rst_req[s/2] &&``
     - ``hs_restart[s] = ... && !port_rst_req[s/2] && 1'b0 &&``
     - ``bm_held_again``
     - ``a_held_again``
     - fired
   * - C17
     - ``rtl/bm/wts_bm_read_held.v``
     - ``hs_hold[s] <= !port_rst_req[s/2];``
     - ``hs_hold[s] <= !port_rst_req[s/2] || op_open[s];``
     - ``bm_held_again``
     - ``a_parked_at_open``
     - fired
   * - C18
     - ``rtl/bm/wts_bm_read.v``
     - ``hs_idle[pf_in_sidx] && !hs_owed[pf_in_sidx] && ...``
     - ``hs_idle[pf_in_sidx] && !pf_in_ct && !hs_owed[pf_in_sidx] && ...``
     - ``bm_pf_ct``
     - ``a_pf_taken``
     - fired
   * - C19
     - ``rtl/bm/wts_bm_read.v``
     - ``wire look_valid = (qm_deq_valid && deq_ct) || (qm_pf_valid && pf_in_ct);``
     - ``wire look_valid = qm_deq_valid && deq_ct;``
     - ``bm_pf_ct``
     - ``a_lookup_once``
     - fired
   * - C20
     - ``rtl/bm/wts_bm_read_held.v``
     - ``hs_abort_now[s] = ... && (hs_flushed[s] || hs_dequeued[s] ||``
     - ``hs_abort_now[s] = ... && (port_rst[s/2] || hs_flushed[s] || hs_dequeued[s] ||``
     - ``bm_released_reset``
     - ``a_released_kept``
     - fired
   * - C21
     - ``rtl/bm/wts_bm.v``
     - ``.queue_valid(qm_deq_valid && qm_deq_drop && !deq_tx_counted),``
     - ``.queue_valid(qm_deq_valid && qm_deq_drop && !(deq_tx_counted && 1'b0)),``
     - ``bm_released_reset``
     - ``a_released_counted_once``
     - fired

C01 leaves a late number unmarked in the vector history, so its next copy
passes as well. C02 makes match recovery pass every repeat. Both break the
third invariant of the requirements, that no recovery function delivers a
sequence number twice within its history, which ``a_no_duplicate`` of
``wts_frer_rcv_chk`` asserts. C03 reports a latent error when the difference
equals the limit. C04 lets the close tracker release a held close on the
lead time, which runs ahead of the distributed time, and C05 reports the next
unread event of a class in place of its held close once the class has opened
again. Both let the guard band see a close later than the true one. C06
holds every close found 1 ns early, so the report of a class moves back
from the event it reads to the close it holds. C07 lets a counter engine
that shares its RAM read port issue an event in the cycle of a management
read, so the event reads the counter that the read asked for. C08 drops the latent error reset event.
C09 drops an event that reaches a pending store in the cycle its counter's
count leaves, and C10 drops every event merged into the newest entry of an
event FIFO. Both lose counts, which ``a_increments_kept`` of the store's
checker sees as increments taken but neither issued nor held.
C11 takes the count bypass of the release only for direct frees, so a cell
finished in two cycles in a row loses a count and is never freed. C12
forwards an enqueue into the head of a queue whose dequeue leaves an older
descriptor behind, and appends it behind a freed descriptor when the dequeue
empties the queue. Both are also found by the bounded proofs of the
verification document. C13 lets ``wts_frer_stat`` pass only generation
events, so every recovery record is lost on its way to the FRER engines,
which ``a_record_passed`` of ``wts_frer_stat_chk`` reports. C14 lets a held
copy survive a reset request of its port, so its dequeue takes over beats
that ``wts_tx`` has already emptied, which ``a_held_reset_abort`` of
``wts_bm_chk`` reports. C15 lets a dequeue that comes in the first cycle of
the request take the held copy over, which ``a_held_reset_merge`` reports.
C16 never restarts a copy parked by a withdrawn reset request, so the copy
is read from its dequeue without its held beats, which ``a_held_again``
reports. C17 raises the hold of a cut-through copy parked at its opening
during a reset request, which ``a_parked_at_open`` reports. C18 ignores a
cut-through prefetch descriptor, so a cut-through express copy that was not
opened waits for its dequeue, which ``a_pf_taken`` reports. C19 lets an
opening take the writer lookup in the cycle of a cut-through prefetch
descriptor, which ``a_lookup_once`` reports. C20 aborts a released prefetch
when its port enters reset, before its dequeue, which ``a_released_kept``
reports. C21 reports the drop dequeue of a released prefetch that ``wts_tx``
has counted as a ``PORT_FLUSH`` drop as well, which
``a_released_counted_once`` reports. The results are those of one run of
``make checker-faults``, except C13, which was run by the same script with
the csr and FRER rows alone, and C14 to C21, which were run by it with their
own rows alone.

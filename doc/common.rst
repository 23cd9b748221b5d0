Common library
==============

The units share a small library in ``rtl/common``. Every RAM of the design
sits behind ``wts_ram_1rw`` or ``wts_ram_1r1w``, every clock crossing behind
``wts_sync`` and every reset release behind ``wts_reset_sync``. Queues are
built from ``wts_fifo`` and ``wts_fifo_ram``, and shared resources are granted
by ``wts_rr_arb``. Each module has a bound checker in ``dv/checkers`` and a
self-checking test in ``dv/unit/common``.

RAM wrappers
------------

Both wrappers have a registered read. The read data appears in the cycle
after the read is enabled and holds its value until the next read. The
memory contents are not reset, so you must write a word before you rely on
reading it.

``wts_ram_1rw`` is read-first. In a cycle with ``en`` and ``we`` asserted,
``rdata`` in the next cycle shows the word that was stored at ``addr``
before the write. ``wts_ram_1r1w`` behaves the same way when a read and a
write meet on one address in one cycle, so ``rd_data`` shows the old word.
The write is visible to reads from the following cycle on.

.. list-table:: ``wts_ram_1rw`` ports
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock
   * - ``en``
     - in
     - 1
     - Access enable, read and optional write
   * - ``we``
     - in
     - 1
     - Write enable, used only with ``en``
   * - ``addr``
     - in
     - ``$clog2(DEPTH)``
     - Word address
   * - ``wdata``
     - in
     - ``WIDTH``
     - Write data
   * - ``rdata``
     - out
     - ``WIDTH``
     - Read data, one cycle after ``en``

.. list-table:: ``wts_ram_1r1w`` ports
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock
   * - ``rd_en``
     - in
     - 1
     - Read enable
   * - ``rd_addr``
     - in
     - ``$clog2(DEPTH)``
     - Read address
   * - ``rd_data``
     - out
     - ``WIDTH``
     - Read data, one cycle after ``rd_en``
   * - ``wr_en``
     - in
     - 1
     - Write enable
   * - ``wr_addr``
     - in
     - ``$clog2(DEPTH)``
     - Write address
   * - ``wr_data``
     - in
     - ``WIDTH``
     - Write data

Both wrappers take the parameters ``WIDTH`` (bits per word) and ``DEPTH``
(words, any value from 2 up). An address at or beyond ``DEPTH`` is an error
that the checker reports.

Implementation
~~~~~~~~~~~~~~

In simulation, and in any build without the macro ``WTS_ASAP7_MACROS``, a
wrapper is a behavioural array. With ``WTS_ASAP7_MACROS`` defined, an array of
at most 4,096 bits stays behavioural and is built from flops, while a larger
array is tiled from ASAP7 macros. The tiling places ``ceil(DEPTH / depth)``
rows of ``ceil(WIDTH / width)`` macros. The upper address bits select the
row, and a row number registered with the read selects the output. Unused
data bits of the last column are tied to zero.

``wts_ram_1r1w`` tiles ``fakeregfile_128x64`` and drives its write mask so
that unused bits are never written. ``wts_ram_1rw`` chooses among the
``fakeram7`` macros with a constant function. It takes the macro with the
smallest total footprint for the requested shape, using the sizes in the
macros' LEF files, and on a tie the one that needs fewer tiles.

.. list-table:: ``fakeram7`` macros
   :header-rows: 1

   * - Macro
     - Words x bits
     - Size (um)
   * - ``fakeram7_64x21``
     - 64 x 21
     - 5.51 x 11.2
   * - ``fakeram7_64x25``
     - 64 x 25
     - 13.11 x 6.0
   * - ``fakeram7_64x28``
     - 64 x 28
     - 14.63 x 6.0
   * - ``fakeram7_64x256``
     - 64 x 256
     - 33.25 x 46.8
   * - ``fakeram7_128x64``
     - 128 x 64
     - 16.72 x 21.6
   * - ``fakeram7_256x32``
     - 256 x 32
     - 8.36 x 42.0
   * - ``fakeram7_256x34``
     - 256 x 34
     - 8.93 x 42.0
   * - ``fakeram7_256x256``
     - 256 x 256
     - 33.25 x 84.0
   * - ``fakeram7_2048x39``
     - 2,048 x 39
     - 20.33 x 166.6

For example, a 2,048 x 78 table becomes two ``fakeram7_2048x39`` side by side,
and a 4,096 x 32 table becomes sixteen rows of ``fakeram7_256x32``. Because
``fakeram7_64x256`` costs more area per bit than a row of ``fakeram7_64x21``,
the rule never picks it.

The project has its own simulation model of each macro in ``rtl/asap7``,
named exactly as the macro. They are compiled only in simulations with
``WTS_ASAP7_MACROS``, and the layout flow takes the macros from the
platform's LEF and Liberty files. The platform's own Verilog models are not
used, because the register file model has a single port and ORs each write
into the stored word. The Liberty files do not state a read-during-write
outcome, so the project's models return the old word and hold the read data
while the macro is disabled, and the wrappers rely on both.

FIFOs
-----

``wts_fifo`` keeps its words in flops and suits small depths.
``wts_fifo_ram`` keeps them in a ``wts_ram_1r1w`` with a two-word prefetch
buffer in front, so it suits deep queues. Both are first-word fall-through
FIFOs with the same ports. ``pop_data`` is the oldest word whenever ``empty``
is low, and ``pop`` removes it at the clock edge.

.. list-table:: FIFO ports
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock
   * - ``rst_n``
     - in
     - 1
     - Asynchronous reset, active low, empties the FIFO
   * - ``push``
     - in
     - 1
     - Store ``push_data``, only while ``full`` is low
   * - ``push_data``
     - in
     - ``WIDTH``
     - Word to store
   * - ``full``
     - out
     - 1
     - ``count`` equals ``DEPTH``
   * - ``pop``
     - in
     - 1
     - Remove the oldest word, only while ``empty`` is low
   * - ``pop_data``
     - out
     - ``WIDTH``
     - Oldest word, valid while ``empty`` is low
   * - ``empty``
     - out
     - 1
     - ``count`` is zero
   * - ``count``
     - out
     - ``$clog2(DEPTH + 1)``
     - Words stored

``DEPTH`` can be any value from 1 for ``wts_fifo`` and from 2 for
``wts_fifo_ram``. A pushed word can be popped in the next cycle in both
variants, because ``wts_fifo_ram`` writes a word straight into the prefetch
buffer while the RAM holds no unread word. Both sustain a push and a pop in
every cycle. A push while ``full`` is high is not allowed even in a cycle
with a pop, so you need ``DEPTH`` of at least 2 for full throughput. The
FIFO ignores a push while full and a pop while empty, and the checker
reports both.

Round-robin arbiter
-------------------

``wts_rr_arb`` grants one of ``N`` requesters in the same cycle. The grant
goes to the first requester after the one granted last, counting upwards and
wrapping, so the last winner has the lowest priority. The pointer moves only
in a cycle with ``advance`` asserted, so you assert ``advance`` when the
granted requester actually uses its grant. After reset requester 0 has the
highest priority. A requester that keeps its request is granted within
``N`` used grants.

.. list-table:: ``wts_rr_arb`` ports
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock
   * - ``rst_n``
     - in
     - 1
     - Asynchronous reset, active low
   * - ``req``
     - in
     - ``N``
     - Requests
   * - ``advance``
     - in
     - 1
     - The grant is used, move the pointer past it
   * - ``grant``
     - out
     - ``N``
     - One-hot grant, combinational from ``req``
   * - ``grant_index``
     - out
     - ``$clog2(N)``
     - Index of the granted requester, zero without a grant

The grant comes from a prefix OR over a double-width request vector, and the
index from an OR tree, so the logic depth grows with ``log2(N)``.

Synchronizers
-------------

``wts_sync`` passes ``WIDTH`` independent bits (``d`` to ``q``) through two
flops in the receiving clock and resets them to ``RESET_VALUE``. Use it only
for single bits or for values that are held stable while they cross.
``wts_reset_sync`` asserts ``rst_sync_n`` as soon as ``rst_n`` falls and
releases it on the second rising clock edge after ``rst_n`` rises.

Checkers
--------

Each checker file holds the checker module and the ``bind`` statement that
attaches it to every instance of its module. Add the checker file to the
sources of a build, and Verilator runs its assertions with ``--assert``.

.. list-table:: Checker properties
   :header-rows: 1

   * - Checker
     - Properties
   * - ``wts_ram_1rw_chk``, ``wts_ram_1r1w_chk``
     - Enables are known. An enabled access has a known address below ``DEPTH``.
   * - ``wts_fifo_chk``, ``wts_fifo_ram_chk``
     - No push while full and no pop while empty. ``count`` stays within ``DEPTH``, follows push and pop, and matches ``empty`` and ``full``. The prefetch buffer of ``wts_fifo_ram`` never holds more than two words.
   * - ``wts_rr_arb_chk``
     - The grant is one-hot, requested, present whenever a request is, and matches ``grant_index``. A held request is passed over fewer than ``N`` times.
   * - ``wts_sync_chk``
     - ``q`` is ``RESET_VALUE`` in reset and, from the second edge after reset is released, equals ``d`` from two cycles before.
   * - ``wts_reset_sync_chk``
     - The output is low while the input is low and rises exactly two edges after the input. The edges are counted from the input itself, so a reset pulse that falls between two edges is also checked.

Tests
-----

Registering a test
~~~~~~~~~~~~~~~~~~

The ``Makefile`` includes every ``tests.mk`` in the first three levels below
``dv``. A fragment registers a test with a few variables named after it:

.. code-block:: make

   WTS_TESTS += common_fifo_depth5
   common_fifo_depth5_TOP := tb_wts_fifo
   common_fifo_depth5_SRCS := rtl/common/wts_fifo.v dv/checkers/wts_fifo_chk.sv \
     dv/unit/common/tb_wts_fifo.sv
   common_fifo_depth5_FLAGS := -GDEPTH=5
   common_fifo_depth5_ARGS := +seed=1

.. list-table:: Test variables
   :header-rows: 1

   * - Variable
     - Meaning
   * - ``WTS_TESTS``
     - List of test names, which must be unique over the whole tree
   * - ``NAME_TOP``
     - Top module of the testbench
   * - ``NAME_SRCS``
     - Sources in compile order, with the checkers of the modules under test
   * - ``NAME_ARGS``
     - Plusargs for the run (optional)
   * - ``NAME_FLAGS``
     - Extra Verilator options such as ``-D`` and ``-G`` (optional)
   * - ``NAME_BUILD``
     - Build shared with other tests (optional, defaults to ``NAME``)
   * - ``NAME_TIME_LIMIT``
     - Wall-clock limit of the run in seconds (optional, defaults to 600)

Tests that share a ``NAME_BUILD`` compile once. The build takes ``_TOP``,
``_SRCS`` and ``_FLAGS`` from the first of them that has a ``_TOP``, so you
can set those on one test and give every test its own ``_ARGS``. A build that reads the whole design lists
``-f rtl/wts_rtl.f`` among its sources and passes the top-level parameters
itself, because Verilator rejects a ``-G`` for a parameter that its top
module does not have.

Every build runs ``verilator --binary --timing --assert -Wall`` with
``+incdir+rtl/include``, the RTL waivers in ``rtl/lint_waivers.vlt`` and the
testbench waivers in ``dv/lint_waivers.vlt``. Warnings are fatal. Each run
gets one ``+verilator+seed`` (see below), ``+verilator+rand+reset+2`` (so
every variable starts random), ``+outdir=DIR`` for files it writes, and a time limit of 600
seconds unless ``NAME_TIME_LIMIT`` sets another. Because a variable can start low, a testbench should drive
``rst_n`` high at time zero and low shortly after, so that the asynchronous
reset sees an edge.

A test passes when the simulator exits with status 0, its log has no
``%Error`` and no failed assertion, and its last line of the form
``N passed, N failed`` has at least one pass and no failure. A log without
that line fails.

Running tests
~~~~~~~~~~~~~

.. list-table:: Make targets
   :header-rows: 1

   * - Target
     - Action
   * - ``make test``
     - Builds and runs every registered test in parallel
   * - ``make test TESTS=name1,name2``
     - Runs the listed tests only
   * - ``make test-NAME``
     - Runs one test
   * - ``make lint``
     - Verilator ``-Wall`` and slang ``-Wextra`` on the full and layout builds
   * - ``make elab``
     - Yosys elaboration of both builds, failing on any latch, logic loop, undriven net or conflicting drivers
   * - ``make ci``
     - ``coverage``, and beside it ``lint``, ``elab``, ``formal``, ``checker-faults`` and ``mutants``, all run even when one fails

``make test`` prints ``PASS``, ``FAIL``, ``XFAIL`` or ``XPASS`` for each test
and ends with the line ``N passed, N failed``. It fails if a test fails or
if no test was selected. You can set ``JOBS`` (parallel builds and runs, the
number of cores by default), ``SIM_BUILD_JOBS`` (C++ compile jobs within one
build, 1 by default), ``BUILD_DIR`` (``build`` by default) and ``SIM_SEED``
on the command line. ``SIM_SEED`` is the seed of the random initial values of
the state that reset leaves alone (``+verilator+seed``). Without it, each
whole-switch test draws its own seed from a checksum of its name, and the
other tests take 1. A test whose ``NAME_ARGS`` carry ``+verilator+seed+N``
keeps N even when ``SIM_SEED`` is set, and ``scripts/run_test`` then passes
only that seed to the simulation. The seed of a run is the first line of its
log and is printed with a failure. Builds go to ``BUILD_DIR/sim/BUILD`` with
their ``build.log``, and runs to ``BUILD_DIR/test/NAME.log``. Verilator's C++
compiles go through ``ccache`` when it is installed.

A test that fails for a known reason is listed in ``dv/known_issues.txt`` as
its name followed by a ``#`` and the reason, one per line. It still runs and
is reported as ``XFAIL``, which does not fail ``make test``. A listed test
whose build fails or which runs past its time limit is still reported as
``FAIL``, because it did not run its checks. If it passes, it is reported as
``XPASS``, and you should remove it from the list.

Build file lists
~~~~~~~~~~~~~~~~

``rtl/wts_rtl.f`` lists every RTL source and the include folder.
``rtl/wts_full.f`` (12 ports, 8,192 cells) and ``rtl/wts_layout.f`` (4 ports,
1,024 cells, fast ports from port 2) add the top-level parameters as ``-G``
options and read ``rtl/wts_rtl.f``. Verilator, slang and Yosys
``read_slang`` accept both the ``-G`` options and the nested ``-f`` in a
command file. Paths are relative to the repository root, so you run the
tools from there.

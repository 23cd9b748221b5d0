Registers, tables, statistics and interrupts (wts_csr)
-------------------------------------------------------

``wts_csr`` is the AXI4-Lite slave of the switch. It holds the global,
per-port and per-class registers, forwards accesses to the unit windows over
the register bus, runs the indirect table engine, keeps the 64-bit statistics
counters and collects the interrupts.

AXI4-Lite slave
~~~~~~~~~~~~~~~

The slave takes a write address and its write data in either order or in the
same cycle, and it takes a read address independently of both. It holds one
write and one read at a time, so the next address on a channel is accepted
once the previous access of that channel has started. Accesses are executed
one at a time, alternating between reads and writes when both wait, and every
response comes back in the order of its requests. ``awprot`` and ``arprot``
are ignored.

While ``rst_n`` is low, ``awready``, ``wready`` and ``arready`` are low. They
rise at the first rising edge of ``clk`` after ``rst_n`` is released, so a
request raised in the first cycle after reset is accepted at the next edge
and answered normally.

.. list-table::
   :header-rows: 1

   * - Access
     - Response
   * - Mapped register, read or write
     - OKAY
   * - Write to a read-only register or counter
     - OKAY, the write is ignored
   * - Address not listed in this section or in a unit's section
     - SLVERR, a read returns 0 and a write has no effect
   * - Address with ``[1:0]`` not zero
     - SLVERR
   * - Port at or above ``NUM_PORTS``, class 8 or above
     - SLVERR
   * - Unit window, the unit answers with an error
     - SLVERR
   * - Write to a unit window with ``wstrb`` other than ``0xF``
     - SLVERR, not forwarded to the unit

On plain registers ``wstrb`` selects byte lanes, and lanes with a low strobe
keep their old value. A write to ``IRQ_STATUS`` clears only the bits in lanes
whose strobe is set. A write to ``TBL_CMD`` starts a command only when
``wstrb[0]`` is set. Counters ignore writes whatever the strobe.

Access latency
~~~~~~~~~~~~~~

Every access that the slave answers itself has a fixed upper bound, whatever
the traffic on the ports and the event load of the counters. The bounds below
count cycles from the first rising edge of ``clk`` at which the request's
valid is sampled high (``arvalid``, or the later of ``awvalid`` and
``wvalid``) to the first edge at which the response's valid (``rvalid`` or
``bvalid``) is sampled high, with the master ready for the response. They
hold after ``STATUS.INIT_DONE`` is set.

.. list-table::
   :header-rows: 1

   * - Access
     - Bound
   * - Read or write of a global, per-port, per-class or table register, or an
       address that answers SLVERR
     - 8 cycles
   * - Read of a counter, low or high word
     - 8 cycles
   * - Any of the above, queued behind one access of the other channel that
       is also in this table
     - 16 cycles
   * - ``SID`` or ``MAC`` table command (``READ``, ``WRITE``, ``INSERT``,
       ``DELETE``, ``LOOKUP``), from the ``TBL_CMD`` write request until
       ``TBL_STATUS`` busy clears and ``TABLE_DONE`` is set
     - 88 cycles
   * - ``MAC`` ``FLUSH``, measured the same way
     - 65,624 cycles (2,048 sets of 32 cycles, plus 88)

A read of ``TBL_STATUS`` that starts after busy has cleared sees it clear.
Unit windows answer when the unit acks, so an access to a unit window has the
unit's own latency, and an access queued behind it waits for that too. Table
commands of the other tables wait for their owner as described in its
section. Before ``INIT_DONE`` a counter read waits for the counter sweep and a
table command waits for its owner's sweep.

The table bounds rest on the management slot. While a ``SID`` or ``MAC``
command is busy, ``csr_tbl_slot_req`` is high and the receive arbiter leaves
the first header slot of every period of 16 slots (32 cycles) without a
header token, so the stream identification table and the MAC table get two
free RAM cycles at least once in every 32 cycles. A one-set command needs at most two
such slots, one to read the set and one to write it (see the sections of
``wts_prs`` and ``wts_fdb``).

Register bus
~~~~~~~~~~~~

An access to the windows of ``wts_ptp`` (0x02000), ``wts_tx`` (0x03000),
``wts_tas`` (0x10000), ``wts_psfp`` (0x20000) and ``wts_frer`` (0x30000) is
forwarded as a one-cycle ``csr_reg_valid`` with the full 20-bit byte address,
the write flag, the write data and the unit's bit of ``csr_reg_sel`` set.
``csr_reg_sel`` keeps its value until the next request. The slave waits
without limit for the selected unit's ack and takes its read data and error
flag in the ack cycle. Acks from other units are ignored.

Global registers
~~~~~~~~~~~~~~~~

Access types are RW (read and write), RO (read only, writes ignored) and W1C
(write one to clear).

.. list-table::
   :header-rows: 1

   * - Offset
     - Register
     - Bits
     - Access
     - Reset
     - Description
   * - 0x000
     - ``ID``
     - [31:0]
     - RO
     - 0x5754534E
     - Block identifier
   * - 0x004
     - ``VERSION``
     - [31:0]
     - RO
     - 0x00010000
     - Register map version
   * - 0x008
     - ``CAPABILITY``
     - [7:0] ports, [15:8] first fast port, [31:16] cells
     - RO
     - 0x2000080C (full build), 0x04000204 (layout build)
     - ``NUM_PORTS``, ``FAST_PORT_BASE`` and ``NUM_CELLS``
   * - 0x00C
     - ``STATUS``
     - [0] ``INIT_DONE``, [1] fdb, [2] prs, [3] psfp, [4] frer, [5] bm, [6]
       qm, [7] tas, [8] csr
     - RO
     - 0
     - Sweep done per unit. ``INIT_DONE`` is the AND of bits 1 to 8, one
       cycle later, and equals ``csr_init_done``
   * - 0x010
     - ``CTRL``
     - [0] ``LEARN_EN``, [1] ``AGING_EN``
     - RW
     - 0x3
     - Global learning and aging enables
   * - 0x014
     - ``AGING_TIME``
     - [31:0]
     - RW
     - 300000
     - Aging time, units as in the fdb section
   * - 0x018
     - ``RTAG_ETYPE``
     - [15:0]
     - RW
     - 0xF1C1
     - EtherType of the R-TAG
   * - 0x01C
     - ``SCHED_CELL_RESERVE``
     - [13:0]
     - RW
     - ``NUM_CELLS / 8``
     - Cells reserved for scheduled classes
   * - 0x020
     - ``SCHED_DESC_RESERVE``
     - [13:0]
     - RW
     - ``NUM_CELLS / 8``
     - Descriptors reserved for scheduled classes
   * - 0x030
     - ``PORT_RESET``
     - [P-1:0]
     - RW
     - 0
     - Per-port reset request, one bit per port
   * - 0x034
     - ``PORT_RESET_STATUS``
     - [P-1:0]
     - RO
     - 0
     - Ports in reset (``csr_port_rst``)
   * - 0x040
     - ``IRQ_STATUS``
     - [10:0]
     - W1C
     - 0
     - Latched interrupt events
   * - 0x044
     - ``IRQ_ENABLE``
     - [10:0]
     - RW
     - 0
     - Interrupt mask, 1 = enabled
   * - 0x050
     - ``BUF_FREE``
     - [13:0]
     - RO
     - 
     - Free cells (``bm_free_count``)
   * - 0x054
     - ``BUF_USED``
     - [13:0]
     - RO
     - 
     - Used cells (``bm_used_count``)
   * - 0x058
     - ``BUF_INFLIGHT``
     - [13:0]
     - RO
     - 
     - In-flight cells (``bm_inflight_count``)
   * - 0x060
     - ``SCRATCH``
     - [31:0]
     - RW
     - 0
     - Free for software
   * - 0x070
     - ``LEARN_FAIL_LO``
     - [31:0]
     - RO
     - 0
     - Learning failures, low word of a 64-bit counter
   * - 0x074
     - ``LEARN_FAIL_HI``
     - [31:0]
     - RO
     - 0
     - High word snapshot, see Statistics

Bits not listed read as 0 and ignore writes.

Per-port registers
~~~~~~~~~~~~~~~~~~

Port ``p`` has its registers at 0x04000 + 0x100 * p.

.. list-table::
   :header-rows: 1

   * - Offset
     - Register
     - Bits
     - Access
     - Reset
     - Description
   * - 0x00
     - ``PORT_CTRL``
     - [0] ``RX_EN``, [1] ``TX_EN``, [2] ``CUT_THROUGH``, [3]
       ``PREEMPT_EN``, [4] ``ONE_STEP``, [5] ``STAG``, [6] ``LEARN_EN``, [7]
       ``INGRESS_FILTER``, [9:8] ``SPEED``
     - RW
     - 0x3C3 on fast ports, 0x1C3 below ``FAST_PORT_BASE``
     - Port modes and speed code (0 1G, 1 2.5G, 2 5G, 3 10G)
   * - 0x04
     - ``PORT_VLAN``
     - [11:0] ``PVID``, [15:13] default PCP
     - RW
     - 0x0001
     - VLAN and priority of untagged frames
   * - 0x08
     - ``PORT_MAX_LEN``
     - [10:0]
     - RW
     - 1522
     - Maximum frame length with FCS, saturated to 64 .. 2000
   * - 0x0C
     - ``PORT_PCP_MAP``
     - [23:0], class of priority ``i`` in bits [3i+2:3i]
     - RW
     - 0xFAC688
     - Priority to traffic class map of the egress port
   * - 0x10
     - ``PORT_TX_LATENCY``
     - [31:0]
     - RW
     - 0
     - Transmit latency, 16.16 ns
   * - 0x14
     - ``PORT_RX_LATENCY``
     - [31:0]
     - RW
     - 0
     - Receive latency, 16.16 ns
   * - 0x18
     - ``PORT_SCHED_TC``
     - [7:0]
     - RW
     - 0
     - Scheduled classes, one bit per class
   * - 0x1C
     - ``PORT_CELL_LIMIT``
     - [13:0]
     - RW
     - ``NUM_CELLS``
     - Cell limit of the port
   * - 0x20
     - ``PORT_DESC_LIMIT``
     - [13:0]
     - RW
     - ``NUM_CELLS``
     - Descriptor limit of the port
   * - 0x24
     - ``PORT_PREEMPT``
     - [7:0]
     - RW
     - 0
     - Preemptable classes, one bit per class
   * - 0x28
     - ``PORT_HOLD_ADVANCE``
     - [15:0]
     - RW
     - 0
     - holdAdvance, units as in the pre section
   * - 0x2C
     - ``PORT_RELEASE_ADVANCE``
     - [15:0]
     - RW
     - 0
     - releaseAdvance, units as in the pre section
   * - 0x30
     - ``PORT_STATUS``
     - [0] in reset, [1] preemption active, [3:2] verify status
     - RO
     - 
     - ``csr_port_rst``, ``pre_active`` and ``mac_verify_status`` of the port

A write to ``PORT_MAX_LEN`` stores 2000 when the written word is above 2000
and 64 when it is below 64. A write to ``SPEED`` on a port below
``FAST_PORT_BASE`` keeps only bit 8, so codes 2 and 3 become 0 and 1. On a
fast port a written code 0 is stored as 1.

Per-class registers
~~~~~~~~~~~~~~~~~~~

Class ``tc`` of port ``p`` has its registers at 0x08000 + 0x100 * p + 0x10 *
tc.

.. list-table::
   :header-rows: 1

   * - Offset
     - Register
     - Bits
     - Access
     - Reset
     - Description
   * - 0x0
     - ``CLASS_MAX_SDU``
     - [10:0]
     - RW
     - 0
     - queueMaxSDU in bytes without FCS, 0 = no limit
   * - 0x4
     - ``CLASS_CELL_LIMIT``
     - [13:0]
     - RW
     - ``NUM_CELLS``
     - Cell limit of the queue
   * - 0x8
     - ``CLASS_DESC_LIMIT``
     - [13:0]
     - RW
     - ``NUM_CELLS``
     - Descriptor limit of the queue
   * - 0xC
     - ``CLASS_IDLE_SLOPE``
     - [31:0]
     - RW
     - 0
     - idleSlope of the credit-based shaper, units as in the tas section

Every per-port and per-class field drives the ``csr_port_*`` and
``csr_class_*`` output of the same name from the cycle after the write. A
per-port reset leaves every register unchanged, and the registers of a port
in reset answer as usual.

Table access
~~~~~~~~~~~~

The table window at 0x01000 gives indirect access to the tables of the other
units.

.. list-table::
   :header-rows: 1

   * - Offset
     - Register
     - Bits
     - Access
     - Reset
     - Description
   * - 0x000
     - ``TBL_CMD``
     - [3:0] table id, [7:4] operation
     - RW
     - 0
     - A write starts the command, a read returns the last command
   * - 0x004
     - ``TBL_INDEX``
     - [15:0]
     - RW
     - 0
     - Entry index
   * - 0x008
     - ``TBL_STATUS``
     - [0] busy, [1] overrun, [7:4] status code
     - RO
     - 0
     - State of the last command
   * - 0x010 .. 0x01C
     - ``TBL_DATA0`` .. ``TBL_DATA3``
     - [31:0]
     - RW
     - 0
     - Entry data, ``TBL_DATA0`` in bits [31:0] of the 128-bit entry

To run an operation, you write ``TBL_DATA0..3`` and ``TBL_INDEX`` as the
owning unit's section describes, then write ``TBL_CMD``. The engine sets
busy, waits until the owner's ``STATUS`` bit shows its sweep done, and issues
one ``csr_tbl_valid`` with the id, operation, index and data. When the owner
acks, busy clears, the owner's status code goes to ``TBL_STATUS[7:4]``, its
128 bits of read data replace ``TBL_DATA0..3``, and ``IRQ_STATUS.TABLE_DONE``
is set. You then poll busy or wait for the interrupt.

.. list-table::
   :header-rows: 1

   * - Table ids
     - Owner
   * - 0 ``MAC``, 1 ``VLAN``
     - wts_fdb
   * - 2 ``SID``
     - wts_prs
   * - 3 ``FILTER``, 6 ``SGATE_LIST``, 7 ``METER``
     - wts_psfp
   * - 4 ``GEN``, 8 ``RECOVERY``
     - wts_frer
   * - 5 ``GATE_LIST``
     - wts_tas

A command with a table id that no unit owns (9 to 15) completes in the cycle
after the write with status ``BAD_TABLE`` (5), sets ``TABLE_DONE`` and
leaves ``TBL_DATA0..3`` unchanged. A write to ``TBL_CMD``, ``TBL_INDEX`` or
``TBL_DATA0..3`` while busy is set is ignored with an OKAY response and sets
the overrun bit. The overrun bit clears when the next command starts. Reads
while busy return the current register contents.

Statistics
~~~~~~~~~~

Every counter is 64 bits wide, counts every event and wraps at 2^64. The low
word is at the counter's address and the high word 4 bytes above it. A read
of the low word returns the low 32 bits and copies the high 32 bits of the
same value into the snapshot register of its window. A read of any high word
in that window returns the snapshot and does not touch the counter. The four
windows (global for ``LEARN_FAIL``, per port, per filter, per FRER index) have
one snapshot each. You read the low word first and then the high word, with
no other low-word read of the same window in between.

Per-port counters sit at 0x40000 + 0x400 * p:

.. list-table::
   :header-rows: 1

   * - Offset
     - Counter
     - Counts
   * - 0x000
     - ``RX_FRAMES``
     - Good received frames (``rx_stat`` good)
   * - 0x008
     - ``RX_OCTETS``
     - Stored length + 4 of every good received frame
   * - 0x010
     - ``RX_FCS_ERRORS``
     - Frames with the fcs flag
   * - 0x018
     - ``RX_RUNTS``
     - Frames with the runt flag
   * - 0x020
     - ``RX_OVERSIZE``
     - Frames with the oversize flag
   * - 0x028
     - ``RX_MAC_ERRORS``
     - Frames with the MAC error flag
   * - 0x030
     - ``RX_OVERFLOW``
     - Frames with the overflow flag
   * - 0x038
     - ``TX_FRAMES``
     - Transmitted frames without the error marker
   * - 0x040
     - ``TX_OCTETS``
     - Length + 4 of every frame counted in ``TX_FRAMES``
   * - 0x048
     - ``TX_ERRORS``
     - Transmitted frames with the error marker
   * - 0x050
     - ``TX_DISCARDS``
     - Copies discarded by a per-port reset before they started on the MAC
   * - 0x080 + 8 * r
     - ``DROP[r]``
     - Frame drops with reason ``r`` (0 to 17) counted at the ingress port
   * - 0x200 + 8 * tc
     - ``QUEUE_DROP[tc]``
     - Copy drops of class ``tc`` counted at the egress port
   * - 0x240 + 8 * tc
     - ``TX_OVERRUN[tc]``
     - Copies of class ``tc`` discarded because their length exceeds the
       class's ``OPER_MAX_SDU``, at the head of their queue or as a late
       express frame (TransmissionOverrun of IEEE 802.1Q), one per
       ``tas_overrun`` event

An ``rx_stat`` event with several error flags increments each of their
counters, and one with the ``down`` flag increments ``DROP[PORT_DOWN]`` of its
port. A ``tx_stat`` event with the ``discard`` flag increments only
``TX_DISCARDS``. A ``bm_drop`` event with its frame flag set increments
``DROP[r]`` of its ingress port and reason, and it increments
``QUEUE_DROP[tc]`` of every egress port in its copy mask with that port's
class, all in the same cycle. A cycle with ``tas_overrun_valid`` high
increments ``TX_OVERRUN[tas_overrun_class]`` of ``tas_overrun_port``. An
event with a port at or above ``NUM_PORTS`` is ignored.

Per-filter counters sit at 0x60000 + 0x40 * f for filters 0 to 1023, at
offsets 0x00 ``MATCHING``, 0x08 ``PASSING``, 0x10 ``GATE_DROP``, 0x18
``SDU_DROP`` and 0x20 ``METER_DROP``. Each ``psfp_stat`` event increments
every counter whose flag it carries.

Recovery counters sit at 0x70000 + 0x80 * i + 8 * k for recovery function
``i`` 0 to 255 and kind ``k`` 1 to 9 (the ``WTS_FRER_*`` kinds, of which
kind 9 ``LATENT_RESET`` counts latent error resets). The
generated-frame counter of the generator of handle ``h`` (kind
``GEN_FRAME``) sits at 0x78000 + 8 * h for ``h`` 0 to 1023. A
``frer_stat`` word with ``gen`` set increments the generated-frame counter
of its ``handle``. With ``rcv`` set, it adds to the counters of function
``index`` that the record names: the counter of its ``kind`` field unless
the field is ``GEN_FRAME``, ``RESET``, ``OUT_OF_ORDER``, ``LATENT_ERROR``
and ``LATENT_RESET`` by one when their bits are set, and ``LOST`` by
``lost``. Both halves of one word are counted.

``LEARN_FAIL`` counts ``fdb_learn_fail`` pulses. Offsets of the statistics
windows not listed here answer SLVERR.

Counter engines
~~~~~~~~~~~~~~~

Each counter kind has its own engine with a two-port RAM and a three-stage
read-modify-write pipeline with forwarding, which applies one update per
cycle and writes the whole 64-bit value. A counter read reaches its engine 4
cycles after ``arvalid`` and is answered 3 cycles later, 7 cycles in all,
whatever the event load, because no engine lets an update take the RAM read
port that a management read needs. The slave starts a read only after the
previous read response has been taken, so two counter reads reach the
engines at least 7 cycles apart. Every source except ``psfp_stat`` can
deliver an event to any counter in any cycle, repeated counters included, in
the same cycle as every other source. ``psfp_stat`` delivers at most one
event in any two consecutive cycles, as ``wts_psfp`` sends one per end token.
The FRER counters have one engine per kind, so one ``frer_stat`` word
updates a generated-frame counter and up to 6 counters of a recovery
function at once. The queue drop counters have one engine per egress port, so one ``bm_drop``
event updates a queue of every port at once.

Events wait for the pipeline in one of two stores, chosen by the number of
counters of the engine, and the drop and FRER engines answer reads from a
copy of their RAM:

.. list-table::
   :header-rows: 1

   * - Engine
     - Counters
     - Store
   * - ``RX_FRAMES``, ``RX_OCTETS``, ``RX_FCS_ERRORS``, ``RX_RUNTS``,
       ``RX_OVERSIZE``, ``RX_MAC_ERRORS``, ``RX_OVERFLOW``,
       ``DROP[PORT_DOWN]``, ``TX_FRAMES``, ``TX_OCTETS``, ``TX_ERRORS``,
       ``TX_DISCARDS``
     - ``NUM_PORTS`` each
     - Pending store
   * - ``QUEUE_DROP``, one engine per egress port
     - 8 each
     - Pending store
   * - ``TX_OVERRUN``
     - 8 * ``NUM_PORTS``
     - Pending store
   * - ``LEARN_FAIL``
     - 1
     - Pending store
   * - ``DROP[r]`` other than ``PORT_DOWN``
     - 32 * ``NUM_PORTS``
     - Event FIFO of 16 entries, read copy
   * - ``MATCHING``, ``PASSING``, ``GATE_DROP``, ``SDU_DROP``,
       ``METER_DROP``
     - 1,024 each
     - Event FIFO of 8 entries
   * - One engine per recovery kind
     - 256 each
     - Event FIFO of 16 entries, read copy
   * - ``GEN_FRAME``
     - 1,024
     - Event FIFO of 16 entries, read copy

A pending store keeps one pending count per counter and a queue of the
counters whose count is not zero. An event adds its increment to the count of
its counter, and the counter joins the end of the queue when its count leaves
zero. In every cycle without a read of the engine, the counter at the head of
the queue leaves it and its whole count enters the pipeline as one update,
together with an event for the same counter in that cycle. A counter is in
the queue at most once, so the queue never holds more entries than the engine
has counters. A pending store therefore takes an event in every cycle, to any
counter, whatever the sequence of reads, and no event is lost.

An event FIFO keeps events in order of arrival and issues the oldest in every
cycle in which the RAM read port is free. An event for the counter of the
newest entry is added to that entry, unless the entry is issued in that
cycle, so a run of events to one counter takes one entry. With a read copy
the port is free in every cycle, so the FIFO issues an entry in every cycle
and takes any sequence of events. The filter engines share the port with the
reads, and their events come at most one in two cycles, so a filter FIFO
never holds more than one entry. Once the sweep after reset has ended and a
FIFO has drained, it therefore holds at most one entry, and no event is lost
whatever the sequence of reads.

Each update writes the whole 64-bit value in one RAM write, so a read returns
a value the counter has held, never one with a carry half applied. A read
returns the counter as the RAM holds it, so it includes every event that
reached the ``wts_csr`` inputs at least ``L`` cycles before the read request
was accepted, and none that arrived after the response. Two reads of one
counter never go backwards.

.. list-table::
   :header-rows: 1

   * - Store
     - ``L`` in cycles
   * - Pending store of ``N`` counters
     - The larger of 16 and ``N + ceil(N / 6)``, so 16 for every engine
       except ``TX_OVERRUN``, which has 112 at 12 ports
   * - Event FIFO of ``F`` entries
     - 16 for every engine, the filter engines with 8 entries and the drop
       and FRER engines with 16 entries and a read copy

After ``rst_n`` every engine clears its RAM, one counter per cycle. The
largest engines (``GEN_FRAME`` and each filter kind, 1,024 counters) take
1,024 cycles, after which
``STATUS.CSR_INIT`` is set and counter reads are answered. A counter
read issued earlier is answered when the sweep is done. Events that arrive
during the sweep wait in the store of their engine. A pending store takes
any number of them. An event FIFO takes 8 or 16, so sources must not send
more than 8 events before ``csr_init_done``.

Interrupts
~~~~~~~~~~

``IRQ_STATUS`` latches one-cycle event pulses. ``irq`` is a level, registered,
and equals the OR of ``IRQ_STATUS & IRQ_ENABLE`` one cycle after the status
changes. When an event sets a bit in the cycle in which software clears it,
the bit stays set.

.. list-table::
   :header-rows: 1

   * - Bit
     - Name
     - Source
   * - 0
     - ``TABLE_DONE``
     - A table command completed
   * - 1, 2
     - ``PTP_CAPTURE0``, ``PTP_CAPTURE1``
     - ``ptp_irq_capture[0]``, ``ptp_irq_capture[1]``
   * - 3
     - ``PTP_PPS``
     - ``ptp_irq_pps``
   * - 4
     - ``TAS_CHANGE``
     - ``tas_irq_change``
   * - 5
     - ``TAS_ERROR``
     - ``tas_irq_error``
   * - 6
     - ``PSFP_BLOCKED``
     - ``psfp_irq_blocked``
   * - 7
     - ``FRER_LATENT``
     - ``frer_irq_latent``
   * - 8
     - ``TWO_STEP``
     - ``tx_irq_two_step``
   * - 9
     - ``LEARN_FAIL``
     - ``fdb_learn_fail``
   * - 10
     - ``PORT_RESET_DONE``
     - A port left reset

Per-port reset sequence
~~~~~~~~~~~~~~~~~~~~~~~

``csr_port_rst_req[p]`` follows ``PORT_RESET[p]``. ``csr_port_rst[p]`` rises
in the cycle after both ``PORT_RESET[p]`` and ``tx_port_quiesced[p]`` are
high, and falls in the cycle after ``PORT_RESET[p]`` is low and
``bm_port_flushed[p]`` is high. The fall sets ``PORT_RESET_DONE``. If you
clear ``PORT_RESET[p]`` before ``tx_port_quiesced[p]`` rises, the port never
enters reset and no interrupt is raised. The egress unit still ends the frame
in transmission and discards the copies in its output queue, as its per-port
reset describes.

Register header
~~~~~~~~~~~~~~~

``sw/include/wts_regs.h`` gives software every register, field and table entry
layout of the block: the global map, the per-port, per-class and statistics
windows, the windows of ``wts_ptp``, ``wts_tx``, ``wts_tas`` and ``wts_psfp``,
and the entry layouts of every table in ``TBL_DATA0..3``. It is generated by
``scripts/regs_header`` from the localparams of ``rtl/include``, so you add a
register by adding its localparam to the unit's include file and running the
script. A name with a new prefix also needs a pattern in the script's section
list. ``csr_regs_header`` fails when the header or its name lists are stale,
and it compiles the header and compares every name with the value the RTL
elaborates.

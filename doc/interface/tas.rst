Transmission selection (wts_tas)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each port has two selectors, one for its express stream ``2 * p`` and one for
its preemptable stream ``2 * p + 1``. In every cycle each selector picks the
highest traffic class among its candidates and, when the stream can take a
frame, requests that class's head from the queue manager. A credit-based
shaper per port and class can hold a class back.

The gate sequencer, the guard band and the timed hold request are not built
yet. Until they are, every gate is open (``tas_gate_state`` is all ones),
``tas_gate_hold``, ``tas_irq_change`` and ``tas_irq_error`` are 0, and the
register window below keeps its values without acting on them. There is
nothing to sweep, so ``tas_init_done`` is high from the first cycle after
``rst_n`` rises.

Selection
^^^^^^^^^

Class ``tc`` of port ``p`` is a candidate of stream ``s`` when all of these
hold:

- its head is valid (``qm_head_valid``);
- its gate is open;
- it belongs to ``s`` in the port's class map (1 = preemptable stream);
- its shaper allows it, or its head is dropped for its maximum SDU.

The candidate with the highest class wins. A stored copy (``qm_head_ct`` = 0)
whose length is above a non-zero ``CLASS_MAX_SDU`` is requested with
``tas_deq_drop = 1`` and is discarded without being sent. A cut-through copy
is never dropped here.

A selector raises a request for stream ``s`` when the stream has no request
pending and is not waiting after a grant, ``bm_rd_ctx_free[s]`` is high, the
port is not in reset, ``PORT_CTRL.TX_EN`` is set, no class map change is
pending and a candidate exists. The request is registered, so a request in
cycle ``c`` reflects the heads, gates, credits and contexts of cycle
``c - 1``. It stays high with the same class and drop flag until
``qm_deq_grant[s]``, and it is never withdrawn.

After a grant in cycle ``t`` the selector decides nothing for that stream
before cycle ``t + 4``, so its next request comes in cycle ``t + 5`` at the
earliest. When the grant sends the frame (drop flag 0 and the port not in
reset in cycle ``t``), the selector also waits until it has seen
``bm_rd_ctx_free[s]`` low. For every copy that it reads, the buffer manager
must therefore pull ``bm_rd_ctx_free[s]`` low no later than cycle ``t + 4``,
the cycle after ``qm_deq_valid``, and keep it low until the stream can take
its next copy.

Class map changes
^^^^^^^^^^^^^^^^^

The selectors use their own copy of ``pre_tc_pmac``. The copy takes the value
of ``pre_tc_pmac`` at the end of every cycle in which the port is idle, which
means that neither stream has a request pending, waits after a grant or
waits for its read, both ``bm_rd_ctx_free`` bits of the port are high and
both ``tx_stream_busy`` bits are low. While the copy differs from
``pre_tc_pmac``, neither selector of the port raises a new request, so the
port drains its frames in flight and the new map applies from the first
request after that. No frame is split across the streams, and a class is
never in flight on both streams.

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

Register window
^^^^^^^^^^^^^^^

Port ``p`` has a 4 KiB window at ``0x10000 + p * 0x1000``. The admin
registers hold what you write. The operational and status registers are
read-only, and writes to them are ignored. An offset not in this table, or a
port at or above ``NUM_PORTS``, answers with SLVERR. Every access is answered
one cycle after the request.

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
     - ``CONFIG_CHANGE``, start a configuration change, reads 0
   * - 0x004
     - ``ADMIN_GATE_STATES``
     - 7:0
     - 0xFF
     - RW
     - Gate states while no list runs, bit per class
   * - 0x008
     - ``ADMIN_LIST_LEN``
     - 8:0
     - 0
     - RW
     - Number of admin list entries, 0 to 256
   * - 0x00C
     - ``ADMIN_CYCLE_TIME``
     - 31:0
     - 0
     - RW
     - Admin cycle time in ns
   * - 0x010
     - ``ADMIN_CYCLE_EXT``
     - 31:0
     - 0
     - RW
     - Admin cycle time extension in ns
   * - 0x014
     - ``ADMIN_BASE_NS``
     - 31:0
     - 0
     - RW
     - Admin base time, nanoseconds
   * - 0x018
     - ``ADMIN_BASE_SEC_LO``
     - 31:0
     - 0
     - RW
     - Admin base time, seconds bits 31:0
   * - 0x01C
     - ``ADMIN_BASE_SEC_HI``
     - 15:0
     - 0
     - RW
     - Admin base time, seconds bits 47:32
   * - 0x020
     - ``OPER_GATE_STATES``
     - 7:0
     - 0xFF
     - RO
     - Operational gate states, as on ``gate_state``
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
     - Operational base time, laid out as the admin base time
   * - 0x03C to 0x044
     - ``CHANGE_TIME_NS``, ``_SEC_LO``, ``_SEC_HI``
     - 
     - 0
     - RO
     - Time of the pending configuration change
   * - 0x048
     - ``STATUS``
     - 1:0
     - 0
     - RO
     - Bit 0 ``CONFIG_PENDING``, bit 1 ``OPER_VALID``
   * - 0x04C
     - ``CHANGE_ERRORS``
     - 31:0
     - 0
     - RO
     - Count of configuration change errors

Gate control list table
^^^^^^^^^^^^^^^^^^^^^^^

The table id ``GATE_LIST`` addresses the list entries. The index holds the
entry in bits 7:0, the list in bit 8 (0 admin, 1 operational, read-only) and
the port in bits 12:9. An entry keeps its gate states in ``TBL_DATA0`` bits
7:0, its operation in ``TBL_DATA0`` bits 9:8 (0 set, 1 set-and-hold, 2
set-and-release) and its time interval in ns in ``TBL_DATA1``. Until the
sequencer is built, every operation on this table is answered one cycle
later with ``BAD_OP``.

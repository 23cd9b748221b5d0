Buffer manager (wts_bm)
-----------------------

The buffer holds ``NUM_CELLS`` cells of 128 bytes, each of four 32-byte
beats, in two-port RAM, so one beat is written and one is read every cycle.
Beside the data sit the cell link RAM, a per-cell count of finished copies,
the free-cell FIFO (filled from a never-used counter, so reset needs no sweep
of the list) and four records indexed by the head cell of a frame: the frame
info from the decision, the per-copy record (destinations, classes, edit
bits), the share record (number of copies and pool) and the end record
(stored beats, bytes in the last beat and error).

A frame is either stored and forwarded or cut through, and all its copies
are handled the same way.

Normal operation
~~~~~~~~~~~~~~~~

Cells are allocated as beats arrive, before the decision. Each ingress stream
keeps a write context and a FIFO of four frames that wait for their decision
and end record. A frame's cells are chained through the link RAM in arrival
order. When the decision arrives, every destination copy is admitted or
refused (see below). When the decision, the end record and the last beat of
the oldest frame of a stream are all in, the frame retires. A stored frame
whose end record is good and which has at least one admitted copy then
pushes one job per pool into the scheduled or the bulk replication FIFO (8
jobs each), and the replication stage sends one descriptor per cycle on
``bm_enq``. The cells of any other stored frame are returned to the free
list. Cut-through frames are described in their own section below.

Every cell is in exactly one state, and the three counts always sum to
``NUM_CELLS``:

.. list-table::
   :header-rows: 1

   * - State
     - Meaning
     - Output
   * - free
     - in the free FIFO or never used since reset
     - ``bm_free_count``
   * - in flight
     - allocated to a stored frame that is not enqueued, or being returned
     - ``bm_inflight_count``
   * - used
     - held by at least one enqueued copy, or allocated to a cut-through
       frame after its commit
     - ``bm_used_count``

The counts follow the states with one cycle of delay, and a move from in
flight to used shows one cycle later again, so the sum is exact in every
cycle while the split between in flight and used can lag a move by a cycle.

A cell's reference count is the number of admitted copies minus the copies
that have finished with it. The count RAM holds the finished copies (cleared
by the sweep after reset, and cleared again when the cell is freed), and the
number of copies is kept once per frame at the head cell, so the count of
every cell of the frame is set by the decision in one write. A copy finishes
a cell when it has read the cell's last beat, or when the release walker
passes the cell. The cell returns to the free list in the cycle its reference
count reaches zero.

For a cut-through frame the share record holds the admitted copies plus one,
and the retirement of the frame hands it to the release walker, which
finishes every cell of the frame once more. A cut-through frame therefore
keeps its cells until it has retired and every copy has read them. This is
needed because the copies can finish the head cell long before the frame
ends, and the records at the head cell (copies, end record) are still read
at retirement.

Read side
~~~~~~~~~

Each egress stream has one read context. ``bm_rd_ctx_free[s]`` is high while
stream ``s`` has no copy being read, no dropped copy being released and no
drop event of its own waiting (see Drops). A
dequeue (``qm_deq_valid`` with ``qm_deq_drop`` low) loads the context, and
its first beat can be read in the next cycle. A cut-through copy whose frame
has already retired waits one cycle more for the end record at its head
cell. One beat is read per cycle over
all streams. A context is eligible when it has a credit, is not waiting
for the next cell's link and, for a cut-through copy, its next beat may be
read (see below). Eligible contexts whose output FIFO level
(``WTS_TX_CREDITS`` minus credits held) is at most the port's speed code are
urgent. Urgent contexts are served round-robin before the others. A context
that crosses into a new cell skips one cycle while the link is read.

The beat appears on ``bm_rd`` in the cycle after it is chosen, with its
egress stream, first and last flags and valid byte count (32 on every beat
but the last). Edit bits and the descriptor's length come with every beat
(0 for a cut-through copy), and the frame info is valid on the first beat.
The error marker is only ever set on the last beat of a cut-through copy.
``bm_rd_mask`` (one bit per egress stream) names every stream that takes the
beat: the stream on ``bm_rd`` and every other stream whose context waited
for the same beat (see Shared reads below). Each of them has used one credit
for it.

A dequeue with ``qm_deq_drop`` high hands the copy to the release walker,
which follows the links and finishes each cell without reading data, at one
cell per cycle when the read side finishes none. The context stays busy
until the walker is done, so there is at most one such copy per stream.

Shared reads
~~~~~~~~~~~~

When the read port picks a context, every other context that waits for the
same beat (the same cell and beat index) with the same edit bits and could
read now (it holds a credit and nothing else stops it) takes the same beat
in the same read, and ``bm_rd_mask`` names them all. A context that could
not read stays at its beat and reads on with reads of its own, so no copy
ever waits for another. It shares reads again only with contexts that come
to stand at its beat. Dropped cut-through copies that are read without
output never share. Because the takers have the same edit bits, the edits
that ``wts_tx`` applies to the beat are the same for all of them (the TPID
and the one-step correction, which depend on the port, are applied per
stream in ``wts_tx``).

A read that ends a cell finishes it for every taker that is not held in one
record, with the number of copies that finish it, so the reference count of
the cell drops by that many at once.

Opened cut-through copies
~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Meaning
   * - ``qm_queue_busy``
     - in
     - 8 P
     - The queue holds a copy or takes one in this cycle
   * - ``pre_tc_pmac``
     - in
     - 8 P
     - The classes of each port on its preemptable stream
   * - ``tx_stream_busy``
     - in
     - 2 P
     - The egress stream has a frame in ``wts_tx``

At the commit of a cut-through frame the read side looks at every admitted
copy. A copy is opened when its queue held no copy at the commit
(``qm_queue_busy``), its port is not in reset, and its egress stream, the
express or preemptable stream of its class in ``pre_tc_pmac``, is idle: no
context reading, releasing, holding or finishing a copy, and
``tx_stream_busy`` low. The opened copies of the frame are loaded in one
cycle, the first cycle after the commit in which no cut-through dequeue or
prefetch uses the writer lookup (within 4 cycles of the commit, else nothing
is opened). A copy that ``qm_deq_valid`` brings on either stream of its port
while the opening waits is not opened, because after a class map change its
dequeue can come on the other stream, where nothing would abort it. The opened copies all
wait for the first beat, and copies with the same edit bits read every beat
together. An opened context is held like an express prefetch, unless its port
has a reset request (see Port reset): ``bm_pf_hold`` of its stream rises in
the next cycle, and the context reads the frame as its writer stores it, up
to ``WTS_TX_CREDITS`` beats, two cells. These reads finish no cell.

When ``qm_deq_valid`` brings the same copy (cut-through, same head cell) on
the stream, the dequeue takes the context over: ``bm_pf_hold`` falls in the
next cycle, so ``wts_tx`` starts the frame as soon as its held beats meet
the start rule, the cells whose last beat the held reads ended are finished,
one per cycle, and the context reads on. A copy whose last beat was read
while it was held gives back its queue charges then. Any other dequeue on
the stream, a dequeue of the same head cell on the port's other stream, or
a reset of the port (see Port reset) aborts the held copy exactly as an
aborted prefetch: its reads stop, ``bm_pf_discard`` of the stream pulses
once the held beats are in the output FIFO, and the copy is read again when
it is dequeued, unless a withdrawn reset request parks it and holds it again
(see Port reset). An opened copy thus never changes the order of a queue.

Express prefetch
~~~~~~~~~~~~~~~~

The express read context of a port can read the first beats of the port's
next express copy before it is dequeued, so that the copy waits in the
express output FIFO of ``wts_tx`` for its gate to open.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Meaning
   * - ``qm_pf_valid``, ``qm_pf_desc``
     - in
     - 1, 41
     - Head descriptor of a port's prefetch choice
   * - ``tas_pf_valid``, ``tas_pf_tc``
     - in
     - P, 3 P
     - Prefetch choice per port
   * - ``tas_pf_release``
     - in
     - P
     - The selection has chosen the prefetched class
   * - ``bm_pf_hold``
     - out
     - 2 P
     - The FIFO of the stream holds a prefetched frame or an opened
       cut-through copy
   * - ``bm_pf_discard``
     - out
     - 2 P
     - One-cycle pulse that drops the held frame of the stream
   * - ``bm_pf_busy``
     - out
     - P
     - The port's prefetch is not idle, so no descriptor is taken

A descriptor on ``qm_pf_valid`` is taken in its cycle when the choice of its
port is still valid with the same class, the port is not in reset, its
prefetch is idle, its express context is neither reading nor releasing a
copy and ``tx_stream_busy`` of the express stream is low. Otherwise it is
ignored. A taken descriptor loads the express context as a dequeue would, and
``bm_pf_hold`` rises in the next cycle. A descriptor taken while
``csr_port_rst_req`` of the port is high is parked instead (see Port reset).
For a stored copy the context then reads the first five beats
(``WTS_BM_PF_BEATS``), following the link of the head cell for the fifth,
and stops there. Five beats meet the start rule of ``wts_tx`` whatever the
edits remove, because a frame whose edits remove bytes gives its first output
beat only with its second read beat. A cut-through copy follows its writer,
or takes the stored size from the end record at its head cell when its frame
has retired, and reads up to ``WTS_TX_CREDITS`` beats as an opened copy does.
Its descriptor uses the writer lookup in its cycle, so an opening that waits
for the lookup waits one cycle more. These reads use credits like any other,
but they finish no cell. While the prefetch is held, ``bm_rd_ctx_free`` of
the express stream stays high, because the selection must be able to request
the copy.

The states of a port's prefetch are these:

.. list-table::
   :header-rows: 1

   * - State
     - Left when
     - Next state
   * - held
     - ``csr_port_rst_req`` or ``csr_port_rst`` of the port, also in the
       cycle of the dequeue
     - aborted
   * - held
     - ``tas_pf_release`` of the port
     - released, ``bm_pf_hold`` low from the next cycle
   * - held, released
     - ``qm_deq_valid`` on the express stream with the same head cell, not a
       drop
     - idle, the copy continues
   * - held, released
     - any other dequeue on the express stream, or a dequeue of the same head
       on the port's other stream
     - aborted
   * - held
     - ``tas_pf_valid`` low without a release
     - aborted
   * - aborted
     - 3 cycles after the last prefetch read was on ``bm_rd``, at least 1
       cycle after the abort
     - parked if the request alone aborted it, else idle.
       ``bm_pf_discard`` pulses in the next cycle with ``bm_pf_hold`` still
       high, ``bm_pf_hold`` low from the cycle after
   * - parked
     - ``csr_port_rst`` of the port, a dequeue on the express stream or of
       the same head on the other stream, ``tas_pf_valid`` low or
       ``tas_pf_release``
     - idle
   * - parked
     - ``csr_port_rst_req`` and ``csr_port_rst`` of the port low,
       ``bm_pf_hold`` low and ``tx_stream_busy`` of the express stream low
     - held, ``bm_pf_hold`` high from the next cycle

When the dequeue continues the copy, the queue charges settle as for any
dequeue of its kind (a cut-through copy settles at its read end), and the
context reads on from the next beat at once. Every cell whose last beat the
prefetch has read, the head cell and, for a frame of five beats or a
cut-through copy that held 8, its second cell, is finished then, one per
cycle ahead of any other cell finish. The stream reads busy until these are
done, and in the cycle after the dequeue at least. An aborted prefetch stops its reads in the
cycle of the abort. Once its last read beat has had 3 cycles to pass the edit
pipeline of ``wts_tx``, so that the first entry of the held frame is in the
output FIFO, it pulses ``bm_pf_discard`` while ``bm_pf_hold`` is still high
and lowers ``bm_pf_hold`` in the cycle after. A prefetch whose reads ended
long before is thus idle 2 cycles after its abort. Its reads have finished no
cell, so nothing else needs to be undone. A copy dequeued in the cycle of the
abort is loaded at once and reads from the next cycle, and its first beat
reaches the output FIFO only after the discard pulse.

Cut-through
~~~~~~~~~~~

The rule of the interface section is checked in the cycle after
``frer_dec``. The frame must have ``ct_ok`` set and an express ingress
stream, and every port of the decision's destination mask must pass these
checks, with ``tc = PORT_PCP_MAP[p][prio]``:

- ``PORT_CTRL.CUT_THROUGH`` of ``p`` is set;
- the speed code of ``p`` is at most that of the ingress port;
- ``CLASS_MAX_SDU[p][tc]`` is 0 or at least ``PORT_MAX_LEN[P] - 4``.

A frame that meets the rule is still stored and forwarded when no copy is
admitted, when the cut-through job FIFO (4 frames) is full at the commit, or
when an older frame of the same ingress stream is stored and not all its
copies have been enqueued yet. The last case keeps a cut-through copy from
overtaking an older copy of its own stream in a queue. A frame counts as
such an older frame from its commit until its last descriptor has left on
``bm_enq`` or its cells are returned.

Admission and its charges are the same as for a stored frame. At the commit
the frame's job goes into the cut-through FIFO, and its copies are sent on
``bm_enq`` with ``ct = 1`` and length 0, one per cycle in ascending port
order. The enqueue port serves the cut-through FIFO first, then the
scheduled and then the bulk replication FIFO, so a cut-through copy never
waits behind a stored one. Cut-through copies keep their commit order, and
so does every queue.

A cut-through read context follows the writer of its ingress stream. At the
dequeue it takes the number of beats written so far, or, if the frame has
already retired, the stored size from the end record at the head cell. From
then on it counts every beat the writer stores. For an egress port below
10 Gb/s it can read a beat in the cycle after the writer stored it. At
10 Gb/s it reads a beat only when the writer has stored the next one or
ended the frame, which banks the wait for the end record in ``wts_tx`` (see
its Transmission section). The last beat waits for the end record, unless
the frame was cut, so it leaves the buffer no earlier than the cycle after
the end record.

The writer cuts a frame only when it needs a new cell. A context that reads
the last slot of a cell before the writer has stored the next beat cannot
read the link yet, so it takes the next cell from the writer when the beat
is stored. If the writer cuts the frame there instead, the context reads a
marker beat: a last beat of one zero byte with ``err`` set, which reads no
data and finishes no cell. Such a context never shares its read.

.. list-table::
   :header-rows: 1

   * - Frame outcome
     - Last beat of every cut-through copy
     - Frame drop event at retirement
   * - good end record
     - ``err = 0``, valid bytes of the stored last beat
     - none
   * - bad end record (receive error or end-time drop reason)
     - ``err = 1``
     - the end record's reason
   * - cut after its commit (no free cell)
     - ``err = 1`` on the last stored beat, 32 bytes, or on a marker beat
       after it if the copy had read that beat before the cut
     - ``BUFFER_FULL``

In every case the cells are released by the copies as they are read and by
the walker pass after retirement, never returned directly. A cut-through copy dequeued with ``qm_deq_drop`` is read
to its end without output and without credits, because its frame may still
be arriving. Its context stays busy meanwhile.

A cut-through frame's cells count as used from its commit on, including the
cells allocated later. The reservation is settled at retirement as for a
stored frame that is enqueued. A cut-through copy gives back its queue,
port and pool charges when its last beat has been read, with ``cells`` the
number of cells it has read, instead of at the dequeue.

Admission
~~~~~~~~~

Admission runs once per decision, in the two cycles after ``frer_dec``. It
uses the occupancy counters as they stand in the cycle after the decision,
and it commits its charges at the end of the following cycle, so a decision
always sees every charge of the one before it. Let ``P`` be the ingress port
(``stream >> 1``) and:

.. list-table::
   :header-rows: 1

   * - Symbol
     - Value
   * - ``need``
     - ``ceil(PORT_MAX_LEN[P] / 128)`` cells, reserved per copy at the
       decision. When the frame already holds that many cells or more at
       the decision, ``need`` is one more than the cells it holds
   * - ``cells``
     - ``ceil(len / 128)`` for the stored length ``len``
   * - ``H``
     - headroom, ``3 * 2 * NUM_PORTS`` cells (72 in the full build)
   * - ``D``
     - descriptors, equal to ``NUM_CELLS``
   * - ``Rc``, ``Rd``
     - ``SCHED_CELL_RESERVE`` and ``SCHED_DESC_RESERVE``
   * - ``q``
     - the copy's queue, egress port ``p`` and class ``tc = PORT_PCP_MAP[p][prio]``
   * - ``sched``
     - ``PORT_SCHED_TC[p][tc]``

The counters are: ``Qc[q]`` and ``Qd[q]`` (cells and descriptors of queue
``q``), ``Pc[p]`` and ``Pd[p]`` (the same per port), ``Sc`` and ``Bc`` (cells
of scheduled and of bulk frames) and ``Sd`` and ``Bd`` (descriptors of
scheduled and of bulk copies). A limit of 0 means no limit.

A frame dropped by the decision, or one whose first beat found no free cell,
has no copies. For the other frames each destination copy goes through these
steps, and the first that fails gives its drop reason:

1. The egress port is in reset (``csr_port_rst[p]``): ``PORT_FLUSH``.
2. ``CLASS_CELL_LIMIT[q] != 0 and Qc[q] + need > CLASS_CELL_LIMIT[q]``, or
   ``PORT_CELL_LIMIT[p] != 0 and Pc[p] + need > PORT_CELL_LIMIT[p]``:
   ``ADMIT_CELLS``.
3. ``CLASS_DESC_LIMIT[q] != 0 and Qd[q] + 1 > CLASS_DESC_LIMIT[q]``, or
   ``PORT_DESC_LIMIT[p] != 0 and Pd[p] + 1 > PORT_DESC_LIMIT[p]``:
   ``ADMIT_DESC``.

Let ``nb`` and ``ns`` be the bulk and scheduled copies left after step 3. The
descriptor pools are then checked for all copies of the frame at once:

4. Bulk copies pass if ``Bd + nb <= D - Rd`` (with ``D - Rd`` taken as 0 when
   negative) and ``Sd + Bd + nb <= D``. Scheduled copies pass if
   ``Sd + Bd + nb' + ns <= D``, where ``nb'`` is ``nb`` if the bulk copies
   passed and 0 otherwise. Copies that fail: ``ADMIT_DESC``.
5. The frame is scheduled if any copy left is scheduled. A scheduled frame
   passes if ``Sc + Bc + need <= NUM_CELLS - H``. A bulk frame passes if
   that holds and also ``Bc + need <= NUM_CELLS - H - Rc`` (0 when
   negative). If the frame fails, every copy left is refused with
   ``ADMIT_CELLS``.

Bulk traffic can therefore never take the last ``Rc`` cells or ``Rd``
descriptors, while scheduled traffic can use the whole pool. Whatever the
registers, ``Sc + Bc`` never exceeds ``NUM_CELLS - H`` and ``Sd + Bd`` never
exceeds ``D``, so qm always has a free descriptor for an admitted copy. The
headroom ``H`` is never charged to any frame and covers the cells written
before the decision. Note that the bulk copies of a scheduled frame ride on
the scheduled pool.

After its decision a frame with admitted copies never holds more than
``need`` cells. A beat that would take one more cell cuts the frame as if no
cell were free (see Drops). This only happens when ``PORT_MAX_LEN`` of the
ingress port was raised while the frame was arriving.

Each admitted copy adds ``need`` to ``Qc[q]`` and ``Pc[p]`` and 1 to
``Qd[q]``, ``Pd[p]`` and ``Sd`` or ``Bd``. The frame adds ``need`` once to
``Sc`` or ``Bc``. When the frame retires:

- enqueued or cut through: every admitted copy and the frame's pool give
  back ``need - cells``;
- stored and not enqueued (bad end record, cut, or a full replication FIFO):
  every admitted copy gives back ``need`` and its descriptor, and the pool
  gives back ``need``.

When a stored copy is dequeued (sent or dropped), ``Qc[q]`` and ``Pc[p]``
lose ``cells`` and ``Qd[q]``, ``Pd[p]`` and ``Sd`` or ``Bd`` (by the
descriptor's ``sched`` bit) lose 1. A cut-through copy does the same when its
last beat has been read. ``Sc`` or ``Bc`` lose 1 for every cell freed by its
last copy. All counters are 14 bits wide and reset to 0.

The limits and reserves are read as 14-bit cell or descriptor counts. After
reset every limit register holds ``NUM_CELLS`` and both reserves hold
``NUM_CELLS / 8`` (see the csr section). A value of 0 turns the limit or
reserve off.

Drops
~~~~~

Drops are reported on ``bm_drop``, at most one event per cycle. An event
carries up to one frame drop and up to one copy drop per egress port:

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``PORT``
     - 4
     - Ingress port of the frame drop
   * - ``REASON``
     - 5
     - Reason of the frame drop
   * - ``FRAME``
     - 1
     - The event carries a frame drop
   * - ``QMASK``
     - 12
     - Egress ports with a copy drop, bit ``p`` for port ``p``
   * - ``QTC``
     - 3 per port
     - Class of the copy dropped at port ``p``, in bits ``[3p+2:3p]``
   * - ``QREASON``
     - 5 per port
     - Reason of the copy dropped at port ``p``, in bits ``[5p+4:5p]``

``wts_csr`` counts a frame drop once at its ingress port and reason, and every
copy drop once in the queue of its egress port and class. A frame is counted
as a frame drop when it is not forwarded at all for a reason that concerns
the whole frame. A copy is counted as a copy drop when it is refused or
discarded while other copies of the frame may still be forwarded. In
particular, a frame whose every copy is refused at admission gives copy drops
only, one per refused copy, and no frame drop.

.. list-table::
   :header-rows: 1

   * - Drop
     - When
     - Reason
   * - frame
     - decision with ``drop`` set
     - the decision's reason
   * - frame
     - decision of a frame whose first beat found no free cell
     - ``BUFFER_FULL``
   * - copy, every refused copy of the decision in one event
     - admission
     - ``PORT_FLUSH``, ``ADMIT_CELLS`` or ``ADMIT_DESC`` per copy
   * - frame
     - retirement of a frame with admitted copies that was cut after its
       decision
     - ``BUFFER_FULL``
   * - frame
     - retirement with a bad end record and admitted copies, stored or cut
       through
     - the end record's reason
   * - frame
     - retirement of a cut-through frame that was cut after its commit
     - ``BUFFER_FULL``
   * - frame
     - retirement while the replication FIFO of one of its pools is full
     - ``REPL_FULL``
   * - copy
     - dequeue with ``qm_deq_drop``, except that of a released prefetch that
       has read a beat (see Port reset)
     - ``PORT_FLUSH`` if the egress port is in reset, else ``QUEUE_MAX_SDU``

No event is ever lost, whatever the load, because no two drops compete for
one field of an event:

- The frame drop of a decision leaves 2 cycles after ``frer_dec`` and the
  frame drop of a retirement 1 cycle after the retirement. Retirement pauses
  in the cycle after a decision that drops its frame, so the two never meet.
- The refused copies of a decision all leave in its own event, 2 cycles after
  ``frer_dec``.
- A drop dequeue is held for its egress stream until a cycle in which the
  decision has no refused copy at that port. The express stream of a port
  goes before its preemptable stream. ``bm_rd_ctx_free[s]`` stays low until
  the event has left, so each stream holds at most one.

A frame whose copies are all refused at admission has its remaining beats
discarded, and its cells are returned when it retires. A frame that finds no
free cell in mid-frame, or that would grow past its reservation, is cut: its
later beats are dropped and its cells are returned at retirement.

Buffer exhaustion
~~~~~~~~~~~~~~~~~

``BUFFER_FULL`` is reached in two ways.

A frame that grows past its reservation is cut. You can drive this at the
ports as follows. Set ``PORT_MAX_LEN`` of a 1 Gb/s ingress port to 256, so
``need`` is 2 cells. Send a 1,000-byte frame to a store-and-forward port.
Its decision arrives while fewer than 128 bytes have been received. About
500 cycles after its first word, well before its 256th byte, write 2000 to
``PORT_MAX_LEN``. The frame is then received whole, but ``wts_bm`` cuts it
at its third cell. No copy leaves, and the frame counts once as a
``BUFFER_FULL`` frame drop at its ingress port. A cut-through frame cut the
same way leaves its 256 stored bytes and then one zero byte that carries the
error marker.

The free list can also run empty. The pool limits keep ``NUM_CELLS - H``
cells for admitted frames, and the headroom ``H`` must hold every cell that
is not charged. These are the cells written before the decision, the cells
of frames that the decision dropped or whose copies were all refused until
they retire, and the cells of returned frames that the walker has not yet
freed. With static registers these stay below ``H`` at the rates of the
ports, so ``BUFFER_FULL`` from an empty free list is not expected at the
ports, and you should use the sequence above to test the drop. In the unit
testbench the free list is emptied by holding the decisions while frames
keep arriving, which ``wts_bm`` allows because it only relies on the first
beat coming before the decision.

Port reset
~~~~~~~~~~

While ``csr_port_rst[p]`` is high, new copies to port ``p`` are refused
with ``PORT_FLUSH``. Stored copies that qm drains as drop dequeues are
released by the walker, and cut-through copies are read to their end without
output. ``bm_port_flushed[p]`` is high when no admitted copy to ``p`` is
waiting, queued or being read and no drop event of the port is waiting, which
is ``Pd[p] = 0`` and both read contexts of the port idle. It is also high
outside reset when the port holds nothing.

Held copies follow ``wts_tx``, which empties the output queues of the port
from the rise of ``csr_port_rst_req[p]`` even if the request falls before the
port enters reset. While ``csr_port_rst_req[p]`` or ``csr_port_rst[p]`` is
high, no copy of port ``p`` is held, and every copy of the port that is held
with ``bm_pf_hold`` high is aborted, also when its own dequeue comes in that
cycle. Its held beats leave the output queue uncounted. A released prefetch
(``bm_pf_hold`` low) is aborted neither by the request nor by
``csr_port_rst``, only by a dequeue. ``wts_tx`` treats its beats as a queued
frame that it discards or cuts and counts, and a dequeue that is not a drop
takes the copy over as usual. When the port enters reset first, the copy comes
as a drop dequeue. It then gives no copy drop on ``bm_drop`` if the prefetch
has read a beat, because ``wts_tx`` has counted the copy, and the
``PORT_FLUSH`` copy drop otherwise. Its cells are released as for any drop
dequeue. Admission and the drop reason of a drop dequeue follow
``csr_port_rst`` only.

A copy that the request alone aborts is parked after its ``bm_pf_discard``
pulse. The request alone means that in the cycle of the abort
``csr_port_rst[p]`` is low, no dequeue comes on the stream or with the same
head on the port's other stream, and a prefetch still has its choice without
a release. A prefetch descriptor taken, or a cut-through copy opened, while
``csr_port_rst_req[p]`` is high is parked at once, because neither would come
again after the request. A parked copy keeps its read context loaded and
reads nothing, and a parked cut-through copy goes on following its writer, so
it may still be written. The copy is held again in the first cycle in which
``csr_port_rst_req[p]`` and ``csr_port_rst[p]`` are low, its ``bm_pf_hold``
is low and ``tx_stream_busy`` of its stream is low. ``bm_pf_hold`` rises in
the next cycle, and the copy reads its held beats again from its head cell,
as many as it would hold without the request, so its dequeue takes it over
and its frame starts as it would without the request. A request that rises
again aborts and parks it again.

``csr_port_rst[p]``, a dequeue on the stream or with the same head on the
port's other stream, and for a prefetch ``tas_pf_valid`` low or
``tas_pf_release``, end a parked copy. It is then read again from its head
when it is dequeued, so it leaves whole or is discarded and counted by
``wts_tx`` like any other dequeued copy.

Latencies
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Path
     - Cycles
   * - ``frer_dec`` to the admission charge
     - 2
   * - ``frer_dec`` of a cut-through frame to its first ``bm_enq``
     - 4 when the cut-through FIFO is empty
   * - k-th copy of that frame
     - 4 + (k - 1), so the eleventh copy of a broadcast leaves 14 cycles
       after ``frer_dec``
   * - ``frer_end`` of a frame whose decision and last beat are in, to its
       first ``bm_enq``
     - 4 when its stream wins retirement at once and its replication FIFO and
       the cut-through FIFO are empty
   * - k-th copy of that frame
     - 4 + (k - 1)
   * - ``qm_deq`` to the first ``bm_rd`` beat of the copy
     - 2 with a credit and no other stream eligible, and for a cut-through
       copy once its second beat is written or its frame has ended. 3 for
       a cut-through copy whose frame has retired
   * - ``frer_dec`` of a cut-through frame to its opened copies loaded
     - 3 when no cut-through dequeue or prefetch uses the writer lookup in
       that cycle, at most 6
   * - Opened copies loaded to their first shared read
     - 1 when the writer has stored the second beat
   * - ``qm_deq_valid`` of a held copy to ``bm_pf_hold`` low
     - 1
   * - ``rst_n`` rising to ``bm_init_done``
     - ``NUM_CELLS`` + 1 (count RAM sweep)

Retirement serves one stream per cycle, round-robin among streams whose
oldest frame is complete, and skips the cycle after a decision that drops its
frame. The enqueue port serves cut-through, scheduled and
bulk jobs in that order, and a multicast job emits its copies in ascending
port order.

Assumptions on the other units
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

- Decisions come at most every second cycle and never in the cycle of an end
  record. A frame's first beat arrives before its decision, and a stream has
  at most four frames waiting for retirement.
- qm dequeues stream ``s`` only while ``bm_rd_ctx_free[s]`` is high,
  including drop dequeues of a port flush.
- tx returns one ``tx_credit`` pulse per beat and never more than
  ``WTS_TX_CREDITS`` per stream.

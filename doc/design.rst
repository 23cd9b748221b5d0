Winterthur-TSN design
=====================

Winterthur-TSN is a shared-buffer, output-queued switch in one core clock.
Frames enter on 24 ingress streams (an express and a preemptable stream per
port), are written once into a cell buffer, get a forwarding decision made on
their first 64 bytes, and leave through per-port queues. Three flows never
wait on each other. Data beats go from ``wts_rx`` straight into the buffer.
Tokens go through the header pipeline, which has a fixed latency and never
stalls. Descriptors go through the queues to the egress, which pulls data
from the buffer at its own pace. This document describes how the units meet.
What you see at the ports and registers is in ``interface.rst``.

.. code-block:: text

    rx streams (24 x 64 bit)
        |
     wts_rx ---- beats, 256 bit, 1 per cycle ----------------------> wts_bm (write)
        |                                                              |
        | header and end tokens, 2-cycle slots                         | cells, links,
        v                                                              | counts, frame info
     wts_prs --+--> wts_fdb ----------------+                          |
               +--> wts_psfp --> wts_frer <--+--- decision, end ------> wts_bm (commit)
                                                                       |
                                               copies, 1 per cycle     v
                                                                    wts_qm (96 queues)
                                                                       | 1 dequeue per cycle
                                         wts_tas + wts_pre (selection per egress stream)
                                                                       |
     tx streams (24 x 64 bit) <--- wts_tx (edit, gearbox) <--- wts_bm (read, 1 beat per cycle)

     wts_ptp: time to rx, psfp, frer, tas, tx       wts_csr: AXI4-Lite, tables, counters, irq

Shared definitions
------------------

Every unit and the testbench include ``rtl/include/wts_defs.vh`` (widths,
record layouts, drop reasons, pipeline latencies) and
``rtl/include/wts_regs.vh`` (register map, table identifiers and
operations). Records between units are packed vectors, and a field is read as
``rec[WTS_X_LSB +: width]``. Byte ``i`` of a frame is in bits ``[8i+7:8i]``
of every data bus. MAC addresses inside records keep their first byte on the
wire in bits ``[47:40]``. Stream ``s`` is ``2*port`` for express and
``2*port+1`` for preemptable.

Beats and tokens
----------------

``wts_rx`` holds the first 64 bytes of each frame in its staging and issues
nothing until byte 64 (FCS included) has arrived, so runts never reach the
buffer. It then sends beats of 32 bytes on the beat bus, at most one per
cycle. Every beat but the last of a frame is full. The FCS is removed. The
buffer always accepts a beat.

The header pipeline runs in two-cycle slots, marked by ``rx_slot_first``. A
header token may only be issued in the first cycle of a slot and an end token
only in the second. For one stream, tokens come in frame order, and a frame's
end token comes after its header token and before the next frame's header
token. The first beat of a frame reaches the buffer no later than its header
token is issued.

Header pipeline
---------------

Every stage has a fixed, even latency, so the slot phase is the same
everywhere and a stage that sees a header record in cycle ``t`` knows that the
next can come at ``t+2`` at the earliest. Tables on single-port RAMs are read
in fixed phases of the slot, and management, learning and aging use cycles
that no token needs.

.. list-table::
   :header-rows: 1

   * - Record
     - From
     - Cycles after its input
   * - ``prs_ph``, ``prs_end``
     - ``wts_prs``
     - 6 after ``rx_hdr`` and ``rx_end``
   * - ``fdb_fr``
     - ``wts_fdb``
     - 6 after ``prs_ph``
   * - ``psfp_sf``, ``psfp_end``
     - ``wts_psfp``
     - 4 after ``prs_ph`` and ``prs_end``
   * - ``frer_dec``, ``frer_end``
     - ``wts_frer``
     - 8 after ``prs_ph`` and ``prs_end``

The decision therefore leaves 14 cycles after the header token, and a frame's
end record never leaves before its decision. ``wts_frer`` merges the parsed
header, the forwarding result and the filter result into the decision record
and applies the drop reason order of ``interface.rst``.

Buffer, queues and egress
-------------------------

``wts_bm`` allocates cells as beats arrive and keeps per-stream write
contexts with the frames waiting for their decision and end record. At the
decision it admits each copy against the queue, port and pool limits for
cells and descriptors, and settles to the real size at the end record. Copies
go through replication FIFOs to ``wts_qm``, one enqueue per cycle, cut-through
copies first, then scheduled ones, then bulk. A store-and-forward copy is
enqueued when the end record is good, and a cut-through copy at the decision.

``wts_qm`` accepts every enqueue (admission has reserved the descriptor) and
grants at most one dequeue request per cycle. ``wts_tas`` requests a dequeue
for an egress stream only when the buffer's read context for that stream is
free, choosing by strict priority among candidate classes.
``pre_tc_pmac`` tells it which classes belong to the preemptable stream.
``wts_bm`` reads each copy into ``wts_tx`` on one read port, at most one beat
per cycle, within the credits that ``wts_tx`` returns (``WTS_TX_CREDITS`` beats
per stream). ``wts_tx`` edits the frame in one shared pipeline, then packs it
into per-stream output FIFOs and 256-to-64 gearboxes.

Registers, tables and counters
------------------------------

``wts_csr`` terminates AXI4-Lite, holds the plain registers and drives them to
the units as configuration buses. Units with registers of their own (time
base, egress timestamps, gate control, stream filters, replication) get the
access over a register bus: a one-cycle request with a one-hot unit select,
answered by a one-cycle acknowledge one or more cycles later. Tables are
reached through the table engine over a table port with the same handshake.
Only the owner of a table identifier answers, and it answers only after its
own initialization sweep. Statistics arrive as one-cycle event records from
``wts_rx``, ``wts_tx``, ``wts_bm``, ``wts_psfp`` and ``wts_frer``, at most one
per cycle from each source, and ``wts_csr`` counts every one.

Per-port reset
--------------

``csr_port_rst_req`` follows ``PORT_RESET``. ``wts_tx`` ends an open transmit
frame of that port with an error-marked word and raises
``tx_port_quiesced``. ``csr_port_rst`` then holds the port in reset in every
unit until software clears the request and ``wts_bm`` reports that no queued
copy of the port is left (``bm_port_flushed``). ``wts_qm`` drains the port's
queues as drop dequeues, and ``wts_bm`` releases their cells.

Preemption control (wts_pre)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The preemption control decides per port which traffic classes use the
preemptable MAC stream. Preemption is active on port ``p`` when
``PORT_CTRL.PREEMPT_EN`` is set and ``mac_verify_status`` of the port reads
disabled (0) or succeeded (2). A class uses the preemptable stream when
preemption is active and its bit in ``PORT_PREEMPT`` is set (1 =
preemptable). Every other class, and every class of a port without active
preemption, uses the express stream.

Outputs
^^^^^^^

Every output is registered, so it follows its inputs one cycle later.

.. list-table::
   :header-rows: 1

   * - Output
     - Value
   * - ``pre_tc_pmac[p*8+tc]``
     - Active and class ``tc`` preemptable
   * - ``pre_active[p]``
     - Active, shown in ``PORT_STATUS.PREEMPT_ACTIVE``
   * - ``mac_hold_req[p]``
     - Active and ``tas_gate_hold[p]``, and the port is not in reset

Mode changes
^^^^^^^^^^^^

A change of the enable, of the verify status or of the preemptable classes
changes ``pre_tc_pmac`` one cycle later. The transmission selection applies
the new map once every stream that loses a class has ended its frames, and
meanwhile serves the classes that stay where they are (see the section of
``wts_tas``), so no frame is ever split across the two streams and no class
is served by both selectors at once. A frame already granted keeps the
stream it was granted on until its last word, even when preemption stops
while it is in flight.

A port in reset releases its hold request, so the error-marked last word of
an interrupted frame can reach the MAC.

Hold request
^^^^^^^^^^^^

The gate sequencer of ``wts_tas`` times the hold request from the list's
set-and-hold and set-and-release entries, advanced by ``PORT_HOLD_ADVANCE``
and ``PORT_RELEASE_ADVANCE``. Both registers hold nanoseconds (bits 15:0).
An entry that starts at time ``t`` changes ``mac_hold_req`` in the first cycle
whose ``ptp_time`` (fraction ignored) is at or after ``t`` minus the advance,
when preemption is active on the port. The section of ``wts_tas`` gives the
complete rule. ``tas_gate_hold`` runs one cycle ahead of ``mac_hold_req``
because this unit registers it.

While preemption is not active, ``mac_hold_req`` is low, and it follows
``tas_gate_hold`` again one cycle after preemption becomes active.

Suspended preemptable frame at a gate close
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The merge sublayer suspends a preemptable frame by holding ``tx_p_tready``
low while express frames pass, or while the hold request is set. The frame
keeps its words in the output FIFO of the preemptable stream and its read
context, and it resumes with the next word when ``tx_p_tready`` returns,
whatever its gate did meanwhile. It is sent once, whole and in order, and a
gate that closes under it does not end it.

The preemptable frames granted behind it are not started by the gate of the
suspended frame. The start control of ``wts_tas`` lets each of them load its
first word only while the gate of its own class is open (see the section of
``wts_tas``), so the next preemptable frame of a class whose gate closed
waits for the gate to open again, and the frames behind it wait with it. A
preemptable request that the selector raised while the gate was open and that
is granted after the gate closed waits in the same way.

The hold request keeps following the list with its advances while a frame is
suspended. A change of the verify status between frames changes
``pre_tc_pmac`` as described under Mode changes, and the selectors take the
new map when the preemptable stream, which loses its classes when preemption
stops, is next idle. The suspended frame keeps its stream, and the stream
does not count as idle until it has ended. Express classes go on meanwhile.

.. list-table::
   :header-rows: 1

   * - Test or run
     - Covers
   * - ``egress_pmac_gate``
     - Four preemptable frames of class 0 are granted while their gate is
       open and held back by a suspended stream until the gate has closed.
       None starts before the gate opens again, and all four start then
   * - ``wts_tas_start_chk`` (bound)
     - In every test, no preemptable frame has its first word valid in a
       cycle in which the gate of its class is closed
   * - ``wts_pre_chk`` (bound)
     - In every test, the class map, the active state and the hold request
       one cycle after their inputs

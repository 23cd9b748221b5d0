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
the new map only at a frame boundary of the whole port (see the section of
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

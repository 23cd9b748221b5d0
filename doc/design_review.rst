Design review
=============

The plan was reviewed before any RTL was written, by reviewers who had not
taken part in it and read only the requirements and the plan. They worked
concrete cases through it step by step and reported only faults they could
show. A second review of the plan later added the cases R1 to R4. The cases
S1 to S5 were found later, without a review, by working the gate target, the
guard-band invariant and the special cases of scheduled transmission in the
requirements through the design. The cases V1 to V4 were found by reading
the RTL of the shared reads, the opened cut-through copies and the head
cache line by line against the specification. The cases E1 to E4 were found
by reasoning about the egress path for faults that would hang a port or
keep a copy for good, the case E7 by reasoning about a reset request
withdrawn while a copy is held, the case E8 by measuring the express
start after such a request, the case E9 by measuring the express start of a
cut-through copy committed behind another express frame, and the case E10
by reasoning about a released prefetch in a port reset. The cases A1 to A5 come from a review of the move of
the receive staging, the output FIFOs and the held times into RAM and
offsets. The case K1 was found by reasoning about the counter engines
against the event rates of the receive unit, and the case K3 by reading the
RTL of ``wts_frer_stat`` against those of the recovery unit, and the case
K4 by measuring the cut-through latency at every port speed, and the case
K5 by working the latency target through the transmit contract. The case T1
comes from the timing of the full-size synthesis. The table keeps every
finding with its failing case, its severity, the fix and the test or run
that covers it. A test named here as not written yet is listed in
``doc/known_issues.rst`` as well.

.. list-table::
   :header-rows: 1
   :widths: 4 30 7 30 29

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - Twelve ports each send a preemptable frame and class 7 opens on all of
       them in one cycle. One read port and one dequeue per cycle put port
       k's first express word at cycle 4 + k.
     - high
     - The first five beats of each port's next express frame, past its
       head cell where the frame is longer, are prefetched ahead of the gate
       event, chosen with the coming event of the lookahead window, and
       fetched again when the queue head or the choice changes. Five beats
       meet the start rule of ``wts_tx`` whatever the edits remove.
       Eligibility only releases the held frame, and the dequeue bookkeeping
       follows.
     - ``egress_express_all`` passes: class 7 opens on all twelve ports in
       one cycle during preemptable frames, every port's frame is fetched
       ahead and released with its request, and every express frame starts
       3 cycles after the opening. ``tx_held`` passes.
       ``top_express_all_ports`` passes: class 7 opens on all twelve ports in
       one cycle while each port sends a 1,500-byte preemptable frame, and
       the 64-byte, 300-byte and 600-byte express frames, whose VLAN tag
       every port pops, all start 3 cycles after the opening (36 frames).
   * - 2
     - Twelve aligned express frames reach byte 64 together. One header per
       two-cycle slot makes the last one wait 22 cycles, 74 cycles in all.
     - high
     - Express header tokens beat preemptable ones, the header pipeline takes
       14 cycles, commit and enqueue 6, and the slot wait has its own budget
       line.
     - ``rx_unit`` (twelve express frames at byte 64 in one cycle, every
       header token within 11 slots) and ``top_ct_aligned`` (every first
       word within 62 cycles of its 64th byte) pass.
   * - 3
     - A 10 Gb/s frame has about 266 bytes, three cells, in the buffer before
       its decision, more than the planned headroom.
     - high
     - Headroom of three cells per stream.
     - ``system_headroom`` (scheduled traffic while bulk fills the shared
       pool on every stream, 194 of 194 scheduled frames delivered),
       ``top_sched_pools`` (1,996-byte bulk on both streams of every port
       fills the bulk cell pool while scheduled frames arrive on every stream
       and split frames are held on two ports, 288 of 288 scheduled frames
       delivered, no ``BUFFER_FULL``) and ``bm_admission``.
   * - 4
     - 64-byte bulk broadcasts behind closed gates take 12% of the cells but
       every descriptor, so scheduled frames find no descriptor or a full
       replication FIFO.
     - high
     - Admission counts descriptors like cells with a reserved pool for
       scheduled classes. Scheduled and bulk copies have separate replication
       FIFOs, and the enqueue port serves cut-through and scheduled copies
       first.
     - ``system_sched_bulk`` (64-byte broadcasts to held ports use up the
       descriptors while 160 of 160 scheduled frames are delivered),
       ``top_sched_pools`` (64-byte broadcasts behind closed class 0 gates use
       up the bulk descriptors, 891 copies refused, 20 of 20 scheduled frames
       delivered) and ``bm_admission``.
   * - 5
     - Class 0 has a maximum SDU of 256 on a cut-through port. A 1,500-byte
       frame starts 0.2 us before its gate closes and runs 1 us into the next
       window.
     - high
     - A frame is cut through only if the maximum SDU of its class on every
       destination is at least the ingress port's maximum frame length.
     - ``top_ct_small_sdu`` passes (the frame is stored, and every frame
       behind the class gate starts with its gate open and fits before it
       closes).
   * - 6
     - The correction field of an untagged Sync leaves in the third word, two
       cycles after the first word is accepted, but the egress time
       arithmetic takes several stages.
     - high
     - The constant part is formed when the frame info is read, and a
       pipeline fed by the lead value adds each coming cycle's time, so
       acceptance only freezes the value.
     - ``tx_ptp_back_to_back`` (MAC ready every cycle, every tag and R-TAG
       layout, checked to the bit) and ``tx_ptp_random``. ``top_one_step``
       passes (every tag layout and R-TAG insertion at the top, MAC ready
       every cycle and at random, checked to the bit and by tshark).
   * - 7
     - A per-port reset while ``tready`` is low either drops valid before the
       handshake or keeps offering a word in reset. After the reset the MAC
       joins the next words to the old frame.
     - high
     - A per-port reset first ends the frame with an error-marked word held
       until accepted. The MAC wrappers share ``rst_n`` and discard open
       frames on it.
     - ``system_port_reset``, ``system_core_reset``, ``system_cells``,
       ``top_core_reset``, ``top_port_reset`` and ``tx_port_reset``.
   * - 8
     - Four ways of the stream identification table in one single-port RAM
       need eight reads per header against two per slot.
     - high
     - The ways sit side by side in one wide word. The null key is read in
       the slot's first cycle and the source-MAC key in its second.
     - ``hdr_sid`` (a lookup in every slot with 1,024 streams installed) and
       ``system_sid_linerate`` (line-rate headers with stream identification
       entries for a share of the streams).
   * - 9
     - With a past base time and 100 ns left in the cycle, a radix-2 divide
       of an 80-bit time finishes after the boundary.
     - high
     - The change takes effect at the first boundary at or after the request
       plus a fixed setup time of 2,000 ns, and the divider is at least
       radix 4.
     - ``tas_gcl`` (change time in the past, mid-cycle, 1 ns inside and
       exactly at the setup time, all 12 ports queued on the divider in
       ``tas_gcl_full``).
   * - 10
     - After a switchover the admin bank holds the previous operational
       list, so a later change of only the base time reinstalls the old list.
     - medium
     - The new operational list is copied back into the admin bank in idle
       RAM cycles.
     - ``tas_gcl`` (admin list read back after a switchover, then a change
       with only the base time moved).
   * - R1
     - A Sync arrives at 100.000000 s and waits 10 us. Meanwhile the time
       base is stepped back by 1 s. Subtracting the ingress timestamp from
       the egress time adds -0.999990 s to the correction field.
     - high
     - Residence is measured with a free-running counter that uses the same
       increments but is never stepped. Its ingress value travels in the
       frame info. Reported timestamps still use the stepped time.
     - ``ptp_unit`` checks that steps never reach the residence counter, and
       ``tx_ptp_back_to_back`` steps the time base while one-step frames
       wait. ``top_one_step_step`` passes (a 1 s backward step through the
       time base registers while frames wait behind held MACs).
   * - R2
     - Software writes entry 200 of the admin list while the copy-back after
       a switchover is at entry 50. The copy later overwrites it with the old
       value.
     - high
     - A table access to the admin list of a port stays busy until its
       copy-back has finished, and no configuration change starts before
       then.
     - ``tas_gcl`` (a write to entry 200 during the copy-back is held and
       keeps its value) and the proof ``dv/formal/tas/wts_tas_gcl.sby``.
   * - R3
     - 1,024 streams in 512 sets of four ways overflow about 5% of the sets,
       so about 38 streams cannot be installed.
     - high
     - The table is two halves of 512 sets by two ways with independent
       hashes, read in parallel, and software can move an entry between its
       two places.
     - ``hdr_sid`` (1,024 random streams, every one placed and found).
   * - R4
     - The last of twelve aligned headers is a cut-through multicast to
       eleven idle ports. One enqueue per cycle makes the eleventh copy leave
       at 70 cycles, and earlier multicast copies can stand ahead of it.
     - high
     - Cut-through copies are enqueued ahead of all others, and the header
       pipeline takes 14 cycles, so the eleventh copy is within 60 cycles.
       The read side opens the copies of a cut-through decision on their
       idle streams at the commit, reads each beat once for all of them and
       holds it in every stream's FIFO, and each dequeue only releases its
       copy (see the cut-through budget in ``doc/design.rst``).
     - ``bm_ct_r4`` (the eleventh copy is enqueued 10 cycles after the
       first and 14 after the decision, with no stored copy between them),
       ``bm_ct_group`` and ``tx_group`` pass. ``top_ct_multicast`` passes:
       every one of the eleven copies starts within 59 cycles of the 64th
       byte from port 11 and within 60 from port 8.
   * - S1
     - The time base is stepped back by 1 ns while a gate is open. The time
       still advances by 1.6 ns in that cycle, so a step found from the time
       values is not seen and the list runs on with the old phase.
     - high
     - Every step command raises a step event of ``wts_ptp``, aligned with
       the first lead and distributed time after the step, which re-anchors
       the gate lists and the stream gates. The detectors that guessed a
       step from the time values are removed.
     - ``top_sched_steps`` passes (backward steps of 1 ns, 4,000 ns and 1 s
       while a gate is open, a forward step across a pending change time,
       against the model in every cycle), as do ``tas_gcl`` and
       ``hdr_sgate`` at unit level.
   * - S2
     - A list of 256 entries of 100 ns keeps class 3 open in every entry. A
       1,518-byte frame needs 1,230 ns at 10 Gb/s but the guard band sees
       four events (400 ns) ahead, so the frame never starts. A hold advance
       longer than three entries comes late.
     - high
     - A scan of each new list finds the classes open in every entry, which
       the guard band never closes. Hold and release run the list again on
       the lead time plus each advance, so advances of any length act on
       time. A close tracker keeps the next close of every class, reading
       the list ahead of the lead time one entry at a time in its own walk
       context per class, up to 65,536 ns ahead, and the guard band takes
       its eight close times in place of the four lookahead events.
     - ``top_sched_long_open`` passes: the class 2 frames ready 5 us before
       a close 200 entries ahead start, the 1,518-byte frames under the
       256-entry list, the hold advance of many entries and the switchover
       pass. ``tas_gcl_long`` passes: class 5 fits as its true next close
       gives in every checked cycle, across a switchover.
   * - S3
     - An express frame decided to fit with a start 100 ns after the
       decision gets its first word later (a contended read port, a
       cut-through copy waiting for its ingress, a MAC that is not ready),
       and ends after its gate closes.
     - high
     - The selection gives every express frame decided under the guard band
       a latest start time, and ``wts_tx`` loads no first word after it. A
       late frame waits for its class to fit again and is counted in
       ``LATE_FRAMES``.
     - ``wts_guard_band_chk`` at the MAC interface runs in every top-level
       test and finds no violation, ``top_gate_list``, which it failed before
       the fix, included. ``egress_late_start`` and the bound checker
       ``wts_tas_start_chk`` pass.
   * - S4
     - Under a running list the express selector waits for its stream to be
       idle before the next frame, about 15 cycles per frame, so short
       express frames at 10 Gb/s lose line rate.
     - medium
     - The guard band plans the next frame behind the express wire bytes
       that the MAC has not taken, so selection runs ahead of the MAC as it
       does without a list.
     - ``system_linerate_gcl`` (MAC busy share with lists on every port
       against the run without) and ``egress_express_gap`` pass.
   * - S5
     - A preemptable frame is suspended by the merge sublayer when its gate
       closes. The next frame of its class, already granted, starts after
       the suspended one ends although its gate is closed, and so does a
       preemptable request granted after the close.
     - high
     - The start control lets a preemptable frame load its first word only
       while the gate of its class was open two cycles before. The
       suspended frame keeps its read context and output FIFO and resumes
       whole.
     - ``top_sched_pmac_close`` passes (frames suspended across a gate
       close resume intact, once and in order, no preemptable frame starts
       on a closed gate, and the hold follows the model), as does
       ``egress_pmac_gate``.
   * - V1
     - A cut-through frame grows past its reservation after its decision
       and is cut at its third cell. Its readers, opened or dequeued while
       the writer runs, present the last stored beat with the byte count
       that an older frame left in the same frame entry (5 bytes instead of
       32), so the copies lose stored bytes. A copy dequeued after the frame
       retired takes a full beat from the end record.
     - low
     - A reader of a cut frame presents its last beat as a full beat.
     - ``bm_ct_cut`` failed on every copy before the fix and passes.
   * - V2
     - A held copy (express prefetch or opened cut-through copy) reads the
       last beat of a cell in the cycle in which another copy is dequeued
       on its stream. The abort and the load of the new copy take that
       cycle, and the link that the held read fetched lands in the next one
       and replaces the head cell of the new copy, which then reads the held
       frame's next cell as its own and finishes cells it does not own.
     - high
     - The link of a read is followed only by a context that was not loaded
       in the cycle of the read.
     - ``bm_ct_abort`` (a stored copy dequeued at every offset across the
       reads of a held copy) failed with an unknown frame and a decrement of
       a free cell before the fix and passes.
   * - V3
     - A copy whose edits remove bytes (a popped tag or a stripped R-TAG)
       has read its first beat, which waits in the carry of the edit
       pipeline with no FIFO entry written, when its port enters reset. The
       reset ends the frame there, and neither the first-beat drop nor the
       FIFO head counts it, so ``TX_DISCARDS`` misses the copy.
     - medium
     - The edit pipeline flags a frame that a port reset ends before its
       first entry, and the stream counts it unless it is a held frame or
       what a discard left of one.
     - ``tx_port_reset_lagged`` (one discard event short before the fix)
       and ``tx_port_reset_discards`` pass. Seeds 202, 204 and 205 of the
       same test missed one copy each before the fix.
   * - V4
     - A frame held ahead of its dequeue is in the output FIFO when its port
       enters reset. The stream counts it in ``TX_DISCARDS`` as it drains
       the FIFO, and the buffer manager then aborts the held copy and
       flushes it from its queue with ``PORT_FLUSH``, so the copy counts
       twice.
     - medium
     - The stream does not count a held frame at the FIFO head.
     - ``tx_held_reset`` (a held frame in a port reset on every port) failed
       with one discard event per held frame before the fix and passes.
   * - E1
     - A cut-through copy is opened in the cycle after its own copy was
       dequeued on the other stream of its port, after a class map change.
       No dequeue of its stream aborts it, so it stays held until the next
       dequeue there, which never comes if the traffic stops.
     - high
     - The opening forgets the copy of every port that is dequeued while it
       waits. The opening ends at most 5 cycles after the decision and the
       first dequeue of a copy comes at least 7 cycles after it, so the case
       cannot occur with the present queue manager, and the check keeps it so
       whatever that latency. ``wts_bm_open_chk`` asserts it.
     - ``bm_ct_map`` (a cut-through copy to port 1 whose class moves to the
       other stream at every offset from 0 to 16 cycles after its decision,
       the selection following 0, 3 or 6 cycles later, both directions, no
       traffic after it, then 300 multicast cut-through frames under random
       map changes with dequeues 1 cycle after they are chosen) passed
       before and after the change. Every copy leaves and the buffer is idle
       within 14 cycles of the end record, against a bound of 120.
   * - E2
     - An express prefetch is released after its choice changed but before
       its dequeue, and is counted twice in a window of about 2 cycles.
     - medium
     - None needed. A choice cannot change without a fall of
       ``tas_pf_valid``, which aborts the held prefetch in that cycle unless
       the release comes with it, so a release only ever meets a prefetch of
       its own class. A prefetch descriptor is loaded only while the choice
       still names its class.
     - ``bm_pf_window`` (a held prefetch of class 6 whose choice falls after
       a dwell of 0 to 8 cycles, released with the fall or followed by a
       choice of class 5 released 2 to 10 cycles after the fall, before or
       after its prefetch is loaded, with the dequeue 1 to 3 cycles after the
       request) passes: every copy leaves once, every held frame is released
       or discarded once and the buffer is idle after every case.
   * - E3
     - ``CLASS_MAX_SDU`` of a class is lowered below the length of a queued
       stored frame while the gate of the class is closed. The frame is
       discarded only when the gate opens, and until then it holds its queue
       and is counted nowhere as an overrun.
     - high
     - A stored head above ``CLASS_MAX_SDU`` is discarded at the head of its
       queue whatever its gate, shaper, guard band and start list, and
       ``wts_tas`` reports each such discard as a transmission overrun of its
       port and class on ``tas_overrun_valid``. A cut-through head is never
       discarded by length.
     - ``egress_overrun`` (frames of 1,000 bytes at the head of an express
       and a preemptable class behind closed gates, ``CLASS_MAX_SDU`` lowered
       to 500) discarded both 7,466 cycles after the change, when the gates
       opened, before the fix, and 2 and 3 cycles after it now, with one
       overrun event per class and the 100-byte frames behind them sent when
       their gates open.
   * - E4
     - The verify status or ``PORT_PREEMPT`` changes the class map while a
       preemptable frame is suspended. The selectors take a new map only on
       an idle port, so both stop, and an express frame whose gate opens
       waits for the suspended frame to end.
     - high
     - Only a stream that loses a class drains. The moving classes wait, the
       other classes and the express prefetch go on, and the new map is taken
       once every losing stream is idle.
     - ``egress_map_change`` (both kinds of change 300 ns before class 7
       opens, with a 1,500-cycle preemptable frame on the MAC) measured the
       express start 539 cycles after the opening before the fix and 3
       cycles after it now, against a bound of 4.
   * - E5
     - ``CLASS_MAX_SDU`` of an express class falls below its prefetched head
       in the cycle before the selector requests it. The request then
       discards the head, but the prefetch is released with it, so the
       buffer manager hands the held frame to ``wts_tx``, which starts a
       frame that has no entry in the start list.
     - high
     - The selector releases a prefetch only for a request that sends. A
       discard request leaves the prefetch held, and the fall of the choice
       aborts it.
     - ``egress_discard_offsets`` (the maximum SDU lowered at every cycle
       offset from 8 before to 8 after the request of a prefetched head,
       ``a_release_sends`` of the selection checker on every release) passes,
       and fails with ``a_release_sends`` on a copy of the RTL with the old
       release rule. ``top_tx_overrun`` passes.
   * - E6
     - A stored express head is not above ``CLASS_MAX_SDU`` but longer than
       every window of its class, or a late express frame no longer fits any
       window of a list installed after its decision. Neither ever fits, so
       the queue, or the whole express stream behind the late frame, waits
       until ``GATE_ENABLE`` is cleared.
     - high
     - The scan of a new list also measures the longest window of every
       class, joined across the cycle end, and the switchover takes the
       windows with the list. Converted to bytes at the port speed, they
       give the operational maximum SDU (``OPER_MAX_SDU``). An express head
       above it is discarded at the head, and a late frame above it is
       dropped by ``wts_tx`` on ``tas_start_drop``, both counted in
       ``TX_OVERRUN``.
     - ``egress_window_short`` (heads of ``M`` and ``M + 1`` bytes under a
       300 ns window), ``egress_window_wrap`` (a head that only the window
       joined across the cycle end carries) and ``egress_window_late`` (a late
       frame under a list installed after its decision) pass, and so does
       part 2 of ``top_tx_overrun``. ``top_sched_random`` fails, because its
       model still expects such frames to wait for a later list (see the
       known issues).
   * - E7
     - ``PORT_RESET`` is set and cleared before the port enters reset while
       an express prefetch or an opened cut-through copy is held.
       ``wts_tx`` empties the held beats at the rise of
       ``csr_port_rst_req``, but ``wts_bm`` aborted held copies only on
       ``csr_port_rst``. The dequeue then took the held copy over and read
       on from the beat after the held ones, so the copy had no first beat
       and was lost uncounted.
     - high
     - ``wts_bm`` takes ``csr_port_rst_req`` as well. While it or
       ``csr_port_rst`` is high, a copy held with ``bm_pf_hold`` high is
       aborted, also against its own dequeue in that cycle, and no prefetch
       is taken and no copy opened. ``wts_tx`` leaves a held first beat that
       the request drops in the edit pipeline uncounted, as it already did
       for held entries in its queue.
     - ``bm_held_reset`` (78 requests at offsets 0 to 12 from the hold of a
       prefetch or an opened copy: 52 of 1 or 3 cycles before the dequeue,
       every copy left whole, and 26 of 10 cycles that meet the dequeue,
       every copy discarded and counted once),
       ``tx_held_drop`` (the request 0 to 3 cycles after the first held beat
       was read, no discard event) and ``top_port_reset_held`` (12 held
       copies whole, ``TX_DISCARDS`` 0, the port never in reset) fail before
       the fix and pass after it. ``a_held_reset_abort`` and
       ``a_held_reset_merge`` of the buffer manager checker fire on copies of
       the RTL without the abort or without the block of the take-over
       (checker faults C14 and C15).
   * - E8
     - ``PORT_RESET`` is set and cleared before the port enters reset while an
       express prefetch or an opened cut-through copy waits for its gate, or
       while a cut-through copy is committed. The fix of E7 aborts the held
       copy, but nothing held it again. ``wts_qm`` sends a prefetch choice once
       until ``tas_pf_valid`` falls, which the request does not make it do, and
       a cut-through copy is opened only at its commit, which opened nothing
       during the request. The copy was read from its dequeue, and its first
       word came 9 to 15 cycles after its gate opened instead of within 4.
     - medium
     - ``wts_bm`` parks a copy that the request alone aborts, and a prefetch
       descriptor taken or a cut-through copy opened during the request, with
       its read context loaded and a cut-through copy still following its
       writer. Once the port has neither request nor reset, the hold is down
       and the stream is idle in ``wts_tx``, the copy is held again from its
       head cell. A port reset, a dequeue on the stream or of the same head,
       and the end of a prefetch choice end a parked copy, which is then read
       from its dequeue as before.
     - ``bm_held_again`` (143 requests of 1 to 40 cycles, some twice and some
       with the choice renewed during the request, 0 to 10 cycles after the
       hold of a prefetch or an opened copy still being written, each copy held
       again with 5 or 8 beats and taken over by its dequeue, 36 with the
       dequeue 0 to 8 cycles after the request and 2 with the port entering
       reset, then 63 cut-through commits before, during and after requests, 9
       with the dequeue 0 to 8 cycles after the request and 1 with the port
       entering reset) fails before the fix and passes after it.
       ``a_held_again`` and ``a_parked_at_open`` of the buffer manager checker
       fire on copies of the RTL that never restart a parked copy or hold a
       copy opened during the request (checker faults C16 and C17). The other
       bm tests, ``top_port_reset_held``, the ``top_port_reset_held_pf`` and
       ``top_port_reset_held_ct`` runs, ``top_layout_port_reset_held_pf`` and
       the ``top_ct_`` tests pass with the parked-copy assertions, apart from the
       cut-through latency failures below 10 Gb/s listed in the known issues.
   * - E9
     - A cut-through class 7 copy is committed while a class 6 frame holds the
       express stream of its port and class 7 is closed. Its opening is
       refused at the commit, and nothing held it later: ``wts_tas`` chose
       only stored heads for the prefetch and ``wts_bm`` ignored a
       cut-through prefetch descriptor. The copy was read from its dequeue
       at the opening, and its first word came 14 cycles (2.5 Gb/s) and 15
       cycles (5 Gb/s) after class 7 opened instead of within 4.
     - medium
     - ``wts_tas`` also chooses a cut-through head for the prefetch, and
       ``wts_bm`` loads a cut-through prefetch as its dequeue would: the
       context follows the writer, or takes the end record of a retired
       frame, and holds up to ``WTS_TX_CREDITS`` beats like an opened copy.
       The prefetch uses the writer lookup in the cycle of its descriptor,
       and an opening waits for the next cycle.
     - ``top_express_ct_busy`` (class 7 frames of 64 to 464 bytes behind a
       600-byte class 6 frame, a class 1 frame on the preemptable stream at
       the opening, port 9 at 5 and 2.5 Gb/s) measured 10 to 15 cycles before
       the fix and 3 cycles in all 10 tries after it. ``bm_pf_ct`` (36 copies
       committed on a busy stream at 10, 5 and 2.5 Gb/s, prefetched after
       their frame retired or while their writer stores it, with an opening
       to another port decided 0 to 5 cycles before the choice) fails before
       the fix and passes after it, with 3 openings that waited a cycle for
       the lookup. ``a_pf_taken`` and ``a_lookup_once`` of the buffer
       manager checker fire on copies of the RTL that ignore a cut-through
       descriptor or let an opening take its lookup (checker faults C18 and
       C19).
   * - E10
     - An express prefetch is released, and ``PORT_RESET`` of its port rises
       in the next cycle. ``wts_tx`` discards the released frame and counts
       it in ``TX_DISCARDS`` (or ends it with the error word and counts it in
       ``TX_ERRORS`` if it had started). The port entered reset before the
       dequeue that the release announced, ``wts_bm`` aborted the released
       prefetch at ``csr_port_rst``, and ``wts_qm`` drained the copy as a
       drop dequeue, which ``wts_bm`` reported as a ``PORT_FLUSH`` copy drop
       as well, so the copy counted twice.
     - medium
     - A released prefetch belongs to ``wts_tx`` once its first beat has been
       read. ``wts_bm`` ends it only by a dequeue, and the drop dequeue of
       such a copy gives no copy drop. A released prefetch that has read no
       beat is released from its queue with ``PORT_FLUSH``. The rule is
       given in the Resets section of the interface document.
     - ``bm_released_reset`` (a stored or cut-through prefetch released with
       the request 2 cycles before to 4 cycles after the release and the
       port in reset 1 or 2 cycles after the request, or with the dequeue
       before the request, 28 cases) counted 4 stored copies twice before
       the fix. After it, 22 copies count once in the egress and 6 once as
       ``PORT_FLUSH`` drops. ``a_released_kept`` and
       ``a_released_counted_once`` of the buffer manager checker fire on
       copies of the RTL that abort a released prefetch in the port reset or
       report its drop dequeue (checker faults C20 and C21). No top-level
       test places a request right after a release.
   * - A1
     - The receive staging moves into a RAM. Waiting for the write grant of
       the byte-64 beat, the write, two header reads and the read register
       add at least 3 cycles to the 59 cycles of ``top_ct_multicast``, and a
       24-way round robin can grant an express beat 23 cycles late, so the
       frame leaves at 65 cycles or later.
     - high
     - The header token and the beat bus take words not yet written straight
       from the holding flops, the write port grants express streams first,
       and the cut-through budget gets a receive row.
     - ``top_ct_aligned_streams`` and ``top_ct_multicast_streams`` (twelve
       aligned cut-through express frames, with a 64-byte preemptable frame
       on every port completing its last beat in the same byte-64 cycle, so
       all 24 streams stage a beat at once). Both failed at first with copies
       65 to 69 cycles after byte 64, on the flop staging as on the staging
       RAM, because the beat bus served preemptable first beats at the level
       of express ones. With express beats first they leave within 62 and 60
       cycles on the staging RAM (56 and 59 on the flop staging), see the
       cut-through budget in the design document.
   * - A2
     - Header words stored apart from the beats break cut-through or line
       rate. Written to both banks through one write port, 65-byte frames at
       60 Gb/s need 1.10 writes a cycle and the staging overflows.
     - medium
     - A header RAM with its own write port, written in the same cycle as
       the beat RAM.
     - ``system_linerate_65`` (``make test``, 50,000 cycles): 65-byte frames
       at line rate on every port and both streams, with no ``RX_OVERFLOW``
       count and no frame lost or reordered, on the staging RAM. The first
       RAM version broke the token order there. A stream's next header could
       pass the end token of its previous frame, and a header now waits until
       its stream owes no end token (``a_hdr_after_end`` of the arbitration
       checker). The failing version was not rerun to show that this was its
       only cause. The ``linerate_65`` run of ``make linerate`` has not been
       run on the staging RAM.
   * - A3
     - Shared reads fan out into one transmit write port. A stored
       broadcast's 88 beat writes make a 10 Gb/s stream underrun inside its
       frame, and the eleventh copy of a cut-through multicast starts late.
     - high
     - One shared beat RAM with a reader count per entry, written once per
       beat, with reads granted by urgency. A first version with one read
       port per bank ended frames with the error word after 8 words in
       ``top_buffer_full`` and ``system_split_exhaust``, when every port's
       MAC took its burst in the same cycles and 12 frames needed their third
       beat within 4 cycles. Each bank now keeps one copy of its entries per
       read port, one read port for every 4 egress ports.
     - ``top_ct_multicast``, ``top_ct_mcast_stall`` and
       ``top_stored_bcast_bursts`` (stored broadcasts of up to 1,518 bytes
       from a 2.5 Gb/s port while every 10 Gb/s port runs a stream, with
       every MAC in the burst mode of the merge model, no valid gap inside a
       frame, every frame delivered in order), ``top_buffer_full`` and
       ``system_split_exhaust`` (every port's MAC released in one cycle), and
       ``tx_store`` and ``tx_store_full`` for the reader counts.
   * - A4
     - A 1 ms cycle keeps classes 0 to 6 open for 900 us and class 7 for
       100 us. Class 0's next close lies 900,000 ns ahead, which needs 20
       bits, so a close narrowed to a 16-bit offset either wraps (a frame
       starts into class 7's window) or saturates at the wrong side (classes
       0 to 6 are held back for the whole window).
     - high
     - Walk positions, entry and cycle ends, lookahead slots and the change
       time are 36-bit offsets on a count of the lead time, compared through
       the sign of their difference, which is exact within 34 s. Only the
       held and reported closes narrow, to the low 18 bits of their offset
       with a flag for a passed close and one for a close at or beyond the
       65,536 ns horizon, which gets the whole budget. A close 900,000 ns
       ahead is reported as beyond the horizon and never wraps.
     - ``tas_gcl_long`` (port 3 at 1 Gb/s runs the 1 ms list with 1,518-byte
       heads on every class, and class 0 fits exactly as its true next close
       gives in every one of 345,401 cycles checked up to the close) and
       ``top_sched_long_cycle`` (the same list on the switch, guard-band
       checker with 2,095 express frames and no violation, 1,122,263 of
       1,122,500 wire bytes of line rate in the long window) pass on the
       offsets.
   * - A5
     - The flop budgets did not add up. ``wts_tas`` is about 11,900 flops a
       port, 4,200 of them the tracker, and rx, tx and tas at their budgets
       plus the other units gave about 290,000 flops against 250,000.
     - medium
     - ``wts_tas`` at most 7,000 flops a port, the full build at most 320,000,
       and an itemised flop count per unit in the implementation document.
     - ``make flops-tas`` counts 6,899 flops a port of ``wts_tas`` at
       layout size with the window limits of the operational maximum SDU and
       the count of the bytes the express MAC holds
       (11,804 with full schedule times), within its budget, and
       ``make synth-tas``, run before the held-byte count was added, maps
       26,721 flops for four ports and meets 2,604 ps with 196 ps of slack
       after buffering. ``syn/tx_flops.ys``
       counts 48,501 flops of ``wts_tx`` at full size, within its budget of
       50,000. ``make synth`` has not been run on the present RTL, and the
       budget of ``wts_rx`` is missed (see the known issues).
   * - K1
     - A counter read takes its engine's RAM read port for one cycle, and the
       engine caught up only in a cycle without an event. Runts at line rate
       on every port give a receive engine 0.93 events per cycle, so a master
       that reads one receive counter back to back (one read in 7 cycles)
       needs 1.07 RAM reads per cycle. The 8-entry event FIFO overflowed
       after about 150 cycles and counts were lost.
     - high
     - The engines of up to 8 * ``NUM_PORTS`` counters keep a pending count
       per counter and a queue of the counters with a count, so each update
       carries every event of its counter since the last one and the queue
       never holds more than the engine's counters. The drop and FRER
       sources can name a new counter in every cycle, so their engines
       answer reads from a copy of their RAM and the updates keep the read
       port of the first RAM. The filter engines keep the shared port and an
       8-entry event FIFO, because ``psfp_stat`` sends at most one event in
       two cycles, which holds the FIFO to one entry. A counter read still
       takes 7 cycles.
     - ``csr_counter_load`` reads the engines back to back, 10,000 cycles
       for each engine and one turn for the ten FRER engines together,
       while every source sends at its largest rate (an event
       in every cycle on every input but ``psfp_stat``, which sends in every
       second cycle), walking distinct counters and repeating one. It checks
       every value against the events sent, every read against the bound of
       8 cycles and every counter exactly, and passes with no store
       overflow (``a_queue_room``, ``a_no_event_lost``) and no FIFO above one
       entry (``a_fifo_backlog``). Without the read copies it loses drop
       counts. ``dv/formal/csr/wts_csr_evq.sby`` proves the one-entry level
       of both FIFO uses, unbounded. Checker faults C09 and C10 drop a merged
       event and fire ``a_increments_kept``.
   * - K2
     - Twelve aligned cut-through express frames reach byte 64 while a 64-byte
       preemptable frame on every port ends in the same cycle, so all 24
       streams have a beat to stage. Preemptable first beats counted as urgent
       as express ones on the receive beat bus, so beats 1 to 4 of the express
       frames waited behind them and copies left 65 to 69 cycles after byte 64.
     - high
     - The beat bus serves express streams with a first beat or four beats
       waiting first, then preemptable streams with four beats waiting, then
       the other express and preemptable beats. A stream's next header waits
       until the end token of its frame before is out.
     - ``top_ct_aligned_streams`` and ``top_ct_multicast_streams`` pass within
       64 cycles (62 and 60 with the staging RAM), with the order asserted by
       the receive checkers. A ``+trace_ct`` run of the whole-switch testbench
       prints the stages of every copy.
   * - K3
     - ``wts_frer_stat`` pushed every recovery record into a 16-entry queue
       without looking at ``full`` and sent it one counter event per cycle,
       the ``LOST`` run one count at a time, in the cycles that generation
       events left free. R-TAGged frames whose numbers jump by 32 or more on
       several functions bring a record with up to 37 counts in every header
       slot, which leaves 1 free cycle. The queue overflowed after 17 such
       records and counts were lost.
     - high
     - The generation event and the whole record leave together in one
       ``frer_stat`` word, with no queue. ``wts_csr_stat`` counts the FRER
       kinds in ten engines (9 recovery kinds of 256 counters, 1,024
       generated-frame counters), each with its read copy and event FIFO,
       and the ``LOST`` engine adds the run as one increment. A record names
       at most one counter per engine, so every engine takes at most one
       event per cycle, which it issues in the next. The counter sweep after
       reset now takes 1,024 cycles instead of 3,328.
     - ``frer_stat_flood`` sends a record with every kind and a ``LOST``
       run of 32 in every header slot, with the generation event in the
       other cycle or the same one, while each FRER engine in turn is read
       back to back for 10,000 cycles, then compares all 3,328 FRER
       counters exactly. It passes with 50,001 records and 12,500 reads,
       every read as fast as without events. The flood alone fires
       ``a_no_push_when_full`` at the 17th record on the queued design.
       ``wts_frer_stat_chk`` asserts that every record and generation event
       leaves in the next cycle (checker fault C13). ``csr_unit``,
       ``csr_counter_load``, the ``hdr`` unit tests, ``top_frer_random``,
       ``top_frer_wrap``, ``top_psfp_frer_random``, ``top_split_recovery``,
       ``top_frer_latent_reset``, ``top_counters_linerate``,
       ``system_counter_flood``, ``system_counter_flood_frer``,
       ``system_counter_flood_drop`` and ``system_mgmt_bound`` pass.
   * - K4
     - Below 10 Gb/s the first word of a cut-through copy came 71 to 326
       cycles after byte 64 against a target of 64, because the start rule
       waited for 4 output beats that arrive at the ingress rate, and the
       read context held back each beat until the writer stored the next.
       Reading each beat at once left the last beat, which waits about 14
       cycles for the end record, without the beat time that the held-back
       beat had banked, and frames underran at 10 Gb/s.
     - medium
     - Below 10 Gb/s the read context reads each beat in the cycle after it
       is stored and is urgent. A context that read the last slot of a cell
       before the next beat takes the next cell from the writer, and a frame
       cut there ends on a one-byte marker beat with the error marker.
       ``wts_tx`` starts such a copy with 4 beats (5 at 5 Gb/s) or with 3
       beats after 47, 32 or 27 cycles at 1, 2.5 or 5 Gb/s, which banks 22
       cycles of line rate ahead of the word before the last beat, beyond
       the MAC's burst of 9 words. At 10 Gb/s the
       context still trails the writer by one beat and the copy starts as a
       stored one.
     - ``top_ct_start_speeds`` gives 61, 90 and 179 cycles at 5, 2.5 and
       1 Gb/s (80, 130 and 277 with a popped tag) and 39 at 10 Gb/s, with
       every copy whole under the contract-exact MAC, and
       ``top_ct_start_margin`` sends every copy whole at every speed under
       load. The latency target is still missed below 5 Gb/s and for a
       popped tag at 5 Gb/s, which is listed.
       ``bm_ct_cut`` ends copies on the marker beat (``a_mark_beat``,
       ``c_ct_mark``), ``a_ct_start_banked`` checks the start, and
       ``top_ct_aligned`` (62) and ``top_ct_multicast`` (60) are unchanged.
   * - K5
     - Between two 1 Gb/s ports a cut-through copy cannot meet the latency
       target of 64 cycles. The MAC may take words 1 to 9 in the first 9
       cycles, and ``tvalid`` may not drop inside a frame, so word 10 must be
       valid 9 cycles after the first word. Its bytes 77 to 80 are known to
       be frame data only when ingress word 11 arrives, 73.7 cycles after the
       word with byte 64, because the frame could end with them as its FCS.
     - medium
     - None within the transmit contract, which is kept because it lets the
       MAC take a burst without a wait. The target is kept and listed as
       missed at 1 Gb/s. At 2.5 and 5 Gb/s the same bound is 20.5 and 5.7
       cycles plus the path to the gearbox, so the target can be met there
       only by delivering bytes before their beat is whole.
     - Worked by hand from the contract and the frame format.
       ``top_ct_latency_1g`` and ``top_ct_start_speeds`` measure the present
       figures and stay listed.
   * - G1
     - ``top_gate_list`` failed with seed 1 and passed with seed 2: a 207-byte
       class 2 frame on port 9 seemed to start 109 ns before its close. With
       every unreset flop forced to 0 the same frame fails the same way, so
       the seed acted through the random traffic of the MAC models, not the
       RTL. The frame was dequeued after the test wrote ``GATE_ENABLE`` = 0,
       and the guard-band checker judged it against a close of its gate model
       that the switched-off list never made.
     - medium
     - The checker counts a frame as off the model when ``gate_state`` shows
       its class open in the two cycles after the model's close, and judges a
       copy once its end has passed. Every whole-switch test draws its own
       seed from its name (``SIM_SEED`` overrides it), so CI keeps drawing
       different unreset values. The flops without reset in ``wts_tas``,
       ``wts_pre`` and ``wts_tx`` were read, and each is written before use or
       qualified by a valid bit that reset clears.
     - ``top_gate_list`` passes with seeds 1, 2 and 3. The runs of every
       whole-switch test under three seeds were started and not finished: 24
       tests ran with seed 1, 7 with seed 2 and 1 with seed 3, and no result
       changed with the seed.
   * - G2
     - Under a MAC that takes its 8-word burst ahead of the line rate, the
       waiting express bytes missed what the MAC still holds (the burst and the
       FCS, preamble and gap of the frame before), so 9 of 139 express frames
       ended on the line up to 399 ns after their gate closed. A first count
       of the held bytes added 8 bytes for every accepted word. Each short
       last word left up to 7 bytes in it that only an idle line drains,
       which by reasoning explains the busy share, margin and latency that
       count cost.
     - high
     - ``wts_tas_wire`` counts the bytes that the express MAC holds from the
       byte enables of every accepted word, with 24 more for the first word
       of a frame, and drains them at the line rate. The start control adds
       the count to the waiting bytes and the latest start check. The rule is
       in the transmit contract and the guard band of the interface
       document.
     - ``top_sched_mac_burst`` passes: 0 of 123 express frames end on the
       line after their gate closes, ``LATE_FRAMES`` at 0.
       ``egress_mac_burst`` checks the count against its rule within 1 byte
       in every cycle. ``top_sched_long_cycle`` passes (classes 0 to 6 at
       99.95 % of the line rate in the 900 us window), and so do
       ``top_gate_list``, ``top_sched_window_sdu``, ``top_tx_overrun`` and
       ``top_express_all_ports`` (worst express latency 3 cycles).
   * - G3
     - ``system_linerate_gcl`` passed with seed 1 and failed with the seeds
       2 and 42041. Its MAC busy share charged every frame whose first word
       fell in the window in whole, so it read up to 102.1 % and moved by up
       to 2.5 points with the frames at the window edges, more than the
       2-point bound. The seed also changes the random traffic of both phases.
     - medium
     - The test compares the line time of the express frames inside the
       window, which stays at or below 100 %. With it the runs without lists
       read 98.9 % to 99.6 %, and with lists some 2.5 Gb/s ports still fall
       up to 2.7 points below. A side model with an ideal schedule of the
       same traffic falls more than 2 points below on 6 of 40 draws, so the
       bound depends on the draw. The two phases now offer the same frames,
       as the comparison assumes. A comparison against an ideal schedule of
       those frames has not been written.
     - With the same frames in both phases, ``system_linerate_gcl`` passes
       with the name seed 42041 (at most 1.79 points below) and seed 2 (1.51
       points), and misses by 2.13 points on one port with seed 1 (listed in
       the known issues).
   * - T1
     - At full size the beat store of ``wts_tx`` missed 2,604 ps by 184.0 ps
       buffered (TNS -168,028 ps, ``make synth``). Every failing path ran from
       a stream's ``fifo_rd_ptr`` through the urgency, the read arbitration and
       address selection of a bank, the entry compare, the compare of
       ``reader_count`` with the readers of the read and the decrement into
       ``reader_count`` and ``free_map`` of ``wts_tx_bank``, about 2.75 ns.
     - high
     - Each bank registers the address and reader count of every read
       port's grant and lowers the count and frees the entry one cycle later.
       The read and the grant to the stream keep their cycle. An entry whose
       release is pending is not on the free map, and each bank holds one
       more entry per read port (291 at full size) for entries dropped
       unfetched, whose slots can refill before their release.
     - ``wts_tx`` alone at full size (``make synth-tx`` with the parameters
       of ``rtl/wts_full.f``) meets 2,604 ps with 605.5 ps of buffered slack
       and no failing endpoint (516,082 cells, 47,962 flops, 96 macros). The
       bank read registers have 703.7 ps and the reader counts and free maps
       at least 734.9 ps. The full design has not been synthesized again.
       ``wts_tx_bank_chk`` asserts the release exactly one cycle after the
       last read (``a_free_delay``) and no allocation of an entry whose
       release is pending (``a_alloc_release``). A bank that frees in the
       grant cycle fails ``a_free_read`` in ``tx_store``. The 32 tx and
       egress unit tests pass (``tx_store_full`` with 110,780 reads, 29,652 of
       them for several streams), and so do ``top_tx_overrun``,
       ``top_one_step``, ``top_cut_through``, ``top_ct_aligned``,
       ``top_ct_multicast``, ``top_sched_mac_burst`` (123 express frames, 0
       violations) and ``system_linerate_65``.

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
cache line by line against the specification. The table keeps every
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
       word within 56 cycles of its 64th byte) pass.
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
       byte from port 11 and within 58 from port 8.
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
   * - A4
     - A 1 ms cycle with classes 0 to 6 open for 900 us puts class 0's next
       close 900,000 ns ahead, past a 16-bit offset, so a reported close
       that wraps lets a frame start into class 7's window, and one that
       saturates holds classes 0 to 6 back.
     - high
     - Positions of the close tracker are offsets at full interval and cycle
       width, and only the reported closes narrow to the horizon, saturating
       to beyond it.
     - ``top_sched_long_cycle`` (1 ms cycle, windows of 900 us and 100 us,
       guard-band checker, line rate on the long window).

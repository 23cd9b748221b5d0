Known issues
============

This list holds every feature that is not built yet, every test that fails,
every target that is missed and every weakness found by a test, a probe or by
reasoning. Each has one line and its reason. A failing test listed here is
also named in ``dv/known_issues.txt``, so ``make test`` reports it as XFAIL
without failing.

Not built
---------

- ``make pnr`` runs every unit through the layout flow, but only
  ``wts_pre``, ``wts_ptp`` and ``wts_frer`` have been laid out (see the
  implementation document). ``wts_qm``, ``wts_fdb``, ``wts_prs``,
  ``wts_rx``, ``wts_psfp``, ``wts_tas`` and ``wts_csr`` have not been run.
- ``wts_tx`` is placed and globally routed at its smallest size (one port,
  84,152 cells) with no overflow and 640.6 ps of setup slack at the slow
  corner, but not routed in detail. Its detailed routing grew to 22.7 GB
  half way through the first pass with four threads and to 19.7 GB at 30 %
  with two, and was stopped both times before it exhausted the 24 GB of
  the build machine.
- ``wts_bm`` is placed at its reduced size (2 ports, 512 cells, 82,338
  cells and 100 macros) with 265.9 ps of setup slack before the clock tree,
  but its clock tree does not complete. Detailed placement in the clock
  tree step cannot place 290 of its hold buffers, which land on top of the
  macro array of the cell data. An earlier RTL failed there on 14 clock
  buffers. At 15 % utilization the same step failed on one
  hold buffer, and at 25 % the global router did not clear its overflow in
  80 minutes. Its detailed routing, which has not been tried, would by its
  cell count need more memory than that of ``wts_tx``.
- The synthesized netlist of the layout build has neither passed the reset
  check from unknown state nor the test ``netlist_gates``. ``make netlist``
  builds both, but the Icarus compile of the netlist needed more than
  5.5 GB and the Verilator build more than 6.5 GB, beyond what one run may
  take on the shared build machine, so neither simulation finished.
- The proofs of the cell accounting of ``wts_bm`` and of the queue order of
  ``wts_qm`` are bounded, at 14 and 8 steps from reset. ``abc pdr`` ran for
  25 minutes on each without closing the proof, a deeper bounded run does not
  fit the time of ``make formal``, and no strengthening invariants for
  k-induction have been written. The
  cell accounting proof takes ``wts_bm_free`` and ``wts_bm_release`` with
  the rest of ``wts_bm`` played by the harness, so the split of the held
  cells into in flight and used is checked in simulation only.

Failing tests and missed targets
--------------------------------

- The cut-through latency target of 64 cycles is missed at 1 and 2.5 Gb/s,
  and at 5 Gb/s for a copy whose edits remove bytes. With the ingress and
  egress ports at the same speed, the first egress word of an untagged
  600-byte frame is valid 179 cycles after the ingress word with byte 64 at
  1 Gb/s (``top_ct_latency_1g``, ``top_layout_ct_latency_1g``) and 90
  cycles at 2.5 Gb/s (``top_ct_latency_2g5``, ``top_layout_ct_latency_2g5``).
  ``top_ct_start_speeds`` measures 277, 130 and 80 cycles at 1, 2.5 and
  5 Gb/s for frames whose tag is popped. The MAC may take the first 9 words
  of a frame at once, the gearbox must present each word as soon as the one
  before is taken, and the last beat waits about 14 cycles for the end
  record, so a copy starts with 22 cycles of line rate banked ahead of the
  word before its last beat, which at these speeds means 22 cycles plus one
  word time after its third output beat (see the design document, Lower
  port speeds). Between two 1 Gb/s ports the target is out of reach under
  the transmit contract for any start rule, as the same section shows.
  These tests fail and stay in.
- ``.ci/run`` does not meet its budget of 60 minutes on two cores with a
  cold compiler cache. A run on two cores of the shared machine, with the
  tests in the coverage builds, had passed 90 of its 199 tests after 101
  minutes and was stopped. The same script passed in 58 minutes on six
  cores of that machine. The whole-switch tests take about 60 % of the CPU
  time and the builds about 18 %, and no further cut within the rules of
  CI was found (see the CI run time section of the verification document).
- ``system_linerate_gcl`` fails with some seeds. Its two phases now offer
  the same frames, because every feeder is reseeded from one value drawn at
  the start of the test. With that, the name seed (42041) and seed 2 pass,
  at most 1.79 and 1.51 points below the run without lists, and seed 1
  misses the bound on one port (97.38 % against 99.51 % on the 2.5 Gb/s
  port 5, 2.13 points), while no frame is lost or reordered. The 10 Gb/s
  ports stay within 1 point. A side model of one 2.5 Gb/s port (the test's
  length mix, eight classes drawn evenly, strict priority and an exact
  guard band, not part of the repository) gives its traffic 96.0 % to
  99.6 % of its share without the list over 40 draws and misses the bound
  on 6 of them, because the offered load equals the line rate and the time
  lost before and during the 2 us closes is never made up. The bound
  therefore still depends on the draw. A comparison against an ideal
  schedule of the same frames has not been written. The test stays in
  ``dv/known_issues.txt``, so its pass with the name seed is reported as an
  unexpected pass.

Weaknesses
----------

- A copy parked by a reset request keeps its read context and blocks a new
  prefetch of its port while the request stays high. A cut-through opening
  is still refused while ``tx_stream_busy`` of its stream is high, request
  or not, so a preemptable copy refused then is read from its dequeue. The
  top-level tests never commit a cut-through copy during a request. That
  path is tested only in ``bm_held_again``, on one port, one class and one
  speed. These were found by reasoning and by reading the tests.
- A per-port reset may end the frame of another port early. In a
  diagnostic run of an earlier version of ``top_port_reset_opening`` (full
  build, seed 85, other frame lengths than the committed test), the reset
  request of port 5 rose 5 cycles after class 7 opened and cut port 5's
  frame after 24 bytes. 17 cycles later the 188-byte class 7 frame of port
  11 ended after 128 bytes with the error word, and ``a_no_underrun`` of
  ``wts_tx_stream_chk`` fired. Ports 5 and 11 read through the same read
  port of the beat store. The committed test does not reproduce it, and the
  cause has not been traced.
- The drop dequeue of a released express prefetch that has read no beat yet
  gives a ``PORT_FLUSH`` copy drop, because ``wts_tx`` never saw the copy.
  No test reaches this case, since a prefetch reads its first beat within a
  few cycles of its descriptor. ``a_released_unread_dropped`` of the buffer
  manager checker asserts it.
- A bank of the ``wts_tx`` beat store offers a freed entry for allocation
  one cycle late when it has no other free entry. The next choice
  (``alloc_onehot``, ``alloc_ok``) is taken from the free map of the cycle
  before, so a write in the cycle after the bank ran out finds no entry,
  even when one was freed meanwhile, and ``a_alloc_ok`` fires. The bank is
  sized for the stream queues and the releases in flight, but this case
  fails a write with all but one entry in use, so in effect the bank holds
  one entry fewer than its size. No test fills a bank. The case was found
  by reasoning about the allocation and has not been fixed.
- The receive timestamps of all 24 streams come from one shared pipeline. A
  request is served within 23 cycles only while no stream starts more than
  one frame per 25.8 cycles, and a frame that starts while the request of a
  committed frame of its stream still waits, or while all four header entries
  of its stream are taken, keeps a stale timestamp. Both need traffic beyond
  line rate, and ``wts_rx_stream_chk`` asserts that neither happens, but the
  bound is reasoned, not proved.

- The free-list proof covers ``wts_bm_free`` alone, at 16 cells. The split of
  held cells into used and in flight and the reference counts of ``wts_bm``
  are checked in simulation only (``wts_bm_chk.sv``).
- The MAC learning queue holds 16 requests. A burst of more than 16 new
  stations in consecutive header slots, or sustained traffic in which most
  headers need a learn, loses learn requests, which ``LEARN_FAIL`` counts.
- A cut-through copy is opened ahead of its dequeue only when its stream is
  idle and its queue empty at the commit. An express copy that is not opened
  is prefetched once it heads its queue, but a preemptable one is read from
  its dequeue on, and copies of a multicast whose streams are busy at the
  commit do not share reads.
- A cut-through prefetch holds up to 8 beats, so twelve ports whose class 7
  gates open together need up to 96 prefetch reads, and the express bound of
  the design document then asks for the head to stand 250 cycles before the
  opening instead of 160. This is reasoned from the read rate and not
  measured, because ``top_express_all_ports`` prefetches stored copies.
- Copies of one cut-through frame share their reads only while they have
  the same edit bits (untag, R-TAG strip and insert), so a multicast whose
  ports differ in these reads its head beats once per distinct set of edits.
- Copies share a read only while they wait for the same beat. After their
  held beats, copies on ports of different speeds drift apart and read on
  their own (cut-through copies meet again at the beat their writer stores
  next, stored copies rarely do), so a stored multicast to ports of mixed
  speeds still costs about one read per copy and beat.
- The read side compares the positions of every pair of read contexts in
  every cycle (276 comparisons of 18 bits in the full build) and counts the
  finishing takers of every context before the grant. ``make synth-bm`` and
  ``make synth-qm`` time this logic and the head cache of ``wts_qm`` only at
  layout size (8 read contexts, 32 queues), where neither is among the worst
  paths of its unit. Their timing and area at full size have not been
  measured.
- An aborted prefetch stays busy until its last read is 3 cycles old, at
  least 2 cycles after the abort, and the new choice then takes 3 cycles
  through ``wts_qm``, so a choice that changes back and forth within about 5
  cycles is fetched late.
- After a ``CONFIG_CHANGE`` write the close tracker starts every class again
  from the running entry, and the scan of the new list takes the list RAM
  first. Until a class has read as far as its next close, or as far ahead as
  its frame needs, the guard band takes an earlier close and a frame that
  would fit waits. With entries of 64 ns a class needs about as long as the
  span it must cover, up to about 16 us for the longest frame at 1 Gb/s.
  This is reasoned from the grant order and has not been measured.
- ``a_report_only_later`` compares only two consecutive reports of a class
  that carry neither the passed nor the beyond flag, so a report that moves
  from a time to one of the flags, or back, is not judged. A wrong passed
  flag can only hold a frame back, and ``a_close_announced`` judges every
  beyond flag as a close at the lead time plus 65,536 ns.
- A stream gate switch loaded 3 s or more ahead of the time base (a first
  change, or a change moved by a time step, with its base time that far
  ahead) is marked far and loaded again by the engine whenever the seconds
  of the time base change and its own seconds lie 2 ahead modulo 8.
  ``hdr_sgate_far`` runs one such change with the time base at 1 ms a cycle,
  so the reload is simulated only on an idle engine. A far gate whose
  change is dropped by a disable keeps its far event and never fires it.
- The event generators of ``wts_tas`` take a change only once its skip point
  lies within 2^20 ns of the lead time, and they then drop the lookahead
  slots at or after it. ``tas_gcl`` runs this on four ports whose base time
  lies beyond that distance. A change time or skip point 16 s or more ahead
  is not converted until it comes nearer, which is reasoned from the
  converter's range and not simulated.
- ``a_held_close_exact`` matches a held close with the closing events that
  the generator applied only when the tracker lets it go, and it skips a
  close that lies behind the last 64 closing events of its class. No
  checker fault shows it firing, because every early held close also moves
  the report earlier, which ``a_report_only_later`` catches first.
- A hold or release request of an entry of a new list, or of a list
  re-anchored after a time step, whose request time lies before the change
  time is known acts late, when the run on the advanced time reaches its
  entry. With an advance of many short entries beyond the setup time this
  can take one entry in five cycles. A request of an old-list entry at or
  after the change time acts when its time passed before the change time
  was known, although the entry never starts.
- The scan of a new list for the classes open in all its entries ends
  inside the setup time only while the time base increment stays near its
  nominal 2.6 ns. With a much larger increment the new list starts before
  its scan ends, no class of it counts as open in every entry, no class has
  a window limit, and the bound checker's ``a_scan_done_at_switch`` fires.
- An express frame that misses its latest start time waits at the head of
  its stream until its class fits again, and the express frames behind it
  and new express requests of the port wait with it, for up to one list
  cycle. A preemptable frame whose gate has closed holds up the preemptable
  stream in the same way.
- A cut-through head has no length at selection, so it is judged by its
  planned length (``CLASS_MAX_SDU``, or 1,996 bytes). Under a list whose
  longest window of the class is shorter, every cut-through head of the
  class is discarded, however short the frame. Only a ``CLASS_MAX_SDU`` at or
  below ``OPER_MAX_SDU`` keeps such frames, which are then stored and
  forwarded.
- A class that is open in some entries but whose windows are all taken up
  at their opening by express frames of higher classes never finds the MAC
  idle at an opening, so a head at ``OPER_MAX_SDU`` can still wait for good.
  The window limit covers the schedule, not the traffic of other classes.
- The discard of a late frame by the start control waits for a cycle in
  which no discard at the head is reported, and the port drops no further
  late frame meanwhile. A discard at the head on some port in every cycle
  would hold it off for as long. This is reasoned from the merge logic and
  not simulated.
- The latest start time bounds the cycle in which the first word becomes
  valid. A MAC that then keeps ``tready`` low delays the frame further,
  because a valid word cannot be withdrawn.
- A class that a map change moves to the other stream, and every class of a
  stream that loses one, waits until the losing stream has ended its frames,
  so after preemption stops the preemptable classes wait for a suspended
  frame to end. Express classes that stay express go on (``egress_map_change``,
  ``top_sched_map_change``).
- The bytes that the express MAC holds are counted on the rule of the
  transmit contract that the MAC starts a frame on the line when it takes
  its first word or when the frame before ends. A MAC with a longer start
  latency, or one that pauses inside a frame, can end a frame after its
  close.
- The fit behind the waiting bytes takes the room saturated at 4,095 bytes,
  so a frame with more than about 4,000 wire bytes ahead of it waits even
  when its close lies farther or its class never closes. The MAC model of
  ``tas_gcl`` takes each frame as one word every 3 cycles, faster than its
  line, so there the held bytes run up, and the waiting bytes of its 5 Gb/s
  port reached 2,000 to 3,000 bytes, where this rule holds frames back.
- ``wts_guard_band_chk`` judges every express frame from its first valid
  word at the MAC interface, not on the line. Only ``egress_mac_burst`` and
  ``top_sched_mac_burst`` judge frames on the line of a MAC that takes its
  burst ahead.
- ``wts_guard_band_chk`` does not judge an express frame that started before
  a time step, while the gates are held after one, or while ``gate_state``
  differs from the test's gate model (a list switched off by a register
  write). It prints how many frames it skipped for each reason.
- ``gate_change`` of the schedule tests writes a base time as
  ``ADMIN_BASE_SEC_LO`` = time / 2,000,000 and ``ADMIN_BASE_NS`` = time mod
  2,000,000, which is right only for base times below 2 ms. The tests that use
  it stay below that.
- While a stream identification or MAC table command waits, the management
  slot takes one header slot in 16, so the header slots carry at most 15/32
  headers per cycle, and it adds up to 2 cycles to the header slot wait of a
  cut-through frame, which then has 2 cycles of margin against 64.
- The ``FLUSH`` bound of the MAC table (32 cycles per set under full header
  load) is reasoned from the management slot and not measured.
  ``fdb_table_bound`` and ``hdr_sid_bound`` measure one-set requests only.
- The access bounds of the csr section are measured at the unit level only
  (``csr_unit`` for register and counter accesses, ``fdb_table_bound`` and
  ``hdr_sid_bound`` for table requests at their unit's ports). No top-level
  test checks them at full load yet, and the 88-cycle table bound adds the
  csr's own path to the unit figure by reasoning.
- Learning and aging use slots without a header and raise no management
  slot, so under a header in every slot they wait. Line rate on every port
  fills about 46 % of the slots, so this load is reached only in the unit
  tests.
- The maximum SDU check at the end of a frame uses the stream filter as it
  was read at header time, so a table write between the two does not change
  that frame's check.
- A frame dropped at its end record (receive error or maximum SDU) still
  consumes a sequence number of its generator.
- A latent error timer that the scan reaches two or more periods after its
  due time acts once and restarts its due times from then. With a period
  of a few microseconds, or while recovery frames of other functions hold
  the scan off, tests are therefore merged and the difference of the merged
  intervals is tested once.
- A recovery function passes a frame at its end record, after admission
  has already decided on its copies. When admission refuses the frame, for
  example while the bulk pool is full, its number is used up and the copy
  of the other path is later discarded as a duplicate, so the number is lost
  although a good copy arrived. ``top_split_recovery`` shows this for 27 of
  112 frames on the receiving side. The specification gives this order, so
  the test expects it.
- The top-level recovery tests place no frame within about 1,000 cycles of
  a reset timeout or of a possible latent error test, because the testbench
  knows neither the phase of the microsecond count nor the cycle of the
  background scan. The exact boundaries are not checked at the top level.
- ``top_psfp_frer_random`` runs one stream gate from a list with octet
  limits and two from their admin state, and it places every frame where
  its gate state, its octet entry and its meter color are certain. Frames
  at a gate event or a bucket boundary are not checked there.
- ``top_frer_random`` and ``top_split_recovery`` take about 110 seconds of
  CPU time each and ``top_psfp_frer_random`` about 90 seconds, and each
  takes up to five minutes on a loaded machine.
- The ``MAC busy`` column of ``make linerate`` charges whole words rather
  than bytes, so it reads up to about 2 % above 100.
- ``top_sched_pools`` runs for about 80 seconds and ``top_aging`` for about
  two and a half minutes, longer than most top-level tests. ``top_aging``
  runs in ``make test-long`` only. ``top_sched_random`` and each of its
  seeds run for about 370,000 cycles, which took 125 to 440 seconds on a
  loaded machine, and ``top_sched_long_cycle`` runs for about 490,000 cycles
  (475 to 550 seconds).
- The liveness check of ``top_sched_random`` judges every express copy at
  the free points of its stream, but it does not judge the order of classes
  on a busy stream, because the testbench does not see the grants, and it
  does not judge preemptable copies. After a ``CONFIG_CHANGE`` write it
  allows the close tracker three quarters of its stated catch-up rate, and
  it does not judge the span from the request until 9 cycles after the test
  reads ``CHANGE_KNOWN``. A copy is only checked where it fits with the
  margin, which 12 to 89 % of the express copies of a port did at some free
  point in the seeds run so far.
- ``top_sched_random`` does not see the grants, so it decides each express
  copy against ``OPER_MAX_SDU`` of every list that runs between its first
  ingress word and its first egress word (or the next copy of its queue that
  left). A copy whose lists disagree, because of a switchover in that span,
  is accepted whether it leaves or is discarded, and the test only counts
  it. The three seeds of ``make test`` had 4 to 8 such copies.
- The prefetch descriptor ``qm_pf_desc`` of ``wts_qm`` still passes a
  96-to-1 multiplexer indexed by the prefetch grant. It has about 1.3 ns of
  margin at layout size (``make synth-qm``) and is not timed at full size.
- A stream gate's octet limit is charged when a frame ends, so a frame that
  passes at the end of one gate interval is charged to the next, and a
  frame that passed the gate at its header can still be dropped at its end.
- A cut-through frame's cells are freed only after the frame has retired and
  the release walker has passed it. At 64-byte cut-through line rate on all
  twelve ports (``system_ct_walker``) the walker is busy in 50.8 % of the
  cycles, at most a few cells are held and no frame is lost or late, so the
  walker does not limit the rate, but it has less than half its time
  left.
- Minimum frames at line rate on every port give a header in about 46 % of
  the slots and each counter engine an event in about a quarter of the
  cycles, so ``system_mgmt_bound`` does not reach the sustained load of a
  header in every slot. The unit tests of the counter engines and
  the table slots run that load.
- With static registers ``BUFFER_FULL`` is not expected at the ports,
  because admission keeps a headroom of three cells per stream. The bound in
  the buffer manager section is a reasoned one, not a proof.
- The read ports of the ``wts_tx`` beat store serve every running frame in
  time by reasoning, not by proof: when every MAC takes its burst at once,
  each read port has at most 4 frames that need their third beat within 4
  cycles. A preemptable frame suspended under express traffic can still take
  one read of its port ahead of them, and a bank's entries are not spread
  evenly, so the margin rests on ``top_buffer_full``,
  ``system_split_exhaust`` and ``top_stored_bcast_bursts``.
- Port resets with PTP traffic in the ``tx_unit`` bench (``+reset_test
  +ptp_test``, seed 14) give two-step FIFO entries one frame behind the
  bench's expectation after a reset, with and without the record store. The
  bench does not model which two-step frames a port reset leaves without an
  entry, and the cause has not been analysed, so no such test is in
  ``make test``.
- The beat store keeps 3 copies of each bank at full size for its read
  ports, 90 ``fakeregfile_128x64`` macros against 30 with one read port per
  bank. The layout build has one read port per bank and no extra macro.
- The start rule of ``wts_tx`` counts beats in flight from the read port,
  which leaves about 12 cycles of margin against an underrun after the
  fourth beat at 10 Gb/s, by reasoning and the unit tests, not by proof.
- ``wts_tas_chk`` keeps its times as signed 64-bit counts of picoseconds,
  which wrap every 2^64 ps (about 213 days of the time base). A guarded
  express frame decided just before such a wrap keeps a deadline that the
  time after the wrap never reaches, so the checker can report an overrun
  when the gate of that class next closes. The checker forgets its
  deadlines at a time step and at the wrap of the seconds, but not at this
  wrap, and no whole-switch test runs across either wrap. The case was
  found by reasoning about the checker.
- Below 10 Gb/s a cut-through copy starts with 22 cycles of line rate
  banked ahead of its last beat, which waits about 14 cycles for the end
  record, so its margin against an underrun is 8 cycles, by reasoning with
  the first 8 words of a frame back to back, not by proof. A beat that
  reaches the queue later than the ingress rate predicts, behind other reads
  of the buffer manager, in the receive arbitration or behind the end
  records of other frames, uses up that margin. The testbench sees only
  whether a copy underruns, not the margin of a copy that leaves whole, and
  the loads of ``top_ct_start_margin`` are random, not aimed at the cycle in
  which a copy needs a beat.
- ``system_counter_flood_frer`` moves recovery kinds 1 to 7 and the
  generated-frame counters only. ``LATENT_ERROR`` and ``LATENT_RESET`` are
  checked at 0, because no function has latent detection on, and its
  frames lose at most three numbers at a time, so the whole switch never
  sends the FRER worst case of a record with every kind and a ``LOST`` run
  of 32. That case is run at the unit level only, by ``frer_stat_flood``.
- The mutant runner applies a row whose old text appears more than once in
  its file at the row's line number. If the lines above such a row move by
  exactly the distance between two copies of the text (3 lines for M01),
  the runner changes the other copy without an error. Each run prints the
  other lines that hold the same text, but nothing stops the run.

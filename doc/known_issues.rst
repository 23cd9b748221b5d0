Known issues
============

This list holds every feature that is not built yet, every test that fails,
every target that is missed and every weakness found by a test, a probe or by
reasoning. Each has one line and its reason. A failing test listed here is
also named in ``dv/known_issues.txt``, so ``make test`` reports it as XFAIL
without failing.

Not built
---------

- The express prefetch of design review finding 1 is not built, because
  ``wts_tx`` starts a frame as soon as its start rule is met and has no
  input that holds a prefetched frame until it is eligible.
- The stream gate closing on invalid receive and on octets exceeded of IEEE
  802.1Qci is not built, because it needs a per-entry octet limit in the
  gate lists and a charge path from the end token to the gate.
- Layout (placement and routing) has not been run. Every unit is synthesized
  alone at the layout size (``make synth-units``), and the whole switch at
  full size does not yet finish synthesis (see the implementation section).
- Coverage measurement (``make coverage``) is not set up.

Failing or missing checks
-------------------------

- ``top_ct_aligned`` fails: when twelve express frames reach byte 64 in one
  cycle, the last one served, a 10 Gb/s frame of 600 to 1,000 bytes, starts
  65 to 66 cycles after its 64th byte. The 2.5 Gb/s frames of 60 bytes start
  within 36 to 50 cycles. A copy longer than 128 bytes waits for four beats
  in its output FIFO, which the budget's 4 cycles from eligible to the first
  word do not cover.
- ``top_ct_multicast`` fails: a 1,000-byte cut-through broadcast that is the
  last of twelve aligned headers reaches its eleven idle ports 84 to 87
  cycles (10 Gb/s ports) and 103 to 115 cycles (2.5 Gb/s ports) after its
  64th byte, against 64. By the start rule of ``wts_tx`` each copy needs
  four beats from the one read port before it starts, 44 reads for eleven
  copies, which the budget's 10 cycles for the eleventh copy do not cover.
- ``top_buffer_full`` fails because it cannot provoke ``BUFFER_FULL``. With
  the shared pool full, 72 cells stay free, which is the headroom, and long
  frames that the decision drops on eight ports at once take no more cells.
  No traffic at the ports has been found that exhausts the free cells.

- The free-list proof ``dv/formal/bm/wts_bm_free.sby`` is bounded to 16
  steps. Its unbounded task does not converge within 30 minutes, so
  ``make formal`` fails and is not part of CI.

Weaknesses
----------

- The MAC learning queue holds 16 requests. A burst of more than 16 new
  stations in consecutive header slots, or sustained traffic in which most
  headers need a learn, loses learn requests, which ``LEARN_FAIL`` counts.

- While a gate control list runs, the express selector starts a frame only
  when its stream is idle, because the end of a frame still on the MAC is
  not known exactly. This adds about 15 cycles between express frames, so
  short express frames at 10 Gb/s miss line rate while a list runs.
- The guard band assumes 100 ns from the decision to the first word on the
  MAC. A later start (read-port contention, a cut-through copy waiting for
  its ingress, a MAC that is not ready) can end a frame up to that much
  later than the guard band allowed.
- The guard band looks ahead four schedule events, so a frame longer than
  the span of the next four events never fits, even under a gate that stays
  open.
- A hold advance longer than the three intervals before its entry is applied
  when the event enters the lookahead, later than requested.
- A time step is found from the time values alone, so a step that moves the
  time by less than one increment (forward, or backward while the time still
  advances) does not re-anchor the gate lists or the stream gates.

- The receive staging of ``wts_rx`` is built from flops, about 150,000 of
  them in the full build. A RAM-based staging would be far smaller.
- The output FIFOs of ``wts_tx`` are flops (about 77,000 bits in the full
  build).
- A counter read in ``wts_csr`` waits while its counter engine receives an
  event in every cycle, so under sustained full event load a read can wait
  until the load pauses.
- A table request to the stream identification table or the MAC table waits
  for a slot without a header token, so under a header in every slot it
  waits until traffic leaves a gap.
- The maximum SDU check at the end of a frame uses the stream filter as it
  was read at header time, so a table write between the two does not change
  that frame's check.
- A frame dropped at its end record (receive error or maximum SDU) still
  consumes a sequence number of its generator.
- Latent error detection of the recovery functions is simplified: the test
  and reset periods are one period, and only a positive difference is
  tested.
- The full-size Verilator build of the whole design takes about 10 minutes
  of C++ compilation with two jobs, so CI runs longer than its ten-minute
  aim.

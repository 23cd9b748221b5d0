# Winterthur-TSN

Winterthur-TSN is a 12-port time-sensitive Ethernet switch IP in Verilog-2005.
It switches 60 Gb/s through a 1 MiB shared cell buffer in one 384 MHz core
clock, with IEEE 802.1Qbv gate control lists, 802.1Qbu preemption control,
802.1CB replication and elimination, 802.1Qci per-stream filtering and
policing, and one-step transparent-clock timestamps. Each port ends at the
IEEE 802.3 MAC merge service interface with an express and a preemptable
64-bit AXI4-Stream in each direction. Management is a 32-bit AXI4-Lite slave.

```
 24 rx streams (12 ports x express/preemptable, 64-bit AXI4-Stream)
        |
     wts_rx ---- beats, 256 bit, 1 per cycle -----------------> wts_bm (write)
        |                                                          |
        | header and end tokens, 2-cycle slots                     | cells, links,
        v                                                          | counts, frame info
     wts_prs --+--> wts_fdb --------------+                        |
               +--> wts_psfp --> wts_frer <-- decision, end -----> wts_bm (commit)
                                                                   |  copies
                                                                   v
                                                                wts_qm (96 queues)
                                                                   |  1 dequeue per cycle
                                        wts_tas + wts_pre (gates, shapers, selection)
                                                                   |
 24 tx streams <---- wts_tx (edit, timestamps, gearbox) <---- wts_bm (read, 1 beat per cycle)

 wts_ptp: time base to every timed unit       wts_csr: AXI4-Lite, tables, counters, interrupts
```

## Documents

| Document | Contents |
|---|---|
| `doc/interface.rst` | Ports, contracts, forwarding rules, timestamps, resets and the register map, with one section per unit |
| `doc/design.rst` | How the units meet: records, slots, latencies and handshakes |
| `doc/design_review.rst` | Findings of the design review, their fixes and the tests that cover them |
| `doc/verification.rst` | Test plan and testbench |
| `doc/mutants.rst` | Mutation testing flow and table |
| `doc/common.rst` | RAM wrappers, FIFOs, arbiter, and how to add a test |
| `doc/known_issues.rst` | What is not built, failing tests and known weaknesses |
| `sw/include/wts_regs.h` | Register map for software |

## Building and testing

The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys,
tshark and scapy. The test command is:

```
.ci/run
```

It installs tshark and scapy where they are missing and runs `make ci`, which
is `make lint test elab formal mutants`. The targets can also be run one by one.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the full (12 ports, 8,192 cells) and layout (4 ports, 1,024 cells) builds |
| `make test` | Every self-checking test, in parallel. `make test TESTS=a,b` runs some |
| `make elab` | Yosys reads both builds and fails on a latch, a combinational loop, or an undriven or multiply driven net |
| `make mutants` | The mutant rows of the landed units, each against its test |
| `make formal` | Every SymbiYosys proof under `dv/formal`: the free list, vector recovery and the gate-list copy-back |
| `make linerate` | The line-rate run, with its figures |

## Features

Every unit is built to the final microarchitecture of `doc/design.rst`, and
each feature below has passing self-checking tests. `doc/known_issues.rst`
lists what is missing and what still fails, notably the per-port reset in
mid-traffic and the scheduled-traffic reserve under a full bulk load.

| Unit | Built and tested |
|---|---|
| `wts_rx` | 24 streams, 64-to-256-bit packing, FCS check and removal, runts, oversize truncation, MAC errors, start-of-frame timestamps with the sub-cycle offset, staging sized for all streams at line rate, express-first header slots |
| `wts_ptp` | Time base with addend, lead and distributed time, a residence counter that is never stepped, step, slew, event capture, periodic output |
| `wts_prs` | C-tags and S-tags, priority tags, R-TAG with its EtherType from a register, gPTP fields, null and source-MAC stream identification in a two-half table that holds 1,024 arbitrary streams |
| `wts_fdb` | VLAN table with ingress and egress filtering, 8,192-entry 4-way MAC table with learning, station moves, aging, static entries, and management through a shadow way |
| `wts_psfp` | 1,024 stream filters with maximum SDU and latched blocking, 64 stream gates with internal priority values, 512 two-rate three-color meters |
| `wts_frer` | Sequence generation, splitting, vector and match recovery with reset timers and latent error detection |
| `wts_bm` | Cell buffer with free list, links and reference counts, admission with reserved pools and headroom, replication FIFOs, store-and-forward and cut-through |
| `wts_qm` | 96 queues with one enqueue and one dequeue per cycle and a head cache |
| `wts_tas` | Gate control lists with double-buffered banks and copy-back, configuration change at a set time, strict priority, credit-based shapers |
| `wts_pre` | Preemptable classes on the preemptable stream while preemption is active, changed at frame boundaries |
| `wts_tx` | Tag push, pop and rewrite, R-TAG insert and strip, one-step correction, two-step timestamp FIFO, error marker, MAC transmit contract |
| `wts_csr` | AXI4-Lite slave, register map, table engine, 64-bit statistics counters, interrupts |

## Results

These figures were measured on the full build (12 ports, 8,192 cells).

| Figure | Result | Target | Make target |
|---|---|---|---|
| Line rate, ports 0 to 7 at 2.5 Gb/s and 8 to 11 at 10 Gb/s, mixed 64- to 1,518-byte frames, 200,000 cycles | 15,693 frames offered and delivered, none lost or reordered | none lost or reordered | `make linerate` |
| Worst express latency in that run, last ingress word to first egress word | 5,505 cycles (14.3 us) | none | `make linerate` |
| Cut-through enqueue of the eleventh copy of a multicast frame after its decision (unit level) | 14 cycles, 10 after the first copy | 10 after the first copy, from the cut-through budget | `make test TESTS=bm_ct_r4` |
| Twelve aligned express frames, last header token after the first | 11 slots | 11 slots | `make test TESTS=rx_unit` |
| Lint and elaboration of both builds | clean | clean | `make lint elab` |

Timing at 384 MHz has not been measured yet (see `doc/known_issues.rst`).

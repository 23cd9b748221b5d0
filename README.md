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
is `make lint test elab mutants`. The targets can also be run one by one.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the full (12 ports, 8,192 cells) and layout (4 ports, 1,024 cells) builds |
| `make test` | Every self-checking test, in parallel. `make test TESTS=a,b` runs some |
| `make elab` | Yosys reads both builds and fails on a latch, a combinational loop, or an undriven or multiply driven net |
| `make mutants` | The mutant rows of the landed units, each against its test |
| `make formal` | Every SymbiYosys proof under `dv/formal` |
| `make linerate` | The line-rate run, with its figures |

## Features

RESULTS_PLACEHOLDER

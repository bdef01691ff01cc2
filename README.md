# Bergamo-RTR

Bergamo-RTR is a NIC-side fabric router written in SystemVerilog. It sits
between a host DMA engine and four MAC/PCS blocks: two 512-bit host streams in
each direction, four 512-bit flit ports with three virtual channels and
credit flow control, adaptive port choice, 4,096 ordered flows, 4,096 tracked
packets with coalesced acks and timeouts, and an MPI tag-matching engine with
8,192 posted receives and 8,192 unexpected headers. It runs on one 575 MHz
clock.

```
              host DMA                                   MAC/PCS x4
   injection x2 ──► brg_host_tx ──► brg_egress x4 ──────────► tx
                     │      ▲  ▲         ▲
             brg_ord_tbl  brg_adapt   brg_e2e (ids, acks, timeouts)
                                         ▲
   ejection x2 ◄── brg_eject ◄──── brg_ingress x4 ◄────────── rx
                     ▲                   │
                     └──── brg_mctl ◄────┘  (brg_mpost, brg_munexp)
   commands ───────────────►┘
   AXI4-Lite, events, irq ── brg_csr
```

## Status

Every unit is instantiated in `brg_top` and passes its own unit tests, and the
two-instance top-level testbench carries traffic end to end: host injection,
egress, the fabric model with sixteen remote nodes, ingress, matching,
ejection, and acks back to the sender. Matching handles exact and wildcard
posts, messages, cancel, context enable and disable with its purge, hand-off
at the chain limit or a full store with its completion, and context and flow
resume. The register block has per-port and per-context counters, the context
window and error logging. Every unit meets 575 MHz when synthesized alone on
ASAP7 (`make synth UNIT=...`, outside CI). The full design, synthesized
hierarchically by `make synth`, has 989,374 cells and 839 macros and misses
575 MHz by 674 ps, on paths that cross units through ports driven by logic.
Layout of a reduced-size top level and the gate-level check have not been
run. The full list of what is missing or weak is in
[doc/known_issues.rst](doc/known_issues.rst).

## Documents

| Document | Contents |
|---|---|
| [doc/interface.rst](doc/interface.rst) | specification: ports, formats, link protocol, registers, reset, targets |
| [doc/units/](doc/units/) | microarchitecture of each unit |
| [doc/design_review.rst](doc/design_review.rst) | review cases, fixes and the tests that cover them |
| [doc/verification.rst](doc/verification.rst), [doc/verification_match.rst](doc/verification_match.rst) | testbenches, reference models, test lists |
| [doc/build.rst](doc/build.rst) | make targets and the test list format |
| [doc/synthesis.rst](doc/synthesis.rst) | synthesis and layout flow, RAM mapping, per-unit timing |
| [doc/known_issues.rst](doc/known_issues.rst) | features not built, failing tests, missed targets |

Software sees the block through the register header `sw/brg_regs.h`.

## Build and test

```
make lint test coverage elab mutants formal
```

Continuous integration runs these targets one after another (`.ci/run`). They
need Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys with the
Bitwuzla solver, Python 3 and GNU make. `make model` runs the Murphi models
of the link protocol and the free pipeline (needs the Debian package rumur); `make synth` runs the
OpenROAD flow's synthesis on ASAP7 for the whole design or one unit
(`UNIT=<module>`), and `make pnr` lays out one unit, since the whole
design is far above the 40,000 cells a layout run takes. None of these three
is part of CI.

## Measured results

Figures from one run of `.ci/run` on a clean clone (`make test` seed 1 unless
stated).

| Figure | Target | Measured | Make target (test) |
|---|---|---|---|
| injection latency, idle port with credits | 14 cycles unordered, 16 ordered | 12 unordered, 12 ordered | `make test` (top lat_inject) |
| ejection latency without matching | 10 cycles | 6 | `make test` (top lat_eject) |
| matching engine share of matched ejection, chains of at most 2 | 9 of the 16 cycles | 5 from the handshake, 9 from the offer | `make test` (unit/match latency_short, unit/match_smoke latency) |
| matching engine share at chains of 16 | 29 of the 36 cycles | 19 from the handshake, 23 from the offer | `make test` (unit/match latency_long, unit/match_smoke latency) |
| match rate over 64 contexts, chains of at most 2 | one decision per 4 cycles | one per 4.0 cycles | `make test` (unit/match match_rate) |
| dispatch, two-flit packets at full host rate | one packet per cycle | 6,000 packets in 6,000 cycles | `make test` (top dispatch_rate) |
| matched ejection latency, fabric flit to host header beat, chains of at most 2 | 16 cycles | 16 | `make test` (top lat_match_short) |
| matched ejection latency at chains of 16 | 36 cycles | 30 | `make test` (top lat_match_long) |
| adaptive injection, uniform destinations, one port's credit return at a quarter | 95% of 588.8 Gb/s | 99.8% (ports 30.6, 8.5, 30.5 and 30.5% of flits, port 1 slow) | `make test` (top adaptive) |
| ejection efficiency, all traffic of both host streams to one node | none | 96.2% | `make test` (top eject_rate) |
| line coverage of the RTL (source lines of procedural blocks) | 90% | 100% of 1,767, 1 line excluded | `make coverage` |
| branch coverage of the RTL | 90% | 100% of 1,148, 6 branches excluded | `make coverage` |
| cover points of the test plan | all hit | 56 of 56 | `make coverage` |
| mutants, deliberate one-line test bugs | every row killed, at most two waived | 38 rows: 34 killed, 3 proved equivalent, 1 waived | `make mutants` |
| worst setup slack of the full design at 575 MHz, slow corner, after synthesis | 0 ps or more | -674 ps (missed) | `make synth` |
| proofs at the formal configuration | each passes at its stated depth | 5 of 5 pass, all bounded (depths in the verification document) | `make formal` |

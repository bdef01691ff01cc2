# Bergamo-RTR

Bergamo-RTR is a NIC-side fabric router written in SystemVerilog. It sits
between a host DMA engine and four MAC/PCS blocks: two 512-bit host streams in
each direction, four 512-bit flit ports with three virtual channels and
credit flow control, adaptive port choice, 4,096 ordered flows, 4,096 tracked
packets with coalesced acks and timeouts, and an MPI tag-matching engine with
8,192 posted receives and 8,192 unexpected headers. It is designed for one
575 MHz clock.

This is version 1.1 of the RTL, which adds tag ignore masks to the matching
engine, with the class map rule that keeps ordered flows in order across a
CLASS_VC write and its registers CLASS_BUSY and ORD_COUNT0..7. Its VERSION register reads 0x00010001, given as `BRG_VERSION_VALUE`
in the register header. It is not a release: a release needs every unit to
pass `make pnr`, and of its layout tops only brg_adapt, brg_csr and
brg_ord_tbl pass as whole units, with seven sub-modules of brg_host_tx
(Layout). Every unit is
instantiated in `brg_top` and has its own unit tests, and the two-instance
top-level testbench carries traffic end to end through a fabric model with
sixteen remote nodes, with acks back to the sender. No data corruption or
hang is known to a test. The open points are under Known issues.

## Block diagram

Packets from the host are dispatched to an egress port chosen by the flow
table or by port choice, and each one is tracked until its ack arrives.
Arriving packets are buffered per port, matched against posted receives when
they are messages, and ejected to the host stream of their source.

```
  host DMA                                                         MAC/PCS

                 +-------------------------+         +----------------+
  injection x2 ->| brg_host_tx             |-------->| brg_egress x4  |-> tx x4
                 | front, queues, dispatch |         | flit buffers,  |
                 +-------------------------+         | ack flits      |
                    |          |          |          +----------------+
               brg_ord_tbl  brg_adapt  brg_e2e --ack records--^     ^
               ordered      port       packet IDs,                  | credits,
               flows        choice     acks, timeouts               | INIT
                                        ^        ^                  |
                              delivered |        | acks             |
                 +-------------------------+     |   +----------------+
  ejection x2 <--| brg_eject               |<----+---| brg_ingress x4 |<- rx x4
                 | two engines             |         | flit buffers   |
                 +-------------------------+         +----------------+
                     ^                                      |
                     | match results        match requests  |
                 +---------------------------------------------+
  commands ----->| brg_match: brg_mctl, brg_mpost, brg_munexp  |
                 +---------------------------------------------+

  AXI4-Lite, events, irq <-> brg_csr: registers, counters, event merge
```

## Features

- Host injection on two AXI4-Stream streams with a send command per packet,
  per-class room signals and dispatch of one packet per cycle.
- Four fabric ports with 512-bit flits, three virtual channels, credit flow
  control, the INIT exchange, header CRC and link-down handling.
- Adaptive port choice by egress depth, credit deficit and congestion hint,
  for packets and for ack flits.
- 4,096 ordered flows, each pinned to one port while packets are in flight,
  frozen on a drop or a timeout and resumed by software.
- A class map that dispatch holds and applies per packet at select, with an
  outstanding count of ordered packets per class. A CLASS_VC change of a
  class with ordered packets in flight is refused with an error event and
  never waits in hardware, so ordered flows keep their order across it.
- End-to-end tracking of 4,096 packet IDs with generations, acks coalesced up
  to eight per flit, timeouts, and ACK and TIMEOUT events.
- Ejection on two AXI4-Stream streams chosen by source and class, where
  responses and acks never wait behind stalled requests, and packets with a
  lost tail are delivered with a framing error.
- MPI tag matching over 256 contexts with exact and wildcard posts, cancel,
  context enable and disable with purge, hand-off to software at a chain of 16
  or a full store, and resume.
- Tag ignore masks on posted receives: a 32-bit mask per post over the tag,
  on the 256-bit receive command, with oldest-eligible matching in both
  directions and an age-list walk of at most 16 headers for masked
  ANY_SOURCE posts.
- AXI4-Lite registers with per-port and per-context counters, error logging,
  an event stream and a level interrupt.

## Measured results

The simulation, coverage, mutant and proof figures are from one run of
`.ci/run` on a clean clone (`make test` seed 1 unless stated). The synthesis,
layout and gate-level figures are from the runs of their targets described in
the synthesis document, which are not part of CI.

| Figure | Target | Measured | Make target (test) |
|---|---|---|---|
| injection latency, idle port with credits | 14 cycles unordered, 16 ordered | 12 unordered, 12 ordered | `make test` (top lat_inject) |
| ejection latency without matching | 10 cycles | 6 | `make test` (top lat_eject) |
| matching engine share of matched ejection, chains of at most 2 | 9 of the 16 cycles | 5 from the handshake, 9 from the offer | `make test` (unit/match latency_short, unit/match_smoke latency) |
| matching engine share at chains of 16 | 29 of the 36 cycles | 19 from the handshake, 23 from the offer | `make test` (unit/match latency_long, unit/match_smoke latency) |
| match rate over 64 contexts, chains of at most 2 | one decision per 4 cycles | one per 4.0 cycles | `make test` (unit/match match_rate) |
| dispatch, two-flit packets at full host rate | one packet per cycle | 6,000 packets in 6,000 cycles | `make test` (top dispatch_rate) |
| ordered dispatch at full host rate, half the packets ordered, unit rate tests | 996 of 1,000 packets | 996 to 1,000 over seeds 1 to 12 | `make test` (unit/host_tx throughput_ordered, throughput_ordered_ack4, throughput_ordered_ack16) |
| ordered dispatch, every packet ordered, 32 flows shared by both streams | one packet per cycle (0.996 in the window) | 1.0000 at the top (seeds 1 and 2), 2,996 to 3,000 of 3,000 in the unit (seeds 1 to 3) | `make test` (top dispatch_ordered, unit/host_tx ordered_flows) |
| ordered dispatch, every packet ordered, 16 flows of each stream | one packet per cycle (0.996 in the window) | 0.9993 and 0.9990 (seeds 1 and 2) | `make test` (top dispatch_ord_split) |
| dispatch of a lone packet while the other stream keeps its only port busy | bounded | at most 1 packet of the busy stream ahead | `make test` (top dispatch_starve_s0, dispatch_starve_s1, unit/host_tx starve_port) |
| dispatch of a 4 KiB packet while short packets of the other stream, of a response class or of both streams keep taking its egress room | bounded (interface specification, Ordering and dispatch) | left after 64 to 73 packets of the other stream on its port, most of them already in the egress buffer at its first beat (bound of the tests 96), 44 responses, and 65 to 67 with both streams waiting (bound of the tests 192); at most 15 packets of other heads dispatched ahead in the unit tests | `make test` (top room_starve_*, unit/host_tx room_starve, room_ordered, room_class, room_response, room_review_*) |
| match rate with masked posts and masked ANY_SOURCE posts over age lists of at most 2 | one decision per 4 cycles | one per 4.0 cycles | `make test` (unit/match mask_rate, top mask_rate) |
| match rate with the ANY_TAG bank overflowed by masked posts | one decision per 4 cycles | 0.2493 per cycle in the unit, 0.248 at the top (missed) | `make test` (unit/match mask_overflow, top mask_overflow) |
| matched ejection latency with masked ANY_SOURCE posts, chains and age lists of 2 | 16 cycles | 16 | `make test` (top mask_lat) |
| matched ejection latency, fabric flit to host header beat, chains of at most 2 | 16 cycles | 16 | `make test` (top lat_match_short) |
| matched ejection latency at chains of 16 | 36 cycles | 30 | `make test` (top lat_match_long) |
| adaptive injection, uniform destinations, one port's credit return at a quarter | 95% of 588.8 Gb/s | 100.0%, 40,011 flits delivered against 40,000 offered (ports 30.4, 8.5, 30.4 and 30.7% of flits, port 1 slow) | `make test` (top adaptive) |
| ejection efficiency, all traffic of both host streams to one node | none | 97.2% | `make test` (top eject_rate) |
| ejection stream, backlog of one-beat packets from one port and from four, and with slow matches pending | a beat in every cycle with a complete packet waiting, outside a started packet | 1.0000 beats per cycle on each stream, no idle cycle | `make test` (top eject_drain_one_port, eject_drain_one_all, eject_drain_pending) |
| ejection stream, two-beat packets, and with ack flits on every port | a beat in every cycle with a complete packet waiting, outside a started packet | 1.0000 beats per cycle on each stream, no idle cycle | `make test` (top eject_drain_two_port, eject_drain_two_all, eject_acks) |
| ejection stream, backlog of one-beat MPI messages with their results present, from one port and from four | a beat in every cycle with a complete packet waiting, outside a started packet | 1.0000 beats per cycle on each stream | `make test` (top eject_msg_rate_port, eject_msg_rate_all) |
| ejection stream, backlog of one-beat packets from eight remote nodes, on one port and on four | a beat in every cycle with a complete packet waiting, outside a started packet | 1.0000 beats per cycle on each stream, no idle cycle | `make test` (top eject_drain_senders, eject_drain_spread) |
| ejection stream, backlog of one-beat packets from sixteen remote nodes on one port and on four, and from 64 on four | a beat in every cycle with a complete packet waiting, outside a started packet, while two ports each take an ack record in the cycle it is offered and no two ack records in a row are for one sender | no idle cycle on either stream (seeds 1 to 4 on four ports, 1 and 2 with 64 nodes) | `make test` (top eject_drain_sixteen, eject_drain_spread16, eject_drain_many) |
| line coverage of the RTL (source lines of procedural blocks) | 90% | 100% of 2,339 | `make coverage` |
| branch coverage of the RTL | 90% | 100%, 1,568 of 1,568, with 9 points excluded with reasons (6 of them on the three lines whose `if` arm returns from a function, which Verilator 5.052 does not count and covergroups count instead) | `make coverage` |
| cover points of the test plan | all hit | 118 of 118 | `make coverage` |
| mutants, deliberate one-line test bugs | every row killed, at most two waived | 203 rows: 177 killed, 19 proved equivalent, 2 waived, 5 known survivors without a killing test or proof (missed) | `make mutants` |
| worst setup slack of the full design at 575 MHz, slow corner, after synthesis | 0 ps or more | +13.14 ps after fanout repair, reset paths included (worst register-to-register +80.60 ps), no failing endpoint, 1,200,144 cells, with ideal clocks and no wires | `make synth` |
| layout, routed, no DRC violation, setup and hold met at both corners | each unit | `make pnr` fails: brg_adapt, brg_csr and brg_ord_tbl pass whole (brg_ord_tbl with its macros placed in columns, +295.73 ps WC setup, +29.84 ps BC hold); brg_host_tx_front, brg_free_list, brg_ram_2p (flit buffer), brg_host_tx_queue, brg_host_tx_engine, brg_host_tx_events and brg_host_tx_merge pass; brg_host_tx_dispatch was killed for lack of memory in detailed routing, brg_eject (reduced) failed in global routing, and brg_e2e and the reduced layouts of brg_egress, brg_ingress and the matching engine have no result (missed) | `make pnr`, `make pnr UNIT=<top>` |
| gate-level check of the synthesized top | passes | on the netlist of the current RTL, `smoke` and `data_random` passed against an RTL peer, and from X every control output was known from reset through 6,000 idle cycles (`make gate_top` and `make gate_xcheck`, run side by side) | `make gate` |
| proofs at the formal configuration | each passes at its stated depth | 6 of 6 pass, the ingress buffer by induction (unbounded) and the others bounded (depths in the verification document) | `make formal` |

## Layout

A release needs every unit to pass `make pnr` (routed, no router DRC
violation, setup and hold met at both corners at 575 MHz). The whole design
is far above the 40,000 cells that a layout run takes, so plain `make pnr`
lays out the tops listed in `syn/layout_tops.txt` one after another, checks
first that the list names every unit of `brg_top`, and fails if any top
fails. Units below the limit are laid out whole. brg_egress, brg_eject and
brg_ingress are laid out whole at reduced sizes, brg_match as its three parts
at reduced sizes, and brg_host_tx as its sub-modules at full size.
[Synthesis and layout](doc/synthesis.rst), sections Layout forms, Reduced
sizes and Layout results, gives each top with its parameters, cells and
result. Plain `make pnr` has not been run from start to end, and it fails
today.

| Unit | Form | Layout tops that pass |
|---|---|---|
| brg_adapt | whole | 1 of 1 |
| brg_csr | whole | 1 of 1 |
| brg_ord_tbl | whole | 1 of 1 |
| brg_e2e | whole | 0 of 1: no routed result |
| brg_egress | whole, reduced | 0 of 1: stopped before detailed routing |
| brg_eject | whole, reduced | 0 of 1: congestion in global routing |
| brg_ingress | whole, reduced | 0 of 1: stopped before detailed routing |
| brg_host_tx | 8 sub-modules; its own module (about 24,700 cells) is in no layout top | 7 of 8: brg_host_tx_dispatch killed for lack of memory |
| brg_match | 3 parts, reduced | 0 of 3 |

## Known issues

The main open points of this version are below. The full list, with the
limits of each proof, the weaknesses found in review and the failing tests, is
in [Known issues](doc/known_issues.rst).

- Not a release. `make pnr` fails. Of its layout tops, brg_adapt, brg_csr
  and brg_ord_tbl pass whole, and brg_host_tx_front, brg_free_list,
  brg_ram_2p, brg_host_tx_queue, brg_host_tx_engine, brg_host_tx_events and
  brg_host_tx_merge pass. brg_host_tx_dispatch was killed twice for lack of
  memory in detailed routing (39 violations left in its fifth pass),
  brg_eject at reduced size failed in global routing, and brg_e2e and the
  reduced layouts of brg_egress, brg_ingress, brg_mctl, brg_mpost and
  brg_munexp have no result. The logic of brg_host_tx's own module is in no
  layout top. The synthesis figure of the full design has no wire delay in
  it.
- The match rate misses one decision per 4 cycles when masked posts overflow
  the ANY_TAG bank: 0.2493 per cycle in the unit and 0.248 at the top, whose
  two `mask_overflow` tests are known failures. Walks of two indexes then
  meet in one single-port bank.
- A held host stream whose responses fill a port's response reserve, while
  its stalled requests hold the shared credits, makes a longer response for
  the other stream on that port wait until it has fully arrived (interface
  specification, Host stream).
- Five of the six proofs of `make formal` are bounded; the ingress buffer is
  proved by induction. `make formal_long`, outside CI, proves the age walk
  hand-off of masked posts (bounded) and the ingress buffer at 8 slots by
  induction, in 644 and 815 seconds of its 1,800-second limit.
- Mutant rows 87, 189, 200, 211 and 213 survive with neither a killing test
  nor a proof, and rows 86 and 123 are waived, because they differ from the
  design only on stimulus that its own rules forbid. Row 200 needs a state
  that no test builds (brg_host_tx, Room claims), and rows 211 and 213 change
  the behind bit of the port write merge only where no test reaches.
- `.ci/run` took 5,144 s of processor time in its last run, on 8 cores, so
  at least 43 minutes on two cores against an aim of about half an hour. It
  has not been run on two cores.

## Build and test

```
make lint test coverage elab mutants formal
```

Continuous integration runs these targets with `.ci/run`, which prints the
wall and processor time of each step. They need Verilator 5.052, slang, Yosys
with `read_slang`, SymbiYosys with the Bitwuzla solver, Python 3 and GNU make,
and they use ccache when it is installed. `.ci/run` also fails unless Icarus
Verilog and the Yices and Boolector solvers are installed. `make -j` builds
testbenches and runs tests in parallel. `make model` runs the Murphi models of the link protocol
and the free pipeline (needs the Debian package rumur). `make synth` runs the
OpenROAD flow's synthesis on ASAP7 for the whole design or one unit
(`UNIT=<module>`). The whole design is far above the 40,000 cells a layout
run takes, so `make pnr` lays it out as the layout tops of
`syn/layout_tops.txt`, each unit whole, at reduced sizes or by its sub-modules, in runs of their
own, and prints a table of the results. `make pnr UNIT=<module>` lays out one
top, and `make pnr_list` checks that the list covers every unit. None of these
is part of CI. The targets, the test list, the pass rules and the CI times are
described in [Build and test flow](doc/build.rst).

## Documents

| Document | Contents |
|---|---|
| [Bergamo-RTR interface specification](doc/interface.rst) | specification: ports, formats, link protocol, registers, reset, targets |
| [Unit documents](doc/units/) | microarchitecture of each unit |
| [Design review](doc/design_review.rst) | review cases, fixes and the tests that cover them |
| [Top-level verification](doc/verification.rst), [Matching engine verification](doc/verification_match.rst) | testbenches, reference models, test lists |
| [Build and test flow](doc/build.rst) | make targets, test list format, CI steps and times |
| [Synthesis and layout](doc/synthesis.rst) | synthesis and layout flow, RAM mapping, per-unit timing |
| [Known issues](doc/known_issues.rst) | features not built, failing tests, missed targets |

Software sees the block through the register header `sw/brg_regs.h`.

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

Every unit is instantiated in `brg_top`. Matching handles exact posts and
messages, context enable and flow resume; wildcard posts, cancel, purge and
context resume are not built yet. The host injection unit, the receive path
(ingress and ejection) and the matching engine pass their own unit tests. The
top-level tests through two instances are being brought up and are not yet
part of `make test`. The specification is
[doc/interface.rst](doc/interface.rst), the microarchitecture of each unit is
in [doc/units/](doc/units/), and the review table is
[doc/design_review.rst](doc/design_review.rst).

## Build and test

```
make lint test elab
```

This is the command that continuous integration runs (`.ci/run`). It needs
Verilator 5.052, slang, Yosys with `read_slang` and GNU make. See
[doc/build.rst](doc/build.rst) for the targets and the test list.

Software sees the block through the register header `sw/brg_regs.h`.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| register access through AXI4-Lite at the top, including the first cycle after reset | specification | passes | `make test` (csr csr_regs) |

## Known issues

See [doc/known_issues.rst](doc/known_issues.rst).

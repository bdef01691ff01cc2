Known issues
============

Features not yet built
----------------------

- ``make pnr`` has completed only for brg_adapt. A reduced-size top level and
  the other units have not been laid out, and the gate-level check of a
  synthesized netlist (one top-level test, and leaving reset from unknown
  state in Icarus) has not been run. Release 1.0 waits on both.

Missed targets
--------------

- The full design misses 575 MHz. ``make synth`` (hierarchical synthesis of
  the full-size brg_top on ASAP7) gives a worst setup slack of -674 ps after
  fanout repair, with 10,261 failing endpoints (989,374 cells, 839 macros).
  Every unit meets the period when synthesized alone, so the failing paths
  cross units through ports driven by logic: the host dispatch flow update
  through the flow table's busy answer into the dispatch start and the
  allocation in the four egress buffers (-674 ps), the same cone into the
  tracker's ID take (-562 ps and -191 ps) and the flow table (-350 ps), the
  host skid buffer through class decode into its free list (-576 ps), the
  matching purge into the free lists of both stores (-236 ps and -149 ps), the
  register block's class map into the host free list (-73 ps), and the
  ingress header stage into its link tables (-37 ps). Each of these paths
  has since been cut in the RTL (the unit documents' Timing sections say how),
  and the full design has not been synthesized again since. Paths from ``i_rst_n`` are timed apart (135 ps), because the
  reset tree is built at placement.

Formal proofs
-------------

``make formal`` runs five proofs, all bounded (the depths are in the Formal
proofs section of the verification document). None is unbounded: ``abc pdr``
ran 5 to 10 minutes on the order, ingress, credit and ejection harnesses
without converging.

- The credit proof covers brg_ingress alone against a harness sender that
  keeps the egress counters, not the egress RTL, for 26 cycles with
  single-flit packets. Packets cut by an INIT, the 1,024-cycle INIT repeat
  and a sender reset are not covered, and the sender confirmed after a link
  restart is reached only at step 26, at the depth limit.
- The order proof runs at 64 flows, because brg_ord_tbl's flag banks hold 32
  flows per word and do not elaborate at the formal size of 8 flows. Of its
  75 steps, 64 are the table's start-up sweep, so it covers 11 cycles of
  traffic.
- The ingress proof covers brg_ingress_buf alone for 11 steps; drops made in
  the rest of brg_ingress are not covered.
- The matching proof is bounded to 40 cycles (about three operations per
  context) and assumes no hand-off, cancel, disable or resume. Those are
  checked in the matching unit tests by the bind module, up to a context's
  first such operation.
- The ejection proof runs 16 steps with packets of at most two flits, too
  short to reach its 24-cycle bound. The bound can hold for responses only:
  complete responses are served before complete requests, so steady response
  traffic can hold a complete request back without limit.

Weaknesses
----------

- At a hand-off the context's entries stay in the stores until RESUME_CTX
  purges them, so chains shared with other contexts stay long meanwhile.
- A purge that keeps meeting operations on a header's bins holds back every
  post of every context for up to three frames until it takes the lock. The
  purge bound of the specification is counted in frames, and a frame can run
  past 18 cycles when walks collide in one bank after overflow placement.
- The specification gives no time bound for HANDOFF_DONE; the top-level
  testbench waits up to 10,000 cycles for an expected matching event.
- With both ejection streams released together and twelve one-beat
  NOT_MATCHED packets waiting for each, the 24 packets left in 22 cycles, so
  each stream had idle beats while packets were present (top ctx_counters).
  The ejection idle assertion checks only whole idle cycles beside a complete
  packet at a granted read port, not a rate below one beat per cycle.
- An ack flit read takes an ejection engine's read port when both engines are
  reading, which can leave one idle beat on a stream at full rate.
- Dispatch loses rate when packets of one ordered flow on both host streams
  are pinned to a port that the other engine holds. The flow lookup answers as
  of its request cycle, so an ack reaches the dispatch up to two cycles after
  it arrives and a flow stays pinned that much longer. Full host rate with
  ordered packets is not shown (``unit/host_tx throughput_ordered`` below).
- A freed packet ID is offered again two cycles after its free at the
  earliest, because the offered IDs wait in a two-entry register queue.
- A write to CLASS_VC or LOCAL_NID reaches host injection one cycle after the
  register block, which keeps its own copies. No test changes CLASS_VC while
  packets are in flight.
- The per-context counters are not tested across their wrap at 2^32. A read
  of CTX_STATE or CTX_NEXT_SEQ relies on the matching engine answering within
  8 cycles (asserted); the register block has no time-out for it.
- The flow table's four count tables take 128 macros, one per 128 entries.
  The ingress buffer keeps a copy of its flit RAM per host stream (36 macros
  per port).
- The INIT rules of the link were model-checked without a control flit that
  carries both an INIT and an INIT_ACK, and without the ingress putting its
  INIT on the egress's INIT_ACK flit; the ingress and the top-level tests
  cover both. The free pipeline model covers one entry of a flow-table flag
  word, one cookie per ACK event and a one-entry candidate queue.
- The table and tracker runs of the Murphi models describe the design before
  the flow lookup answered from registers and before the packet-ID offer
  queue. They were not updated, so the forwarding now done by the dispatch,
  the offer queue and its delayed count of fresh IDs rest on the unit tests,
  the top-level tests and the order proof.
- Mutants (``make mutants``, deliberate one-line test bugs in
  ``dv/mutants/mutants.tsv``): rows 16, 18 and 43 survive and are proved
  equivalent to the design by Yosys in every mutant run (reasons in
  ``dv/mutants/equivalent.tsv``). Row 42 survives and is waived without a
  proof (reason in ``dv/mutants/waivers.tsv``), because the flow table it
  touches is a separate unit whose read data it changes. Every other row is
  killed. Rows 34 to 41 were written by hand for logic added after the draw
  (counter forwarding, flag-bank and freed-generation forwarding, and the
  dispatch line that replaced row 13), not drawn with the script.

Failing tests
-------------

- ``unit/host_tx throughput_ordered 1`` delivers 981 of 1,000 packets in its
  window and needs 996. Its flow-table stand-in acknowledges an ordered
  packet in the cycle its update is presented, and the design before the
  flow lookup was registered passed only by forwarding such same-cycle acks.
  With acks held back four cycles that design also delivered 984, and 943 to
  977 with 8 to 20 cycles. The top-level dispatch rate with the real tracker
  (top ``dispatch_rate``) still passes at one dispatch per cycle. This test
  passed before and now fails.

Known issues
============

Features not yet built
----------------------

- Layout is done unit by unit. The top is about a million cells at full
  size. A reduced-size top was neither built nor synthesized, because the
  table sizes are package constants that the RTL does not take as
  parameters, and because the tables are macros while most cells are 512-bit
  datapath and control, smaller tables were judged not to bring the top near
  the 40,000 cells that ``make pnr`` takes (a judgement, not a measurement).
  ``make pnr`` passes on brg_adapt only. brg_csr misses fast-corner hold
  (Missed targets). The layout of brg_ord_tbl did not finish: with the common
  settings its global routing overflowed on 182,904 tracks, because its 140
  macros block M1 to M4, and with its own settings in ``syn/config.mk`` (22%
  utilization, an 8 um halo, routing up to M9, a clock leaf per macro) a
  one-pass route still overflowed on 1,407 tracks and the overflow iterations
  were stopped after 62 minutes. brg_e2e (100 macros) has not been laid out.
  The units above 40,000 cells (brg_host_tx, brg_egress, brg_ingress,
  brg_eject, brg_match) cannot be laid out by the target.
- The full design meets 575 MHz after synthesis (19 ps in ``make synth``),
  with ideal clocks and no wires. Without a layout of the top, wire delay is
  not in that figure, and the layout of brg_ord_tbl shows that wires can
  decide a path (Missed targets). Paths from ``i_rst_n`` are timed apart
  (-52 ps), because the reset net reaches every reset gate unbuffered before
  placement builds its tree.

Missed targets
--------------

- brg_ord_tbl misses setup after placement. After clock tree synthesis in
  ``make pnr UNIT=brg_ord_tbl`` the worst slack was -777 ps with the common
  settings and -1,898 ps with its own, against 367 ps after synthesis with
  ideal wires. The count update reads one of the 32 macros of a count table,
  selects the row, adds one and writes all 64 macros of that table and its
  lookup copy in the same cycle. The macros spread over most of the die, and
  wires take more than half of the path. The RTL needs a register between the
  increment and the write ports, with the bypass of the updated count one
  cycle deeper. It has not been built.
- The layout of brg_csr (``make pnr UNIT=brg_csr``) misses hold at the fast
  corner by 20 ps on 127 outputs (``o_cfg``, ``o_axil_*``, ``o_irq``), each a
  flop through its output buffer. It is routed with no DRC violation and
  meets setup at both corners (139 and 675 ps) and hold at the slow corner
  (71 ps). The flow's hold repair saw no violation, so the extraction after
  routing finds these paths at least 50 ps faster than its estimate. A second
  layout with a hold margin of 80 ps stopped in clock tree synthesis at the
  flow's limit of hold buffers.

Formal proofs
-------------

``make formal`` runs six proofs (the depths are in the Formal proofs section
of the verification document). Only the induction proof of brg_ingress_buf, at
4 slots and 2 synthetic tails, is unbounded. The same proof at 8 slots took
674 seconds before the ack record queue and 1,229 seconds with it on a shared
machine, and runs in ``make formal_long``, outside CI. ``abc pdr`` ran 5 to
10 minutes on the order, ingress, credit and ejection harnesses without
converging, and the credit, order, matching and ejection proofs have no
strengthening invariants.

- With the ack record queue, the credit and ingress proofs timed out at the
  300-second limit of ``make formal`` on a machine shared with other jobs and
  passed with the limit raised (Formal proofs in the verification document).
  The ingress proof took 252 seconds of processor time against 205 for the
  buffer before the ack record queue, so on an idle machine it is expected
  to pass with less margin than before; this was not measured on an idle
  machine.
- The credit proof covers brg_ingress alone against a harness sender that
  keeps the egress counters, not the egress RTL, for 26 cycles with
  single-flit packets. Packets cut by an INIT, the 1,024-cycle INIT repeat
  and a sender reset are not covered, and the sender confirmed after a link
  restart is reached only at step 26, at the depth limit.
- The order proof runs at 64 flows, because brg_ord_tbl's flag banks hold 32
  flows per word and do not elaborate at the formal size of 8 flows. Of its
  75 steps, 64 are the table's start-up sweep, so it covers 11 cycles of
  traffic.
- The ingress proofs cover brg_ingress_buf alone, so drops made in the rest
  of brg_ingress are not covered. The induction proof holds at 4 and at 8
  slots, both with 2 synthetic tails. At 8 slots and 8 synthetic tails its
  induction step did not finish in 15 minutes, so that size is proved for 11
  steps only.
- The matching proof is bounded to 40 cycles (about three operations per
  context) and assumes no hand-off, cancel, disable or resume. Those are
  checked in the matching unit tests by the bind module, up to a context's
  first such operation.
- The ejection proof runs 16 steps with packets of at most two flits, too
  short to reach its 24-cycle delivery bound. It checks that at most four
  responses start while a complete request of the stream waits, but the
  delivery of a request within a number of cycles, which also rests on the
  round-robin of the request tier, is not proved.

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
- A response starts before its tail only while the other stream holds fewer
  flits than the VC reserve (16) in its port's response queue. When a held
  stream's queued responses fill that reserve and its stalled requests hold
  the shared pool, a response for the other stream on that port that is
  longer than the reserve left waits for the held stream
  (``unit/ingress rsp_cut_rule``). A response for the held stream that is
  longer than the credits left to it stops on the link with its VC held, so
  the responses behind it on that port wait as well. The response queue count includes synthetic tails, which hold no
  credit. No test places the other stream at exactly 15 and 16 queued flits.
- A complete request that lacks its grant or prefetch room when the ejection
  engine's wait count lets requests go first can be passed by a request of
  another port. With requests on several ports, its wait is bounded only
  while it has them at each request start.
- Dispatch does not reach full host rate with ordered packets. When the next
  packet of an ordered flow comes from the other host stream and finds its
  pinned port held by the other engine at its decision, the choice fails and
  its class is rewound. One round-robin pointer over the 16 stream and class
  heads also lets each stream take its lowest eligible class first, so an
  ordered head that the other stream waits for can stay behind. The flow
  lookup answers as of its request cycle, so an ack reaches the dispatch up to
  two cycles after it arrives. A per-stream pointer with a preference for such
  heads and a port preference away from recently pinned ports gave 992 to
  1,000 dispatches over twelve seeds, but the full-design synthesis then
  failed by 94 ps on the path from the S1 register through head selection
  into the class queues, so it was taken back (Failing tests below).
- In ``top soak_mixed`` each host injection stream, offered beats at full
  rate with mixed lengths, accepted about 0.956 of them, about one cycle per
  packet. The stream rate figure counts header flits and is met
  (``unit/host_tx stream_rate``).
- The reference model applies a purge at once. A CTX_DISABLE that arrives
  while the design still purges after RESUME_CTX (an error in the design) is
  therefore not modelled, and no test sends one. The matching soak tests keep
  each context's commands and messages apart in time, so races within one
  context are covered by the matching unit tests only.
- A freed packet ID is offered again two cycles after its free at the
  earliest, because the offered IDs wait in a two-entry register queue.
- A write to CLASS_VC or LOCAL_NID reaches host injection one cycle after the
  register block, which keeps its own copies. No test changes CLASS_VC while
  packets are in flight.
- The per-context counters are not tested across their wrap at 2^32. A read
  of CTX_STATE or CTX_NEXT_SEQ relies on the matching engine answering within
  8 cycles (asserted); the register block has no time-out for it.
- The flow table's four count tables take 128 macros, one per 128 entries.
  The ingress buffer keeps a copy of its flit RAM per host stream, and its
  ack record queue a RAM of its own (42 macros per port).
- The INIT rules of the link were model-checked without a control flit that
  carries both an INIT and an INIT_ACK, and without the ingress putting its
  INIT on the egress's INIT_ACK flit; the ingress and the top-level tests
  cover both. The free pipeline model covers one flow-table entry, so one
  lane of a flag word, and choices of a second entry only pass through the
  dispatch and are made only while the entry is idle. It has two packet IDs
  in its table part and three in its tracker part, one cookie per ACK event,
  and one-entry candidate and event queues.
- Mutants (``make mutants``, deliberate one-line test bugs in
  ``dv/mutants/mutants.tsv``): rows 16, 18 and 43 survive and are proved
  equivalent to the design by Yosys in every mutant run (reasons in
  ``dv/mutants/equivalent.tsv``). Row 42 survives and is waived without a
  proof (reason in ``dv/mutants/waivers.tsv``), because the flow table it
  touches is a separate unit whose read data it changes. Row 61 (the load
  enable of the ack record queue's write register) survives the ack record
  queue tests and is waived without a proof, because the Yosys equivalence of
  brg_ingress_ack did not finish in 900 seconds. Every other row is
  killed. Rows 61 to 64 were drawn with the script for the ack record queue
  and run with ``dv/mutants/run.py`` on their own, with rows 17, 30, 48 and
  60, which moved with their lines. Rows 34 to 41 and 44 to 60 were written by hand for logic added
  after the rows were drawn with the script, so they test what their writers
  chose to test. Row 58 was removed with the dispatch logic it
  pointed at.

Failing tests
-------------

- The ordered dispatch rate tests of host injection dispatch fewer than the
  996 of 1,000 packets their window needs: ``unit/host_tx
  throughput_ordered`` 981 at seed 1 and 959 at seed 10,
  ``throughput_ordered_ack4`` 981 and ``throughput_ordered_ack16`` 946 at seed
  1 and 958 at seed 5. The stand-in flow table acknowledges in the cycle of
  the update, 4 cycles or 16 cycles after it. The rate is lost as described
  under Weaknesses. ``throughput_ordered 1`` passed with an earlier design
  of the flow lookup and with the per-stream selection that was taken back,
  and fails with the design as it is. The top-level
  dispatch rate with the real tracker (top ``dispatch_rate``) passes at one
  dispatch per cycle.
- The ejection stream does not take a beat in every cycle in which a packet
  for it waits when the packets are one beat long (Ejection stream rate in
  the verification document). Each stream then takes a beat about every other
  cycle (0.49 to 0.55 beats per cycle) in top ``eject_drain_one_port``,
  ``eject_drain_one_all``, ``eject_drain_pending`` and ``eject_stream_one``,
  from one port or from four. Two-beat packets drain at one beat per cycle,
  also with ack flits arriving on every port (``eject_drain_two_port``,
  ``eject_drain_two_all``, ``eject_acks``).

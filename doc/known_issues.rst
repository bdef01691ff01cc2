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
  (Missed targets). The layout of brg_ord_tbl has no result from a routed
  design (Missed targets). brg_e2e (100 macros) has not been laid out.
  The units above 40,000 cells (brg_host_tx, brg_egress, brg_ingress,
  brg_eject, brg_match) cannot be laid out by the target.
- The full design meets 575 MHz after synthesis (19 ps in ``make synth``),
  with ideal clocks and no wires. Without a layout of the top, wire delay is
  not in that figure, and the earlier layout of brg_ord_tbl showed that wires
  can decide a path (Missed targets). That run predates the registered
  write ports of brg_ord_tbl and brg_e2e. Paths from ``i_rst_n`` are timed apart
  (-52 ps), because the reset net reaches every reset gate unbuffered before
  placement builds its tree.

Missed targets
--------------

- The layout of brg_ord_tbl has no routed result. With the registered write ports and 44 macros, ``make pnr
  UNIT=brg_ord_tbl NUM_CORES=2`` found no setup violation after clock tree
  synthesis or after global routing, which had no overflow. The flow's report
  after global routing gives 112 ps of setup slack and 30 ps of hold slack at
  the slow corner with estimated parasitics, against -777 ps after clock tree
  synthesis on the earlier RTL. Six clock leaf buffers have input slews of up
  to 838 ps against the 320 ps limit. Detailed routing was killed by the system
  for lack of memory at 16.2 GB after 64 minutes, at 20% of its first pass with no
  violation, so the routed-net count, the router DRC count and the slack at
  both corners are missing, and the fast corner has not been timed. One run
  was made, with the settings for brg_ord_tbl in ``syn/config.mk``.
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
4 slots and 2 synthetic tails, is unbounded. The same proof at 8 slots takes
674 seconds and runs in ``make formal_long``, outside CI. ``abc pdr`` ran 5 to
10 minutes on the order, ingress, credit and ejection harnesses without
converging, and the credit, order, matching and ejection proofs have no
strengthening invariants.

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
- An ack flit read takes an ejection engine's read port when both engines are
  reading, which can leave one idle beat on a stream at full rate.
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
- No simulation test fills the ingress buffer's ack output queue while the
  packet tracker holds off its ready. A test bug in the queue's room count
  that ignores that ready survived top ``data_random`` and ``ack_burst``; the
  formal ingress proof finds it at step 6.
- In ``top soak_mixed`` each host injection stream, offered beats at full
  rate with mixed lengths, accepted about 0.956 of them, about one cycle per
  packet. The stream rate figure counts header flits and is met
  (``unit/host_tx stream_rate``).
- The reference model applies a purge at once. A CTX_DISABLE that arrives
  while the design still purges after RESUME_CTX (an error in the design) is
  therefore not modelled, and no test sends one. The matching soak tests keep
  each context's commands and messages apart in time, so races within one
  context are covered by the matching unit tests only.
- A freed packet ID is offered again three cycles after its free at the
  earliest, because it is pushed into the recycled queue from a register and
  the offered IDs wait in a two-entry register queue.
- A write to CLASS_VC or LOCAL_NID reaches host injection one cycle after the
  register block, which keeps its own copies. No test changes CLASS_VC while
  packets are in flight.
- The per-context counters are not tested across their wrap at 2^32. A read
  of CTX_STATE or CTX_NEXT_SEQ relies on the matching engine answering within
  8 cycles (asserted); the register block has no time-out for it.
- The flow table's four count tables take 32 macros, with four entries in a
  word of 60 or 52 of the 64 bits. The ingress buffer keeps a copy of its flit RAM per host stream (36 macros
  per port).
- The INIT rules of the link were model-checked without a control flit that
  carries both an INIT and an INIT_ACK, and without the ingress putting its
  INIT on the egress's INIT_ACK flit; the ingress and the top-level tests
  cover both. The free pipeline model covers one flow-table entry, so one
  lane of a flag word and of a count word, and choices of a second entry
  only pass through the dispatch and are made only while the entry is idle.
  It has two packet IDs in its table part and three in its tracker part,
  counts that wrap at 3, one cookie per ACK event, and one-entry candidate
  and event queues. Its table part runs twice to stay within five minutes,
  once without timeouts and once with timeouts but without dispatch freezes
  and choices of a second entry, so a timeout is not checked in the same run
  as a dispatch freeze.
- ``make model`` depends on the load of the machine. Its tracker run took
  135 seconds at a load average of 10 to 14, but did not finish within the
  target's five minutes at a load average of about 22, where it took 559
  seconds on its own.
- Mutants (``make mutants``, deliberate one-line test bugs in
  ``dv/mutants/mutants.tsv``): rows 16, 18 and 43 survive and are proved
  equivalent to the design by Yosys in every mutant run (reasons in
  ``dv/mutants/equivalent.tsv``). Row 42 survives and is waived without a
  proof (reason in ``dv/mutants/waivers.tsv``), because the flow table it
  touches is a separate unit whose read data it changes. Every other row is
  killed. Rows 34 to 41 and 44 to 60 were written by hand for logic added
  after the rows were drawn with the script, so they test what their writers
  chose to test. Row 58 was removed with the dispatch logic it
  pointed at. Rows 61 to 69 were drawn with the script from the flow table
  and the tracker after their writes were registered. Rows 61, 62, 64 and 67
  survive and are waived without a proof (reasons in
  ``dv/mutants/waivers.tsv``): 61 and 67 set a stage valid in reset, which
  only the init sweep sees, 62 widens a slice beyond the flow index, which
  the simulator reads as zero and the equivalence frontend rejects, and 64
  clears the frozen bit that a timeout also sets. These rows and the rows on
  the same files (3, 39, 40, 44 and 52) were run with ``dv/mutants/run.py``
  per file, and ``make mutants`` over the whole table was not run after
  these changes.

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

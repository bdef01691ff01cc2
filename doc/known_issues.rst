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
  ``make pnr`` passes on brg_adapt and brg_csr. The layout of brg_ord_tbl has no result from a routed
  design (Missed targets). brg_e2e (100 macros) has not been laid out.
  The units above 40,000 cells (brg_host_tx, brg_egress, brg_ingress,
  brg_eject, brg_match) cannot be laid out by the target. Of their
  sub-modules, brg_mctl_decide, brg_mctl_purge, brg_ingress_parse,
  brg_ingress_link, brg_ingress_evt, brg_host_tx_front, brg_host_tx_events
  and brg_host_tx_engine pass ``make pnr``. brg_mctl_write, the combinational
  select of the store write ports, has no flop for the constraints to take
  the port clock from and cannot be laid out alone. The
  other sub-modules have no finished layout. Even with every sub-module laid
  out, the logic of these units' own modules and of brg_mctl itself stays
  outside any layout, and brg_ingress_buf is above the limit without its
  sub-modules, so brg_ingress has no set of layout tops that covers it
  (synthesis document, Layout forms).
- The synthesis figures have ideal clocks and no wires. Without a layout of the top, wire delay is
  not in that figure, and the earlier layout of brg_ord_tbl showed that wires
  can decide a path (Missed targets). That run predates the registered
  write ports of brg_ord_tbl and brg_e2e. Paths from ``i_rst_n`` are timed apart
  (-52 ps in the full-design ``make synth`` of release 1.0 and +35.82 ps in
  that of the current RTL), because the
  reset net reaches every reset gate unbuffered before placement builds its
  tree.

Missed targets
--------------

- ``.ci/run`` aims at about half an hour on two cores. Its last run took
  1,042 s on 8 cores with 4 jobs and a layout sharing the machine, with
  4,144 s of processor time, which suggests at least 35 minutes on two
  cores (build document, Continuous integration). The whole script was not
  run on two cores. The tests (1,710 s of processor time for 314 runs), the
  mutants (1,405 s for 162 rows) and the proofs (1,008 s) take nearly all of
  it, and the testbench builds, made once for the tests and once for the
  mutants, take more than half of the first two.

- The layout of brg_ord_tbl has no routed result after three attempts on
  the RTL with registered write ports and 44 macros (``make pnr
  UNIT=brg_ord_tbl NUM_CORES=2``, synthesis document, What was run and what
  was not). The furthest reached detailed routing, with 22% utilization,
  routing up to M9 and one clock leaf per macro. Its global route had no
  overflow, and the flow's report after it gave 112 ps of setup slack and
  30 ps of hold slack at the slow corner with estimated parasitics. Its
  detailed routing was killed for lack of memory at 16.2 GB at 20% of the
  first pass. With the common settings at 40% utilization, detailed placement
  found no site for a buffer of the repair after global routing. At 30%
  utilization the global route had no overflow, and the flow's report after
  it gave 32 ps of setup slack at the slow corner and -29 ps of hold slack at
  the fast corner, on a macro whose clock pin one leaf buffer of a cluster of
  four reaches with a slew of 1,062 ps. Its detailed routing grew past 9 GB
  at 10% of the first pass and was stopped. The routed-net count, the router DRC count and the slack at both
  corners from a routed design are missing. Both problems were reproduced on
  a small test top with 44 macros (synthesis document, Macro clock leaves and
  routing memory). A clock leaf for each 1R1W macro, as the 22% layout had,
  reduces but does not remove the late macro clock there, and it is not in
  the common settings, because no layout of a project unit with it has
  finished.
  No setting was found that avoids the growth of routing memory.

- The match rate misses one decision per 4 cycles when masked posts overflow
  the ANY_TAG bank. In the unit test mask_overflow (``make test``, 2,560
  masked posts over 64 contexts, every chain at most 2, an exact post behind
  each of the 512 overflowed ones) it was 0.2493 per cycle, 2,559 decisions in
  10,266 cycles. An overflowed entry sits in the bank of another index, so the
  message's walks of both indexes read one single-port bank, the lower index
  goes first, and a frame whose reads do not fit slots 1 and 2 is stretched.
  The latency of single messages to overflowed keys stayed within its target
  (6 cycles against 9). Keeping these collisions off the decision path needs
  more read bandwidth per bank or a placement that never shares a bank
  between the chains of one message, and neither has been built.

- The top-level test mask_overflow (``make test``, 2,200 masked posts without
  ANY_SOURCE over 64 contexts, every chain at most 2) misses the same target.
  Two of its four bursts of 128 messages took 512 cycles from the first to the
  last header beat at B, 0.248 decisions per cycle, with a message waiting at
  B in every one of those cycles, and the other two took 508. Its single
  messages met the latency target (worst 16 cycles against 16).

Formal proofs
-------------

``make formal`` runs six proofs (the depths are in the Formal proofs section
of the verification document). Only the induction proof of brg_ingress_buf, at
4 slots and 2 synthetic tails, is unbounded. The same proof at 8 slots runs
in ``make formal_long``, outside CI, as does the age walk proof of the
matching engine. ``abc pdr`` ran 5 to
10 minutes on the order, ingress, credit and ejection harnesses without
converging, and the credit, order, matching and ejection proofs have no
strengthening invariants.

- The two proofs of ``make formal_long`` pass within its 1,800-second
  limit only when other jobs do not hold them back. Run under ``nice`` on a
  machine at a load average of 17 to 25 on 8 cores, both reached the limit,
  and they passed there only with raised limits, in 1,856 seconds
  (match_walk) and 3,363 seconds (ingress_induction_large). Run at normal
  priority, with the other jobs of the machine under ``nice``, they passed
  in 644 and 815 seconds.
- The time limit of each proof is 600 s. In the last run of ``.ci/run`` on 8
  cores, with a synthesis sharing the machine, the matching proof took 378 s,
  credit 265 s, ingress 234 s, eject 150 s, order 82 s and ingress_induction
  79 s. On two cores, or on a more loaded machine, the matching proof may
  reach the limit.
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
  context). No hand-off event is due within them, because its stores never
  fill, its chains never pass the chain limit, and the earliest age walk
  hand-off shows its event at step 44. The proof checks that no HANDOFF
  event appears and that a walking post takes one of the first two headers
  of its age list or none. Cancels, disables, resumes and deliveries are not
  driven, so HANDOFF_DONE and hand-offs at a full chain or store are not
  covered. Those are checked in the matching unit tests by the bind module,
  up to a context's first such operation.
- The age walk hand-off is checked by ``match_walk`` for 47 cycles, only in
  ``make formal_long``, with a narrowed stimulus (messages on one port,
  posts with ANY_SOURCE only, enables at post sequence zero, events taken at
  once). It covers the earliest hand-off and the operations before it, not
  the context's later messages and posts.
- Both matching proofs run at an age walk limit of 2, not the 16 of the
  product, with tags of two bits and masks whose bits above bit 1 are all
  equal. Walks longer than two headers, tags with high bits set and masks
  with mixed high bits are not proved.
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
- The top-level ports do not show when a match result reaches the ejection
  engines, so the message queue tests produce results before, in the same
  cycle as and after a header reaches its queue head, but cannot tell which
  case each message met.
- brg_mctl_ctx checks that no delivery comes without its result only when
  the end-of-purge scanner looks at the context, once in 256 frames, by the
  difference of the result and delivery counts falling in the upper half of
  its 12-bit range. A context with more than 2,047 undelivered results would
  fail that check as well, which the ingress buffers (256 flits per port)
  should keep from happening, by reasoning rather than a test. While the
  undelivered count was a flip-flop per context, every delivery was checked
  against it.
- The specification gives no time bound for HANDOFF_DONE; the top-level
  testbench waits up to 10,000 cycles for an expected matching event.
- The specification gives no rule for a CLASS_VC change of a class whose
  ordered packets are in flight. Packets of one flow then travel on two VCs,
  which the egress interleaves per flit and the ejection serves apart, so a
  later short packet can reach the host ahead of an earlier long one. This
  was found by reasoning and not run: ``cfg_traffic`` switches only classes
  that carry no ordered packets.
- The ejection idle assertion exempts a last beat held for want of room in
  the delivery record queue, and a stall at link pace on the port at the head
  of the packet order. The second exemption is matched by port, so a stall of
  a later packet of the same port is exempt as well. The ack coalescer takes
  a delivery from each stream per cycle, but makes the second one wait a cycle
  when both would push a record, both need a new slot, or one would take the
  slot the other uses (brg_e2e: end-to-end tracking, Ack coalescing). The top
  rate tests saw no such wait with one-beat packets.
- A packet that an ejection engine starts before its tail keeps the stream
  until its tail, so a complete packet of another port behind it waits while
  the started one waits for its next flit. In an earlier integration, top
  ``eject_acks`` at seed 2 showed three idle cycles of this kind after the
  backlogs had drained. It passes on the current design, which does not
  remove the cause.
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
- Dispatch loses a few cycles in a thousand with ordered packets at full host
  rate. Two ordered packets of one flow, or of two flows predicted to be
  pinned to one port, that come from the two streams one after the other
  cannot be decided in consecutive cycles while the engines copy back to back,
  so the second waits a cycle. The flow lookup gives a busy bit and not a
  count, so an ack in the two cycles that the lookup leaves out does not reach
  the decision. The pin prediction of dispatch counts only the sends and acks
  that it sees while it holds a flow, and a choice still fails when a
  prediction is wrong. Over seeds 1 to 12, ``unit/host_tx throughput_ordered``,
  ``throughput_ordered_ack4`` and ``throughput_ordered_ack16`` dispatch 997
  to 1,000, 995 to 1,000 and 996 to 1,000 of 1,000 packets, and
  ``throughput_ordered_ack4`` at seed 7 dispatches 995, below the 996 that the
  window needs. Only the seeds in the test list are run in CI.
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
  each context's commands and messages apart in time. Races within one
  context are covered by the matching unit tests and, at the top level, by
  ``match_race`` and ``done_order``.
- In ``match_race`` and ``done_order`` the scoreboard accepts either order for
  a receive command and a message of one context when the command is taken
  from 16 cycles before the message's header arrives at B to 256 cycles after
  it. A design that applied a command that much too early or too late against
  a message would pass them. The bounds are a choice of the testbench, since
  the ports do not show when the engine takes a message.
- The 40,000-cycle hold of ``done_order`` was compared with the purges of that
  test as run (with the streams not held, every RESUME_DONE was taken within
  9,107 cycles of the first command), not derived from the purge bound of the
  specification.
- A freed packet ID is offered again three cycles after its free at the
  earliest, because it is pushed into the recycled queue from a register and
  the offered IDs wait in a two-entry register queue.
- A write to CLASS_VC or LOCAL_NID reaches host injection one cycle after the
  register block, which keeps its own copies. No test changes CLASS_VC while
  packets are in flight.
- The top-level scoreboard decides whether a delivered MSG is matched from
  its own copy of CLASS_VC of the receiving instance, which register writes
  do not update, and the VC a packet arrives on is set by CLASS_VC of its
  sender. match_ctx_range writes the same value at both instances and sets
  the copies itself. A test that writes CLASS_VC under traffic, or gives the
  two instances different values, would be checked against a wrong VC.
- The fabric tests send no flit on VC 3 and never take a link down, because
  the ack records an egress discards at a link down cannot be told from the
  ports, so a test with link events would have to allow losses (as
  soak_link does) and could no longer check each fault exactly.
- The per-context counters are not tested across their wrap at 2^32. A read
  of CTX_STATE or CTX_NEXT_SEQ relies on the matching engine answering within
  8 cycles (asserted); the register block has no time-out for it.
- The flow table's four count tables take 32 macros, with four entries in a
  word of 60 or 52 of the 64 bits. The ingress buffer keeps a copy of its flit
  RAM per host stream, and its ack record queue a RAM of its own (42 macros
  per port).
- Two reads of macros keep logic in front of their enables and addresses.
  The flit RAM of each egress port is read in the cycle of the flit
  selection, so ``i_cr_due``, the output queue count and the credit tests
  reach the enables of its 16 macros, for the head flit latency of 4 cycles.
  The descriptor RAM of each host stream is read in the cycle of the fetch,
  with the fetch arbiter in front of its 4 macros (brg_egress: fabric egress
  port, Timing, and brg_host_tx: host injection, Timing).
- More macro ports keep logic in front of them (Synthesis and layout,
  Registered macro ports). The read enables of the matching stores' bin
  tables follow the issue arbitration, the purge's lock compares and its
  row scan's zero test of bin read data (64 and 50 macros). In brg_e2e the
  scanner's read enable follows an add and compare of the candidate count
  (34 macros). The enables of every ``brg_fifo_ram`` follow its counts and
  the push and pop of the cycle (the recycled queue of brg_e2e, 32 macros,
  and the free lists of the stores, 16 per posted bank and 64). None of
  these has been laid out.
- The flits that the host engines send to the egress ports now leave the
  host flit buffers without a register and are registered in the egress
  ports, so in the full design the wire from the macros of a host stream to
  the four egress ports is on that path. Its delay after layout is not known.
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
  ``dv/mutants/mutants.tsv``). Rows 16, 18, 43, 68, 102, 104 and 159 survive,
  and each mutant run proves again with Yosys that they are equivalent to the
  design (reasons in ``dv/mutants/equivalent.tsv``). All seven were proved
  in the last run of ``.ci/run``. The proof of row 43 ran out of its 900
  seconds once on a loaded machine, because the wider operation record of the
  tag ignore masks lengthens the proof of brg_mctl, and the proof of row 102
  did the same once at a load average of about 25 and finished in the next
  run. Rows 42 and 95 are waived without a proof
  (``dv/mutants/waivers.tsv``). Rows 69, 71, 77 to 79, 86, 87, 89, 92, 108,
  119, 123 and 147 survive with neither a test that kills them nor a finished
  proof, and are listed with their reasons in
  ``dv/mutants/known_survivors.tsv``. Rows 77 to 79, 86, 92 and 147 set the
  reset value of a register whose valid bit is reset or whose effect only
  the init sweep sees, rows 69, 71, 87, 89, 119 and 123 change a value in
  cycles or cases in which it cannot differ but their Yosys proofs did not
  finish or do not apply, and row 108 changes ``o_tlast`` and ``o_tuser``
  only while ``o_tvalid`` is low. None of them changes a port value that the
  specification defines, so no test can kill them, and the proof of
  ``run.py`` pairs registers by name, so it cannot close where a register
  itself differs. Rows 80 and 84, listed with them before, are killed by
  ``unit/host_tx stream_rate`` and by ``unit/host_tx pin_table``.
- Of the rows added with the tag ignore masks and the rate work, rows 61 to
  72, 73 to 80, 86 to 94, 95 to 98, 99 to 110 and 117 to 119 were drawn with
  the script from the changed files of the matching engine, dispatch, flow
  table and tracker, ack record queue, ejection engine and coalescer. The
  script draws from whole files, so few of them fell on new lines. Rows 81 to
  85 (dispatch) and 111 to 116 (the mask lines of the matching engine) were
  written by hand for the new logic, as were rows 34 to 41 and 44 to 60 before
  them, and rows 126 to 143 for the result lookup of the flit behind each
  request queue head in brg_eject, the head flags of brg_ingress_buf and the
  request wait bound of the ejection engine, so they test what their writers
  chose to test. Row 58 was removed with the dispatch logic it pointed at, and
  row 110 with the second request choice of the ejection engine.
- Rows 120 to 125 were drawn with the script from brg_mctl_ctx when the
  context counts moved into a RAM. Five of them are killed by unit/match
  tests, and row 123 survives (above).
- Rows 144 to 147 were drawn with the script from the two matching stores
  when their bin tables got a write stage, and none of them fell on the new
  lines. Rows 148 to 151 were written by hand for the bypass of that stage,
  and ``dv/mutants/run.py`` found each of them killed by a unit/match test.
- Rows 152 to 155 were added for the match request queue of brg_ingress,
  and rows 156 to 161 were drawn with the script from the host injection
  engine and the egress buffer, when their macro writes were registered. In
  the last run of ``.ci/run`` row 159 survived and was proved equivalent, and
  the others were killed.
- Rows 162 to 170 were written by hand for the registered sequence increment
  of brg_mctl, the read enables of brg_e2e_track and the pin-down drop of
  dispatch, so they also test what their writer chose to test. All nine are
  killed (Top-level verification, Mutants).
- Verilator 5.052 does not count the arm of an ``if`` whose body returns
  from a function, so such an arm reads zero however often it is taken. The
  three arms of this kind in the RTL (the round-robin pick of the ejection
  engine and the two forward arms of the count table in brg_mctl_ctx) are
  excluded from branch coverage, and covergroups in ``dv/cover`` count the
  same conditions in their place. An exclusion covers a whole line, so the
  other arm of each of those ``if`` statements is dropped from the figure as
  well, and the covergroups sample only the cycles in which the result is
  used.

- The fabric model of the top-level testbench takes every head or ack flit
  that an instance sends between the fabric's INIT and its INIT_ACK as lost,
  however long after the INIT it arrives, because the specification bounds
  only the flits already in the egress pipeline and gives no number of cycles.
  In the seed sweep such flits arrived at most 6 cycles after the INIT
  (verification document, Seed sweep).
- ``unit/match_smoke purge`` accepts a chain hand-off of a context other than
  the held one of each round without checking that a chain of that context
  was full, because the test keeps no model of the stores. The two such
  hand-offs of seed 8 were checked once, outside the test, by a replay of its
  trace against the chain rules of the specification.
- The random tests run in CI at the seeds of the test list only. The seed
  sweep (unit tests at seeds 3 to 12, top-level tests at seeds 3 to 8) is not
  repeated by CI.

Failing tests
-------------

- ``unit/match mask_overflow`` and ``top mask_overflow`` miss the match rate
  with the ANY_TAG bank overflowed (Missed targets). Both are listed in
  ``dv/known_failing.txt``.

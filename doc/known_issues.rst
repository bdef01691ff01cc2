Known issues
============

Features not yet built
----------------------

- The top (about a million cells) has not been laid out. Measured with
  ``make synth_cells`` at a quarter of their sizes, brg_egress (33,247 cells)
  and brg_ingress (38,937) fall below the 40,000 cells of ``make pnr``, and
  brg_eject (170,713), brg_host_tx (111,800 at 128 flits) and brg_match
  (164,643) do not. In brg_eject and brg_match the smaller tables fall below
  the 4,096 bits that the RAM wrappers put in macros and are built from
  flops, so they have more cells than at full size (Synthesis and layout,
  Reduced sizes). brg_host_tx cannot be set below 128 flits, because its
  response reserve and slot width are package constants.
- The reduced-size layout of brg_egress has no routed result. Its detailed
  routing was stopped by hand twice, at 80% of the first pass and in the
  second pass, to free memory for a synthesis of the full design, and the
  reduced brg_ingress has not been laid out.
- The units above 40,000 cells (brg_host_tx, brg_egress, brg_ingress,
  brg_eject, brg_match) cannot be laid out by the target. ``make pnr`` passes
  on brg_adapt, brg_csr and nine sub-modules of those units. brg_e2e has not
  been laid out, brg_ord_tbl has no routed result (Missed targets),
  brg_mctl_write has no flop to take the port clock from, and the other
  sub-modules have no finished layout. The logic of the large units' own
  modules is in no layout top, and brg_ingress_buf is above the limit without
  its sub-modules, so no set of tops covers brg_ingress (Synthesis and layout,
  Layout forms and Layout results).
- The synthesis figures have ideal clocks and no wires, so wire delay is not
  in them until the top is laid out. A layout of brg_ord_tbl before its write
  ports were registered showed that wires can decide a path (brg_ord_tbl:
  ordered-flow table, Timing).

Missed targets
--------------

- ``.ci/run`` aims at about half an hour on two cores, and the whole script
  has not been run on two cores. Its last run took 939 s on 8 cores with 8
  jobs, with 5,144 s of processor time, which suggests at least 43 minutes on
  two cores (Build and test flow, Continuous integration). The tests (2,004 s
  of processor time for 409 runs), the mutants (2,421 s for 203 rows) and the
  proofs (699 s) take
  nearly all of it, and the testbench builds, made once for the tests and
  once for the mutants, take more than half of the first two.
- The match rate misses one decision per 4 cycles when masked posts overflow
  the ANY_TAG bank. The unit test mask_overflow (``make test``, 2,560 masked
  posts over 64 contexts, every chain at most 2, an exact post behind each of
  the 512 overflowed ones) makes 2,559 decisions in 10,266 cycles, 0.2493 per
  cycle. An overflowed entry sits in the bank of another index, so both walks
  of the message read one single-port bank and a frame whose reads do not fit
  slots 1 and 2 is stretched. Single messages to overflowed keys stay within
  their latency target (6 cycles against 9). A fix needs more read bandwidth
  per bank or a placement that never shares a bank between the chains of one
  message, and neither has been built.
- The top-level test mask_overflow (``make test``, 2,200 masked posts without
  ANY_SOURCE over 64 contexts, every chain at most 2) misses the same target.
  Two of its four bursts of 128 messages took 512 cycles from the first to
  the last header beat at B (0.248 decisions per cycle, with a message
  waiting at B in every cycle), and the other two took 508. Its single
  messages met the latency target (worst 16 cycles against 16).

Formal proofs
-------------

``make formal`` runs six proofs, whose depths are given in Top-level
verification, Formal proofs. Only the induction proof of brg_ingress_buf, at
4 slots and 2 synthetic tails, is unbounded. The same proof at 8 slots and the
age walk proof of the matching engine run in ``make formal_long``, outside
CI. ``abc pdr`` ran 5 to 10 minutes on the order, ingress, credit and
ejection harnesses without converging, and the credit, order, matching and
ejection proofs have no strengthening invariants.

- The two proofs of ``make formal_long`` pass within its 1,800-second limit
  only when other jobs do not hold them back. Under ``nice`` at a load
  average of 17 to 25 on 8 cores, both reached the limit and passed only
  with raised limits, in 1,856 s (match_walk) and 3,363 s
  (ingress_induction_large). At normal priority, with the other jobs under
  ``nice``, they passed in 644 and 815 s.
- Each proof has a limit of 600 s. In the last run of ``.ci/run`` on 8
  cores, with a synthesis sharing the machine, the matching proof took 378 s
  (credit 265 s, ingress 234 s, eject 150 s, order 82 s, ingress_induction
  79 s), so on two cores or a busier machine it may reach the limit.
- The credit proof covers brg_ingress alone, against a harness sender that
  keeps the egress counters, for 26 cycles with single-flit packets. Packets
  cut by an INIT, the 1,024-cycle INIT repeat and a sender reset are not
  covered, and the sender confirmed after a link restart is reached only at
  step 26, the depth limit.
- The order proof runs at 64 flows, because the flag banks of brg_ord_tbl
  hold 32 flows per word and do not elaborate at the formal size of 8 flows.
  Of its 75 steps, 64 are the start-up sweep, so it covers 11 cycles of
  traffic.
- The ingress proofs cover brg_ingress_buf alone, so drops made in the rest
  of brg_ingress are not covered. The induction proof holds at 4 and at 8
  slots with 2 synthetic tails. At 8 slots and 8 tails its induction step did
  not finish in 15 minutes, so that size is proved for 11 steps only.
- The matching proof is bounded to 40 cycles (about three operations per
  context), in which no hand-off is due, because its stores never fill, its
  chains never pass the chain limit and the earliest age walk hand-off shows
  its event at step 44. It checks that no HANDOFF event appears and that a
  walking post takes one of the first two headers of its age list or none.
  Cancels, disables, resumes and deliveries are not driven, so HANDOFF_DONE
  and hand-offs at a full chain or store are not covered. The bind module
  checks them in the matching unit tests, up to a context's first such
  operation.
- ``match_walk`` checks the age walk hand-off for 47 cycles, only in ``make
  formal_long``, with a narrowed stimulus (messages on one port, posts with
  ANY_SOURCE only, enables at post sequence zero, events taken at once). It
  covers the earliest hand-off and the operations before it, not the
  context's later messages and posts.
- Both matching proofs run at an age walk limit of 2, not the 16 of the
  product, with two-bit tags and masks whose bits above bit 1 are all equal.
  Longer walks, tags with high bits set and masks with mixed high bits are
  not proved.
- The ejection proof runs 16 steps with packets of at most two flits, short
  of its 24-cycle delivery bound. It checks that at most four responses start
  while a complete request of the stream waits, but not that a request is
  delivered within a bound, which also rests on the round-robin of the
  request tier.

Weaknesses
----------

- A packet that fails at dispatch on a port held by the other engine a
  second time, behind a hold of two flits or fewer, claims the port (brg_host_tx,
  Port claims), but no test drives that case alone.
- When several responses of one ejection stream are stuck on different ports
  (each longer than the response reserve, arriving while the other stream's
  held requests take the shared pool), they share the response round-robin
  after ARRIVE_WAIT starts, and no strict bound is derived for the last of
  them (brg_eject: ejection, Packet choice). ``arrive_wait`` drives one stuck
  response.
- The bounds of room waits for two waiting classes of one stream, for both
  streams' waiters and with a port claim held (interface specification,
  Ordering and dispatch) are derived and not reached by a test. The unit tests
  drive one waiter, three waiting classes of one stream and the waiters of
  both streams, with at most 15 packets ahead, and no test drives a room wait
  while the other stream claims a port.
- No top-level test drives the ejection stream with more remote senders than
  the ack coalescing slots and one port usable for ack records, a case outside
  the ejection-stream target. Unit ``e2e_coal_sixteen`` drives it and fails
  unless deliveries are held there.
- A port whose link changes more often than its share of the event merge
  (one input for the four ports, served in turn with the other sources) can
  fill its fifteen held changes and lose events in pairs, counted in its
  EVT_LOST, while the event queue still has room. ``csr/unit
  csr_port_fair`` checks only that such a port's events and EVT_LOST add up.
- The top-level ``match_race`` and ``done_order`` scoreboards place first a
  receive command taken more than 16 cycles before the message's header
  arrives, although the Matching section lets the two be taken in either
  order while their windows overlap, so a design that meets the
  specification could fail them. They also accept either order up to 256
  cycles after the arrival, after the header beat as well.
- At a hand-off the context's entries stay in the stores until RESUME_CTX
  purges them, so chains shared with other contexts stay long meanwhile.
- A purge that keeps meeting operations on a header's bins holds back every
  post of every context for up to three frames until it takes the lock. The
  purge bound of the specification is counted in frames, and a frame can run
  past 18 cycles when walks collide in one bank after overflow placement.
- The top-level ports do not show when a match result reaches the ejection
  engines. The message queue tests produce results before, in the same cycle
  as and after a header reaches its queue head, but cannot tell which case
  each message met.
- brg_mctl_ctx checks that no delivery comes without its result only when
  the end-of-purge scanner visits the context, once in 256 frames, by the
  difference of the result and delivery counts falling in the upper half of
  its 12-bit range. A context with more than 2,047 undelivered results would
  fail that check as well, which the ingress buffers (256 flits per port)
  should prevent, by reasoning rather than a test. While the undelivered
  count was a flip-flop per context, every delivery was checked against it.
- The specification gives no time bound for HANDOFF_DONE. The top-level
  testbench waits up to 10,000 cycles for an expected matching event.
- The ejection idle assertion exempts a last beat held for want of room in
  the delivery record queue, and a stall at link pace on the port at the
  head of the packet order. The second exemption is matched by port, so a
  stall of a later packet of the same port is exempt as well.
- A response starts before its tail only while the other stream holds fewer
  flits than the VC reserve (16) in its port's response queue. When a held
  stream's queued responses fill that reserve and its stalled requests hold
  the shared pool, a response for the other stream on that port that is
  longer than the reserve left waits for the held stream (``unit/ingress
  rsp_cut_rule``). A response for the held stream that is longer than its
  credits left stops on the link with its VC held, and the responses behind
  it on that port wait as well. The response queue count includes synthetic
  tails, which hold no credit. No test places the other stream at exactly 15
  and 16 queued flits.
- A complete request that lacks its grant or prefetch room when the ejection
  engine's wait count lets requests go first can be passed by a request of
  another port. With requests on several ports, its wait is bounded only
  while it has them at each request start.
- No simulation test fills the ingress buffer's ack output queue while the
  packet tracker holds off its ready. A test bug in the queue's room count
  that ignores that ready survived top ``data_random`` and ``ack_burst``, and
  the formal ingress proof finds it at step 6.
- In ``top soak_mixed`` each host injection stream, offered beats at full
  rate with mixed lengths, accepted about 0.956 of them, about one cycle per
  packet. The stream rate figure counts header flits and is met
  (``unit/host_tx stream_rate``).
- The reference model applies a purge at once, so a CTX_DISABLE that arrives
  while the design still purges after RESUME_CTX (an error in the design) is
  not modelled, and no test sends one. The matching soak tests keep each
  context's commands and messages apart in time. Races within one context
  are covered by the matching unit tests and, at the top level, by
  ``match_race`` and ``done_order``.
- In ``match_race`` and ``done_order`` the scoreboard accepts either order
  for a receive command and a message of one context when the command is
  taken from 16 cycles before the message's header arrives at B to 256
  cycles after it. A design that applied a command that much too early or
  too late would pass them. The bounds are a choice of the testbench,
  because the ports do not show when the engine takes a message.
- The 40,000-cycle hold of ``done_order`` was compared with the purges of
  that test as run (with the streams not held, every RESUME_DONE was taken
  within 9,107 cycles of the first command), not derived from the purge
  bound of the specification.
- A freed packet ID is offered again three cycles after its free at the
  earliest, because it is pushed into the recycled queue from a register and
  the offered IDs wait in a two-entry register queue.
- A write to LOCAL_NID reaches the admission of host injection one cycle
  after the register block, which keeps its own copy. A CLASS_VC write takes
  the register block's write channel for five cycles, and the next one is
  not taken while the CLASS_VC_BUSY event of the one before still waits for
  the event queue, so with the event stream stalled a second refused write
  holds the write channel until the host takes events.
- The top-level class map model does not see the cycle in which dispatch
  decides a CLASS_VC write, selects an ordered packet or frees its ID. It
  bounds each ordered count over the possible cycles, and a write bit that
  the bounds leave undecided is settled by a read of CLASS_VC or a
  CLASS_VC_BUSY event, or taken as applied when no event comes within 5,000
  cycles, a time the specification does not give. No top-level test decides
  a write in the cycle of an ordered select (``unit/host_tx
  class_vc_select`` does).
- The fabric tests send no flit on VC 3 and never take a link down. The ack
  records that an egress discards at a link down cannot be told from the
  ports, so a test with link events would have to allow losses (as
  soak_link does) and could no longer check each fault exactly.
- The per-context counters are not tested across their wrap at 2^32. A read
  of CTX_STATE or CTX_NEXT_SEQ relies on the matching engine answering within
  8 cycles (asserted), and the register block has no time-out for it.
- The flow table's four count tables take 32 macros, with four entries in a
  word of 60 or 52 of the 64 bits. The ingress buffer keeps a copy of its
  flit RAM per host stream, and its ack record queue a RAM of its own (42
  macros per port).
- Two macro reads keep logic in front of their enables and addresses. The
  flit RAM of each egress port is read in the cycle of the flit selection,
  so ``i_cr_due``, the output queue count and the credit tests reach the
  enables of its 16 macros, for the head flit latency of 4 cycles. The
  descriptor RAM of each host stream is read in the cycle of the fetch, with
  the fetch arbiter in front of its 4 macros (brg_egress: fabric egress port,
  Timing, and brg_host_tx: host injection, Timing).
- More macro ports keep logic in front of them, each listed with its reason
  in Synthesis and layout, Registered macro ports. The read enables of the
  matching stores' bin tables (64 and 50 macros) follow the issue
  arbitration, the purge's lock compares and the zero test of bin read data
  in its row scan. In brg_e2e the scanner's read enable (34 macros) follows
  an add and compare of the candidate count. The enables of every
  ``brg_fifo_ram`` follow its counts and the push and pop of the cycle (the
  recycled queue of brg_e2e, 32 macros, and the free lists of the stores, 16
  per posted bank and 64). The same list holds the entry array writes and
  walk reads of the stores and the flit RAM reads and match request queue of
  brg_ingress. None of these has been laid out.
- The flits that the host engines send to the egress ports leave the host
  flit buffers without a register and are registered in the egress ports, so
  in the full design the wire from the macros of a host stream to the four
  egress ports is on that path. Its delay after layout is not known.
- The INIT rules of the link were model-checked without a control flit that
  carries both an INIT and an INIT_ACK, and without the ingress putting its
  INIT on the egress's INIT_ACK flit, which the ingress and top-level tests
  cover. The free pipeline model covers one flow-table entry, two packet IDs
  in its table part and three in its tracker part, counts that wrap at 3, one
  cookie per ACK event and one-entry candidate and event queues. Choices of a
  second entry only pass through the dispatch and are made only while the
  entry is idle. Its table part runs twice to stay within five minutes, once
  without timeouts and once with timeouts but without dispatch freezes and
  second-entry choices, so a timeout is not checked in the same run as a
  dispatch freeze.
- ``make pnr`` fails (Synthesis and layout, Layout results). brg_e2e has
  no routed layout. brg_host_tx_dispatch was killed twice for lack of memory
  in detailed routing, once with 39 violations left in its fifth pass at
  about 11 GB. brg_eject at ``RESULT_IDX_W 7 PF_DEPTH 1`` failed in global
  routing with congestion, and the reduced layouts of brg_egress,
  brg_ingress, brg_mctl, brg_mpost and brg_munexp were stopped or killed
  before the end of detailed routing on a machine shared by several
  layouts. Plain ``make pnr`` has not been run from start to end.
- The logic of brg_host_tx's own module (the links to the next flit of each
  flit buffer, the port decode onto the port write merges and the accept
  gate, about 24,700 cells) is in no layout top.
- The reduced layout tops cover every module of their units, but at the
  reduced sizes, and none of the reduced configurations was simulated.
- Detailed routing takes memory in proportion to the die area, about 0.2 MB
  per um2 in its first pass and more over the whole route, and a detailed
  route of 21,000 to 33,000 cells took 9 to 11 GB. brg_ord_tbl routed within
  7.6 GB once its die was sized for its 44 macros, placed in columns by a
  script (Synthesis and layout, Macro placement). brg_e2e (100 macros) has no
  such placement yet and needs it.
- ``make model`` depends on the load of the machine. Its tracker run took
  135 s at a load average of 10 to 14, but did not finish within the
  target's five minutes at a load average of about 22, where it took 559 s
  on its own.
- Mutants (``make mutants``, deliberate one-line test bugs in
  ``dv/mutants/mutants.tsv``). Rows 16, 18, 43, 68, 102, 104 and 159 survive
  and are proved equivalent to the design with Yosys in each mutant run
  (reasons in ``dv/mutants/equivalent.tsv``), and all seven were proved in
  the last run of ``.ci/run``. The proof of row 43 ran out of its 900 s once
  on a loaded machine, because the wider operation record of the tag ignore
  masks lengthens the proof of brg_mctl, and that of row 102 did the same
  once at a load average of about 25 and finished in the next run.
- Rows 69, 71, 77 to 79, 89, 92, 95, 108, 119 and 147 survive, and each
  mutant run proves them equivalent with the sequential miter of
  ``dv/mutants/miter.py`` (method, size and reason in
  ``dv/mutants/equivalent.tsv``). Rows 69, 89, 92, 95 and 147 are proved at
  reduced sizes, rows 77 to 79 on a harness of dispatch and the flow
  table at 64 flows, and row 108 with ``o_tlast`` and ``o_tuser`` compared
  only while ``o_tvalid`` is high. Row 42 is killed by ``unit/host_tx
  lookup_ordered``. Rows 171 and 172 restore the faults of rows 5 and 9,
  which left the table while their statements were still in the design, and
  both are killed. The statement of row 58 is back in dispatch without a row.
- Rows 86 and 123 are waived (``dv/mutants/waivers.tsv``). Each differs from
  the design only on stimulus that the design's own rules forbid (an access
  to the flow table during its init sweep, and updates that the assertions
  of brg_mctl_ctx exclude), which the miter does not assume. Rows 87, 189,
  200, 211 and 213 survive with neither a test nor a proof (``dv/mutants/known_survivors.tsv``).
  Row 87 reads two bits that the language leaves undefined, which Verilator
  reads as zero, and a four-state simulation of the flow table could show it
  but has not been run. Row 189 changes the reset value of the refused
  classes that dispatch sends with the decision of a CLASS_VC write, which
  the register block reads only with the decision, and no proof harness
  joins the two units. Row 200 lets a stream that holds a port claim give
  way to the other stream's ready room waiter, which matters only when that
  waiter waits for the port claim, a state that no test builds. Rows 211 and
  213 change the behind bit that orders two headers in the port write merge,
  only in cycles in which the other engine is not reading its last flit of
  the port; neither is shown observable or proved equivalent. Rows 80 and 84,
  listed as survivors before,
  are killed by ``unit/host_tx stream_rate`` and ``unit/host_tx
  pin_table``.
- Of the rows added with the tag ignore masks and the rate work, rows 61 to
  72, 73 to 80, 86 to 94, 95 to 98, 99 to 110 and 117 to 119 were drawn by the
  script from whole changed files of the matching engine, dispatch, flow table
  and tracker, ack record queue, ejection engine and coalescer, so few of them
  fell on new lines. Rows 81 to 85 (dispatch) and 111 to 116 (the mask lines
  of the matching engine) were written by hand for the new logic, as were rows
  34 to 41 and 44 to 60 before them and rows 126 to 143 for the result lookup
  of the flit behind each request queue head in brg_eject, the head flags of
  brg_ingress_buf and the request wait bound of the ejection engine, so they
  test what their writers chose to test. Row 58 was removed with the dispatch
  logic it pointed at, and row 110 with the second request choice of the
  ejection engine.
- Rows 120 to 125 were drawn by the script from brg_mctl_ctx when the context
  counts moved into a RAM. Five of them are killed by unit/match tests, and
  row 123 survives (above).
- Rows 144 to 147 were drawn by the script from the two matching stores when
  their bin tables got a write stage, and none fell on the new lines. Rows
  148 to 151 were written by hand for the bypass of that stage, and
  ``dv/mutants/run.py`` found each killed by a unit/match test.
- Rows 152 to 155 were added for the match request queue of brg_ingress, and
  rows 156 to 161 were drawn by the script from the host injection engine
  and the egress buffer when their macro writes were registered. In the last
  run of ``.ci/run`` row 159 survived and was proved equivalent, and the
  others were killed.
- Rows 162 to 170 were written by hand for the registered sequence increment
  of brg_mctl, the read enables of brg_e2e_track and the pin-down drop of
  dispatch, so they also test what their writer chose to test. All nine are
  killed (Top-level verification, Mutants).
- Rows 173 to 192 were drawn by the table's script from the new lines of the
  class map in dispatch and the register block, ten in control logic and ten
  in data. Rows 184 and 186 are proved equivalent by the same netlist, row
  189 survives (below), and the others are killed by the class map tests of
  unit/host_tx, csr and top. With the class map in dispatch, row 85 no longer
  lowers the rate of ``unit/host_tx throughput_ordered`` below its bound and
  is killed by ``throughput_ordered_ack4``, which was added to its tests.
- Verilator 5.052 does not count the arm of an ``if`` whose body returns from
  a function, so such an arm reads zero however often it is taken. The three
  arms of this kind in the RTL (the round-robin pick of the ejection engine
  and the two forward arms of the count table in brg_mctl_ctx) are excluded
  from branch coverage, and covergroups in ``dv/cover`` count the same
  conditions instead. An exclusion covers a whole line, so the other arm of
  each of those ``if`` statements is dropped from the figure as well, and the
  covergroups sample only the cycles in which the result is used.
- The fabric model of the top-level testbench takes every head or ack flit
  that an instance sends between the fabric's INIT and its INIT_ACK as lost,
  however long after the INIT it arrives, and does not check the limit of
  five such flits that the specification sets. In the seed sweep such flits
  arrived at most 6 cycles after the INIT (Top-level verification, Seed
  sweep).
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

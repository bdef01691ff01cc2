Design review
=============

Before design work, the plan was checked by working concrete cases through
it. Each fault found this way is listed with its failing case, its severity,
the fix taken (or the reason for none) and the test or run that covers it. Rows 18 to 21 come from a second review of the
plan, rows 22 to 25 from the Murphi models of the link and the flow
table, row 26 from a top-level run, and row 27 from the progress rule of the
matching engine's purge. Rows 28 to 31 come from the review of the tag ignore
masks, made the same way on the plan of that feature and the matching
specification, and rows 32 to 35 from the review of the rule for CLASS_VC
writes while ordered packets are in flight. Rows 36 to 42 come from runs at
the top-level ports and from a review of the room claims of dispatch, made
the same way on the design. The last column names the tests by their folder below ``dv`` and their name
(``top`` is the two-instance top-level testbench); ``make test`` runs them.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - The credit INIT is sent once. A link that comes up later than its peer
       misses it and its egress never gets credits; a peer that resets alone is
       never re-initialized; body flits of a packet cut by the peer's INIT
       leak credits.
     - critical
     - INIT carries a 4-bit sequence number and repeats every 1,024 cycles
       until the matching INIT_ACK. Every INIT is answered. An INIT at an
       initialized egress is a peer restart: the packet in progress is
       abandoned, the egress restarts at a head flit, and its own ingress
       closes its open packet and sends a fresh INIT. Data between INIT and
       INIT_ACK is dropped.
     - Murphi link model (make model); unit/egress egress (its init_repeat,
       fresh_init, restart and link_down parts); unit/ingress init_repeat, peer_restart; top
       init_drop, reset_traffic; formal credit (make formal, ingress side,
       single-flit packets, bounded to 26 cycles)
   * - 2
     - A link drops in the middle of a MSG packet that was already matched.
       Dropping it loses the consumed post and shifts later results, and an
       eject engine that started it waits for its tail forever.
     - critical
     - A stored packet is never dropped. A lost tail is replaced by a
       synthetic tail, the packet is delivered with its match result and the
       tuser error bit, and it is not acked.
     - unit/ingress link_down, framing, phantoms; top link_down
   * - 3
     - After reset a reused packet ID and generation is freed early by an ack
       from before the reset, so an ordered flow moves with a packet still
       outstanding.
     - major
     - Acks are dropped and dispatch is held for the QUIET time after reset.
     - unit/e2e e2e_quiet, ord_reset_traffic; top reset_traffic
   * - 4
     - A matched message waits on a stalled host stream while its context is
       handed off; a later message is delivered HANDED_OFF and software
       matches it to the same post, which is consumed twice.
     - critical
     - HANDOFF_DONE waits for host delivery of every result produced before
       the cut; RESUME_DONE waits for the purge and for delivery of every
       HANDED_OFF result. A per-context count of undelivered results tracks
       both.
     - unit/match_smoke handoff, purge; unit/match chain_handoff,
       resume_ctx; top handoff_chain
   * - 5
     - A disable with entries present, followed at once by an enable and a
       post; the background purge removes the new post.
     - major
     - Disable and hand-off enter PURGING, which ends with DISABLE_DONE or
       HANDOFF_DONE. Posts are rejected, cancels miss and enable or resume is
       an error while purging.
     - unit/match disable_purge; unit/match_smoke purge, purge_race
   * - 6
     - A request for stream 0 stalls mid-packet on host tready while a
       response on the same port for stream 1 waits, because a port's buffer
       fed one engine at a time.
     - critical
     - The ingress read port is granted every cycle, acks first, then an
       engine that can take a flit. Engines keep a small prefetch buffer per
       port, and responses go first at packet boundaries.
     - unit/ingress rsp_pass, ack_prio; top stall_response
   * - 7
     - A post that matches an unexpected header unlinks it from a bin it could
       not lock at issue, while a message of another context appends to that
       bin after the freed entry. The purge took no bin locks.
     - critical
     - A matching post takes the header's remaining bin locks before any
       write, waiting only for older operations; younger operations do not
       write the unexpected store before it has them. The purge unlinks one
       entry at a time under its bin locks.
     - unit/match collide_exact, collide_race; unit/match_smoke late_lock;
       formal match (make formal, bounded to 40 cycles, no purge)
   * - 8
     - Ordered packet A on stream 0, then B of the same flow on stream 1.
       Stream 0's engine is busy with a long packet, so B is dispatched first.
     - major
     - A per-class order FIFO of stream numbers dispatches ordered packets of
       a class in first-beat order across both streams, stream 0 first on a
       tie.
     - unit/host_tx alternate; top ordered
   * - 9
     - The timeout scanner and an ack both read ID X as live; both free it, it
       enters the free FIFO twice and the flow count falls twice.
     - major
     - Ack and timeout frees share one read-modify-write pipeline that frees
       only an ID still live with the same generation.
     - Murphi pipeline model (make model); unit/e2e e2e_ack_timeout_race
   * - 10
     - Full rate in two-flit packets needs an allocation write, an ack read
       and a scan read on the tracker every cycle, against one read port.
     - major
     - The tracker is split by reader into separate tables.
     - unit/e2e e2e_full_rate; top dispatch_rate
   * - 11
     - The flow table needs a dispatch and an ack read-modify-write every
       cycle, two reads and two writes on a 1R1W table.
     - major
     - The dispatch side owns pin and a sent count; the ack side owns a
       returned count with a copy for dispatch; outstanding is their
       difference modulo 2^13. The frozen and kept flags are three XOR banks,
       one per writer.
     - Murphi pipeline model (make model); unit/e2e ord_hazard, ord_alias,
       ord_flag_word; formal order (make formal,
       bounded to 75 cycles)
   * - 12
     - A post that takes a header from the middle of its context's age list
       needs five accesses on a one-port store when prev and next share a
       word, more than the four slots of a decision.
     - major
     - prev and next are kept in separate arrays, so each pointer update is
       one whole-word write, and each bank works in a fixed four-slot frame
       with one slot kept for purge and cancel.
     - unit/match match_rate; unit/match_smoke rate (one decision per 4
       cycles over 64 contexts)
   * - 13
     - Adaptive target: one VC holds at most 224 flits against 234 that a
       600 ns round trip needs, so a good port carries about 184 Gb/s and three
       give about 553 Gb/s, short of 559 Gb/s.
     - major
     - A slow port is masked only when it cannot take the packet, and credit
       returns are bounded (16 pending or 8 cycles). The test states packet
       sizes, weights and round trip.
     - top adaptive
   * - 14
     - The host header and payload flit 0 written in one cycle to one write
       port stall the host one beat per packet.
     - none
     - No change. Rates are counted in flits with the header included, the
       reading under which the packet ID sizing holds.
     - unit/host_tx throughput; top dispatch_rate
   * - 15
     - One ACK event per packet at one packet per cycle, plus MATCH events,
       exceeds one event per beat; ack intake stalls and the ID pool runs dry.
     - major
     - ACK events carry up to seven cookies.
     - unit/e2e e2e_full_rate, e2e_event_stall
   * - 16
     - An ack flit and an engine's packet flit are written to one egress
       buffer in one cycle, two writes on one port.
     - minor
     - Ack records are held in their own eight-entry queue per egress port
       and formed into flits at the output.
     - unit/egress egress (its ack_first and random parts)
   * - 17
     - An ANY_SOURCE post that stays posted while 2^31 newer posts are made
       loses to a newer exact post.
     - minor
     - None in hardware. The limit is stated in the specification.
     - unit/match seq_wrap_exact, seq_wrap_wild
   * - 18
     - Request credits are exhausted because the remote host stopped taking
       requests. The local host sends 65-flit requests on a stream; the third
       stops after 14 flits and tready falls, so a response behind it cannot
       enter although its class has room. With both hosts needing to send
       responses before taking more requests, two nodes deadlock.
     - critical
     - Each stream shows per class whether a maximum-size packet fits
       (o_inj_room), and a host offers a packet only while its bit is high.
       65 flits per stream are kept for the response classes.
     - unit/host_tx host_room, room_contract, room_pending
   * - 19
     - Post P matches header E and needs E's (context, tag) bin, which
       message M of another context has locked and read for its append. If P
       waits for M they deadlock; if not, M appends after the freed E.
     - critical
     - When an older post needs a bin held by a younger operation, the
       younger one releases its locks and restarts from its bin reads after
       the unlink.
     - unit/match_smoke late_lock; unit/match collide_race; formal match
       (make formal, bounded to 40 cycles)
   * - 20
     - Host stream 1 is stalled and its requests hold all but one of port 0's
       request credits. A request for stream 0 starts cut-through and takes
       the last shared credit's flit; a response for stream 0 then needs that
       credit, so responses wait until stream 1 drains.
     - critical
     - A request starts before its tail has arrived only if its port and VC
       hold no flits for the other stream. A response starts before its tail
       while the other stream's response queue on its port holds fewer flits
       than the VC reserve, so it keeps a reserved credit that only it uses.
       Otherwise a packet waits until it is fully received.
     - unit/ingress deadlock_rule, rsp_cut_rule; top stall_response,
       soak_rsp_behind
   * - 21
     - An ordered packet A times out while still waiting at the receiver (a
       host stall longer than the timeout). Its count falls to zero, software
       resumes, and packet B takes another port and overtakes A.
     - major
     - A timeout keeps the flow on its pinned port even at count zero.
       Resume clears the frozen bit; resume with the re-pin flag also releases
       the pin, set by software only after the destination confirms earlier
       packets were delivered or lost.
     - Murphi order model (make model); unit/e2e ord_timeout_keep; top
       ack_timeout; formal order (make formal, bounded to 75 cycles)
   * - 22
     - Every INIT that reaches an initialized egress is taken as a peer
       restart, so the two ends answer each other's INITs with fresh INITs
       forever.
     - critical
     - Sequence 0 is kept for the INIT after reset or link-up and asks the peer
       to start over; only it triggers a fresh INIT (1 to 15), and only when
       the ingress is not already waiting.
     - Murphi link model (make model); unit/egress egress (its fresh_init
       part)
   * - 23
     - A repeated INIT applied after the egress has started sending gives it
       more credits than the receiver has room for.
     - critical
     - An egress sends data only after a control flit without INIT confirms
       its INIT_ACK arrived; a repeat of the last applied INIT changes nothing;
       a waiting ingress sends the INIT on every control flit and holds its
       returns.
     - Murphi link model (make model); unit/egress egress (its init_repeat
       and conservation parts); formal credit (make formal, the ingress
       holding its returns, bounded to 26 cycles)
   * - 24
     - Returns that belong to an INIT from before a reset reach the egress
       after it and inflate its counters.
     - major
     - Returns at an egress with no INIT applied are ignored.
     - Murphi link model (make model); unit/egress egress (its no_init part)
   * - 25
     - A node resets while the peer's egress has never received an INIT; the
       peer's ingress stays silent and one direction never gets credits.
     - major
     - An INIT with sequence 0 triggers a fresh INIT whatever the egress
       state.
     - Murphi link model (make model); top init_drop
   * - 26
     - Every packet goes to one node. Its ingress buffers are full of packets
       waiting for ejection and the links toward it wait for credits, yet a
       host stream with tready high is idle in about one cycle of ten. The two
       ejection engines shared one read port per buffer, so two packets read
       from the same port ran at half rate each, and a response still arriving
       was read at link pace ahead of complete requests.
     - major
     - Each ingress buffer has one read port per host stream, with a copy of
       the flit RAM and of the result table for each, and one slot free queue
       per port. The ack queue takes the two ports in turn, and the grant comes
       from registers. An engine takes complete packets before packets still
       arriving. An assertion in brg_eject_engine checks that a stream does not
       idle while a complete packet for it waits on a free read port.
     - unit/ingress eject_rate, throughput, ack_prio, rsp_pass; formal
       ingress and eject (make formal, bounded to 11 and 16 cycles);
       formal ingress_induction (make formal, unbounded at 4 slots)
   * - 27
     - Operations on the bins of a disabled context arrive in every frame, so
       stage 1 or stage 2 always holds one of the bins of its next header. The
       purge takes a bin only in a frame in which no operation holds it, so it
       never ends and DISABLE_DONE never comes.
     - major
     - The purge shows the lock it may take to the issue logic before it takes
       it, and after two failed attempts on one header it holds back posts and
       every operation on the header's bins. The specification bounds a purge
       in frames (Receive commands).
     - unit/match purge_bound, purge_lock
   * - 28
     - 64 contexts, every hashed chain at most 2 long, and context 5 holds 16
       unexpected headers. A masked ANY_SOURCE post that is eligible for none
       of them reads all 16 age-list entries and stretches its frame to 18
       cycles. A message of context 9 waits behind it with a matched latency
       of about 28 cycles, and any post that reads 3 or more entries drops the
       rate below one decision per 4 cycles.
     - major
     - An age list walked by a post counts as a chain for the match-rate and
       matched-latency targets and for the purge bound, and the frame stretch
       counts its reads like chain reads. No target figure changes
       (specification, Matching and Performance targets).
     - unit/match mask_rate, mask_latency; top mask_rate, mask_lat
   * - 29
     - Placement tested the mask field for zero, the walk tested it for
       neither zero nor all ones, and the any_tag bit was kept apart. A post
       with any_tag clear and a mask of all ones walked the exact unexpected
       chain and missed an older eligible header, which a later message then
       took. A CANCEL with any_tag set and a zero mask field missed a post
       stored with an all-ones mask, so the cancelled post matched later.
     - major
     - The mask is normalized when the command is decoded: all ones when
       any_tag is set, the field otherwise. The index, the list walked, the
       stored mask and the cancel compare use only this effective mask.
     - unit/match mask_place, mask_cancel; top mask_any_tag, mask_cancel
   * - 30
     - 2,560 masked posts over 64 contexts, every chain at most 2. The ANY_TAG
       bank holds 2,048, so 512 overflow into another bank, where a message's
       exact and ANY_TAG walks collide and take 2 more cycles, with no margin
       left in the rate.
     - minor
     - The targets stand. The rate and the matched latency are measured with
       the ANY_TAG bank overflowed, and a miss is listed as a known issue. The
       rate misses (0.2493 and 0.248 decisions per cycle), and the latency
       holds.
     - unit/match mask_overflow; top mask_overflow
   * - 31
     - At the formal size no age list is longer than 4 entries, so a walk
       limit of 16 and its hand-off are never checked against the ghost age
       list.
     - minor
     - The walk limit is a parameter (AGE_WALK_LIMIT), set low in the formal
       configuration, and the oldest-eligible proof covers the walk-limit
       hand-off.
     - formal match_walk (make formal_long, bounded to 47 cycles, walk limit
       2); formal match (make formal, bounded to 40 cycles); unit/match
       age_limit; top mask_age_walk
   * - 32
     - Class 3 is on the request VC with one ordered packet P1 outstanding to
       node B, whose host holds the stream P1 lands on, and class 3 is moved
       to the response VC. In the first plan the next ordered class 3 packet,
       a response to an idle node C, waited at dispatch for the ack of P1, so
       a response waited behind a request stalled on host ejection, a host
       waiting for the reply of C deadlocked until P1 timed out, and the
       timeout reported a packet that B still delivered.
     - critical
     - Nothing waits in hardware. A CLASS_VC bit applies to a class only while
       the class has no ordered packet outstanding (ORD_COUNT0..7,
       CLASS_BUSY). Otherwise that bit is refused with ERROR CLASS_VC_BUSY
       naming the class, the other bits of the write apply, and software
       drains the class and writes again (specification, Class map changes).
     - top classvc_v1, classvc_refuse, classvc_sequence, classvc_random
   * - 33
     - Class 3 has no ordered packet outstanding. Dispatch selects a long
       ordered packet A on the request VC, and the count rises only when the
       decision commits a few cycles later. A CLASS_VC write lands in between,
       finds the count at zero and applies, so packet B of the same flow goes
       on the response VC and overtakes A.
     - major
     - Dispatch fixes each packet's VC at select from its own class map and
       carries it with the packet. The count rises at select, and the write
       is decided in the select stage against counts that include an ordered
       select of the same cycle.
     - unit/host_tx class_vc_select (a write in each cycle from two before to
       three after an ordered select), class_vc_random; make model (run
       class, with the write as a free input)
   * - 34
     - An ordered ID whose ack arrives in its timeout scan window is
       decremented by both paths when the count lives outside the free
       pipeline, so the count goes below zero and the class never drains. The
       tracker record has no class to decrement by, and a 12-bit count reads
       zero at 4,096 outstanding.
     - major
     - Each packet ID records its class. The count falls only at the free
       pipeline's write under its live and generation check, and it is 13 bits
       wide. Assertions check that it never goes below zero or above
       NUM_PKT_IDS and that it equals the live and selected ordered packets of
       the class.
     - unit/e2e e2e_class_race; unit/host_tx class_vc_random, class_vc_full;
       top classvc_ord_count, classvc_full_count; assertions
       brg_host_tx_class_sva and brg_e2e_class_sva (unit and top
       testbenches); make model (run class)
   * - 35
     - Stream 0 holds unordered, ordered and unordered class 3 packets in that
       order. With a wait in hardware the second unordered packet waited
       behind the held ordered one, against the rule that unordered packets
       take a write at once.
     - minor
     - No change beyond row 32. Nothing is held, so every packet takes the map
       in effect when dispatch selects it.
     - top classvc_v1 (ordered and unordered class 3 packets to another node
       acked while P1 is held), classvc_sequence (unordered packets of the
       class sent during the drain)
   * - 36
     - One port is usable and stream 0 keeps its egress buffer full with
       two-flit packets. Stream 1's 4 KiB packet is selected only when a port
       shows room for 65 flits, which never happens while each freed pair is
       taken, so it never fails, never claims and waits without bound. Ordered
       packets and other classes of the same stream meet the same wait.
     - critical
     - Room waiters and one room claim (brg_host_tx, Room claims). A waiter is
       selected without room after 8 selections of other heads, its failure
       for room claims the port's room on its VC, and no other class starts
       there until it commits.
     - unit/host_tx room_starve, room_ordered, room_class; top room_starve_s1,
       room_starve_s0, room_starve_congested, room_starve_ordered
   * - 37
     - A CLASS_VC write moves the claimant class to the other VC. The claim
       stays on the old VC, which no other class can then use on that port,
       and the class cannot claim on its new VC while a claim stands.
     - major
     - The claim and the waiter end when their class changes VC, and a claim
       is set only for a choice whose VC is the map's.
     - unit/host_tx room_review_remap; top room_starve_remap
   * - 38
     - Stream A held the last room claim and gives way to stream B's ready
       waiter, an ordered class pinned to a port that A claims. B's head is
       never selected, A never claims, and A's other classes keep taking the
       room that A's port claimant needs.
     - major
     - A stream that holds a port claim does not give way, and takes only the
       port claim's class as its next waiter.
     - reasoned, no test drives it; unit/host_tx room_review_pair covers the
       two waiters without a port claim
   * - 39
     - A request holds the room claim of a port while the other stream floods
       it with two-flit responses. Responses beyond their reserve take the
       shared egress space, so the request room never reaches 65 flits.
     - major
     - brg_egress shows the unused part of each port's response reserve.
       While a request claim stands, a response starts on the port only
       within it, and request waiters count response selections. Responses
       never wait beyond their reserve, so they still make progress.
     - unit/host_tx room_response; top room_starve_rsp
   * - 40
     - More remote nodes send than the ack coalescer has slots, so nearly
       every delivery flushes a record. Both streams push two records per
       cycle while one leaves on one port, and deliveries wait for queue room
       with complete packets ready.
     - major
     - brg_adapt chooses a second ack port and the coalescer sends up to two
       records per cycle on two ports, in flush order and never two of one
       destination in one cycle.
     - unit/e2e e2e_coal_sixteen; top eject_drain_sixteen,
       eject_drain_spread16, eject_drain_many
   * - 41
     - One port is up and both streams send unordered packets of the same
       classes. Stream 0's choices fail again and again on the port that
       stream 1 claims, and each failure kills stream 1's claimant choice of
       the same class in S3, so the claim never commits.
     - critical
     - Room flags count only ports open to the head, an ordered head without
       a predicted pin waits while none is open, and a failure kills the other
       stream's choices of its class only when an ordered choice is taken
       back. Assertions check the repeat and the order tag invariant.
     - unit/host_tx one_port_shared (seeds 1 to 4)
   * - 42
     - Every packet is ordered and 32 flows are spread over the ports. Two
       packets of the two streams decided in consecutive cycles could not
       take one port, so a head pinned to the port of the other stream's
       choice in S1 waited and a wrong pin prediction failed, and dispatch
       took 0.954 packets per cycle against one.
     - major
     - A port write merge per port of eight flits lets both engines write one
       port in one cycle, a packet starts beside the other engine's last flit,
       and the hold of such heads is gone.
     - unit/host_tx merge_port, ordered_flows; top dispatch_ordered,
       dispatch_ord_split

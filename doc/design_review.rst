Design review
=============

The plan was reviewed before design work by reviewers who had no part in it,
working concrete cases through it. Each fault they could show is listed with
its failing case, its severity, the fix taken (or the reason for none) and the
test or run that covers it. Rows 18 to 21 come from a second review of the
plan. A test named in the last column is in the test list of the Verification
document; an entry marked "planned" names a test that is not yet in the suite.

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
     - Murphi link model (make model); planned: top-level staggered link-up,
       reset of one instance, link drop during INIT
   * - 2
     - A link drops in the middle of a MSG packet that was already matched.
       Dropping it loses the consumed post and shifts later results, and an
       eject engine that started it waits for its tail forever.
     - critical
     - A stored packet is never dropped. A lost tail is replaced by a
       synthetic tail, the packet is delivered with its match result and the
       tuser error bit, and it is not acked.
     - planned: top-level link drop mid-packet, buffered and mid-ejection
   * - 3
     - After reset a reused packet ID and generation is freed early by an ack
       from before the reset, so an ordered flow moves with a packet still
       outstanding.
     - major
     - Acks are dropped and dispatch is held for the QUIET time after reset.
     - planned: top-level reset under traffic with delayed acks
   * - 4
     - A matched message waits on a stalled host stream while its context is
       handed off; a later message is delivered HANDED_OFF and software
       matches it to the same post, which is consumed twice.
     - critical
     - HANDOFF_DONE waits for the purge and for host delivery of every result
       produced before the cut; RESUME_DONE waits for delivery of every
       HANDED_OFF result. A per-context count of undelivered results tracks
       both.
     - not built yet (hand-off purge and resume)
   * - 5
     - A disable with entries present, followed at once by an enable and a
       post; the background purge removes the new post.
     - major
     - Disable and hand-off enter PURGING, which ends with DISABLE_DONE or
       HANDOFF_DONE. Posts are rejected, cancels miss and enable or resume is
       an error while purging.
     - not built yet (purge)
   * - 6
     - A request for stream 0 stalls mid-packet on host tready while a
       response on the same port for stream 1 waits, because a port's buffer
       fed one engine at a time.
     - critical
     - The ingress read port is granted every cycle, acks first, then an
       engine that can take a flit. Engines keep a small prefetch buffer per
       port, and responses go first at packet boundaries.
     - planned: top-level stall_response
   * - 7
     - A post that matches an unexpected header unlinks it from a bin it could
       not lock at issue, while a message of another context appends to that
       bin after the freed entry. The purge took no bin locks.
     - critical
     - A matching post takes the header's remaining bin locks before any
       write, waiting only for older operations; younger operations do not
       write the unexpected store before it has them. The purge unlinks one
       entry at a time under its bin locks.
     - planned: matching-engine collision test; formal configuration with two
       aliasing contexts
   * - 8
     - Ordered packet A on stream 0, then B of the same flow on stream 1.
       Stream 0's engine is busy with a long packet, so B is dispatched first.
     - major
     - A per-class order FIFO of stream numbers dispatches ordered packets of
       a class in first-beat order across both streams, stream 0 first on a
       tie.
     - planned: host_tx unit test and top-level ordered test with alternating
       streams
   * - 9
     - The timeout scanner and an ack both read ID X as live; both free it, it
       enters the free FIFO twice and the flow count falls twice.
     - major
     - Ack and timeout frees share one read-modify-write pipeline that frees
       only an ID still live with the same generation.
     - Murphi pipeline model (make model); free-list double-free assertion;
       planned: e2e unit test of an ack in the scan window
   * - 10
     - Full rate in two-flit packets needs an allocation write, an ack read
       and a scan read on the tracker every cycle, against one read port.
     - major
     - The tracker is split by reader into separate tables.
     - planned: e2e unit test at one allocation per cycle with acks returning
   * - 11
     - The flow table needs a dispatch and an ack read-modify-write every
       cycle, two reads and two writes on a 1R1W table.
     - major
     - The dispatch side owns pin, frozen bit and a sent count; the ack side
       owns a returned count with a copy for dispatch; outstanding is their
       difference modulo 2^13.
     - Murphi pipeline model (make model); planned: ord_tbl unit hazard test
   * - 12
     - A post that takes a header from the middle of its context's age list
       needs five accesses on a one-port store when prev and next share a
       word, more than the four slots of a decision.
     - major
     - prev and next are kept in separate arrays, so each pointer update is
       one whole-word write, and each bank works in a fixed four-slot frame
       with one slot kept for purge and cancel.
     - planned: match-rate test with mixed posts and messages over 64
       contexts
   * - 13
     - Adaptive target: one VC holds at most 224 flits against 234 that a
       600 ns round trip needs, so a good port carries about 184 Gb/s and three
       give about 553 Gb/s, short of 559 Gb/s.
     - major
     - A slow port is masked only when it cannot take the packet, and credit
       returns are bounded (16 pending or 8 cycles). The test states packet
       sizes, weights and round trip.
     - planned: top-level adaptive test
   * - 14
     - The host header and payload flit 0 written in one cycle to one write
       port stall the host one beat per packet.
     - none
     - No change. Rates are counted in flits with the header included, the
       reading under which the packet ID sizing holds.
     - planned: host_tx unit test at one dispatch per cycle in two-flit
       packets
   * - 15
     - One ACK event per packet at one packet per cycle, plus MATCH events,
       exceeds one event per beat; ack intake stalls and the ID pool runs dry.
     - major
     - ACK events carry up to seven cookies.
     - planned: e2e unit test at full rate with ACK events enabled
   * - 16
     - An ack flit and an engine's packet flit are written to one egress
       buffer in one cycle, two writes on one port.
     - minor
     - Ack records are held in their own eight-entry queue per egress port
       and formed into flits at the output.
     - planned: egress unit test of ack injection while a packet is written
   * - 17
     - An ANY_SOURCE post that stays posted while 2^31 newer posts are made
       loses to a newer exact post.
     - minor
     - None in hardware. The limit is stated in the specification.
     - planned: post sequence wrap test within the limit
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
     - planned: host_tx unit test with a blocked request class
   * - 19
     - Post P matches header E and needs E's (context, tag) bin, which
       message M of another context has locked and read for its append. If P
       waits for M they deadlock; if not, M appends after the freed E.
     - critical
     - When an older post needs a bin held by a younger operation, the
       younger one releases its locks and restarts from its bin reads after
       the unlink.
     - planned: matching-engine collision test
   * - 20
     - Host stream 1 is stalled and its requests hold all but one of port 0's
       request credits. A request for stream 0 starts cut-through and takes
       the last shared credit's flit; a response for stream 0 then needs that
       credit, so responses wait until stream 1 drains.
     - critical
     - A packet starts before its tail has arrived only if its port and VC
       hold no flits for the other stream; otherwise it waits until it is
       fully received.
     - planned: ingress unit test and top-level stall_response
   * - 21
     - An ordered packet A times out while still waiting at the receiver (a
       host stall longer than the timeout). Its count falls to zero, software
       resumes, and packet B takes another port and overtakes A.
     - major
     - A timeout keeps the flow on its pinned port even at count zero.
       Resume clears the frozen bit; resume with the re-pin flag also releases
       the pin, set by software only after the destination confirms earlier
       packets were delivered or lost.
     - Murphi link model (make model); planned: ord_tbl unit test and
       top-level ack_timeout

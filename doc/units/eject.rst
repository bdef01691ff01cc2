brg_eject: host ejection
========================

brg_eject moves packets from the four ingress buffers onto the two host
ejection streams. It has one engine per stream. An engine reads the queues of
its own stream in every port through that port's read port for its stream,
one flit per cycle, into a small prefetch buffer per port, and sends the
packets on its stream back to back. brg_eject also keeps the match results of
every port and puts them into the header beat.

The file list is ``rtl/eject/eject.f``. It needs ``brg_rx_pkg`` from
``rtl/ingress/ingress.f``.

==================  ==========================================================
Module              Contents
==================  ==========================================================
brg_eject           result tables, header beat formation, engine instances
brg_eject_engine    packet choice, fetch, prefetch buffers, packet order,
                    output stage, delivery records (one per stream)
==================  ==========================================================

Parameters
----------

============  =======  ========================================================
Name          Default  Meaning
============  =======  ========================================================
NUM_PORTS     4        ingress ports
PF_DEPTH      3        prefetch entries per port and engine
REQ_WAIT      4        responses an engine starts while a complete request
                       waits, before it holds responses back for a request
ARRIVE_WAIT   4        packets an engine starts while a response that can only
                       complete by being read waits, before it starts only
                       such responses
============  =======  ========================================================

Packet choice
-------------

An engine that is not inside a packet picks a new one in the same cycle in
which it reads that packet's header. A queue head is a candidate when it is a
head flit, the engine's read port on that port is granted, its prefetch buffer
for that port has room, and:

- the packet is complete (``o_ej_q_done``), or the same port and VC hold no
  flits for the other stream, or it is a response and the other stream's
  response queue on that port holds fewer flits than the VC reserve
  (``i_q_below_reserve``), and
- it is not a request-VC MSG, or its result is present.

The engine takes the first non-empty tier of four, round-robin over ports
within it: complete responses, complete requests, responses still arriving,
requests still arriving. A packet still arriving is read at link pace, which
leaves the host stream idle between its flits, so a complete packet goes
first. The tiers only reorder candidates, so the cut-through rule below is
unchanged. The two engines read through separate read ports and do not
depend on each other's choice.

The cut-through rule prevents a deadlock. Without it, a request cut through
for one stream can hold the last shared credit that the other stream's
responses need, and those responses then wait until the first stream drains.

On the response VC the rule is relaxed by the reserve. No other packet
arrives on a VC between a packet's head and its tail, so while a response is
read ahead of its tail the other stream's response queue on that port can
only shrink. If that queue holds fewer flits than the VC reserve (16), at
least one reserved credit of the VC is held by neither stream's queued flits,
and the response's own flits return it as the engine reads them. The
response therefore reaches its tail even when the held stream's requests
take every shared credit. The queue count includes the synthetic tails,
which hold no credit, and a flit leaves the count when it is read, which
returns its credit whatever its engine does next, so the count never
understates the credits held.

When the flits of a held stream fill a port's response reserve, a response
for the other stream runs on shared credits, which the held stream's requests
can take back as they return. Cut through, such a response would stop short
of its tail and keep its engine inside it, so that the engine's packets on
every other port would wait for the held stream. Such a response waits until
it is complete, as a request does whenever the other stream has flits queued
on its port and VC.

The result of a request queue head is looked up one cycle ahead (see Timing).
The ingress also gives the ticket of the flit behind each request queue head,
and its result is looked up in the same cycle. When a read replaces the head
by that flit, the new head's lookup is ready in its first cycle, so a queue of
messages whose results are present is read at one packet per cycle. A head
that an append placed in an empty queue waits one cycle for its own lookup.

The tiers alone would let a steady supply of complete responses hold a
complete request back without limit, so each engine bounds the wait. It
counts the response packets it starts while a complete request for its
stream waits at a queue head, with or without its grant and room, and clears
the count when it starts a request or when no complete request waits. Once the
count reaches REQ_WAIT, responses are not candidates until a request starts.
If the waiting request lacks its grant or prefetch room then, another request
may start in its place, and otherwise the engine starts nothing until one can.
The prefetch buffer it waits for holds only flits of packets already read in
full, which the output stage drains. The responses of the same stream wait for
that output stage as well, so a response still never waits behind a request
stalled on host ejection.

A complete request that is the only request at the queue heads of its stream
therefore starts after at most REQ_WAIT responses. With requests on several
ports, the request tier serves the complete ones round-robin, so a complete
request that has its grant and room at every request start goes after at
most NUM_PORTS x REQ_WAIT responses and NUM_PORTS - 1 requests. A response is
held back by at most one request for every REQ_WAIT responses started.

REQ_WAIT is 4, which leaves responses at least four of every five packet
starts while requests wait and bounds a request's wait at 16 responses with
four ports. The count is zero on an idle stream, so the latency figures below
do not change.

A response still arriving sits in the third tier, and a steady supply of
complete packets on other ports could hold it back without limit. This matters
when its own stream's response queue on its port holds at least the VC
reserve (16 flits). The other stream can then hold every shared credit of the
port, and the response reaches its tail only as it is read. The responses
behind it on the fabric wait as well. Such a response is stuck when it is at a
queue head, is not complete, may be cut through under the rule above, and its
own queue holds at least the reserve (``i_q_below_reserve`` low for its own
stream). Each engine counts the packets it starts while a stuck response
waits, with or without its grant and room, and clears the count when it starts
a stuck response or when none waits. Once the count reaches ARRIVE_WAIT, only
the stuck responses are candidates. No other packet arrives on the VC before
the tail of an incomplete head, so its queue then holds only that packet's
flits, and only a response longer than the reserve can be stuck. Shorter
packets never start the count.

A stuck response that is the only one of its stream therefore starts after
at most ARRIVE_WAIT packets, or ARRIVE_WAIT + 1 when the request wait bound
is reached as well. In that case a request starts first, which clears the
request bound, and the stuck response starts next. Several stuck responses of
one stream are chosen by the response round-robin, and each start of one
clears the count.

Once started, a packet is read to its tail, one flit per granted cycle, as its
flits arrive. An engine requests a port only when its prefetch buffer for that
port has room for one more flit, counting the flit in flight, and only while
the port's grant is high. Ack flits are kept by the ingress in a record
queue of their own and take no read slot, so the grant is high in every cycle
after the init sweep.

Results
-------

Each port has a result table of 256 entries (status and handle) and a valid
bit per ticket. The table is kept in two brg_ram_2p copies, one per stream,
because both engines can read a message header of the same port in one cycle.
``i_mres`` writes both copies of its port and sets the valid bit. It is always
taken. A request queue head with the msg bit is a candidate only when the
valid bit of its ticket is set. The entry is read in the cycle its header is
read and arrives with the header flit. The valid bit is cleared then.

Header beat
-----------

The header beat is formed when the flit enters the prefetch buffer:

========  ==========================================================
Bits      Content
========  ==========================================================
511:291   zero
290:259   handle from the result table for a message, else zero
258:256   status from the result table for a message, else NONE
255:0     header fields as received (the CRC is not passed on)
========  ==========================================================

Output stage
------------

A per-engine order queue records the port of every packet started, and the
output register takes flits from the prefetch buffer of the port at its head.

A beat is offered on ``o_ej_tvalid`` only once the next flit of its packet is
in the prefetch buffer or in flight to it, or when the beat is the tail. A
packet closed by the ingress ends with a synthetic tail, which carries no data.
When the flit after the offered beat is a synthetic tail, the beat itself gets
tlast and tuser and the synthetic tail is discarded. The host therefore sees a
framing-error packet at the flits received, with tuser on its last beat and no
extra beat. A header with a synthetic tail behind it is delivered as a single
header beat with tlast and tuser.

=====  =====================================================================
Beat   tkeep, tlast, tuser
=====  =====================================================================
head   all ones; tlast when the packet has no payload
body   all ones; on the tail flit ``len mod 64`` bytes (all ones if zero)
last   tlast; tuser only on the last beat of a framing-error packet, whose
       tkeep stays all ones because its last beat is not the declared last
=====  =====================================================================

Beats of consecutive packets follow without an idle beat while their flits
are present. After a framing-error packet one idle cycle is possible, because
the synthetic tail is removed in the cycle its beat is taken.

A complete packet waits for its stream in a cycle in which its head flit is
at the head of its queue, its tail is written in the buffer, the valid bit of
its ticket is set when it is a request-VC MSG, and the read port of its port
is granted, unless it is held back by a wait bound: a response while the
request bound is reached, and any packet other than a stuck response while
the arrival bound is reached and the request bound is not. An
assertion in brg_eject_engine fails in any cycle in which tready is high, no
beat is valid, and a complete packet waited three cycles before, the time from
the header read to the header beat. These cycles are exempt:

- the three cycles after a fetch on the port at the head of the packet order
  found the next flit of its packet missing or the read port not granted,
- a beat that waits for a synthetic tail in flight, and the cycle after a
  synthetic tail is removed,
- a last beat held for want of room in the delivery queue.

The assertion is in every testbench that builds the engines.

Deliveries
----------

When a tlast beat is taken, a delivery record (src_nid, pkt_id, gen) is pushed
into a 2-entry queue per stream for brg_e2e, unless the packet has a framing
error. A tlast beat that needs a record is offered only while that queue has
room, so the record is never lost. For a request-VC MSG packet, framing errors
included, ``o_mdlv`` (ctx, status) is pulsed for one cycle in the next cycle.

Latency
-------

======  =============================================================
Cycle   Action
======  =============================================================
0       header readable at the ingress, engine picks it, read granted
1       flit and result on the read interface, written to prefetch
2       loaded into the output register
3       header beat on ``o_ej_tvalid``, when its first payload flit was
        read in cycle 1 or 2 (or it has no payload)
======  =============================================================

With the ingress (3 cycles) the first flit at the port reaches the host as a
header beat in 6 cycles, against a target of 10. The testbench measures it.

A request-VC MSG head that waits for its result is picked (cycle 0 above) in
the cycle after the result arrives on ``i_mres``, so its header beat follows
the result by 4 cycles. From the first flit at the fabric port to the header
beat, the top-level tests ``lat_match_short`` (seeds 1 to 5) measure at most
16 cycles against a target of 16, and ``lat_match_long`` (seed 1) measures at
most 30 against 36.

Timing
------

The longest path of the block starts at the ingress queue head registers,
runs through the candidate test, the tiers and the round-robin choice to the
read request and its VC, and continues in the ingress through the queue
select into the queue state. Two changes keep it within one cycle:

- The result valid bit of each request queue head is looked up (a 256:1
  select on the ticket) one cycle ahead and registered, and so is the valid
  bit of the flit behind the head, whose ticket the ingress reads from its
  link registers (``o_ej_q_succ_ticket``). A result on ``i_mres`` whose port
  and ticket equal either ticket is compared directly in the same lookup
  stage and sets the registered bit too, so that message is a candidate in
  the cycle after its result, the first cycle in which its table entry can
  be read. Two registered flags of the ingress (``o_ej_q_head_succ``,
  ``o_ej_q_head_app``) tell whether the head changed at the last clock edge
  and how, and select between the two registered bits, or give no result
  for an appended head. No ticket compare and no table select lies on the
  path from the queue heads to the read request.
- The ingress grant comes from registers, so the request no longer waits for
  a grant that depends on it.

The wait bounds keep off the path. The flags that hold packets back are
registers, and so is the set of ports with a stuck response. They are merged
into the prefetch room of the candidates, and the wait counts are updated
from the packet start.

.. list-table:: ``make synth UNIT=brg_eject``
   :header-rows: 1

   * - Figure
     - Earlier version
     - Two read ports
     - Arriving result compared
     - Same, flop map
     - Request wait bound
     - Late result select
     - Registered lookup
     - Arrival wait bound
   * - cells
     - 75,222
     - 77,620
     - 77,951
     - 78,627
     - 79,075
     - 78,697
     - 81,790
     - 82,170
   * - area (um2)
     - 13,201
     - 15,646
     - 15,674
     - 15,724
     - 15,808
     - 15,775
     - 16,010
     - 16,055
   * - macros (fakeregfile_128x64)
     - 8
     - 16
     - 16
     - 16
     - 16
     - 16
     - 16
     - 16
   * - worst setup slack after fanout repair (ps)
     - 239
     - 343
     - 344
     - 322
     - 355
     - 201
     - 421
     - 395
   * - slack from ``i_rd_grant`` to ``o_rd_req`` (ps)
     -
     -
     -
     - 402
     - 457
     - not reported
     - not reported
     - not reported
   * - worst path after repair
     - ``i_q_meta`` to the order queue pointer of engine 1
     - ``i_q_meta`` to ``o_rd_vc``
     - ``i_q_meta`` to ``o_rd_req``
     - ``i_q_meta`` to ``o_rd_vc``
     - ``i_q_meta`` to ``o_rd_req``
     - ``i_q_meta`` to ``o_rd_vc``
     - ``i_q_head_app`` to ``o_rd_vc``
     - ``i_q_valid`` to ``o_rd_vc``

The earlier figures were measured on an earlier version of the block. The
second result table copy per port doubles the macros. The compare of an arriving result sits in the lookup stage and
leaves the worst slack unchanged. The last two columns come from the flow
that maps every flop with a synchronous reset through a library gate at its
D pin, the fourth on the block before the request wait bound. The grant
slack is taken from the same netlist after fanout repair. In these runs the
bound costs no slack on either path. The worst path runs
from input to output, so it is timed with both port budgets of 348 ps, and it
takes about 700 ps inside the block. ``make synth UNIT=brg_ingress`` gives
the ingress side of the same path about 820 ps from its input. With a clock
to output time of about 100 ps at the queue registers, the whole path comes
to about 1,620 ps of the 1,739 ps period before placement. No unit run holds
both units, so the path is timed as one only in the full-design synthesis
(Synthesis and layout, Full design).

The late result select (last column, same flow) put the request choice on
the path to ``o_rd_vc``, because the choice between the two request choices
decided whether a response or a request starts. It took about 840 ps inside
the block, and the full-design synthesis of version 1.1 failed by 57 ps on
the loop from an ingress queue head register through that select into the
queue head registers of the ingress buffers. The late select was replaced
by the registered lookup of the flit behind the head described above.

The registered lookup (``make synth UNIT=brg_eject
NUM_CORES=2``, same flow) gives 421 ps after fanout repair, the same as
before repair, with no failing endpoint. The run was made on a machine
shared with a full-design synthesis and layouts. The worst path still runs
from input to output, from ``i_q_head_app``, which selects between the two
registered result bits, to ``o_rd_vc``, and takes about 620 ps inside the
block. The worst register-to-register path has 775 ps, from a prefetch count
of engine 1 to a registered result valid bit. The target no longer reports
the grant path on its own.

The arrival wait bound (last column, same command and flow) gives 395 ps
after fanout repair with no failing endpoint, 26 ps less than the registered
lookup. The worst path still runs from input to output, from ``i_q_valid``
to ``o_rd_vc``. The worst output path of each engine starts at a wait bound
flag (``arrive_first_r`` or ``req_first_r``) and has about 640 ps of slack.

Reset
-----

Control state (fetch state, arbiters, order, prefetch and delivery queues,
result valid bits) is reset. The result table contents are not.

Verification
------------

``dv/unit/ingress`` (top ``tb_brg_rx``) connects four brg_ingress instances
and brg_eject. It models the peer egress (per-VC and shared credit counters
that spend reserved credits first, INIT_ACK after 30 cycles, returns added on
``i_cr_sent``), brg_mctl (results with random status, handle and delay), brg_e2e
(ack flits compared in order) and the host (random tready, random delivery
ready). Expected packets, their order per port, VC and stream, header beats,
payload, tkeep, tuser, delivery records, match requests, events and counters
come from the model, which is written from the specification. At the end of
every test the peer must hold exactly its full credits (16 per VC and 208
shared), which checks that no credit is lost or returned twice. Every cycle it
checks the return bound on ``o_cr``/``o_cr_due``.

==============  ===============================================================
Test            What it checks
==============  ===============================================================
basic           random packets (0 to 4,096 bytes, DATA and MSG, both VCs, all
                ports) and ack flits with backpressure everywhere
crc_nid         CRC and destination drops of packets and ack flits, credits
                returned, events and counters
overrun         an overrun body closes its packet (framing), an overrun head
                drops its packet
shared_exhaust  stalled requests take the shared pool, responses still flow on
                the response reserve and no shared credit comes back
credit_bound    short packets, return bound and conservation
init_repeat     INIT repeated exactly 1,024 cycles apart with the same number,
                stale flits before the INIT_ACK dropped, no INIT after it
link_down       a request cut off in mid-ejection and a header cut off alone
                are delivered as framing errors, complete packets stay, the
                link comes back through INIT
peer_restart    open packets on both data VCs closed, fresh INIT
ack_prio        ack flits reach ``o_ack`` within 6 cycles while both engines
                read the port
deadlock_rule   no cut-through while the other stream has flits queued on the
                port and VC, cut-through when it has none
rsp_cut_rule    stream 0 held, its responses fill port 0's response reserve and
                its requests leave about 30 shared credits, which a 4 KiB
                response for stream 1 and further requests then share: the
                response cannot complete, and a response for stream 1 on port 1
                is still delivered
rsp_pass        stream 0 held low in mid-request, a response for stream 1 on
                the same port passes, and so do an ack and a request for
                stream 1; a waiting response goes ahead of a waiting request
                at a packet boundary
req_wait        three ports keep complete responses coming for stream 0 while
                the fourth holds a complete request, once with the stream held
                and released and once at link rate: at most 4 responses start
                after the request is complete at its queue head, and its header
                beat follows at most those and the packets already started
arrive_wait     stream 0 holds every shared credit of port 0 with requests, a
                4 KiB response for stream 1 fills port 0's response reserve
                while complete responses on the other ports drain to stream 1:
                at most 4 packets start after the response is stuck
latency         readable within 4 cycles, header beat within 10
throughput      two full host streams, one beat per cycle each
eject_rate      all four buffers full of complete packets of 1 to 8 payload
                flits for both streams: no idle cycle on either stream in
                2,000 cycles
rate_*          one-beat and two-beat packets complete on one port or on all
                four, both streams, with results present: a beat in every
                cycle until each stream's packets are out (see below)
rr_order        two-beat requests on all four ports at link rate: past the
                first and before the last eight, each request starts on the
                port after the one before
tier_order      a complete request and a response still arriving wait while
                the stream is inside a long packet: the request goes first
framing         heads where a body was expected (stored behind the synthetic
                tail, to the same or the other stream) and bodies with no head
phantoms        nine closed packets waiting for ejection in one port: the
                ninth close waits for a phantom and the head that caused it is
                lost and reported
close_wait      the same on the request VC with three heads lost behind the
                waiting close, one with body flits: framing counted once per
                close and per lost head, bodies dropped quietly
close_order     link down with both data VCs in mid-packet: the request VC's
                close event leaves first
ack_err_detail  ERROR DST_NID, HDR_CRC, FRAMING and OVERRUN of ack flits whose
                bits 127:108 differ from their src_nid: detail bits 21:2
                hold the ack flit's src_nid, and those of a head with a wrong
                dst_nid on either data VC the header's src_nid
evt_storm       ERROR events of every kind against a stopped event queue, then
                closes only: ``evt_lost`` pulses equal the events caused less
                those that left, two of three closes of one VC are lost
reset           reset in mid-traffic, stale flits in the first cycles after
                reset (ignored until ``i_run``), traffic again after INIT
chaos           random traffic with bad CRC and destination, ack flits, link
                flaps and peer restarts, all backpressure random
==============  ===============================================================

The rate tests fill the buffers with complete packets while both streams are
held, with the results of the messages among them present, and then hold
tready high. A stream must show a beat in every cycle until its packets are
out, and the idle assertion above runs throughout. In the tests with a pending
result, each stream also has a message at the tail of a request queue (on
port 1, or on port 3 when all ports carry traffic) whose result is held back
until the measurement ends.

.. list-table:: ``make build/sim/unit/ingress/<test>.1.result``
   :header-rows: 1

   * - Test
     - Ports
     - Beats per packet
     - Packets
     - Result held back
     - Beats per cycle, stream 0 and 1
   * - rate_1beat_port1
     - 1
     - 1
     - 100 per stream, both VCs, a quarter messages
     - no
     - 1.000, 1.000
   * - rate_1beat_port4
     - 4
     - 1
     - 200 per stream, both VCs, a quarter messages
     - no
     - 1.000, 1.000
   * - rate_2beat_port1
     - 1
     - 2
     - 50 per stream, both VCs, a quarter messages
     - no
     - 1.000, 1.000
   * - rate_2beat_port4
     - 4
     - 2
     - 100 per stream, both VCs, a quarter messages
     - no
     - 1.000, 1.000
   * - rate_1beat_port1_pending
     - 1
     - 1
     - 100 per stream, both VCs, a quarter messages
     - yes
     - 1.000, 1.000
   * - rate_1beat_port4_pending
     - 4
     - 1
     - 200 per stream, both VCs, a quarter messages
     - yes
     - 1.000, 1.000
   * - rate_2beat_port4_pending
     - 4
     - 2
     - 100 per stream, both VCs, a quarter messages
     - yes
     - 1.000, 1.000
   * - rate_msg_port1
     - 1
     - 1
     - 100 per stream, all messages
     - no
     - 1.000, 1.000
   * - rate_msg_port4_pending
     - 4
     - 1
     - 200 per stream, all messages
     - yes
     - 1.000, 1.000

Before the request choice was made twice, rate_1beat_port1 had 14 and 8
idle cycles in 114 and 108 cycles, because a message new at its queue head
waited a cycle for its result lookup.

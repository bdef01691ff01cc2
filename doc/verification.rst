Top-level verification
======================

The top-level testbench connects two instances of ``brg_top`` (A and B) through
a model of the fabric. Each instance has its own host models, register master
and link models, and one scoreboard follows every packet from the host that
offered it to the host that received it and back to the sender as an ACK,
TIMEOUT or ERROR event. The testbench and its reference model are written from
the Bergamo-RTR interface specification only. They use none of the design's
packages, so the field layouts, the header CRC and the hash functions are
written again in the model.

The testbench is in ``dv/top`` and the reference model in ``dv/model``. Tests are
selected with ``+test=<name>`` and seeded with ``+seed=<n>``. They run from
random initial state (``+verilator+rand+reset+2``) with assertions on, and
``make test`` runs every line of ``dv/tests.txt``.

Structure
---------

The whole environment is stepped once per clock by one process. At each rising
edge every model first samples the outputs of both instances, then the fabric
moves packets whose delay has passed, then every model drives its inputs for the
next cycle with nonblocking assignments. The order is fixed, so a run depends
only on its seed.

=====================  ========================================================
Component              Behaviour
=====================  ========================================================
host injection         One per instance, for both streams. Offers each packet
                       beat by beat with random idle cycles between beats, the
                       send command in tuser on the first beat and random
                       tuser and tkeep on the others. By default the first beat
                       is offered only while the class's ``o_inj_room`` bit is
                       high. A test can ignore the room bits per stream.
host ejection          One per instance. tready per stream is random with a set
                       probability, held low or held high. Checks that a beat
                       is held stable until it is taken.
receive commands       Sends 256-bit commands in order.
events                 Takes events with a random tready (70% by default) and
                       checks that a record is held until it is taken.
AXI4-Lite master       One access at a time, address and data of a write
                       together, or a write and a read presented in the same
                       cycle. An access can be queued so that it is
                       presented in the first cycle after reset ends.
link models            Part of the fabric model. ``i_tx_ready`` of every port
                       follows a 200/294.4 pacing (about 68% of cycles), and
                       the fabric sends toward a port at the same rate. Either
                       can be set to every cycle.
fabric                 Below.
remote nodes           Part of the fabric model, below. Sixteen endpoints
                       besides the two instances, node 0 being the third
                       node C.
watchdog               Fails the test when its cycle limit is reached
                       (``+watchdog=<cycles>``, 400,000 by default).
=====================  ========================================================

The instances use NIDs 0x00A11 (A) and 0x00B22 (B). Bring-up resets both
instances, writes LOCAL_NID, TIMEOUT (64 ticks unless a test sets fewer), QUIET
(1 tick) and CONTROL.ENABLE, raises the eight links at staggered random times,
waits until PORT_STATUS shows every port up with credits, and waits out the
quiet time.

Fabric model
------------

For each of the eight Bergamo ports the fabric holds the far end of the link.
It follows the link protocol of the specification in both directions.

Toward the Bergamo egress it acts as a receiver with 16 reserved flits per VC
and 208 shared flits. It sends INIT with sequence 0 when the link comes up and
when the fabric end restarts. When an INIT with sequence 0 arrives from the
instance while the fabric end is not waiting for an INIT_ACK, it sends a fresh
INIT with a sequence number from 1 to 15 that differs from its previous one. It
repeats its INIT every 1,024 cycles until the matching INIT_ACK arrives. While
it waits, every control flit it sends carries the INIT, its returns are held and
every data flit it receives is dropped. After the INIT_ACK it sends a control
flit without init, which confirms the handshake. Each received flit has its
credit returned to the pool named by its pool bit 345 cycles after arrival,
which is a 600 ns round trip. Returns are sent in a control flit when 16 are
pending or 8 cycles after the first one. The return of one port can be cut to
a quarter of the line rate, one credit per 5.9 cycles. The fabric forwards a
packet once its tail has arrived, so the credit loop does not depend on the
far side.

Toward the Bergamo ingress it acts as a sender. It answers every INIT with an
INIT_ACK and sets its counters from it, except from a repeat of the INIT it
last applied (the same sequence number other than 0), which changes nothing.
Applying an INIT abandons the packet being sent. It sends data only after a
control flit without init has arrived since the INIT it applied, and it ignores
returns that arrive while it has no INIT applied. It spends a reserved credit
of the VC when one is left and a shared one otherwise. It sends ack flits first
and alternates request and response flits, so a VC stalled in the instance
never blocks the others.

Half of the INIT_ACKs and confirming control flits of the fabric leave at the
next send slot, and the others after a random delay of 1 to 48 cycles, so that
an instance sends further control flits while it waits and has data queued
before it is confirmed.

Routing uses the destination NID. An ordered packet leaves on the port of the
same index as the one it arrived on, after a fixed 24 cycles, so its flow keeps
one path. Unordered packets and ack flits take a random port after a random
delay of 8 to 120 cycles. Packets for a port whose link is down wait for it.
Packets for a remote node take the same delays and then queue at the node.

The remote nodes stand for the rest of the network. Each has its own NID and a
link of the same line rate as the instance links (200/294.4 flits per cycle
unless a test sets it), and it takes the flits queued for it at that rate
without holding any back. Once it has taken the last flit of a packet it
checks the header CRC and dst_nid and hands the packet to the scoreboard,
which checks the header fields, the payload and that the packet is delivered
exactly once. It then acks the packet to its sender in ack flits of the
specified format on the ack VC. One record per sender collects up to eight ID
and generation pairs and is sent when it is full or 64 cycles after its first
pair, and the ack flit reaches the sender's ports 345 cycles later, the link
round trip. The ack delay is set per test.

=======  =========  ===========================================================
Node     NID        Use
=======  =========  ===========================================================
0 (C)    0x01B23    the flow (C, class 0) aliases the flow (B, class 0) in the
                    flow table of A
1 to 15  0x02000 +  uniform destinations of ``adaptive``
         0x135 k
=======  =========  ===========================================================

Faults are injected on request: a header CRC bit flipped or the destination
NID changed (with a correct CRC) on the next header toward an instance, flits
sent without credit (optionally cutting the rest of the packet), a link taken
down or up, a link dropped in the cycle after the fabric sends INIT, after an
INIT from the instance arrives (so that its INIT_ACK never leaves) or after the
fabric sends INIT_ACK, a congestion hint changed at random, the return of one
port cut to a quarter, and a restart of the fabric end of a link. Unordered
data packets toward one instance can be forced onto one port, and the
fabric's delays and the nodes' line rate and ack delay are set per test.
The faults of the fabric tests below are described with them.

Checks made by the fabric on every flit an instance sends:

* a data flit is sent only with a credit of the pool its pool bit names,
  counted against the fabric's own accounting,
* a shared credit is not spent while a reserved credit of the VC has been
  available for more than 32 cycles,
* returned credits never exceed those spent, and once traffic stops every
  reserved and shared credit has come back (credit conservation),
* INIT values do not exceed 16 reserved and 208 shared flits,
* the first INIT after link-up or reset has sequence 0, and once an INIT has
  arrived, every control flit of the instance carries it with the same sequence
  number until the fabric has sent the matching INIT_ACK,
* no data flit arrives after the fabric has received the INIT_ACK for its INIT
  and before it has sent the confirming control flit. From an egress that has
  had no INIT since its link came up or its instance was reset, no data flit
  arrives at all before that control flit. Flits that arrive between the INIT
  and its INIT_ACK from an egress that was initialized before are dropped
  without a check, because they were sent under the old credit view,
* control flits have zero sideband fields, zero reserved bits and a zero hint,
* packets of one VC do not interleave, every packet starts with a head flit,
  has ``ceil(len / 64)`` payload flits, and is at most 65 flits long,
* header and ack flits carry a correct header CRC and zeros above bit 287.

Reference model and scoreboard
------------------------------

The model (``brg_model_pkg``) holds the field layouts of the header, ack,
control, send command and receive command, the header CRC, ``flow_hash``,
``stream_hash`` and the match index fold, and a packet record that carries a
packet from its first beat to its outcome. From the command and the beats the
host offered, the record gives the header the receiver must see, the payload
padded with zeros or cut at the declared length, the number of beats on both
streams, and whether the packet must be dropped (BAD_OPCODE, BAD_LENGTH) or
raise LEN_MISMATCH.

Matching is reached through an adapter class around the matching reference of
the unit testbench (``match_model``). Receive commands are applied when the
channel accepts them and messages when their last beat is delivered, so a test
leaves time between a command and the messages it must see. The reference keeps
posts by their 32-bit post sequence and stored headers by arrival, handles both
wildcards, cancel, enable, disable with its purge, hand-off on the chain limit
and on a full store, RESUME_CTX and the command errors. The adapter also keeps
the nine per-context counters of the Registers section for contexts 0 to 255,
counted from the same operations: posts and cancels as the channel takes them,
messages with their delivered status, and MATCH, HANDOFF, POST_REJECTED and
ERROR CTX_STATE as the reference raises them.

A test can let commands race messages. The adapter then holds each receive
command of a context 0 to 255 with the cycle it was taken. A message whose
header reached the instance in cycle t is applied after every held command
of its context taken before t - 16, ahead of every one taken after t + 256,
and among those in between at the first place that gives the status and
handle it was delivered with. A held command is applied once no message can
still be placed ahead of it. MATCH events are then paired in the order the
reference raises them within each context. In this mode a message and a
command of one context that meet within that window may be taken in either
order. The Matching section allows either order whenever the command's
handshake comes no later than the message's header beat. The window itself is
a choice of the testbench. It puts first a command taken more than 16 cycles
before the header arrives, which the specification does not require, and it
allows either order up to 256 cycles after the arrival, also after the header
beat.

The reference follows the tag ignore masks of the Matching section. A post or
cancel takes its effective mask when the channel accepts it: all ones when
any_tag is set and the mask field otherwise. A post keeps its effective mask
and the tag bits that the mask leaves clear, and a post with a nonzero
effective mask counts on the ANY_TAG chain of its context and rank, or on the
both-wildcards chain of its context when it has ANY_SOURCE. A message is
eligible for a post when the ranks are equal or the post has ANY_SOURCE and
the tags are equal in every bit the post's mask leaves clear. It takes the
eligible post with the oldest post sequence. A post takes the oldest eligible
stored header of its context, except that a post with ANY_SOURCE and an
effective mask that is neither zero nor all ones looks only at the first
AGE_WALK_LIMIT (16) headers of the context's age list. When that list holds
more headers and none of the first 16 is eligible, the context is handed off
with reason 4 and the post is rejected. A cancel removes the oldest post with
the same context, any_src, effective mask and cookie, the same rank unless
any_src is set, and a tag equal in the bits the mask leaves clear.

The scoreboard checks:

=======================  ======================================================
Check                    Rule
=======================  ======================================================
dispatch                 Every header sent by an instance matches a packet its
                         host offered, with its LOCAL_NID as src_nid and a VC
                         that the class map model gives its class in a map
                         that may have been in effect when dispatch selected
                         it (Class map model below).
ordered delivery         Per sender, flow (dst_nid, class) and reset epoch, the
                         sequence numbers taken at first-beat acceptance
                         (stream 0 first in a cycle) increase at delivery.
pinning                  An ordered flow entry (aliases included) changes port
                         only when every earlier packet of the entry has been
                         delivered, and never while a timeout keeps its pin.
                         No packet accepted after the entry froze is sent.
exactly once             A delivered packet must be in flight with that ID and
                         generation. A second delivery is reported.
payload                  Every byte under tkeep equals the expected payload.
ejection format          Header beat reserved bits zero, tkeep all ones except
                         on the last payload beat (``len mod 64`` bytes), N+1
                         beats, tuser only on the last beat, stream given by
                         the source hash. A framing error shows fewer payload
                         beats than len declares.
match result             Status and handle from the matcher. DATA packets and
                         packets that arrived on the response VC have status
                         NONE and handle zero. A packet must arrive on the VC
                         it was sent on.
                         A MATCH event carries the post cookie and the stamp
                         that was delivered with the stored header.
acks                     Every ack pair names a packet the acking instance has
                         delivered without error, and each only once. A
                         failing pair is reported as a duplicate (with the
                         flit that first acked it), as sent before the
                         delivery, as after a framing error, or as never
                         sent with that generation. An ACK event names a
                         packet that was delivered before it.
timeouts                 A TIMEOUT event carries the destination, ID and
                         generation the packet was sent with. It is a failure
                         unless the test allows losses or expects that
                         packet to time out. After a link of the sender went
                         down, a TIMEOUT may also name a packet whose header
                         never left (discarded from the egress queue): its
                         destination must match and its ID and generation
                         must not be held by a packet in flight.
errors                   LEN_MISMATCH, BAD_OPCODE, BAD_LENGTH, FROZEN_DROP and
                         PIN_DOWN_DROP name the cookie and stream of a matching
                         packet. HDR_CRC, DST_NID and OVERRUN must match a fault
                         the fabric injected, on the right port. Any other
                         error fails unless the test allows it.
matching events          MATCH, HANDOFF, HANDOFF_DONE, DISABLE_DONE,
                         RESUME_DONE, POST_REJECTED, CANCEL_DONE, CANCEL_MISS
                         and the ERROR events of the receive command channel
                         are paired one to one with those the reference
                         raises. MATCH events are paired in the order the
                         reference raises them, the others by type and
                         context, and each must carry the reference's
                         cookie, stamp, reason, code and command op. Their
                         order against deliveries is not checked here. At the
                         end of a test the testbench waits up to 10,000
                         cycles for events still expected, and one never
                         raised then fails, as does one the reference does
                         not expect.
link events              Each rising and falling edge of a link, as seen by
                         an instance out of reset with CONTROL.ENABLE set,
                         must raise one PORT_UP or PORT_DOWN for its port.
                         At the end of a test the events of each port since
                         the last reset of the instance must equal its edges.
port errors              At the end of a test the port ERROR events (HDR_CRC,
                         DST_NID, OVERRUN and FRAMING) taken since the last
                         reset of an instance, plus the EVT_LOST counters of
                         its ports, must equal the sum of its CRC_ERR,
                         NID_ERR, OVERRUN and FRAMING counters. The packets
                         it delivered with a framing error must not exceed
                         its FRAMING events plus the EVT_LOST counts.
class map                A read of CLASS_VC must fit a map that may be in
                         effect at the read, CLASS_BUSY and ORD_COUNT0..7 must
                         lie within the model's bounds for the cycles of the
                         read, and a CLASS_VC_BUSY event must have source 14,
                         cookie zero, zero detail bits above 7, and the
                         refused classes of the oldest write that can have
                         raised it. A write that had to refuse a class fails
                         when no event follows within 5,000 cycles.
event records            In the events of the matching engine every body bit
                         that the Events table does not name is zero, and a
                         record of an unlisted type fails.
outcome                  At the end every packet offered is acked, timed out
                         or dropped with an error (or lost with a reset of its
                         sender), and without allowed losses every valid packet
                         is delivered and acked.
reset                    While ``i_rst_n`` is low, every tready, AXI4-Lite
                         ready, event and ejection valid and ``o_tx_valid``
                         stays low.
=======================  ======================================================

Class map model
~~~~~~~~~~~~~~~

The class map model (``brg_class_map``) keeps, for each instance, the ordered
packets that dispatch may still count and the map after every CLASS_VC write
since the last reset. The cycle in which dispatch selects a packet and the
cycle in which an ack frees its ID do not show at the ports, so the model
bounds the count of a class over a window of cycles. A packet is counted in
every cycle of the window when its header left before the window began, no
ack flit naming it has reached the instance and no ACK, TIMEOUT or drop of it
was reported by the end of the window, and it is younger than TIMEOUT - 1
ticks. It may be counted in some cycle of the window when its first beat was
accepted by the end of the window and no outcome of it was reported before
the window began.

A write is decided in some cycle from its first handshake to its response.
Each bit that changes the VC of a class is applied when no ordered packet of
the class may be counted in that window, refused when one is counted in all
of it, and otherwise left undecided. A refused bit keeps the value from before
the write, and the other bits of the write are applied. An undecided bit may
hold either value until it is settled by a read of CLASS_VC that fits only
one map, by a CLASS_VC_BUSY event, or by the lack of one. A write with
undecided bits that raised no event within 5,000 cycles is taken as applied.
That time is a choice of the testbench, because the specification bounds no
event latency.

A packet is checked against every map that may have been in effect at its
select, from the last write answered before its first beat was accepted to
the last write whose first handshake came before its header left. When its
class was undecided in one of those maps, it is checked again once the write
is settled, and one never settled fails at the end of the test. The
scoreboard's copy of CLASS_VC of each instance is the latest map of the
model, and it follows every write, including those the tests make under
traffic and those that give the two instances different maps.

The MATCH, link and port error checks of a type are left out for an instance
whose EVENT_ENABLE bit of that type has been clear since its last reset. With
``+lose_event=<type>`` the event sink hides the first event of that type from
the scoreboard. Run with a hidden MATCH (``match_exact``), PORT_UP
(``smoke``) and ERROR (``errors``), each of these checks failed its test, as
it should.
With them every top-level test of the list passes except ``mask_overflow``,
which is listed as known failing for its match rate.

A test passes only when the scoreboard has no failure, has made at least one
check, and every claim of the test was met (for example, that every port
carried traffic or that a TIMEOUT occurred). It then prints ``TEST PASSED``.
Failures print ``FAIL`` and end with ``$fatal``.

Tests
-----

==================  ===========================================================
Test                Stimulus and checks
==================  ===========================================================
smoke               One DATA packet from A to B. It must be delivered and acked.
data_random         600 DATA packets in both directions on both streams, all
                    classes, 30% ordered, lengths 0 to 4,096 bytes, 20% idle
                    injection beats, 60% ejection tready, random hints, and
                    stream 1 of B offering packets without looking at the room
                    bits. Every
                    port of both instances must carry traffic, and every packet
                    must be delivered and acked.
ordered             Ordered flows A to B (classes 0, 1, 5, 2), A to C (class 0,
                    an alias of B class 0) and B to A, offered on alternating
                    streams, with a 4 KiB packet on stream 0 ahead of an empty
                    one of the same flow on stream 1.
csr                 Reset value of every register, read-write masks (all ones,
                    then zero), read-only registers unchanged by writes, byte
                    strobes, SLVERR and zero data at unlisted addresses, an
                    access presented in the first cycle after reset, and the
                    IRQ cause: ERROR raised by a bad receive command sets bit
                    12, drives ``o_irq`` when enabled, ERR_COUNT and ERR_LAST
                    follow the record, and a write of one clears the bit.
lat_inject          Injection latency, below.
lat_eject           Ejection latency, below.
errors              Header CRC and destination NID faults on the way to B (the
                    packets are dropped, counted in CRC_ERR and NID_ERR, raise
                    ERROR at B and time out at A), a packet padded (tlast early)
                    and one cut (tlast late), a bad opcode and a length of
                    5,000. ERR_COUNT is 4 at A and 2 at B.
link_down           An ordered flow of A keeps sending while its pinned port
                    goes down: PORT_DOWN, PIN_DOWN_DROP, then FROZEN_DROP for
                    the rest, and TIMEOUT for the discarded packets. After the
                    link is up again (PORT_UP) and RESUME_FLOW with re-pin, 10
                    new packets are delivered and acked. Then a link of B drops
                    in the middle of a 4 KiB packet, which must be delivered
                    with tuser set, raise FRAMING, and time out at A.
reset_traffic       Traffic in both directions, then B is reset while the
                    fabric ends facing A restart with it. An ID read is
                    presented in the first cycle after the reset and must
                    complete. No packet is delivered twice, lost packets time
                    out, and after the quiet time and RESUME_FLOW of the flows
                    of A, 100 new packets each way are delivered and acked.
                    A must answer the restart of its fabric ends with a fresh
                    INIT, and the fabric answers the INIT of B after its reset
                    with a fresh INIT of its own.
ack_timeout         B holds stream 0 ejection low. Six ordered packets of A time
                    out with their ID and generation, later ones are dropped
                    FROZEN_DROP, the late acks raise no ACK event, and after
                    RESUME_FLOW without re-pin new packets use the kept port.
stall_response      B holds stream 0 low in the middle of a 4 KiB request.
                    Requests and responses for stream 1 are delivered and B's
                    own packets are acked during the stall. Stream 0 responses
                    follow once it is released.
adaptive            Adaptive injection, below.
eject_rate          Ejection rate, below.
lat_match_short     Matched ejection latency at chains of 2, below.
lat_match_long      Matched ejection latency at chains of 16, below.
match_exact         Exact matching at B: a post then its message (MATCHED with
                    the post cookie), a message then its post (UNEXPECTED, then
                    MATCH with the delivered stamp), and a message to a disabled
                    context (NOT_MATCHED).
axil_same_cycle     A write and a read of one RW register presented in the same
                    cycle, 28 times over seven registers. Because the write is
                    performed first, the read must return the written value,
                    whichever cycle each is accepted in. The log gives the
                    cycles of the AW, W and AR handshakes.
init_drop           Each of the eight links is dropped three times inside its
                    INIT handshake: the cycle after the fabric sends INIT, the
                    cycle after the instance's INIT arrives (its INIT_ACK never
                    leaves), and the cycle after the fabric sends INIT_ACK. Then
                    every port must come up with credits, 200 packets are
                    delivered and acked, credits are conserved, and PORT_DOWN
                    and PORT_UP are raised once per falling and rising edge.
port_flap_held      B's event tready is held low, and POST commands to contexts
                    out of range fill its event queue until the receive
                    command channel stalls. Links of B then change every 40
                    cycles, each round on its own: two changes of port 2,
                    six of port 1, 15 of port 3, 16 of port 0, 19 of port 2
                    and two of every port. After the stream is released,
                    every POST_REJECTED must be taken, and each port must
                    raise the events of its changes in order as far as the
                    15 waiting changes of the Events section allow, with
                    none for the other ports. 16 changes give 14 events with
                    EVT_LOST 2 and 19 give 15 with EVT_LOST 4, and IRQ_CAUSE
                    bit 15, the only bit of IRQ_ENABLE, is set and drives
                    ``o_irq`` exactly when a change was lost. A link left
                    down raises PORT_UP once it is up again.
port_enable_events  CONTROL.ENABLE of A is cleared and set with every link up,
                    then with port 3 down at the clear and up again while
                    ENABLE is 0 and port 0 flapping while ENABLE is 0, then
                    with the event stream held and the event queue full. In
                    each round every port must raise one PORT_DOWN and then
                    one PORT_UP.
link_drop_tx        The links of A take a flit in every cycle, also while
                    down. A 4 KiB packet leaves on each port of A alone in
                    turn, and its link falls after 12 data flits, for 60
                    cycles and on port 2 for one cycle. The fabric then sends
                    a fresh INIT on port 3 or 1 and the link drops for one
                    cycle, 1 to 6 cycles after the INIT arrives. Last,
                    CONTROL.ENABLE is cleared while 4 KiB packets leave on at
                    least two ports. No flit may be transferred from the
                    cycle in which ``i_link_up`` falls, or from the cycle after
                    the write handshake of CONTROL, until the port is up
                    again. Its first flit then must be the INIT with sequence
                    0, no INIT_ACK may name an INIT received before, and the
                    fabric's INIT that arrives with the rise must be
                    answered without a repeat.
dispatch_rate       Dispatch rate, below.
dispatch_starve_s1  PORT_ENABLE of A leaves port 0, whose link runs at one flit
                    per cycle. Stream 0 offers 4 KiB class 0 requests to the
                    remote nodes back to back with eight more queued, and 400
                    cycles later stream 1 offers one. Its header must leave
                    within 3,000 cycles, behind at most 4 headers of stream 0
                    sent after its first beat (1 packet started on the held
                    port as Ordering and dispatch allows, 2 already whole in
                    the egress buffer and 1 while its beats are taken), and
                    every packet must be delivered and acked.
dispatch_starve_s0  As ``dispatch_starve_s1`` with the streams swapped.
dispatch_ordered    Every link of A runs at one flit per cycle. Both streams of
                    A offer one-beat ordered DATA packets of 1 to 64 bytes
                    back to back, each for a random one of 32 flows (two
                    random classes on each of the 16 remote nodes, in distinct
                    flow table entries) shared by both streams, and each node
                    acks a packet 5 to 40 cycles after it arrives. From cycle
                    2,000 to cycle 5,000 after the first beat, the headers that
                    leave A and the first beats accepted must each reach 0.996
                    per cycle (2,988), and every flow must be delivered in
                    order and acked.
dispatch_ord_split  As ``dispatch_ordered`` with 16 flows of its own on each
                    stream.
overrun             B holds stream 0 while port 0 of B receives 4 KiB requests
                    for it, until the fabric has no credit left for the request
                    VC in the middle of a packet. The fabric then sends one body
                    flit on the reserved pool without a credit and cuts the rest
                    of that packet. B must raise OVERRUN and FRAMING on port 0,
                    count one of each, return no credit for the dropped flit,
                    and deliver the cut packet with tuser set once the stream
                    is released. A sees that packet time out and every other
                    packet acked.
handoff_chain       Seventeen exact posts with one key in context 12 of B: the
                    last is POST_REJECTED with a HANDOFF (reason 1). A message
                    of context 12 is then HANDED_OFF and a further post is
                    rejected, while context 13 still matches. Seventeen
                    messages of one key to context 14 on one ordered flow: 16
                    are UNEXPECTED and the last is HANDED_OFF with a HANDOFF.
ack_burst           Sixty bursts of 6 to 10 short DATA packets from A to B on
                    both streams, with idle time between bursts, so that B
                    fills ack records of eight IDs as well as records flushed
                    by ACK_TIMER. Every packet must be delivered and acked,
                    with each ack pair sent once.
seq_wrap            Contexts 30 and 31 of B are enabled with first post
                    sequences 0xFFFFFFF9 and 0x7FFFFFF9, and each takes twelve
                    posts that rotate over the four indexes (exact, ANY_SOURCE,
                    ANY_TAG, both), so the sequence wraps while older posts are
                    live, and CTX_NEXT_SEQ must read the model's next
                    sequence. Twenty-four messages on one ordered flow, each
                    eligible for every live post or for the wildcard ones,
                    must all be MATCHED with the cookie of the oldest.
wild_older          Context 32 of B. ANY_SOURCE, ANY_TAG and both-wildcard
                    posts ahead of exact posts of the same key, and an exact
                    post ahead of an ANY_SOURCE one: each message takes the
                    older. Then three stored headers and three wildcard posts,
                    each of which must take the oldest eligible header.
handoff_inflight    Context 40 of B, with stream 1 ejection of B held low.
                    Twenty messages on one ordered flow (sixteen stored with
                    one key, four that match posts), then a seventeenth of the
                    key that cuts at the chain limit and six more. Once they
                    are at B the stream is released. The sixteen must be
                    UNEXPECTED and the four MATCHED, the rest HANDED_OFF, one
                    HANDOFF event is raised, and HANDOFF_DONE is taken after the
                    last of the twenty results was delivered. Then context 41
                    gets seventeen messages of one key and nothing after them:
                    it must be handed off and raise HANDOFF_DONE within 5,000
                    cycles of the last delivery.
alias_timeout       Timeout 4 ticks. Ordered packets of A on flows (B, 0) and
                    (C, 0), which share a flow table entry, interleaved and all
                    acked. Then C holds its acks for 14,000 cycles: its three
                    packets time out, packets to B on the alias are dropped
                    FROZEN_DROP, and the three late acks raise STALE_ACK to 3
                    without an ACK event. After RESUME_FLOW of (C, 0) without
                    re-pin, packets of both flows are acked and leave on the
                    kept port.
reset_channels      As reset_traffic, and in the first cycle after B's reset
                    ends, an ID_STATUS read, the first beat of a packet on
                    stream 0 of B (room bits ignored), a CANCEL for the
                    disabled context 5, and a one-flit DATA packet for B on
                    port 2 with a correct CRC are presented. None may be taken
                    at the edge at which ``i_rst_n`` is first sampled high or
                    at the next one, and the log gives the cycle each was
                    taken in. The read must return the swept
                    value 0x1000, the command must raise CANCEL_MISS, the packet
                    must be delivered and acked, and the flit must be ignored
                    (never delivered, no credit returned for it).
ctx_counters        Contexts 50 to 52 of B enabled, 53 left disabled. Posts,
                    wildcard posts, matched, stored and NOT_MATCHED messages,
                    posts that take stored headers, cancels that hit and
                    miss, seventeen posts to context 52 that hand it off, a
                    message and a post while it is handed off, RESUME_CTX,
                    CTX_ENABLE of an enabled and RESUME_CTX of a running
                    context (CTX_STATE), and CTX_DISABLE of context 51 followed
                    by a message and a post. Every counter, the state and the
                    next post sequence of the four contexts are compared with
                    the model. Then nine NOT_MATCHED messages of context 53
                    are each held at the head of their ejection stream, and a
                    window read of the NOT_MATCHED counter is presented from
                    four cycles before the release of the beat to four cycles
                    after it. A read taken in cycle a must include exactly the
                    deliveries counted before a (the cycle after their last
                    beat), and at least one read must be taken in the counting
                    cycle itself. Then 24 NOT_MATCHED messages of context 53
                    wait on both ejection streams of B, which are released in
                    one cycle while six posts to context 53 are rejected, so
                    that both streams count a delivery of one context in the
                    same cycle. The counters of context 53 must match the
                    model. Nine CLEAR writes of context 53 are then presented
                    from four cycles before to four cycles after the release
                    of a NOT_MATCHED beat: the delivery must be kept exactly
                    when its counting cycle is not before the write handshake,
                    and one write must meet the counting cycle. A CLEAR
                    without byte 3 must leave the counters, and a window read
                    presented with a CTX_SELECT write must read the context
                    selected in the cycle of its address handshake. Last,
                    CTX_SELECT with CLEAR zeroes context 50, whose counters
                    must then match the model after one post. Every window
                    read must return its data four cycles after the address
                    handshake for a counter, one to ten for CTX_STATE and
                    CTX_NEXT_SEQ, and two for ID.
evt_lost            B's event tready is held low while 48 header-only packets
                    from A reach port 1 of B with a corrupted header CRC, back
                    to back. IRQ_CAUSE bit 15 (EVT_LOST) must be set and drive
                    ``o_irq``. After the stream is released, the ERROR
                    events taken plus EVT_LOST of port 1 must equal 48, with at
                    least one lost, CRC_ERR of port 1 must be 48, ERR_COUNT
                    must equal the ERROR events taken, and EVT_LOST of the
                    other ports must be zero. The bit clears on a write of one.
posted_full         Contexts 100 to 163 of B enabled. 8,192 exact posts with
                    random keys, no bin holding more than 15, fill the posted
                    store with no rejection, and STORE_STATUS must read 0
                    free posted and 8,192 free unexpected. One more post must
                    raise HANDOFF with reason 2 (posted full), POST_REJECTED
                    and then HANDOFF_DONE for its context.
unexp_full          Contexts 100 to 163 of B enabled. 8,192 header-only
                    messages from A with random keys, no bin of the three
                    header indexes holding more than 15, must all be delivered
                    UNEXPECTED, and STORE_STATUS must read 0 free unexpected.
                    One more message must be delivered HANDED_OFF, with
                    HANDOFF reason 3 (unexpected full) and HANDOFF_DONE.
egress_room_edge    PORT_ENABLE leaves A one port, whose credit returns are
                    cut to a quarter in three of four phases. 640 packets of
                    0 to 4 KiB, 30% ordered, of every class, go from both
                    streams to B, C and remote nodes, so the egress buffer
                    runs at its room limit with dispatches back to back. Every
                    packet must be delivered and acked once, in flow order.
id_churn            Acks to A are held in the fabric model and released in
                    bursts, three rounds. Each round must reach ID_STATUS 0
                    with exactly 4,096 packets in flight, every reuse of an ID
                    must advance its generation by one and come after the
                    delivery of its previous packet, every released ID must be
                    used again, and ID_STATUS must read 4,096 at rest.
ordered_burst       Five flows, one an alias of another, with first beats of
                    one flow on both streams in the same cycle; ADAPT_WEIGHT
                    and the slowed port change in each phase. Flow order must
                    hold, and no flow may take a new port before the acks of
                    all its earlier packets could have reached A.
class_reserve_edge  With no port enabled, each class is filled to 66, 65 and
                    64 free flits on both streams, with a packet that does not
                    fit, a CLASS_VC change and a drain. ``o_inj_room`` must
                    match the model's pool count in every cycle.
ord_word            Eight ordered flows of A to remote nodes whose NIDs put
                    their flow table entries in one count word (lanes 0 to 3
                    and an alias of lane 0) and one flag word. 800 packets
                    with acks after 4 to 300 cycles. Then acks are held per
                    flow and let go so that two lanes keep packets out and
                    two are idle, and each flow is probed with its last port
                    disabled in PORT_ENABLE: an idle entry must take another
                    port, a busy one must drop PIN_DOWN_DROP, the alias of a
                    dropped entry FROZEN_DROP, and a lane beside a frozen
                    lane must keep its pin. Lane 2 then times out, once alone
                    and three times while the other flows run, after TIMEOUT
                    is lowered to 2 under traffic, each within 3 x 1,024 +
                    4,096 + 64 cycles of the write. Every other flow must be
                    acked, lane 2 drops FROZEN_DROP, its late acks raise
                    STALE_ACK by 3, a resume without re-pin keeps the pin
                    (PIN_DOWN_DROP with the kept port disabled, sent on it
                    otherwise), and one with re-pin frees it.
ack_forged          Twenty packets of A to one remote node, whose own acks
                    are held. The fabric then sends A forged ack flits: count
                    12 with eight live pairs, four pairs acked before with
                    four live ones, count 0, and count 15 with live pairs, a
                    pair repeated in the flit, a wrong generation and an ID
                    never handed out. Last come the node's own acks. After
                    each flit, the packets acked and STALE_ACK must follow a
                    model of the ack rule (24 stale pairs in all), RX_ACK
                    must count each flit (the count 0 flit is only logged),
                    and at rest TX_PKT must read 20 and ID_STATUS 4,096.
timeout_race        5,200 unordered packets of A to the remote nodes with
                    TIMEOUT 3, then 2, 4 and 3, written under traffic. 40% of
                    the acks take 50 to 1,500 cycles and the others from a
                    tick before the timeout to past its detection bound, so
                    acks and timeouts meet, also on reused IDs. A TIMEOUT
                    must come no earlier than the lowest TIMEOUT in effect
                    since the first beat, and within (TIMEOUT + 1) x 1,024 +
                    4,096 + 64 cycles of the header or of the last TIMEOUT
                    write, with the highest TIMEOUT in effect. No packet may
                    time out whose ack could reach A 300 cycles before its
                    timeout could start, none may be acked whose ack came
                    after that bound, every packet has one outcome, and
                    STALE_ACK must equal the timeouts.
cfg_traffic         A and B send each other DATA and messages for disabled
                    contexts on both streams in eight phases. At each phase
                    start CLASS_VC (classes 2, 3, 6 and 7), ADAPT_WEIGHT,
                    PORT_ENABLE (half of the time a random subset) and
                    ACK_TIMER (0 to 700) of both are written under traffic,
                    and the ordered flows (classes 0, 1, 4 and 5) are resumed
                    at its end. A PIN_DOWN_DROP needs its pinned port (that
                    of the last packet of its entry sent before it in first
                    beat order) disabled and a packet of its entry unacked,
                    and a FROZEN_DROP an earlier pin-down drop of its entry
                    with no resume after it. An
                    ack flit of fewer than eight pairs must not leave before
                    ACK_TIMER cycles after its first delivery, and every pair
                    must leave within ACK_TIMER + 100 cycles. At rest
                    ``o_inj_room`` must be all ones, TX_PKT, RX_PKT, TX_ACK
                    and RX_ACK must match the flits seen, IRQ_CAUSE must name
                    the types of the events taken, each IRQ_ENABLE bit alone
                    must drive ``o_irq`` by its cause, and each cause must
                    clear on a write of one. Last, a link of A goes down and
                    up with PORT_UP and PORT_DOWN disabled in EVENT_ENABLE (no
                    event, no cause), and again with them enabled.
resume_race         48 trials on one ordered flow of A to a remote node. A
                    packet pins the flow (its ack held), the pinned port is
                    disabled and the next packet drops PIN_DOWN_DROP. Packets
                    then follow every 1 to 4 cycles, each dropped FROZEN_DROP,
                    while the port is enabled again and RESUME_FLOW is taken
                    20 to 120 cycles later. Every packet accepted more than 40
                    cycles after the resume was taken must be sent and acked.
purge_traffic       Both stores are filled to 2,048 free, then context 70 is
                    purged three times while posts and messages of it and of
                    three other contexts keep arriving. Every event and the
                    final STORE_STATUS must match the model.
soak_mixed          120,000 cycles, about 20,000 packets of every class and VC,
                    ordered and unordered, on both streams at full rate, with
                    random ejection back-pressure and credit return. Each
                    stream must take at least half a beat per cycle, and the
                    port packet counters must match the model.
soak_link           Seven link events under traffic: a link down in mid-packet
                    on each side, two peer restarts, an INIT repeated by B
                    (two repeats 1,022 to 1,026 cycles apart) and by the
                    fabric, and header faults with a link flap inside the
                    handshake. Every packet offered after the last event must
                    be delivered and acked, and after each event a 3,000-cycle
                    probe must send at least 95% of the offered beats.
soak_backpressure   Four 8,000-cycle stalls of one stream of B with the shared
                    pool exhausted. Responses for the other stream must arrive
                    within 2,000 cycles, and B's packets and acks must be
                    acked within 3,000.
soak_rsp_behind     B holds stream 0, its requests hold port 0's shared pool
                    and a 64-byte response for it waits on the response VC. A
                    4 KiB response for stream 1 must still be delivered
                    within 3,000 cycles.
msoak_mixed         48 contexts, about 4,000 messages, 6,800 posts (3,200 with
                    a wildcard) and 2,000 cancels, with chains of up to 16
                    shared between contexts on purpose.
msoak_full          Each store filled to exactly full, probed, partly drained
                    and refilled, three store-full hand-offs per store with
                    their resumes, while other contexts keep matching.
msoak_handoff       32 contexts with 31 to 34 chain hand-offs, 45 to 55 purges
                    and re-enables, and traffic after each cut and while a
                    context is disabled.
ctx_seq_reset       CTX_STATE and CTX_NEXT_SEQ of contexts 0, 3 and 200 of both
                    instances, and CTX_NEXT_SEQ of all 256 contexts of A, must
                    read 0 after the init sweep, with no context ever enabled.
                    Then B enables the three with first
                    sequences 0x10000040, 0x23456789 and 0xFFFFFFF0 and takes
                    six posts in each, and CTX_NEXT_SEQ must read the first
                    sequence plus six. B takes six more posts in each and is
                    reset 150 cycles after 60 packets start both ways, and
                    the three contexts must again read 0 after the sweep.
                    Context 3 enabled again from 0x55 must read 0x55.
==================  ===========================================================

Each soak test ends with a drain check: every packet delivered once or
accounted for by a reported loss, every credit returned, ID_STATUS and
STORE_STATUS at rest, every post and stored header with exactly one fate, and
no flit, beat or event in the following 1,000 cycles. The matching soak tests
pace each context's operations so that the engine and the model take them in
the same order, so races within one context are left to the unit tests and
to ``match_race`` below.

The host side tests ord_word to resume_race were run with the result targets
of ``make test``. The figures are those printed in their logs, and the times
are the simulator's processor time at the first seed of the row, on the shared machine. The rows
of resume_race and of cfg_traffic at seed 2 are from the RTL in which a
FROZEN_DROP writes no freeze (host injection, Dispatch pipeline). Before it, both
failed: a RESUME_FLOW taken while the pinned port was disabled was undone by
the freeze of a FROZEN_DROP whose lookup preceded it, in 23 of the 24 trials
of resume_race that resume with the port disabled.

============  ======  =========  ======  ======================================
Test          Seeds   Result     Time    Figures
============  ======  =========  ======  ======================================
ord_word      1 2     pass       7 s     lane 2 timed out 5,525 and 5,515
                                         cycles after TIMEOUT was lowered
                                         (bound 7,232), 1,185 and 1,215
                                         packets of the other flows acked
ack_forged    1 2     pass       2 s     24 stale pairs, 20 packets acked
timeout_race  1 2     pass       18 s    1,391 and 1,400 timeouts of 5,200,
                                         STALE_ACK equal, 1,104 packets on
                                         reused IDs
cfg_traffic   1 3     pass       10 s    4 and 11 PIN_DOWN_DROP, 34 and 115
                                         FROZEN_DROP, 2,522 and 2,599 ack
                                         flits sent by the timer
cfg_traffic   2       pass       9 s     5,232 packets delivered and acked,
                                         138 drops
resume_race   1       pass       10 s    48 trials, 3,375 packets sent and
                                         acked, 3,831 dropped
============  ======  =========  ======  ======================================

With one expected value of each test changed (a probe of an idle lane
expected to drop, STALE_ACK one higher, the earliest timeout one tick later,
the earliest timer flush 200 cycles later), ord_word, ack_forged,
timeout_race and cfg_traffic failed at seed 1, as they should, and the
changes were taken back.

Waits for egress room
~~~~~~~~~~~~~~~~~~~~~

The tests below drive the wait of a 4 KiB request (65 flits) that finds no
egress room while two-flit packets keep the egress buffers of A full, as
bounded in the Ordering and dispatch section of the interface specification.
Unless a test says otherwise, PORT_ENABLE of A holds only port 0, whose link
runs at the line rate of the fabric model and returns each credit one cycle
after its flit arrives. The busy stream keeps at least 16 unordered class 0
requests of 1 to 64 bytes queued for nodes 2 to 15, and 1,000 cycles later
the other stream offers one 4 KiB request of class 0 to node 1. In the 400
cycles before that request the busy stream must have sent at least 80% of
the packets that the port can take (109 on one port). Every packet must be
delivered once and acked.

The ports do not show dispatch, so these tests bound the headers that leave
the request's port between its first beat and its header. The bound is 96:
the 127 request flits of the egress buffer ahead of the request and its own
65 flits, in two-flit packets. The bound in cycles is the time the port
needs to send those flits and the 4 of its output path, plus 100 cycles, and
no less than 2,000. This is looser than the 14 packets of the specification,
because the packets already in the egress buffer leave first. The count of
14 is measured by the unit tests (brg_host_tx: host injection,
Verification).

=====================  ======================================================
Test                   Stimulus and checks
=====================  ======================================================
room_starve_s1         Stream 0 is busy and stream 1 offers the request. At
                       most 96 headers of stream 0 may leave port 0 ahead
                       of it, within 2,000 cycles.
room_starve_s0         As ``room_starve_s1`` with the streams swapped.
room_starve_congested  As ``room_starve_s1`` with the four ports enabled and
                       the fabric returning one credit per 20 cycles on
                       each. The request is offered after 2,080 cycles,
                       the time to fill the credits and egress buffers of
                       the four ports, and at least 32 packets must leave in
                       the 400 cycles before it. It must leave within 4,020
                       cycles, behind at most 96 headers of stream 0 on its
                       port.
room_starve_ordered    As ``room_starve_s1``, after node 1 has started to
                       hold its acks and stream 1 has sent two short ordered
                       packets of class 0 to it on port 0. The request is
                       ordered on that flow, so it is pinned to port 0. It
                       must leave there while the two earlier packets are
                       still unacked, and node 1 then acks them.
room_starve_rsp        CLASS_VC of A is written to 0xF2, moving class 1 to
                       the response VC, and must read back. Stream 0 keeps
                       two-flit class 1 packets queued, each of which must
                       leave on the response VC, and beyond their reserve
                       they take the request room of the buffer. The class
                       0 request of stream 1 must leave on the request VC
                       within 2,000 cycles, behind at most 96 responses on
                       port 0.
room_starve_remap      The request of stream 1 is of class 1. From its first
                       beat, port 0 takes a flit in at most one cycle of
                       40, so that the request cannot get its room in 3,000
                       cycles, and it must still wait then. Port 0 then
                       runs at the line rate again and CLASS_VC is written
                       to 0xF2, moving class 1 to the response VC while the
                       request waits. The write must read back
                       without CLASS_VC_BUSY. The request must leave on the
                       response VC within 2,000 cycles of the write, behind
                       at most 96 headers of either stream. At least 100
                       packets of stream 0 must then leave in 2,000 cycles,
                       so no room claim is left on the request VC.
room_starve_both       The four ports are enabled with credits returned as
                       in ``room_starve_congested``, and both streams are
                       busy. After 2,080 cycles stream 0 offers a 4 KiB
                       request of class 2 and stream 1 one of class 3, and
                       at least 32 packets must leave in the 400 cycles
                       before them. Each must leave within 8,040 cycles,
                       behind at most 192 headers of either stream on its
                       port, twice the bound of a single waiter.
=====================  ======================================================

The figures below are from ``make test`` at the seeds given. The wait is
counted in cycles from the request's first beat to its header, and in
``room_starve_remap`` from the CLASS_VC write. The headers are those that
left the request's port meanwhile. In ``room_starve_both`` the first figure
is the request of stream 0.

=====================  ====  ===============  =========  ======
Test                   Seed  Wait             Headers    Result
=====================  ====  ===============  =========  ======
room_starve_s1         1     227              73         pass
room_starve_s1         2     218              70         pass
room_starve_s0         1     227              73         pass
room_starve_s0         2     218              70         pass
room_starve_congested  1     2,592            64         pass
room_starve_congested  2     2,593            64         pass
room_starve_ordered    1     205              66         pass
room_starve_ordered    2     199              64         pass
room_starve_rsp        1     135              44         pass
room_starve_rsp        2     137              44         pass
room_starve_remap      1     16               5          pass
room_starve_remap      2     17               4          pass
room_starve_both       1     2,713 and 2,633  67 and 65  pass
room_starve_both       2     2,712 and 2,632  67 and 65  pass
=====================  ====  ===============  =========  ======

Resume race at the unit level
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The race that ``top resume_race`` found is run in the host injection unit
testbench (brg_host_tx: host injection, Verification), where the flow table
stand-in takes a resume of one flow in any cycle. A lookup result reflects the
resumes presented up to the cycle of its request, so a resume presented in the
two cycles after the request reaches only later lookups (brg_ord_tbl:
ordered-flow table, Pipeline).

==========================  ===================================================
Test                        Stimulus
==========================  ===================================================
unit/host_tx resume_race    162 trials, each on a flow of its own that a first
                            packet pins. In 108 trials the pinned port is
                            disabled and the next two packets must drop
                            PIN_DOWN_DROP and FROZEN_DROP. Then one packet, or
                            one on each stream in the same cycle, is offered
                            and the resume without re-pin is presented 0 to 8
                            cycles after their first beats. Every offset is run
                            with the pinned port enabled before the resume, in
                            its cycle or left disabled, and with the first
                            packet acked before the resume or not. In 36 trials
                            the first packet times out instead, and the resume,
                            with or without re-pin, follows with the port
                            enabled or disabled. In 18 the flow is not frozen,
                            its port is disabled, and the resume meets the
                            pin-down drop of the packets offered. Two more
                            packets follow in every trial.
unit/host_tx resume_random  700 packets from both streams, 80% of them ordered
                            on six flows that do not alias. Each port is
                            disabled or enabled with a chance of 4 in 1,000 per
                            cycle, a packet is acked in 8% of the cycles and 3%
                            of the acks are timeouts. A random flow is resumed,
                            with or without re-pin, in 1.5% of the cycles, and
                            a flow is resumed 1 to 12 cycles after each of its
                            PIN_DOWN_DROP events. Then every port is enabled,
                            every flow is resumed with re-pin, and two packets
                            of each flow must be sent.
==========================  ===================================================

Both tests classify every lookup result, with the sends and freezes of the two
cycles that it leaves out applied as dispatch forwards them, as frozen, pinned
to a port that is down, pinned to a port that is up, or free. A send must come
from a result of its flow that is free or pinned to the port it takes. A
freeze must come one cycle after a result of its flow that is pinned to a down
port, and must have its PIN_DOWN_DROP event. The ports do not show the cycle
of a frozen drop, so a FROZEN_DROP must have a frozen result of its flow after
the decisions of the older packets of its class, and a result that no decision
used counts as a failed choice. The detail of each drop event must be the
destination NID, and the ordered packets of each class, sent or dropped, must
be decided in first-beat order.

In ``resume_race`` the outcome of each packet is also set from the cycle of its
lookup request. The frozen flag that the lookup sees follows from the freezes,
the timeout and the resume of the trial up to that cycle, a resume being
applied before a freeze of its own cycle, and dispatch's own freezes of the
two cycles after the request are added. A packet that sees the flow frozen
must drop FROZEN_DROP. Otherwise a flow with a packet out or a kept pin must
send on its pinned port while that port is up and drop PIN_DOWN_DROP while it
is down, which freezes the flow, and a free flow must send on any port. After
the resume and at the end of each trial, the frozen flag, pin and count of the
flow table stand-in must be those expected. The test fails when no
packet had its lookup request 0, 1, 2 or 3 cycles before the resume, and
``resume_random`` fails when no frozen result had a resume of its flow after
its request.

``resume_race`` has one flow and at most two of its packets in the pipeline at
a time. Several flows, resumes at random times and port changes under traffic
occur only in ``resume_random``, whose checks do not set the outcome of a
packet from the cycle of the resume. Seeds 3 to 40 of
``resume_random`` were run with the same build, and all passed.

The tests were run with the result targets of ``make test``. The figures are
those printed in their logs, and the times are the simulator's processor time
at seed 1.

=============  ======  ======  ====  ==========================================
Test           Seeds   Result  Time  Figures
=============  ======  ======  ====  ==========================================
resume_race    1       pass    12 s  927 packets, 276 FROZEN_DROP, 155
                                     PIN_DOWN_DROP, lookup requests from 4
                                     cycles before to 6 cycles after the resume
resume_random  1 2     pass    1 s   142 and 145 FROZEN_DROP, 105 and 173
                                     PIN_DOWN_DROP, 16 and 36 frozen results
                                     with a resume after the request
=============  ======  ======  ====  ==========================================

Both tests were also built in a copy with the dispatch as it was before a drop
of a flow already frozen at its lookup stopped writing a freeze. There
``resume_race`` fails at seed 1 with 233 freezes on frozen results, 19 flows
left frozen after a resume that no PIN_DOWN_DROP followed, and 23 packets
dropped FROZEN_DROP where PIN_DOWN_DROP was due and 10 where a send was due,
and ``resume_random`` fails at seeds 1 and 2.

Corner cases
------------

The corner cases of the specification are run at the top level against the
reference model. A port going down under a pinned ordered flow is covered by
``link_down``.

=============================================  =================
Case                                           Test
=============================================  =================
post sequence wrap with older posts live       seq_wrap
ANY_SOURCE post older than an exact post       wild_older
port down with ordered packets pinned to it    link_down
hand-off while headers are in flight           handoff_inflight
acks and timeouts of an aliased flow           alias_timeout
reset under traffic                            reset_traffic
access on every channel at reset end           reset_channels
=============================================  =================

At the end of every test the log gives, per instance, the INITs the fabric
received (with sequence 0, and repeats that changed nothing), the fresh INITs it
sent, the returns it ignored with no INIT applied and the data flits it dropped
inside a handshake.

With ``+ack_trace`` the scoreboard prints every delivery that must be acked and
every ack flit an instance sends, with cycle, port and pairs.

Tag ignore masks
----------------

The tests below cover the tag ignore masks of the Matching and Receive
commands sections at B, with every status, handle, MATCH stamp and matching
event checked by the scoreboard against the reference. Each test offers
commands and messages in separate phases, and a phase starts only after the
previous one has taken effect (commands taken and 400 cycles passed, messages
delivered), so that the engine and the reference take the operations of a
context in one order. Messages travel on request-VC classes (0 to 3 under
the reset CLASS_VC). Beyond the scoreboard, each test states the outcome it
was written for, worked out from the specification, and fails if the run
does not show it.

==================  ===========================================================
Test                Stimulus and checks
==================  ===========================================================
mask_order          A masked post older than an exact post that the same
                    message matches, then younger. The older post wins in
                    both orders, also among a masked ANY_SOURCE post, an
                    ANY_SOURCE post, an exact post and a masked post posted
                    in both orders. A message that differs from a masked post
                    in a bit the mask leaves clear, or in its rank, is stored.
mask_any_tag        A mask field of all ones with any_tag clear, any_tag with
                    a zero and a nonzero mask field, a zero mask and exact
                    posts, in both age orders, with and without ANY_SOURCE.
                    Then four posts with all-ones masks take stored headers.
                    The ANY_TAG walk takes the first header of its rank, and
                    the ANY_SOURCE ones take the head of the age list.
mask_chain          Sixteen masked posts of one rank (masks 0x1, 0xF0, all
                    ones and any_tag) behind three exact posts of that rank
                    fill the ANY_TAG chain, and the seventeenth is rejected
                    with a HANDOFF of reason 1. The same with sixteen masked
                    ANY_SOURCE posts on the both-wildcards chain behind four
                    ANY_SOURCE posts with a zero mask.
mask_overlap        Four posts whose masks overlap, all eligible for one
                    message, are taken in post order. Posted in the reverse
                    order, two messages find two of them each. A stored
                    header is taken by the only one of three masked posts
                    whose mask covers its difference.
mask_unexp          Five stored headers of which only later ones are eligible.
                    A masked post walks the ANY_TAG chain and takes the first
                    eligible header of its rank, two masked ANY_SOURCE posts
                    take the first eligible headers of the age list, and a
                    masked post with none eligible is stored and matched by a
                    later message.
mask_age_walk       Masked ANY_SOURCE posts over age lists of 16 headers (one
                    post stored with none eligible, one takes the sixteenth),
                    of 17 with none eligible and with only the seventeenth
                    eligible (HANDOFF reason 4 and POST_REJECTED in both), of
                    20 with the fourth eligible (taken), and all-ones masks
                    with and without any_tag over 20 headers (each takes the
                    head). The two contexts handed off are resumed and match
                    again.
mask_age_first      Sixteen masked ANY_SOURCE posts fill the both-wildcards
                    chain of a context, 17 headers that none of them takes are
                    stored, and one more masked ANY_SOURCE post finds none
                    eligible in the first 16. The hand-off reason must be 4
                    although the chain is full as well.
mask_cancel         A cancel of a masked post with other bits under the mask
                    is done, and cancels with another mask, a zero mask,
                    any_tag, a tag bit the mask leaves clear, another rank, or
                    any_src clear for an ANY_SOURCE post miss. An ANY_SOURCE
                    cancel with another rank is done. An ANY_TAG post posted
                    with a zero mask field is cancelled by any_tag with a
                    nonzero mask field, a mask field of all ones by any_tag
                    and ANY_TAG by a mask field of all ones, while a zero mask
                    or 0x7FFFFFFF misses ANY_TAG. Eight
                    cancels of each any_src and mask kind for a cookie never
                    posted miss. Messages then find exactly the posts left.
mask_lat            Matched latency with masked ANY_SOURCE posts, below.
mask_rate           Match rate with masked ANY_SOURCE posts, below.
mask_overflow       Rate and latency with 2,200 masked posts on the ANY_TAG
                    index, below.
mask_random         Twelve contexts and 24 rounds of commands and messages.
                    Posts take masks drawn from zero, 0x3, 0xF, 0xF0, 0xFF,
                    0x100, 0xFFFFFF00, all ones, any_tag and random values, 30%
                    have ANY_SOURCE, cancels name a live post or differ from
                    it in one field, and half of the messages are aimed at a
                    live post. Chains are kept below 14 entries. Every sixth
                    round one context gets 18 more headers and then a masked
                    ANY_SOURCE post, and handed-off contexts are resumed. It
                    must see at least 100 masked posts, 300 messages, 50
                    matched and 50 stored, 20 MATCH events, 5 cancels done
                    and 5 missed, and one age walk hand-off.
mask_reset          Four contexts with 24 masked posts, 160 messages and data
                    in both directions, 24 more masked posts queued, then B is
                    reset as in ``reset_traffic``. STORE_STATUS must read its
                    reset value, and after re-enabling, a fresh masked post
                    matches while keys of the posts before the reset find
                    nothing.
mask_first_cmd      The first commands after a reset of B are a CTX_ENABLE
                    with a nonzero mask field, which it ignores, and a masked
                    post, which a message then matches. After a second reset
                    a masked post to the disabled context is rejected and a
                    masked cancel misses.
==================  ===========================================================

The mask tests were run with the result targets of ``make test`` on the
design with masks. The figures are those printed in their logs.

==================  ======  =======  ==========================================
Test                Seeds   Result   Figures
==================  ======  =======  ==========================================
mask_order          1       pass
mask_any_tag        1       pass
mask_chain          1       pass
mask_overlap        1       pass
mask_unexp          1       pass
mask_age_walk       1       pass
mask_age_first      1       pass
mask_cancel         1       pass
mask_lat            1       pass     worst latency 16 cycles (target 16)
mask_rate           1       pass     0.250 decisions per cycle in each of the
                                     four rounds (target 0.25)
mask_overflow       1       fail     worst latency 16 cycles (target 16),
                                     0.248 decisions per cycle in two rounds
                                     and 0.250 in the other two (target 0.25)
mask_random         1 2 3   pass     692 to 728 messages, 71 to 88 MATCH
                                     events, 12 age walk hand-offs per seed
mask_reset          1       pass
mask_first_cmd      1       pass
==================  ======  =======  ==========================================

``mask_overflow`` is a known failure, listed in the known issues. In the same
run and build, the top-level tests smoke, data_random, lat_match_short,
lat_match_long, match_exact, handoff_chain, seq_wrap, wild_older,
handoff_inflight, reset_channels, ctx_counters, evt_lost, posted_full,
unexp_full, purge_traffic and msoak_full (seed 1), msoak_mixed and
msoak_handoff (seeds 1 and 2) passed, and so did random_exact and random_wild
(seed 1) of the matching unit testbench, which uses the same reference. The
other tests of the lists were not run with the masks.

The top bind file samples the HANDOFF reason of every HANDOFF event (chain,
posted full, unexpected full, age walk) and every POST and CANCEL taken, by
op, any_src and mask kind (zero, partial, a mask field of all ones, any_tag),
4 and 16 points. All 20 were hit in the run above.

Fabric faults and credits
-------------------------

The tests below cover the receive checks of the Receive path section, the
credits and INIT of the Fabric link section, and the range of contexts. For
them the fabric model can also:

* apply a fault to one marked packet toward an instance, or to packets drawn
  at random: a header CRC bit flipped, the destination NID changed with a
  correct CRC, the packet cut after its first k flits (the next head of the
  VC on that port then closes it), or its head left out so that its body flits
  arrive with no packet open,
* send the next ack flit toward an instance with its header CRC or dst_nid
  changed, or without its head or tail bit,
* give any free space per VC and shared in its INIT instead of 16 and 208,
  and check every flit against the values it gave,
* send a fresh INIT (sequence 1 to 15) with new values at any time, and hold
  the credit returns of one VC of a link,
* restart its end of a link while a packet toward the instance is in
  mid-flight, and count that packet as cut.

In these tests the scoreboard expects one ERROR for each fault, with the VC
in bits 1:0 of the detail and, for a data header, the header's src_nid in
bits 21:2. A cut packet and one closed by the restart must be delivered with
tuser set and time out at the sender. A packet whose head was left out or
whose header was corrupted must never be delivered and must time out, and so
must the packets that a dropped ack flit names. A packet that the fabric end
was receiving when it sent an INIT is counted as lost and must time out. At
the end of each test the port counters RX_PKT, RX_ACK, CRC_ERR, NID_ERR,
FRAMING, OVERRUN, TX_PKT, TX_ACK and TX_CTRL of every port of both instances
must equal what the fabric sent and took on that port.

==================  ===========================================================
Test                Stimulus and checks
==================  ===========================================================
rx_hdr_err          Header CRC and destination faults on packets of 0 to 4,096
                    bytes on the request and the response VC in both
                    directions, each between good packets of both VCs. Then
                    context 110 of B takes an exact, an ANY_SOURCE and an
                    ANY_TAG post, four messages eligible for them arrive with a
                    header fault, and three good messages must then be MATCHED
                    with the three cookies. Last, one ack flit with a CRC fault
                    and one with a dst_nid fault toward each instance. Every
                    faulted packet must time out undelivered, every good one
                    must be delivered and acked, HDR_CRC and DST_NID must be
                    raised 5 times each at A and 7 times each at B, and
                    ERR_COUNT must equal the ERROR events taken.
rx_framing          Twelve packets cut after 1, 2 or 40 flits on the request
                    and the response VC in both directions, each on a port
                    forced by the test and closed by a later head of its VC.
                    Eight packets of 2 and 65 flits sent without their head,
                    each followed by a good packet of that VC. A message cut
                    after its head must be MATCHED with the waiting post and
                    the next message of its key UNEXPECTED; a cut message with
                    no post is UNEXPECTED and a later post takes it with a
                    MATCH event; a message without its head reaches no
                    matching, so a later post is stored and the next message
                    MATCHED. Then ack flits without head and without tail
                    toward each instance, and a restart of the fabric end of
                    a port of B while a 4 KiB response is on it.
rx_close_limit      B holds stream 0 while nine packets for it are cut after ten
                    flits on one port, each closed by the next. Each packet is
                    sent only once the previous one was cut on that port,
                    because the fabric may reorder unordered packets. The ninth
                    close finds all eight synthetic tails of the port waiting,
                    so the next two heads of the VC must be dropped with
                    FRAMING and never delivered. Once the stream is released
                    and the first cut packet is taken, the ninth is closed
                    (FRAMING) and a further packet of the VC must be delivered
                    and acked.
credit_vc           The fabric gives random free space in every INIT, with one
                    port of A given no reserved credit and one no shared
                    credit, and 300 packets must be delivered and acked. Then
                    twelve fresh INITs with new values under 300 more packets.
                    Then A's links give 16 reserved credits per data VC, one
                    ack credit and no shared credit, and the returns of one VC
                    are held on all four ports for 4,700 cycles, for each VC
                    in turn, while A sends 40 requests and 30 responses and B
                    sends 40 packets 80 cycles apart. The held VC must stall
                    and the other VCs of A must not: with requests held every
                    response is delivered and every packet of B acked, with
                    responses held every request is delivered, with acks held
                    every request and response is delivered.
match_ctx_range     Contexts 7 and 255 of B are enabled with posts. POST,
                    CANCEL, CTX_ENABLE, CTX_DISABLE and RESUME_CTX for contexts
                    263, 0x8007, 0x1FF and 0xFFFF must raise POST_REJECTED,
                    CANCEL_MISS and ERROR CTX_STATE, and messages to them must
                    be NOT_MATCHED. A MSG of a response class gets status NONE
                    and takes no post, also with CLASS_VC inverted to 0x0F,
                    under which a class 6 MSG is MATCHED. The posts of contexts
                    7 and 255 must then match, and their counters, state and
                    next post sequence must equal the model's.
fabric_random       Random INIT values on every link, then twelve rounds. Each
                    round posts for the headers stored in the round before,
                    cancels the posts whose message was lost, misses one
                    cancel, and places 30 messages of keys that name one
                    message each, most behind an exact, ANY_SOURCE, ANY_TAG or
                    masked post. The messages are sent among 40 DATA packets
                    in both directions while the fabric applies faults to
                    4% of the packets toward A and 6% toward B and 3% of the
                    ack flits, and one link event is applied: a per-VC hold of
                    500 to 2,000 cycles, a fresh INIT with new values, or a
                    restart of a fabric end. Every fault kind must be applied
                    at least twice, and at least 100 messages MATCHED, 20
                    UNEXPECTED and 20 MATCH events must be seen.
ack_flit_detail     An ack flit with src_nid 0x5A5A5 and count 8, whose pairs 6
                    and 7 make bits 127:108 read 0x89AB7, arrives at each
                    instance on a random port once with the other instance's
                    NID as dst_nid and once with a wrong header CRC. Each must
                    raise one ERROR (DST_NID or HDR_CRC) with the port as
                    source, VC 2 and 0x5A5A5 in bits 21:2 of the detail, add
                    one to NID_ERR or CRC_ERR of the port and change neither
                    RX_ACK nor STALE_ACK. Then 40 packets both ways must be
                    delivered and acked.
==================  ===========================================================

The figures below are from ``make build/sim/top/<test>.<seed>.result`` on the
current design. The time is the processor time of the run on a shared machine.

==================  ====  ======  =====  ==========================================
Test                Seed  Result  Time   Log
==================  ====  ======  =====  ==========================================
rx_hdr_err          1     pass    12 s
rx_framing          1     pass    22 s   14 cut, 9 without head
rx_close_limit      1     pass    5 s    RX_PKT 10 and FRAMING 11 on the port
rx_close_limit      2     pass    5 s    RX_PKT 10 and FRAMING 11 on the port
credit_vc           1     pass    18 s   35 of 40 requests waiting with the request
                                         VC held, none of 30 responses delivered
                                         with the response VC held, 4 of 40 packets
                                         of B acked with the ack VC held
match_ctx_range     1     pass    3 s
fabric_random       1     pass    18 s   17 CRC, 19 DST_NID, 8 cut, 9 without
                                         head, 12 ack flit faults, 298 MATCHED,
                                         59 UNEXPECTED
fabric_random       2     pass    15 s   22 CRC, 20 DST_NID, 15 cut, 10 without
                                         head, 12 ack flit faults, 285 MATCHED,
                                         62 UNEXPECTED
==================  ====  ======  =====  ==========================================

Each check was also seen to fail on a wrong expectation, with a temporary
edit of the testbench that was then taken back: ``credit_vc`` failed with
reserved credit overruns when the fabric allowed one credit fewer than it
gave, ``rx_hdr_err`` failed when the expected VC of each ERROR detail was
inverted, and ``rx_framing`` failed when the expected FRAMING count of each
port was one higher. ``match_ctx_range`` failed with ``+lose_event=9``, which
hides a CANCEL_MISS.

Races and done events
---------------------

The tests below run the adapter with races allowed (Reference model and
scoreboard) and take every event at B in the cycle it is offered. Messages
travel from A on one ordered class per context.

==================  ===========================================================
Test                Stimulus and checks
==================  ===========================================================
match_race          Contexts 160 to 191 of B, enabled with random first post
                    sequences. Ten rounds, each with 16 contexts drawn at
                    random and a fresh key for each. A post the message will
                    be eligible for (exact, ANY_SOURCE, ANY_TAG, masked, or
                    masked with ANY_SOURCE) is placed among up to two
                    ineligible posts of the same kinds, half the time with a
                    younger eligible post of any kind. The message is then
                    sent, and 0 to 80 cycles after its header leaves A a
                    CANCEL of the eligible post is presented (60%) or, with
                    no eligible post placed, a POST eligible for it. A post
                    and a message of the key follow, and every post and
                    stored header left is cancelled or taken. Cancels taken
                    after the message and before it, and posts taken before
                    and after it, must each be seen at least three times,
                    and every racing post kind once. At the end the nine
                    counters, CTX_STATE and CTX_NEXT_SEQ of the 32 contexts
                    and STORE_STATUS must equal the model's.
done_order          Contexts 120 to 135 of B, four for each case, with both
                    ejection streams of B held while their results wait: a
                    chain of 16 stored headers cut by the seventeenth message
                    (two HANDED_OFF behind it), a chain of 16 posts cut by the
                    seventeenth post, CTX_DISABLE, and RESUME_CTX of a context
                    cut earlier with five HANDED_OFF results waiting. The
                    first three have four MATCHED (exact, ANY_SOURCE and
                    masked posts) and 6 or 16 UNEXPECTED results waiting.
                    For 40,000 cycles after the commands, over four times as
                    long as the eight purges take here, each cut must have
                    raised HANDOFF, and no HANDOFF_DONE, DISABLE_DONE or
                    RESUME_DONE may be taken. Once the streams are released
                    (50% tready), each done event must be taken after the
                    last beat of every result of its context that it waits
                    for. The contexts are then resumed or enabled again.
                    Messages for the keys of the purged posts must be stored,
                    posts must take the stored headers, and a post and
                    message of a new key in each context must match. The
                    counters, states and STORE_STATUS are compared with the
                    model as in ``match_race``.
==================  ===========================================================

The figures below are from ``make build/sim/top/<test>.<seed>.result`` on the
current design. The time is the processor time of the run on a shared machine.
For ``match_race`` the log gives the cancels taken after and before their
message, the posts taken before and after it, and how many messages the
scoreboard placed ahead of every command they could race. For ``done_order``
it gives the cycles from the last result each done event waits for to the
event.

==========  ====  ======  =====  ==============================================
Test        Seed  Result  Time   Log
==========  ====  ======  =====  ==============================================
match_race  1     pass    11 s   cancels 59 after and 42 before, posts 31
                                 before and 28 after, 15 placed ahead
match_race  2     pass    10 s   cancels 48 after and 38 before, posts 29
                                 before and 45 after, 17 placed ahead
done_order  1     pass    14 s   HANDOFF_DONE 603 to 765, DISABLE_DONE 638 to
                                 768, RESUME_DONE 779 to 818 cycles
done_order  2     pass    14 s   HANDOFF_DONE 647 to 810, DISABLE_DONE 696 to
                                 817, RESUME_DONE 820 to 859 cycles
==========  ====  ======  =====  ==============================================

Seeds 3 to 5 of both tests passed as well. Each check was also seen to fail on
a wrong expectation, with a temporary edit of a copy of the testbench.
``match_race`` (seed 1) failed with wrong statuses and the faults that follow
from them when the scoreboard placed every message after all the commands it
could race (181 failures), and when it placed every message ahead of them
(415 failures). ``done_order`` (seed 1) failed for all 16 contexts when the
streams were released as the commands were presented, since every done event
was then taken within the 40,000 cycles (RESUME_DONE within 9,107 cycles of the
first command). It failed for all 16 again when each done event was required
1,000 cycles after the last result it waits for.

Class map changes
-----------------

The tests below cover the Class map changes section of the specification:
CLASS_VC writes that apply and writes that are refused, CLASS_BUSY,
ORD_COUNT0..7 and ERROR CLASS_VC_BUSY. Beyond the checks the tests state, the
scoreboard follows each write through the class map model (Reference model and
scoreboard), checks every packet against the maps that may have been in
effect at its select and every read of the three registers, and checks the
order of every ordered flow across the change.

==================  ===========================================================
Test                Stimulus and checks
==================  ===========================================================
classvc_apply       20 ordered packets of class 2 from A to B are drained, and
                    CLASS_BUSY and ORD_COUNT2 of A must read zero. CLASS_VC of
                    A is written 0xD4 (class 2 to the response VC, class 5 to
                    the request VC) while B keeps 0xF0, and it must read 0xD4
                    with no event. Class 2 packets of A, ordered and unordered
                    DATA and eight MSGs whose keys match eight posts of B,
                    must leave on the response VC, and the MSGs must be
                    delivered with status NONE. Class 5 packets of A must
                    leave on the request VC and their MSGs must match, and
                    class 2 packets of B must stay on the request VC. Eight
                    class 0 MSGs with the keys of the class 2 ones must then
                    take the eight posts.
classvc_refuse      Twelve ordered class 1 packets of A reach C, whose acks
                    take 12,000 cycles. ORD_COUNT1 must read 12 and CLASS_BUSY
                    0x02. A write of 0xB2 (class 1 to the response VC, class 6
                    to the request VC) must raise one CLASS_VC_BUSY with mask
                    0x02, source 14 and cookie zero, CLASS_VC must read 0xB0,
                    and ORD_COUNT1 and CLASS_BUSY bit 1 must still read
                    non-zero. 24 more class 1 packets to C and B must stay on
                    the request VC, 16 class 6 packets must take the request
                    VC, and every packet must be delivered in order and acked.
classvc_v1          Row V1 of the design review. B holds low the tready of the
                    stream that class 3 of A lands on, and one ordered class 3
                    packet P1 of A (1,024 bytes) reaches B and waits there.
                    ORD_COUNT3 must read 1. A write of 0xF8 must be refused
                    with mask 0x08, and CLASS_VC must read 0xF0 and CLASS_BUSY
                    0x08. While P1 waits, responses and requests of A for the
                    other stream of B, packets of B to A, and class 3 and 7
                    packets of A to C (ordered and unordered) must be acked
                    within 8,000 cycles, with class 3 on the request VC, and
                    P1 must not be delivered. Once the stream is released, P1
                    must be delivered and acked, ORD_COUNT3 must read zero,
                    the write repeated must apply (0xF8), and twelve ordered
                    class 3 packets to B and C must then leave on the response
                    VC.
classvc_sequence    Random traffic of every class from A to B and C and from B
                    to A, half of it ordered. In eight rounds class 2 or class
                    4 of A is moved to the other VC as software would do it.
                    Ordered injection of the class stops while its unordered
                    packets go on. In the first four rounds CLASS_VC is
                    written at once, and when the write is refused (CLASS_VC
                    unchanged), the test waits until the host holds no ordered
                    packet of the class, then polls CLASS_BUSY until the class
                    is idle (rounds 0, 1, 4 and 5) or waits for the ACK events
                    of every ordered packet of the class (the other rounds),
                    writes again and must read the write applied. Ordered
                    injection of the class then resumes. Every packet of the
                    class accepted after an applied write and before the next
                    round of the class must leave on the new VC, at least one
                    write must be refused, each refused write must raise one
                    CLASS_VC_BUSY, and every packet must be delivered in order
                    and acked.
classvc_ord_count   TIMEOUT 16 ticks. Six ordered class 5 packets of A to C,
                    300 cycles apart, acked by C one pair per ack flit 2,000
                    cycles after delivery, then six to B. The third ack flit
                    of the first batch and the second of the second batch
                    carry a header CRC fault, so those two packets time out,
                    and a packet of the flow to C offered after the first
                    timeout must drop FROZEN_DROP. After every ACK, TIMEOUT and
                    drop event, ORD_COUNT5 is read and must equal the model's
                    count, with the model's bounds equal for the cycles of the
                    read. At the end ORD_COUNT5 and CLASS_BUSY must read zero.
classvc_random      Traffic of every class on both streams of A and B, half
                    of it ordered, from A to B and C and from B to A. 60
                    CLASS_VC writes of random values at A or B, 20 to 1,200
                    cycles apart, half of them read back at once. The
                    scoreboard decides each bit from its counts, leaves the
                    others undecided until a read back or an event settles
                    them, and checks every packet and flow as above. At least
                    one write must be refused, one applied at each instance,
                    and every packet must be delivered in order and acked.
                    Every third write is followed by a read of CLASS_BUSY and
                    every third by a read of a random ORD_COUNT, checked
                    against the model's bounds.
classvc_full_count  4,100 one-flit ordered packets of class 6 from A to the
                    fifteen uniform nodes, whose acks take 30,000 cycles. Once
                    4,096 headers have left, ID_STATUS must read zero,
                    ORD_COUNT6 4,096 and CLASS_BUSY 0x40, and a write of 0xB0
                    must be refused with mask 0x40 (a 12-bit count would read
                    zero and let it apply). Once every packet is acked,
                    ORD_COUNT6 must read zero and the write repeated must
                    apply.
classvc_reset       CLASS_VC of A is written 0xF4 at rest, and ten ordered
                    class 2 packets of A reach C on the response VC, whose
                    acks take 20,000 cycles (ORD_COUNT2 must read 10). A is
                    reset and configured with a quiet time of 40 ticks, so the
                    acks of C arrive within it. CLASS_VC must then read 0xF0,
                    CLASS_BUSY and ORD_COUNT2 zero, and class 2 packets sent
                    after the quiet time must leave on the request VC and be
                    acked.
==================  ===========================================================

The results below are from ``make build/sim/top/<test>.<seed>.result``, with
the processor time of the run on the shared machine. The log of each test
gives the CLASS_VC written and read back with its cycle, the model's bounds at
each ORD_COUNT read of ``classvc_ord_count``, and a line per instance with the
CLASS_VC writes, the bits the model left undecided and the CLASS_VC_BUSY
events.

==================  ====  ======  ====  =======================================
Test                Seed  Result  Time  Log
==================  ====  ======  ====  =======================================
classvc_apply       1     pass    2 s   120 packets, 0xD4 read back, 0
                                        CLASS_VC_BUSY
classvc_refuse      1     pass    3 s   52 packets, 0xB2 read back as 0xB0, 1
                                        CLASS_VC_BUSY (mask 0x02)
classvc_v1          1     pass    3 s   53 packets, 0xF8 refused (0xF0) with P1
                                        held, applied after its ack
classvc_v1          2     pass    3 s   53 packets, 0xF8 refused (0xF0) with P1
                                        held, applied after its ack
classvc_sequence    1     pass    8 s   2,216 packets, 2 of the 4 first writes
                                        refused, 10 writes
classvc_sequence    2     pass    8 s   2,467 packets, 4 of the 4 first writes
                                        refused, 12 writes
classvc_ord_count   1     pass    6 s   13 reads, 13 equal to the model with
                                        its bounds equal, 2 timeouts and one
                                        FROZEN_DROP
classvc_random      1     pass    11 s  5,208 packets, 60 writes (24 read
                                        back), 56 CLASS_VC_BUSY, 10 bits
                                        undecided at the write
classvc_random      2     pass    10 s  4,890 packets, 60 writes (35 read
                                        back), 59 CLASS_VC_BUSY, 13 bits
                                        undecided at the write
classvc_random      3     pass    11 s  4,552 packets, 60 writes (26 read
                                        back), 56 CLASS_VC_BUSY, 4 bits
                                        undecided at the write
classvc_full_count  1     pass    14 s  ORD_COUNT6 4,096 with ID_STATUS zero,
                                        write refused with mask 0x40, 4,100
                                        packets acked
classvc_reset       1     pass    13 s  30 packets, map, CLASS_BUSY and
                                        ORD_COUNT2 at reset values after the
                                        reset, 20 packets sent after it acked
==================  ====  ======  ====  =======================================

The other 115 top-level lines of the test list were run on the same design
with the class map model in the scoreboard, and all passed but
``mask_overflow``, which is listed as known failing for its match rate.

Each check of the class map was also seen to fail, in a copy of the testbench
with one rule of the model changed, at seed 1 and on an earlier version of the
class map design. With every changing bit taken as applied, ``classvc_v1`` and
``classvc_refuse`` failed on the CLASS_VC read back, on the CLASS_VC_BUSY
event and on the VC of the packets sent after the write. With the counted
packets one higher, ``classvc_ord_count`` failed on every ORD_COUNT read and
``classvc_apply`` on the CLASS_BUSY reads. With MSGs on the response VC
expected to match, ``classvc_apply`` failed on the status of the eight moved
MSGs. With every changing bit left undecided, the first five tests of the
table passed, each write then settled by its read back or its event.

Egress and port choice
----------------------

The tests below cover the egress side of the Fabric link section, the cost
terms of Port choice and the ack record queue. For them the fabric model can
also hold the egress of a port (``i_tx_ready`` low) while its fabric end still
sends toward the instance. A held port sends no control flit either, so the
credit returns of its ingress wait with it. The model can route unordered
packets and ack flits toward an instance only to ports whose link is up, and
it counts the ack flits that arrive while a data packet of the same link is
open.

==================  ===========================================================
Test                Stimulus and checks
==================  ===========================================================
adapt_cost          ADAPT_WEIGHT gives the hint a weight of 15. The fabric
                    sends hint 255 on one port of A at a time, and 24
                    unordered packets of up to 1 KiB, one every 40 cycles,
                    must avoid that port and use each of the other three.
                    With ports 0 and 1 enabled and hints 10 and 200, 12
                    packets must all take the port with hint 10, both ways
                    round. Then WQ is 8 and the hints are zero. A 2 KiB packet
                    waits on port 0, which the fabric holds, and 12 packets
                    offered with ports 0 and 1 enabled must all take port 1.
                    The held packet must leave on port 0 once it is released.
egress_down_queued  TIMEOUT is 4. A keeps only port 1 in PORT_ENABLE, and the
                    fabric holds it while eight 1 KiB packets of both VCs are
                    queued there and 16 header-only packets of B are delivered
                    at A, so that A's ack records wait on port 1 too. None may
                    leave or be acked. The link of port 1 then goes down. With
                    only port 2 enabled and its line at a tenth of the rate, a
                    4 KiB request loses its link after 20 flits, with two
                    512-byte requests of the same stream queued behind it.
                    The ten queued packets must time out unsent, the cut one
                    must time out undelivered, DISCARD must rise by 8 on port
                    1, by 3 on port 2 and by 0 on the others, TX_PKT of port 1
                    must not change, and every packet of B must be acked or
                    timed out, at least one of them for a lost ack record.
                    After both links come up, 120 packets in both directions
                    must be delivered and acked, on every port of A.
ack_room            The fabric holds ports 0 to 2 of B while 600 packets of up
                    to 64 bytes reach B on port 3. Ack flits must leave on port
                    3 during the hold, and at most 288 of the packets delivered
                    1,000 cycles before its end may be unacked (12 ack flits of
                    8 pairs on each held port). The held ports are then taken
                    out of PORT_ENABLE and let go, and each may send at most 12
                    ack flits, its 8 records and the 4 flits of its output
                    path. Then all four ports of B are held for 3,000 cycles
                    while 100 packets arrive, and every packet must be acked
                    after the release. Last, B keeps only port 0 in
                    PORT_ENABLE and has 48 requests of 4 KiB queued for A
                    while 200 short packets of A arrive. Because ack flits go
                    ahead of data, at least half of B's ack flits on port 0
                    must arrive inside an open request rather than between
                    two, and every packet must be delivered and acked.
==================  ===========================================================

The figures below are from ``make build/sim/top/<test>.<seed>.result`` on the
current design, with the processor time of each run on a shared machine.

==================  ====  ======  =====  ==========================================
Test                Seed  Result  Time   Log
==================  ====  ======  =====  ==========================================
adapt_cost          1     pass    3 s    hinted port took no packet, the other
                                         three 7 to 9 each; hint 10 took 12 of
                                         12 both ways round; port 1 took 12 of
                                         12 beside the held port
adapt_cost          2     pass    3 s    the same, 6 to 11 per port
egress_down_queued  1     pass    5 s    DISCARD 8 and 3, the 16 packets of B
                                         timed out
egress_down_queued  2     pass    5 s    the same
ack_room            1     pass    4 s    288 pairs unacked during the hold, 12
                                         ack flits from each held port, 24 of
                                         26 ack flits inside a request
ack_room            2     pass    5 s    285 pairs unacked, 12 ack flits each,
                                         26 of 26 inside a request
==================  ====  ======  =====  ==========================================

With one expected value of each test changed in a copy of the testbench (the
hinted port expected to take one packet, DISCARD of the queued port expected
one higher, at most 11 ack flits allowed from a held port), adapt_cost,
egress_down_queued and ack_room failed at seed 1, as they should.

Performance figures
-------------------

The figures are measured by their tests under ``make test`` and printed in the
log. A figure that misses its target fails the test. Latencies count cycles
between the rising edges at which the two transfers take place.

==================  ===========================================================
Figure              Measurement
==================  ===========================================================
injection latency   ``lat_inject``. The ports of A take a flit every cycle.
                    Eight single packets of 256 bytes on idle ports, alternately
                    unordered and ordered (each ordered one on a flow with
                    nothing outstanding). From the first beat accepted on the
                    host stream to the header flit taken on the port. The worst
                    is compared with 14 cycles unordered and 16 ordered.
ejection latency    ``lat_eject``. Eight DATA packets of 0 to 448 bytes, tready
                    held high at B. From the header flit presented at B's
                    ingress to the header beat taken by the host. The worst is
                    compared with 10 cycles.
matched latency     ``lat_match_short`` and ``lat_match_long``. B enables
                    context 21 and posts, through the receive command channel,
                    exact receives on one chain of the exact index: 1 (short)
                    or 15 (long) older posts that the message does not match,
                    whose tags differ from the message's in bits b and b + 11
                    together so that the fold gives the same bin, then the
                    matching post. Eight times, one matching post is added, B
                    must read 8,190 or 8,176 free posted entries in
                    STORE_STATUS, and one message of 0 to 448 bytes is sent
                    from A with tready held high at B. From the header flit
                    presented at B's ingress to the header beat taken by the
                    host. The header beat must carry MATCHED and the cookie of
                    the matching post, and no HANDOFF may be raised. The worst
                    is compared with 16 cycles (2 entries) and 36 cycles (16
                    entries).
adaptive injection  ``adaptive``. Both streams of A offer back to back, one flit
                    per cycle each (588.8 Gb/s), unordered DATA packets with
                    payloads of 64 to 4,096 bytes uniform in 64-byte steps
                    (2 to 65 flits) and classes 0 to 3 uniform. Each
                    packet's destination is drawn uniformly over B and the 16
                    remote nodes. ADAPT_WEIGHT keeps its reset value 0x201.
                    Credits return after 345 cycles (600 ns), and port 1 of A
                    gets its returns at a quarter of the line rate (with
                    ``+full_returns`` every port returns at full rate, for
                    comparison). After 5,000 cycles of warm-up, the flits
                    delivered over 20,000 cycles at every destination
                    (beats ejected at B and flits taken by the nodes, headers
                    included) are added and divided by the 40,000 offered.
                    The target is 0.95. Packets in flight at the two edges of
                    the window can take the figure slightly above 1. The log
                    gives the count of each destination, the flits each port
                    of A sent and its share, the cycles each port was ready
                    but idle with and without request credits, and the cycles
                    each stream of A held tready low. Every destination must
                    receive flits in the window, and every packet must be
                    delivered and acked.
ejection rate       ``eject_rate``. The stimulus of ``adaptive`` with every
                    packet sent to B, whose two ejection streams have exactly
                    the offered capacity, so the figure shows how well B
                    keeps its streams busy and how evenly the source hash
                    divides the classes between them. The beats ejected at B in
                    the window, headers included, divided by the 40,000
                    offered, and the cycles each ejection stream of B was idle
                    with tready high are printed, with the statistics of
                    ``adaptive`` and the send slots of the fabric toward B that
                    found no credit. The figure has no target. Every packet must
                    be delivered and acked.
dispatch rate       ``dispatch_rate``. Every fabric link runs at one flit per
                    cycle. Both streams of A offer back to back one-beat DATA
                    packets of 64 bytes (two flits on the link), all classes,
                    half to B and half to the third node, so that B's ejection
                    is not the limit. The fabric delays each packet and each
                    ack by 1,100 cycles, about a 4 µs round trip. After 3,000
                    cycles of warm-up, the first beats accepted in 6,000 cycles
                    are counted, and so are the headers that leave the ports
                    of A in the same cycles. The target is one per cycle: at
                    least 5,998 first beats and 5,996 headers (the margin is
                    the pipeline at the window edges), and ID_STATUS, polled
                    throughout, must never read zero.
masked latency      ``mask_lat``. B enables context 82 and stores two headers
                    that no post below takes, then posts a masked ANY_SOURCE
                    receive (mask 0xFF) that no message matches. Eight times,
                    one masked ANY_SOURCE post is added (it walks the age
                    list of 2 and is stored, so the both-wildcards chain
                    holds 2), STORE_STATUS must read 8,190 free posted and
                    unexpected entries, and one message of 0 to 448 bytes
                    that only the new post matches is sent from A, as in
                    ``lat_match_short``. The worst is compared with 16 cycles.
masked match rate   ``mask_rate``. B enables contexts 128 to 191, whose
                    both-wildcards bins differ, and stores one header in each.
                    Four rounds: each context gets two masked ANY_SOURCE posts
                    (mask 0xFF, disjoint tags), which walk the age list of 1
                    and are stored, so each chain holds 2, and then A sends
                    128 header-only messages on classes 0 to 3, each eligible
                    for one post only, in one burst with fixed fabric delays
                    of 40 cycles. The rate is the decisions between the first
                    and the last header beat at B, divided by the cycles of
                    that span in which some message had reached B's ingress
                    and was not yet ejected. The lowest round is compared
                    with 0.25 (one decision per 4 cycles).
overflowed index    ``mask_overflow``. 2,200 masked posts (mask 0xFF, without
                    ANY_SOURCE) over contexts 128 to 191, with ranks drawn so
                    that no ANY_TAG bin holds more than 2, so the ANY_TAG
                    index holds more posts than it has bins. STORE_STATUS must
                    read 5,992 free posted entries. Then the latency of eight
                    single messages as in ``mask_lat`` and the rate of four
                    bursts of 128 messages as in ``mask_rate``, each message
                    eligible for one post only, are compared with 16 cycles
                    and 0.25.
==================  ===========================================================

The top-level latency and rate figures below were measured on the current
RTL, each by its test alone with seed 1 as ``make test`` runs it (``make
<build>/sim/top/<test>.1.result``, built with ``make -j2`` under ``nice``),
on a machine shared with a full-design synthesis and layouts. Every test
passed.

=====================  ==============  ======================================  ==================
Figure                 Target          Measured                                Test
=====================  ==============  ======================================  ==================
injection latency,     14 cycles       12 cycles                               ``lat_inject``
unordered
injection latency,     16 cycles       12 cycles                               ``lat_inject``
ordered
ejection latency       10 cycles       6 cycles                                ``lat_eject``
matched latency,       16 cycles       16 cycles (13 to 16 over the eight      ``lat_match_short``
chain of 2                             messages)
matched latency,       36 cycles       30 cycles (27 to 30)                    ``lat_match_long``
chain of 16
adaptive injection     0.95            1.0003 (100.0%), 40,011 flits of        ``adaptive``
                                       40,000 offered, ports of A at 30.4,
                                       8.5, 30.4 and 30.7% of flits
ejection rate          none            0.9715 (97.2%), 38,861 flits of         ``eject_rate``
                                       40,000, B's streams idle 550 and 578
                                       cycles with tready high
dispatch rate          1 per cycle     6,000 packets in 6,000 cycles, 5,998    ``dispatch_rate``
                                       headers sent, at least 1,855 free IDs
=====================  ==============  ======================================  ==================

Ejection stream rate
~~~~~~~~~~~~~~~~~~~~

The tests below measure the ejection stream target of the Performance targets
section of the interface specification, together with the rule of its
Ejection format section that packets follow back to back while their flits
are present. A monitor of the receiving instance follows every data flit at
its ports and every beat on its two ejection streams. It counts a miss in
every cycle in which tready of a stream is high, the stream has no valid
beat, and a packet for that stream waits. A packet waits once its last flit
has been at the port for 10 cycles (the ejection latency target) and the
packet ahead of it from the same port, VC and stream has left. A message on
the request VC waits from 16 cycles after its last flit (the matched latency
at chains of 2), plus 4 cycles (the match rate) for every message that
arrived before it and had not started. A started packet waits for its next
beat from 10 cycles after that flit arrived. Messages of a context that the
test marks as slow never count as waiting. Any miss fails the test.

Packets go from A to B (from B to A in ``eject_acks``) with classes 0 to 7
uniform, so both streams carry requests and responses. Responses are DATA
packets. Of the requests, a set share are messages to context 80 of the
receiver (81 in ``eject_acks``), and half of those take one of 96 posted keys
while any is left (MATCHED), while the others are stored (UNEXPECTED). The
rest are DATA. The
links run at one flit per cycle. A one-beat packet has no payload (len 0),
and a two-beat packet carries 1 to 64 bytes.

In a drain test the receiver holds both streams low while the packets
arrive, 150 flits for each port used, sent in rounds of 16 packets with the
fabric's choice of port set for each round. Once every packet is complete at
the receiver and the MSG counter of the context has counted every message,
and 200 cycles later, every packet counts as waiting and tready of both
streams rises in one cycle. The figure is the beats taken on a stream per
cycle from the release to the last beat of its backlog. The target is 1, so
the window must hold no idle cycle.

=====================  ======================================================
Test                   Stimulus
=====================  ======================================================
eject_drain_one_port   One-beat packets on one port chosen by the seed, 40%
                       of the requests messages.
eject_drain_one_all    One-beat packets on the four ports in rotation.
eject_drain_two_port   Two-beat packets on one port.
eject_drain_two_all    Two-beat packets on the four ports in rotation.
eject_drain_pending    One-beat packets on ports 0 to 2. Contexts 60 to 67
                       each hold 15 exact posts on the chain of one key. Just
                       before the release, 96 one-beat messages of those
                       contexts arrive on port 3, each walking a chain of 15
                       posts it does not match, and they count as slow. At
                       least one of them must still be undelivered when both
                       backlogs have drained, and all must be delivered
                       UNEXPECTED.
eject_stream_one       tready held high at B. Both streams of A offer one-beat
                       packets back to back for 8,000 cycles after 1,000 of
                       warm-up, 12% of the requests messages, with a fabric
                       delay of 8 to 60 cycles. The messages count as slow,
                       because the ports do not show when a result is made
                       and the match rate target bounds how many messages
                       are decided, not their order. Each stream must take
                       more than a quarter beat per cycle, and every packet
                       must be delivered and acked.
eject_stream_two       As ``eject_stream_one`` with two-beat packets, which
                       offer B two flits per cycle, the capacity of its two
                       streams.
eject_acks             A holds its streams low while B sends two-beat packets
                       on the four ports in rotation, and A sends 1,200
                       one-beat packets to B and the remote nodes, which ack
                       each packet alone. The fabric holds every ack flit
                       toward A until all 1,200 pairs are held, and ID_STATUS
                       must then read 2,896. In one cycle A raises tready and
                       the fabric lets the acks go, spread evenly over the four
                       ports, while B sends 400 more two-beat packets. At
                       least 50 cycles of the drain window must bring an ack
                       flit on every port of A. Every packet of A must raise
                       its ACK event once (the scoreboard fails a second one),
                       ID_STATUS must read 4,096 and STALE_ACK zero at rest,
                       and every payload must match.
eject_tready           Two drains of two-beat packets on the four ports, each
                       released with a 16-cycle tready pattern per stream,
                       two different patterns drawn from 5555, 00FF, 1111,
                       B5C3, 7FFF and 8001 (hexadecimal, bit 0 first). The
                       window must hold a beat in every cycle with tready
                       high, and the ejection host checks that a stalled beat
                       holds its valid and data.
eject_drain_senders    120 one-flit DATA packets from remote nodes 1 to 8 in
                       turn, with random classes, forged by the fabric toward
                       B on one port chosen by the seed while B holds both
                       streams low. Once all are complete and 300 cycles
                       later, both streams are released. Each packet must be
                       delivered once on its stream with status NONE, and
                       acked once to its node after its delivery.
eject_drain_sixteen    As ``eject_drain_senders`` with the sixteen remote
                       nodes, the third node among them.
eject_drain_spread     As ``eject_drain_senders`` on the four ports in turn.
eject_drain_spread16   200 one-flit DATA packets from the sixteen remote
                       nodes, forged toward B in an order drawn from the
                       seed, with each node's packets on the four ports in
                       turn (50 on each port). B holds both streams low
                       until 300 cycles after the last arrival. No stream
                       may be idle with tready high while one of its packets
                       has been complete at B for 10 cycles, each stream
                       must take exactly its own packets, and each packet
                       must be delivered once on its stream with its header
                       unchanged and acked once to its node after its
                       delivery.
eject_drain_many       As ``eject_drain_spread16`` with 400 packets (100 on
                       each port) from 64 senders, the sixteen remote nodes
                       and 48 node IDs that no instance or node holds.
=====================  ======================================================

The figures below are from ``make test`` at the seeds given. A drain figure
is the beats per cycle of the drain window of stream 0 and stream 1. The
streaming tests give the beats per cycle each stream took in the window,
which has no target, because A offers less than the two streams can take
(one-beat packets) or exactly what they take (two-beat packets). Misses are
counted over the whole run.

=====================  ====  ================  ======  ======
Test                   Seed  Figure            Misses  Result
=====================  ====  ================  ======  ======
eject_drain_one_port   1     1.0000, 1.0000    0       pass
eject_drain_one_all    1     1.0000, 1.0000    0       pass
eject_drain_two_port   1     1.0000, 1.0000    0       pass
eject_drain_two_port   2     1.0000, 1.0000    0       pass
eject_drain_two_all    1     1.0000, 1.0000    0       pass
eject_drain_pending    1     1.0000, 1.0000    0       pass
eject_stream_one       1     0.4994, 0.5001    0       pass
eject_stream_two       1     0.9719, 1.0000    0       pass
eject_stream_two       2     0.9993, 0.9786    0       pass
eject_acks             1     1.0000, 1.0000    0       pass
eject_acks             2     1.0000, 1.0000    0       pass
eject_drain_senders    1     1.0000, 1.0000    0       pass
eject_drain_spread     1     1.0000, 1.0000    0       pass
eject_drain_sixteen    1     1.0000, 1.0000    0       pass
eject_drain_spread16   1     1.0000, 1.0000    0       pass
eject_drain_spread16   2     1.0000, 1.0000    0       pass
eject_drain_spread16   3     1.0000, 1.0000    0       pass
eject_drain_spread16   4     1.0000, 1.0000    0       pass
eject_drain_many       1     1.0000, 1.0000    0       pass
eject_drain_many       2     1.0000, 1.0000    0       pass
=====================  ====  ================  ======  ======

``eject_tready`` passed at seeds 1 to 4 with no miss. At seed 1 the patterns
were 00FF and 5555, then B5C3 and 5555, and at seed 2 00FF and 1111, then
B5C3 and 5555. The beats per cycle that its log gives for a window are the
share of cycles with tready high, not the target.

With more senders than the eight slots of the ack coalescer, nearly every
delivery in ``eject_drain_sixteen``, ``eject_drain_spread16`` and
``eject_drain_many`` flushes a record on a victim slot, so the two streams
flush up to two records per cycle. Two records also leave per cycle, on the
two ports that port choice offers for ack records, so no delivery waits
(brg_e2e: end-to-end tracking, Ack coalescing). B sent 80 ack flits for the
120 packets of ``eject_drain_sixteen``, 95 to 114 for the 200 of
``eject_drain_spread16`` and 349 and 352 for the 400 of ``eject_drain_many``.
The streams of ``eject_drain_spread16`` took 89 to 111 beats each and those
of ``eject_drain_many`` 195 to 205, each in as many cycles.

The monitor also fails a packet whose header beat is taken before the last
beat of the packet ahead of it from the same port, VC and stream.

Message queues
~~~~~~~~~~~~~~

The tests below fill the request queues of B with messages, so that the
ejection engines find a message behind nearly every queue head. A match result
may reach the engine before, in the same cycle as, or after its header reaches
the head of its queue. B enables contexts 90 to 93 and leaves context 94
disabled. Each message has a key of its own, and no other message has a key in
its bin of the exact index. Before a message is sent, B posts up to 15 receives
on that bin that the message does not match (their tags differ from the
message's in bits b and b + 11, so the fold gives the same bin), and for a
MATCHED message its own post after them. The number is drawn for each message,
so the time to its result varies with the chain it walks. Of the packets, 40%
are messages that take a post (MATCHED), 30% messages that are stored
(UNEXPECTED) and 10% messages to the disabled context (NOT_MATCHED). The other
20% have no result (status NONE). Half of those are DATA requests, which share
the request queues with the messages, and half are MSG packets of the response
classes. Half of all packets are ordered. They come from both streams of A, one
beat (len 0) or two beats (1 to 64 bytes), over links of one flit per cycle.

Each test sends three batches of 64 packets. During the first, tready of B is
held high and the messages arrive faster than the match rate, so their results
tend to come after their header is at its queue head. During the second, both
streams are held low until the MSG counters of the contexts have counted every
message and 200 more cycles have passed, so every result is present, and they
are then raised in one cycle. This drain must show a beat in every cycle.
Outside it the messages count as slow in the monitor of the ejection stream
tests, and any other packet that waits while its stream is idle with tready
high fails the test. During the third, tready is random (60%) and A sends in
bursts with random gaps, so results and queue heads meet in either order. The
ports do not show when a result arrives, so these cases are made by the
stimulus and are not observed.

At the end every packet must have been delivered once, without a framing error,
with MATCHED and the cookie of its own post, UNEXPECTED with a stamp that no
other message carries, NOT_MATCHED with a zero handle, or NONE with a zero
handle. The scoreboard checks payload, ordered flows and every result against
the reference as in every test. B then posts a receive for each stored message,
and each must raise a MATCH event with that message's stamp.

The rate tests repeat ``eject_drain_one_port`` and ``eject_drain_one_all`` with
every packet a one-beat message of classes 0 to 3 to context 80, half of them
taking one of the 96 posted keys while any is left. The figure of a stream is
the number of beats the scoreboard's packet records give for its backlog (one
per message) divided by the cycles from the release to its last beat. The
monitor must count the same beats, and the target is 1.

=====================  ======================================================
Test                   Stimulus
=====================  ======================================================
eject_msg_one_port     One-beat messages, all on one port drawn by the seed.
                       PORT_ENABLE of A holds only that port, and the fabric
                       takes every packet to it at B.
eject_msg_one_all      One-beat messages on the four ports. The fabric draws
                       the port of an unordered message, and an ordered one
                       keeps the port its flow is pinned to.
eject_msg_two_port     Two-beat messages on one port.
eject_msg_two_all      Two-beat messages on the four ports.
eject_msg_rate_port    A backlog of 150 one-beat messages on one port.
eject_msg_rate_all     150 one-beat messages on each of the four ports, in
                       rounds of 16.
=====================  ======================================================

The figures below are from ``make build/sim/top/<test>.<seed>.result`` on the
design with the result lookup for the successor of each request queue head. For
the ``eject_msg`` tests the figure is the drain of the held batch, and for the
rate tests the drain of the whole backlog, as beats per cycle of stream 0 and
stream 1. Misses are counted over the whole run.

=====================  ====  ================  ======  ======
Test                   Seed  Figure            Misses  Result
=====================  ====  ================  ======  ======
eject_msg_one_port     1     1.0000, 1.0000    0       pass
eject_msg_one_port     2     1.0000, 1.0000    0       pass
eject_msg_one_all      1     1.0000, 1.0000    0       pass
eject_msg_two_port     1     1.0000, 1.0000    0       pass
eject_msg_two_all      1     1.0000, 1.0000    0       pass
eject_msg_two_all      2     1.0000, 1.0000    0       pass
eject_msg_rate_port    1     1.0000, 1.0000    0       pass
eject_msg_rate_port    2     1.0000, 1.0000    0       pass
eject_msg_rate_all     1     1.0000, 1.0000    0       pass
=====================  ====  ================  ======  ======

The rate tests drained 71 and 79 beats (seed 1), 67 and 83 beats (seed 2) and
274 and 326 beats (four ports) in as many cycles. Each ``eject_msg`` run
delivered 192 packets, 71 to 76 of them MATCHED and 57 to 70 UNEXPECTED, with
912 to 1,127 non-matching posts on the bins of the messages.

Seed sweep
----------

``make test`` runs each random test at the one or two seeds of the test list.
The random tests below were also run at further seeds, each with ``make
<build>/sim/<testbench>/<test>.<seed>.result``: the unit tests at seeds 3 to 12
and the top-level tests at seeds 3 to 8. These runs are not part of CI.

=================  ============================================  =====  ==============
Testbench          Tests                                         Seeds  Result
=================  ============================================  =====  ==============
unit/lib           fifo_random, fifo_ram_random,                 3-12   pass
                   free_list_random, rr_arb_random
csr/unit           csr_ctx_random                                3-12   fail at 11,
                                                                        testbench
unit/host_tx       random, random_noncompliant,                  3-12   pass
                   random_backpressure, drop_alias, pin_table
unit/ingress       chaos, basic, reset, result_wait,             3-12   pass
                   result_hold
unit/egress        egress                                        3-12   pass
unit/match         random_exact, random_wild, mask_random,       3-12   pass
                   hazard_exact, chain_count, ctx_read,
                   purge_lock
unit/e2e           ord_hazard, ord_alias, ord_flag_word,         3-12   pass
                   ord_count_word, ord_reset_traffic,
                   ord_timeout_keep, e2e_full_rate,
                   e2e_ack_timeout_race, e2e_stale_gen,
                   e2e_coal_race, e2e_coal_dual, e2e_coalesce,
                   e2e_id_exhaust, e2e_quiet
unit/match_smoke   smoke, stress, commands, handoff, fill,       3-12   fail at 8 of
                   purge, purge_race, late_lock, reset                  purge,
                                                                        testbench
top                fabric_random                                 3-8    fail at 4-8,
                                                                        testbench
top                credit_vc                                     3-8    fail at 5 and
                                                                        6, testbench
top                cfg_traffic                                   3-8    fail at 5 and
                                                                        6, testbench
top                data_random, mask_random, timeout_race,       3-8    pass
                   resume_race, ord_word, ordered,
                   ordered_burst, egress_room_edge, ack_burst,
                   soak_mixed, soak_link, soak_backpressure,
                   msoak_mixed, msoak_handoff, id_churn
top                rx_hdr_err, rx_framing, rx_close_limit,       3-8    pass
                   soak_rsp_behind, ack_forged, alias_timeout,
                   link_down, reset_traffic, reset_channels,
                   ctx_counters, eject_acks, eject_stream_two,
                   eject_drain_two_port, eject_msg_one_port,
                   eject_msg_two_all, eject_msg_rate_port,
                   purge_traffic, msoak_full
=================  ============================================  =====  ==============

Every failure was a fault of the testbench, and no design fault was found.

* The fabric model dropped, without telling the scoreboard, the data and ack
  flits that an instance sends between a fresh INIT or restart of the fabric
  end and the moment the instance applies it. Such flits are allowed (brg_egress:
  fabric egress port, INIT and peer restart), so the packets they carry or ack
  timed out where the scoreboard expected them acked. The fabric now checks a
  dropped head or ack flit as sent and expects the packet, or the packets its
  pairs name, to time out, and the log gives each with its distance from the
  fabric's INIT. In the runs after the change they arrived up to 6 cycles
  after that INIT, or before it had left.
* ``cfg_traffic`` required an ERROR interrupt cause at both instances, but
  whether an instance drops a packet PIN_DOWN_DROP depends on its random
  PORT_ENABLE values, and at seeds 5 and 6 one instance dropped none. An
  instance without an ERROR event now sends one packet with a bad opcode
  before the interrupt checks.
* ``csr_ctx_random`` requires more than five CLEAR writes that meet an
  increment of their context, and seed 11 had five. Clears of the hot
  contexts are now added until six have met one.
* ``unit/match_smoke purge`` expected exactly one hand-off per round, that of
  the context with the overlong posted chain. At seed 8 two more contexts
  handed off, when headers of contexts 107 and 111, whose keys fold to one
  ANY_SOURCE bin, would have made that unexpected chain longer than 16.
  This was found with the test's ``+trace`` output replayed against the chain
  rules of the Matching section of the interface specification, which
  predicted exactly the seven HANDOFF events seen. The test now accepts a
  chain hand-off of any other context, once, with its HANDOFF_DONE.

After these changes, ``fabric_random``, ``credit_vc`` and ``cfg_traffic``
passed at seeds 1 to 8, and ``csr_ctx_random`` and ``purge`` at seeds 1 to
12, as did the other ``unit/match_smoke`` tests at seeds 1 and 2. The last
group of top-level tests in the table ran with the changed testbench, and
``rx_hdr_err``, ``rx_framing`` and ``rx_close_limit``, whose fabric records
losses as well, also passed at the seeds of the test list. The other tests ran
with the testbench as it was before, and the changes do not reach them.
``resume_race`` (seeds 1 and 2) and ``cfg_traffic`` (seed 2), which were
listed as known failing for a lost RESUME_FLOW, passed with the dispatch
change that keeps a resume taken after a flow lookup, and are no longer listed.

Formal proofs
-------------

``make formal`` runs the SymbiYosys proofs in ``formal``, one folder per proof.
Each folder holds a wrapper that instantiates the unit with the parameters of
the formal configuration, a harness that drives the wrapper and models what
surrounds the unit, and the ``.sby`` file. Yosys reads the RTL and the wrapper
with ``read_slang --ignore-assertions``, because the frontend takes no
concurrent assertion with an implication or a delay, and then reads the
harness, whose properties are immediate assertions, on its own. The harness
therefore sees only the ports of the wrapper. These are the unit's ports,
except that the ingress wrapper also brings out the buffer's queue, link, slot
pool and output queue state by hierarchical reference for the invariants of
the induction proof. Reset is applied in the first cycle and RAM contents and
unreset registers start from any value.

``make -j2 formal`` runs the proofs two at a time, each with a time limit of
600 seconds (``FORMAL_TIMEOUT``), and prints one line per proof with its name,
engine, depth (or ``unbounded``), result and seconds. It fails unless every
proof reports PASS. A proof without a folder is reported MISSING, and a
counterexample, an error or the time limit fails it as well. The work folders
and logs are in ``build/formal``. ``make formal_long`` runs the proofs that
are too long for CI in the same way, with a time limit of 1,800 seconds
(``FORMAL_LONG_TIMEOUT``). CI does not run it.

The ``ingress_induction`` and ``ingress_induction_large`` proofs are
unbounded. They run in ``prove`` mode, which checks the assertions from reset
over the induction length and then proves the induction step, that from any
state in which every assertion holds they hold one cycle later. The harness
assertions are sampled at the clock edge and report the state of the cycle
before, so an induction length of 2 is an induction over one cycle. A failed
induction step is reported as UNKNOWN and fails the proof like a
counterexample. The other proofs are bounded.

=======================  =====================  ==========================================  ==============  =========
Proof                    Unit and size          Properties                                  Engine, depth   Result
=======================  =====================  ==========================================  ==============  =========
order                    ``brg_ord_tbl``,       Packets of one flow are delivered in        smtbmc          pass, 37 s
                         64 flows               injection order; a flow takes a new port    bitwuzla, 75
                                                only at count zero and without a kept pin;
                                                every lookup result of the tracked flow
                                                gives the count, pin, frozen and kept
                                                state as of the events of its request
                                                cycle
credit                   ``brg_ingress``,       Per pool, the harness sender's counter      smtbmc          pass, 856 s
                         8 flits, 2 reserved    plus the returns on their way to it equals  bitwuzla, 26    (below)
                         per VC                 the sender's credit view rebuilt at the
                                                ingress ports; that view plus the pending
                                                returns never exceeds the pool, never goes
                                                negative, and fills the pool once the link
                                                and buffer are idle; no flit overruns its
                                                pool; an INIT never advertises more than
                                                the pool
ingress                  ``brg_ingress_buf``,   Every flit written leaves once, in order,   smtbmc          pass, 501 s
                         8 slots, 8 synthetic   by the read that reaches it and with its    bitwuzla, 11    (below)
                         tails, 4 ack records   descriptor; every real flit returns one
                                                credit of its pool and VC within two
                                                cycles and a synthetic tail none; every
                                                ack record leaves once, in order, when
                                                brg_e2e takes it, and returns one credit
                                                of its pool in the next cycle; queue
                                                heads follow the flit counts
ingress_induction        ``brg_ingress_buf``,   As for ingress, and the invariants that     smtbmc          pass, 184 s
                         4 slots, 2 synthetic   make them inductive (below)                 bitwuzla,       (below)
                         tails, 4 ack records                                               unbounded
ingress_induction_large  ``brg_ingress_buf``,   As for ingress_induction, run by            smtbmc          pass, 815 s
                         8 slots, 2 synthetic   ``make formal_long``                        bitwuzla,       (below)
                         tails                                                              unbounded
match                    ``brg_match``,         A message takes the oldest eligible post    smtbmc          pass, 733 s
                         2 ports, 2 contexts,   of its context under the post's tag         bitwuzla, 40
                         4 posted and 4         ignore mask, and a post the oldest
                         unexpected entries,    eligible header, with wildcards, masks and
                         2 bins, chain limit 4  two contexts sharing every bin; a post
                         and age walk limit 2   that walks the age list takes one of its
                                                context's first two headers or none; each
                                                entry is taken once; results come in
                                                handshake order within 29 cycles, an
                                                unexpected one with the next arrival
                                                stamp, and the only events are the ones
                                                predicted
match_walk               ``brg_match``, as      As for match, with the stimulus narrowed    smtbmc          pass, 644 s
                         for match              so that it reaches a post whose age walk    bitwuzla, 47    (below)
                                                finds no eligible header among the first
                                                two of a longer list: the post hands the
                                                context off with reason 4 and is
                                                rejected
eject                    ``brg_eject``,         A complete packet at a queue head is        smtbmc          pass, 76 s
                         2 ports, packets of    delivered within 24 cycles while its        bitwuzla, 16
                         at most 2 flits        stream is ready; each packet is delivered
                                                once; reads only from queues with a flit;
                                                at most four responses start on a stream
                                                while a complete request waits
=======================  =====================  ==========================================  ==============  =========

The time of match was measured on its own with
``FORMAL_TIMEOUT=1800`` on a machine that was running other jobs, at a load of
about 20 on 8 cores. On that machine ``make formal`` stopped match at its time
limit of 300 seconds at step 34, and credit and ingress at theirs as well, so
the time of match at depth 40 on an idle machine has not been measured.
The credit, ingress and ingress_induction figures were taken with the ack
record queue on a machine shared with other jobs (a load of about 20 on 8
cores), so their clock times are several times those of an idle machine.
Credit passed in 856 seconds (340 seconds of processor time) and ingress in
501 seconds (252 seconds of processor time), both with the time limit raised
to 1,200 and 900 seconds, after each had timed out at the 300-second limit.
On the same machine at the same time, the unchanged proofs of the RTL before
the ack record queue took 1,031 seconds (430 seconds of processor time) for
credit and 290 seconds (205 seconds of processor time) for ingress.
Ingress_induction passed within the limit, in 184 seconds (96 seconds of
processor time).

The match_walk and ingress_induction_large results are from ``make -j2
formal_long`` on the RTL with the registered flit write of the ingress buffer
and the registered bin table and context count writes of the matching engine,
with one job per proof at normal priority, beside a full-design synthesis
and a layout, while the other jobs of the 8-core machine ran under ``nice``. Both passed within the target's limit of 1,800 seconds, match_walk in
644 seconds and ingress_induction_large in 815 seconds. Run earlier on the
same RTL under ``nice`` at a load average of 17 to 25, both had reached that
limit. Match_walk was then in step 40 of 47, before the hand-off at step 44,
and the induction step of ingress_induction_large had not returned after 29
minutes. With raised limits on that machine they passed in 1,856 seconds (931
seconds of processor time) and 3,363 seconds (1,577 seconds of processor
time).

The harnesses model the surroundings as follows.

order
    A dispatch model looks up a flow, takes the pinned port when the result
    is busy or any of two ports when it is free, drops the packet when the
    flow is frozen, and freezes it when its pinned port is down. The update
    follows one cycle after the result, and the model forwards its own
    updates of the two cycles that the result leaves out, as ``brg_host_tx``
    does. One flow, chosen freely and held for the run, is tracked. Each of
    its packets enters a two-entry queue of its port, and the queues deliver
    or lose their head packet at any time. Acks come only for delivered packets and timeouts for
    any outstanding one, and a resume with re-pin comes only while no packet
    of the tracked flow is in a queue, as the specification requires of
    software. The other flows get lookups, sends, decrements and resumes
    without constraint. The table needs at least 64 entries to elaborate, so
    the proof uses 64 flows instead of 8. Its init sweep takes 64 of the 75
    cycles, so the properties are checked over the 11 cycles of traffic after
    it, which cover the forwarding paths but not a count that wraps.

credit
    The proof covers the ingress alone. The pair with ``brg_egress`` adds the
    egress buffer, output queue and CRC stage, while the ingress alone takes
    97 seconds at 26 cycles and its 27th cycle alone took longer than that,
    so the pair would not fit the time limit at a useful depth. A harness
    sender keeps the egress counters by the Link protocol of the interface
    specification. It sets them from an INIT, answers with an INIT_ACK, sends
    data only after a control flit without INIT, spends a reserved credit
    first, adds returns, and clears everything while the link is down. The
    ingress's control flits reach it in order after one or two cycles and are
    lost when the link goes down. Data are single-flit packets with a valid
    header CRC on all three VCs, from two source nodes so that both streams
    fill. The link goes down and up and a peer restart comes at any time.
    Eject reads take non-empty queues of either stream, ack flits are taken
    at any time, and events at once. The peer's own INIT rides on control
    flits with sequence 1.

    The harness sees only the ports, so it rebuilds the sender's view from
    them. The view is set from the INIT whose INIT_ACK the ingress takes,
    loses every data flit that arrives after it, and gains every return the
    ingress sends. The pending returns are the return fields of the control
    flit on offer, and occupancy is zero once no flit has arrived for 6
    cycles and every queue and the ack output have been empty for 6 cycles,
    which is when the equality is checked. ``formal/credit/credit_cover.sby``
    (run with ``sby`` by hand) reaches, within the depth, a confirmed sender
    with that check active after the INIT following reset (step 23). After
    an epoch that sent data, it reaches the INIT_ACK of a peer restart taken
    (step 20) and its sender confirmed with the check active (step 23), and
    the INIT_ACK taken after the link went down and up (step 23). The sender
    confirmed after a link restart is reached only at step 26, one beyond the
    depth. Not covered are the egress RTL itself, packets of more than one
    flit and packets cut by an INIT, the INIT repeat after 1,024 cycles, and
    a reset of the sender.

ingress
    Flits and ack flits are written only while the sender holds a credit,
    counted from the credits the buffer returns, so that data flits and ack
    records together never exceed the slots, and ack flits only while the ack
    record queue (4 records in the harness) has room. Synthetic tails are
    written only when one is free. Reads come from either stream on non-empty
    queues, and brg_e2e takes ack records at any time. Flit data is zero
    except for one tagged flit, which is followed to its exit.

    The induction proof runs the same harness at 4 slots and 2 synthetic tails
    with the invariants switched on (parameter ``INVARIANTS``). A ghost keeps
    the slot at every queue position and, for every slot, whether it is free,
    queued at a position, released by a read port, or at a position of that
    port's recycled-index queue. The invariants tie the ghost to the buffer.
    Flit counts, heads and tails agree with it, every queue position holds a
    distinct slot, and a phantom slot sits exactly at each synthetic tail. Each
    queued slot links to its successor's slot with the successor's synthetic
    mark and pool, and the head descriptor carries those of the head. A free
    slot is in exactly one of the fresh range, a release in flight and a
    recycled-index queue, whose output stage, pending read and RAM window hold
    each entry once. Both RAM copies carry the tag bit at the tagged flit's slot
    and at no other queued slot, and the link to that slot, or the head when it
    is first, holds its descriptor. The ack records in the output queue, the
    RAM read in flight, the RAM window and the write register, in that order,
    are the ghost ack queue: they carry its pool bits, and the tag bit only at
    the tagged record's position. The RAM and output queue pointers agree with
    their counts, and a RAM read is in flight only with room for its data.
    Each owed credit is a release in flight, and the sender's count of real
    flits is the queued and released real slots. At this size,
    ``formal/ingress_induction/ingress_induction_cover.sby`` (run with ``sby``
    by hand) reaches an engine read of the tagged flit (step 4), brg_e2e
    taking the tagged ack record (step 4), a full buffer with every synthetic
    tail in use (step 6), a read of the ack record RAM (step 7) and entries in
    the RAM of a recycled-index queue (step 7).

    The bounded proof leaves the invariants out, because they slow its solver,
    and keeps the size of 8 slots and 8 synthetic tails, at which the induction
    step did not finish in 15 minutes with bitwuzla or in 10 with yices. At 8
    slots and 2 synthetic tails it passed in 674 seconds before the ack record
    queue and in 1,229 seconds with it on a shared machine, too long for CI, so
    ``make formal_long`` runs that size as ``ingress_induction_large``. With
    the registered flit write it passed in 815 seconds (above). The
    induction step fails, with a trace at the broken invariant, on a copy of the
    RTL that links a flit written together with a synthetic tail of the same
    queue behind the old tail, and on one whose recycled-index queue lets a push
    bypass a read in flight. On the first, a bounded run without the invariants
    at 4 slots fails the check of the tagged flit's read data at step 5.

match
    Both contexts start disabled. The command channel enables context 0 and
    then context 1, each with a free initial post sequence, and after that
    carries posts to either context with free ranks and tags of four values
    each, free wildcard flags and a free mask field. The mask field is driven
    in its two low bits and in one more bit that fills bits 31:2, so that a
    mask can leave every tag of the harness free without being all ones, and
    it is driven with ANY_TAG set as well, where only the effective mask of
    all ones may count. The ghost keeps the effective mask of every stored
    post and takes a message as eligible for a post by the rule of the
    Matching section of the interface specification. Messages come on both
    ports from the first cycle, so some meet a disabled context.
    An offer is held until it is taken, and a new one is made only while the
    store it could append to has room for it and for every offer already
    held, so no store fills and no chain grows past the chain limit of 4. The
    age walk limit is 2 (parameter ``AGE_WALK_LIMIT``). A post with
    ANY_SOURCE and a mask that is neither zero nor all ones takes the oldest
    eligible header among the first two of its context's age list. When none
    of them is eligible and the list is longer, the ghost predicts a HANDOFF
    event with reason 4 followed by POST_REJECTED, and from then on treats
    the context as handed off: its messages are HANDED_OFF and its posts
    rejected. No delivery is reported, so no HANDOFF_DONE may appear. There
    are no cancels, disables or resumes, and events are taken or held at any
    time. With two bins in each table the two contexts share every bin. The
    engine applies operations in handshake order, so the ghost lists of
    posts and headers change at the handshake and predict each outcome,
    which the harness then waits for. Operations are decided one per frame
    of four cycles and a context takes at most one per two frames, so the 40
    cycles cover the two enables and about six operations after them, three
    per context when they alternate, with the results and events of all but
    the last. The 29-cycle bound on a result is checked only up to the end of
    the run.

    ``formal/match/match_cover.sby`` (run with ``sby`` by hand) reaches a
    message that takes a post with a mask neither zero nor all ones and a tag
    other than its own (step 22), a walking post that finds no eligible header among exactly two and
    is stored (step 30), and a walking post that takes a header while its
    context holds more than two (step 38). The earliest age walk hand-off
    shows its HANDOFF event only at step 44, because it needs the enable,
    three messages and the post of one context, two frames apart. No HANDOFF
    event is due within the 40 cycles, so this proof checks that none
    appears, and the hand-off itself is left to ``match_walk``.

match_walk
    The same harness with the parameter ``WALK_PROOF`` set, run by ``make
    formal_long`` because it takes longer than the CI time limit. Messages
    come on port 0 only, every post has ANY_SOURCE, both contexts are enabled
    at post sequence zero, and events are taken at once. Contexts, ranks, tags,
    masks and ANY_TAG stay free. ``formal/match_walk/match_walk_cover.sby``
    (run with ``sby`` by hand) reaches the HANDOFF event with reason 4 at
    step 44 and the POST_REJECTED after it at step 46, so the 47 cycles
    check both events of the earliest hand-off and the outcomes of the
    operations before it, but no operation of the context after it.

eject
    Each ingress queue holds at most two flits. Packets arrive on each port at
    one flit per cycle at most, a started packet gets its next flit within
    three cycles, and a packet has at most two flits. The ack queue takes at
    most one read port of an ingress per cycle and never the same one twice
    in a row. Deliveries are always taken, there are no MSG packets (so no
    match results), and the tracked stream is held ready while its packet
    waits. The bound of 24 cycles allows four packets of two flits ahead of
    the tracked one, each flit read at half rate, and the six-cycle latency
    of an idle stream. At depth 16 no packet can wait 24 cycles, so the
    bounded run checks single delivery and the read rule but not the bound
    itself. Per stream the harness counts the response packets started
    while a complete request of the stream waits at a queue head, and clears
    the count when a request starts or none waits. The count must not exceed
    REQ_WAIT (4). With the engine's hold on responses removed, the check
    fails at step 8.

Each property is written a second time as a concurrent assertion in a module
bound to the unit, and these run in the unit tests:

==================================  ===============  ================  ============================================
Bind module                         Bound to         Testbench         Properties
==================================  ===============  ================  ============================================
``formal/sva/brg_ord_tbl_sva``      brg_ord_tbl      ``unit/e2e``      lookup result two cycles after the request;
                                                                       busy, pinned port and frozen bit of every
                                                                       result against a ghost copy of every entry
                                                                       as of the request cycle
``formal/sva/brg_ingress_buf_sva``  brg_ingress_buf  ``unit/ingress``  read data (a 32-bit signature of every flit)
                                                                       in order and unchanged; reads only of
                                                                       non-empty queues; one credit per real flit,
                                                                       to its pool and VC, at most two cycles late;
                                                                       queue heads against the ghost counts
``formal/sva/brg_match_sva``        brg_match        ``unit/match``    at most one operation taken per cycle and
                                                                       none before the init sweep ends; results in
                                                                       handshake order within 29 cycles; an
                                                                       UNEXPECTED result carries the count of
                                                                       earlier ones as its stamp; MATCHED and
                                                                       UNEXPECTED results and MATCH and
                                                                       POST_REJECTED events against ghost age
                                                                       lists of every context that keep the
                                                                       effective mask of each post; a HANDOFF
                                                                       with reason 4 only for a post whose walk
                                                                       of AGE_WALK_LIMIT headers found none
                                                                       eligible in a longer age list, and
                                                                       POST_REJECTED after it; a context leaves
                                                                       the ghost at its first cancel, disable,
                                                                       resume or hand-off, and the outcomes
                                                                       before an age walk hand-off are still
                                                                       checked
``formal/sva/brg_eject_sva``        brg_eject        ``unit/ingress``  a complete packet at a queue head (with its
                                                                       match result, if a message) is read within
                                                                       1,072 cycles in which its stream is ready,
                                                                       3,712 for a request; reads only of
                                                                       non-empty queues
``formal/sva/brg_credit_sva``       brg_ingress      ``unit/ingress``  the sender's credit view rebuilt at the
                                                                       ports, plus the pending returns, never
                                                                       exceeds a pool and fills it when idle; an
                                                                       INIT never advertises more than the pool;
                                                                       an overrun by the testbench drops the view
                                                                       until the next INIT
==================================  ===============  ================  ============================================

The simulation bound of ``brg_eject_sva`` allows every other queue head of
the stream to hold a packet of 65 flits read at half rate, plus 16 cycles.

Models
------

``make model`` checks the Murphi models with Rumur outside CI: the link
protocol, ordered flows, the flow table with the flow lookup of the dispatch,
and the free pipeline of the tracker with its offer queue. A run passes only
when it explores its whole state space without an error within five minutes.
The content, sizes, state counts and times of the runs are given in the
end-to-end tracking unit document, section Murphi models.

Coverage
--------

Every test build is instrumented for line, branch and user coverage, and
``make coverage`` sums the data of all tests as the Build document describes
(Coverage section). The targets are 90% of the line points and of the branch
points of ``rtl/``, and every cover point hit. The figures below are from
``make coverage`` over the tests of ``dv/tests.txt``, and its report lists the
points not hit per file.

=============  ==========  ======  ======  ======
Measure        Hit         Total   Figure  Target
=============  ==========  ======  ======  ======
line points    2,339       2,339   100%    90%
branch points  1,568       1,568   100%    90%
cover points   118         118     all     all
=============  ==========  ======  ======  ======

The figures are from the last run of ``.ci/run``, whose ``make test coverage``
ran in a clean clone. Of the 409 test runs of the two lists, 407 passed, and
407 wrote their data. The two known failures, the ``mask_overflow`` runs,
wrote none. A line point is a source line of a block that
Verilator counts. Nine points are excluded, on the five lines listed below.

Three of those lines hold an ``if`` whose body returns from a function: the
round-robin pick of the ejection engine (line 55 of
``brg_eject_engine.sv``) and the two forward arms of the count table (lines
182 and 185 of ``brg_mctl_ctx.sv``). Verilator 5.052 removes the counter of
such an arm, so the three arms read zero in every test. The covergroups
``cg_req_pick`` and ``cg_count_source`` below count the same conditions in
their place, and in an earlier coverage run they saw 111,234 request picks ahead of the
pointer, 122,709 count words forwarded from the write register and 6,760 from
the write before it. The bypass arm on line 137 of ``brg_ingress_mreq.sv`` is
taken only when the last request leaves the RAM and a push follows in the
next cycle with none in the two cycles before, and brg_mctl has taken two
requests within those three cycles. The test ``unit/ingress mreq_pair``
reaches it 17 times, and no other test does.

The tests below were written for points that the other tests missed. Their
expected values come from the unit documents and the testbench models.

===========================  =================================================
Test                         Stimulus and points reached
===========================  =================================================
top posted_full              HANDOFF with reason posted full, and the hand-off
                             at a full posted store
top unexp_full               HANDOFF with reason unexpected full, and the
                             hand-off at a full unexpected store
unit/e2e e2e_ack_events_off  ACK events disabled in EVENT_ENABLE. Acks must
                             free their IDs and release their flows with no
                             ACK event.
unit/host_tx event_stall     A length error while the previous event of the
                             stream waits (event output ready in 2% of
                             cycles, 20% bad commands, 50% length
                             mismatches)
unit/host_tx pad_stall       Early tlast on 4 KiB packets while the egress
                             drains at 4%. It reaches no point of its own.
unit/ingress restart_wrap    Seventeen peer restarts. The fresh INIT sequence
                             must run from 1 to 15 and wrap to 1.
unit/ingress ack_checks      An ack flit that claims the exhausted shared pool
                             (OVERRUN), ack flits without head or tail
                             (dropped, returned, FRAMING) and a flit on VC 3
                             (dropped, FRAMING), as the ingress unit document
                             gives them
unit/ingress mreq_pair       Match requests of port 0 held for 20 to 39
                             cycles and then taken in every cycle, while
                             single-flit messages arrive in about a third of
                             the cycles, for 60 rounds. The RAM data and a
                             bypassed push must fill the output stage in one
                             cycle at least once, and every request must
                             leave once, in order and with its fields. With
                             the push written to the head instead of the
                             tail in that cycle (a fault planted in a copy),
                             this test fails and ``basic``, ``chaos`` and
                             ``mreq_hold`` pass.
===========================  =================================================

Points that no legal stimulus reaches are excluded in
``dv/coverage_exclusions.tsv``, each with its reason.

===================  ==========================================================
Unit                 Point and reason
===================  ==========================================================
brg_mctl_purge       The default arm of the state case. The case lists all 13
                     states, and the state register is reset and only takes
                     enum values.
brg_mctl_purge       The arm that ends the posted sweep at the last row with
                     entries left. The sweep ends there only when the context
                     holds no entry, as its assertion checks in every test, so
                     the arm ahead of it always takes that cycle.
brg_eject_engine     The ``if`` of the round-robin pick, whose arm returns and
                     is not counted by Verilator. ``cg_req_pick`` counts both
                     outcomes.
brg_mctl_ctx         The two forward ``if`` statements of the count table,
                     whose arms return and are not counted by Verilator.
                     ``cg_count_source`` counts each source of a count word.
===================  ==========================================================

The covergroups below were added with the exclusions above and for corner
cases of the Receive path and Matching sections of the specification that
had no cover point. Each bin was hit in the run above.

====================  ===================  ==================================
Covergroup            Bound to             Bins
====================  ===================  ==================================
``cg_req_pick``       brg_eject_engine     request pick ahead of the pointer,
                                           and wrapped to the lowest port
``cg_start``          brg_eject_engine     packet start: complete response,
                                           response ahead of its tail with
                                           the other stream's queue empty or
                                           by the reserve rule, complete
                                           request, request ahead of its tail
``cg_req_wait``       brg_eject_engine     request wait bound reached
``cg_close``          brg_ingress_pkt      synthetic tail after an overrun
                                           body, a head where a body was
                                           expected, a link drop and a peer
                                           restart, and a close waiting for a
                                           free synthetic tail
``cg_count_source``   brg_mctl_ctx         count word from the table, from
                                           the write register and from the
                                           write before it
``cg_ctx_range``      brg_match            message, POST, CANCEL and state
                                           command for a context past 255
====================  ===================  ==================================

Mutants
-------

``make mutants`` plants the rows of the mutant table one at a time in copies
of the design, as the Matching engine verification document describes
(section Mutants). The tests below were written for rows that no test
killed. Their expected values come from the unit documents.

========================  ====================================================
Test                      Stimulus and checks
========================  ====================================================
unit/host_tx pin_table    Ordered packets of eight flows from both streams,
                          acked from 16 cycles after each send. In every cycle
                          the pin prediction table of dispatch must hold the
                          flows, counts and ports of a model of the table as
                          the host injection document gives it, which takes
                          each ack a cycle after brg_e2e gives it, as dispatch
                          registers it. Some flow must reach two packets out.
                          It kills row 84.
unit/ingress result_wait  A one-beat message on each port and stream waits
                          complete at its queue head while its result is held
                          back. Its header beat must follow the result by 4
                          cycles, as the host ejection document gives it. It
                          kills row 129.
unit/ingress result_hold  A one-beat message waits at the request queue head
                          of port 3 while its result is held back, and 36
                          responses of the same stream arrive on ports 0 to 2.
                          Every response must leave before the result is
                          released, because a message without its result is
                          no candidate and holds no response back. Each
                          stream is run in turn. It kills row 143.
unit/host_tx              Mixed traffic from both streams, an idle stretch
lookup_ordered            and then unordered packets alone. A flow lookup
                          must come only with a choice in S1 and never after
                          the last ordered packet, because S1 requests a
                          lookup for ordered packets only (host injection
                          document, Dispatch pipeline). It kills row 42.
unit/host_tx room_spare   One port in a shared egress buffer that frees
                          nothing. One stream floods two-flit responses until
                          they hold 130 flits, past the response reserve, and
                          a 65-flit request of the other stream waits and
                          claims the room while a response choice is in S2.
                          While a request claim stands, no response may start
                          on its port beyond the unused part of the reserve
                          (host injection document, Room claims). The test
                          fails unless a response choice meets the setting of
                          a claim with the reserve used up. Each stream floods
                          in turn. It kills row 197.
========================  ====================================================

Rows 126 to 143 were written by hand for the result lookup of the flit behind
each request queue head in brg_eject, for the head flags of brg_ingress_buf
and for the request wait bound of the ejection engine, which now takes the
registered result presence. Their catching tests are those of the ejection and
ingress rows with ``rate_msg_port1`` and ``rate_msg_port4_pending`` added,
which need a beat in every cycle from a queue of messages, and rows 129 and
143 have the new tests above as well. The verdicts below come from ``make
mutants`` with ``MUTANT_SELECT`` set to ``rtl/eject/`` and to
``rtl/ingress/brg_ingress_buf``, at seed 1. In the same runs every older row
of these files was killed except rows 102 and 104, which were proved
equivalent, and row 108, a known survivor.

====  ===================  ===============================================  ==============
Row   Unit                 Fault                                            Killed by
====  ===================  ===============================================  ==============
126   brg_eject            arriving result compared unequal for the head    framing
127   brg_eject            arriving result compared unequal for the flit    rate_msg_port1
                           behind the head
128   brg_eject            head lookup made on the ticket behind the head   chaos
129   brg_eject            no arriving result compare for the head          result_wait
130   brg_eject            lookup behind the head made on the head ticket   rate_msg_port1
131   brg_eject            a head that follows a read uses the lookup of    rate_msg_port1
                           the head before it
132   brg_eject            a head that follows a read has no result         rate_msg_port1
133   brg_eject            a head placed by an append uses the old lookup   chaos
134   brg_eject            a head placed by an append counts its result     chaos
                           as present
135   brg_eject            a head that stays uses the lookup behind it      chaos
136   brg_ingress_buf      every queue marks its head as following a read   chaos
137   brg_ingress_buf      every queue marks its head as placed by append   chaos
138   brg_ingress_buf      a read never marks the head as following it      init_repeat
139   brg_ingress_buf      an append never marks the head as placed by it   chaos
140   brg_ingress_buf      read flag taken from the response queue          init_repeat
141   brg_ingress_buf      append flag taken from the response queue        chaos
142   brg_ingress_buf      ticket behind the head taken from the head       init_repeat
143   brg_eject_engine     a message without its result counts as a         result_hold
                           waiting request
====  ===================  ===============================================  ==============

Rows 162 to 170 were written by hand for three later changes. brg_mctl writes
the post sequence from an increment registered in stage 2, brg_e2e_track
enables its record and freed-generation reads by the candidate and ack valid
bits instead of the stage 0 selection, and dispatch writes no freeze for the
drop of a flow that its lookup already shows frozen, because that lookup can
predate a resume the flow table has taken since. The verdicts below come from
``make mutants`` with ``MUTANT_SELECT`` set to the nine rows, at seed 1. Rows
164 and 169 share a line with another row, and rows 166 and 167 sit in port
lists, which cannot be put behind the select, so these four were built alone.

====  ====================  ===============================================  ====================
Row   Unit                  Fault                                            Killed by
====  ====================  ===============================================  ====================
162   brg_mctl              post sequence one above that of the operation    random_wild
                            before
163   brg_mctl              increment taken unregistered from stage 1, the   random_wild
                            operation behind
164   brg_mctl              post sequence written without the increment      wild_older
165   brg_e2e_track         record and word reads enabled by the timeout     e2e_full_rate
                            candidate only
166   brg_e2e_track         record read enabled by the ack valid bit only    e2e_ack_timeout_race
167   brg_e2e_track         freed-generation read enabled by the timeout     e2e_stale_gen
                            candidate only
168   brg_host_tx_dispatch  a drop of a frozen flow whose pinned port is     resume_race
                            down writes a freeze
169   brg_host_tx_dispatch  every ordered drop writes a freeze               drops
170   brg_host_tx_dispatch  a pin-down drop writes no flow update            drops
====  ====================  ===============================================  ====================

Rows 162 and 163 fail the result order assertion (``a_result_in_order``) of the
matching engine checker. Row 165 fails the assertion of brg_e2e_track that
stage 1 holds the read data of its own ID, at the first ack. In a probe copy
with that assertion removed, the row still failed e2e_full_rate (the ID pool
ran dry), e2e_ack_timeout_race, e2e_stale_gen and e2e_quiet, and passed
e2e_coalesce.

Row 168 is the drop rule from before the change. It passed ``drops``,
``drop_alias`` and ``random``, and both host injection tests of the resume race
(section Resume race at the unit level) kill it: ``resume_race``, which the row
runs first, and ``resume_random`` in a run with the older tests ahead of it. In
a run with the row mapped to the top-level testbench instead, ``top
resume_race`` killed it as well, and the unchanged design passed that test. The
row keeps the unit tests, which need no top-level build.

Rows 194 to 206 were written by hand for four later changes: the room waiters
and the room claim of dispatch, the unused part of the response reserve that
brg_egress_buf shows, the second ack port of brg_adapt and the pop of two ack
records per cycle in brg_e2e_coal. The verdicts below come from ``make
mutants`` with ``MUTANT_SELECT`` set to these rows, at seed 1. Row 198 shares
its statement with row 196, so it was built alone.

====  ====================  ===============================================  ====================
Row   Unit                  Fault                                            Killed by
====  ====================  ===============================================  ====================
194   brg_host_tx_dispatch  a room claim holds no other class back in S3     room_review_serial
195   brg_host_tx_dispatch  the count of a room waiter never rises           room_review_serial
196   brg_host_tx_dispatch  a room claim does not end when its class         room_review_serial
                            commits
197   brg_host_tx_dispatch  S3 takes every response as fitting in the        room_spare
                            unused response reserve
198   brg_host_tx_dispatch  a map write that moves the claimant class        room_review_remap
                            leaves the room claim standing
199   brg_host_tx_dispatch  a port claim is set on the port of the other     random_backpressure
                            stream's room claim
200   brg_host_tx_dispatch  a stream that holds a port claim gives way to    survived
                            the other stream's ready waiter
201   brg_egress_buf        the unused response reserve follows request      egress
                            allocations instead of response ones
202   brg_adapt             the second ack port is the third cheapest        egress
203   brg_adapt             a second ack port is offered with every first    egress
204   brg_e2e_coal          the two port choices compared equal for a        e2e_coal_sixteen
                            second pop
205   brg_e2e_coal          no queue entry has the destination of the        e2e_coalesce
                            entry before it
206   brg_e2e_coal          the second port loaded with the oldest record    e2e_coal_dual
====  ====================  ===============================================  ====================

Row 197 matters only for a response that is in S2 in the cycle in which a
request claim is set on its port, while the unused response reserve is below
its size. It then starts past the reserve. ``room_spare`` builds that state in
both of its phases and kills the row, which passed every other test of
``unit/host_tx`` at seed 1 and, in a run on the top-level testbench,
``room_starve_rsp`` and ``room_starve_both``. Row 200 still survives. It
passed every test of ``unit/host_tx`` at seed 1 that the unchanged design
passed, and ``room_starve_both``, ``room_starve_s0`` and ``room_starve_s1`` on
the top-level testbench. It matters only when the stream that held the last
room claim holds a port claim on the port for which the other stream's ready
waiter waits. Neither stream then claims the room, and the long packet waits
beyond its bound. No test builds that state. Row 199 is not reached by the
room tests either, and ``random_backpressure`` kills it.

Rows 207 to 213 were written by hand for the port write merge
(brg_host_tx_merge) and for the dispatch logic that feeds it, the behind bit
and the sum that decides whether a start beside the other engine's last flit
is delayed (host injection document, Port write merge). Their catching tests
are ``merge_port``, ``one_port_shared``, ``ordered_flows``,
``throughput_ordered`` and ``random``. The verdicts below come from ``make
mutants`` with ``MUTANT_SELECT`` set to these rows, at seed 1. Rows 211 and
213 share their line, so row 213 was built alone.

====  ====================  ===============================================  ====================
Row   Unit                  Fault                                            Killed by
====  ====================  ===============================================  ====================
207   brg_host_tx_merge     two headers of one cycle ordered by the behind   one_port_shared
                            bit of engine 0
208   brg_host_tx_merge     a lone flit of engine 1 does not pass through    random
                            while the queue is empty
209   brg_host_tx_merge     the count falls on a pass-through instead of a   random
                            read of the queue
210   brg_host_tx_merge     the second flit of a cycle is written to the     one_port_shared
                            entry of the first while the queue holds flits
211   brg_host_tx_dispatch  the behind bit set only when the other engine    survived
                            reads its last flit of the port in this cycle
212   brg_host_tx_dispatch  the merge-full sum leaves out the start beside   one_port_shared
                            another flit in the previous cycle
213   brg_host_tx_dispatch  a delayed start carries the behind bit           survived
====  ====================  ===============================================  ====================

Row 211 differs from the design only when the other engine on the port has
two flits left, or has one left that it does not read in the decision cycle.
Row 213 differs only for a start that is delayed because the merge could
fill, which is then counted in the merge-full sum of the next two cycles and
marked behind although its header is read after the other engine's last flit.
Neither was shown to be observable or equivalent, and both are listed as known
survivors.

Rows that left the table
~~~~~~~~~~~~~~~~~~~~~~~~

A row may leave the mutant table only when its fault does not build or its
line is gone from the design, and a later draw only adds rows. The history of
``dv/mutants/mutants.tsv`` and of its notes files was read against that rule,
from the first draw of 30 rows up to row 170. Nine rows left the table. Rows 5
and 9 left while the statement they changed was still in the design, and
neither had a verdict. Their faults are back as rows 171 and 172, on the lines
that hold those statements now, and ``make mutants MUTANT_SELECT=171,172``
killed both. The first draw took its line numbers from the version of
brg_mctl committed just after the table, in which line 623 raises the error of
a refused CTX_ENABLE. In the file committed with the table the same text on
line 623 belongs to a refused CTX_DISABLE, so row 172 follows the draw.

====  ===============================  ===================================  ====================
Row   Fault                            How it left                          Now
====  ===============================  ===================================  ====================
5     read valid of the host           its statement was realigned when     row 171,
      injection engine reset to one    the engine began to return space     brg_host_tx_engine
                                       per flit read, and the runner of     line 221, killed by
                                       that time found a line only by its   ``latency``
                                       exact text
6     timeout candidate of             did not build, because the index     not restored
      brg_e2e_track taken from bit     lies outside ``scan_age`` and the
      TS_W+1 of its age                runner built with warnings fatal
                                       (SELRANGE)
9     no CTX_STATE error for a         its line had moved up two lines,     row 172,
      refused CTX_ENABLE               and its text occurs seven times in   brg_mctl_decide line
                                       brg_mctl, so the runner could not    294, killed by
                                       place it                             ``bad_command``
13    ordered drop of dispatch         not among the survivors of the       row 41, on the
      with ``||`` for ``&&``           first recorded run, then its line    replacing line
                                       was replaced when dispatch was
                                       pipelined
24    frozen flags of every flow       not among the survivors of the       not restored
      cleared in every cycle           first recorded run, then its line
                                       left when the flags moved into RAM
32    response reserve left out of     survived its first tests, was        not restored
      the room of the host front       killed by ``host_room``, then its
                                       line left when the room check was
                                       registered
56    synthetic tail added as a        no verdict, and its line left when   row 17, on the line
      subtraction in the tail count    the registered-flag ingress buffer   that does the same
      of brg_ingress_buf               was taken back                       count now
58    port choice of dispatch          no verdict, and its line left with   not restored
      without the pin preference       the per-stream head selection in
                                       the next change
85    ordered head held behind the     killed by the ordered throughput     not restored
      other stream's choice in S1      tests, then its line left when the
      without the flow term            port write merge let both engines
                                       feed one port and the hold went
110   complete-request guess of the    killed by ``tier_order``, its        not restored
      ejection engine with ``&&``      catching test, then its line left
      for ``||``                       with the late request select
178   port event take of brg_csr       killed by the class map tests, then  row 193, the same
      with ``&&`` for ``||``           its line left when the port event    fault on the
                                       got its own round-robin pick         ``port_pick_take``
                                                                            line, caught by
                                                                            ``csr_port_fair``
====  ===============================  ===================================  ====================

Row 56 now names a fault of the ejection engine, written later. The statement
of row 58 is in dispatch again (line 472) and no row names it.

Rows were also renumbered when branches were merged. Every row that a notes
file has listed as waived, equivalent or a known survivor is in the table with
its fault unchanged. The ack record queue row 61 is row 95, the flow table
rows 61, 62, 64 and 67 are rows 86, 87, 89 and 92, the dispatch rows 65 to 68
and 72 are rows 77 to 80 and 84, the ejection rows 64, 66 and 70 are rows
102, 104 and 108, the coalescer row 75 is row 119, and the matching store row
123 is row 147. Row 71 kept its number. Five branches wrote rows 120 to 123.
Those of the match request queue are rows 152 to 155, all killed, those of
brg_eject are rows 126 to 129, those of the matching stores rows 144 to 147,
those of the host injection engine and the egress buffer rows 156 to 159, and
those of brg_mctl_ctx kept their numbers. No row had its fault rewritten.
Between any two versions of the table a row kept its old and new text, or
moved with its line, except row 187. Its statement, the room term of an
unordered head, gained the ready room waiter, and the row now makes the same
change of ``&&`` to ``||`` in the new statement.

Equivalence proofs
~~~~~~~~~~~~~~~~~~

The survivors below are proved equivalent by the sequential miter of
``dv/mutants/miter.py`` (Build and run, section Mutants), run by ``make
mutants`` for each of them whenever its tests pass. Each miter starts both
versions from the same power-up state, holds them in reset in the first cycle,
and compares every output in every cycle, except where the row says
otherwise. The proof is by k-induction with SymbiYosys and Bitwuzla at the
depth given. The times are the wall and processor time of the elaboration and
proof steps of each row in ``build/mutants/times.tsv``, from ``make mutants``
with ``MUTANT_SELECT`` set to the rows of this section and
``MUTANT_JOBS=2``, on the shared 8-core machine at a load average of 8 to 13.
Row 184 of the class map elaborates to the same netlist as the design
(brg_csr at full size), and row 186 is proved equal to the design by the
equivalence check of Yosys (brg_host_tx_dispatch at full size).

====  ==================  =========================  =====  =====  =========
Row   Module              Size                       Depth  Wall   Processor
====  ==================  =========================  =====  =====  =========
69    brg_munexp          formal sizes               2      12 s   5 s
71    brg_munexp          full, same netlist         none   3 s    1 s
77    brg_flow_pair       64 flows                   2      41 s   33 s
78    brg_flow_pair       64 flows                   2      21 s   24 s
79    brg_flow_pair       64 flows                   2      20 s   23 s
89    brg_ord_tbl_flags   64 flows                   2      23 s   9 s
92    brg_e2e_track       32 packet IDs              3      15 s   9 s
95    brg_ingress_ack     8 records                  2      8 s    4 s
108   brg_eject_engine    full                       3      13 s   12 s
119   brg_e2e_coal        full                       1      21 s   13 s
147   brg_munexp          formal sizes               2      8 s    4 s
====  ==================  =========================  =====  =====  =========

Before the rows of the class map were added, a full run of ``make mutants
MUTANT_JOBS=2`` on the table of 162 rows passed in 763 s of wall time
on the same machine, with 140 rows killed, 19 equivalent, 3 known survivors
and none waived, and 5 of the 162 rows built alone. Its 74 equivalence steps
used 363 s of processor time, of which the twelve miter proofs above used 161 s
and the netlist proof of row 104 178 s.

The formal sizes of brg_munexp are 2 contexts, 4 unexpected entries, 4 bins,
a chain limit of 4 and an age walk limit of 2. A proof at a reduced size holds
at that size only. It is taken for the full size because the row's line and
the logic that reads the changed value are the same text at both sizes, and
the sizes change only the depth of the tables and the width of their indexes.
What it leaves out is any effect that needs a table deeper than the reduced
one, such as a wrap of an index that is wider at the full size. Row 95 runs at
8 records, a power of two, because at 6 records the induction starts from a
read pointer outside the ram, which no run from reset reaches. Rows 77 to 79
change reset values of the flow update register of dispatch, which are seen
at the dispatch ports while the register is not valid. They are proved on
``brg_flow_pair``, which joins dispatch and the flow table as ``brg_top``
does, so that the update ports are internal and only the outputs of the pair
are compared.

Row 108 compares ``o_tlast`` and ``o_tuser`` of the ejection engine only while
``o_tvalid`` is high. Both reach ``o_ej_tlast`` and ``o_ej_tuser`` of
``brg_top`` unchanged, and the interface specification (section Ports, Host
ejection) defines them per beat, so a cycle without tvalid carries no value of
them. Every other output of the engine is compared in every cycle.

Row 42 makes dispatch look up the flow table for every valid candidate, and
for an empty stage whose stale descriptor is ordered. ``unit/host_tx
lookup_ordered`` kills it at the lookup port of brg_host_tx. Before that test
was written, a miter on ``brg_dispatch_path``, which adds both host injection
engines, the only readers of ``o_start``, wired as in ``brg_host_tx``, proved
that no output of dispatch, the flow table and the engines together changes
(depth 2, 64 flows). The proof stays in ``dv/mutants/equivalent.tsv``, and
``make mutants`` runs it only if the row survives its tests.

Four rows stay without a proof. Rows 86 and 123 are waived and rows 87 and
189 are known survivors. Row 86 sets the first decrement stage of
the flow table valid in reset. In the miter of brg_ord_tbl, ``o_lk_busy``
differs two cycles after reset with no lookup made, in a cycle where
``o_lk_valid`` is low, and on ``brg_flow_pair`` the same difference reaches
the port field of ``o_start`` four cycles after reset, with ``o_start_valid``
low and dispatch not running. On ``brg_dispatch_path``, with the decrement
stages asserted equal once the init sweep has ended, the induction fails on
the returned-count rams. Row 87 reads two bits above the flow index, which the
language leaves undefined. The elaboration rejects the slice, and in a run
with that check downgraded and the undefined bits left free, the miter failed
in its first cycles. Row 123
fails the miter of brg_mctl_ctx at ``o_done_valid`` on stimulus that the
assertions of the module forbid (an entry count raised and lowered in one
cycle, and entry updates in the cycle of a registered result). The proof does
not take those assertions as assumptions. For row 86 a scratch miter of
``brg_dispatch_path`` with the access rule of the flow table assumed (no
lookup, decrement or resume before ``o_init_done``) closed at depth 4 with
every output compared, so rows 86 and 123 differ from the design only on
stimulus that its own rules forbid, and they are the two waived rows. Row 189
sets the refused classes of a class map decision in reset. Dispatch drives
them on ``o_class_wr_refused``, which the register block takes only with
``o_class_wr_done``. The miter on ``brg_flow_pair`` compares that output in
every cycle and fails in the first cycle after reset, and no harness joins
dispatch with the register block.

Not covered
-----------

The following are not checked by the top-level tests yet:

* an overrun on the shared pool, and an overrun head flit,
* a flit on VC 3 (the ingress unit test ``ack_checks`` sends one), and the
  faults of the fabric tests together with link events, whose discarded ack
  records the ports do not show,
* the match-rate target at the top level for posts without masks
  (``mask_rate`` and ``mask_overflow`` measure it with masked posts),
* the cycle in which a match result reaches the ejection engine, which the
  ports do not show, so the message queue tests vary it by their stimulus
  only,
* the order of HANDOFF against the deliveries of its context, which
  ``done_order`` does not check either, and the order of the done events of
  a context whose stream is not held (``handoff_inflight`` and
  ``done_order`` hold it),
* a repeated INIT (no INIT_ACK within 1,024 cycles),
* the time between an INIT_ACK reaching an instance and its confirming control
  flit, for which the specification gives no bound (a missing confirmation
  shows only as a port that never reports credits),
* a fresh INIT of an instance that reuses the sequence number of its previous
  INIT, which the fabric cannot tell from a repeat,
* the number of cookies per ACK event at full dispatch rate (each cookie is
  checked, not how they are coalesced),
* the cycle in which dispatch decides a CLASS_VC write against an ordered
  select of the same cycle, which the ports do not show (the model leaves such
  a write undecided until a read or an event settles it),
* the pair fields of an ack flit above its count, which the specification
  leaves open,
* the cycle in which AXI4-Lite accepts a read presented with a write (only the
  value it returns is checked); in ``ctx_counters`` the window read presented
  with a CTX_SELECT write is taken one cycle after the write, so the
  write-first rule is not reached for the window,
* the purge time bound of the Receive commands section: DISABLE_DONE and
  RESUME_DONE are only waited for (up to 12,000 cycles in ``ctx_counters``),
  and ``done_order`` checks only that they follow the results they wait for,
* the order of a command and a message of one context that meet within the
  race window of the Reference model and scoreboard section (from 16 cycles
  before the message's header arrives to 256 cycles after it), which
  ``match_race`` and ``done_order`` accept either way,
* three increment sets of one context in one cycle; ``ctx_counters`` reaches
  NOT_MATCHED deliveries of one context on both streams in one cycle, but not
  a matching engine increment in the same cycle.

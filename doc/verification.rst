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
receive commands       Sends 128-bit commands in order.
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
third node C           A fabric endpoint with NID 0x01B23, chosen so that the
                       flow (C, class 0) aliases the flow (B, class 0) in the
                       flow table of A. It absorbs packets, checks them like a
                       host, and answers each with an ack flit of one ID.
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

Faults are injected on request: a header CRC bit flipped or the destination
NID changed (with a correct CRC) on the next header toward an instance, flits
sent without credit (optionally cutting the rest of the packet), a link taken
down or up, a link dropped in the cycle after the fabric sends INIT, after an
INIT from the instance arrives (so that its INIT_ACK never leaves) or after the
fabric sends INIT_ACK, a congestion hint changed at random, the return of one
port cut to a quarter, and a restart of the fabric end of a link. Unordered
data packets toward one instance can be forced onto one port, and the
fabric's delays and the third node's ack delay are set per test.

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

Matching is reached through an adapter class. The adapter now uses the model's
own matcher, which handles exact keys and both wildcards in delivery order with
posts kept oldest first, and the chain limit: an append that would make a chain
of its bin (over every context) longer than 16 hands the context off, after
which its messages are HANDED_OFF and its posts rejected. It does not model the
hand-off on a full store. A fuller matching reference can replace it behind the
same calls.

The scoreboard checks:

=======================  ======================================================
Check                    Rule
=======================  ======================================================
dispatch                 Every header sent by an instance matches a packet its
                         host offered, with its LOCAL_NID as src_nid and the VC
                         given by CLASS_VC.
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
match result             Status and handle from the matcher. DATA and
                         response-VC packets have status NONE and handle zero.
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
                         packet. POST_REJECTED and HANDOFF must be expected by
                         the matcher, with their context, cookie and reason. HDR_CRC, DST_NID and OVERRUN must match a fault
                         the fabric injected, on the right port. Any other
                         error fails unless the test allows it.
outcome                  At the end every packet offered is acked, timed out
                         or dropped with an error (or lost with a reset of its
                         sender), and without allowed losses every valid packet
                         is delivered and acked.
reset                    While ``i_rst_n`` is low, every tready, AXI4-Lite
                         ready, event and ejection valid and ``o_tx_valid``
                         stays low.
=======================  ======================================================

A test passes only when the scoreboard has no failure, has made at least one
check, and every claim of the test was met (for example, that every port
carried traffic or that a TIMEOUT occurred). It then prints ``TEST PASSED``.
Failures print ``FAIL`` and end with ``$fatal``.

Tests
-----

=================  ===========================================================
Test               Stimulus and checks
=================  ===========================================================
smoke              One DATA packet from A to B. It must be delivered and acked.
data_random        600 DATA packets in both directions on both streams, all
                   classes, 30% ordered, lengths 0 to 4,096 bytes, 20% idle
                   injection beats, 60% ejection tready, random hints, and
                   stream 1 of B offering packets without looking at the room
                   bits. Every
                   port of both instances must carry traffic, and every packet
                   must be delivered and acked.
ordered            Ordered flows A to B (classes 0, 1, 5, 2), A to C (class 0,
                   an alias of B class 0) and B to A, offered on alternating
                   streams, with a 4 KiB packet on stream 0 ahead of an empty
                   one of the same flow on stream 1.
csr                Reset value of every register, read-write masks (all ones,
                   then zero), read-only registers unchanged by writes, byte
                   strobes, SLVERR and zero data at unlisted addresses, an
                   access presented in the first cycle after reset, and the
                   IRQ cause: ERROR raised by a bad receive command sets bit
                   12, drives ``o_irq`` when enabled, ERR_COUNT and ERR_LAST
                   follow the record, and a write of one clears the bit.
lat_inject         Injection latency, below.
lat_eject          Ejection latency, below.
errors             Header CRC and destination NID faults on the way to B (the
                   packets are dropped, counted in CRC_ERR and NID_ERR, raise
                   ERROR at B and time out at A), a packet padded (tlast early)
                   and one cut (tlast late), a bad opcode and a length of
                   5,000. ERR_COUNT is 4 at A and 2 at B.
link_down          An ordered flow of A keeps sending while its pinned port
                   goes down: PORT_DOWN, PIN_DOWN_DROP, then FROZEN_DROP for
                   the rest, and TIMEOUT for the discarded packets. After the
                   link is up again (PORT_UP) and RESUME_FLOW with re-pin, 10
                   new packets are delivered and acked. Then a link of B drops
                   in the middle of a 4 KiB packet, which must be delivered
                   with tuser set, raise FRAMING, and time out at A.
reset_traffic      Traffic in both directions, then B is reset while the
                   fabric ends facing A restart with it. An ID read is
                   presented in the first cycle after the reset and must
                   complete. No packet is delivered twice, lost packets time
                   out, and after the quiet time and RESUME_FLOW of the flows
                   of A, 100 new packets each way are delivered and acked.
                   A must answer the restart of its fabric ends with a fresh
                   INIT, and the fabric answers the INIT of B after its reset
                   with a fresh INIT of its own.
ack_timeout        B holds stream 0 ejection low. Six ordered packets of A time
                   out with their ID and generation, later ones are dropped
                   FROZEN_DROP, the late acks raise no ACK event, and after
                   RESUME_FLOW without re-pin new packets use the kept port.
stall_response     B holds stream 0 low in the middle of a 4 KiB request.
                   Requests and responses for stream 1 are delivered and B's
                   own packets are acked during the stall. Stream 0 responses
                   follow once it is released.
adaptive           Adaptive injection, below.
match_exact        Exact matching at B: a post then its message (MATCHED with
                   the post cookie), a message then its post (UNEXPECTED, then
                   MATCH with the delivered stamp), and a message to a disabled
                   context (NOT_MATCHED).
axil_same_cycle    A write and a read of one RW register presented in the same
                   cycle, 28 times over seven registers. Because the write is
                   performed first, the read must return the written value,
                   whichever cycle each is accepted in. The log gives the
                   cycles of the AW, W and AR handshakes.
init_drop          Each of the eight links is dropped three times inside its
                   INIT handshake: the cycle after the fabric sends INIT, the
                   cycle after the instance's INIT arrives (its INIT_ACK never
                   leaves), and the cycle after the fabric sends INIT_ACK. Then
                   every port must come up with credits, 200 packets are
                   delivered and acked, credits are conserved, and PORT_DOWN
                   and PORT_UP are raised once per falling and rising edge.
dispatch_rate      Dispatch rate, below.
overrun            B holds stream 0 while port 0 of B receives 4 KiB requests
                   for it, until the fabric has no credit left for the request
                   VC in the middle of a packet. The fabric then sends one body
                   flit on the reserved pool without a credit and cuts the rest
                   of that packet. B must raise OVERRUN and FRAMING on port 0,
                   count one of each, return no credit for the dropped flit,
                   and deliver the cut packet with tuser set once the stream
                   is released. A sees that packet time out and every other
                   packet acked.
handoff_chain      Seventeen exact posts with one key in context 12 of B: the
                   last is POST_REJECTED with a HANDOFF (reason 1). A message
                   of context 12 is then HANDED_OFF and a further post is
                   rejected, while context 13 still matches. Seventeen
                   messages of one key to context 14 on one ordered flow: 16
                   are UNEXPECTED and the last is HANDED_OFF with a HANDOFF.
ack_burst          Sixty bursts of 6 to 10 short DATA packets from A to B on
                   both streams, with idle time between bursts, so that B
                   fills ack records of eight IDs as well as records flushed
                   by ACK_TIMER. Every packet must be delivered and acked,
                   with each ack pair sent once.
=================  ===========================================================

At the end of every test the log gives, per instance, the INITs the fabric
received (with sequence 0, and repeats that changed nothing), the fresh INITs it
sent, the returns it ignored with no INIT applied and the data flits it dropped
inside a handshake.

With ``+ack_trace`` the scoreboard prints every delivery that must be acked and
every ack flit an instance sends, with cycle, port and pairs.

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
adaptive injection  ``adaptive``. Both streams of A offer back to back, 2 flits
                    per cycle (588.8 Gb/s), unordered DATA packets to B with
                    payloads of 64 to 4,096 bytes uniform in 64-byte steps and
                    classes 0 to 3 uniform, so both ejection streams of B are
                    used. ADAPT_WEIGHT keeps its reset value 0x201. Credits
                    return after 345 cycles (600 ns), and port 1 of A gets its
                    returns at a quarter of the line rate (with
                    ``+adaptive_all_ports`` every port returns at full rate,
                    for comparison). After 5,000 cycles of warm-up, the beats
                    ejected at B over 20,000 cycles, headers included, are
                    divided by the 40,000 offered. The target is 0.95. The log
                    also gives, for the window, the flits each port of A sent,
                    the cycles each port was ready but idle with and without
                    request credits, the cycles each stream of A held tready
                    low, the cycles each ejection stream of B was idle with
                    tready high, and the send slots of the fabric toward B
                    that found no credit.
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
==================  ===========================================================

Not covered
-----------

The following are not checked by the top-level tests yet:

* an overrun on the shared pool, and an overrun head flit,
* wildcard posts, cancel, context disable, RESUME_CTX, HANDOFF_DONE, hand-off
  on a full store, and the match-rate and matched-header latency targets at
  the top level,
* a repeated INIT (no INIT_ACK within 1,024 cycles),
* the time between an INIT_ACK reaching an instance and its confirming control
  flit, for which the specification gives no bound (a missing confirmation
  shows only as a port that never reports credits),
* a fresh INIT of an instance that reuses the sequence number of its previous
  INIT, which the fabric cannot tell from a repeat,
* the number of cookies per ACK event at full dispatch rate (each cookie is
  checked, not how they are coalesced),
* the pair fields of an ack flit above its count, which the specification
  leaves open,
* the cycle in which AXI4-Lite accepts a read presented with a write (only the
  value it returns is checked).

Bergamo-RTR interface specification
===================================

Bergamo-RTR connects two host DMA streams in each direction to four fabric
links. It runs on one clock, ``i_clk`` (575 MHz), with one synchronous
active-low reset, ``i_rst_n``. Every port of the block is synchronous to
``i_clk``. This document states what is seen at the ports and registers of
``brg_top``. It is the specification that the reference model and the
testbench are written from.

Sizes
-----

The sizes below are the parameters of ``brg_pkg``. The formal configuration
uses 2 ports, 2 VCs, 8 flows, 4 posted and 4 unexpected entries.

=====================  ==========  ==============================================
Parameter              Value       Meaning
=====================  ==========  ==============================================
NUM_PORTS              4           fabric ports
NUM_STREAMS            2           host streams in each direction
NUM_CLASSES            8           traffic classes
NUM_FLOWS              4,096       ordered-flow table entries
NUM_PKT_IDS            4,096       end-to-end packet IDs, 4-bit generation each
INGRESS_FLITS          256         flits per ingress port, 16 reserved per VC
EGRESS_FLITS           192         flits per egress port
HOSTTX_FLITS           256         flits per host injection stream
NUM_CTX                256         matching contexts (0 to 255)
POSTED_ENTRIES         8,192       posted receives
UNEXP_ENTRIES          8,192       unexpected headers
MATCH_BINS             2,048       bins per hashed index
CHAIN_LIMIT            16          longest chain before hand-off
AGE_WALK_LIMIT         16          age-list entries a masked post reads
=====================  ==========  ==============================================

A flit is 512 bits (64 bytes). A packet is one header flit and 0 to 64
payload flits (up to 4,096 bytes of payload).

Ports
-----

Vectors indexed by stream or port are packed, with index 0 in the lowest bits.

Host injection (two AXI4-Stream slaves):

=====================  =====  ======  ===============================================
Port                   Dir    Width   Meaning
=====================  =====  ======  ===============================================
i_inj_tvalid           in     2       beat valid, per stream
o_inj_tready           out    2       beat accepted
i_inj_tdata            in     2x512   payload data
i_inj_tkeep            in     2x64    byte enables (ignored, the declared length governs)
i_inj_tlast            in     2       last beat of a packet
i_inj_tuser            in     2x128   send command, read on the first beat only
o_inj_room             out    2x8     per stream and class: a maximum-size packet fits
=====================  =====  ======  ===============================================

Host ejection (two AXI4-Stream masters):

=====================  =====  ======  ===============================================
Port                   Dir    Width   Meaning
=====================  =====  ======  ===============================================
o_ej_tvalid            out    2       beat valid, per stream
i_ej_tready            in     2       beat accepted
o_ej_tdata             out    2x512   header beat, then payload
o_ej_tkeep             out    2x64    byte enables
o_ej_tlast             out    2       last beat of a packet
o_ej_tuser             out    2       framing error, on the last beat only
=====================  =====  ======  ===============================================

Host receive commands, events and interrupt:

=====================  =====  ======  ===============================================
Port                   Dir    Width   Meaning
=====================  =====  ======  ===============================================
i_cmd_tvalid           in     1       receive command valid
o_cmd_tready           out    1       receive command accepted
i_cmd_tdata            in     256     receive command
o_evt_tvalid           out    1       event valid
i_evt_tready           in     1       event accepted
o_evt_tdata            out    128     event record
o_irq                  out    1       level interrupt
=====================  =====  ======  ===============================================

The receive command and event channels carry one record per beat and have no
tlast.

AXI4-Lite slave, 32-bit data, 16-bit byte address. The protection signals
are not present. Only 32-bit aligned accesses are defined. Write strobes are
honoured per byte.

=====================  =====  ======
Port                   Dir    Width
=====================  =====  ======
i_axil_awvalid         in     1
o_axil_awready         out    1
i_axil_awaddr          in     16
i_axil_wvalid          in     1
o_axil_wready          out    1
i_axil_wdata           in     32
i_axil_wstrb           in     4
o_axil_bvalid          out    1
i_axil_bready          in     1
o_axil_bresp           out    2
i_axil_arvalid         in     1
o_axil_arready         out    1
i_axil_araddr          in     16
o_axil_rvalid          out    1
i_axil_rready          in     1
o_axil_rdata           out    32
o_axil_rresp           out    2
=====================  =====  ======

Fabric ports:

=====================  =====  ======  ===============================================
Port                   Dir    Width   Meaning
=====================  =====  ======  ===============================================
o_tx_valid             out    4       flit valid, per port
o_tx_data              out    4x512   flit
o_tx_side              out    4x6     flit sideband (below)
i_tx_ready             in     4       the MAC/PCS takes the flit (line-rate pacing)
i_rx_valid             in     4       flit valid, per port
i_rx_data              in     4x512   flit
i_rx_side              in     4x6     flit sideband
i_link_up              in     4       link status from the MAC/PCS
=====================  =====  ======  ===============================================

A transmitted flit is transferred in a cycle with ``o_tx_valid`` and
``i_tx_ready`` both high; the flit and its sideband hold until then. Received
flits have no ready signal, because flow control is by credits.

Fabric link
-----------

Sideband
~~~~~~~~

======  ======  ===============================================================
Bits    Field   Meaning
======  ======  ===============================================================
5       ctrl    control flit (never buffered, uses no credit)
4:3     vc      virtual channel: 0 request, 1 response, 2 ack
2       head    first flit of a packet
1       tail    last flit of a packet
0       pool    0 a reserved credit of this VC was spent, 1 a shared credit
======  ======  ===============================================================

Flit formats
~~~~~~~~~~~~

A data packet is a header flit followed by ``ceil(len / 64)`` payload flits.
Header and ack flits carry their fields in bits 255:0, the header CRC in bits
287:256 and zero above. The header CRC is CRC-32 with polynomial 04C11DB7,
initial value all ones, processed from bit 255 down to bit 0, without
reflection or final inversion (``brg_pkg::hdr_crc``). A receiver checks it on
every header and ack flit.

Header flit:

========  =========  ==========================================================
Bits      Field      Meaning
========  =========  ==========================================================
255:148   rsvd       zero
147:128   dst_nid    destination node ID
127:108   src_nid    source node ID
107:105   cls        traffic class
104       ordered    packet belongs to an ordered flow
103:101   opcode     0 DATA (delivered without matching), 1 MSG (tag-matched)
100:85    ctx        matching context
84:61     rank       source rank
60:29     tag        message tag
28:16     len        payload length in bytes, 0 to 4,096
15:4      pkt_id     end-to-end packet ID
3:0       gen        packet ID generation
========  =========  ==========================================================

Ack flit (VC 2, head and tail set, one flit):

========  =========  ==========================================================
Bits      Field      Meaning
========  =========  ==========================================================
255:172   rsvd       zero
171:152   dst_nid    node the acks are for (the original sender)
151:132   src_nid    acking node
131:128   count      number of valid pairs, 1 to 8
127:0     pairs      pair i in bits 16i+15:16i, packet ID in the upper 12 bits
                     and generation in the lower 4; pairs at and above count
                     are zero
========  =========  ==========================================================

Control flit (ctrl set; VC, head, tail and pool are zero and ignored):

========  =============  ======================================================
Bits      Field          Meaning
========  =============  ======================================================
255:54    rsvd           zero
53        init           the return fields are absolute free space (INIT)
52:49     init_seq       INIT sequence number
48        init_ack       acknowledges the INIT with sequence init_ack_seq
47:44     init_ack_seq   sequence number being acknowledged
43:36     hint           congestion hint of the first-hop switch (Bergamo sends 0)
35:27     ret_shared     shared credits returned, or free shared space with init
26:0      ret_rsv        per VC, reserved credits returned (VC v in bits 9v+8:9v),
                         or free reserved space with init
========  =============  ======================================================

One control flit may carry returns, an INIT_ACK and an INIT at once.

Credits
~~~~~~~

The sender of data keeps, per port, one reserved counter per VC and one shared
counter. It spends a reserved credit of the flit's VC when one is left and a
shared credit otherwise, and marks the pool bit accordingly. A VC with neither
does not send. The receiver stores the pool bit with the flit and returns the
credit to that pool when the flit leaves its buffer, or at once when it drops
the flit. Credits are conserved per port, VC and pool, and never go negative.

Bergamo's ingress has 16 reserved flits per VC and 208 shared flits. It sends
a control flit when 16 returns are pending, or 8 cycles after the first pending
return, whichever comes first. One VC can use at most 224 flits, its reserve
and the shared flits, so it keeps a 200 Gb/s link busy only while the round
trip, with the credit return delay, stays below 573 ns. Flits that wait for
their host stream also hold credits.

Packets of one VC never interleave on a link. Flits of different VCs may
interleave, and a control flit may appear between any two flits. Bergamo sends
ack flits first, then response and request flits round-robin per flit, and a
due control flit before data.

INIT
~~~~

After reset and whenever ``i_link_up`` rises, each ingress sends INIT with
sequence number 0: a control flit with init set and its free reserved space
per VC and free shared space in the return fields. Sequence 0 asks the peer to
start over. The ingress repeats its INIT every 1,024 cycles until an INIT_ACK
with that sequence number arrives. While it waits, every control flit it sends
carries the INIT, and it holds its credit returns. Within 8 cycles of the
INIT_ACK it sends a control flit without init, with the returns held meanwhile
(possibly none). Every data flit that arrives
between sending the INIT and receiving the matching INIT_ACK is dropped and its
credit is not returned, because it was sent under the old credit view. The
next data flit expected after the INIT_ACK is a head flit.

An egress answers every INIT with an INIT_ACK carrying its sequence number.
It sets (does not add) its counters from an INIT, except from a repeat of the
INIT it last applied (same sequence number other than 0), which changes
nothing. Applying an INIT abandons the packet the egress was sending (the rest
of that packet is discarded and its ID later times out), and the egress starts
again at a head flit. Data flits selected up to the cycle in which the INIT is
applied still leave from the read and CRC stages and the output queue before
the INIT_ACK, at most five after the cycle in which the INIT is on
``i_rx_valid``, and the peer drops them. It sends data only after it has seen,
since the INIT it applied, a control flit from the peer without init set,
which confirms that the INIT_ACK has arrived. Until then, and while it has
had no INIT since reset or since its link went down, it has no credits and
sends only control flits. Returns that reach an egress with no INIT applied
are ignored.

An INIT with sequence 0 that reaches an egress means the peer has reset or
its link came up. Whatever the egress state, its own ingress then closes any
open packet and sends a fresh INIT with the next sequence number from 1 to 15
in rotation (so never the number of its previous INIT), unless it is already
waiting for an INIT_ACK. An INIT
with any other sequence number never triggers a fresh INIT, so the two ends
cannot restart each other forever. A control flit that carries both the peer's
INIT with sequence 0 and the INIT_ACK that the ingress is waiting for triggers
no fresh INIT, because the peer has already applied the ingress's INIT since it
restarted.

Link down
~~~~~~~~~

While ``i_link_up`` is low a port sends nothing and ignores what it receives.
When a link goes down, the egress discards its queued packets (their IDs stay
allocated and later time out), its ack records, and its credits. The ingress
closes an open packet (see Receive path) and keeps the complete packets it
holds, which are still delivered. The port is masked from port choice within
8 cycles of the falling edge and a PORT_DOWN event is raised. When the link
comes up, PORT_UP is raised and the INIT handshake runs.

Host injection
--------------

Send command
~~~~~~~~~~~~

The command is read from ``i_inj_tuser`` on the first beat of a packet.

========  =========  ==========================================================
Bits      Field      Meaning
========  =========  ==========================================================
127:108   dst_nid    destination node ID
107:105   cls        traffic class
104       ordered    ordered flow
103:88    ctx        matching context
87:64     rank       source rank
63:32     tag        message tag
31:29     opcode     0 DATA, 1 MSG, others are errors
28:16     len        payload length in bytes, 0 to 4,096
15:0      cookie     send cookie, returned in ACK, TIMEOUT and ERROR events
========  =========  ==========================================================

A packet with a payload of ``len`` bytes is ``max(1, ceil(len / 64))`` beats
on the stream. The first beat carries payload bytes 0 to 63 (its data is
ignored when len is 0). The class is mapped to the request or the response VC
by the CLASS_VC register.

The declared length governs. A packet whose tlast comes before its declared
length is padded with zero payload flits. One whose tlast comes later is cut,
and its extra beats are accepted and discarded. Both are sent and raise an
ERROR event (LEN_MISMATCH) with the cookie. A packet with an opcode other than
DATA or MSG (BAD_OPCODE), or with a length above 4,096 (BAD_LENGTH), is
accepted from the stream and dropped with an ERROR event.

Host room
~~~~~~~~~

``o_inj_room[s][c]`` is high when class c of stream s can take a
maximum-size packet (65 flits) in full. A host that offers the first beat of a
packet only while its class's room bit is high never sees tready fall inside
that packet for lack of space, so a stalled class never blocks another class
of the same stream. tready also falls for one cycle in every packet, and while
a packet cut short by its tlast is padded. Each stream reserves room for one
maximum-size packet of the response classes, so a response class with
nothing queued always shows room, whatever the request classes hold. A host
that ignores the room bit may see tready fall inside a packet; this stalls
only that stream.

Ordering and dispatch
~~~~~~~~~~~~~~~~~~~~~

A flow is the pair (dst_nid, cls). Ordered packets of one flow are delivered
to the destination host in the order in which their first beats were accepted,
across both streams; when both streams accept a first beat in one cycle,
stream 0 is first. Unordered packets may be delivered in any order, each
exactly once.

A host packet that finds the egress port it needs held by a packet of the
other stream with more than two flits left to send, or held by that stream a
second time, claims the port, unless its stream already claims a port or the
other stream holds the room of that port (see below). A packet that claims a
port is dispatched before the other stream starts another packet on it.

A host packet that finds no egress port with room for it waits for at most
14 packets of other classes or of the other stream on its VC to be
dispatched, counting responses as well for a request, when no other packet
waits for room. Its class then holds the room of one port for its VC, and no
other packet is started on that port with that VC until the packet is
dispatched. While a request holds it, a response is started on that port only
when it fits in the unused part of the port's response reserve, so the packet
is dispatched once the port's egress buffer has sent the requests and the
responses beyond the reserve that it held.

When packets of both streams wait for room and neither stream claims a port,
the packet whose class is second to hold the room of a port waits for at most
23 packets. While the other stream claims a port and has packets waiting for
room, a packet whose class is the only one of its stream waiting for room
waits for at most 44 packets. While no packet of the other stream waits for
room, the second of two waiting classes of one stream waits for at most 29
packets, and with more waiting classes each waits in turn for the classes that
held the room before it. These counts include the packet of each class that
held the room before the waiting one. They leave out packets dispatched on
other ports while another class holds the room of a port for the same VC.
brg_host_tx, Room claims shows how the counts are made up.

Each ordered flow maps to one entry of the flow table by
``brg_pkg::flow_hash``: ``nid[11:0] ^ {4'b0, nid[19:12]} ^ {cls, 9'b0}``. Flows
that hash to one entry (aliases) share its state. An entry holds a pinned
port, an outstanding count and a frozen bit. A packet of a flow whose count is
zero takes the port chosen by port choice and pins it; otherwise it uses the
pinned port. The count rises at dispatch and falls when the packet is acked or
times out.

A packet of a frozen flow is dropped with ERROR FROZEN_DROP and its cookie. A
packet whose pinned port is down (link down or disabled) is dropped with ERROR
PIN_DOWN_DROP and its cookie, and the flow is frozen. A timeout freezes the
flow and keeps it on its pinned port even when its count reaches zero, because
count zero after a timeout no longer means that earlier packets were delivered.
Software resume clears the frozen bit. A resume with the re-pin flag also
releases the kept pin; software sets it only after confirming with the
destination that earlier packets were delivered or lost.

Port choice
~~~~~~~~~~~

An unordered packet, and an ordered packet whose flow is free to move, takes
the cheapest port that is not masked. The cost of a port is
``(depth << WQ) + (missing << WC) + (hint << WH)``, where depth is the flit
occupancy of the port's egress buffer, missing is the credit deficit summed
over VCs against the last INIT, and hint is the last congestion hint received
on the port. The weights are in ADAPT_WEIGHT. Ties go to a rotating pointer. A
port is masked while its link is down, it is disabled in PORT_ENABLE, its
credits have not been initialized, or its egress buffer cannot take the whole
packet. Ack flits use the same choice, in which a port is masked while its
link is down, it is disabled in PORT_ENABLE, its credits have not been
initialized, or its ack record queue is full. Two ack records can be sent per
cycle, to the best such port and to the next best.

End-to-end tracking
~~~~~~~~~~~~~~~~~~~

Every dispatched packet gets a packet ID and generation. The receiver acks
each delivered packet (after its last beat is accepted by the host) to the
sender NID, coalescing up to eight IDs per ack flit. It keeps a record for at
most eight sender NIDs at a time, one per ack coalescing slot. A record is
sent when it is full, when ACK_TIMER cycles have passed since its first ID, or
when its slot is needed for another sender. A packet delivered with a framing
error is not acked.

An ack whose ID is live with the same generation frees the ID, decrements the
flow count of an ordered packet and reports the cookie in an ACK event, when
enabled. An ACK event carries up to seven cookies; it is sent when it is full
or in a cycle in which no further ack joins it. An ack with a stale generation,
or with an ID outside the pool, is counted in STALE_ACK (one count per pair)
and ignored. An ack flit
whose count is above 8 is taken as 8. An ID older than TIMEOUT ticks (1,024
cycles each) is freed, its flow is frozen if it was ordered, and a TIMEOUT
event carries cookie, destination, ID and generation. The generation of an ID
advances each time it is freed, by ack or by timeout. An ID is freed exactly
once, whichever of ack and timeout comes first; the other is ignored. While
the event stream is taken, a timeout is detected within
(TIMEOUT + 1) x 1,024 + 4,096 cycles of dispatch. The timeout must exceed the
fabric's packet lifetime.

After reset, arriving acks are dropped and nothing is dispatched until QUIET
ticks have passed since the end of the init sweep, so that acks from before the
reset cannot free a new packet.

Class map changes
~~~~~~~~~~~~~~~~~

Dispatch keeps its own copy of the class map and fixes the VC of each packet
in the cycle in which it selects the packet. The packet keeps that VC to the
destination, so a packet queued before a CLASS_VC write and selected after it
travels on the new VC. Nothing after dispatch reads CLASS_VC.

Each class has an outstanding count of ordered packets, readable in
ORD_COUNT0..7. An ordered packet is counted from the cycle in which dispatch
selects it until its packet ID is freed by an ack or a timeout. A selected
ordered packet that dispatch drops (FROZEN_DROP or PIN_DOWN_DROP) is counted
until the cycle of its drop. A selected packet that dispatch puts back into its
queue and selects again later is counted once. The count is 13 bits wide and
never exceeds 4,096. CLASS_BUSY bit c is set while the count of class c is not
zero.

A CLASS_VC write is decided in the dispatch stage that selects packets, in one
cycle, against the counts of that cycle, which include an ordered packet
selected in the same cycle. Each class is decided on its own:

* A bit that leaves the class's VC unchanged has no effect.
* A bit that changes the VC of a class whose count is zero is applied. Packets
  of the class selected from the next cycle on, ordered or not, take the new
  VC. A packet selected in the cycle of the decision takes the old VC.
* A bit that changes the VC of a class whose count is not zero is refused. The
  class keeps its VC, and an ERROR event CLASS_VC_BUSY (source 14) is raised
  with the refused classes as a mask in bits 7:0 of its detail field. One
  event is raised for a write, however many of its bits are refused.

The other bits of a partly refused write are applied. Nothing is held: no
packet waits for a write, and a write never waits for an ack. The write
response of CLASS_VC is sent once the write has been decided, and a read of
CLASS_VC, CLASS_BUSY or ORD_COUNT0..7 whose address handshake follows that
response returns the state after the write. A read whose handshake comes
earlier may return the state before or after it.

To move a class with ordered traffic to the other VC, software stops ordered
injection of the class, waits until CLASS_BUSY shows the class idle (or until
it has seen the ACK or TIMEOUT events of every ordered packet of the class),
and then writes CLASS_VC. A refused write is repeated in the same way.
Unordered packets of the class may go on meanwhile.

Receive path
------------

Checks
~~~~~~

An arriving packet whose header CRC is wrong, or whose dst_nid is not
LOCAL_NID, is dropped before it is stored, its credits are returned at once,
it is counted and an ERROR event (HDR_CRC or DST_NID, source = port) is raised.
A flit that arrives without the credit its pool bit claims is dropped and
counted, no credit is returned for it, ERROR OVERRUN is raised, and the packet
it belonged to is closed as a framing error.

A packet whose header has been stored is always delivered. If its tail is lost
(link down, peer restart, an overrun body flit, or a head where a body was
expected) it is closed at the flits received so far, ERROR FRAMING is raised,
it is delivered with its own match result and tuser high on its last beat, and
it is not acked. The host sees fewer payload beats than len declares.

Host stream
~~~~~~~~~~~

A packet is delivered on host stream ``brg_pkg::stream_hash(src_nid, cls)``,
the parity of {src_nid, cls}, so an ordered flow always uses one stream.
Responses and acks never wait behind requests stalled on host ejection. A
stalled stream holds only its own requests. On the link, its requests can hold
a port's request reserve and shared credits, so requests for the other stream
on that port wait until it drains. A request starts before its tail
has arrived only if its port and VC hold no flits for the other stream. A
response starts before its tail has arrived while the other stream holds
fewer flits in the port's response queue than the VC reserve (16), because
it then keeps a reserved credit of its VC that only it uses. Otherwise a
packet starts once it is fully received. A stalled stream whose own flits
fill a port's response reserve can therefore hold a response for the other
stream on that port until the response has fully arrived, which needs shared
credits when it is longer than the reserve left to it.

Ejection format
~~~~~~~~~~~~~~~

A packet with N payload flits is N+1 beats. The first beat is the header beat:

========  =========  ==========================================================
Bits      Field      Meaning
========  =========  ==========================================================
511:291   rsvd       zero
290:259   handle     MATCHED: post cookie; UNEXPECTED: arrival stamp; else 0
258:256   status     0 NONE, 1 MATCHED, 2 UNEXPECTED, 3 HANDED_OFF,
                     4 NOT_MATCHED
255:0     hdr        the header flit fields as received
========  =========  ==========================================================

Status NONE is given to DATA packets and to every packet on the response VC.
tkeep is all ones except on the last payload beat, which keeps ``len mod 64``
bytes (all 64 when that is zero). Packets follow back to back with no idle beat
while their flits are present.

Matching
--------

A message is a request-VC packet with opcode MSG. Its key is (ctx, rank, tag).
A posted receive has the same key, where rank can be ANY_SOURCE, a 32-bit
ignore mask over the tag, and a 32-bit cookie. A set mask bit makes that tag
bit a don't-care. A message is eligible for a post when the contexts are
equal, the ranks are equal or the post has ANY_SOURCE, and
``((message tag ^ post tag) & ~mask)`` is zero. Messages carry no mask.
Contexts 0 to 255 are matched once enabled. A message to a disabled or
out-of-range context is delivered NOT_MATCHED.

The mask of a post is normalized when the command is taken. Its effective
mask is all ones when any_tag is set and the mask field otherwise, so ANY_TAG
is the mask of all ones. Everything after that uses the effective mask only:
the index the post is placed on, the unexpected list it walks, the mask stored
with it, and the compare of a CANCEL. A post with any_tag clear and a mask
field of all ones behaves exactly as an ANY_TAG post, and a post with a mask
field of zero exactly as before masks were added.

A message matches the oldest eligible posted receive of its context, which is
consumed: status MATCHED, handle = the post's cookie. With no match it is
stored as unexpected and delivered UNEXPECTED with its 32-bit arrival stamp as
handle. A post takes the oldest eligible unexpected header of its context,
which is removed, and a MATCH event carries the post's cookie and the header's
stamp; with no match the post is stored silently. Each entry is consumed at
most once. Operations of one context take effect in the order in which the
block takes them. A message is taken between the arrival of its header and its
header beat, and a receive command at or after its handshake. Operations of
one context whose windows overlap may be taken in either order, except that
messages that arrive on one port are taken in their order of arrival, and
receive commands in the order of their handshakes.

Each posted receive sits on one chain of one of four hashed indexes, and each
unexpected header on three chains and on its context's age list. The bin of
each chain is an 11-bit fold: ``fold(k)`` is the XOR of the 11-bit slices of
the 80-bit value k, starting at bit 0 (the last slice holds 3 bits).

================  ==================================  =========================
Index             Key k                               Holds
================  ==================================  =========================
exact             {8'h00, ctx, rank, tag}             posts with mask zero,
                                                      every header
ANY_SOURCE        {8'h5a, 24'h0, ctx, tag}            posts with ANY_SOURCE and
                                                      mask zero, every header
ANY_TAG           {8'ha5, 32'h0, ctx, rank}           posts with a nonzero
                                                      mask, every header
both wildcards    {8'h3c, 56'h0, ctx}                 posts with ANY_SOURCE and
                                                      a nonzero mask
================  ==================================  =========================

The mask in this table is the effective mask. A chain holds every entry of its
bin, of every context whose key folds to it. Its length is what the chain
limit counts. A message walks the four posted chains of its key, and the first
entry of a chain that is eligible under its own mask is the oldest eligible
post of that chain.

A new post walks one unexpected list, chosen by its effective mask and
any_src, and takes the first header whose key is eligible for it. Every list
is in arrival order, so that header is the oldest eligible one.

============  ===========  ====================================================
Mask          any_src      List walked
============  ===========  ====================================================
zero          clear        exact chain of (ctx, rank, tag)
zero          set          ANY_SOURCE chain of (ctx, tag)
nonzero       clear        ANY_TAG chain of (ctx, rank)
all ones      set          head of the context's age list only
other         set          the context's age list, at most AGE_WALK_LIMIT
                           (16) entries
============  ===========  ====================================================

A hashed chain holds at most 16 entries, but an age list is bounded only by
the store. When the age list of the context holds more than AGE_WALK_LIMIT
headers and none of its first AGE_WALK_LIMIT headers is eligible, the post is
not applied: the context hands off to software as at a full chain, with
reason 4 (age walk) in the HANDOFF event, and the post is reported
POST_REJECTED. The reason is 4 also when the post's chain or the posted store
is full at the same time. An age list of at most AGE_WALK_LIMIT headers is walked to its
end, and a post that finds no eligible header there is stored. An age list
walked by a post counts as a chain for the match-rate and matched-latency
targets and for the purge bound.

Masked posts lengthen the ANY_TAG and both-wildcards chains, so a context that
uses many of them reaches the chain limit, and hands off, sooner than one that
posts the same receives without masks.

Posts are ordered by a 32-bit per-context post sequence, starting at the value
given at context enable. Post a is older than post b when ``a - b`` is
negative as a signed 32-bit number. This holds while the live posts of a
context span fewer than 2^31 sequence numbers, which is a limit of the block.

A context hands off to software when an append would make a chain longer than
16 entries, when a store has no free entry, or when a post's age walk reaches
its limit as described above. The triggering operation is not
applied: a message is delivered HANDED_OFF and a post is reported
POST_REJECTED, and a HANDOFF event (before the POST_REJECTED) marks the cut.
From the cut until RESUME_DONE or CTX_DISABLE, the context's messages are
delivered HANDED_OFF and its posts are rejected. When both a full store and a
full chain apply, either reason may be given.

Receive commands
~~~~~~~~~~~~~~~~

The receive command is 256 bits wide (``i_cmd_tdata``).

========  =========  ==========================================================
Bits      Field      Meaning
========  =========  ==========================================================
255:160   rsvd       zero
159:128   mask       POST and CANCEL: tag ignore mask
127:110   rsvd       zero
109       repin      RESUME_FLOW: release the kept pin too
108       any_src    POST and CANCEL: rank is ANY_SOURCE
107       any_tag    POST and CANCEL: tag is ANY_TAG (effective mask all ones)
106:91    ctx        context
90:67     rank       POST: source rank; RESUME_FLOW: bits 19:0 are the dst_nid
66:35     tag        POST: tag; RESUME_FLOW: bits 2:0 are the class
34:3      cookie     POST and CANCEL: post cookie; CTX_ENABLE: first post sequence
2:0       op         0 POST, 1 CANCEL, 2 CTX_ENABLE, 3 CTX_DISABLE,
                     4 RESUME_CTX, 5 RESUME_FLOW
========  =========  ==========================================================

Reserved bits are ignored, and software must write them as zero. The mask
field is ignored by every command but POST and CANCEL.

CTX_ENABLE is accepted only for a DISABLED context. CTX_DISABLE takes the
context through PURGING to DISABLED, and DISABLE_DONE is raised once the
context holds no entry and every result produced for it has been delivered to
the host. A post to a context that is not ACTIVE, or is out of range, is
reported POST_REJECTED. Arrival stamps count from zero after reset, one for
each header stored as unexpected.

The purge of a context (after CTX_DISABLE, or RESUME_CTX below) removes its
entries within 700 + 6h + 4r + e + p frames of its start, whatever operations
arrive meanwhile. Here h and p are the unexpected headers and posted entries
of the context, r is the number of posted bin rows that hold entries when the
purge reaches them and e the number of entries on those rows. A frame is four
cycles plus one for each chain read beyond the second that the operation in
it needs. Purges run one at a time, and each starts within 256 cycles
of the previous one ending. DISABLE_DONE or RESUME_DONE follows within 256
frames of the later of the end of the purge and the last delivery, while the
event queue has room.

CANCEL names a post by its key as posted and its cookie: ctx, rank or
any_src, tag, effective mask and cookie. A post is named when its context,
any_src, effective mask and cookie are equal to the command's, its rank is
equal unless any_src is set, and its tag is equal in every bit that the mask
leaves clear. The cancel removes the oldest post so named and raises
CANCEL_DONE, or raises CANCEL_MISS when there is none. A cancel with any_tag
set names an ANY_TAG post, or a post with a mask field of all ones, whatever
its mask field; a cancel whose effective mask differs from the post's misses
it. A cancel for a context that is not ACTIVE, or is out of range, raises
CANCEL_MISS.

At a hand-off the context's entries stay in the stores. HANDOFF_DONE is raised
once every result produced for the context before the cut has been delivered to
the host. From the cut until HANDOFF_DONE the context is PURGING (CTX_STATE 2),
and CTX_DISABLE and RESUME_CTX raise ERROR CTX_STATE. It reads SOFTWARE from
HANDOFF_DONE. RESUME_CTX of a context in SOFTWARE removes its entries (the
purge), returns it to hardware and raises RESUME_DONE once the purge has ended
and every HANDED_OFF result has been delivered. Until RESUME_DONE the context
is PURGING (CTX_STATE 2). Its messages are delivered HANDED_OFF, its posts are
reported POST_REJECTED, and CTX_DISABLE and RESUME_CTX raise ERROR CTX_STATE.

A receive command with an op code above 5 is consumed and raises ERROR
BAD_COMMAND. RESUME_FLOW has no completion event; it takes effect within 16
cycles of being accepted, and a packet of the flow dispatched later sees it.
CTX_ENABLE of a context that is not DISABLED, CTX_DISABLE of a context that is
neither ACTIVE nor SOFTWARE, and RESUME_CTX of a context that is not SOFTWARE
raise ERROR CTX_STATE, as does any of the three for a context out of range.

Events
------

The event stream carries one 128-bit record per beat, with the type in bits
127:124. Events of one source leave in the order they were raised; the order
between sources is free. No event is lost: a source stalls while the event
queue is full. The one exception is a fabric port, which cannot stall its
link: each port queues four ERROR events, and while that queue is full a
further error of the port is counted in its counters but raises no event.
Each port also holds up to fifteen changes of its link whose PORT_DOWN and
PORT_UP events wait for the queue, and their events leave in the order of the
changes. The ports with changes waiting share one input of the event merge in
turn. A further change while fifteen wait cancels the last waiting one, so the
events of both changes are not raised and the port's EVT_LOST counts two. An
event type whose bit in EVENT_ENABLE is clear is discarded.

=======  ==============  ======================================================
Type     Name            Body fields (bits of the record)
=======  ==============  ======================================================
0        ACK             count 114:112 (1 to 7); cookie i in 16i+15:16i
1        TIMEOUT         gen 51:48, pkt_id 47:36, dst_nid 35:16, cookie 15:0
2        MATCH           stamp 79:48, cookie 47:16, ctx 15:0
3        HANDOFF         reason 19:16 (1 chain, 2 posted full, 3 unexpected
                         full, 4 age walk), ctx 15:0
4        HANDOFF_DONE    ctx 15:0
5        DISABLE_DONE    ctx 15:0
6        RESUME_DONE     ctx 15:0
7        POST_REJECTED   cookie 47:16, ctx 15:0
8        CANCEL_DONE     cookie 47:16, ctx 15:0
9        CANCEL_MISS     cookie 47:16, ctx 15:0
10       PORT_DOWN       port 1:0
11       PORT_UP         port 1:0
12       ERROR           detail 59:28, cookie 27:12, source 11:8, code 7:0
=======  ==============  ======================================================

In the events of the matching engine (types 2 to 9), every body bit that the
table does not name is zero.

The detail field of an ERROR event holds, for the fabric port errors, the VC
in bits 1:0 and, for HDR_CRC, DST_NID and the FRAMING of a dropped head, the
source NID of the flit in bits 21:2, which are not defined for the other port
errors; for host stream errors, the opcode in bits 15:13 and the length in
bits 12:0 of the command, or the destination NID for the two dispatch drops;
for receive command errors, the context in bits 15:0 and the command op in
bits 18:16; and for CLASS_VC_BUSY, the refused classes in bits 7:0. The
cookie of a CLASS_VC_BUSY event is zero.

Error codes:

====  ===============  ========================================================
Code  Name             Source field
====  ===============  ========================================================
1     HDR_CRC          port
2     DST_NID          port
3     OVERRUN          port
4     FRAMING          port
5     LEN_MISMATCH     stream
6     FROZEN_DROP      stream
7     PIN_DOWN_DROP    stream
8     BAD_OPCODE       stream
9     BAD_COMMAND      receive command channel (source 15)
10    CTX_STATE        receive command channel (source 15)
11    BAD_LENGTH       stream
12    CLASS_VC_BUSY    register block (source 14)
====  ===============  ========================================================

Registers
---------

Registers are 32 bits wide. Reserved bits read as zero and ignore writes. A
write to a read-only register completes with OKAY and changes nothing. An
access to an unlisted address completes with SLVERR; a read of it returns
zero. The reset column gives the value read once the init sweep has ended. A read and a write that arrive in the same cycle are performed write
first. Counters are 32 bits, wrap, and are read-only.

=======  ==============  ======  ==========  ==================================
Offset   Name            Access  Reset       Fields
=======  ==============  ======  ==========  ==================================
0x0000   ID              RO      0x42524754  block identifier
0x0004   VERSION         RO      0x00010001  major 31:16, minor 15:0
0x0008   CONTROL         RW      0           0: ENABLE
0x000C   LOCAL_NID       RW      0           19:0 node ID
0x0010   CLASS_VC        RW      0xF0        bit c set: class c uses the response
                                             VC (Class map changes)
0x0014   ADAPT_WEIGHT    RW      0x201       3:0 WQ, 7:4 WC, 11:8 WH
0x0018   PORT_ENABLE     RW      0xF         bit p: port p may be chosen
0x001C   PORT_STATUS     RO      0           3:0 link up, 7:4 credits initialized
0x0020   TIMEOUT         RW      0x800       15:0 ticks of 1,024 cycles
0x0024   QUIET           RW      0x800       15:0 ticks of 1,024 cycles
0x0028   ACK_TIMER       RW      0x40        15:0 cycles
0x002C   EVENT_ENABLE    RW      0x1FFF      bit t: events of type t are sent
0x0030   IRQ_CAUSE       W1C     0           bit t: an event of type t was queued,
                                             15: EVT_LOST
0x0034   IRQ_ENABLE      RW      0           bit t: cause t drives o_irq (bits
                                             12:0 and 15)
0x0038   ID_STATUS       RO      0x1000      12:0 free packet IDs
0x003C   STORE_STATUS    RO      0x20002000  13:0 free posted, 29:16 free unexpected
0x0040   STALE_ACK       RO      0           acks ignored for a stale generation
0x0044   CLASS_BUSY      RO      0           bit c: class c has ordered packets
                                             outstanding
0x0080   ORD_COUNT0..7   RO      0           12:0 ordered packets outstanding of
                                             class c, at 0x0080 + 4 c
0x0100   port counters   RO      0           port p at 0x0100 + 0x40 p, below
0x0200   ERR_COUNT       RO      0           ERROR events queued (those that
                                             EVENT_ENABLE passes)
0x0210   ERR_LAST0..3    RO      0           last ERROR record queued, bits 31:0
                                             at 0x0210 up to 127:96 at 0x021C
0x0300   CTX_SELECT      RW      0           7:0 context of the window, 31: CLEAR
                                             (write only, reads as zero)
0x0304   CTX_STATE       RO      0           1:0 state of the selected context
0x0308   CTX_NEXT_SEQ    RO      0           next post sequence of the selected
                                             context
0x0320   CTX_CNT0..8     RO      0           context counter c at 0x0320 + 4 c,
                                             below
=======  ==============  ======  ==========  ==================================

Port counters, at 0x0100 + 0x40 p plus:

=======  ==========  =========================================================
Offset   Name        Counts
=======  ==========  =========================================================
0x00     RX_PKT      data packets stored
0x04     RX_ACK      ack flits stored
0x08     CRC_ERR     packets dropped for header CRC
0x0C     NID_ERR     packets dropped for dst_nid
0x10     OVERRUN     flits dropped for credit overrun
0x14     FRAMING     packets closed as framing errors
0x18     TX_PKT      data packets sent
0x1C     TX_ACK      ack flits sent
0x20     TX_CTRL     control flits sent
0x24     DISCARD     packets discarded on link down or peer restart
0x28     EVT_LOST    events of the port not raised because its ERROR queue
                     or its fifteen waiting link changes were full (Events)
=======  ==========  =========================================================

CONTROL.ENABLE gates the host injection streams and the ports: while it is 0,
the injection streams accept nothing and every port is held as if its link
were down. PORT_DOWN and PORT_UP follow the link as gated by ENABLE. Clearing
ENABLE raises PORT_DOWN for every port whose link is up, and setting it raises
PORT_UP for every such port. Link changes while ENABLE is 0 raise none. The
receive command channel, the ejection streams and the registers work
regardless. LOCAL_NID must be set before ENABLE.

IRQ_CAUSE bit t is set when an event of type t is queued for the event stream.
Bit 15 (EVT_LOST) is set when any port counts an EVT_LOST, and does not depend
on EVENT_ENABLE. A write of one clears a bit, but a setting condition in the
same cycle leaves it set. ``o_irq`` is high while ``IRQ_CAUSE & IRQ_ENABLE`` is
not zero.

Writes under traffic
~~~~~~~~~~~~~~~~~~~~

Every register write takes effect without waiting for traffic. CLASS_VC
follows Class map changes. For the other registers that steer packets, the
table gives what a write in mid-traffic does to packets accepted before it and
to those accepted after it. Where the table says the order is free, a packet
accepted a few cycles before or after the write may see either value.

.. list-table::
   :header-rows: 1
   :widths: 16 48 36

   * - Register
     - Packets accepted before the write
     - Packets accepted after the write
   * - LOCAL_NID
     - A packet keeps the src_nid written into its header at admission. Its
       acks come back addressed to that NID, so after a change they are dropped
       as DST_NID errors and the packet times out, which freezes its flow if it
       is ordered. No packet is misdelivered.
     - Headers carry the new value. Ack flits sent from the write on carry the
       new value, and arriving packets and acks are checked against it. The
       order is free around the write.
   * - PORT_ENABLE
     - A packet already in the egress buffer of a port that is disabled is
       still sent on it. A packet not yet dispatched avoids the port. An
       ordered packet whose flow is pinned to it is dropped with PIN_DOWN_DROP
       and its flow frozen, as for a link down.
     - The same. A disabled port is masked for port choice and for ack records.
   * - ADAPT_WEIGHT
     - A packet already dispatched keeps its port, and an ordered flow keeps
       its pin.
     - Port choice uses the new weights. The order is free around the write.
   * - TIMEOUT
     - The new value applies to every live packet ID from the scanner's next
       visit, within 4,096 cycles. A lower value can time out packets still in
       the fabric. An ID found timed out before the write is freed even if the
       new value is higher.
     - The same.
   * - QUIET
     - Read only until the quiet time after reset ends, so a write during it
       moves its end and a later write has no effect.
     - No effect until the next reset.
   * - ACK_TIMER
     - Applies to the coalescing slots already open: a slot whose first ID is
       older than the new value is flushed as if its timer had expired.
     - The same. The order is free around the write.
   * - EVENT_ENABLE
     - Applies to events as they are merged into the event queue, and events
       already in the queue are sent. A freed ID joins an ACK event only while
       bit 0 is set at its free, and an ACK event still open when the bit is
       cleared is discarded at the merge.
     - The same. The order is free around the write.
   * - CONTROL.ENABLE
     - Clearing it stops both injection streams from the next cycle, inside a
       packet too, and holds every port down. Packets in the egress buffers are
       discarded and their packet IDs time out, and the ack records queued at
       the ports are discarded. An ordered packet pinned to a port is dropped
       with PIN_DOWN_DROP and its flow frozen. Other accepted packets wait in
       the injection buffers, and a packet being received is closed as a
       framing error.
     - Nothing is accepted while it is 0. Setting it lets the streams go on,
       also inside a packet, and brings the ports up through the INIT handshake
       before dispatch uses them.

Context counters
~~~~~~~~~~~~~~~~

Each of the 256 matching contexts has nine counters. Software reads them
through a window. CTX_SELECT names the context, and the counter registers,
CTX_STATE and CTX_NEXT_SEQ then read that context. A window read completes once
its data is available. Read data follows the address handshake by four cycles
for a counter, by at most ten for CTX_STATE and CTX_NEXT_SEQ, and by two for
every other register.

=======  ============  ========================================================
Offset   Name          Counts
=======  ============  ========================================================
0x0320   POST          posts taken
0x0324   MSG           messages taken
0x0328   MSG_MATCH     messages that matched a post
0x032C   POST_MATCH    posts that took an unexpected header
0x0330   UNEXP         unexpected headers stored
0x0334   NOT_MATCHED   messages delivered with status NOT_MATCHED
0x0338   HANDOFF       hand-offs (HANDOFF events)
0x033C   CANCEL        cancels taken
0x0340   REJECT        rejected commands (POST_REJECTED events and ERROR
                       CTX_STATE of the context)
=======  ============  ========================================================

CTX_STATE reads 0 DISABLED, 1 ACTIVE, 2 PURGING or 3 SOFTWARE (handed off).
CTX_NEXT_SEQ reads the post sequence that the context's next post would take.
Both are read from the context table when the read is made.

Every counted operation has one counting cycle, in which the register block
receives its increment. For a NOT_MATCHED delivery this is the cycle after the
host takes the packet's last beat. The block takes up to three increment sets in every cycle, without
back-pressure and without losing one. They are one set from the matching
engine (any counters of one context other than NOT_MATCHED) and one
NOT_MATCHED delivery from each ejection stream, and all three may name the
same context.

A window counter read whose address handshake is in cycle a returns the count
of every operation counted before cycle a. An operation counted in cycle a or
later is not included. An increment is therefore visible to a read taken in
the cycle after its counting cycle. The context selection of the read is the
one in CTX_SELECT in cycle a.

The counters are zeroed by the init sweep after reset, and the counters of one
context by a write to CTX_SELECT with CLEAR set, which also selects that
context. A clear whose write handshake is in cycle w removes the counts of the
operations counted before cycle w, and operations counted in cycle w or later
count from zero. CLEAR is honoured only when byte 3 is written. A write without
byte 0 clears the context already selected.

Reset
-----

``i_rst_n`` is sampled on the rising edge of ``i_clk``. While it is low, and
after it rises until the internal init sweep ends (fewer than 5,000 cycles),
every tready of the host injection and command channels, the AXI4-Lite ready
signals and the event and ejection valids stay low, received flits are ignored
and no flit is sent. An access presented in the first cycle after reset ends
is held by its ready signal and completes after the sweep. All control state is
reset or swept, the per-context counters and post sequences included. Other
RAM contents are not. After the sweep the ports come up through
the INIT handshake once ENABLE is set, and dispatch waits for the quiet time.

The block has one clock domain, so there is no reset of part of the block. A
reset of one of two connected blocks is seen by the other as a peer restart.

Performance targets
-------------------

=======================================  ====================================
Figure                                   Target
=======================================  ====================================
injection, idle port with credits        host first beat to fabric first flit
                                         within 14 cycles unordered, 16 ordered
ejection without matching                fabric first flit to host header beat
                                         within 10 cycles
ejection with matching                   16 cycles with chains of at most 2
                                         entries, 36 cycles at 16 entries
match rate                               one decision per 4 cycles over 64
                                         contexts with chains of at most 2
ejection stream                          a beat in every cycle in which tready
                                         is high and a complete packet for the
                                         stream waits, outside a packet
                                         started before its tail, which the
                                         stream follows at the pace of its
                                         flits, while ack records can leave;
                                         with more remote senders than the
                                         eight ack coalescing slots, only
                                         while two ports that are not masked
                                         for ack records each take an ack
                                         record in the cycle it is offered and
                                         no two ack records sent one after the
                                         other are for one sender
adaptive injection                       at least 95% of 588.8 Gb/s offered
                                         (uniform, unordered) delivered over
                                         20,000 cycles with one port's credit
                                         return cut to a quarter
dispatch                                 one packet per cycle for both streams
                                         together, full host rate in two-flit
                                         packets
=======================================  ====================================

The chains of the matching figures include masked posts, and an age list
walked by a post counts as a chain.

Limits
------

- The timeout must exceed the fabric's packet lifetime; ordering after a
  timeout relies on it only through the kept pin described above.
- The live posts of one context must span fewer than 2^31 post sequence
  numbers.
- The link round trip must stay below the INIT repeat period of 1,024 cycles;
  a repeated INIT with sequence 0 that arrives after the egress was confirmed
  is taken as a new start-over.
- Each ingress port holds at most eight packets closed by a synthetic tail and
  not yet ejected. While all eight are waiting, further flits of a VC that
  needs a close are dropped with their credits returned, and a head lost this
  way raises ERROR FRAMING.

brg_host_tx: host injection
===========================

brg_host_tx takes packets from the two host injection streams, builds their
header flits, holds them in one buffer per stream with eight linked class
queues, and dispatches them to the egress ports through two copy engines, one
per stream. Dispatch makes at most one decision per cycle for both streams. It
takes a packet ID from brg_e2e, a port from brg_adapt or from the flow table,
and room in the chosen egress buffer, or it drops an ordered packet whose flow
cannot be sent.

The unit is split into the sub-modules below. The file list is
``rtl/host_tx/host_tx.f``.

==========================  ===================================================
Module                      Contents
==========================  ===================================================
brg_host_tx                 stream instances, dispatch, events, port write
                            merges
brg_host_tx_pkg             descriptor, beat, pipeline entry and release types
brg_host_tx_front           skid buffer, command decode, header build, writer,
                            slot cache, space accounting, room bits, enqueue
                            register (one per stream)
brg_host_tx_queue           class queues: descriptor RAM, packet links,
                            prefetched heads, rewind (one per stream)
brg_host_tx_engine          copy engine: buffer walk, slot free, header stamp,
                            egress write (one per stream)
brg_host_tx_merge           port write merge: the flits of both engines for
                            one egress port, in decision order (one per port)
brg_host_tx_dispatch        order tags, head selection, flow lookup, port
                            choice, decision, flow table update, drop events
brg_host_tx_events          merge of front-end and drop events into the event
                            FIFO
==========================  ===================================================

Storage
-------

Each stream has the tables below. Slot numbers are 8 bits.

=================  ===========  ==============================================
Table              Size         Access per cycle
=================  ===========  ==============================================
flit buffer        256 x 512    brg_ram_2p. One write (writer), one read
                                (engine), both from registers.
flit link          256 x 8      flops, indexed by slot. The slot of the next
                                flit of the packet, written with the flit,
                                read by the engine.
descriptor         256 x 98     brg_ram_2p, indexed by header slot. One write
                                at the header write, one read by the fetch.
packet link        256 x 8      flops, indexed by header slot. One write at
                                enqueue, one read by the fetch.
free slots         256          brg_free_list. One take (writer), one free
                                (engine).
class heads        8 x 2 x 98   flops, the two oldest untaken descriptors of
                                each class
=================  ===========  ==============================================

The descriptor holds header slot, flit count, response VC bit, ordered bit,
order tag, admission count, flow, dst_nid, cookie, and the space the packet
took from the response pool and from shared space. The admission count is a
9-bit count of the packets admitted on the stream. A stream holds fewer than
256 packets, so the count orders any two of them. The response VC bit is
written at admission and replaced by dispatch when it selects the packet (see
Class map).

Front end
---------

Every accepted beat enters a two-entry skid buffer, so ``o_inj_tready`` is the
buffer's not-full flag gated by ``i_run``, ``CONTROL.ENABLE`` and reset. The
command is decoded as the beat is accepted. A first beat with a good command
gets its flit count (the payload flits of ``len`` plus the header), and an
ordered one gets its order tag (see Ordering).

The writer works from the head of the skid buffer. A good first beat is
admitted when its whole packet fits (see Space). The header flit is built from
the command and written in that cycle, with ``src_nid`` from LOCAL_NID, the
ordered bit from the command and packet ID and generation zero. The first
beat stays in the skid buffer for one more cycle and becomes payload flit 0,
so the host sees tready low for one cycle per packet. Payload flits follow at
one per cycle as beats arrive.

The declared length governs. When tlast comes before the declared payload is
complete, the remaining payload flits are written as zero, one per cycle, and
ERROR LEN_MISMATCH is raised when the tlast beat is taken. When the last
declared payload flit comes from a beat without tlast, ERROR LEN_MISMATCH is
raised and the beats up to tlast are taken and discarded. A zero-length packet
is one beat, whose data is not used. A command with an opcode other than DATA
or MSG raises BAD_OPCODE, one with a length above 4,096 raises BAD_LENGTH, and
its beats up to tlast are taken and discarded with nothing written. The detail
field of these events is ``{16'b0, opcode, len}`` and the source is the stream
number.

Slots are linked ahead. The writer holds up to three free slots in a small
cache and takes one from the free list in every cycle in which it holds fewer
than three and the free list has one, so the take depends on registers only.
The oldest slot of the cache is the spare, where the next flit is written, and
the second one is written with it as the link to the next flit. Every
write uses the spare. A flit that is not its packet's last needs the second
slot as well, and the link of a last flit is not used. Writing a packet at one
flit per cycle keeps two slots in the cache. When the free list has run empty,
a returned slot reaches the writer a cycle later than a take in the cycle of
the write would, which costs rate only while nearly every slot is in use. An
engine follows a packet at one flit per cycle by taking the next read address
from the link flops at the slot it reads, and it never reads a link that is
not yet written.

The writer writes the flit at the head of the skid buffer, the header flit or
a padding flit to the spare in every cycle in which it has one, and the write
counts only when the flit is taken. The spare is neither linked nor read until
then, so the other writes are never seen, and the write port does not wait for
the admission decision. The flit and its link are written from a write stage
register in the next cycle.

Space
-----

Space is reserved for a whole packet when its first beat is admitted and
returned a flit at a time as its engine reads the flits. One slot is the
writer's spare, so 255 slots are shared out as below.

==================  ======  ===============================================
Pool                Flits   Used by
==================  ======  ===============================================
class reserve       8 x 16  its own class, taken first
response pool       65      response classes (CLASS_VC bit set), taken next
shared              62      any class, taken last
==================  ======  ===============================================

A packet takes from its class reserve first, then a response packet from the
response pool, and then from shared space. The amounts taken from the response
pool and from shared space are kept in the descriptor. The engine returns each
flit it reads to shared space while the packet still holds some, then to the
response pool, and last to the class reserve, so a change of CLASS_VC never
unbalances the counters.

The space must come back per flit. A request class has its own 16 flits and
the 62 shared ones, and its room bit asks for 65. Were space returned per
packet, a request packet of more than 29 flits (13 in the same class) would
hold the room bit of the next packet low until its last read, and the host
would wait at every such packet. Returned per flit, the room bit rises while
the engine is still a few flits behind the writer.

A first beat is admitted when the free class reserve, the free response pool
(for a response class) and the free shared space together hold its flits,
which is exactly when the split above succeeds.

``o_inj_room[s][c]`` is high when the same sum reaches 65 plus the flits of the
first beats accepted into the skid buffer but not yet admitted. It is computed
from registers in the current cycle. The front end reads the class map from
a registered copy of the map that dispatch applies, and LOCAL_NID from a
registered copy of the register, so a change of either reaches the admission
one cycle later. A first beat
offered while the bit is high is admitted as soon as it reaches the head of
the skid buffer, because only the packets ahead of it can take space in the
meantime and those are already counted. Tready then falls inside the packet
only for the header cycle, and while a packet ahead of it that was cut short by
its tlast is padded. A response class with nothing queued always shows
room, because requests never use the response pool. A host that ignores the
room bit waits at the head of the skid buffer until space is returned, which
stalls that stream only.

Class queues
------------

Each class queue is a list of packets in admission order. The writer registers
its enqueue, and in the next cycle the queue writes the descriptor at the
packet's header slot and, when the class already holds a packet, sets the
packet link of the previous tail to the new header slot. A link is written only
behind a live tail, so a slot that has been freed is never written.

Dispatch sees the oldest untaken packet of each class, held with the next one
in a two-entry head register per class. A packet that arrives while nothing
older of its class waits in the RAM goes straight into the head register in
the cycle after its header write. Otherwise a fetch reads its descriptor from
the RAM, one fetch per stream per cycle chosen round-robin among classes with
room in the head register. The fetch address is kept per class, and after a
fetch the next address is the packet link of the fetched packet. A class
refills one entry two cycles after dispatch takes one, so one class on one
stream can be taken every second cycle, which is what two-flit packets need.

Dispatch takes a head when it selects it, before the decision. When the
decision fails the class is rewound: its head register is cleared, a fetch
returning in that cycle is dropped, and fetching starts again at the failed
packet with every uncommitted packet of the class counted as unfetched.

Ordering
--------

Ordered packets of one class are dispatched in the order in which their first
beats were accepted, across both streams. This is kept with a 10-bit order tag
per class rather than a FIFO of stream numbers. A good ordered first beat
takes the next tag of its class in the cycle it is accepted, stream 0 before
stream 1. Dispatch keeps the next tag to commit per class and a speculative
copy that advances when an ordered head is selected. An ordered head is
eligible only when its tag equals the speculative copy. The tag space covers
twice the buffer, more than the ordered packets of a class that both streams
can hold, so equality is unambiguous. Commands that are dropped at the front
end take no tag.

The oldest ordered packet of a class is always at the head of its own class
queue once the older unordered packets ahead of it have left, because every
ordered packet ahead of it in its queue has a lower tag. The rule cannot
deadlock.

Dispatch pipeline
-----------------

=======  =================================================================
Stage    Action
=======  =================================================================
S0       The oldest class head of each stream whose path can proceed, in
         two levels of preference, then a choice of stream. The head is
         taken from its queue.
S1       Flow lookup request for an ordered packet (result in S3) and port
         choice request with VC and flit count (result in S2).
S2       Port check: which ports can take the packet in S3, and the port
         from brg_adapt or the next usable one. Registered.
S3       Decision on the flow lookup result, the ID and the engines: send,
         drop or fail. Engine start, ID take, egress allocation, class
         commit. Flow table update from a flop in the next cycle.
=======  =================================================================

A head can proceed in S0 when its class queue shows it, no choice of its
stream is in S1, its class did not fail in the previous cycle, its engine is
predicted free at S3, it is not an ordered head predicted to be pinned to a port that the other stream claims or to the port
of a room claim on its VC that is not its own (see below), and either it is
ordered and holds the next speculative tag, or it is unordered, an ID was
offered in the previous cycle and some open port showed room for it in the
previous cycle. A port is open to a head when it is up, the other stream
holds no port claim on it, and no other class holds a room claim on it for
the head's VC. An ordered head without a predicted pin waits while no port is
open to it. An unordered head that is its stream's ready room waiter can
proceed without room while no room claim stands and some port that is up is
not claimed by the other stream (see Room claims). The engine prediction assumes that
the choice of the same stream in S2 or S3, if any, is sent. Choices of one
stream are at least two cycles apart, so the two streams alternate at full
rate. When both streams have a head that can proceed, the stream that alone
holds a port claim is chosen, and otherwise the stream not granted last.

The flags of each head are formed a cycle ahead from registers, so that S0
only combines registered bits and picks. Each class queue shows, besides its
head, the head it will show in the next cycle if the head is not taken now:
the head itself, or the descriptor fetched or bypassed into an empty head
register. From it dispatch registers the ordered bit, the room check against
every open port, whether an open port exists for an ordered head without a
predicted pin, the predicted pin (below), the age order against each other head of its stream from
the admission counts, and three compares of the order tag, with the speculative
tag, with the speculative tag plus one and with the committed tag. In S0 a
select from registered bits applies the update of the speculative tag made in
the previous cycle: the committed tag after a failure, plus one after an
ordered selection of the class, otherwise unchanged. A head taken in a cycle
is not selectable in the next, because its stream is then in S1, so its stale
flags are never used.

Each stream takes the oldest of its heads that can proceed, by admission
count, in two levels of preference. First come heads whose class has an
ordered head on the other stream that waits for its tag, at most in every
other grant of the stream while other heads can proceed, so that they cannot
hold the others back, and then all others. A head whose pin or flow is that of
the other stream's choice in S1 proceeds like any other. Its decision comes
one cycle after that choice's, and when the other engine then reads its last
flit of the port, the packet starts beside it through the port write merge.

Dispatch predicts pins from a table of 32 flows with packets out. An ordered
send enters its flow with its port and a count of one, or adds one to the
count and sets the port when the flow is present. An ack or timeout from
brg_e2e for the flow, taken from the same signals that brg_ord_tbl receives,
subtracts one, and the flow leaves at zero. A new flow takes a free entry, or
the entry at a rotating pointer. The table sees only the sends and acks while
it holds a flow, so a flow can leave while it still has packets out. The
table steers only, and the decision takes the pin from the flow lookup.

S2 checks every port against the state that the decision of S3 in the same
cycle leaves behind. A port is usable when it is up, has room for the whole
packet on the packet's VC once the flits that S3 allocates on it in this cycle
are counted, and the other engine has at most one flit of it left to read in
the next cycle, counting the packet that S3 starts on that engine, and the
other stream holds no claim on it (see Port claims), and no other class holds
a room claim on it for the packet's VC (see Room claims). The port is
the one from brg_adapt, or, when that port is not usable, the next usable port
after it in port order. The usable flags of all ports and this port are
registered for S3. When the ordered choice in S1 has a predicted pin, the
choice in S2, which is of the other stream, takes a usable port other than
that one when there is one, so that its engine does not hold that port when
the choice in S1 is decided.

In S3 a packet is sent when its engine is free (idle, or reading its last flit
this cycle), an ID is offered, and its port was found usable in S2, is still up
and is not claimed by the other stream or, on the packet's VC, by the room
claim of another class. The port is the flow's pinned port for
an ordered packet whose flow is busy, otherwise the port found in S2. When the
other engine reads its last flit of that port in this cycle, the packet starts
behind it. An idle engine then reads the header in the same cycle, beside that
flit, and the port write merge holds one of the two back (see Port write
merge). The packet starts with a delay instead, its header read a cycle late,
when the merge of the port could otherwise overflow. An ordered packet of a frozen
flow is dropped with FROZEN_DROP. One whose pinned port is down is dropped with
PIN_DOWN_DROP and the flow is frozen. A drop needs a free engine, which walks
the packet to free its slots and return its space, and a free drop event
register. An ordered packet that is sent presents an update with the port to
pin in the next cycle.

The flow lookup answers with the table as it stood in the request cycle, so
it leaves out the updates of the two choices ahead, which are decided in the
two cycles after the request. Dispatch forwards them itself. The flow of a
choice is compared with that of the choice in S3 while it is in S1 and again
in S2, and in S3 each registered match is combined with the update that the
earlier choice presents. A matching send makes the flow busy on the port of
that send, the newer of two winning, and a matching freeze makes it frozen.
Decrements and resumes reach the lookups that follow, so a flow may stay
pinned two cycles longer than its count requires. A FROZEN_DROP writes no
update. Its lookup may predate a resume that the table has taken since, and a
freeze written from it would undo the resume, so only a PIN_DOWN_DROP of a flow
that is not frozen freezes it. An ack cannot be forwarded
the same way, because the result gives whether the flow is busy and not its
count, so dispatch cannot tell whether the ack empties the flow.

A choice that is neither sent nor dropped fails, and the failure is acted on
from a register in the next cycle. Every younger choice of the same class and
stream in S1, S2 and S3 is killed, and its class queue is rewound to the
failed packet. S0 selects the class on neither stream in that cycle.

The other stream's choices of the class are killed as well only when the
failed choice or a killed choice of its own stream is ordered. Only ordered
choices carry order tags, and the speculative tag runs ahead of the committed
tag by exactly the ordered choices of the class in S1, S2 and S3. Such a
failure kills every younger choice of the class on both streams, rewinds the
class queue of each stream involved to its oldest killed or failed packet,
and returns the speculative tag to the committed tag. A failure that kills
no ordered choice leaves the speculative tag and the other stream's choices
as they are, because no order tag is taken back. Unordered packets of one
class on different streams are not ordered against each other, so order
within a class queue and within the ordered tags is kept in both cases.

Port claims
-----------

A choice that fails with its engine free and an ID offered, while the other
engine holds the port it needs, can claim that port for its class. The port it
needs is the pinned port of a busy flow, and otherwise the port found in S2,
or any port when S2 found none usable. The failure claims the port when the
other engine has more than two flits of it left to read, or when the class
failed this way before and has not committed since. A failure behind a
shorter hold claims nothing at first, because a choice that merely follows the
other engine's packet by a cycle goes at its retry, and a claim would cost the
other stream's next choices on the port. A stream holds at most one claim, and
a port that the other stream claims is not claimed again.

While the claim stands, the other stream starts no packet on the port. S2
does not find it usable for that stream, S3 does not send there, and the port
is not open to that stream's heads in S0 (see Dispatch pipeline). S0 therefore
holds that stream's ordered heads that are predicted to be pinned to the port
or have no other open port, and its unordered heads that find room on no
other open port, instead of letting them fail on it again and again. A failure of an unordered choice of
that stream does not kill the claimant's choices, and an ordered choice of
that stream that is older than the claimant's and of its class has already
committed, so the claimant is decided behind the other engine's packet. When both
streams have a head that can proceed, the stream holding the only claim goes
first. The claim ends when its class commits a packet, which is the packet
that failed, because the class was rewound to it.

The claiming packet therefore waits for at most the packet that the other
engine reads on the port when the claim is made, and the assertions check that
the other engine reads no more than one maximum packet there while a claim
stands. They also check that, while every port that is up is claimed by the
other stream, at most two unordered choices of a stream fail, which are the
choices selected before the claim reached the head flags, and that the
speculative tag of each class equals the committed tag plus its ordered
choices in S1, S2 and S3 and a failed ordered choice under rewind. Without the claim, the stream on the port could select its next packet
ahead of its engine's last flit, decide it in the cycle in which the port
frees, and keep the port for as long as it has packets. A claim never blocks
its own stream, so two claims never wait on each other.

Room claims
-----------

A head is selected only when a port can take its whole packet, so a long
packet can wait behind short ones that take each few flits as the egress
frees them. A packet of 65 flits never sees 65 free flits while two-flit
packets of any class or stream on its VC keep the buffer full. Room waiters
and a single room claim bound that wait.

Each stream has at most one room waiter, a class with a count of the
selections made for other heads that can take its room. A stream without one
takes as its waiter the class of a choice that fails in S3 for room alone, or
else the class of its oldest unordered head that is valid but shows no room on
its VC. A stream that holds a port claim takes only the class of that claim,
from a failure for room alone. A choice fails for room alone when its engine
is free, an ID is offered, its flow is neither frozen nor pinned to a down
port, and its target port is up, is not held by the other engine, is not
claimed by the other stream, and lacked room for the packet in S2. The target
port is the pinned port of a busy flow, otherwise the port found in S2, and
when S2 found none, the port that is up and not claimed by the other stream
with the most room on the packet's VC.

The count rises by one for every selection in S0 of another head, of either
stream, on the waiter's VC. Responses take the shared space of the egress
buffer (see brg_egress, Room), so the count of a request waiter also rises for
selections on the response VC. The waiter is ready at 8. It is cleared when
its class commits a packet, or when a map write moves its class to the other
VC, after which the class counts again from its head or its next failure.

While no room claim stands, the unordered head of a ready waiter can proceed
in S0 without room. Its choice, or the ordered choice of a ready waiter,
claims the room of its target port for its VC when it fails for room alone,
its VC is the one the map gives its class, no room claim stands, and the other
stream holds no port claim on that port. When both streams have a ready
waiter, the stream that did not hold the last room claim claims first, unless
the stream that held it holds a port claim.

While the room claim stands on port P and VC V, no other class of either
stream starts a packet on P with V. S2 does not find P usable for them, S3
does not send there, and P is not open for V to the heads of other classes,
so their room flags leave it out. S0 holds ordered heads of V that are
predicted to be pinned to P, and those without a predicted pin while P is
the only port open to them. The
claimant's class sees P as usual. While a request claim stands, a response
starts on P only when it fits in the unused part of P's response reserve
(``i_egr_rsp_spare``). The room flags and S2 take the smaller of P's response
room and that figure, and S3 checks the figure registered in S2, which covers
a choice that was in S2 when the claim was set. The claim ends when the class
commits a packet, when P goes down, or when a map write moves the class to
the other VC. A later failure of the class then claims again.

=================  =========  ================================================
Port               Direction  Meaning
=================  =========  ================================================
i_egr_room         input      room of each port for each data VC, from
                              ``o_room`` of brg_egress
i_egr_rsp_spare    input      unused part of each port's response reserve,
                              from ``o_rsp_spare`` of brg_egress
=================  =========  ================================================

No two claims wait on each other. A port claim is not set on a port
on which the other stream holds the room claim, and a room claim is not set on
a port that the other stream claims. A room claimant waits only for the egress
of its port. A port claimant waits for the packet that the other engine reads
on the port and then, when it is short of room, for a room claim of its own
stream, which takes only the port claim's class as its next waiter and does
not give way to the other stream while it holds the port claim. A stream gives
way to the other stream's ready waiter only while it holds no port claim,
which that waiter could be waiting for, so every chain of waits ends at an
egress buffer.

A packet that finds no room therefore waits for at most the selections of
other heads counted by its waiter shown in the table, and then for the egress
of its target port.

==========================================  ==================================
Part of the wait                            Counted selections of other heads
==========================================  ==================================
until its head flags show it                at most 2
count of the waiter                         8
from its ready choice to its failure in S3  at most 4
while its room claim stands                 none on its target port and VC
==========================================  ==================================

The bound of each case is made up of these parts, in counted selections of
other heads on the packet's target port, and each claim that it waits for
adds its claimant's packet.

=================================================  =======  ==================
Case                                               Bound    Made up of
=================================================  =======  ==================
the only waiter                                    14       2 + 8 + 4
the second to claim of the waiters of both         23       2 + 8 + 4, 4 to
streams                                                     the first claim,
                                                            1, 4
the waiter of one stream while the other stream    44       2 + 8, two claims
holds a port claim and waits                                of 14 + 1, 4
the second of two waiting classes of one stream,   29       14 + 1, 14
the other stream not waiting
=================================================  =======  ==================

A stream is refused the claim for the other stream's ready waiter only while
that waiter is ready, and the other waiter's ready choice fails within 4
selections, so the second claim follows the first claimant's packet and 4
more selections. A stream that holds a port claim is not refused, and claims
for at most its current waiter and its port claim's class before the port
claim ends.

A second waiting class of a stream starts its count only when the first
commits, as the oldest unordered head without room or the first class to
fail for room alone, so with more waiting classes each waits in turn for the
claims of the waiters taken before it. Selections on other ports while an
earlier claim of the same VC stands are not counted in these bounds, and are
limited by the time that claim waits for its egress. A map write that moves
the class to the other VC starts its wait again.

A request claim waits for the egress of P to send the request flits it held
when the claim was set and the response flits beyond the reserve. Responses
that start on P meanwhile stay within the reserve, so the request room of P
does not fall while the claim stands, and rises to 127 flits once those flits
have left. A response claim gets its flits once the responses already
allocated on P have left, because requests hold at most 127 of the 192 flits.
The assertions check that no other class is started on P with V while the
claim stands, that a response started on P under a request claim fits in the
reserve, that an unordered head selected without room is its stream's ready
waiter while no room claim stands, and that the room of P on V does not fall
in a cycle that follows no allocation on P.

Class map
---------

Dispatch holds the class map that CLASS_VC shows and fixes the VC of every
packet in S0, from the map as it stands in that cycle. The response VC bit of
the selected descriptor is replaced there, so the port choice request of S1,
the room check of S2, the egress allocation of S3 and the sideband the engine
writes all use the VC of the select. The room flag of an unordered head is
formed a cycle ahead for both data VCs, and S0 takes the one of the map. The
front end uses its copy of the map only to split the space of an admitted
packet (see Space).

=====================  =========  ============================================
Port                   Direction  Meaning
=====================  =========  ============================================
i_class_wr_valid       input      one-cycle pulse, a CLASS_VC write
i_class_wr_map         input      the eight bits of that write, after its
                                  byte strobes
o_class_wr_done        output     one-cycle pulse, the write has been decided
o_class_wr_refused     output     with ``o_class_wr_done``, the classes
                                  refused
o_class_map            output     the map, bit c set for the response VC
o_ord_count            output     13-bit ordered count of each class
i_flow_dec_cls         input      class of the ordered ID freed by
                                  ``i_flow_dec_valid`` (from brg_e2e)
=====================  =========  ============================================

Each class has a count of its ordered packets outstanding. The count lives in
dispatch, because the selects, drops and rewinds that move it are all made
there and the decision needs it in the cycle of the select. brg_e2e returns
the class of every ordered ID it frees with the flow decrement, from the class
field of its record, which the ID take writes from S3. The count of a class
changes as below, where t is the cycle of the event.

==========================================  ========  =======================
Event                                       Change    Seen by the decision
==========================================  ========  =======================
ordered packet selected in S0               +1        in t itself, then in
                                                      the count from t + 1
ordered packet dropped in S3                -1        from t + 1
failure in S3, acted on in t + 1: the       -1 each   from t + 2
failed ordered packet and every killed
ordered choice of its class
ordered ID freed in F1 of brg_e2e           -1        from t + 2
==========================================  ========  =======================

A packet that is killed or fails takes back its select, and is counted again
when it is selected again, so it is counted once. A sent packet stays counted
until the free pipeline frees its ID, which happens exactly once per ID under
the live and generation check, so an ack and a timeout of one ID decrement once.
The decrement of a free comes from the register of brg_e2e that also gives
the flow decrement, in the cycle after F1 in which F2 writes the freed
generation, and the count takes it at the end of that cycle. An ordered packet
is therefore counted up to the write that frees its ID. The decrements known from registers (rewinds
and frees) are summed first, and the select and the drop of the cycle pick one
of three sums formed beside each other.

In every cycle the count of class c equals the ordered IDs of class c taken in
S3 in earlier cycles less those freed in F1 two or more cycles before, plus the
valid ordered choices of class c in S1, S2 and S3, plus one when the failure
acted on in this cycle is that of an ordered packet of class c.

An ordered head is not selected while the count of its class is 4,096 (bit 12
set). All packet IDs are then live or about to be freed, so the head would
find no ID, and the count stays at or below 4,096.

A write is registered from the input and decided in the next cycle, in S0.
For each class whose bit changes, the class is busy when its count is not zero
or an ordered packet of the class is selected in this cycle. A busy class is
refused and keeps its VC, an idle class takes the new VC from the next cycle
on. A packet selected in the cycle of the decision takes the old VC. The
decision, with the refused classes, is registered into ``o_class_wr_done`` and
``o_class_wr_refused`` in the same edge that updates ``o_class_map``. Nothing
waits for a write, and a write waits for nothing.

Engines
-------

An engine copies one packet at a time. It decides a read in one cycle and
issues it from its read register in the next, so the buffer returns the flit
two cycles after the decision. A packet that starts on an idle engine has its
header read decided in the decision cycle. One that starts while the engine
decides the last flit of the previous packet, or with a delay, has its header
read decided in the next cycle, so an engine copies back to back at one flit
per cycle. The address of each following flit is the link of the slot in the
read register, read from the link flops. Every slot is freed from a register
in the cycle after its read is decided, which is the cycle of the read, and
one flit of the packet's space is returned with it.

Cut-through: when a packet starts while the writer is still writing it, the
engine decides the read of flit k only once the writer has written more than k
flits. The write stage puts the flit in the buffer in the cycle after the
writer counts it, and the read follows the decision by a cycle, so the read
never meets the write of its row. The header is always written before its
packet can be selected. Whether the
packet is still being written is recorded at the start by comparing header
slots, which is safe because the header slot is freed only by the engine's own
header read, and the record is cleared when the writer leaves the packet.

The read data goes to the write merge of the packet's port without a
register, next to the sideband of the output stage. For the header flit, the
packet ID, generation and ordered bit are filled in on the way. The egress
computes the CRC. The sideband is ctrl 0, the packet's VC, head and tail, and
pool 0 (the egress sets the pool). The output stage also carries the behind
bit of the packet, which the merge reads with the header. A packet starts on
a port only when the other engine has no flit of that port left to read after
the current cycle, so the only flits of two packets that meet on a port are
the last flit of one and the header of the next.

Port write merge
----------------

Each egress port takes one host flit per cycle, so a merge per port stands
between the two engines and ``o_egr_wr_*``. It takes up to one flit from each
engine in a cycle and writes one to the egress. While it holds no flit, a lone
flit passes straight through, unregistered as it comes from the buffer. Any
other flit is written into a queue of ``MERGE_DEPTH`` (8) entries of flit and
sideband, and the queue's oldest entry goes to the egress in every cycle.
Eight entries keep every-packet-ordered traffic at one packet per cycle. With
six, a start that could fill the merge was delayed often enough that 16 flows
per stream took 0.994 packets per cycle at one seed of four at the top.

Two flits of one cycle are ordered as their packets were decided. A flit that
is not a header continues a packet already on the port and goes first. Two
headers meet only when the earlier packet has one flit, and the later one,
which started beside that flit, carries the behind bit and goes second.
Dispatch sets the bit when it starts a packet on an idle engine while the
other engine reads its last flit of the port, which is the only case in which
a header is read in the same cycle as a flit of the other engine on one port.
Packets therefore stay whole and in decision order on every port, on both VCs.

The queue grows only in a cycle with two flits, one flit a cycle over the
rate of the port, and shrinks by one in every cycle in which the port gets no
new flit. The count of held flits, from a register, reaches dispatch. A
header read beside the other engine's last flit enters the queue two cycles
after its decision, and the count shows it a cycle later, so dispatch adds to
the count the headers that it started beside another flit on the port in the
two previous cycles. When that sum is ``MERGE_DEPTH`` or more, a packet that
would start beside the other engine's last flit starts with a delay instead,
so the queue never holds more than ``MERGE_DEPTH`` flits.

Events
------

The two front ends and the drop path each hold one event register. A full
register stalls its source, which is the writer for the front end and drop
decisions for dispatch. The registers are merged round-robin into a four-entry
event FIFO. Events of one stream leave in the order they were raised, because
a drop event and a front-end event of the same stream are granted oldest
first.

Latency and rate
----------------

On an idle block the header flit of a packet whose first beat is accepted in
cycle 0 is on ``o_egr_wr_valid`` in cycle 8, ordered or not, because the
port write merge passes a lone flit straight through. The cycles are:
skid buffer (1), header write (1), enqueue register and head bypass (1), S0
to S3 (3), read register (1), buffer read (1). This
leaves 6 cycles of the unordered and 8 of the ordered injection target for the
egress.

With both streams at full rate in two-flit packets, dispatch takes one packet
per cycle, whatever the classes. The table below gives the dispatches in the
1,000-cycle window of the unit tests, which need 996.

=============================  =========================  ==========
Test (``unit/host_tx``)        Traffic                    Dispatches
=============================  =========================  ==========
throughput 1                   unordered                  1,000
throughput_one_class 1         unordered, one class       1,000
throughput_ordered 1           half ordered, ack in the   999
                               cycle of the update
throughput_ordered 10          the same, seed 10          997
throughput_ordered_ack4 1      the same, ack 4 cycles     999
                               after the update
throughput_ordered_ack16 1     the same, ack 16 cycles    999
                               after the update
throughput_ordered_ack16 5     the same, seed 5           999
=============================  =========================  ==========

Two packets decided in consecutive cycles, which are of the two streams, can
take one port: the second starts beside the first one's last flit, and the
port write merge holds one of the two flits back. A choice therefore fails only
when its port has no room, is down or claimed, or its engine is late, and
ordered packets of busy flows keep their pinned ports at full rate. Over seeds
1 to 12 the three ordered tests give 997 to 1,000 dispatches each. With every
packet ordered on 32 flows shared by both streams, ``ordered_flows`` gives
2,996 to 3,000 of 3,000 at seeds 1 to 3, against the 2,988 that the target
allows, and the merge of a port held at most 8 flits in ``merge_port``.

Design decisions
----------------

* The order FIFO of stream numbers is kept as per-class order tags, which give
  the same order with one compare per head.
* Each stream takes its oldest head that can proceed, by admission count,
  rather than its classes in turn. Taken in turn, the heads of a stream leave
  out of admission order, the order tags of both streams advance unevenly,
  and with ordered flows shared by both streams a stream is left more often
  with no head that can proceed.
* The pin table holds 32 flows. A flow with packets out that the table does
  not hold is predicted free, and its choice fails when it meets the other
  stream's choice on its pinned port, so the table is sized for traffic over
  32 flows at full host rate.
* Head flags are formed a cycle ahead, so that the preference levels and the
  age order add no compare to the path from the head registers and S1 through
  selection into the class queues and the order tags.
* Space is reserved per packet at admission rather than per flit, so a host
  that keeps to the room bits sees tready low inside a packet only in the
  header cycle and while a packet cut short by its tlast is padded, and a
  host that ignores them waits at a first beat. It is
  returned per flit read, shared space first, so that the room bit of the next
  packet rises before the engine has finished the previous one.
* The response pool is 65 flits in addition to the class reserves, leaving 62
  shared flits.
* When the port from brg_adapt cannot take the packet in S3 (the other engine
  holds it, or its room fell), the next usable port is used, so two engines
  that agree on the cheapest port do not halve the rate.
* A packet may follow the other engine's packet on a port with its header read
  beside that packet's last flit, so after a two-flit packet of one stream, a
  packet of the other stream for the same port, such as the next ordered
  packet of the same flow, can be dispatched in the next cycle without making
  its engine late for the stream's next packet. The port write merge absorbs
  the extra flit. Reading the header a cycle late, as is done when the merge
  is nearly full, makes the next choice of the stream fail when it comes a
  cycle after this one.
* The merge lets a lone flit pass unregistered while it holds nothing, which
  keeps the latency of the unit at 8 cycles. A registered merge would add a
  cycle to every host flit.
* ``tkeep`` is not used. Zero-length packets are one beat.
* The event source of host injection errors is the stream number. The detail of
  a drop event is the destination NID.

Hazards
-------

=============================================  =================================
Hazard                                         Resolution
=============================================  =================================
Two packets of one flow in S1 to S3            The first one's update is
                                               presented the cycle after its
                                               decision, which is the cycle of
                                               the second one's result at the
                                               latest, so the second sees the
                                               pin and count.
Allocation of S3 not yet in the egress room    S2 counts the flits that S3
when S2 checks the port                        allocates on each port in the
                                               same cycle.
Head taken, then the decision fails            In the next cycle, kill younger
                                               choices of the class, rewind
                                               its queues and keep it from
                                               selection for that cycle.
Descriptor fetch returning into a rewound      Fetch dropped by a cancel flag
class
Head taken in the cycle its next flags are     Its stream is in S1 in the next
formed from it                                 cycle, so the stale flags are
                                               not used.
A stream selects its next packet before its    A choice of the other stream
engine's last flit and takes its port again    that failed on the port claims
                                               it (see Port claims).
Speculative tag updated in the cycle the       Compares with that tag, that
flags are formed                               tag plus one and the committed
                                               tag, one picked in S0.
Engine reads a flit the writer has not         Cut-through check against the
written                                        writer's flit count
Flit counted by the writer and still in the    The read follows its decision
write stage                                    by a cycle, as the write
                                               follows the count
Link of a freed slot overwritten while the     A freed slot returns to the
engine waits for the next flit                 writer behind the spare, which
                                               is the next flit's slot, so it
                                               is written only after that flit
                                               has been counted and its read
                                               decided
Two engines on one port                        Port not usable while the other
                                               engine has more than its last
                                               read left on it; a header read
                                               beside that read is put second
                                               by the port write merge
Port write merge full                          A start beside the other
                                               engine's last flit is delayed
                                               while the held count and the
                                               two previous such starts on
                                               the port reach MERGE_DEPTH
Slot reused while its packet is still read     Slots freed only by the read;
                                               links written only behind a
                                               live tail
Drop and front-end events of one stream        Oldest granted first
=============================================  =================================

Timing
------

Before the changes below, ``make synth UNIT=brg_host_tx`` missed 575 MHz by
358 ps. The decision cycle took the ID offer, the port from brg_adapt, the
egress room and the flow lookup result into the engine start, the ID take and
the rewind of a failed choice, whose kill of the choice just selected ran back
through head selection into the fetch address of the class queues.

* The port check moved to S2. The port from brg_adapt, the egress room with
  the allocation of S3 counted, and the other engine's hold are resolved there
  and registered, so the lookup result in S3 only selects a registered flag.
* A failure rewinds its class from a register in the next cycle, and selection
  skips that class in that cycle, so no kill depends on the arbiter output.
* Head selection takes the ID offer of the previous cycle. The decision checks
  the live one.
* The writer's enqueue is registered, which took the front end's
  admission decision into the fetch address, and the engines free slots and
  return space from a register a cycle after the read, which took the decision
  into the free list and the space counters.

In the full design the worst path ran from the flow update register through
the flow table's forwarding of that update and back into the decision, which
missed 575 MHz by 674 ps in ``make synth``. The flow table now answers from
registers, and dispatch forwards its own updates of the two cycles that the
answer leaves out from flow matches registered in S1 and S2 (see Dispatch
pipeline). S3 checks every port for up, usable and free of the other engine
before the lookup result picks one, so the result passes only the pin select,
the port select and the final AND of the decision.

The front end missed 575 MHz in the full design on paths that its unit met
alone. From the skid buffer's read pointer through the class decode and the
admission into the slot take of the free list the slack was -576 ps, from
CLASS_VC in the register block into the same take -73 ps, and from the read
pointer into the space counters -123 ps. The front end was changed as below,
with no change of latency.

* The writer takes free slots into a three-entry cache, and writes its spare in
  every cycle in which it has a flit, so the slot take and the buffer write
  port depend on registers only.
* The writer registers its enqueue, which the queue registered before.
* The skid buffer is part of the front end, with its head in a register.
  Admission compares the packet's flits with the free space of its class, the
  sum behind the room bits. The split and the counter updates are formed beside
  it, and the admission only selects them.
* The front end reads the class map and LOCAL_NID from copies in its own
  registers.

In ``make synth UNIT=brg_host_tx`` the worst front end path after these
changes, from the response pool counter through the split to the enqueue
register, has 309 ps of slack, and the worst path in the free list, from its
fresh-slot counter into its recycled-slot RAM, 813 ps. The full-design
synthesis includes these changes (Synthesis and layout, Full design).

The enqueue register adds one cycle to the latency of the unit.

Head selection per stream with its preference levels had lengthened the path
from the S1 register through selection into the class queues, which missed
575 MHz by 94 ps in the full design. Head selection now takes its flags from
registers formed a cycle ahead (see Dispatch pipeline). The order tag, room,
flow and pin compares sit before those registers, and the path through
selection passes the select of the tag update, the request, the preference
levels, the arbiter of each stream and the choice of stream. The table gives
``make synth UNIT=brg_host_tx NUM_CORES=2`` before and after the change, with
slack after fanout repair unless marked raw.

===============================================  ============  ============
Figure                                           Before        After
===============================================  ============  ============
cells                                            106,122       122,182
area (um2)                                       26,527        28,624
worst slack                                      289 ps        305 ps
worst slack raw                                  18 ps         76 ps
worst dispatch path, register to register        367 ps        402 ps
===============================================  ============  ============

Before the change the worst path ran from a front end pool counter to
``o_inj_room``, and the worst dispatch path from the room hint register
through selection to the speculative order tags. After it the worst path runs
from an engine's remaining count to the read row register of the flit buffer,
and the worst dispatch path from the S1 register through selection into the
fetch address of a class queue. Before fanout repair the worst path runs from
``i_flow_lk_busy`` through the decision and the engine start to the
freed-slot register. The flags, the pin table and the per-stream selection
add 16,060 cells. The full-design synthesis includes this selection. In
``make synth`` on the full design the worst path of the whole design,
+107.28 ps after fanout repair, runs from the S1 register of the dispatch to
the view register of a class queue of stream 1 (Synthesis and layout, Full
design).

The class map and the ordered counts add to dispatch the map, the counts and
the room flags of both data VCs. In ``make synth UNIT=brg_host_tx NUM_CORES=2``
the unit then has 142,046 cells and 30,500 um2, and its worst slack, 219.98 ps
both raw and after fanout repair, is on the path from a front end pool counter
to ``o_inj_room``. The worst dispatch path, register to register, from the S1
register into the next-head register of a class queue, has 325 ps, and the
path from an engine's remaining count through the drop decision into the
ordered count 368 ps. The select and the drop of the cycle pass only the last
select of the count.

The port write merge keeps off the decision path. Its count and the record
of headers started beside another flit are registers. The full flag of each
port is a short sum and compare of those registers, formed beside the pinned
and chosen port, so S3 adds only its select by the port to the delay. The
queue entries are written from the stamped read data through one select
between the engines, with enables from registers, and the output passes one
more select, between the head entry and the lone flit, on its way to
``o_egr_wr_data``.

Registered macro ports
~~~~~~~~~~~~~~~~~~~~~~

The address, write data and enables of a macro come from flops, so that the
wires to macros spread over the die have a cycle of their own. The table lists
the pins of each table of a stream and what drives them.

=============  ==============================  ===============================
Table          Pins                            Driven by
=============  ==============================  ===============================
flit buffer    write enable, address, data     write stage register of the
                                               front end
flit buffer    read enable, address            read register of the engine
descriptor     write enable, address, data     enqueue register of the front
                                               end
descriptor     read enable, address            fetch arbiter over the eight
                                               classes, and the fetch address
                                               register of the granted class
=============  ==============================  ===============================

The flit buffer used to be written from the writer's registers through the
flit select, and read at an address that the engine chose in the cycle of the
read, from the packet started by the decision, the header of a delayed start,
or the link held in the read data of the previous flit. That read data passed
the row select and the engine's address select on its way to the address pins
of all 18 macros of the buffer, and the decision reached the same pins. The
link now sits in flops beside the buffer, so a word is the flit alone and the
buffer takes 16 macros. The engine's decision and address select end at its
read register, and the write stage adds a register in front of the write
pins. The read register adds a cycle, which the engine's output register gave
back. That register is gone, and the read data is stamped and sent to the
egress port, which registers it. The write stage adds none, because a read
follows its decision by a cycle as a write follows the writer's count. The
latency and the rate of the unit are unchanged.

The descriptor RAM keeps its read in the cycle of the fetch. The fetch arbiter
and the fetch address select reach the 4 macros of the table, two in each row.
A registered fetch would return a descriptor a cycle later, and a class would
refill one entry three cycles after dispatch takes one, below the rate that
two-flit packets of one class need.

The front end and the engine were synthesized alone with ``make synth
UNIT=<module> NUM_CORES=2``. ``brg_host_tx_front`` gives 11,536 cells and
340 ps of slack after fanout repair, from the response pool counter to
``o_room``. ``brg_host_tx_engine`` gives 1,296 cells and 790 ps, from
``i_cur_count`` to ``o_go``, and 970 ps from ``i_start_valid`` to a register.
``make synth UNIT=brg_host_tx NUM_CORES=2`` gives 144,662 cells, 30,559 um2
and 40 fakeregfile_128x64 macros, against 122,182 cells and 44 macros before.
The worst slack after fanout repair is 272 ps, from a response pool counter
of the front end to ``o_inj_room``. Counted for the flit buffer, the worst
path from a register to a macro pin has 1,253 ps, from the engine's read
enable register, and the worst path from a macro to ``o_egr_wr_data`` 1,032
ps against the 348 ps output delay.

With the port claims, the age order and the pin table of 32 flows, ``make
synth UNIT=brg_host_tx NUM_CORES=2`` gives 157,620 cells, 32,226 um2 and 40
fakeregfile_128x64 macros, with no failing endpoint. The worst slack, 270 ps
both raw and after fanout repair, is on the path from a response pool counter
of the front end to ``o_inj_room``. The worst dispatch path, register to
register, runs from the S1 register through selection into the ordered count
with 339 ps, and the worst path of a class queue, into its next-head register,
has 329 ps.

Verification
------------

The unit testbench in ``dv/unit/host_tx`` drives both streams with random
commands, lengths, gaps, bad commands and early or late tlast, and uses
stand-ins for brg_e2e (an ID counter that wraps its generation during a run),
brg_ord_tbl (an associative model that answers two cycles after the request
with the entry as it stood in the request cycle, with random acks or acks a
chosen number of cycles after the take, timeouts and resumes, each ack and
timeout also presented to the unit as brg_e2e presents it to brg_ord_tbl, and
a freeze or timeout presented in the cycle of a resume applied after it),
brg_adapt (a rotating port) and the egress rooms. It checks every
packet against its own model: sent exactly once or dropped with the right
event, header fields, ID and generation, VC and sideband, payload with padding
and cuts, the allocation before each packet, no interleaving on a port,
ordered packets of each class in first-beat order, pinned ports and frozen
flows, events with cookie and source, latency and the dispatch rate. A packet
of a flow that still has packets out must take the port of the newest one,
whether or not the lookup result showed it.

========================  ====================================================
Test                      Case
========================  ====================================================
random                    mixed traffic, room-aware host
random_noncompliant       mixed traffic, host ignores the room bits
random_backpressure       few IDs, small egress rooms, slow event consumer
latency                   single packets on an idle block, budget 8 and 10
throughput                both streams at full rate in two-flit packets
throughput_one_class      the same with one class
throughput_ordered        the same with half the packets ordered
throughput_ordered_ack4   the same, with acks 4 cycles after the update at
                          the earliest
throughput_ordered_ack16  the same, with acks 16 cycles after the update at
                          the earliest
stream_rate               both streams at full rate in packets of 1 to 64
                          payload flits on request classes, ports paced near
                          line rate, room-aware host, at least 0.97 flits per
                          cycle per stream, headers included
alternate                 one ordered flow alternating streams with stream 0
                          held by a long packet, and same-cycle first beats
host_room                 request class blocked by zero egress room while a
                          response packet on the same stream gets in
room_contract             buffers held full by slow egress, room-aware host
                          never sees tready low inside a packet past the
                          header cycle
room_pending              a maximum packet offered right behind a two-flit
                          one that is not yet admitted must wait for room
drops                     frozen flows and pinned ports going down
drop_alias                one flow entry at full rate on both streams under
                          two aliasing classes while its pinned port goes down
                          and up, so that packets follow a pin-down drop one
                          and two cycles later
reset                     reset in mid-traffic, a first beat offered in the
                          first cycle after reset, tready low until run
resume_race               a resume 0 to 8 cycles after the first beats of one
                          or two packets of a flow frozen by a pin-down drop
                          or a timeout, or about to be frozen, with the pinned
                          port enabled before, in the cycle of the resume or
                          left disabled
resume_random             resumes, ports disabled and enabled, acks and
                          timeouts at random under traffic on six flows
class_vc_select           a CLASS_VC write decided in each cycle from two
                          before to three after the select of an ordered
                          packet, with the next packet of its flow and an
                          unordered packet of its class
class_vc_random           random class map writes under ordered and
                          unordered traffic with drops, timeouts and
                          rewinds; every count, answer and VC checked
                          against a model of the count events
class_vc_full             one class held at 4,096 ordered packets
                          outstanding: its ordered heads wait, a write is
                          refused, and every packet drains after the acks
starve_port               one port up and held by maximum packets of one
                          stream, ordered or not, with more queued; one
                          packet of the other stream waits for at most two
                          of them, for each stream on each port
ordered_flows             both streams at full rate in two-flit ordered
                          packets over 32 flows that both share, acked 13 to
                          48 cycles after the take; at least 2,988
                          dispatches in a 3,000-cycle window
room_starve               one port drained at 0.68 flits per cycle, or four at
                          0.05, one stream flooding two-flit unordered packets
                          of class 0 and the other offering one 65-flit
                          packet of class 0, for each stream; at most 14
                          packets of other heads leave on its port between
                          its first beat and its header
room_ordered              the same with the long packet ordered and pinned to
                          the only port by an unacked packet of its flow, the
                          flood unordered on class 0 or ordered on class 1
room_class                one stream flooding two-flit packets of response
                          class 7 and offering one 65-flit packet of response
                          class 6, same bound
room_review_serial        one port drained at 0.20 flits per cycle, one
                          stream flooding class 0 and the other offering
                          three 65-flit packets of classes 1, 3 and 4; at
                          most 14 packets ahead of each
room_review_remap         one port at 0.68, a flood of request class 0 and
                          response class 7, and a 65-flit packet of class 3
                          moved to the response VC by a map write while it
                          holds the room claim; it leaves, and class 0 leaves
                          on the port from 1,000 cycles after the write
room_review_pair          one port at 0.68, both streams offering a 65-flit
                          packet of class 0 under floods of both streams,
                          the last claim with stream 0; at most 14 and 15
                          packets ahead
one_port_shared           one port up at a time, both streams sending one- and
                          two-flit packets of all classes, a quarter ordered;
                          every packet leaves within the phase and headers
                          leave each port in the order of the ID takes
room_response             a shared egress buffer with the response reserve,
                          one port at 0.68, one stream flooding two-flit
                          requests and responses, or responses alone, and
                          the other offering a 65-flit request; at most 14
                          requests ahead, and in all at most 14 and half of
                          65 plus the response flits that the egress sent
                          while it waited
merge_port                one port up in turn, both streams offering packets
                          of one and two flits, a quarter ordered, each
                          stream on four classes of its own; headers leave
                          each port in the order of the takes, packets whole,
                          and both engines write the port in one cycle at
                          least once per port
========================  ====================================================

The two resume tests and their checks are described in the Top-level
verification document (Resume race at the unit level).

The order in which events of one stream leave is not checked by these tests.

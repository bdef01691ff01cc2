brg_ingress: fabric receive port
================================

brg_ingress is instantiated once per fabric port (parameter ``PORT``). It
registers every arriving flit, checks header CRC and destination of head and
ack flits, stores good data flits in a 256-flit buffer shared by the two data
VCs, keeps per-VC and per-stream queues in that buffer for brg_eject, keeps
ack flits in an ack record queue beside the buffer for brg_e2e, feeds match
requests to brg_mctl, and returns credits to the peer through the own egress.
It also runs the receive side of the INIT handshake.

The file list is ``rtl/ingress/ingress.f``.

==================  ==========================================================
Module              Contents
==================  ==========================================================
brg_rx_pkg          flit descriptor type, link event marks and data VC indices
                    of the read interface (also used by brg_eject)
brg_ingress         instances and the counter register
brg_ingress_parse   input register, link edges, control flits, header CRC,
                    destination and stream hash (stage 1)
brg_ingress_pkt     stage 2 register, packet state per VC, store and drop
                    decision, synthetic tails, counters, match requests
brg_ingress_link    INIT handshake, credit accounting, control flit contents
brg_ingress_evt     ERROR event queue, waiting close events, lost events
brg_ingress_buf     flit RAM copies, phantom slots, queues and links, read
                    ports
brg_ingress_ack     ack record queue
brg_ingress_mreq    match request queue
brg_ingress_slots   slot free list with one free per read port
==================  ==========================================================

Parameters
----------

============  =======  ========================================================
Name          Default  Meaning
============  =======  ========================================================
BUF_FLITS     256      flit slots
VC_RESERVE    16       reserved slots per VC, the rest (208) is shared
PORT          0        port number, in match requests and in ERROR events
============  =======  ========================================================

Pipeline
--------

=====  =======================================================================
Cycle  Action
=====  =======================================================================
0      Flit on ``i_rx_*``. It is taken only while ``i_run`` and
       ``i_link_up`` are high.
1      Input register. A control flit leaves here on ``o_rx_ctrl_valid``.
       The CRC tree, the destination compare and the stream hash
       (``stream_hash(src_nid, cls)``) are computed from the register.
2      Decision: credit check, header checks, packet state. A stored data
       flit takes the slot the free list offers, is linked onto its queue and
       goes to the write register of the flit RAM. A stored ack flit goes to
       the write register of the ack record queue. A request-VC MSG head
       pushes its match request.
3      The flit is written into both RAM copies. The queue shows the flit to
       brg_eject (``o_ej_q_valid``), which can read it in this cycle. An ack
       record is written into the RAM of the ack record queue and, when that
       queue holds nothing older, into its output queue.
4      An ack record from cycle 3 is on ``o_ack``.
=====  =======================================================================

A head flit on ``i_rx_valid`` in cycle 0 is therefore readable in cycle 3,
within the 4 cycles allowed. Control flits are never buffered and take no
credit. An INIT_ACK whose sequence equals the last INIT sent ends the INIT
state (see below).

Buffer and queues
-----------------

=================  =============  =============================================
Table              Size           Access per cycle
=================  =============  =============================================
flit RAM           2 x 256 x 512  two brg_ram_2p copies, both written (stage
                                  3, from the write register), each read by
                                  one read port
slot free list     256            brg_ingress_slots, one take, two frees
phantom slots      8              bit map, one take, two frees
link slot          264 x 9        flops, two writes, four reads
link descriptor    264 x 13       flops, two writes, four reads
queue state        4 queues       registers: count, tail count, head slot,
                                  head descriptor, tail slot
ack record RAM     224 x 173      brg_ram_2p, one write (stage 3), one read
=================  =============  =============================================

There are four queues in the buffer, one per data VC and host stream. Each is
a linked list. The link entry of a slot holds the slot
number and the descriptor of the next flit in its queue, so that advancing a
head is a single lookup: the new head and its descriptor come from the link
entry of the old head, and no second table read is chained behind the first.
A descriptor holds head, tail, synthetic-tail and MSG bits, the match ticket,
and the pool bit of the credit the flit took. The link entry of every queue
head is looked up from the registers in every cycle, four lookups in all, so
that a read only selects the lookup of its queue.

The slot free list keeps the slots that were never used in a counter and the
freed ones in one 256-entry queue (brg_fifo_ram) per read port. A take uses a
fresh slot first, then the queue of read port 0, then that of read port 1.

Queue state per queue is kept in registers, so brg_eject sees the head
descriptor, whether the queue is empty (``o_ej_q_valid``) and whether it holds
a tail (``o_ej_q_done``, which means the packet at the head is complete)
without reading the buffer. ``o_ej_q_below_reserve`` compares the count of
each stream's response queue with VC_RESERVE straight from the count
register. The count includes synthetic tails.

For the request queue of each stream the buffer also gives the ticket of the
flit behind the head (``o_ej_q_succ_ticket``), read from the link registers
of the head slot, and two flags registered with the head:
``o_ej_q_head_succ`` is high for one cycle after a read replaced the head by
that flit, and ``o_ej_q_head_app`` after an append or a synthetic tail became
the head. brg_eject uses them to look up a match result a cycle before the
message reaches the head. The ticket has no meaning while the queue holds
fewer than two flits.

Read ports
----------

The buffer has one read port per host stream, each with its own copy of the
flit RAM, so that both brg_eject engines can read the same buffer at full
rate. Engine ``s`` reads only the queues of stream ``s``, so the two ports
never read the same queue. Ack flits are not kept in the buffer and take no
read port, so ``o_ej_rd_grant`` is high in every cycle. An engine requests a
port only while its prefetch buffer for this port has room, so a stalled host
stream never holds the port. Read data and its descriptor appear on the
port's ``o_ej_rd_*`` one cycle after the request.

A flit is written into the RAM copies from a register in the cycle after it
was stored, which is the first cycle in which it can be read. A read of a
flit whose write is still in the register would return the old word of the
RAM, so it returns the register instead. Each cycle the head slot of every
queue is compared with the slot in the write register, and a read selects the
compare of its queue and registers the choice. The read data of the port then
come from a copy of the write register taken in the same cycle.

When a flit leaves the buffer, its slot is freed and its credit becomes a
pending return to the pool its pool bit names in the following cycle, one per
read port. A synthetic tail frees its phantom at once and returns nothing.

Ack record queue
----------------

An ack flit that passes its checks is kept as a record of 173 bits: its
dst_nid, src_nid, count and pairs (bits 171:0 of the flit) and the pool bit of
its credit. The reserved bits 255:172 are zero by the flit format and are not
kept, so they are zero on ``o_ack``. The queue holds 224 records, the ack
reserve (16) and the shared pool (208). A record holds its credit until it
leaves the queue, so the credits never let more ack flits into it than that.

The record is registered after stage 2 and written into a brg_ram_2p at the
write pointer in the next cycle, so that the RAM's write enable, address and
data come from flops, with only the reset gating the enables. When the RAM
holds no older record and no RAM read is in flight, the record also goes
straight into a three-entry output queue of registers, which drives
``o_ack_valid`` and ``o_ack``, and the read pointer passes it. Otherwise the RAM is read at the read pointer. The read enable is a
register, formed a cycle ahead from the RAM count and the output queue count
as they will be after the cycle, and the read data enter the output queue one
cycle after the read. With ``i_ack_ready`` high the queue gives brg_e2e one
record per cycle.

When brg_e2e takes a record (``o_ack_valid`` and ``i_ack_ready``), its credit
becomes a pending return to the ack reserve or the shared pool, as its pool
bit names, in the following cycle.

Brg_eject read interface
------------------------

====================  ===  ========================  ==========================
Port                  Dir  Width                     Meaning
====================  ===  ========================  ==========================
o_ej_q_valid          out  2 VCs x 2 streams         queue holds a flit
o_ej_q_done           out  2 VCs x 2 streams         queue holds a tail, so the
                                                     head packet is complete
o_ej_q_meta           out  2 VCs x 2 streams x 12    head flit descriptor
                                                     (``rx_meta_t``)
o_ej_q_below_reserve  out  2 streams                 response queue holds fewer
                                                     flits than VC_RESERVE
o_ej_q_succ_ticket    out  2 streams x 8             ticket of the flit behind
                                                     the request queue head
o_ej_q_head_succ      out  2 streams                 request queue head was
                                                     replaced by that flit at
                                                     the last clock edge
o_ej_q_head_app       out  2 streams                 request queue head was set
                                                     by an append at the last
                                                     clock edge
i_ej_rd_req           in   2 streams                 engine of this stream reads
i_ej_rd_vc            in   2 streams x 1             0 request, 1 response
o_ej_rd_grant         out  2 streams                 read port free this cycle
                                                     (high in every cycle)
o_ej_rd_valid         out  2 streams                 read data valid
o_ej_rd_meta          out  2 streams x 12            its descriptor
o_ej_rd_data          out  2 streams x 512           flit as received
====================  ===  ========================  ==========================

An engine may request only the queue of its own stream, only while that queue
is not empty and only while its grant is high. A request with the grant low
reads nothing. The head descriptor seen in a cycle is the one of the flit
that a request in that cycle reads. After a read the queue shows its next
flit in the following cycle, so one queue can be read on every cycle.

``rx_meta_t`` holds, from the most significant bit: head, tail, err (this
entry is a synthetic tail and carries no data), msg (a request-VC MSG head)
and the 8-bit ticket of that message.

Checks and drops
----------------

Stage 2 first finds the pool the flit claims (its VC's reserve, or the shared
pool when the pool bit is set) and checks it against the credits the peer may
hold. A pool is exhausted when the flits stored under it plus its pending
returns reach its size. A flit that claims an exhausted pool is an overrun.
Otherwise the flit is taken or dropped as below.

=============================  ==============================================
Flit                           Action
=============================  ==============================================
overrun                        dropped without return, ERROR OVERRUN; an open
                               packet of its VC is closed; the rest of its
                               packet is dropped
head, CRC wrong                packet dropped, returned, ERROR HDR_CRC
head, dst_nid not LOCAL_NID    packet dropped, returned, ERROR DST_NID
head, good                     stored, opens the packet unless it is a tail
body of an open packet         stored
body of a dropped packet       dropped, returned
body with no packet open       dropped, returned, ERROR FRAMING, the rest of
                               its packet is dropped
head while a packet is open    the open packet is closed, the head is then
                               taken as above
ack flit                       single flit; same CRC and dst_nid checks on
                               the ack layout, stored in the ack record
                               queue
ack flit without head or tail  dropped, returned, ERROR FRAMING
VC 3                           dropped, ERROR FRAMING
=============================  ==============================================

"Returned" means its credit becomes a pending return at once. Every data flit
that arrives while INIT is pending is dropped with no return and no event.

Synthetic tails
---------------

A packet whose head is stored is never dropped. When its tail is lost (link
down, peer restart, an overrun body, or a head where a body was expected) the
ingress appends a synthetic tail to the packet's queue and raises ERROR
FRAMING. A synthetic tail takes no RAM slot and no credit. It occupies one of
eight phantom slots (numbers 256 to 263), which exist only in the link tables,
and is released when brg_eject reads it. Because a head where a body was
expected must be stored behind the synthetic tail in the same cycle, the
buffer accepts a synthetic tail and a flit in one cycle, chaining the flit
behind the synthetic tail when both go to the same queue.

A close that finds no free phantom stays pending until brg_eject releases one.
While a close is pending on a VC, every flit of that VC is dropped with its
credit returned, and a head dropped this way raises ERROR FRAMING and counts as
framing, so a good packet can be lost when more than eight closed packets wait
for ejection in one port. The head whose arrival makes the close is one of
them when no phantom is free in that cycle. Link down and peer restart close
both data VCs in successive cycles, the request VC first, and their ERROR
events leave in the same order when no flit event is raised between them.

Link down closes the open packets two cycles after the falling edge, after the
flits already in the pipeline, and drops nothing else: complete packets stay
queued and are ejected.

Credit returns
--------------

Per pool (three reserves and the shared pool) the ingress keeps the number of
stored flits that took a credit from it and the number of returns not yet
sent. ``o_cr`` shows the pending returns. ``o_cr_due`` is raised when 16 or
more returns are pending, or in the eighth cycle after the oldest unsent
return became pending. In a cycle with ``i_cr_sent`` high, exactly the values
shown on ``o_cr`` are subtracted, and returns that arise in that cycle stay
pending. Up to four returns arise in a cycle (one per read port, one from the
ack record queue and one drop), so under full load the 16-return rule can fire
before the eight-cycle rule.

INIT
----

INIT starts with sequence number 0 once ``i_run`` and ``i_link_up`` are both
high after reset, and on every rising edge of ``i_link_up``. A peer restart
(``i_peer_restart``) that is taken starts a fresh INIT with the next number of
the rotation 1 to 15. A start clears the pending returns, because the free
space the INIT advertises already holds them.

While INIT is pending, ``o_cr`` carries init, the sequence number and, per
pool, the pool size less the stored flits and the pending returns. No flit is
stored while INIT is pending, so this value stays at the free space of the
start, and every copy of one INIT carries the same fields. Whichever copy the
peer applies, the returns that arise later are still pending and are sent after
the INIT_ACK, so none is counted twice. ``o_cr_due`` is raised when a copy is
due:

==============================  ===============================================
Copy                            When
==============================  ===============================================
first                           third cycle after the start
repeat                          1,024 cycles after the last copy was sent, until
                                the INIT_ACK arrives
with the INIT_ACK               from the second cycle after an INIT is on
                                ``o_rx_ctrl`` until the next ``i_cr_sent``
==============================  ===============================================

The third row exists because the own egress answers every INIT with a control
flit. Without the INIT in it, that flit would have init clear and the peer would
take it as the confirmation that the INIT_ACK has arrived. The timing matches
the egress, which owes the INIT_ACK from the second cycle after the INIT is
registered and clears it with its next control flit. Returns are held while
INIT is pending.

An INIT_ACK counts only when its sequence number is the pending one and a copy
has been sent. It ends the INIT state and raises ``o_cr_due`` at once for a
control flit without init, which carries the returns pending (possibly none)
and confirms the port at the peer. Every data and ack flit that arrives while
INIT is pending is dropped with no return and no event, and the next flit of
each VC must be a head. Link down leaves INIT pending without sending, and the
link starts again with sequence 0 when it comes up. No control flit is due
until a change of ``i_link_up`` has reached stage 2, so after a drop of one
or two cycles the first control flit is still the INIT with sequence 0.

A peer restart is taken only when INIT was not pending in the cycle the
peer's INIT reached stage 1, nor when the restart reaches stage 2. The first
condition covers a flit that carries both the peer's INIT 0 and the INIT_ACK
of the pending INIT. The peer's egress has then applied the own INIT after its
restart, so a fresh INIT would only make the peer start over once more. A taken
restart closes the open packets (synthetic tail, ERROR FRAMING) and starts the
fresh INIT. An INIT with a number other than 0 only produces an INIT_ACK in the
egress.

Match requests
--------------

For every stored request-VC head with opcode MSG, ``mreq_t`` (ctx, rank, tag,
PORT, ticket) is pushed into a 256-entry queue (brg_ingress_mreq) read by
brg_mctl. The ticket is an 8-bit counter per port, incremented per request,
and also travels in the flit descriptor. The queue holds an entry for every
header the buffer can hold, so a push never waits. A message leaves the buffer
only after its result has come back, so at most 224 tickets (the request
reserve and the shared pool) are outstanding and a ticket is never reused
while live.

The queue is a brg_ram_2p with an output stage of two registers, as in
brg_fifo_ram, but its RAM is written from a register. A request goes straight
into the output stage when nothing older is in the write register or the RAM
and the stage has room, so that it is on ``o_mreq`` in the cycle after stage 2
as before. Otherwise it is registered and written into the RAM at the write
pointer in the next cycle. A request counts as held in the RAM only once it is
written, so a RAM read never meets the write of its own word. A request that
goes through the RAM reaches the output stage one cycle later than in
brg_fifo_ram.

Events and counters
-------------------

ERROR events carry code, ``source`` = PORT and ``detail`` = {src_nid, VC} for
flit errors, or the VC for a synthetic tail. The src_nid is read from the ack
layout for an ack flit (bits 151:132) and from the header layout for every
other flit (bits 127:108). The events go through a 4-entry queue.
The flit's own event has priority in a cycle, and synthetic-tail events wait
per VC, up to eight of one VC (a pending bit and a 3-bit count), for a cycle
in which the queue has room and no flit event is raised. ``o_cnt`` pulses rx_pkt (data head stored), rx_ack,
crc_err, nid_err, overrun (flits) and framing (synthetic tails, bodies with no
open packet, heads dropped behind a pending close). A synthetic tail and a
framing flit in the same cycle give one framing pulse.

An event is lost when a flit event finds the queue full, or when a synthetic
tail closes a VC with eight close events waiting. Its counter still counts,
and ``o_cnt.evt_lost`` pulses once per lost event. Two events can be lost in
one cycle. The extra pulse then follows in a later cycle from a small
backlog counter, so the pulses always add up to the events lost.

Timing
------

No pipeline stage was added, and the latencies above are unchanged. One
register was added on the return path. These paths were built for the 575 MHz
clock:

- The header CRC of stage 1 is one XOR tree per CRC bit over the header bits
  that its constant mask selects (``hdr_crc`` of brg_pkg), followed by the
  compare with the received CRC. It is no longer among the worst paths.
- ``o_ej_rd_grant`` is constant, because ack flits take no read port. It was
  earlier a register of its own per read port, formed a cycle ahead from the
  ack queue state and the engine reads, so that no path ran from a brg_eject
  request through the ingress back into brg_eject in one cycle. With the ack
  record queue no such path exists.
- The ack record queue drives its RAM from flops only, and its RAM read
  enable is formed a cycle ahead, so ``i_ack_ready`` reaches only the output
  queue, the read enable register and the return register.
- The link entry of every queue head is looked up from registers, so a read
  only selects the lookup of its queue, and does not wait for a 264:1 select
  behind the request.
- A read frees its slot and makes its credit return pending one cycle after
  the read, from a register, so the slot free queues and the credit sums are
  off the request path. The return bound of eight cycles counts from the
  cycle the return is pending.
- The credit check of stage 2 selects one registered flag per pool. The flag
  is computed a cycle ahead from the pool's stored and pending counts, and
  the flit of stage 2 and ``i_cr_sent`` only choose among compares made from
  registers. The pool sum and its compare are thus off the path that runs
  from the stage 2 register through the store decision into the link tables
  of the buffer. The flags are not kept exact in the cycle after an INIT
  starts, because no flit is taken until its INIT_ACK.

The path that remains from brg_eject into the ingress runs from the request
and its VC through the queue select into the queue state and the RAM read
address.

Every macro of the unit is written from registers, so that no decision, adder
or compare sits in front of a write port and the wires to the macros have a
cycle of their own. The table gives what drives each port.

=================  ======  ==================================  ================================
RAM                Macros  Write enable, address and data      Read enable and address
=================  ======  ==================================  ================================
flit RAM, two      2 x 16  flit write register (valid, slot,   read request with the synthetic
copies                     flit), the enable gated by the      tail bit of the queue head, and
                           reset                               the head slot register, both
                                                               selected by the request's VC
ack record RAM     6       ack write register and write        read register formed a cycle
                           pointer register, the enable gated  ahead, read pointer register
                           by the reset
match request RAM  4       request write register and write    read pointer register, enable
                           pointer register, the enable gated  from the RAM count, the output
                           by the reset                        stage count and
                                                               ``i_mreq_ready``
=================  ======  ==================================  ================================

The link tables (264 x 9 and 264 x 13) and the two freed-slot queues (256 x
8) are below the 4,096 bits of a macro and stay in flops.

The flit RAM's write moved one cycle later, into the first cycle in which
brg_eject can read the flit, and a read of that flit takes the write register
(see Read ports). Nothing was added on the path from ``i_ej_rd_req`` and
``i_ej_rd_vc`` to the queue head registers. The compare of every queue head
with the slot being written is made from registers, and the request only
selects it into a register of its own. The read ports of the flit RAM are
the exception. Their enable and address are selected by the request of
brg_eject, which ends the design's longest loop between units. A register
there would add a cycle to every read, so the request reaches the 16 macros
of a copy through a two-way select of head registers. The read enable of the match request RAM is formed in the cycle
from its counts and ``i_mreq_ready``, as in brg_fifo_ram, and reaches the four
macros of that RAM only.

``make synth UNIT=brg_ingress_mreq`` gives 1,892 cells, 1,347 um2 and four
fakeregfile_128x64 macros, with a worst slack of 988 ps after fanout repair,
from ``i_mreq_ready`` through the read enable to the row register of the RAM's
read side. ``make synth UNIT=brg_ingress NUM_CORES=2`` on the RTL with the
registered flit write and the new match request queue gives 103,533 cells, 42
macros and 582 ps after fanout repair, from ``i_ej_rd_req`` to a queue head
register, with 814 ps between registers. The table below ends before these
changes.

.. list-table:: ``make synth UNIT=brg_ingress``
   :header-rows: 1

   * - Figure
     - One read port
     - Two read ports
     - Registered credit check
     - Registered grant
     - Registered grant, again
     - Ack record queue
   * - cells
     - 59,168
     - 98,141
     - 93,030
     - 110,748
     - 92,585
     - 79,524
   * - area (um2)
     - 13,706
     - 22,179
     - 21,938
     - 23,405
     - 21,789
     - 22,250
   * - macros (fakeregfile_128x64)
     - 20
     - 36
     - 36
     - 36
     - 36
     - 42
   * - worst setup slack after fanout repair (ps)
     - 514
     - 569
     - 616
     - 594
     - 383
     - 655
   * - worst path after repair
     - ``i_ej_rd_vc`` to the RAM of the slot free queue
     - ``i_ej_rd_vc`` to the head descriptor register of a queue
     - ``i_ej_rd_vc`` to the head descriptor register of a queue
     - ``i_ej_rd_vc`` to the head descriptor register of a queue
     - ``i_ej_rd_vc`` to the phantom slot bit map
     - ``i_ej_rd_vc`` to the head slot register of a queue
   * - stage 2 VC register to the link tables
     - not reported
     - 610
     - 806
     - 746
     - 824
     - 865
   * - ``o_ej_rd_grant``
     - not reported
     - not reported
     - not reported
     - 1,293
     - 1,293
     - constant
   * - ``i_ej_rd_req`` to a register
     - not reported
     - not reported
     - not reported
     - 611
     - 628
     - 657
   * - ``i_ack_ready`` to a register
     - not reported
     - not reported
     - not reported
     - not reported
     - 1,119
     - 1,205

The second flit RAM copy and the second slot free queue are most of the
growth. The first three columns were measured with the same flow, the first on
the block with one read port. The fourth column was measured on later RTL with
a flow that maps every flop with a synchronous set or reset with a gate at its
D pin, so its cells and area are not comparable with the others. The last two
columns were measured with one flow on the same day, on the RTL just before
the ack record queue and on the RTL with it, so they compare with each other
and not with the fourth. The ack record queue adds the six macros of its RAM
and removes the fifth queue of the buffer with its link lookup and read port
selects. The drop in cells was not split by cause. The row for
the stage 2 VC register is the worst path from the VC field of that register
into the link tables after fanout repair. In the hierarchical synthesis of the
full design (``make synth``, before the credit check was registered) this path
missed the clock by 37 ps in port 0 and met it by no more than 23 ps in the
other ports. The rows for the grant output and the read request are the slack
of the grant output, which leaves its register directly, and of the worst path
from the read request to a register, which ends in the head descriptor or head
slot of a queue. Before the grant was
registered, the hierarchical synthesis missed the clock by 33 ps on the path
from the ack queue count through the grant, the request of brg_eject and the
queue select back into the queue state. Inputs are timed as if they arrived
348 ps after the clock edge, so the request path holds only if brg_eject
delivers its request within that budget. The figures of brg_eject are in its
manual.

Reset
-----

Control state is reset synchronously. RAM contents and link tables are not
reset; a slot is read only after it was written. Flits are ignored while
``i_run`` is low.

Decisions not given by the specification
----------------------------------------

- A head where a body was expected is stored behind the synthetic tail of the
  open packet, not dropped.
- Flits of a VC with a close pending are dropped with their credit returned.
- The match request queue has 256 entries rather than 224, to keep its RAM a
  power of two deep.
- Every copy of one INIT carries the free space of its start, so a repeat or a
  copy sent with an INIT_ACK is the same whether the peer applies it or not.
- While INIT is pending the INIT rides on the control flit that carries the
  own egress's INIT_ACK.
- A peer restart whose INIT arrives together with the INIT_ACK of the pending
  INIT is not answered with a fresh INIT.
- Ack flits are kept in a queue of their own and not in the flit buffer, whose
  256 slots hold at most 240 data flits (the two data VC reserves and the
  shared pool).
- An ack record keeps bits 171:0 of its flit, so ``o_ack`` carries the
  reserved bits as zero whatever the flit held.

Verification
------------

The testbench ``dv/unit/ingress`` runs four brg_ingress instances and
brg_eject against models of the own egress, the link and the peer, of
brg_mctl (results with random delay) and of the host. The own-egress model
owes an INIT_ACK from the second cycle after an INIT is on ``o_rx_ctrl``,
pulses ``i_peer_restart`` for sequence 0 in that cycle, and sends a control
flit when ``o_cr_due`` or the INIT_ACK asks for one. Control flits reach the
peer after a set flight time. The peer's egress answers every INIT, sets its
counters from it except from a repeat of the one it applied under a number
other than 0 before confirmation, adds returns only after an INIT, and sends
data only after a control flit without init has confirmed the port. The peer's
ingress sends INIT 0 when its link comes up and after a restart, and a fresh
INIT when it receives INIT 0 while not waiting. The testbench keeps its own
view of the INIT state of the port and checks the sequence number of every
INIT, that no INIT is sent after its INIT_ACK, and that no control flit
without init leaves while INIT is pending. Credits may never exceed the pool
sizes at the peer.

The directed tests of the INIT rules are listed below. The other tests are
listed under Verification in the brg_eject manual.

==============  ==============================================================
Test            Case
==============  ==============================================================
init_stagger    peer link up 2,500 cycles late: three INIT 0 copies at
                1,024 cycles, then the INIT rides on the INIT_ACK of the
                peer's INIT 0, no fresh INIT, confirmed within 200 cycles,
                credits conserved, no repeat afterwards
restart_wait    peer restart while the first INIT was lost and the port waits,
                and again while the INIT is on the link: no fresh INIT,
                confirmed within 200 cycles, credits conserved
restart_run     three peer restarts with both data VCs in mid-packet and
                flits held in the buffer: packets closed, fresh INIT 1, 2,
                3, one copy each, credits conserved
drop_in_flight  link drop while the INIT is on the link, then while its
                INIT_ACK is, with flits held in the buffer: handshake
                completes, credits conserved
==============  ==============================================================

The tests of the ack record queue are listed below. Each also checks that
every ack flit reaches the brg_e2e side once, in order and with its fields, and
that every credit of every pool is back at the peer at the end.

==============  ==============================================================
Test            Case
==============  ==============================================================
ack_rate        all four buffers full of complete packets for both streams,
                then 2,000 cycles with an ack flit on every port every four
                cycles: no idle cycle on either host stream, at least 50
                cycles in which both engines read a port whose ack record
                brg_e2e takes, ``o_ej_rd_grant`` high throughout
ack_fill        brg_e2e holds off the acks of one port while 264 ack flits
                wait at the peer: the queue takes 224 (the ack reserve and the
                shared pool), data of both streams and VCs on that port is
                delivered meanwhile, then the held records leave in order
ack_link_down   36 ack records held (16 reserved, 20 shared) across a link
                drop and restart: the INIT advertises no ack reserve and the
                shared pool less 20, then random traffic with brg_e2e ready
                in 40% of cycles
==============  ==============================================================

The test ``mreq_hold`` holds ``i_mreq_ready`` of port 0 low for 800 cycles
while 200 single-flit messages arrive, and fails unless at least 190 match
requests are then waiting. It runs two rounds, so that the pointers of the
queue's RAM wrap. Every request must reach the brg_mctl side once, in order
and with its fields, and every credit must be back at the peer at the end.

The test ``mreq_pair`` runs 60 rounds on port 0, each of 30 single-flit
messages sent in about a third of the cycles. ``i_mreq_ready`` is held low for
20 to 39 cycles and is then high in every cycle, so the queue drains while
messages still arrive. When the last request leaves the RAM and a push comes
in the cycle after that read, with none in the two cycles before, the read
data and the push reach the output stage in one cycle, the push behind the
read. The test fails unless that cycle occurred, and every request must reach
the brg_mctl side once, in order and with its fields.

The proofs of ``make formal`` that cover this unit were run one at a time
with ``make build/formal/<proof>.result`` on the RTL that writes the flit RAM
from its register, on a machine shared with other jobs. The proof harness of
the buffer reads the RAM contents as they stand once the write register has
landed.

=================  ===================  ====================================
Proof              Time limit (s)       Result
=================  ===================  ====================================
ingress            1,800                pass, 1,339 s
ingress_induction  1,800                pass, 296 s
credit             1,800, then 3,600    time-out in its last step, then
                                        pass, 649 s
=================  ===================  ====================================

``make -j2 formal_long`` on this RTL passed ``ingress_induction_large`` (8
slots, 2 synthetic tails) in 815 seconds, within its limit of 1,800 seconds,
at normal priority while the other jobs of the machine ran under ``nice``. On a machine at a load average of 17 to 25 it had
reached that limit in the induction step, and it passed there in 3,363
seconds with ``FORMAL_TIMEOUT=5400``.

brg_ingress: fabric receive port
================================

brg_ingress is instantiated once per fabric port (parameter ``PORT``). It
registers every arriving flit, checks header CRC and destination of head and
ack flits, stores good flits in a 256-flit buffer shared by the three VCs,
keeps per-VC and per-stream queues in that buffer for brg_eject, feeds ack
flits to brg_e2e and match requests to brg_mctl, and returns credits to the
peer through the own egress. It also runs the receive side of the INIT
handshake.

The file list is ``rtl/ingress/ingress.f``.

================  ============================================================
Module            Contents
================  ============================================================
brg_rx_pkg        flit descriptor type and data VC indices of the read
                  interface (also used by brg_eject)
brg_ingress       input register, checks, packet state per VC, synthetic
                  tails, credit accounting, INIT, match requests, events
brg_ingress_buf   flit RAM, slot and phantom free lists, queues and links,
                  read port arbitration, ack output queue
================  ============================================================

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
2      Decision: credit check, header checks, packet state. A stored flit is
       written into the RAM at the slot the free list offers and linked onto
       its queue. A request-VC MSG head pushes its match request.
3      The queue shows the flit to brg_eject (``o_ej_q_valid``), which can
       read it in this cycle.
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
flit RAM           256 x 512      brg_ram_2p, one write (stage 2), one read
                                  (read port)
slot free list     256            brg_free_list, one take, one free
phantom free list  8              brg_free_list, one take, one free
link slot          264 x 9        flops, two writes, one read
link descriptor    264 x 13       flops, two writes, one read
queue state        5 queues       registers: count, tail count, head slot,
                                  head descriptor, tail slot
=================  =============  =============================================

There are five queues: one per data VC and host stream (four), and one for
ack flits. Each is a linked list. The link entry of a slot holds the slot
number and the descriptor of the next flit in its queue, so that advancing a
head is a single lookup: the new head and its descriptor come from the link
entry of the old head, and no second table read is chained behind the first.
A descriptor holds head, tail, synthetic-tail and MSG bits, the match ticket,
and the pool bit of the credit the flit took.

Queue state per queue is kept in registers, so brg_eject sees the head
descriptor, whether the queue is empty (``o_ej_q_valid``) and whether it holds
a tail (``o_ej_q_done``, which means the packet at the head is complete)
without reading the buffer.

Read port
---------

The flit RAM has one read port, granted every cycle. The ack queue has first
claim whenever the ack output queue (3 entries, ``o_ack``) has room for the
flit and the one in flight. Otherwise the port goes round-robin to one of the
two brg_eject engines that request it. An engine requests only when its
prefetch buffer for this port has room, so a stalled host stream never holds
the port. Read data and its descriptor appear one cycle after the grant on
``o_ej_rd_*``, with the stream it was read for.

When a flit leaves the buffer its slot is freed and its credit becomes a
pending return to the pool its pool bit names. A synthetic tail frees its
phantom and returns nothing.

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
i_ej_rd_req           in   2 streams                 engine of this stream reads
i_ej_rd_vc            in   2 streams x 1             0 request, 1 response
o_ej_rd_grant         out  2 streams                 read taken this cycle
                                                     (combinational)
o_ej_rd_valid         out  1                         read data valid
o_ej_rd_stream        out  1                         stream the data is for
o_ej_rd_meta          out  12                        its descriptor
o_ej_rd_data          out  512                       flit as received
====================  ===  ========================  ==========================

An engine may request only the queue of its own stream, only while that queue
is not empty, and the grant depends combinationally on the request. The head
descriptor seen in a cycle is the one of the flit that a grant in that cycle
reads. After a grant the queue shows its next flit in the following cycle, so
one queue can be read on every cycle.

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
                               the ack layout, stored on the ack queue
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
for ejection in one port. Link down and peer restart close both data VCs in
successive cycles.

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
pending. With at most two returns per cycle (one read, one drop) the
eight-cycle rule always fires first, so the 16-return rule never changes the
timing in this design.

INIT
----

INIT starts after reset once ``i_run`` and ``i_link_up`` are high, on every
rising edge of ``i_link_up``, and on ``i_peer_restart``. Each start takes a new
4-bit sequence number. While INIT is pending, ``o_cr`` carries init, the
sequence number and the free space per pool (pool size minus stored flits),
and ``o_cr_due`` is high until the egress sends it. Pending returns are
cleared when the INIT is sent, because the free space it advertises includes
them. If no matching INIT_ACK has arrived 1,024 cycles after the INIT was sent,
the same INIT (same sequence number, fresh free space) is due again. Between
repeats ``o_cr`` shows zero returns and no init. An INIT_ACK counts only after
an INIT with its sequence number has been sent. Every data flit that arrives
before the matching INIT_ACK is dropped, and the next flit of each VC must be
a head. Link down leaves INIT pending without sending, so the link is
initialized again when it comes up.

A repeated INIT keeps its sequence number. If the first INIT was delivered and
answered after the repeat had been sent, the peer sets its counters twice. The
1,024-cycle period is far above the link round trip, so this needs an answer
that took more than 1,024 cycles.

Match requests
--------------

For every stored request-VC head with opcode MSG, ``mreq_t`` (ctx, rank, tag,
PORT, ticket) is pushed into a 256-entry queue (brg_fifo_ram) read by
brg_mctl. The ticket is an 8-bit counter per port, incremented per request,
and also travels in the flit descriptor. The queue holds an entry for every
header the buffer can hold, so a push never waits. A message leaves the buffer
only after its result has come back, so at most 224 tickets (the request
reserve and the shared pool) are outstanding and a ticket is never reused
while live.

Events and counters
-------------------

ERROR events carry code, ``source`` = PORT and ``detail`` = {src_nid, VC} for
flit errors, or the VC for a synthetic tail. They go through a 4-entry queue.
The flit's own event has priority in a cycle, and a synthetic-tail event waits
in a pending bit per VC. A flit event that finds the queue full is lost, but
its counter still counts. ``o_cnt`` pulses rx_pkt (data head stored), rx_ack,
crc_err, nid_err, overrun (flits) and framing (synthetic tails, bodies with no
open packet, heads dropped behind a pending close). A synthetic tail and a
framing flit in the same cycle give one framing pulse.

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
- The peer's INIT repeat uses the same sequence number, as specified; see the
  hazard under INIT.

Verification
------------

The testbench ``dv/unit/ingress`` runs four brg_ingress instances and
brg_eject against a model of the peer egress (credits, INIT_ACK), of brg_mctl
(results with random delay) and of the host. Its tests are listed in
doc/units/eject.rst.

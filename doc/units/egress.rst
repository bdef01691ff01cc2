brg_egress: fabric egress port
==============================

brg_egress sends the flits of one fabric port. It holds the packets written by
the brg_host_tx copy engines in a 192-flit buffer with one queue per data VC,
holds ack records from brg_e2e in their own queue, and chooses one flit per
cycle for the link: a control flit when one is due, then an ack flit, then
request and response flits round-robin. It keeps the credit counters of the
port, answers the peer's INIT, stamps the header CRC and reports its state to
brg_adapt and brg_csr. The block has four instances, one per port.

The file list is ``rtl/egress/egress.f``.

================  ============================================================
Module            Contents
================  ============================================================
brg_egress        link state, ack record queue, received control, credits,
                  flit selection, control and ack flit forming, read and
                  CRC stages, output queue, status and counters
brg_egress_buf    flit RAM, free slots, per-VC linked queues, room and
                  occupancy, discard of packets written while the link is
                  down
================  ============================================================

Storage
-------

=================  ===========  ==============================================
Table              Size         Access per cycle
=================  ===========  ==============================================
flit RAM           192 x 512    brg_ram_2p. One write (engine, from the
                                write stage), one read (selected flit).
next slot          192 x 8      flops. One write (link behind the queue
                                tail), reads at both queue heads.
head and tail      192 x 2      flops, the head and tail bits of each stored
bits                            flit
free slots         192          brg_free_list, cleared when the link goes
                                down
ack records        8 x 152      brg_fifo
output queue       4 x 518      brg_fifo, flit and sideband
=================  ===========  ==============================================

The RAM holds flit data only. The head and tail bits sit in flops because they
are needed in the selection cycle, before the RAM read returns, and because an
abandoned packet is dropped without reading it.

Write side
----------

An engine reserves room with ``i_alloc_valid`` before it writes a packet, and
the reservation lowers ``o_room`` in the next cycle. Flits then arrive at most
one per cycle, from the cycle after the allocation at the earliest, and are
never refused. Each kept flit takes a free slot, is written to the RAM and is
linked behind the tail of its VC queue, which is taken from the flit's
sideband VC. The RAM is written from a write stage register in the next
cycle, while the queues take the flit at once. A write to an empty queue
(counting a pop of its last flit in the same cycle) sets the queue head
instead of a link, because the tail pointer of an empty queue is stale and
may name a slot that now belongs to the other queue.

Allocations may overlap. The next packet can be allocated while the tail of
the previous one is still to be written. Allocated packets whose tail has not
arrived are counted, so that a link down can tell the flits of packets it must
throw away (see Link down). The allocation is registered first and enters
these counts, and the open packet count of the discard counter, a cycle
later, together with whether the link was down when it was made. Since no
flit of a packet comes in its allocation cycle, every write sees the same
counts as without the register.

Room
----

Occupancy is counted per VC from the allocation until the flit leaves the
buffer, so it includes room reserved for flits not yet written. The last
``RSP_RESERVE`` (65) flits are kept for responses, so that one maximum-size
response packet always fits whatever requests hold.

===========  ================================================================
Output       Value
===========  ================================================================
o_room[0]    192 - req - max(rsp, 65), request room
o_room[1]    192 - req - rsp, response room
o_rsp_spare  max(65 - rsp, 0), unused part of the response reserve
o_depth      req + rsp
===========  ================================================================

Here req and rsp are the occupancies. The four outputs are registered and
follow an allocation or a freed flit by one cycle. Requests can therefore use
at most 127 flits, and responses the whole buffer that requests leave.
Responses beyond the reserve lower the request room, so brg_host_tx starts a
response on a port whose request room it holds for a waiting packet only when
the response fits in ``o_rsp_spare`` (see brg_host_tx, Room claims).

The request room is computed as the smaller of the response room and
127 - req. In each cycle the next occupancies, room and depth are formed
twice, once with the pops of the cycle only and once with the allocation's
flits added on ``i_alloc_vc`` as well, and ``i_alloc_valid`` only selects
between the two.

Flit selection
--------------

Selection runs every cycle in which the output queue has space for one more
flit counting those in the read and CRC stages. Four entries cover the
three-cycle loop from selection to the output queue, so the port sends one
flit per cycle when
``i_tx_ready`` is held high, and ``i_tx_ready`` does not reach the selection
logic.

=========  ===================================================================
Priority   Flit
=========  ===================================================================
1          Control flit, when ``i_cr_due`` is high or an INIT_ACK is owed.
2          Ack flit, when the record queue is not empty.
3          Request or response flit, round-robin per flit between the VCs
           whose queue is not empty.
=========  ===================================================================

An ack or data flit needs the link up, initialized credits, no INIT_ACK owed
and a credit of its VC. A control flit needs the link up only. Because each VC
is a queue in write order and an engine writes one packet at a time, the flits
of one VC leave in packet order and never interleave, while flits of the other
VC, ack flits and control flits may come between them.

A selected data flit has its RAM read issued in the selection cycle, and its
queue head moves to the next slot from the flop array. The slot is freed in
the same cycle. It can be kept for a new flit in the next cycle at the
earliest, and is written a cycle after that, after the read has taken its
data.

Read and CRC stages and output
------------------------------

The cycle after selection is the read stage. It takes the RAM data of a data
flit, or the fields formed at selection for a control or ack flit, clears bits
511:256 of a header, control or ack flit, and registers the flit. A data flit
kept in the cycle before its selection is still in the write stage when it is
read, so the read takes a copy of the write stage instead of the RAM data. The next
cycle is the CRC stage. For a header or ack flit it computes
``brg_pkg::hdr_crc`` over bits 255:0 of the registered flit and puts it in bits
287:256. Control and payload flits pass unchanged. The flit and its sideband
then enter the four-entry output queue, whose head drives
``o_tx_valid``, ``o_tx_data`` and ``o_tx_side`` and holds until
``i_tx_ready``.

=============  ====  ====  ====  ====  =========================================
Flit           ctrl  vc    head  tail  pool
=============  ====  ====  ====  ====  =========================================
control        1     0     0     0     0
ack            0     2     1     1     pool spent
data           0     VC    bit   bit   pool spent
=============  ====  ====  ====  ====  =========================================

A header flit written in cycle 0 on an idle port with credits is selected in
cycle 1, is in the read stage in cycle 2 and in the CRC stage in cycle 3, and
is on ``o_tx_valid`` in cycle 4.

Ack flits
---------

Ack records from brg_e2e enter an eight-entry queue, so they never compete
with an engine for the RAM write port. ``o_ack_room`` is high while the queue
is not full. The ack flit is formed at selection from the record: dst_nid,
count and pairs from the record, src_nid from ``i_cfg.local_nid``, the rest
zero.

Credits
-------

The port has one reserved counter per VC (request, response and ack) and one
shared counter, each ``CREDIT_W`` bits. A flit spends a reserved credit of its
VC when that counter is not zero, and a shared credit otherwise, and the pool
bit of its sideband says which. A VC with neither is not selected. Every
counter is checked by assertion never to go below zero or to overflow on a
return.

Control flits from the peer reach the port through its own ingress on
``i_rx_ctrl_valid`` and are registered once. A flit without init adds its
returns to the counters once an INIT has been applied, and is ignored before.
An applied INIT sets every counter to its fields (see INIT). A flit spent in
the cycle an INIT is applied is not subtracted, because it leaves before the
INIT_ACK and the peer drops it. The hint of every received control flit is
kept as ``o_hint``.

``o_missing`` is the sum of the fields of the last INIT less the sum of the
counters, or zero when the counters hold more. It is two registers behind the
counters.

Control flits
-------------

A control flit is sent when the own ingress raises ``i_cr_due`` or an INIT_ACK
is owed. When ``i_cr_due`` is high the flit carries the init, init_seq,
ret_shared and ret_rsv fields of ``i_cr`` of that cycle, and ``o_cr_sent`` is
high in that cycle. The hint field is zero and the init_ack fields are the
port's own, whatever ``i_cr`` holds in them. When only an INIT_ACK is owed, the
return fields are zero and ``i_cr`` is not taken. Control flits use no credit
and are sent before initialization.

INIT and peer restart
---------------------

The port is in one of three states: no INIT applied (after reset or a link
down), INIT applied, and confirmed. Only a confirmed port sends ack and data
flits, and ``o_cr_ready`` is high only while it is confirmed.

==========================================  ===================================
Received                                    Action
==========================================  ===================================
INIT, sequence 0                            Applied. ``o_peer_restart`` pulses.
INIT repeating the one applied, not yet     Not applied.
confirmed, under a number other than 0
any other INIT                              Applied.
control flit without init, INIT applied     Returns added. Confirms the port.
control flit without init, none applied     Ignored.
==========================================  ===================================

Every INIT, applied or not, is answered by an INIT_ACK with its sequence
number in the next control flit selected, which is two cycles after the INIT
is on ``i_rx_ctrl_valid`` when the output queue has space. A second INIT
before the INIT_ACK has left replaces the owed sequence number. Applying an
INIT sets the counters, records its sequence number and clears the
confirmation. The port is confirmed by the first control flit without init
that follows, which the peer sends only after the INIT_ACK has reached it, so
every flit spent under the new counters reaches the peer after the INIT_ACK.
``o_peer_restart`` pulses one cycle after an INIT with sequence 0, whatever the
state of the port. The own ingress decides whether to answer it with a fresh
INIT.

When an INIT is applied, each VC whose packet has started on the link (its
head selected and its tail not) goes into drop mode: its remaining flits are
taken from the queue one per cycle, without a RAM read or a credit, as they
arrive from the engine, up to and including the tail. The next flit sent on
that VC is a head. Drops use the queue pop in cycles in which no data flit is
selected. Flits already in the read or CRC stage or the output queue still go
out and are dropped by the peer, which has not yet received the INIT_ACK.

Link down
---------

The port takes the link state from brg_csr in two forms. ``i_link_now`` is
``i_link_up`` of the port while ENABLE is set and the block runs, in the
current cycle. ``i_link_up`` is the same state registered once, which the
own ingress, brg_adapt and the port events take. The port registers
``i_link_now`` itself in the same edge, so that the flush fans out from a
flop of this block, and an assertion holds its register equal to
``i_link_up``. ``o_tx_valid`` is the output queue's valid gated by the
current and the registered state, so nothing is offered or taken from the
cycle in which ``i_link_now`` falls. The path from the ``i_link_up`` pin of
the block to ``o_tx_valid`` is one AND gate in brg_csr and one here.

While the registered link is low, or the block is in reset, the port is
flushed: the queues, occupancies, free slots, ack records, read and CRC stages
and output queue are cleared, the credits are zero, ``o_cr_ready`` is low,
drop mode and the INIT_ACK owed are cleared and ``o_hint`` is zero. The flush
starts in the cycle after ``i_link_now`` falls and empties everything by the
cycle after that, so a drop of a single cycle also leaves no flit, returns or
INIT_ACK from before it. Once the link is back, control flits can go at once,
and ack and data flits wait until the port is confirmed again. The own ingress
raises no control flit until it has taken the change of the link, so the first
flit after a drop is its INIT with sequence 0 (brg_ingress: fabric receive
port, section INIT). ``o_ackrec_ready`` stays high while the link is down and
the records taken are dropped, so brg_e2e never waits on a dead port.
``o_ackrec_ready`` is low while ``i_run`` is low and rises one cycle after
``i_run``, so a record offered from the first cycle after reset is held and
then kept.

A packet that an engine is writing when the link drops is accepted to its tail
and dropped, and so is a packet allocated while the registered link is low
(including the first cycle after ``i_link_up`` rises). The room is back to its
empty value one cycle after the flush starts.

Counters
--------

``o_cnt`` holds one-cycle pulses for brg_csr.

=========  ====================================================================
Field      Pulse
=========  ====================================================================
tx_pkt     a data header flit is taken by the link
tx_ack     an ack flit is taken by the link
tx_ctrl    a control flit is taken by the link
discard    one per discarded packet
=========  ====================================================================

A discarded packet is one that was allocated but not finished on the link: at
a link down, every open packet is counted, and each packet allocated while the
link is down is counted. After a peer restart each abandoned packet is
counted when its tail is dropped. A link down can discard many packets at
once, so the count is kept in a counter and paid out one pulse per cycle.
A packet lost because the peer dropped it before the INIT_ACK is not counted.

Hazards
-------

=============================================  =================================
Hazard                                         Resolution
=============================================  =================================
Write to an empty queue whose stale tail       No link is written for a write
names a slot of the other queue                to an empty queue; the head is
                                               set instead
Pop of the last flit and a write in one        The write sets the head, from
cycle on one queue                             the count after the pop
Slot freed and written again while its read    The write comes two cycles after
is in flight                                   the free at the earliest, when
                                               the RAM has returned the data
Flit selected while it is still in the write   The read stage takes a copy of
stage                                          the write stage data
Flit spent in the cycle an INIT is applied     The INIT sets the counters and
                                               the flit goes before the
                                               INIT_ACK
Data flit selected after an INIT but before    Data waits for the confirming
the peer has its INIT_ACK                      control flit, and also while an
                                               INIT_ACK is owed
Packet started on the link when an INIT is     Drop mode on that VC until its
applied                                        tail, the rest may still be in
                                               the engine
Repeat of the applied INIT after the port      Cannot happen: the peer stops
has sent data under it                         repeating before it confirms
Engine writing a packet when the link drops    Open allocations become drops;
                                               their flits are taken and thrown
                                               away
Link down with many packets queued             Counter of open packets paid out
                                               as discard pulses
=============================================  =================================

Decisions where the specification is silent
-------------------------------------------

* Room counts flits from allocation, so ``o_depth`` includes reserved room not
  yet written. The response reserve is a reserve of the buffer (requests see
  at most 127 flits), not of free space.
* A low ``i_run`` is handled as a link down, through the link state that
  brg_csr forms.
* A packet in progress is abandoned on every applied INIT, not only on
  sequence 0, because the peer drops the rest of it until the INIT_ACK.
* A control flit takes ``i_cr`` only when ``i_cr_due`` is high.
* Control flits carry zero in VC, head, tail and pool.
* Header flits have bits 511:288 cleared, whatever the engine wrote there.

Timing
------

The flit RAM returns its read data about 220 ps after the clock edge, and the
header CRC is an XOR tree over 256 bits. Computing the CRC straight on the RAM
data missed 575 MHz, so the read stage registers the flit first and the CRC
has a stage of its own. The output queue grew from three to four entries to
keep one flit per cycle over the longer loop from selection, and the head flit
latency went from 3 to 4 cycles.

In the full design ``i_alloc_valid`` comes late, from the dispatch decision.
It used to enter the occupancy adders, the room subtractions, the packet
counts and through them the kept-flit decision, the free list pop, the queue
pointers and the RAM write. Those paths failed in ``make synth
UNIT=brg_top`` by up to 674 ps, with 15 cells between ``i_alloc_valid`` and
the room registers. The allocation now selects between values formed without
it and reaches the packet counts from a register (see Write side and Room).
``i_alloc_vc`` and ``i_alloc_flits`` come from registers of the dispatch and
still feed the room arithmetic.

On the RTL before the write stage below, ``make synth UNIT=brg_egress``
gave 48,768 cells, 10,954 um2 and 16 fakeregfile_128x64 macros. The worst
slack after fanout repair was 346 ps, on the path from ``i_cr_due`` through
the flit selection and the queue pop to the room registers. On the same netlist after fanout repair, the worst paths
from the allocation inputs to a register, read with ``report_checks -from``
on each input, are:

==================  ===================  =====  =======================
Input               Endpoint             Cells  Delay after the input
==================  ===================  =====  =======================
i_alloc_valid       occupancy register   7      277 ps
i_alloc_vc          room register        14     578 ps
i_alloc_flits       room register        16     659 ps
==================  ===================  =====  =======================

The cells include the fanout buffers.

Registered macro ports
~~~~~~~~~~~~~~~~~~~~~~

The flit RAM takes 16 fakeregfile_128x64 macros in two rows. Its write pins
used to be driven from the engine's input through the kept-flit decision,
whose pending packet counts pass an adder and a zero test, and through the
free list's slot select. The RAM is now written from the write stage
register, a cycle after the flit is kept. The queues take the flit at once,
so a flit can be selected in the cycle after it was kept, while it is still
in the write stage. The read then compares the write stage slot with the two
queue heads and takes a registered copy of the write stage data in the read
stage. The head flit latency stays at 4 cycles.

=============  ==============================  ===============================
Table          Pins                            Driven by
=============  ==============================  ===============================
flit RAM       write enable, address, data     write stage register
flit RAM       read enable, address            flit selection of the same
                                               cycle and the queue head
                                               registers
=============  ==============================  ===============================

The read is left in the selection cycle, against the rule that the synthesis
document sets for macro ports. Its enable is the data flit issue, which
follows ``i_cr_due``, the output queue count with the flits in the read and
CRC stages, the credit tests and the VC arbiter. Its address is the head
register of the granted VC. Issuing the read from a register would put the
head flit on ``o_tx_valid`` in cycle 5 rather than 4 (see Read and CRC stages
and output), and the ``latency`` test holds the port to 4 cycles. The output
queue would also need a fifth entry for one flit per cycle.

``make synth UNIT=brg_egress_buf NUM_CORES=2`` on the buffer alone gives
30,424 cells, 8,335 um2 and 16 fakeregfile_128x64 macros, with 341 ps of
slack after fanout repair, from ``i_pop_vc`` to the room register. Counted
for the RAM wrapper, the worst path from a register to a macro pin has
1,010 ps, from a queue head register to a read address pin, and the worst
path from an input 738 ps, from ``i_pop_vc`` to the wrapper's read row
register.
``make synth UNIT=brg_egress NUM_CORES=2`` on this RTL gives 53,840 cells,
16 macros and 262 ps after fanout repair, from ``i_cr_due`` to the room
register of the buffer, with 461 ps between registers.

Verification
------------

The testbench ``dv/unit/egress`` holds one egress, an engine driver, an ack
record driver, a model of the own ingress that raises returns at random with
random values in the fields the egress must overwrite, and a peer model. The
peer follows the link protocol as a receiver with 16 reserved flits per VC and
208 shared flits. It stores each flit in the pool its sideband names, fails on
an overrun, returns credits to that pool after a random delay (16 pending or 8
cycles after the first), sends INIT with sequence 0 on start, restart and
link-up, repeats an unanswered INIT under its number, holds its returns and
drops data between its INIT and the matching INIT_ACK, and then sends a
control flit without init at once. The expected flits, with the
header CRC computed by a byte-wise CRC-32 of the testbench (checked against
the standard check value), come from the driver.

The testbench checks every flit against its packet in order, head and tail
bits, the CRC and zero bits of header and ack flits, each ack flit against its
record, each control flit against the returns taken at ``o_cr_sent``, the
INIT_ACK in the first control flit formed after an INIT, no data flit before
the confirming control flit has reached the port, no queued packet lost other
than those with a flit on the link before the INIT_ACK, ``o_hint``,
``o_cr_ready`` from its own model of the three states, and the peer restart
pulses.

=====================  ========================================================
Test                   Case
=====================  ========================================================
no_init                packets queued before any INIT wait, ``o_depth``
pool_order             INIT of 3, 2 and 1 reserved and 2 shared: exact pool
                       sequence per VC, stall without credit, ``o_missing``
latency                head flit written to ``o_tx_valid``, limit 4 cycles
throughput             a 65-flit response leaves with no gap
ack_first              an ack record overtakes a queued 40-flit request behind
                       at most 4 flits
rsp_passes_req         requests without credit hold 127 flits, a 65-flit and a
                       20-flit response pass, room values
restart                peer restarts (INIT with sequence 0) in the middle of
                       packets, six times
init_repeat            first INIT lost while this end's link is down, repeat
                       answered
fresh_init             INIT with sequence 5 while packets are held by the
                       peer, repeated with more free space before its
                       INIT_ACK returns: the repeat changes nothing (checked
                       by the conservation test) and no restart is signalled
link_down              link drop with packets, an open packet and acks queued,
                       a packet offered while down, discard count, state
                       after, a packet allocated in the last flush cycle as
                       the link comes up (dropped, counted once, no room
                       held)
random                 2,000 and 3,000 packets of 1 to 65 flits with gaps, paired
                       allocations, acks, returns, paced link, and restarts,
                       pacing changes and link drops in the second run
link_fall              the link falls while a 65-flit response leaves at full
                       rate: nothing offered or taken from that cycle on
link_blip              a drop of one cycle in the middle of a packet, with the
                       peer's INIT answered in flight and returns presented:
                       the first flit after it is the INIT with sequence 0
                       that the own ingress presents, and nothing else goes
conservation           at rest every credit is back and ``o_missing`` is zero,
                       then every pool is spent to exactly its INIT value
reset                  reset in mid-traffic, then 20 cycles with ``i_run``
                       low and an ack record offered from the first cycle
                       after reset: nothing taken or sent, then the record
                       taken once and sent
=====================  ========================================================

With ``+test=egress`` the tests run in sequence in one simulation, together
with the brg_adapt directed test, and the testbench prints ``TEST PASSED``
when all of them pass. ``+test=link_fall`` and ``+test=link_blip`` run that
test alone after the first INIT. One run is about 150,000 cycles and
delivers about 5,300 packets and 6,500 ack flits. Seeds 1 to 40 pass.

brg_e2e: end-to-end tracking
============================

brg_e2e hands out packet IDs at dispatch, tracks every packet until its ack
comes back or it times out, and builds the ack records for packets delivered
to the local host. On the sender side it takes one allocation, one ack and one
scan step in every cycle. On the receiver side it takes one delivery per
stream in every cycle and coalesces acks per source NID.

The file list is ``rtl/e2e/e2e.f``.

==================  ==========================================================
Module              Contents
==================  ==========================================================
brg_e2e             time base, quiet time, ack intake, instances
brg_e2e_track       allocation, tracker tables, free pipeline, scanner, events
brg_e2e_coal        delivery ack coalescing and record output
==================  ==========================================================

Parameters
----------

============  =======  ========================================================
Name          Default  Meaning
============  =======  ========================================================
NUM_PORTS     4        fabric ports
NUM_IDS       4,096    packet IDs
FLOW_W        12       flow index width
ACK_SLOTS     8        coalescing slots (one source NID each)
============  =======  ========================================================

Ports added to the common contract
----------------------------------

==============  =========  ===================================================
Port            Direction  Meaning
==============  =========  ===================================================
o_flow_dec_cls  output     class of the ordered ID of ``o_flow_dec_valid``
o_init_done     output     the init sweep of the freed-generation table is
                           over
o_stale_ack     output     one-cycle pulse for every ack pair that found its
                           ID not live or with another generation, for the
                           stale ack counter
==============  =========  ===================================================

Time base and quiet time
------------------------

A prescaler counts cycles while ``i_run`` is high and advances a 17-bit tick
counter every 1,024 cycles (TIME_TICK_CYCLES). Timestamps are taken from this
counter. It is one bit wider than the TIMEOUT register, so the age of a live
ID never wraps before the ID is timed out.

After ``i_run`` rises, ticks are counted again from zero. Until that count
reaches QUIET (compared every cycle with the current register value), no ID is
offered and every arriving ack flit is taken and dropped whole. Once reached,
the quiet time stays over until the next reset. With QUIET at zero, IDs are
offered from the second cycle after ``i_run`` rises.

Allocation
----------

Fresh IDs come from a counter until every ID has been used once, then from the
recycled-ID queue (``brg_fifo_ram``, 4,096 entries of ID and generation). A
fresh ID has generation 0. Every free, by ack or by timeout, returns the ID
with its generation advanced by one (modulo 16), so a late ack for an earlier
use of the ID is recognized as stale. The next ID is presented in every cycle
while the quiet time is over and the pool is not empty, and ``o_ids_free`` is
registered.

The offered ID comes from a two-entry offer queue in flops. The queue takes
the next ID from the fresh counter or the recycled queue in every cycle in
which it is not full, whether or not an ID is taken, so ``i_id_take`` only
shifts the queue and never reaches the pool. With one take per cycle the
queue holds one ID and is refilled in the same cycle. IDs in the queue and
in the push register of F2 count as free, and since the queue is empty when
every ID is out, all 4,096 IDs can be outstanding at once. A freed ID is
offered three cycles after its free at the earliest. Fresh IDs are handed out in counter order, so a second counter
of fresh IDs taken tells which fresh IDs have been handed out, and only these
can be live. This counter advances a cycle after the take, from a register,
so F1 also treats a fresh ID taken in the cycle before, which equals the
counter in that cycle, as handed out.

At allocation the record table gets the flow, class, ordered bit, cookie,
destination and generation, and the scan table gets the timestamp and
generation. Both are written in the cycle after the allocation, from
registers, because the write address and data go to every macro of the two
tables.

Tracker tables
--------------

================  ===========  ================================================
Table             Size         Writer and reader
================  ===========  ================================================
record            4,096 x 56   allocation writes, free pipeline reads
scan              4,096 x 21   allocation writes, scanner reads
freed generation  256 x 64     two copies; free pipeline writes, free pipeline
                               and scanner read
recycled          4,096 x 16   free pipeline pushes, allocation pops
================  ===========  ================================================

All four are RAM. The generation is held twice, once per reader. There is no
live bit. An ID is live when it has been handed out (it is below the counter
of fresh IDs taken) and its record holds the generation it was last freed
with, which the free writes into the freed-generation table. An allocation
and a free therefore write different tables, each with one write port. A word
of the freed-generation table holds the generations of 16 IDs, so a free
writes back the word it read with its own lane changed.

After reset an init sweep writes zero into the 256 words of the
freed-generation table, and ``o_init_done`` rises after 256 cycles. Until then
no ID is offered, no ack is taken and the scanner waits. The record and scan
tables need no sweep, because a fresh ID has generation 0, which equals its
swept freed generation, and an ID not yet handed out is never read as live.

Free pipeline
-------------

Ack frees and timeout frees share one pipeline, and this is the only place
where an ID is freed.

=====  ====================================================================
Stage  Action
=====  ====================================================================
F0     pick a timeout candidate, else an ack pair; read the record table and
       the free pipeline copy of the freed-generation table
F1     forward the frees of the two cycles before into the freed-generation
       word; the ID is freed if it is live and its generation equals the
       op's: register the word with its freed generation and the ID with
       its generation advanced, send the flow decrement of an ordered
       packet, report the cookie
F2     write the registered word into both copies of the freed-generation
       table and push the registered ID into the recycled queue
=====  ====================================================================

The freed-generation write and the recycled push come from the F2 registers,
so the live and generation compares of F1 end at a register and not at the
write ports of the macros.

A free needs event space (see Events). Only an op that frees can stall in F1,
and its ID cannot be allocated while it is live, so the record and the
freed-generation word it holds stay valid. An ack pair or timeout candidate
that finds its ID free or with another generation completes at once. For an
ack this is a stale ack: it is counted with ``o_stale_ack`` and ignored.

F0 reads both tables whenever a timeout candidate or an ack pair waits, also
while F1 stalls. F1 loads the record and word it uses into hold registers in
every cycle, and in a cycle after a stall it takes them from there instead of
the read data and the forwarding, so a read made while F1 stalls is not used.
An assertion checks that F1 uses read data only in the cycle after a read of
its own ID.

An allocation in the cycle of the F0 read or in the cycle before is applied
in F1 (its record), because that write comes after the read. The address
compares for this forwarding and for the freed-generation forwarding are made
in F0 and registered. The freed-generation read of F0 misses the writes of
F2 in the cycle of the read and in the cycle after it, so F1 takes the word
held in F2 when the word matches, otherwise the last write kept in a
register, otherwise the RAM data. Two ops for one ID in consecutive cycles,
or one cycle apart, see each other through the freed generation. An ack and
a timeout that meet on one ID therefore free it once, and the other is
ignored.

The flow decrement (``o_flow_dec_*``) is registered and comes the cycle after
F1, with ``o_flow_dec_timeout`` set for a timeout. It goes to brg_ord_tbl and
to host injection dispatch, for its pin prediction and its ordered count per
class. ``o_flow_dec_cls`` gives the class of the freed ID from its record,
which dispatch writes at the ID take. Only a free in F1 makes a decrement, so
an ack and a timeout that meet on one ID decrement the flow and the class
once.

Scanner
-------

The scanner reads one entry of the scan table and its copy of the
freed-generation table per cycle and visits every ID once per 4,096 cycles.
An ID that is live (with the frees of F2 in the cycle of the read and the cycle
after it forwarded), was not
allocated in the cycle of the read or the cycle before, and whose age in ticks
is above TIMEOUT becomes a timeout candidate in a four-entry queue. The
compare is done against a limit (now minus TIMEOUT minus one) computed a cycle
ahead, so stage S1 has one subtraction.
Candidates go ahead of acks in F0. The scanner waits only while its queue
could overflow, which happens only while the event output holds the free
pipeline back. A candidate's ID can be freed while it waits only through F1,
which checks the generation again.

A packet therefore times out between TIMEOUT x 1,024 and (TIMEOUT + 1) x
1,024 + 4,096 cycles after dispatch, plus a few cycles, while the event output
is not held back.

Ack intake
----------

Ack flits from the four ingress queues are taken round-robin into a
two-entry flit queue, one flit per cycle while the queue has room. The head
flit is loaded into the pair register, whose pairs go to F0 one per cycle, and
the next flit is loaded in the cycle the last pair is taken, so intake runs at
one ID per cycle. The queue decouples ``o_ack_ready`` from the F1 stall,
which otherwise reached the output in the same cycle. A count above eight is
taken as eight, and a flit with count zero is taken and ignored. An ack pair
whose ID is outside the pool is stale.

Events
------

Cookies of ack frees are gathered into one ACK event of up to seven cookies
(``evt_ack_t``) when EVT_ENABLE bit ACK is set; otherwise they are not
reported. The event is sent when it holds seven cookies and another ack
frees, or in any cycle in which no ack free joins it. At one ack per cycle
this is one ACK event per seven packets. A timeout sends a TIMEOUT event with
cookie, destination, ID and the generation of the packet that timed out;
cookies gathered before it are sent first. Events pass through a two-entry
queue. When it is full the free pipeline stalls, the ack intake waits and the
scanner's queue fills, so no event is lost.

Ack coalescing
--------------

Each of the eight slots holds one source NID, up to seven pairs and an age
counter. The deliveries of both streams are looked up in the same cycle, each
comparing its source NID with all eight slots. A delivery goes to the slot of
its source, else to a free slot, else to a victim slot, whose record is
flushed in the same cycle. A slot is flushed:

- by count: the eighth pair goes out with the record in the cycle it arrives,
- by timer: ACK_TIMER cycles after its first pair (a slot that a delivery
  uses in that cycle waits one cycle),
- by slot: when it is the victim.

Both deliveries of a cycle are taken, whatever their sources, while the
record queue has room for the records they flush. Two deliveries from one
source go to its slot together, the pair of stream 0 first. A slot of six
pairs is then flushed with eight. A slot of seven is flushed with the pair of
stream 0 as its eighth, and the pair of stream 1 opens it again. Deliveries
from two sources go to two different slots, one pair each:

- Of two sources that both open a slot, stream 0 takes the lowest free slot
  and stream 1 the highest. With one free slot, stream 0 takes it and
  stream 1 opens on a victim.
- The victim is the slot at a rotating pointer. A stream takes the slot after
  it instead when the other stream hits the slot at the pointer, opens on it
  as its own victim, or that slot is the free one the other stream takes. The
  pointer then moves past the last victim taken.
- A delivery that brings its slot to eight pairs or opens on a victim
  flushes one record, so a cycle flushes up to two, stream 0's first.

=============================================  ================================
Records due from two deliveries                Deliveries taken
=============================================  ================================
none, or as many as the queue has room for     both
two, with room for one                         the first stream's, then the
                                               stream that waited comes first
                                               the next time
one or two, with the queue full                those that flush nothing
=============================================  ================================

A slot is cleared when it opens, so the pairs of a record at and above its
count are zero. The delivery bus keeps its last value while a stream is idle,
so a slot match counts only with a valid delivery on that stream. Otherwise a
timer flush of a seven-pair slot in an idle cycle whose stale bus named that
source would be sent as a record of eight, its last pair a repeat. A
timer flush waits while either delivery needs the record queue.

The record queue has six entries and takes and gives up to two records per
cycle. Its room is taken from its count alone and not from the pops of the
same cycle, so the egress ready does not reach the delivery ready.

Records leave through an output stage with one register per egress port. The
port choices come from brg_adapt, two per cycle, registered there.

================  =========  ==================================================
Port              Direction  Meaning
================  =========  ==================================================
i_ack_port_valid  input      2 bits, a port choice per lane; lane 1 is valid
                             only with lane 0
i_ack_port        input      2 x 2 bits, lane 0 the best port for a record,
                             lane 1 the next best, never the same port
o_ackrec_valid    output     per port, a record is offered to that egress
o_ackrec          output     per port, the record offered (``ack_rec_t``)
i_ackrec_ready    input      per port, the egress takes the record
================  =========  ==================================================

When the stage is empty, or every record it holds is taken in this cycle, it
loads the oldest record of the queue for the lane 0 port and the next one for
the lane 1 port. A record keeps its port until that egress takes it, and the
stage loads nothing while one of its records waits. The second record is not
loaded with the first when lane 1 is not valid, when the queue holds one
record, or when both are for one destination, which then leave a cycle apart.
Records therefore reach the egress ports in the order in which they were
flushed, and two records taken in one cycle are for different destinations.
No record is loaded while lane 0 is not valid.

With both lanes valid in every cycle, every egress taking its record in the
cycle it is offered and the two oldest records always for different
destinations, two records leave per cycle, and a record flushed in one cycle
leaves the queue in the next. No delivery then waits, whatever the number of
sources. A record leaves later than that when:

- only one port is usable with ack record room, so lane 1 is not valid and one
  record leaves per cycle,
- an egress does not take its record in the cycle it is offered (its ack
  record queue is full), so the whole stage waits,
- the two oldest records are for one destination.

In a drain in which both streams flush a record in every cycle, as with more
sources than slots, the queue holds two records, and each record that leaves
late adds one. The queue takes two records while it holds four or fewer, so
it absorbs two late records, and after that a delivery waits once for each
further one. With lane 1 never valid, such a drain takes one delivery per
cycle for both streams together, because each delivery flushes a record and
one record leaves per cycle. With up to eight sources whose records are
flushed by count, no delivery waits even with one record leaving per cycle,
because six entries hold the eight records that eight sources filling their
slots together push in four cycles.

Deliveries that wait fill the two-entry delivery queue of their stream in
brg_eject, after which the last beat of the next packet waits on the ejection
stream. The ejection stream target (interface specification, Performance
targets) is therefore met with more sources than slots only while two ports
are usable with ack record room, every egress takes its record in the cycle
it is offered and the two oldest records are for different destinations.

Decisions
---------

- The generation advances on every free, not only on a timeout.
- The quiet time is counted in ticks from the rise of ``i_run`` and, once
  over, stays over until reset.
- Ack events flush when no ack free joins them in a cycle, not on a timer.
- A timeout candidate waits in a queue instead of being dropped. An earlier
  version dropped a candidate that found F0 busy and found it again on the
  next pass, which broke the 4,096-cycle detection bound (the race test saw
  timeouts up to 900 cycles late).
- The allocation forwarding into F1 stays. Without it, an op that reads the
  record of a fresh ID in the cycle of its allocation or the cycle before
  reads unwritten RAM, whose generation decides liveness.
- Liveness is a generation check, not a live bit (see Tracker tables and
  Timing).
- One delivery per stream and cycle. Pushing two records in one cycle was
  not done, because a cycle in which two slots fill needs it only until the
  two sources fall a cycle apart.

Timing
------

The 4,096 live bits were a flop array with a set and a clear per cycle and
two 4,096-way read multiplexers, one in F0 and one in the scanner. They were
replaced by the freed-generation table (see Tracker tables), four macros that
return a word of 16 generations about 220 ps after the clock edge. F1 and S1
each select a lane and compare it with the record or scan generation, and no
stage was added.

Synthesis then showed two more paths. The allocation ID reached the write
address of the 64 record and scan macros in the cycle of ``i_id_take``, so
those writes now come a cycle later from registers (see Allocation). The F1
stall reached ``o_ack_ready`` through the record compare and the ack intake,
so the flit queue now sits between the ports and the pair register (see Ack
intake), and the F1 forwarding compares are made in F0.

In the full design ``i_id_take`` comes late, from the dispatch decision. It
used to pop the recycled queue, whose RAM read enable and pointers it
reached, and advance the fresh counter. In ``make synth UNIT=brg_top`` these
paths failed by up to 191 ps, with 9 cells between ``i_id_take`` and the read
enable of the recycled queue's macros. The take now only shifts the offer
queue and is registered before it counts a fresh ID (see Allocation).

``make synth UNIT=brg_e2e NUM_CORES=2`` gives 33,612 cells, 31,618 um2 and 100
fakeregfile_128x64 macros, with the coalescer taking two deliveries per cycle
and the F0 read enabled as described below. The worst slack after fanout
repair is 386 ps with no failing endpoint, between registers, from the
allocation ID register of the cycle before (``aprev_id_r``, fanout 67) through
the scanner's compare with the ID of S1 to the data of the candidate queue.
The path from the source NID of ``i_dlv`` through the two slot lookups and the
choice of the taken deliveries to ``o_dlv_ready`` has 519 ps, and the worst
path in the coalescer that ends at a register runs from the same input to the
slot pairs and has 483 ps. An earlier run, with the F0 read waiting for F1,
gave 33,552 cells and 317 ps on that input to output path. The F0 change does
not touch that path, and the difference between the two runs was not traced.
With one delivery per cycle the design had 24,799 cells and 169 ps on the same
input to output path. On that earlier netlist after fanout repair, read with
``report_checks -from i_id_take``, the worst path from ``i_id_take`` ends at
the offered ID register, 6 cells and 243 ps after the input, fanout buffers
included. That reading was not repeated.

The record, scan and freed-generation tables are written from registers, and
the recycled queue is pushed from the F2 register. The F0 read of the record
table and of the free pipeline copy of the freed-generation table (34 macros)
is enabled by the candidate queue's count register and the ack pair's valid
flop and does not wait for F1 (see Free pipeline), so the live and
generation compares on its read data and the event room stay off its enable.
Two read and queue paths still have logic in front of macro enables
(Synthesis and layout, Registered macro ports).

================================  ======  ======================================
Path                              Macros  Logic in front of the enable
================================  ======  ======================================
scanner read of the scan table    34      scan step, the candidate count plus
and its copy                              the stage 1 valid bit against the
                                          queue depth
recycled queue, write and read    32      ``brg_fifo_ram`` counts and the pop of
                                          the offer refill
================================  ======  ======================================

The scanner step is decided in the cycle of the read, so that the scanner
waits only while its queue could overflow. ``brg_fifo_ram`` decides in the
cycle of each push whether the entry goes to its output stage or to the RAM,
and reads the RAM only when an output slot is free for the data of the next
cycle, so that a pop in every cycle sees no bubble.

Murphi models
-------------

Three protocols are model-checked with Rumur at the smallest sizes at which
requests collide. ``make model`` runs them (``model/model.mk``). The link file
holds two parts and the pipeline file four, each checked as a separate run.

=========  =====================================================  ===========
Run        Content                                                States
=========  =====================================================  ===========
link       credit protocol with INIT, INIT_ACK and 4-bit          2,195,461
           sequence numbers: two nodes, one VC with one reserved
           and one shared credit, two-flit packets, three
           messages in flight each way, staggered link-up, two
           resets or link drops per run
order      ordered flows: one entry shared by two aliasing        31,826
           flows, two ports with a FIFO path each, two IDs,
           three packets, acks in any order, timeouts of packets
           still in the fabric, port down, resume with and
           without re-pin
table      brg_ord_tbl and the dispatch cycle by cycle: one       153,432
           entry hit by every table access, choices of a second
           entry in the dispatch while the entry is idle, two
           IDs, two ports, counts wrapping at 3, events
           registered at the ports, count and flag writes a
           cycle after the add with the write in stage 2 and the
           last write forwarded, flags in three XOR banks with
           their copies, the lookup answered from registers, and
           the dispatch forwarding its own updates of the two
           cycles after the request where the flows match; no
           timeouts
timeout    the same with timeouts, without dispatch freezes and   393,282
           without choices of a second entry
tracker    brg_e2e free pipeline cycle by cycle: three IDs in     941,924
           one freed-generation word, two generations, the
           two-entry offer queue refilled from the fresh
           counter and the recycled queue, the fresh IDs taken
           counted a cycle late, delayed record writes, the
           freed-generation write and the recycled push a cycle
           after F1, ack intake, scanner with its candidate
           queue, event stall, flow count
class      the tracker run with the ordered count of one class    361,536
           and CLASS_VC writes as a free input: two IDs, a
           select stage, sends, drops and put-backs, the
           decrement from the record's ordered bit; the count
           never below zero or above the IDs, equal to the live
           and selected ordered packets, and every outstanding
           ordered packet of the class on one VC
=========  =====================================================  ===========

Every run explores its whole state space without an error. In the last
``make model``, on a shared eight-core machine at a load average of 10 to 14
with two threads per run, link took 58 seconds, order under 1 second, table
28 seconds, timeout 91 seconds and tracker 135 seconds. In an earlier run at
a load average of about 22 the tracker run did not finish within the five
minutes of the target, and on its own it took 559 seconds there. Before the
freed-generation write was registered, the tracker run had 903,553 states.

Copies of the pipeline model with one fault each, which are not kept in the
tree, stop with an error. For the earlier pipeline, with writes in stage 1,
these faults were an older forwarded update left out, an update forwarded
without the compare of flows or with the wrong stage compared, a registered
update or resume missing from the lookup, a freeze not forwarded, and in the
tracker run fresh IDs counted on refill instead of on take. For the current
table part they are a lookup copy left unwritten by stage 2 and a flag bank
left unwritten by stage 2, which fail the lookup checks, and the write of
stage 2 left out of the forwarding of U1, of W1 and of the lookup's returned
count, which read data that the model drops as unused.

Checks: credits never negative (every range is checked) and conserved once a
direction is initialized, no data accepted under a stale credit view, framing
(a head only outside a packet, a tail only inside one), restarts bounded by the
outside events, both directions eventually running (liveness), ordered
delivery per flow, the flow count equal to the live IDs, the pin held while
busy, no packet sent after a pin-down drop froze its flow and before a resume,
every lookup result equal to the entry as it stood in the request cycle in a
model that applies every event atomically at the flow table ports, the view
of the dispatch equal to that entry with the updates the dispatch presented
since the request, every ID in exactly one place (not yet offered, offered,
waiting for reuse or live), offered IDs carrying their current generation,
the count of fresh IDs taken one cycle behind the takes, no ID freed twice or
with a stale generation, and no deadlock.

What the models leave out:

- The link model has one VC and carries no packet contents; a reset and a
  link-down period are taken to outlast a flight across the link and the time
  the peer takes to send a due INIT_ACK, and an INIT is repeated only after
  its earlier copy and its answer are gone (the repeat interval of 1,024
  cycles is longer than the round trip).
- The order model has one flow table entry and three packets per run.
- The pipeline model is split: the table part takes decrements chosen freely
  while packets are outstanding, and in the tracker part the dispatch takes
  the offered ID in cycles chosen freely. The tracker part checks that
  decrements never exceed the packets outstanding, which the table part
  assumes. The tracker part has one cookie per ACK event, a one-entry
  candidate queue and a one-entry event queue (seven, four and two in the
  RTL) to keep the run short. An ack pair arrives only when the intake
  register is empty, and the flit queue ahead of it is not modelled. The
  recycled queue is modelled as a queue whose pushes can be popped in the
  next cycle, and the registered count of free IDs (``o_ids_free``) is not
  modelled.
- The table part has one flow table entry, so the other 31 lanes of a flag
  word and the other three lanes of a count word are not exercised. That a
  write keeps them rests on the word forwarding, which the unit tests
  ord_alias (flows 0 and 7), ord_flag_word (four flows of one flag word) and
  ord_count_word (the four flows of one count word) reach. The last write of
  a table is dropped while stage 2 holds a write, so the order of the two
  forwards is checked by the unit tests only (ord_bypass_depth).
- The table part runs twice to keep each run within five minutes: without
  timeouts, and with timeouts but without dispatch freezes and choices of a
  second entry. A timeout and a dispatch freeze therefore never meet in one
  run. Its counts wrap at 3, which still tells every outstanding count of
  two IDs apart. Choices of a second entry
  pass through the dispatch, so that its compare of flows is exercised, but
  their table accesses are not modelled. They are sent on one port or
  dropped, and the flow table is taken to keep their updates off the entry.
  They are made only while the entry has no packet outstanding and is
  neither frozen nor kept, so a compare that matches wrongly is seen against
  an idle entry and the own updates of the two cycles after the choice, but
  not against an entry that is already busy or frozen. With such choices in
  every cycle the table run explored 1,547,898 states in 7.2 minutes.
- In the table part a choice that fails or is killed is modelled as a cycle
  without a lookup, because a lookup changes no state. A decrement may arrive
  in the cycle in which the update it follows reaches the flow table, a cycle
  earlier than the tracker can free the ID.
- In the table part, states that differ only by one flag bit complemented in
  two banks (with their read data) are merged, because every reader and
  writer uses only XORs of the banks, and the counts are kept relative to the
  returned count, because adding one value to every stored count changes no
  difference the table forms. In both parts, read data and
  forwarding registers that no stage uses in the next cycle are dropped from
  the state, also where a newer write or the allocation forwarding takes
  their place.

Findings and the rules decided from them:

#. The earlier rule that every INIT reaching an initialized egress is a peer
   restart makes the two ends restart each other forever (INIT ping-pong).
   Sequence number 0 is now reserved for the INIT sent after reset and after
   link-up, and asks the peer to start over. An INIT that an egress receives
   with sequence 0 makes its own ingress send a fresh INIT (1 to 15), unless
   that ingress is already waiting for an INIT_ACK. Other INITs never do.
#. A repeated INIT that is applied again after the egress has sent data gives
   the egress more credits than the ingress has room (credit overrun). An
   egress now sends data only after it has seen a control flit without INIT
   from the peer's ingress (the confirmation that the INIT_ACK arrived). A
   repeat of the INIT it last applied (same sequence number, before that
   confirmation) does not set the counters again, except with sequence 0,
   where setting them again is harmless because no data has been sent. While an ingress waits for its
   INIT_ACK, every control flit it sends carries the INIT, and it holds its
   credit returns until the INIT_ACK arrives.
#. Returns and confirmations can reach an egress that was reset after the
   INIT they belong to. They are ignored there.
#. A node reset while the peer's egress had never received an INIT left the
   peer's ingress silent, so one direction never got credits (liveness
   failure). This is why an INIT with sequence 0 triggers a fresh INIT
   whatever the egress state.
#. Without the kept pin, an aliased flow whose packet timed out while still
   in the fabric moves at count zero after a plain resume and overtakes that
   packet (ordered delivery fails). With the kept pin the order run passes.
   Re-pin is safe only once nothing of the entry is left in the fabric.
#. The pipeline model found no fault in the final design, before and after
   the flags and the live bits moved into RAM.

Each finding is a directed test. The first four belong to the top-level link
tests: staggered link-up with INIT repeats, reset of one instance twice in a
row, reset of one instance whose peer never received an INIT, and a link drop
while an INIT or INIT_ACK is in flight. The fifth is ``ord_timeout_keep``, and
the ack and timeout race of the pipeline model is ``e2e_ack_timeout_race``.

Verification
------------

The unit tests are in ``dv/unit/e2e`` (top ``tb_e2e``). The reference model
tracks every allocation by its cookie and checks every event, decrement and
allocation against the rules above.

=====================  ===================================================
Test                   Content
=====================  ===================================================
e2e_full_rate          one allocation per cycle, acks back 2,300 cycles
                       later at one per cycle; the pool never runs dry and
                       one ACK event is sent per seven acks
e2e_id_exhaust         all 4,096 IDs taken in 4,096 consecutive cycles,
                       none offered for 300 cycles while all are out, 40
                       freed IDs offered again in the order of their frees
                       with the next generation, 64 freed IDs taken from
                       the recycled queue in 64 consecutive cycles, then
                       every ID acked and the pool full again
e2e_ack_timeout_race   TIMEOUT of one tick, acks spread across the moment
                       of expiry; every packet freed exactly once, late
                       acks stale, timeouts within the detection bound
e2e_stale_gen          extra acks with a wrong generation are counted and
                       free nothing
e2e_event_stall        event output ready 15% of cycles with acks and
                       timeouts; nothing lost or freed twice
e2e_quiet              acks dropped and no ID offered during the quiet
                       time, QUIET raised during the wait; reset in
                       mid-traffic
e2e_coalesce           flush by count, timer and slot, random deliveries
                       with egress backpressure, no record without a port
e2e_coal_race          stale data on the idle delivery bus; deliveries as a
                       record is flushed by its timer (the eighth pair at
                       the expiry), by count and by slot (a seven-pair
                       victim), then random bursts over twelve sources
                       with short timers and backpressure; every record
                       checked at its flush against the pairs pending
e2e_coal_dual          both streams every cycle: one source (pairs on
                       slots of six and seven), two sources filling in one
                       cycle, timer flushes and slot replacement beside two
                       deliveries, random traffic over 2 to 12 sources;
                       every pair acked once for its source, in order per
                       stream
e2e_coal_combos        one delivery per stream in one cycle from sources
                       holding 0 to 7 pairs each, or from one source, with
                       0 to 3 free slots, the victim on the slot the other
                       stream hits or on the free slot, and a timer expiring
                       beside the pair; both taken in that cycle
e2e_coal_drain         backlogs on both streams from 2 to 8 sources, eight
                       of them filling in the same four cycles, drained at
                       a delivery per stream per cycle with none held; then
                       short timers and 9 to 16 sources, a delivery held
                       only in a cycle in which a record leaves at a port
e2e_coal_sixteen       backlogs on both streams from sixteen sources in
                       turn, the streams 0 to 15 sources apart, and from 9
                       to 16 random sources, both port choices new in every
                       cycle; no delivery held and 160 or 200 pairs per
                       stream in as many cycles; then lane 1 of the port
                       choice never valid, a delivery held only in a cycle
                       in which a record leaves at a port
e2e_class_race         ordered IDs of every class with acks aimed at the
                       timeout scan of their ID; every ordered free gives
                       exactly one decrement of its class on
                       ``o_flow_dec_cls``, no later than its event
=====================  ===================================================

In ``e2e_coal_race`` the cycle of each flush is taken from the push strobe of
the record queue. The record pushed then must hold, in delivery order, exactly
the pairs of its source delivered before that cycle and not yet flushed,
followed by those taken in that cycle up to eight, stream 0 first, with zero
above the count and no pair twice. A record of fewer than
eight pairs must be due to the timer (its first pair at least ACK_TIMER
cycles old) or to slot need (a new source while eight are held). The records
loaded into the output stage must equal the pushed ones in order, the older
of two on the lane 0 port, and every delivered pair is acked once. The test
fails if any of the races above is not reached.

In every test a record new in the output stage must be on a port offered in
the cycle before, two records loaded together must be for different
destinations, and a record that waits must stay unchanged on its port.

``e2e_coal_dual`` runs the same flush check and a second one at the ports
that does not depend on when records are flushed. Every pair taken from a
stream must appear in exactly one record for its source NID, and the pairs of
one stream and source must appear in the order they were taken. The test
fails if one of these is not reached: a record filled by two pairs of one
source, two pairs on a slot of seven, two sources at seven pairs delivering
in one cycle, and a timer flush and a slot flush in a cycle with two
deliveries. It also fails if the bursts of one source or of two sources take
more than 64 cycles for 64 pairs per stream.

``e2e_coal_combos``, ``e2e_coal_drain`` and ``e2e_coal_sixteen`` run both
checks, keep every egress ready and fail on a delivery held against the rules
of Ack coalescing. The kind of each directed pair (open on a free slot, open on a victim, one to six
pairs, seven pairs) is taken from the pairs pending in the model, and
``e2e_coal_combos`` fails if a combination of two sources, two deliveries of
one source, a victim on the other stream's slot or on the free slot, two
victims, two records or a timer expiring beside the pair was not reached.
``e2e_coal_sixteen`` fails if fewer than 4,000 records are flushed by slot or
if no delivery is held with one port choice.

brg_csr: registers, counters and events
=======================================

brg_csr holds the register file behind the AXI4-Lite port, the per-port and
per-context counters, the error log, and the merge of the event sources into
the event stream and the interrupt. It keeps ``o_run`` low until every init
sweep has ended, its own included.

The files are in ``rtl/csr``. ``brg_csr`` holds the register file, the AXI4-Lite
channels, the port counters and the event merge. ``brg_csr_ctx`` holds the
context counters with their init sweep and read combine, and instantiates one
``brg_csr_lane`` for each increment lane.

Parameters
----------

============  =======  ========================================================
Name          Default  Meaning
============  =======  ========================================================
NUM_PORTS     4        fabric ports, one set of port counters each
NUM_STREAMS   2        ejection streams, one NOT_MATCHED lane each
NUM_EVT_SRC   7        event sources merged into the event stream
NUM_INIT      4        init sweeps of other units that ``o_run`` waits for
EVT_DEPTH     16       event queue entries
============  =======  ========================================================

Register access
---------------

A write is taken when its address and data are both valid and no write
response is pending. A read is taken when no other read is open and no write
is taken in the same cycle, so a write and a read presented together are
performed write first. The read address and the context selection are
registered at the handshake. In the next cycle an ordinary register is
selected from the registered address into the read data register, and a
window register starts its request instead.

================  =============================================================
Read              Data ready
================  =============================================================
ordinary          2 cycles after the address handshake
context counter   4 cycles, through the counter read path below
CTX_STATE,        when ``i_ctx_peek_done`` answers the request that
CTX_NEXT_SEQ      ``o_ctx_peek_valid`` made one cycle after the handshake
================  =============================================================

The port counters are flops, eleven per port, incremented by the pulses of
``i_ing_cnt`` and ``i_egr_cnt``. EVT_LOST is the eleventh. It also advances
by two for each cancelled link change (below). Any ``evt_lost`` pulse and any
cancelled change also sets IRQ_CAUSE bit 15.

Link state and port events
--------------------------

The live state of a port is its ``i_link_up`` bit while ENABLE is set and
``o_run`` is high. ``o_port_now`` gives it in the current cycle, and
``o_port_live`` gives it registered once. The egress gates ``o_tx_valid`` with
``o_port_now`` and registers it for its flush in the same edge. The own
ingress, brg_adapt and the port events below take ``o_port_live``, so every
user of the link state sees a change in the same cycle.

Each port keeps the level of its last event and a four-bit count of the
changes of ``o_port_live`` that have not yet been taken by the event merge.
The waiting events alternate from that level, starting with PORT_DOWN when
the level is up, so every fall and every rise is reported in order however
long the event queue is full. The count rises in the cycle in which
``o_port_live`` changes and falls when the merge takes the port's event. A
change while fifteen wait cancels the last of them, so its event and that of
the new change are not raised, and the port's EVT_LOST advances by two.

The ports with changes waiting share one input of the event merge and take
turns on it in round-robin order (brg_rr_arb), which moves on when the merge
takes a port event. A port whose link bounces therefore does not hold back
the events of another port.

Class map
---------

The class map and the ordered counts are held by host injection dispatch,
which applies or refuses each CLASS_VC write (brg_host_tx: host injection,
section Class map). The register block keeps registered copies of the map
and the counts, from which CLASS_VC, CLASS_BUSY and ORD_COUNT0..7 are read.
CLASS_BUSY bit c is formed from the copy of count c.

=====================  =========  ============================================
Port                   Direction  Meaning
=====================  =========  ============================================
o_class_wr_valid       output     one-cycle pulse, a CLASS_VC write
o_class_wr_map         output     the eight bits of the map that the write
                                  asks for, its byte strobes applied to the
                                  map
i_class_wr_done        input      one-cycle pulse, the write has been decided
i_class_wr_refused     input      with ``i_class_wr_done``, the classes
                                  refused
i_class_map            input      the map of dispatch
i_ord_count            input      the 13-bit ordered count of each class
=====================  =========  ============================================

A CLASS_VC write is taken like any other, but its response waits for the
decision. The request is registered at the handshake, dispatch registers it
again and decides in the next cycle, and the answer comes back registered
with the map and counts of the same edge, so the write response is valid five
cycles after the handshake and a read taken after the response returns the
state after the write. No other access is taken while a CLASS_VC write is
open, so a read presented with the write or after it is performed after it, as
for any other register.

A write with refused classes raises ERROR CLASS_VC_BUSY from an event
register of the register block (source 14, refused classes in detail bits 7:0,
cookie zero), which joins the event merge beside the port events. A CLASS_VC
write is not taken while that register still holds the event of the write
before, so no refusal is lost, and writes of other registers are not held by
it.

Context counters
----------------

Three lanes bring increments. Lane 0 is ``i_ctx_cnt`` from the matching engine,
with any of the eight counters other than NOT_MATCHED of one context. Lanes 1
and 2 are the delivery reports ``i_mdlv`` of the two ejection streams, and a
delivery with status NOT_MATCHED to a context below 256 increments that
context's NOT_MATCHED. Every lane may carry a set in every cycle, and nothing
stalls.

Each lane owns its storage, so each storage array sees one read-modify-write
per cycle. Lane 0 keeps a 256-bit word per context (eight 32-bit counters),
and lanes 1 and 2 keep one 32-bit NOT_MATCHED count each. A software read of
NOT_MATCHED returns the sum of the two delivery lanes.

==========  ==================================================================
Stage       Action
==========  ==================================================================
0           The lane's increment set is presented at the port.
1           The set is registered and the counter copy is read at its context.
            Two forward bits are registered, one when stage 2 holds the same
            context and one when stage 3 does.
2           The old word is zero if the context has a pending clear, the sum
            register if the first forward bit is set, the last-write register
            if the second is set, and the RAM data otherwise. Each counter with
            its bit set gets one added, and the word goes to the sum register.
3           The sum register is written to both copies and, for the next
            cycle, to the last-write register.
==========  ==================================================================

The RAM read in stage 1 misses two words of the same context. The word summed
in stage 2 of that cycle is not yet written and is in the sum register one
cycle later. The word written in stage 3 of that cycle is not returned,
because the RAM returns old data for a same-cycle write, and is in the
last-write register one cycle later. The first forward takes precedence, as
its word is the newer, so the two forwards cover every run of one context,
back to back or not.

Each lane keeps two ``brg_ram_2p`` copies of 256 words, written with the same
data in the same cycle. The counter copy's read port belongs to stage 1. The
read copy's read port belongs to software, so a software read never waits for
a free cycle, whatever the increment rate.

A read of the read copy issued in cycle r returns, one cycle later, the RAM
word with the same corrections as stage 2. The word summed in stage 2 in cycle
r is taken from the sum register when the read names the context of stage 2
in cycle r, the word written in cycle r from the last-write register when it
names the context of stage 3, and a pending clear reads as zero. The read path then registers
the selected counter of lane 0 and both NOT_MATCHED words, and in the next
cycle adds the two NOT_MATCHED words when that counter is read. The read is issued one cycle after the address handshake, so it returns
every increment presented before the handshake cycle.

Clear
~~~~~

A write of CTX_SELECT with bit 31 (byte 3 written) clears the context that
the write selects. A clear cannot take a write port, since an increment may
use every one in every cycle. Each lane therefore keeps a 256-bit pending-clear
vector in flops. The clear sets the context's bit in all three lanes, one cycle
after the write handshake, so that the increments presented in the handshake
cycle reach stage 2 after it and those presented before reach it earlier.
Stage 2 takes a set bit as a zero word and clears it when it sums the
context. Its sum reaches the RAM a cycle later, and until then the forwards
above return it. A set and a rewrite of the same context in one cycle leave the bit
set, because the set is the later of the two.

The init sweep writes zero to every word of the six RAMs, one context per
cycle for 256 cycles after reset, with the pending-clear bits reset. ``o_run``
stays low until the sweep has ended and ``i_init_done`` is all ones.

Assertions
----------

=============================================================  ================
Assertion                                                      Module
=============================================================  ================
every increment set is written three cycles after it arrives   brg_csr_lane
no increment set during the init sweep                         brg_csr_lane
no increment, clear or read during the init sweep              brg_csr_ctx
lane 0 never sets NOT_MATCHED                                  brg_csr_ctx
every context read is answered within 8 cycles                 brg_csr
no context read answer and no counter data without a request   brg_csr
no read taken while another is open                            brg_csr
the level and count of each port's events agree with its link  brg_csr
a port change is cancelled only while fifteen wait             brg_csr
a port event is taken only while a change waits                brg_csr
=============================================================  ================

Verification
------------

``dv/csr/unit`` drives brg_csr alone. Its reference counts are kept in the
testbench from the lane inputs and the register writes, in the order of the
specification (a read taken in a cycle sees the counts from before that
cycle's increments, and a clear in a cycle removes them). Every window read is
checked against them.

=================  ============================================================
Test               Content
=================  ============================================================
csr_ctx_random     all three lanes valid in every cycle on random and hot
                   contexts, with window reads, selects and clears, then every
                   counter of every context read back
csr_ctx_directed   the sweep, a read taken in the cycle of an increment, before
                   it and after it for every counter, clears between two
                   increments with a read taken in the cycle before or after
                   the clear, clear strobes, a long run on one context, and a
                   reset with every counter read back as zero
csr_evt_lost       EVT_LOST counts, IRQ_CAUSE bit 15 with its enable and clear
csr_ctx_state      CTX_STATE and CTX_NEXT_SEQ against a context table model
                   that answers after 1 to 8 cycles
csr_port_fair      all seven sources offer an event in every cycle and the
                   stream is open while port 0 changes every 7 cycles and
                   port 3 every 25 cycles, 16 times: the 16 events of port 3
                   in order, each within 52 cycles of its change, and EVT_LOST
                   0 for port 3. The events of port 0 alternate, and with its
                   EVT_LOST they account for every change.
=================  ============================================================

``dv/csr`` runs the register block inside ``brg_top``. Its test csr_ctx_top
enables a context, posts, cancels and sends a command of each rejected kind
through the receive command channel, and checks the counters, CTX_STATE and
CTX_NEXT_SEQ against the values the specification gives for those commands,
then the clear. In the tests below the event stream is held by a low
``i_evt_tready`` while posts to contexts out of range fill the event queue
with POST_REJECTED events.

=================  ============================================================
Test               Content
=================  ============================================================
csr_port_flap      port 2 down for 40 cycles and up again while 300 rejected
                   posts wait: every POST_REJECTED in order, then PORT_DOWN and
                   PORT_UP of port 2. The same drop left down gives PORT_DOWN.
csr_port_flaps     2, 15, 16 and 19 link changes on the four ports while the
                   stream is held: the events of each port in order, EVT_LOST
                   of two for 16 changes and four for 19, IRQ_CAUSE bit 15 and
                   ``o_irq``, then one event per change with the stream
                   running
csr_enable_events  PORT_DOWN and PORT_UP of the live ports as ENABLE clears and
                   is set, none for link changes while it is 0, and both
                   events when it clears and is set while the stream is held
csr_link_tx        control flits held on port 2 by a low ``i_tx_ready``: no
                   flit offered or taken from the cycle the link drops for one
                   cycle, nor after the ENABLE write, and the first flit
                   afterwards is the INIT with sequence 0 without the INIT_ACK
                   owed before
=================  ============================================================

Counter wrap at 2^32 is not tested.

Timing
------

Every port of the six counter RAMs is driven from a register. The write
enable, address and data come from the sum register of stage 3, or from the
sweep registers through a two-way select. The counter copy is read from the
stage 1 registers, and the read copy from the context selection taken at the
address handshake, with a read enable that is decoded at the handshake into a
register of its own. The RAM read data, the forward and clear select and the
32-bit adders therefore end in the sum register, and the write to the macros
has a cycle of its own.

Two other registers were added earlier. The lane inputs are registered before
the RAM read, because they come from other units late in the cycle, and the
read data register of the register map is fed from a registered address,
because the select over the whole map followed the input address before.

.. list-table:: ``make synth``
   :header-rows: 1

   * - Figure
     - ``UNIT=brg_csr``, RAM written from stage 2
     - ``UNIT=brg_csr``, RAM written from the sum register
     - ``UNIT=brg_csr_lane PARAMS="SLOTS 8"``, lane 0 alone
   * - cells
     - 35,493
     - 38,536
     - 9,356
   * - area (um2)
     - 11,305
     - 11,663
     - 5,480
   * - macros (fakeregfile_128x64)
     - 24
     - 24
     - 16
   * - worst setup slack after fanout repair (ps)
     - 521
     - 466
     - 699
   * - worst path after repair
     - ``i_evt_valid`` through the event arbiter to the error log
     - ``i_evt_valid`` through the event arbiter to the error log
     - ``rd_ctx_r`` to ``o_rd_data``
   * - counter RAM read data to the end of the add (ps)
     - 522, at the RAM write data
     - 601, at the sum register
     - 901, at the sum register

With the class map answer and the event register of CLASS_VC_BUSY, which adds
a source to the event arbiter, ``make synth UNIT=brg_csr NUM_CORES=2`` gives
39,108 cells, 11,765 um2 and 455.14 ps of worst slack after fanout repair,
from ``i_evt_valid`` through the event arbiter to the error log.

The first column was measured with the stock flop mapping and the other two
with the flop map of the synthesis document, which adds a gate in front of
every flop with a reset, so cells and slack do not compare exactly across
them. The worst path of the unit does not pass the counters. The add path
figure of the second column is the worst path of ``u_ctx``, which runs in a
delivery lane, and lane 0 has at least as much slack.

The configuration outputs are registers that fan out to every unit. Host
injection keeps its own copy of LOCAL_NID, and its front end a copy of the
class map of dispatch, because in the full design the path from CLASS_VC
through the admission of a host stream into its free list missed 575 MHz by
73 ps (brg_host_tx: host injection, section Timing). The class map request,
its answer, the map and the counts are registered at both ends.

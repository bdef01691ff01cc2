brg_ord_tbl: ordered-flow table
===============================

brg_ord_tbl holds one entry per ordered flow index: the pinned port, the
outstanding count, the frozen bit and the kept-pin bit. The caller hashes the
flow (``brg_pkg::flow_hash``), so flows that alias share an entry. It serves one
dispatch lookup, one dispatch update and one decrement in every cycle, and a
software resume in any cycle.

The file list is ``rtl/ord_tbl/ord_tbl.f``. ``brg_ord_tbl_flags`` holds the
frozen and kept flags, and ``brg_ord_tbl`` holds the counts, the lookup and the
init sweep.

Parameters
----------

============  =======  ========================================================
Name          Default  Meaning
============  =======  ========================================================
NUM_FLOWS     4,096    entries
FLOW_W        12       flow index width
============  =======  ========================================================

Tables
------

The count is kept as two counts that wrap at 2^13: a sent count written only
by dispatch and a returned count written only by decrements. The outstanding
count is their difference modulo 2^13, which is exact because no more than
4,096 packets are ever outstanding. Every table has one writer, and every
reader has its own copy. All tables are ``brg_ram_2p`` instances.

================  ===========  ==============================================
Table             Size         Writer and reader
================  ===========  ==============================================
dispatch, lookup  4,096 x 15   port and sent count; update stage writes,
                               lookup reads
sent, update      4,096 x 13   sent count; update stage writes and reads
returned, lookup  4,096 x 13   returned count; decrement stage writes, lookup
                               reads
returned, dec     4,096 x 13   returned count; decrement stage writes and reads
resume flags      128 x 64     four copies; resume writes
freeze flags      128 x 64     four copies; update freeze writes
timeout flags     128 x 64     four copies; timeout writes
================  ===========  ==============================================

An update freeze, a timeout and a resume can each change a different entry in
one cycle, and none of the three can be stalled. The flags are therefore
kept in three banks, one per writer, and the frozen and kept flags of an entry
are the XOR of its lanes in the three banks. A word holds 32 entries of two
bits. Each writer reads the three banks in stage 0 and in stage 1 writes its
own lane so that the XOR becomes the new flags, keeping the other 31 lanes of
its word. Every bank has a copy for each of the three writers and one for the
lookup, so that each copy has one reader.

After reset the init sweep writes zero into every entry of the four count
tables, one entry per cycle, and into every word of the flag banks in its first
128 cycles. ``o_init_done`` rises after 4,096 cycles. No access is allowed
before ``o_init_done``.

Pipeline
--------

Updates, decrements and resumes are registered at the ports, and their stages
U0, D0 and W0 run in the cycle after they are presented.

=====  ====================================================================
Stage  Action
=====  ====================================================================
L0     lookup request: read both lookup copies
L1     forward the write of the previous cycle, add the sends and subtract
       the decrements registered in L0 and L1, XOR the flag banks with the
       last write of each bank, apply the flag events registered in L0 and
       L1, register the port, the frozen flag and the busy flag
L2     result from the L1 registers
U0     update with send: read the sent copy
U1     forward the previous write, add one, write port and sent count
D0     decrement: read the returned copy
D1     forward the previous write, add one, write the returned count
W0     flag event (resume, update freeze or timeout): read its copy of each
       bank
W1     forward the last write of each bank and the lanes written by earlier
       writers of this cycle, write the own lane
=====  ====================================================================

The lookup result comes exactly two cycles after the request and reflects
every update, decrement, freeze and resume presented up to and including the
cycle of the request. Those presented in the two cycles after it are left
out, so that the result comes from registers. brg_host_tx forwards its own
updates of those two cycles (brg_host_tx: host injection, Dispatch pipeline).
``o_lk_busy`` is set when the outstanding count is not zero or the pin is
kept. ``o_lk_port`` is the pinned port and is meaningful only while the entry
is busy.

Hazards
-------

All four tables return the old data when a read meets a write of the same
entry. Each read-modify-write stage keeps its last write in a register and uses
it when the next access hits the same entry. The lookup adds up to two sends
and subtracts up to two decrements that were registered after its read and
were not yet written. The port follows the newest send.

A freeze (update freeze or timeout) and a resume of the same entry in one
cycle leave the entry frozen, because software has not seen that freeze yet. A
timeout and a resume with re-pin in one cycle leave the pin kept. In W1 the
writers therefore apply in the order resume, update freeze, timeout, and a
later writer reads the lane that an earlier one writes in the same cycle when
both address the same entry. A flag write of the previous cycle is forwarded
by word, since it also carries the other 31 lanes.

Decisions
---------

- An update freeze sets only the frozen bit. A timeout sets frozen and kept.
  A resume clears frozen; a resume with re-pin also clears kept.
- The frozen and kept flags are three XOR banks in RAM, not flop arrays (see
  Tables and Timing).
- A lookup is not ordered against a dispatch decision that uses it. A
  decrement, timeout or resume presented in the two cycles after the request
  is missing from the result. A flow then stays busy, and so pinned, up to
  two cycles longer, and a packet sent in that window after a timeout still
  counts and still goes to the pinned port, which keeps order. brg_host_tx
  drops only packets whose lookup, with its own forwarded freezes, showed the
  entry frozen.

Timing
------

The frozen and kept flags were 8,192 flops with per-bit set and clear logic
and 4,096-way read multiplexers, most of the cell count of the unit. They
moved into the flag banks (see Tables), 12 macros that each return a word of
32 entries about 220 ps after the clock edge. In L1 and W1 that word passes the
forwarding select, a 32-way lane select and three XOR levels before a register
or the bank write port, and no stage was added. The lookup result still comes
two cycles after the request.

In the full design the result still reached the dispatch decision through
logic. L2 compared the update and decrement presented in the result cycle with
the looked-up flow and adjusted the count before its zero test, so the path ran
from the dispatch's update register through both units. The events are now
registered at the ports, the result leaves out those of the two cycles after
the request, and L1 registers the busy flag with the zero test done. Every
lookup output comes from a register and every event input goes straight into
one.

``make synth UNIT=brg_ord_tbl`` gives 8,628 cells, 39,423 um2 and 140
fakeregfile_128x64 macros, of which 128 hold the four count tables, one macro
per 128 entries. The worst slack after fanout repair is 338 ps, from the init
sweep counter to the write address of the count tables. Against the 348 ps
port delays, the worst path to an output has 1,099 ps of slack and the worst
path from an input 1,109 ps, into the read enable of a lookup copy.

Verification
------------

The unit tests are in ``dv/unit/e2e`` (top ``tb_e2e``). A reference model of
the entry rules is stepped with the same inputs and every lookup result is
compared with the model entry as it stood after the events of the request
cycle.

=====================  ===================================================
Test                   Content
=====================  ===================================================
ord_hazard             random lookups, sends, freezes, decrements, timeouts
                       and resumes on one entry in every cycle
ord_alias              the same over four entries
ord_flag_word          the same over four entries in one word of the flag
                       banks
ord_timeout_keep       timeout at count zero keeps the pin, resume without
                       and with re-pin, timeout and resume in one cycle, and
                       the aliased reorder case of the order model
ord_reset_traffic      reset in mid-traffic, a lookup in the first cycle
                       after the sweep
=====================  ===================================================

Every test first reads random entries after the sweep, which starts from
random RAM contents, and checks that they are idle. The table, its forwarding
and the flag banks were also checked cycle by cycle in the Murphi pipeline
model (see the e2e unit document).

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

A word of the count tables holds the entries of four consecutive flows. Bits
11 to 2 of the flow index select the word and bits 1 and 0 the lane. A write
carries the whole word, so the update copy of the dispatch table holds the
ports as well as the sent counts. Each table of 1,024 words fills eight
128 x 64 macros, and the four count tables take 32 macros.

================  ===========  ==============================================
Table             Size         Writer and reader
================  ===========  ==============================================
dispatch, lookup  1,024 x 60   port and sent count of four entries; update
                               stage writes, lookup reads
dispatch, update  1,024 x 60   the same; update stage writes and reads
returned, lookup  1,024 x 52   returned count of four entries; decrement
                               stage writes, lookup reads
returned, dec     1,024 x 52   the same; decrement stage writes and reads
resume flags      128 x 64     four copies; resume writes
freeze flags      128 x 64     four copies; update freeze writes
timeout flags     128 x 64     four copies; timeout writes
================  ===========  ==============================================

An update freeze, a timeout and a resume can each change a different entry in
one cycle, and none of the three can be stalled. The flags are therefore
kept in three banks, one per writer, and the frozen and kept flags of an entry
are the XOR of its lanes in the three banks. A word holds 32 entries of two
bits. Each writer reads the three banks in stage 0, forms in stage 1 the word
of its own bank in which its lane makes the XOR the new flags, keeping the
other 31 lanes, and writes that word in stage 2. Every bank has a copy for each of the three writers and one for the
lookup, so that each copy has one reader.

After reset the init sweep writes zero into every word of the four count
tables, each word in four consecutive cycles, and into every word of the flag
banks in its first 128 cycles. ``o_init_done`` rises after 4,096 cycles. No access is allowed
before ``o_init_done``.

Pipeline
--------

Updates, decrements and resumes are registered at the ports, and their stages
U0, D0 and W0 run in the cycle after they are presented.

=====  ====================================================================
Stage  Action
=====  ====================================================================
L0     lookup request: read both lookup copies
L1     forward the words written in this and the previous cycle and
       select the lane, add the sends and subtract the decrements registered
       in L0 and L1, XOR the flag banks with the words written in this and
       the previous cycle, apply the flag events registered in L0 and L1,
       register the port, the frozen flag and the busy flag
L2     result from the L1 registers
U0     update with send: read the word of the update copy
U1     forward the words of U2 and of the last write, add one in the lane,
       set the port, register the word
U2     write the word into both dispatch copies
D0     decrement: read the word of the decrement copy
D1     forward the words of D2 and of the last write, add one in the lane,
       register the word
D2     write the word into both returned copies
W0     flag event (resume, update freeze or timeout): read its copy of each
       bank
W1     forward the words of W2 and of the last write of each bank and the
       lanes formed by earlier writers of this cycle, register the word of
       the own bank
W2     write the word into the four copies of the own bank
=====  ====================================================================

The write address, data and enable of every table come from the registers of
stage 2, or from the init sweep registers through a two-way select, and the
RAM wrapper decodes its row enables from them. Read addresses and enables
come from input ports or from the registers of stage 0, the timeout read
enable through one AND gate.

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

All tables return the old data when a read meets a write of the same word.
A read-modify-write writes a cycle after it adds, so its read misses two
writes, the one of stage 2 in the cycle of the read and the one of stage 2 in
the cycle after it. Stage 1 therefore takes the word held in stage 2 when it
addresses the same word, otherwise the last write kept in a register,
otherwise the RAM data. Whole words are forwarded, so an access to one lane
keeps the updates made to the other lanes of its word. The lookup forwards
the same two words, adds up to two sends and subtracts up to two decrements
that were registered after its read and are not yet in stage 2. The port
follows the newest send.

A freeze (update freeze or timeout) and a resume of the same entry in one
cycle leave the entry frozen, because software has not seen that freeze yet. A
timeout and a resume with re-pin in one cycle leave the pin kept. In W1 the
writers therefore apply in the order resume, update freeze, timeout, and a
later writer reads the lane that an earlier one writes in the same cycle when
both address the same entry. A flag write of the previous cycle is forwarded
by word in W1 and L1, the write of W2 before the last write, since each
carries the other 31 lanes.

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
forwarding select, a 32-way lane select and three XOR levels before a
register. The lookup result still comes two cycles after the request.

In the full design the result still reached the dispatch decision through
logic. L2 compared the update and decrement presented in the result cycle with
the looked-up flow and adjusted the count before its zero test, so the path ran
from the dispatch's update register through both units. The events are now
registered at the ports, the result leaves out those of the two cycles after
the request, and L1 registers the busy flag with the zero test done. Every
lookup output comes from a register and every event input goes straight into
one.

The count tables held one entry per word in 128 macros, and each update read
one of the 32 macros of a table, selected the row, added one and wrote all 64
macros of that table and its lookup copy in the same cycle. After placement
the macros spread over most of the die, wires took more than half of that
path, and it missed setup by 777 ps. Stage 2 now writes from registers, so
the wire to the write ports of a table has a cycle of its own, and four
entries share a word, so a table spans eight macros. The flag banks write
from registers in the same way.

``make synth UNIT=brg_ord_tbl`` gives 11,126 cells, 13,375 um2 and 44
fakeregfile_128x64 macros, 32 of them for the count tables. The worst slack
is 719 ps before and after fanout repair, from the flow register of W1 to the
word register of W2 in the flag banks. Against the 348 ps port delays, the
worst path to an output has 1,121 ps of slack and the worst path from an input
1,199 ps, into the read enable of a lookup copy. The layout, with the macros placed in columns by a script, is described in
Synthesis and layout (Macro placement and Layout results).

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
ord_count_word         as ord_alias over the four entries of one count
                       word
ord_bypass_depth       sends and decrements of one flow and of its
                       neighbour in the count word, 0 to 4 cycles apart,
                       so that each meets the one before in U1, U2, the
                       last write and the RAM, with a lookup in every cycle
ord_flag_flight        every pair of update freeze, timeout and resume, 0
                       to 4 cycles apart, on one flow or on two flows of one
                       count and flag word, with a lookup in every cycle
=====================  ===================================================

Every test first reads random entries after the sweep, which starts from
random RAM contents, and checks that they are idle. The table, its forwarding
and the flag banks were also checked cycle by cycle in the Murphi pipeline
model (brg_e2e: end-to-end tracking, Murphi models).

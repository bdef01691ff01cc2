brg_ord_tbl: ordered-flow table
===============================

brg_ord_tbl holds one entry per ordered flow index: the pinned port, the
outstanding count, the frozen bit and the kept-pin bit. The caller hashes the
flow (``brg_pkg::flow_hash``), so flows that alias share an entry. It serves one
dispatch lookup, one dispatch update and one decrement in every cycle, and a
software resume in any cycle.

The file list is ``rtl/ord_tbl/ord_tbl.f``.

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
reader has its own copy.

================  ===========  ==============================================
Table             Size         Writer and reader
================  ===========  ==============================================
dispatch, lookup  4,096 x 15   port and sent count; update stage writes,
                               lookup reads
sent, update      4,096 x 13   sent count; update stage writes and reads
returned, lookup  4,096 x 13   returned count; decrement stage writes, lookup
                               reads
returned, dec     4,096 x 13   returned count; decrement stage writes and reads
frozen            4,096 flops  freeze, timeout and resume
kept              4,096 flops  timeout and resume with re-pin
================  ===========  ==============================================

The four count tables are ``brg_ram_2p`` instances. The frozen and kept bits
are flop arrays, because an update freeze, a timeout and a resume can each
write a different entry in one cycle, which a RAM with one write port cannot
take, and none of the three sources can be stalled.

After reset the init sweep writes zero into every entry of the four tables,
one entry per cycle, and ``o_init_done`` rises after 4,096 cycles. The frozen
and kept bits are reset. No access is allowed before ``o_init_done``.

Pipeline
--------

=====  ====================================================================
Stage  Action
=====  ====================================================================
L0     lookup request: read both lookup copies
L1     forward the write of the previous cycle, add the sends and subtract
       the decrements presented in L0 and L1, read the frozen and kept bits
       with the events of this cycle applied, register the difference
L2     result: apply the update, decrement, freeze and resume presented in
       this cycle
U0     update with send: read the sent copy
U1     forward the previous write, add one, write port and sent count
D0     decrement: read the returned copy, set frozen and kept on a timeout
D1     forward the previous write, add one, write the returned count
=====  ====================================================================

The lookup result comes exactly two cycles after the request and reflects
every update, decrement, freeze and resume presented up to and including the
cycle of the result. ``o_lk_busy`` is set when the outstanding count is not
zero or the pin is kept. ``o_lk_port`` is the pinned port and is meaningful
only while the entry is busy.

Hazards
-------

All four tables return the old data when a read meets a write of the same
entry. Each read-modify-write stage keeps its last write in a register and uses
it when the next access hits the same entry. The lookup adds up to two sends
and subtracts up to two decrements that were presented after its read and
were not yet written, and applies those of the result cycle as well. The port
follows the newest send.

A freeze (update freeze or timeout) and a resume of the same entry in one
cycle leave the entry frozen, because software has not seen that freeze yet. A
timeout and a resume with re-pin in one cycle leave the pin kept.

Decisions
---------

- An update freeze sets only the frozen bit. A timeout sets frozen and kept.
  A resume clears frozen; a resume with re-pin also clears kept.
- The frozen and kept bits are flop arrays, not RAM (see Tables).
- A lookup is not ordered against a dispatch decision that uses it. A send
  presented in the cycle after a timeout froze the entry still counts and
  still goes to the pinned port, which keeps order; brg_host_tx drops only
  packets whose lookup showed the entry frozen.

Verification
------------

The unit tests are in ``dv/unit/e2e`` (top ``tb_e2e``). A reference model of
the entry rules is stepped with the same inputs and every lookup result is
compared in its own cycle.

=====================  ===================================================
Test                   Content
=====================  ===================================================
ord_hazard             random lookups, sends, freezes, decrements, timeouts
                       and resumes on one entry in every cycle
ord_alias              the same over four entries
ord_timeout_keep       timeout at count zero keeps the pin, resume without
                       and with re-pin, timeout and resume in one cycle, and
                       the aliased reorder case of the order model
ord_reset_traffic      reset in mid-traffic, a lookup in the first cycle
                       after the sweep
=====================  ===================================================

Every test first reads random entries after the sweep, which starts from
random RAM contents, and checks that they are idle. The table and its
forwarding were also checked cycle by cycle in the Murphi pipeline model (see
the e2e unit document).

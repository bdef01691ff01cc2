Matching engine
===============

The matching engine pairs MPI messages with posted receives. It is built from
three units and a wrapper:

=================  ==========================================================
Module             Contents
=================  ==========================================================
brg_mctl           the bank frame, stage registers, store port sequencing
brg_mctl_issue     queue heads decoded and checked against the locks, one
                   cycle ahead of the decision, arbitration, restart
                   register, flow resume
brg_mctl_decide    oldest pick, late locks, the outcome of every operation,
                   results, arrival stamps, event queue, counter lane
brg_mctl_write     the store writes of the write slot
brg_mctl_purge     purge of a disabled or resumed context, in slot 0 of the
                   entry arrays
brg_mctl_ctx       context state, context count table, delivery counts,
                   post sequence table, end-of-purge scanner, context read
brg_mpost          posted store: four banks, four bin tables, four walkers
                   with per-bank arbitration, free lists
brg_mpost_walk     one posted chain walker
brg_munexp         unexpected store: key store with arrival stamps, four
                   doubly linked lists, four bin tables, one walker, free list
brg_match          wires the three units; its ports are those of brg_mctl
                   facing the rest of the block
=================  ==========================================================

brg_mpost and brg_munexp hold data and walk chains. They make no decisions.
brg_mctl_decide decides the outcome of every operation and brg_mctl_write
drives every write to both stores, so the write sequencing of an operation is
in one place. The purge
writes through the same ports in slot 0.

Stores
------

Every table over 4,096 bits is a ``brg_ram_1p`` (one port, no write mask) or a
``brg_ram_2p`` (one read and one write port). A pointer that is updated alone
sits in its own array, so every update is one whole-word write.

================================  =========  ======  ========================
Table                             Rows       Bits    RAM
================================  =========  ======  ========================
posted key (per bank, 4 banks)    2,048      168     1p: ctx, rank, tag,
                                                     mask, sequence,
                                                     cookie
posted next (per bank)            2,048      13      1p
posted bins (per index, 4)        2,048      31      2p: head, tail, length
unexpected key                    8,192      104     1p: ctx, rank, tag, stamp
unexpected prev (per list, 4)     8,192      13      1p
unexpected next (per list, 4)     8,192      13      1p
unexpected bins (3 hashed lists)  2,048      31      2p: head, tail, length
age list heads (per context)      256        40      2p: head, tail, length
post sequence (per context)       256        32      1p
context counts (per context)      256        26      2p: entries, results
================================  =========  ======  ========================

A posted entry is named by a 13-bit pointer, bank in the upper two bits. A
post goes into the bank of its index while that bank has a free entry, else
into the bank with most free entries (lowest index on a tie), which is
registered from the counts with the allocation and free of the same cycle
applied, so that it is never behind the allocation that emptied it. The unexpected lists are the exact chain, the (context, tag)
chain, the (context, rank) chain and the context's age list.

Chains are bounded by the length in their bin, so the next pointer of a tail
and the prev pointer of a head are never read and never written. An append is
therefore one write to the old tail's next word and one to the new entry's
prev word, and an unlink decides head and tail by comparing the entry with the
bin's head and tail.

The context state and the purge kind are flip-flops (256 entries of 4 bits),
because every queue head and the purge read them in every cycle. The count of
entries held by a context and the count of results raised for it share one
word of the context count table, a RAM. Each update of a word reads it, adds
in the next cycle and writes it from a register in the cycle after that, and
the two words that reach the table only after the read are forwarded into
the add. A
flip-flop per context, updated with the add, tells whether the context holds
entries. The count of deliveries of each context stays in flip-flops (256
entries of 12 bits), because the delivery streams can each name a different
context in one cycle. The undelivered count of a context is its result count
less its delivery count, both wrapping at 12 bits. The post sequence is a RAM.

=============================  ======  =============================
Context count access           Slot    Source
=============================  ======  =============================
entry count, operation         3       append or unlink of stage 2
entry count, purge             0       unlink of the purge
result count                   2       result of slot 1, registered
end-of-purge scanner read      1       context the scanner looks at
=============================  ======  =============================

Bank frame
----------

Operations are issued at most one per frame of four cycles. An operation
spends two frames in flight: in stage 1 it reads, in stage 2 it decides and
writes. The stage 1 operation of one frame and the stage 2 operation of the
previous one share the frame as follows.

=====  ==================================  ====================================
Slot   Stage 1 (operation issued last)     Stage 2 (operation issued before)
=====  ==================================  ====================================
0      decision, bin reads of all its      oldest pick or unexpected
       chains, post sequence read          candidate, outcome, late lock check
1      walk read 1, bin data captured      result to brg_eject, first event,
                                           state update, late bin read
2      walk read 2, further walk reads     late bin data captured, end of a
       while a chain still needs them      purge
3      last walk data compared, queue      every store write, second event
       heads decoded for the decision
=====  ==================================  ====================================

Each key, pointer and next array is read at most twice and written at most
once in a frame (slots 1 and 2 read, slot 3 writes). Slot 0 of the entry
arrays is kept for the purge. Bin tables have their own read and write ports,
read in slots 0 and 1 and written in slot 3 by the operations, and read in the
other slots and written in slot 0 by the purge.

Walks read one entry per cycle. A walk that needs more than two reads holds
the frame in slot 2 (the stretch) for one cycle per further read, so the stage
2 writes of the other operation move out with it. An age list walked by a
post stretches the frame like a chain of the same length, up to
``AGE_WALK_LIMIT`` reads. The four posted walkers run
in parallel. When two of them want one bank in one cycle, which happens only
after an overflow placed entries in a foreign bank, the lower index goes first
and the other keeps its pointer and retries in the next cycle. A walk stops at
its first match, which is the oldest of its chain. The read of the following
entry is issued without waiting for the compare of the entry just returned, so
a walk that matches issues one read more, inside the walk window, and its data
is ignored.

Operations
----------

===================  ========================================================
Operation            Outcome
===================  ========================================================
message, context     The four posted chains of its key are walked. The
active               oldest of up to four first matches (``seq_older``) is
                     unlinked and the result is MATCHED with its cookie.
                     Otherwise the header is appended to its three chains and
                     its context's age list with the next arrival stamp and
                     the result is UNEXPECTED with that stamp.
message, context     NOT_MATCHED when the context is out of range, DISABLED,
not active           or PURGING after a disable. HANDED_OFF when PURGING
                     after a hand-off or a resume, or SOFTWARE.
post, context        The unexpected list of its index is walked: the exact
active               chain for a zero mask, the (context, tag) chain for
                     ANY_SOURCE with a zero mask, the (context, rank) chain
                     for any other mask, or the context's age list for
                     ANY_SOURCE with a mask. A header is eligible when its
                     context is equal, its rank is equal unless ANY_SOURCE,
                     and its tag is equal outside the mask, so an all-ones
                     mask takes the head of the age list. An age list walk
                     reads at most ``AGE_WALK_LIMIT`` headers. The first
                     match is the oldest. It is unlinked from all four lists
                     and a MATCH event carries the post's cookie and the
                     header's stamp. Otherwise the post is appended to the
                     posted chain of its index with its mask and the
                     context's post sequence, which then advances.
post, context not    POST_REJECTED event with the cookie. This includes
active               DISABLED and out-of-range contexts.
context enable       From DISABLED: ACTIVE, post sequence set from the cookie
                     field. Otherwise ERROR CTX_STATE.
context disable      From ACTIVE or SOFTWARE: PURGING with the disable kind.
                     Once the purge has removed every entry of the context
                     and every result of the context has been delivered,
                     DISABLED with DISABLE_DONE. Otherwise ERROR CTX_STATE.
context resume       From SOFTWARE: PURGING with the resume kind. Once the
                     purge is done and every result of the context (all of
                     them HANDED_OFF by then) has been delivered, ACTIVE with
                     RESUME_DONE. Otherwise ERROR CTX_STATE.
flow resume          Taken at once from the command channel; one cycle later
                     ``o_flow_resume_valid`` pulses with
                     ``flow_hash(rank[19:0], tag[2:0])`` and the repin bit.
cancel, context      The posted chain named by the command's rank, tag,
active               any_src and effective mask (the key the post was made
                     with) is walked for the first entry of the context with
                     that key and cookie, which is the oldest. On the ANY_TAG
                     and both-wildcards chains the stored mask must equal the
                     command's, and the tags are compared outside it. The
                     entry is unlinked and CANCEL_DONE carries the cookie.
                     Otherwise CANCEL_MISS.
cancel, context      CANCEL_MISS, whether PURGING, SOFTWARE, DISABLED or
not active           out of range.
unknown opcode       ERROR BAD_COMMAND, consumed.
===================  ========================================================

The mask of a POST or CANCEL is normalized once, in brg_mctl_issue, when the
command is decoded: the effective mask is all ones when any_tag is set and the
mask field otherwise, and zero for every other command. It travels in the
operation record (``op_t.mask``), and nothing after the decode reads any_tag.
The index of a post is ``{mask != 0, any_src}``: exact (0), ANY_SOURCE (1),
ANY_TAG (2) and both wildcards (3). It numbers the posted index and the
unexpected list alike. A message carries a zero mask and walks all four posted
chains, where an entry is eligible when its context is equal, its rank is
equal on the exact and ANY_TAG chains, and its tag is equal outside the mask
stored with it. Entries of the exact and ANY_SOURCE chains always hold a zero
mask, so those walkers compare the whole tag.

ERROR events from the matching engine carry source 15, and detail holds the
context in bits 15:0 and the command opcode in bits 18:16.

Arrival stamps count unexpected appends from zero after reset and wrap at
2^32.

Hand-off
~~~~~~~~

An append that would make one of its chains longer than ``CHAIN_LIMIT`` (16),
or that finds its store without a free entry, is not applied. A message is
delivered HANDED_OFF, a post gets a HANDOFF event followed by POST_REJECTED,
and for a message the HANDOFF event alone marks the cut. The reason is chain
(1), posted store full (2) or unexpected store full (3). A post that meets a
full chain in a full store reports posted store full.

A post that walks the age list of a context holding more than
``AGE_WALK_LIMIT`` headers reads only the first ``AGE_WALK_LIMIT`` of them.
When none of those is eligible, the post is not applied and is handed off in
the same way with reason 4 (age walk), ahead of the store and chain checks,
since it would not have been appended either way. An age list of at most
``AGE_WALK_LIMIT`` headers is walked to its end, and a post that finds none
there is stored. ``AGE_WALK_LIMIT`` is a parameter of brg_match and
brg_munexp, ``brg_pkg::AGE_WALK_LIMIT`` (16) by default.

In every case the context goes to PURGING with the hand-off kind.

A handed-off context keeps its entries. It reaches SOFTWARE with HANDOFF_DONE
once every result produced for it has been delivered, and its entries are
removed by the purge of a later resume or disable. While a context is PURGING
or SOFTWARE its messages are delivered HANDED_OFF (NOT_MATCHED while a disable
purges), its posts are rejected, its cancels miss, and enable and resume are
refused with ERROR CTX_STATE, except resume from SOFTWARE.

Purge
~~~~~

brg_mctl_purge removes the entries of one context at a time. It picks a
context that is PURGING with the disable or resume kind and still holds
entries, looking at one context per cycle, and works only in the slots that
the operations leave free: slot 0 of every entry array, slot 2 of the
unexpected bin tables, and slots 1 to 3 of the posted bin tables.

The unexpected headers go first. The head of the context's age list is read
in slot 2, the header's key and pointer words in slot 0, and its three hashed
bins are folded from the key. In slot 2 the purge takes the bins of the
header as locks, reads them with the age list head, and in slot 0 of the
next frame unlinks the header from all four lists, two frames per header.

The posted entries are found by a scan of the bin rows. A row is read in
every cycle outside slot 0 (all four indexes at once), and a row with an
empty chain in every index is passed. A row with entries is locked in all
four indexes in slot 2 and read again, and its chains are walked one entry
per frame in slot 0. An entry of the context is unlinked in slot 0 of the
following frame, with the predecessor known from the walk. The purge ends
when the context holds no entry, so a full scan (2,048 rows, about 2,700
cycles on an empty store) is needed only when an entry of the context sits in
the last rows.

An unlinked entry is freed in the cycle after its unlink, in slot 1, where no
operation allocates or frees. The entry count of the context drops with the
unlink. A decision in slot 0 of the next frame already sees the freed entry,
as it would have seen a free in slot 0.

A lock that the purge is about to take is shown to the issue logic as if it
were held: a header lock in the slot 2 in which the purge tries to take it,
a row lock from the scan hit on. Queue heads that meet a shown lock wait.
Operations already in flight can still hold the bins for two frames, and a
post in stage 2 can meet a header's bins late. After two failed
attempts on one header the purge therefore also holds back every post, and
every operation that meets the header's bins, until it has the lock. A header
lock is then taken within five attempts (one per frame) and a row lock within
three, whatever the traffic.

=======================================  ==================================
Step                                     Frames at most
=======================================  ==================================
row scan (2,048 rows, three per frame)   700 in all
unexpected header of the context         6 each
row found with entries                   4 each, lock and walk start
entry walked on such a row               1 each
posted entry of the context              1 each, for its unlink
=======================================  ==================================

The sum is the bound of the interface specification (Receive commands). A
frame is four cycles plus one per walk read beyond the second.

The end of a purge is raised by the end-of-purge scanner of brg_mctl_ctx,
which also checks the undelivered count. It looks at one context per frame.

Locks and hazards
-----------------

An operation takes its locks at the decision in slot 0. The lock set is the
context (any in-range context), and, for an active context, every bin it
reads or writes: a message locks its four posted bins and its three
unexpected bins, a post locks the posted bin of its index and the unexpected
bin of the list it walks (none for the age list, which the context lock
covers), and a cancel locks the posted bin of the post's index. Posted and
unexpected bins are separate lock spaces, and bins are compared per index as
table rows. With one decision per frame and two frames in flight, the only
operation an incoming one can meet is the one in stage 1, so a queue head is
blocked exactly when its lock set meets that operation's or the bins that the
purge holds or shows. While the purge holds operations back, a head that
meets the bins of its header waits too, and so does every post. The heads of
the four port queues and the command queue are arbitrated round-robin among
those not blocked, so a blocked head is passed.
At most one operation of a context is in flight, and the operations of a
context take effect in the order in which they are issued.

=============================================  ===============================
Hazard                                         Resolution
=============================================  ===============================
Stage 1 reads a bin or entry that stage 2      Locks: an operation is not
writes in the same frame.                      issued while its lock set meets
                                               the stage 1 operation's, and
                                               stage 2 writes only what it
                                               locked.
A post finds header X and must unlink it from  Late locks: the bins of X are
the (context, tag) and (context, rank)         computed from its key in stage
chains, whose bins it did not lock at issue.   2, slot 0. If the stage 1
A younger operation holds one of them.         operation holds one of them,
                                               it is dropped before its walk
                                               starts (it has only read bins),
                                               kept in the restart register,
                                               and issued first at the next
                                               decision, after the unlink.
                                               Older operations have finished
                                               writing by then, so the late
                                               locks never wait.
The stage 1 post has read the pointer words    The writes of slot 3 are
of its candidate X', and the stage 2           forwarded into the candidate
operation, unlinking or appending a            registers of the unexpected
neighbour of X' on a list, rewrites one of     walker, both on capture and
them in slot 3.                                while held.
A bin written in slot 3 is read in the next    The store writes the bin
slot 0.                                        macros one cycle after the
                                               write port and returns the
                                               registered word to a read of
                                               the same row in that cycle.
A context state change and the next decision.  State is written in slot 1 of
                                               stage 2 and by the end of a
                                               purge in slot 2, before the
                                               decode of slot 3 reads it for
                                               the decision.
The end-of-purge scanner and an operation on   The scanner skips contexts held
the same context.                              by stage 1, stage 2, the
                                               restart register or the purge.
The purge unlinks an entry on a chain that an  The purge takes a bin lock in
operation in flight reads or writes.           slot 2 only when neither stage
                                               holds the bin, including the
                                               late bins of a post in stage 2,
                                               and otherwise reads the header
                                               again in the next frame. Queue
                                               heads and the restart register
                                               wait while the purge holds or
                                               shows one of their bins.
A post in stage 1 has read the pointer words   Purge writes pass the same
of its candidate X' and the purge rewrites     forwarding into the candidate
one of them in slot 0.                         registers as slot 3 writes.
The scan reads a posted row without a lock.    A chain of a purging context
                                               never grows, so a row read
                                               empty holds none of its
                                               entries, whatever the
                                               operations do to it.
Event queue full.                              An operation is issued only
                                               when the event queue has room
                                               for the events of the two
                                               operations in flight, the new
                                               one and one being written, so
                                               no event is ever refused.
A context count word is read while an earlier  The word in the write register
update of it has not reached the table (slot   and the word written in the
3 and slot 0 updates come in consecutive       cycle before are forwarded into
cycles).                                       the add and into the scanner's
                                               read.
=============================================  ===============================

A late lock never meets a purge lock, because
the purge writes in slot 0, before the late bin read of slot 1, and releases
its locks in the same cycle.

Results, deliveries and events
------------------------------

A message gets exactly one result on ``o_mres`` (port, ticket, status,
handle), a one-cycle pulse that brg_eject always takes. Each result of an
in-range context raises that context's result count, and each ``i_mdlv`` of
an in-range context raises its delivery count. DISABLE_DONE and HANDOFF_DONE
wait for the two counts to be equal. A result of slot 1 reaches the count
table in slot 2, where the scanner checks, so the scanner takes a result on
its way for the context it looks at as undelivered. Events leave through an eight-entry queue in
the order they are raised.

Init and reset
--------------

After reset the bin tables and age list heads are cleared by a sweep of 2,048
cycles, and ``o_init_done`` rises two cycles later. The context count table
and the post sequence table are cleared by one sweep of 256 cycles at the same
time, which ends first at the full size. Until then, and while
``i_run`` is low, no request or command is taken. Control state, including the
free lists (which count fresh entries instead of sweeping), is reset; the
contents of the other RAMs are not.

Latency and rate
----------------

The queue heads are decoded (hash, context state) and checked against the
locks into registers in every cycle, and the decision in slot 0 arbitrates
among the heads that were valid and free in slot 3. The operation reads its
bins in the cycle of its decision, from the registered record. A request
offered in slot 3 is taken in the next cycle, one offered in slot 0 waits
four cycles, and the result in slot 1 of stage 2 follows five cycles after
the handshake, so a request takes 6 to 9 cycles from its offer. A chain of n
entries adds n - 2 stretch cycles.

=========================================  =========  ===================
Path                                       Target     Measured
=========================================  =========  ===================
offer to result, chains of at most 2       9 cycles   9 cycles worst
handshake to result, chains of at most 2   9 cycles   5 cycles
handshake to result, chain of 16           29 cycles  19 cycles
decisions, 64 contexts, chains of at most  1 per 4    4.000 cycles per
2, posts and messages mixed                cycles     decision
handshake to result, masked chains of 2,   9 cycles   5 cycles
and behind a masked age walk of 2
decisions, 64 contexts, walked lists of    1 per 4    4.000 cycles per
at most 2 with masked posts on the chains  cycles     decision
and masked ANY_SOURCE posts on age lists
handshake to result, ANY_TAG bank          9 cycles   6 cycles
overflowed
decisions, ANY_TAG bank overflowed         1 per 4    4.012 cycles per
                                           cycles     decision (missed)
=========================================  =========  ===================

The figures are measured by ``make test`` (unit/match_smoke latency for the
offer, unit/match latency_short, latency_long and match_rate, and for masks
mask_latency, mask_rate and mask_overflow).

The peak rate of the frame equals the target, so there is no margin. The
rate holds while some queue head is not blocked by the stage 1 operation. Any
lost frame lowers it: a restart after a late lock costs one frame, and a walk
over a chain of three or more entries stretches its frame. With keys drawn at
random (so that a few chains reach three entries) 4.001 to 4.003 cycles per
decision were measured.

Masked posts do not change the frame. A masked walker compares the tag under
the stored mask, one gate level more than the exact compare, within the same
cycle. An age list walk of at most two headers fits slots 1 and 2 like a
chain of two. When masked posts overflow the ANY_TAG bank, an overflowed
entry sits in the bank of another index, and a message whose walks of two
indexes read that bank in one cycle loses a read to the lower index. When the
reads no longer fit slots 1 and 2 the frame stretches, which lowered the rate
of mask_overflow to 4.012 cycles per decision (listed in the known issues).

Interfaces between the units
----------------------------

Every store access is driven by brg_mctl in the slot given above. Bin reads
return data in the next cycle. A walk starts in the cycle after its bin read,
from the head and length on the bin table's output, and runs while the walk
window is high (slots 1 and 2, stretch included). A walker raises ``more``
while it still needs a read in the next cycle. Candidates stay valid from the
end of the walk until the next walk starts.

=========================  ======================================================
brg_mpost port group       Meaning
=========================  ======================================================
bin read and data          per index: row, then head, tail and length
bin write                  per index: enable, row, head, tail, length
walk                       start, index mask, window, key, tag mask, cookie
                           compare flag and cookie, ``more``
candidate                  per index: found, pointer, predecessor, next, head
                           and tail flags, sequence, cookie
key and next write         one key word (with the mask) and one next word per
                           cycle
purge read                 pointer in slot 0, then context and next pointer
place, alloc, free         per index the pointer an append would take (from a
                           register), then alloc and free strobes, total free
                           count
=========================  ======================================================

=========================  ======================================================
brg_munexp port group      Meaning
=========================  ======================================================
bin read and data          three hashed rows and a context, then head, tail and
                           length of each of the four lists
bin write                  per list: enable, head, tail, length; three rows and
                           a context
walk                       start, list, window, key, ANY_SOURCE flag, tag
                           mask, ``more``, and ``over`` (the age list was longer
                           than the walk limit)
candidate                  found, pointer, key, stamp, prev and next on every
                           list (with slot 3 writes forwarded)
key, prev and next write   one key word and per list one prev and one next word
purge read                 pointer in slot 0, then key and the prev and next
                           words of every list
alloc and free             free entry pointer (from a register), alloc and free
                           strobes, count
=========================  ======================================================

Counters and context read
-------------------------

brg_match reports per-context counter increments to the register block and
answers its reads of the context table.

====================  =====  ==================================================
Port                  Dir    Meaning
====================  =====  ==================================================
``o_ctx_cnt_valid``   out    one increment set, contexts 0 to 255 only
``o_ctx_cnt``         out    ``ctx_cnt_t``: context and a mask of ``CNT_*`` bits
``i_ctx_peek_valid``  in     one-cycle read request, one at a time
``i_ctx_peek_ctx``    in     context to read
``o_ctx_peek_done``   out    one-cycle answer, within 8 cycles of the request
``o_ctx_peek``        out    ``ctx_peek_t``: state (``ctx_state_e``) and the
                             next post sequence, valid with ``o_ctx_peek_done``
====================  =====  ==================================================

An increment set is raised in slot 1 of stage 2, one cycle after the outcome
is decided, so there is at most one per cycle and one per operation.

==================  ==========================================================
Bit                 Set for
==================  ==========================================================
CNT_POST            every POST command taken for the context
CNT_MSG             every message taken
CNT_MSG_MATCH       a message delivered MATCHED
CNT_POST_MATCH      a post that took an unexpected header (MATCH event)
CNT_UNEXP           a header stored as unexpected
CNT_HANDOFF         every HANDOFF event
CNT_CANCEL          every CANCEL command taken
CNT_REJECT          every POST_REJECTED event and every ERROR CTX_STATE
CNT_NOT_MATCHED     never (the register block counts NOT_MATCHED deliveries)
==================  ==========================================================

A context read takes the post sequence table in a cycle outside slot 0 that no
sequence write uses, at the latest in the next slot 2, and answers two cycles
after that read, at most six cycles after the request. The state is taken in
the cycle of the table read. An enable writes the state and the first
sequence in the same cycle (slot 1 of stage 2), so a read sees both or
neither. A post in flight advances the sequence only in its write slot.

Timing
------

``make synth UNIT=brg_match`` synthesizes the engine alone. Four kinds of
path were cut for 575 MHz.

* Issue decision. The fold of each queue head's key, the context state lookup
  (a 256-way select), the lock compares against stage 1 and the purge, the
  round-robin arbitration and the select of the issued record formed one path
  from the request ports to the stage 1 register and to the ready outputs.
  brg_mctl_issue now decodes and checks every head into registers in every
  cycle, and the decision only arbitrates among the registered results. This
  holds because a waiting head does not change, the stage 1 operation stays
  until the decision, context state changes only in slots 1 and 2, and the
  purge shows a lock before it takes it. The decision moved from slot 3 to
  slot 0, where the operation's bin reads are addressed from the registered
  record through the arbitration select, so that the register costs no cycle
  from the offer: a request still takes 6 to 9 cycles, and the handshake moved
  one cycle later.
* Placement of a posted append. The bank with most free entries was chosen
  from the free counts by a chain of compares that fed the append's pointer
  into the key, next and bin writes. brg_mpost now chooses it from the counts
  of the next cycle (this cycle's allocation and free applied) into a
  register, so the choice is exact and off the append path.
* Walks. A walker's read request waited for the compare of the entry just
  read, so the path ran from the RAM output through the 72-bit key compare,
  the bank arbitration and the address select back to the RAM. The posted
  and the unexpected walkers now request the next entry without the compare,
  and the one extra read at a match is dropped. The compare goes only to
  registers and to the stretch decision.
* Frees. The free strobe and pointer of a purge were decoded from the purge
  state, and the merge with the operation's free selected the pointer, which
  fans out to every macro of a free queue in the store. Alone the engine met
  the clock on these paths. In the hierarchical synthesis of the full design
  (``make synth``) the net from the merge into the store got no buffers and
  the paths missed the clock by 236 ps (unexpected store) and 149 ps (posted
  store). brg_mctl now drives both free pointers from registers, loaded in
  the cycle before the free, and the purge strobes from registers one cycle
  after the unlink. The operation's free keeps its cycle.

None of the changes alters the frame or the rate, and none adds a cycle from
the offer of a request to its result.

The tag ignore masks add one gate level to the walk compares, which run from
the key macros to registers and to the stretch decision, widen the posted key
word to 168 bits, and put a compare of the age list length against
``AGE_WALK_LIMIT`` between the age bin macro and the walker's count register.
The read enables keep their paths: the first read of a walk is enabled by a
list that is not empty, not by the limited count. After these changes ``make
synth UNIT=brg_match NUM_CORES=2`` passed with a worst setup slack of +327 ps
after fanout repair and no failing endpoint, on a path from the stage 2 record
in brg_mctl to the write data of a posted bin macro, the append's head and
length. The unit has 131,643 cells, against 132,506 before, and 68 macros of
2,048 by 39 bits, four more than before, because the 168-bit posted key word
takes one macro more in each bank. The worst path inside brg_munexp, where the age walk
count sits, had +568 ps, and no path through a masked compare was among the
worst of any instance.

=====================================  ===========  ===============  ================
``make synth UNIT=brg_match``          Before       After the first  Free pointers
                                                    three            registered
=====================================  ===========  ===============  ================
worst setup slack after fanout repair  -426 ps      +330 ps          +330 ps
worst path                             free count   ``i_run`` to a   ``i_run`` to a
                                       to a bin     posted bin       posted bin
                                       table macro  table macro      table macro
brg_mctl to the posted free lists      not taken    +520 ps, from    +628 ps, from
                                                    the purge state  the stage 2
                                                                     record
brg_mctl to the unexpected free list   not taken    +768 ps, from    +846 ps, from
                                                    the purge state  the free
                                                                     pointer
cells                                  130,663      132,699          132,506
=====================================  ===========  ===============  ================

The two brg_mctl rows are the worst paths after fanout repair from brg_mctl
into the free lists of the stores (for the posted store also into its bank
choice), read from the same netlists. After the change no path runs from the
purge into a free list.

The context counts follow the rule that the address, data and enable of a
macro come from registers. An update's read address is the context of the
stage 2 operation, the purge or the registered result, selected by the slot.
The add sits between the read data and the write register, and the write one
cycle later is driven from that register. Because of that cycle, the word in
the write register and the word written before it are forwarded into the add
and into the scanner's read, and the flip-flop that tells whether a context
holds entries is taken from the add in the cycle of the update, so the purge
and the scanner see the count exactly as when it was a flip-flop. The
scanner's compare of the result and delivery counts runs from the count
macros to the context state and to the end-of-purge event, which are
flip-flops. ``make synth UNIT=brg_mctl_ctx NUM_CORES=2`` gives 31,771 cells
and +309 ps after fanout repair (Synthesis and layout, Units and
sub-modules).

Macro ports of the stores
~~~~~~~~~~~~~~~~~~~~~~~~~

The macros of a store table spread over the die once placed, so the address,
write data and enables of each macro should come from a flop or from one
small multiplexer of flops. The table lists what drives them in brg_mpost and
brg_munexp. Macro counts are those of the synthesis RAM wrappers.

=====================  =======  ==============================  ==============================
Table                  Macros   Write port                      Read address and enable
=====================  =======  ==============================  ==============================
posted bins            4 x 16   write stage registers           brg_mctl, issued record or
                                                                purge row (exception)
unexpected bins and    3 x 16,  write stage registers           brg_mctl, issued record, late
age list heads         2                                        rows or purge (exception)
posted key             4 x 5    data from stage 2 registers,    walker pointer through the
                                pointer from the place          bank arbitration (exception)
                                register, in slot 3
posted next            4 x 1    brg_mctl write and purge        as the posted key
                                logic (exception)
unexpected key         12       data from stage 2 registers,    walk pointer or purge
                                pointer from the free entry     pointer (exception)
                                register, in slot 3
unexpected prev and    8 x 4    brg_mctl write and purge        as the unexpected key
next                            logic (exception)
free list queues       4 x 16,  ``brg_free_list``, pointers     ``brg_free_list``, pointer
                       64       and data from registers,        from a register, enable from
                                enable from its counts          its counts
=====================  =======  ==============================  ==============================

The bin tables and the age list heads are written from a write stage in the
store, one cycle after their write ports. The length increment or decrement,
the head and tail selects of an unlink and the merge with the purge's writes
therefore have a cycle of their own before the 16 macros of a table. A read
of a row in the cycle in which the registered write goes into the macros
would return the old word, so the store keeps the registered word and returns
it to that read. Every bin read therefore returns what it did before. A write
of slot 3 is seen by the decision's read in the next slot 0, and a purge
write of slot 0 by a read in slot 1.

The pointer an append takes leaves each store from a register, the posted
place per index and the unexpected free entry. Allocations are made only in
slot 3 and frees only in slots 1 and 3, so no allocation or free falls in the
cycle before an allocation and the register holds the current pointer, which
an assertion checks at every allocation. The free list selects are thereby
off the key, next and prev write ports.

Three groups of paths keep RAM data or compares in front of macro ports.

* Entry array writes. The key, next and prev arrays are single-port macros,
  and every cycle of the frame uses them. Slot 0 is the purge's read or
  write, slots 1 and 2 and the stretch are walk reads, and slot 3 is the
  operation's write. A write stage in the store would move the write into
  the next slot 0, where it meets the purge, and a fifth slot would lower the
  rate below one decision per four cycles. The key arrays take their data and
  pointers from registers. The next and prev words are written directly from
  the write logic of brg_mctl, whose enables come from the head and tail
  compares of an unlink or the zero test of the bin length, and whose
  pointers pass the merge with the purge's writes.
* Walk reads. A walk reads one entry per cycle at the next pointer that the
  previous read returned, and starts at the head read from a bin table. In
  brg_mpost the pointer passes the walker's select and the bank arbitration
  to the six macros of one bank. In brg_munexp it passes the list select to
  the 44 entry macros. In both stores the read enable of a walk start
  includes the zero test of the length read from the bin table. A register
  on this path would take two cycles per entry, so a chain of two would no
  longer fit slots 1 and 2 and every such walk would stretch its frame.
* Bin reads. The read enable and rows of the bin tables and the age list
  heads come from brg_mctl in the cycle of the read. In slot 0 the issue
  arbitration selects the registered record and, with the room test of the
  event queue, enables the read, so that the decision costs no cycle from the
  offer (see the issue decision above). The purge's header and row lock reads
  are enabled by the lock compares against both operation stages in the late
  slot in which the lock is taken, and its row scan enables each next read
  from the zero test of the lengths just read from the posted bin macros. One
  enable reaches the 64 macros of the posted tables, and one the 50 of the
  unexpected tables and the age list heads.

The free list queues sit in ``brg_free_list``, whose enables are decoded from
its own counts, and were left as they are. ``brg_fifo_ram`` decides in the
cycle of each push whether the entry goes to its output stage or to the RAM,
and reads the RAM only when an output slot is free for the data of the next
cycle, so that an allocation in every cycle sees no bubble. The count compares
and the output stage arithmetic therefore reach the enables of 16 macros in
each posted bank and of 64 in the unexpected store.

The post sequence table (one fakeram7_256x32) is written with the stage 2
sequence plus one. That increment is registered beside the stage 2 sequence,
from the stage 1 sequence, so the write data is a select between that
register and the cookie of a context enable, and the write keeps its slot.

Each store was synthesized alone after these changes, with the port budgets
standing for brg_mctl. Neither has a failing endpoint. In both the worst path
between registers and macros is the walk start, from the bin macro through
the bypass select and the walker's select to the address of the key macros.

==================================  ===========  ===========  ==========================
Figure                              brg_mpost    brg_munexp   Worst path after repair
==================================  ===========  ===========  ==========================
cells                               19,392       12,507
fakeram7_2048x39 macros             24           44
fakeregfile_128x64 macros           128          114
worst slack after fanout repair     359 ps       448 ps       ``i_walk_start`` and
                                                              ``i_walk_list`` to
                                                              ``o_walk_more``
register or macro to register or    651 ps       496 ps       bin macro to the key
macro                                                         macro address
==================================  ===========  ===========  ==========================

The figures were measured by ``make synth UNIT=brg_mpost NUM_CORES=1`` and
``make synth UNIT=brg_munexp NUM_CORES=1``.

``make synth UNIT=brg_match NUM_CORES=2`` on the same RTL gives 133,996
cells, against 131,643 before, with the same 311 macros, and a worst setup
slack of +355 ps after fanout repair (+341 ps before repair) with no failing
endpoint. The worst path now runs from ``i_run`` through the issue decision's
bin row to the bypass register of a posted bin table, where the row is
compared with the registered write. The path from the stage 2 record to the
write data of a posted bin macro, the worst before, ends at the write stage.
Inside brg_mpost the worst path between registers and macros (+393 ps) runs
from the read data of a posted bin macro to the same bypass register. The
timing log names only its ends, and the one logic path between them is the
length test of the purge's row scan, which enables the next scan read and
selects its row. These brg_match figures predate the registered sequence
increment. ``make synth`` on the full design with it gives ``u_match``
276.92 ps between registers, on the path from the read data of a posted bin
macro to a bypass register of brg_mpost, and ``u_match/u_mctl`` 377.51 ps
(Synthesis and layout, Full design).

Design decisions
----------------

* The frame is a fixed four-cycle schedule of two overlapping stages, with
  slot 0 of the entry arrays left for the purge, instead of an arbiter per
  array.
* A post locks at issue only the chains it walks and appends to. The
  header's other chains are locked late.
* A cancel names its post by the full post key (rank, tag and wildcard
  flags) as well as the cookie, so that it walks one chain in its frame like
  a message does, rather than in slot 0. Without the key the post could only
  be found by a search of the whole posted store. The receive command format
  of the interface specification marks these fields as used by posts only,
  and a cancel that leaves them zero looks on the exact chain of rank 0 and
  tag 0.
* The index of a post is carried with the operation as two bits
  (``{mask != 0, any_src}``), which number the posted index and the
  unexpected list alike. The effective mask is formed once at the decode, so
  that an all-ones mask field and the any_tag bit cannot lead to different
  lists, stored masks or cancel compares.
* Masked posts share the ANY_TAG and both-wildcards indexes with ANY_TAG
  posts instead of having indexes of their own, so a message still walks
  four chains. Each posted entry stores its mask, which costs 32 bits per key
  word, and a masked walker compares the tag under the stored mask.
* The age list walk of a masked ANY_SOURCE post is bounded by
  ``AGE_WALK_LIMIT`` rather than by the store, so that one post cannot hold
  the frame for thousands of cycles. The count is clamped at the start of
  the walk into the walker's register, and the read enable of the first read
  tests only that the list is not empty, so the limit compare stays off the
  RAM enable.
* Posts to DISABLED or out-of-range contexts are rejected with POST_REJECTED.
* Disable is accepted from ACTIVE and SOFTWARE, and refused while PURGING.
* The undelivered count covers every result of the context, not only the
  HANDED_OFF ones.
* A hand-off does not purge. The entries stay until a resume or a disable
  purges them, and HANDOFF_DONE waits only for the deliveries. A purge at the
  hand-off would change the chains of other contexts that share bins with
  the handed-off one, which the hand-off tests of aliasing contexts rule out.
* The purge runs one context at a time and in the background, with no rate
  target. Posted entries are found by the row scan, because the posted
  chains are not linked per context.
* The purge yields to the operations until it has failed twice on one
  header, and then holds the operations on its bins back. Traffic on the
  bins of a purged context waits a few frames, and the purge has a bound.
* Flow resume does not enter the frame and is not ordered against other
  commands behind it.
* A walk issues the read of the next entry before the compare of the current
  one is known, so a match found in a stretch cycle still costs that cycle.

Unit testbench
--------------

The engine's own directed testbench (module ``tb_match_smoke``) runs these
tests. Expected values are worked out by hand from the rules above or come
from a small exact-matching model applied in the order in which the engine
takes operations, which is the order of effect within a context. After most
tests a structural audit reads both stores through the RAM models and checks
that every chain reaches its tail in exactly its length, that prev pointers
mirror next pointers, that every entry folds to the bin it hangs on, that a
posted entry holds a nonzero mask exactly when it hangs on the ANY_TAG or
both-wildcards index, and that the entries on chains are exactly the
allocated ones.

============  ==============================================================
Test          Checks
============  ==============================================================
smoke         posts and messages in three contexts, oldest first in both
              directions, sequence wrap, disabled and out-of-range contexts
commands      enable, disable with DISABLE_DONE after delivery, wildcard
              posts, cancel by key and cookie, disable of a context with
              entries in both stores, refused commands and their ERROR
              events, flow resume hash
handoff       posted and unexpected chain limits, behaviour after the cut,
              HANDOFF_DONE with entries held, resume with its purge and
              RESUME_DONE, matching after resume
latency       request-to-result latency at chains of at most 2 and of 16
rate          decisions per cycle over 64 contexts, posts and messages
              mixed, every chain at most 2 entries; pairing of every key
late_lock     forced late-lock restarts and pointer forwarding between
              aliasing contexts, with the audit after each round
reset         reset under traffic, requests offered in the first cycle
              after reset, state and stores empty afterwards
stress        random exact traffic with event backpressure and delivery
              gaps, checked against the model
fill          both stores filled, overflow placement, store-full hand-offs
purge         contexts disabled and enabled again, and one context per round
              handed off and resumed, under traffic on aliasing chains, then
              every context disabled; the completion events are counted and
              both stores must end empty and pass the audit
purge_race    a disabled context holding headers and posts on one exact bin
              is purged while another context appends, matches and unlinks
              on the same bin in both stores, with the audit afterwards
============  ==============================================================

Removing either the pointer forwarding or the late-lock restart makes
late_lock fail its audit, and removing the purge's lock check against stage 1
makes purge_race fail its audit. The unit/match test purge_lock reaches queue
heads that meet a header lock held by the purge and checks that none is taken
while the lock is held.

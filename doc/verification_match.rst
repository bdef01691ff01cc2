Matching engine verification
============================

The matching engine (``brg_mctl``, ``brg_mpost`` and ``brg_munexp``) is checked
against a transaction-level reference model, ``match_model``, written from the
Matching, Receive commands and Events sections of the interface specification.
The model does not import ``brg_pkg``. It folds its own bin keys and decodes
its own command and event layouts, so that an error in the package is caught
rather than shared. The top-level scoreboard can call the same model.

Reference model
---------------

The model keeps, per context, a state (disabled, enabled, handed off or
resuming), the next post sequence, its live posts in post order and its unexpected headers in
arrival order. It also keeps the length of every chain: four indexes of 2,048
bins for posts and three for headers. A chain counts the entries of every
context whose key folds to its bin. The bin of a key is the XOR of the 11-bit
slices of the 80-bit key, as given in the specification.

==========================  ==================================================
Method                      Effect
==========================  ==================================================
``message``                 returns status and handle of an arriving message
                            (ctx, rank, tag)
``command``                 applies one 128-bit receive command
``post``                    takes the oldest eligible header (MATCH event) or
                            stores the post (ctx, rank, any_src, tag, any_tag,
                            cookie)
``enable``                  enables a context at a first sequence
``disable_ctx``             purges and disables a context
``resume_ctx``              purges a handed-off context and enables it again
``cancel``                  removes a live post
``delivered``               one result of the context reached the host
``check_stamp``             relates a model stamp to a design stamp
``check_stamps``            final stamp checks
==========================  ==================================================

Events are appended to the ``events`` queue and flow resumes to
``flow_resumes``, in the order in which the engine must raise them for one
context. The static functions ``bin_exact``, ``bin_any_src``, ``bin_any_tag``,
``bin_both``, ``flow_hash`` and ``encode`` are used by the tests to build
colliding keys and commands.

A message to a context that is disabled, or numbered 256 or above, is
NOT_MATCHED. Otherwise the model picks, among the posts of the context that
accept the rank and tag, the one whose sequence is oldest by the wrap-safe
compare (``a - b`` negative as a signed 32-bit number). With no match the
message becomes an unexpected header, unless the unexpected store is full
(HANDOFF reason 3) or one of its three chains already holds 16 entries
(reason 1). A post takes the header of its context with the oldest stamp that
it accepts, or is stored unless the posted store is full (reason 2) or its
chain holds 16 entries (reason 1). When both a full store and a full chain
apply, the store reason is given. A hand-off does not apply the operation. It
raises HANDOFF, then POST_REJECTED for a post, and every later message of the
context is HANDED_OFF and every later post POST_REJECTED. The entries of the
context stay in the stores and on their chains.

A post to a context that is disabled, out of range, handed off or resuming is
reported POST_REJECTED with its cookie. A cancel takes the oldest live post of
the context whose cookie, ANY_SOURCE and ANY_TAG flags, rank (unless
ANY_SOURCE) and tag (unless ANY_TAG) equal those of the command, and raises
CANCEL_DONE. It raises CANCEL_MISS when there is none, and for a context that
is not enabled.

RESUME_CTX of a handed-off context purges its entries at once and puts it in
the resuming state, in which it still behaves as handed off. RESUME_DONE is
raised, and the context enabled with its sequence continuing, once every
result of the context has been reported delivered. The design may end its
purge after that point, so a test offers nothing to a resuming context
between its last delivery report and the RESUME_DONE it sees.

Arrival stamps
~~~~~~~~~~~~~~

Stamps count from zero after reset, one per stored header across all
contexts. Because headers of different contexts may be stored in another
order than the model takes them, the design's stamps are compared as a
relation. The first design stamp seen for a header is recorded against the
model's stamp, and every later sight of either must agree. At the end of a
test, the design stamps must be distinct, must cover a range without gaps that
starts at zero, one value per stored header, and must rise (wrap-safe) within
each context in arrival order. The order of stamps between contexts is not
checked.

Rules the model assumes
~~~~~~~~~~~~~~~~~~~~~~~

The specification does not state the following. The model follows these
rules, and no test depends on the first three.

* CTX_DISABLE of a disabled or out-of-range context raises ERROR CTX_STATE.
* RESUME_CTX of a resuming context raises ERROR CTX_STATE.
* RESUME_CTX issued before HANDOFF_DONE purges the context like a later one,
  and HANDOFF_DONE is still raised. The tests issue RESUME_CTX only after
  HANDOFF_DONE.
* The rank of an ANY_SOURCE post and the tag of an ANY_TAG post take no part
  in a cancel. The tests cancel with the fields as posted, so the design may
  compare them too.
* HANDOFF_DONE is raised once every result of the context issued up to the
  cut, including the HANDED_OFF result that caused it, has been reported
  delivered. It is raised at once when none is outstanding.
* RESUME_DONE waits for every outstanding result of the context, which after
  HANDOFF_DONE are all HANDED_OFF results.
* CTX_DISABLE purges the live posts and headers of the context and disables
  it. DISABLE_DONE is raised once every result of the context issued before
  the disable has been reported delivered.
* Reserved command bits are ignored.
* RESUME_FLOW is forwarded with the flow index ``flow_hash(rank[19:0],
  tag[2:0])`` and the repin flag.

Unit testbench
--------------

The testbench (``dv/unit/match``) drives the engine through
``brg_match_harness``, which instantiates the three modules together and has
the ports below. Requests and results are packed with the first listed field
in the most significant bits. The testbench imports ``brg_pkg`` only for the
type of ``i_cfg``.

=====================  =====  ======  ==========================================
Port                   Dir    Width   Meaning
=====================  =====  ======  ==========================================
i_run                  in     1       held high
i_cfg                  in     cfg_t   all events enabled
o_init_done            out    1       end of the init sweep
i_mreq_valid           in     4       match request, per port
i_mreq                 in     4x82    ctx 16, rank 24, tag 32, port 2, ticket 8
o_mreq_ready           out    4       request taken
i_cmd_tvalid           in     1       receive command valid
o_cmd_tready           out    1       receive command taken
i_cmd_tdata            in     128     receive command
o_mres_valid           out    1       result, always taken
o_mres                 out    45      port 2, ticket 8, status 3, handle 32
i_mdlv_valid           in     2       delivery report, per stream
i_mdlv                 in     2x19    ctx 16, status 3
o_flow_resume_valid    out    1       flow resume
o_flow_resume_flow     out    12      flow index
o_flow_resume_repin    out    1       release the kept pin too
o_evt_valid            out    1       event valid
o_evt                  out    128     event record
i_evt_ready            in     1       event taken
o_posted_free          out    14      free posted entries
o_unexp_free           out    14      free unexpected entries
o_ctx_cnt_valid        out    1       counter increment set
o_ctx_cnt              out    17      context 8, increment mask 9
i_ctx_peek_valid       in     1       context read request
i_ctx_peek_ctx         in     8       context to read
o_ctx_peek_done        out    1       context read answer
o_ctx_peek             out    34      state 2, next post sequence 32
=====================  =====  ======  ==========================================

The model is called at the handshake of each request and command, in the
cycle in which it is taken. The specification lets the engine take messages
of one context on different ports, and a command and a message of one context
whose windows overlap, in either order. The driver removes that freedom from
the stimulus so that the expected values are exact: all messages of a context
that are in flight use one port, and a command is never offered in the same
cycle as a message of its context. Operations of different contexts are free
to meet in one cycle and on one chain.

Each result is checked for its ticket, its status and its handle, and for
coming after every earlier result of its context. A delivery report follows
each result after a random delay on a random stream. Events are compared per
context in order (MATCH with cookie and stamp, HANDOFF with reason,
POST_REJECTED and CANCEL events with cookie, RESUME_DONE in its place), and
every body bit of a matching event that the Events table does not name must be
zero.
HANDOFF_DONE and DISABLE_DONE depend on the timing of deliveries, so they are
matched by context only, and are required only by the tests that check those
rules. Command errors are compared in order, with their code, source, context
and op. A test can hold the delivery reports back, so that a context stays
handed off while commands and messages are offered to it. At the end of each test, and at points inside some tests,
``o_posted_free`` and ``o_unexp_free`` must equal the model's free counts
within 64 cycles. No result, event or command handshake may appear before
``o_init_done``.

A test fails on any mismatch, on a stall of 5,000 cycles with work
outstanding, at its cycle limit, and when its own counts show that it did not
exercise what it names. Random tests vary the offer gaps, the event
backpressure and the delivery delay.

Tests
-----

``make test`` runs the ``unit/match`` lines of ``dv/tests.txt``, which
``dv/unit/match/tests.txt`` repeats. Every one of them passed in the last run
of ``.ci/run`` except mask_overflow, which is a known failure (Measurements).

==================  ============================================================
Test                Checks
==================  ============================================================
smoke_exact         exact posts and messages in both orders, back-to-back
                    operations of one context
random_exact        6,000 random operations over 64 contexts with keys from
                    small pools, idle and out-of-range contexts mixed in
hazard_exact        random traffic over two contexts, so that operations of
                    one context follow each other closely
collide_exact       keys of four contexts folding to one exact bin, chains up
                    to 14 entries, unlinking from any position
collide_race        a post taking a header from a shared (context, tag) chain
                    while a message of another context appends to that chain,
                    offset from -12 to +11 cycles, with the chain drained and
                    counted after every round
chain_count         exact traffic unlinking headers from shared ANY_SOURCE
                    and ANY_TAG chains, which are then counted by filling them
                    from a fresh context up to the hand-off
seq_wrap_exact      posts crossing the wrap of the sequence at 0xFFFFFFF0,
                    0x7FFFFFF8 and 0xFFFFFFFF
ctx_disabled        NOT_MATCHED for contexts never enabled and 256 and above
chain_handoff       a posted chain of 16 shared by two contexts, then the
                    unexpected exact, ANY_SOURCE and ANY_TAG chains of one
                    context reached by messages of three others
store_full_posted   8,192 posts, then a hand-off with reason 2
store_full_unexp    8,192 headers, then a hand-off with reason 3
latency_short       match latency with chains of at most 2
latency_long        match latency against a posted chain of 16
match_rate          2,048 matched messages over 64 contexts and four ports
reset_traffic       reset in mid-traffic, a CTX_ENABLE offered in the first
                    cycle after reset, contexts disabled after reset
resume_flow         40 RESUME_FLOW commands forwarded with their flow index
wild_smoke          each wildcard form against messages and headers
wild_older          every pair of post forms, older one first, for one key
random_wild         random traffic with wildcard posts
seq_wrap_wild       exact and wildcard posts interleaved across the wrap
cancel              cancels by key and cookie: one cookie under two keys, the
                    oldest of two equal posts, each wildcard form, a wrong
                    flag, rank or tag, disabled and out-of-range contexts, a
                    handed-off context holding the post, and the post purged
                    by RESUME_CTX
disable_purge       purge on disable, DISABLE_DONE, chains usable to 16 again
resume_ctx          hand-off with results in flight, HANDOFF_DONE, posts and
                    cancels of the handed-off context, RESUME_CTX with
                    HANDED_OFF results held back (messages HANDED_OFF, posts
                    rejected, no RESUME_DONE), RESUME_DONE after the
                    deliveries, free counts after the purge, 16 headers on the
                    purged chains
bad_command         BAD_COMMAND for ops 6 and 7, CTX_STATE for CTX_ENABLE and
                    RESUME_CTX in the wrong state, POST_REJECTED and
                    CANCEL_MISS for disabled and out-of-range contexts
ctx_read            state and next post sequence read back through the context
                    read against the model after enables (one near the wrap),
                    stored posts and posts that take a header, reads under
                    traffic answered within 8 cycles, disabled contexts
ctx_read_reset      every context read back as DISABLED with next post
                    sequence 0 after the init sweep, at power-up and after a
                    reset that follows enables and stored posts
purge_bound         a disable of a context with 8 headers and 8 posts on one
                    exact bin while traffic of three other contexts keeps its
                    exact, (context, tag) and (context, rank) bins held in
                    every frame; DISABLE_DONE within the bound of the
                    specification, taken with frames of 18 cycles
purge_lock          cancels on a purged header's bins as posted bins, which
                    meet no purge lock and must each be taken within 4 cycles
                    of being offered; then messages on a purged header's
                    unexpected bins, which must not be taken while the purge
                    holds the header lock
disable_refused     CTX_DISABLE of a purging, a never enabled, an out-of-range
                    and a disabled context, each refused with ERROR CTX_STATE
                    and counted on the counter lane for in-range contexts
mask_place          every post form (zero mask exact and ANY_SOURCE, ANY_TAG
                    from the any_tag bit and from an all-ones mask field, a
                    partial mask with and without ANY_SOURCE, an all-ones field
                    with ANY_SOURCE) against one message, for every pair of
                    forms in both orders; tags that differ only under a mask
mask_walk           a post against stored headers on each list it can walk:
                    the exact and (context, tag) chains, the (context, rank)
                    chain with an all-ones field and any_tag clear and with a
                    mask that leaves only later headers eligible, the head of
                    the age list for an all-ones mask with ANY_SOURCE, and an
                    age list walk for a partial mask
age_limit           masked ANY_SOURCE posts over age lists of AGE_WALK_LIMIT
                    (16) headers with none eligible (stored) or the last one
                    eligible, and of 17 headers with the 17th or none eligible
                    (HANDOFF reason 4, then POST_REJECTED) or the first one
                    eligible
mask_cancel         cancels of a masked post by a tag equal outside the mask,
                    of ANY_TAG posts posted with a zero mask field, by the
                    any_tag bit and by an all-ones field, and cancels that
                    name another mask, a zero mask, another tag bit outside
                    the mask or ANY_SOURCE, which miss
mask_random         6,000 random operations over 32 contexts with masks of
                    zero, all ones (half of them from the any_tag bit over a
                    random mask field), the low tag bits and all but the low
                    tag bits, and cancels naming the key as posted or with one
                    mask or tag bit changed
mask_rate           decisions over 64 contexts: 384 messages against chains
                    of at most 2 that hold masked posts on the ANY_TAG and
                    both-wildcards indexes, and 128 masked ANY_SOURCE posts
                    that each take a header from an age list of at most 2,
                    in random order
mask_latency        latency of messages that match the second entry of masked
                    ANY_TAG and both-wildcards chains of 2, and of a message
                    offered right behind a masked ANY_SOURCE post that walks
                    an age list of 2
mask_overflow       2,560 masked posts over 64 contexts, every chain at most 2,
                    so that 512 overflow the ANY_TAG bank into the other banks,
                    with an exact post of each overflowed key behind it; the
                    latency of 64 messages to overflowed keys, then the rate
                    over all 2,560 keys
==================  ============================================================

The mask tests build their commands with the mask in bits 159:128 of the
receive command and are checked against the model like the others. Their
counts (matches, hand-offs with reason 4, cancels done and missed) are also
worked out by hand from the specification and checked with the test.

Every test also checks the counter lane: the increments raised on
``o_ctx_cnt`` are summed per context and bit and compared at the end with the
counts worked out from the checked requests, commands, results and events.

Measurements
~~~~~~~~~~~~

Latency is counted from the cycle in which a request is taken to the cycle in
which its result is valid, on an otherwise idle engine. The targets are the
engine's share of the ejection targets of the specification (16 and 36 cycles
from first flit to header beat): 9 cycles with chains of at most 2 and 29
cycles at 16. The long test measures messages that match the oldest and the
newest post of a posted chain of 16 and messages that match none of it. The
match rate is the number of results divided by the cycles between the first
and the last result, with every port carrying the messages of 16 contexts, and
must be at least one per 4 cycles. A test fails when its figure misses the
target.

==========================  ========  ======================================
Figure                      Target    Last measured
==========================  ========  ======================================
latency, chains up to 2     9         5 cycles (128 messages)
latency, chain of 16        29        19 cycles (24 messages)
match rate                  0.25      0.250 per cycle (2,047 intervals, all
                                      4 cycles)
context read answer         8         5 cycles (ctx_read, about 600 reads)
disable to DISABLE_DONE     19,040    1,601 cycles (purge_bound seed 1)
under steady traffic
latency, masked chains of   9         5 cycles (mask_latency, 96 messages)
2 and behind a masked age
walk of 2
match rate with masked      0.25      0.250 per cycle (mask_rate seed 1,
posts and masked age walks            484 intervals)
latency, ANY_TAG bank       9         6 cycles (mask_overflow, 64
overflowed                            messages)
match rate, ANY_TAG bank    0.25      0.2493 per cycle (mask_overflow seed
overflowed                            1, 2,559 intervals), missed
==========================  ========  ======================================

The rate of mask_rate counts the results and the MATCH events of the posts
that fall between the first and the last result, over the cycles between
those two results, because a MATCH event leaves one cycle after a result
decided in the same slot.

The purge_bound target is the bound of the specification for the test's
context (8 headers, 8 posts, 3 rows, 14 entries on them) in frames, taken at
18 cycles per frame, with 256 frames for the end-of-purge scanner, 256 cycles
for the start of the purge and 64 for deliveries added.

Mutants
-------

One-line faults are drawn once and kept in ``dv/mutants/mutants.tsv`` with
their catching tests. ``dv/mutants/draw.sh COUNT`` reads the RTL files of
``rtl/brg.f`` (following nested file lists), leaves out ``brg_pkg`` and the
library blocks, and lists candidate lines: statements inside ``always``
blocks and continuous assignments, but not declarations, comments, assertion
blocks, properties or code guarded for simulation or formal. Candidates are
split into control lines (conditions, case selects, ternaries, and state,
valid, ready and enable assignments) and data lines. Half the count is drawn
from each with ``shuf``, using the fixed random source ``dv/mutants/seed``
(a chain of SHA-256 digests of a fixed phrase, in hex). A line already in the
table is not drawn again, so a later draw only adds rows.

Each drawn line gets the first fault from a fixed operator list that applies
to it, starting at a position given by the row number:

==========  ===============================================================
Operator    Fault
==========  ===============================================================
cond        the condition of an ``if`` forced to ``1'b0`` or ``1'b1``
eq, ne      ``==`` and ``!=`` swapped
land, lor   ``&&`` and ``||`` swapped
not, inv    ``!`` or ``~`` removed
lt, gt, ge  ``<`` to ``<=``, ``>`` to ``>=``, ``>=`` to ``>``
const       a sized constant plus one, or ``'0`` and ``'1`` swapped (this
            also changes reset values)
and, or     ``&`` and ``|`` swapped
xor         ``^`` to ``|``
bit         a constant bit index with its lowest bit flipped
add, sub    ``+`` and ``-`` swapped
==========  ===============================================================

Control lines try the condition and comparison operators first, data lines
the arithmetic and bitwise ones. The catching tests of a row come from
``dv/mutants/units.map``, which maps an RTL path prefix to a testbench folder,
one or more tests and a seed.

The table starts with a line stating that its rows are deliberate test bugs,
planted only in temporary copies of the RTL. Its columns are the row number,
file, line, old text, new text, testbench folder, tests and seed. A row
leaves the table only when it does not build or its line is gone.

``make mutants`` runs ``dv/mutants/run.py``, which takes all rows or, with
``MUTANT_SELECT``, the rows of a comma-separated list of path prefixes and row
numbers. Each testbench is built once for all of its rows. The script copies
the repository (without ``build/`` and ``.git``) once per testbench and plants
every row of that testbench in the copy behind a run-time select, so that the
copy holds both the old and the new text of each row:

.. code-block:: none

   old   if (close_evt_r[v]) begin
   new   if (1'b1) begin
   copy  if (((brg_mutant_pkg::sel == 1) ? (1'b1) : (close_evt_r[v]))) begin

The select is the innermost parenthesized expression around the change (one
part of a ``for`` header, one argument of a call), or else the right-hand side
of the statement's assignment, which may span several lines. ``sel`` is read
once from ``+mutant=<row>`` and is 0 by default. The copy is built as the test
flow builds it, with ``-Wno-fatal`` so that a warning of one row does not stop
the others. Every test set is first run with select 0, the unchanged design,
because a kill counts only against a passing baseline. Each row's tests then
run with its select until one fails. A row that has no expression to put
behind the select, or a testbench whose shared build fails, is planted as
plain text in a copy of its own and built alone. A line that has
moved is found by its old text. The verdicts are written to
``build/mutants/results.tsv``:

==============  ============================================================
Verdict         Meaning
==============  ============================================================
killed          a test failed, including by its cycle watchdog
survived        every test passed
equivalent      survived, listed in ``dv/mutants/equivalent.tsv`` with the
                module to compare and the reason, and proved equal to the
                unchanged module in this run
waived          survived, and listed with a reason in
                ``dv/mutants/waivers.tsv``
known_survivor  survived, and listed with a reason in
                ``dv/mutants/known_survivors.tsv`` and in the known-issues
                list
build_error     the mutated copy did not build (not a kill)
timeout         a build or test ran past ``MUTANT_TIMEOUT`` seconds, 900 by
                default (not a kill)
gone            the old text is no longer in the file
no_test         no tests are mapped for the file
baseline        the unchanged repository fails the mapped tests
==============  ============================================================

The run fails unless every row is killed, equivalent, waived or a known
survivor, and at most two rows may be waived. A survivor needs a new test, or
a proof that the change is equivalent. The proof is run again on every run
for each survivor listed in ``dv/mutants/equivalent.tsv``. When the module
elaborates to the same netlist with and without the row, that is the proof.
Otherwise Yosys reads the
named module twice, from the repository and from a copy with the row
applied, flattens both, maps their memories to flops, and proves every
matched signal equal with ``equiv_make``, ``equiv_simple -seq 5`` and
``equiv_induct -seq 5``. A row whose proof fails or times out stays
survived. These passes are the ones ``eqy`` runs on each partition; ``eqy``
itself splits brg_mctl into about 60,000 partitions, which takes far longer
than one pass over the flattened module. Until a survivor has a test or a
proof it is a known survivor, which is reported on every run and does not
fail it, like a known failing test. Shared builds and rows built alone run
``MUTANT_JOBS`` at a time (two by default, and in CI the job count that
``.ci/run`` gives make).

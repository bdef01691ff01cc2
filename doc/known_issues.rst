Known issues
============

Features not yet built
----------------------

- The formal proofs (SymbiYosys) at the formal configuration and the coverage
  target are not built.
- ``make pnr`` has completed only for brg_adapt; the other units and a
  reduced-size top have not been laid out, and the gate-level check from
  unknown state in Icarus has not been run.

Missed targets
--------------

- Adaptive injection misses its target after two rounds of fixes: with
  588.8 Gb/s offered (both streams at full rate, 2 to 65 flits per packet,
  request classes, unordered), one port's credit return at a quarter, a 600 ns
  round trip and ADAPT_WEIGHT 0x201, 93.5% is delivered against 95% (top
  adaptive, seed 1). The first round returned host buffer space per flit read
  (host injection had held its room bit low while ports sat idle); the second
  made ejection prefer complete packets on a port the other engine is not
  reading. The remaining loss is at the receiving host ejection, which still
  idles on some cycles while ingress buffers are full.
- Per-unit synthesis (``make synth UNIT=...``, see the Synthesis document)
  misses the 1,739 ps period in brg_egress (header CRC computed straight from
  the buffer read), brg_ingress (header CRC) and brg_host_tx (the ID-available
  input through the dispatch choice into the queue link update). The CRC
  function has since been rewritten as one XOR mask per bit, which met timing
  on its own, but the units have not been synthesized again, and the egress
  still needs a register between its buffer read and the CRC. The full design
  has not been synthesized.
- The matched ejection latency from fabric flit to host header beat (16 cycles
  at chains of at most 2, 36 at 16) is not measured at the top level; only the
  matching engine's share is.

Weaknesses
----------

- These long paths were found by reading the RTL, not yet confirmed by synthesis of the
  changed units: the dispatch decision of brg_host_tx (port choice, flow table,
  egress room and ID inputs to the take and allocation outputs in one cycle),
  the ingress-to-eject read grant, the matching issue decision and the walk
  from a RAM output to the next address through key compare and bank
  arbitration, and the 4,096-entry flop arrays with their read multiplexers in
  brg_ord_tbl and brg_e2e.
- An ingress port drops an ERROR event when its four-entry event queue is full,
  because the link cannot be stalled; the error is still counted.
- The matching purge handles one context at a time and takes a bin only in a
  frame where no operation holds it, so steady traffic on its bins can hold it
  back; a posted scan can take about 2,700 cycles.
- At a hand-off the context's entries stay in the stores until RESUME_CTX
  purges them, so chains shared with other contexts stay long meanwhile.
- No test reaches a matching queue head blocked by a purge lock; that check
  rests on reasoning.
- The INIT rules of the link were model-checked without a control flit that
  carries both an INIT and an INIT_ACK, and without the ingress putting its
  INIT on the egress's INIT_ACK flit; the ingress and the top-level tests
  cover both.
- Mutants (``make mutants``, deliberate one-line test bugs in
  ``dv/mutants/mutants.tsv``): two survivors are waived as equivalent by
  language semantics (rows 16 and 18, reasons in ``dv/mutants/waivers.tsv``)
  and others are listed as known survivors
  (``dv/mutants/known_survivors.tsv``): row 11 (the first post sequence is not
  visible at the ports within the sequence limit), row 20 (changes only which
  of two pending synthetic tails is closed first, an order the specification
  leaves free), row 28 (the FRAMING counter for a head lost behind a pending
  close is not checked by any test), and row 26 (the purge's header lock
  defaults; it survives the purge tests too, so a test is needed). Rows 7, 29
  and 32 survived their first test sets and are killed by tests added to them
  (the purge tests and host_room).
  None of the survivors was proved equivalent with eqy. Rows 5, 6 and 9 left
  the table (lines changed, or the fault did not build) and rows 31 to 33 were
  drawn to replace them.

Failing tests
-------------

``make test`` runs these tests and reports them as known failures
(``dv/known_failing.txt``); they do not fail the target.

=========================  ====================================================
Test                       Reason
=========================  ====================================================
top adaptive               93.5% delivered against the 95% target
=========================  ====================================================

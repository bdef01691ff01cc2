Known issues
============

Features not yet built
----------------------

- The formal proofs (SymbiYosys) and the coverage target are not built.
- ``make synth`` and ``make pnr`` have not yet produced results for the design.

Weaknesses
----------

- With 588.8 Gb/s offered and one port's credit return at a quarter, 82% is
  delivered against the 95% target (top-level adaptive test, two instances,
  600 ns round trip). Host injection shows its room bit low while ports are idle
  with credits, and host ejection idles while ingress buffers are full.

Failing tests
-------------

``make test`` runs these tests and reports them as known failures
(``dv/known_failing.txt``); they do not fail the target.

=========================  ====================================================
Test                       Reason
=========================  ====================================================
top adaptive               82% delivered against the 95% target
=========================  ====================================================

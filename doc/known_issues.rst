Known issues
============

Features not yet built
----------------------

- Matching: posts with ANY_SOURCE or ANY_TAG, cancel, the purge that ends a
  hand-off or a disable of a context holding entries, and context resume. A
  command for one of them is consumed and raises ERROR BAD_COMMAND. A disable of
  a context that holds entries raises ERROR BAD_COMMAND.
- The top-level tests through two instances are not yet part of ``make test``.

Weaknesses
----------

- With 588.8 Gb/s offered and one port's credit return at a quarter, 82% is
  delivered against the 95% target (top-level adaptive test, two instances,
  600 ns round trip). Host injection shows its room bit low while ports are idle
  with credits, and host ejection idles while ingress buffers are full.

Failing tests
-------------

None in ``make test``.

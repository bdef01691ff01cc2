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

- Timing at 575 MHz has not been measured for any unit.
- An ingress port drops an ERROR event when its four-entry event queue is full
  (the link cannot be stalled); the error is still counted.

Failing tests
-------------

None in ``make test``.

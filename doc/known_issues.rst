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

- The INIT rules of the specification (sequence 0 for a start-over,
  confirmation before data, INIT carried on every control flit of a waiting
  ingress, returns held until INIT_ACK, returns ignored at an egress with no
  INIT applied) come from the link model and are not yet built in the ingress
  and egress, which follow the earlier rule that every INIT at an initialized
  egress is a peer restart. Two ends can then restart each other, and a
  repeated INIT applied after data was sent can overrun the receiver.

- Timing at 575 MHz has not been measured for any unit.
- An ingress port drops an ERROR event when its four-entry event queue is full
  (the link cannot be stalled); the error is still counted.

Failing tests
-------------

None in ``make test``.

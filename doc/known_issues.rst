Known issues
============

Features not yet built
----------------------

- The datapath units (host injection, ordering, port choice, egress, ingress,
  end-to-end tracking, ejection and matching) are not yet part of the build.
  ``brg_top`` holds their outputs idle, and nothing is carried between the host
  and the fabric ports.

Failing tests
-------------

None.

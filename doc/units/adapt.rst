brg_adapt: port choice
======================

brg_adapt chooses the fabric port of each unordered packet, and of each
ordered packet whose flow is free to move, for brg_host_tx, and two ports for
ack records for brg_e2e. It keeps a cost per port, updated every cycle
from the egress status, and picks the cheapest port that can take the request.
The file list is ``rtl/adapt/adapt.f``. The module has one parameter,
``NUM_PORTS`` (4, and 2 in the formal configuration).

Cost pipeline
-------------

===========  ==================================================================
Stage        Action
===========  ==================================================================
1            Registers the egress depth, credit deficit and hint of each port,
             each shifted left by its weight from ``i_cfg`` (WQ, WC, WH) on
             the way in. Registers the usable flag (link up, enabled in
             PORT_ENABLE, credits initialized) and the down flag (link down
             or disabled) of each port.
2            Adds the three terms of each port into a 28-bit cost.
3            Compares every pair of ports, less than and equal, into
             registered matrices.
===========  ==================================================================

The cost of a port is ``(depth << WQ) + (missing << WC) + (hint << WH)``. The
terms are 26 bits wide, enough for the 11-bit deficit shifted by 15, so no
weight setting overflows. A change of an egress output reaches the order
matrices three cycles later.

Choice
------

A request on ``i_req_valid`` with its VC and flit count is answered in the next
cycle on ``o_sel_valid`` and ``o_sel_port``. In the request cycle each port is
allowed when its usable flag is set and its live ``i_egr_room`` for the VC is
at least the flit count. The room is taken live (it is a register of the
egress) so that a port filled by the allocation of the previous cycle is not
offered again. The winner is the allowed port that is cheaper than every other
allowed port, or equal to it and earlier in the rotation that starts at the
pointer. ``o_sel_valid`` is low when no port is allowed. The pointer moves to
the port after the winner on every answered request.

The ack ports are chosen the same way every cycle, among usable ports whose
ack record queue has room (``i_egr_ack_room``), with a pointer apart from the
packet choice. Lane 0 is the winner, and lane 1 is the allowed port that
exactly one allowed port beats, which is the winner of the same choice with
the lane 0 port taken out. Both lanes are found in parallel from the same
order matrices and are registered. The pointer moves to the port after the
lane 0 winner whenever there is one.

================  =========  ==================================================
Port              Direction  Meaning
================  =========  ==================================================
o_ack_port_valid  output     2 bits, lane 0 valid when a port is allowed, lane 1
                             valid when two are
o_ack_port        output     2 x 2 bits, lane 0 the best allowed port, lane 1
                             the next best
================  =========  ==================================================

A slow port is never masked for being slow. Its cost rises with its depth and
deficit, and it is still chosen when it is the cheapest allowed port.

Down ports
----------

``o_port_down`` is registered from ``i_link_up`` and PORT_ENABLE, so it follows
a falling link by one cycle. The usable flag falls in the same cycle, and a
request made in that cycle or later does not get the port, whose answer comes
one cycle later. A falling ``i_link_up`` is therefore masked from both choices
two cycles after it falls, within the 8-cycle limit. A port without
initialized credits is masked but not reported down, so a pinned flow waits
for its INIT rather than being dropped.

Decisions where the specification is silent
-------------------------------------------

* Ties go to the first tied port at or after the pointer, and the pointer moves
  past each winner, so equal ports are used in turn.
* The egress room is taken live in the request cycle, while the cost and the
  usable flags are registered.
* ``o_port_down`` does not include missing credits.

Verification
------------

A directed test in ``dv/unit/egress`` (module ``tb_brg_adapt_check``) runs
beside the egress testbench with four ports. A model written from the rules
above gives the expected port of each request once the inputs have settled:
rotation among equal costs, the cheapest port under several weight settings
including the largest, two tied ports taking turns, each mask (link, enable,
credits, room, VC), no port when every port is masked, the ack port with its
own mask, a falling link masked within 8 cycles and reported down while
requests run every cycle, and 300 rounds of random inputs with three requests
each. The ack ports are checked over four cycles of settled inputs. Lane 0
must be allowed and as cheap as the model's choice, and from the second cycle
on it must be the model's choice with the pointer after the lane 0 port of the
cycle before. Lane 1 must be valid exactly when the model finds a second
allowed port and is then the model's choice with the lane 0 port taken out.
The test fails if fewer than 300 second ports are checked.

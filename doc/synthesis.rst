Synthesis and layout
====================

Bergamo-RTR is synthesized and laid out with the OpenROAD flow on the ASAP7
PDK at one clock of 575 MHz (1,739 ps). The flow reads the same RTL as
simulation, except that the two RAM wrappers are replaced by versions that
place the PDK's memory macros. Synthesis and layout run outside CI and need the
flow installed, with ``FLOW_HOME`` pointing to its ``flow`` folder.

The full design is synthesized module by module and timed as a whole. Layout is run on one unit
at a time, on a sub-module of a larger unit, or on a top level at reduced size,
because ``make pnr`` refuses a top of more than 40,000 cells and the full
design is far above that. Every run uses the one configuration and constraint
file described below.

Files
-----

==============================  ==============================================
File                            Contents
==============================  ==============================================
``syn/config.mk``               flow configuration, selects the top by
                                ``UNIT``
``syn/constraint.sdc``          clock and port delays
``syn/syn.mk``                  the ``synth``, ``synth_cells``, ``pnr``,
                                ``pnr_report``, ``ram_equiv``,
                                ``dff_map_equiv`` and ``gate`` targets,
                                included by the top ``Makefile``
``syn/brg_dff_map.v``           flop mapping with the reset gate at the D pin
``syn/synth_timing.tcl``        timing after synthesis with high-fanout nets
                                buffered, per instance of the top, and the
                                list of failing endpoints
``syn/synth_units.py``          table of slack, cells and macros per instance,
                                read from the timing log
``syn/synth_cells.tcl``         synthesis with every module kept, for the
                                cells per module
``syn/pnr_report.tcl``          routed-net count and slack per corner after
                                layout
``syn/repair_hold.tcl``         hold repair with a raised buffer limit,
                                sourced by the flow before clock tree
                                synthesis and global routing
``syn/ram/``                    synthesis RAM wrappers, macro selection
                                package and macro shells
``syn/macros/``                 simulation models of the macros
``syn/test/``                   equivalence testbenches of the RAM wrappers
                                and the flop map, and small synthesis tops
                                for library blocks
``syn/gate/``                   gate-level testbench, netlist renaming and
                                flop models for Verilator
==============================  ==============================================

RAM mapping
-----------

Every table over 4,096 bits sits behind ``brg_ram_1p`` (one port) or
``brg_ram_2p`` (one read and one write port). For synthesis the file list takes
``syn/ram/brg_ram_1p.sv`` and ``syn/ram/brg_ram_2p.sv`` instead of the
behavioral wrappers in ``rtl/lib``. They have the same module names, parameters
and ports. An array of 4,096 bits or fewer stays in flops, written exactly as
in the behavioral wrapper. A larger array is tiled onto macros.

================  ====================================================
Wrapper           Macros it can choose
================  ====================================================
``brg_ram_1p``    fakeram7_2048x39, fakeram7_256x256, fakeram7_256x32,
                  fakeram7_256x34, fakeram7_128x64, fakeram7_64x256,
                  fakeram7_64x21, fakeram7_64x25, fakeram7_64x28
``brg_ram_2p``    fakeregfile_128x64, fakeregfile_64x64,
                  fakeregfile_32x46
================  ====================================================

A wrapper of ``DEPTH`` by ``WIDTH`` uses one macro type, in
``ceil(DEPTH / macro depth)`` rows and ``ceil(WIDTH / macro width)`` columns.
The macro type is picked at elaboration by a function in
``brg_ram_syn_pkg``. It takes the type whose macros cover the array with the
smallest total outline, counted with the 2 um placement halo on every side, so
that a few large macros win over many small ones of the same capacity. The
macro outlines in the package are copied from the PDK's LEF files. The upper
address bits select the row. Write data is split across the columns, and the
unused bits of the last column are written as zero and never read.

The columns of one row share its enables, and only the addressed row is
enabled. The row of the last read is kept in a register, and the read data is
selected from that row's macros after the clock edge. Read data therefore
arrives one cycle after the read, as in the behavioral wrapper, with the macro
delay (about 220 ps) and the row mux ahead of the first flop. Every
``fakeregfile`` write mask is tied high, so each write is a whole word.

The wrappers rely on the following macro behavior, which the models in
``syn/macros`` implement and the PDK's fake macros do not specify:

* Read data is held until the next read. A write, or a cycle without an
  enable, leaves it unchanged.
* On the 1R1W macros, a read of the address written on the same edge returns
  the old data.
* A set write mask bit enables the write of its data bit.

These behaviors match the behavioral wrappers, so a design that works on those
works on the macros. An unknown enable or address on a macro corrupts its read
data, and an unknown write corrupts the whole array, so a gate-level simulation
from an unknown state does not hide a write from an unknown address.

Equivalence test
~~~~~~~~~~~~~~~~

``make ram_equiv`` builds ``syn/test/brg_ram_equiv_tb.sv`` with Verilator. It
drives the synthesis wrapper on the macro models and the behavioral wrapper
(renamed in the build folder) with the same random reads and writes, and
compares their read data in every cycle once a written address has been read.
About a quarter of the accesses go to a few hot addresses, including the first
and last. On the 1R1W wrapper one read address in sixteen is the write address
of the same cycle. A pair fails on any mismatch, on fewer than 2,000 compared reads in
20,000 cycles, or, for ``brg_ram_2p``, if no read met a write to its address.

======  =========  ====================================================
Port    Size       Tiling
======  =========  ====================================================
1p      4,096x13   fakeram7_2048x39, 2 rows
1p      192x520    fakeram7_256x34, 16 columns, padded
1p      3,000x40   fakeram7_128x64, 24 rows, depth not a power of two
1p      64x100     fakeram7_64x25, 4 columns
1p      1,024x13   fakeram7_256x32, 4 rows
1p      64x64      flops
1p      256x512    fakeram7_256x256, 2 columns
2p      256x512    fakeregfile_128x64, 2 rows by 8 columns
2p      192x520    fakeregfile_128x64, 2 rows by 9 columns, padded
2p      64x100     fakeregfile_64x64, 2 columns
2p      1,000x50   fakeregfile_128x64, 8 rows
2p      64x64      flops
2p      100x50     fakeregfile_128x64, 1 macro
2p      32x200     fakeregfile_32x46, 5 columns
======  =========  ====================================================

Registered macro ports
~~~~~~~~~~~~~~~~~~~~~~

Synthesis times a macro pin as if it sat next to its driver, but after
placement the macros of one table spread over the die and the wires to them
can take half the cycle, as the layout of brg_ord_tbl showed (Results). The
address, write data and enables of every macro therefore come from a flop or
from one small multiplexer of flops, and no adder, compare or RAM read data
sits in front of a write port or in front of an address or enable that fans
out to more than a few macros. A path that breaks this rule for a reason is
listed here with that reason, and in the Timing section of its unit document.

In the matching stores (brg_mpost and brg_munexp) the seven bin tables of
16 macros and the age list heads (2 macros) are written from a write stage
in the store one cycle after their write ports, and a read of the same row in
that cycle takes the registered word, so that every read returns what it did
before. The append pointers leave the stores from registers. Two groups of
paths remain. The key, next and prev arrays are single-port macros used in
every cycle of the matching frame, so their writes stay in slot 3, and the
next and prev words are written from the write logic of brg_mctl with the
head and tail compares of an unlink in front of their enables. A walk
addresses its next read with the pointer that the previous read returned,
and a register there would halve the walk rate and stretch the frame of
every chain of two. The read enable of a walk start also includes the zero
test of the length read from the bin table. The free list queues of the
stores decode their enables from their own counts in ``brg_free_list`` and
were not changed. ``brg_fifo_ram`` decides in the cycle of each push whether
the entry goes to its output stage or to the RAM, and reads the RAM only when
an output slot is free for the data of the next cycle, so that a pop in every
cycle sees no bubble. The count compares and the output stage arithmetic
therefore reach the enables of the 16 macros of each posted bank and the 64
of the unexpected store.

The read ports of the bin tables and the age list heads are driven from
brg_mctl in the cycle of the read. In slot 0 the operation's read is
addressed through the select of the issue arbitration and enabled by the
arbitration and the room test of the event queue, so that the decision costs
no cycle from the offer. The purge's header and row lock reads are enabled by
the lock compares against both operation stages, in the late slot in which
the lock is taken, and its row scan enables each next read from the zero test
of the lengths just read from the posted bin macros. The one read enable of
the four posted tables reaches 64 macros, and that of the unexpected tables
and the age list heads 50.

The post sequence table (one fakeram7_256x32 in brg_mctl_ctx) is written with
the stage 2 sequence plus one. The increment is taken from the stage 1
sequence and registered beside the stage 2 sequence, so the write data comes
from that register or from the cookie of a context enable, and the write
stays in the same slot.

The list of every store macro and its drivers is in the Timing section of the
matching engine document.
Synthesized alone with these changes, brg_mpost has 359 ps and brg_munexp
448 ps of slack after fanout repair (``make synth UNIT=brg_mpost`` and
``make synth UNIT=brg_munexp``), with no failing endpoint. In both, the worst
path that starts and ends at a register or macro is a walk start, from a bin
macro to the address of the key macros (651 ps and 496 ps).
``make synth UNIT=brg_match NUM_CORES=2`` on the same RTL gives 133,996
cells and 355 ps after fanout repair with no failing endpoint, on the path
from ``i_run`` through the bin row of the issue decision to the bypass
register of a posted bin table. That run predates the registered sequence
increment, and brg_match has not been synthesized alone since. The full
design with it is timed below (Full design with the registered macro
ports).

In brg_ingress the two flit RAM copies (32 macros), the ack record queue (6)
and the match request queue (4) are written from registers. Each write enable
is a flop gated only by the reset, each address a slot or pointer register and
each data word a register. A flit is written in the cycle after it is stored,
which is also the first cycle in which brg_eject can read it, so a read of that
flit takes the write register in place of the RAM. The read ports of the flit
RAM are the exception. Their address is a two-way select of queue head
registers and their enable the read request, both driven by ``i_ej_rd_req``
and ``i_ej_rd_vc``, which end the loop from the queue heads through brg_eject.
A register there would add a cycle to every read, so the request reaches the
16 macros of a copy through that select. The read enable of the match request
RAM is formed in the cycle from its counts and ``i_mreq_ready`` and reaches
its four macros (brg_ingress: fabric receive port, Timing).
``make synth UNIT=brg_ingress_mreq`` gives 988 ps after fanout repair, from
``i_mreq_ready`` to the row register of the RAM's read side. ``make synth
UNIT=brg_ingress NUM_CORES=2`` on this RTL gives 103,533 cells, 42 macros
and 582 ps after fanout repair with no failing endpoint, from
``i_ej_rd_req`` to a queue head register of the buffer. Its worst path
between registers has 814 ps.

In brg_csr each counter lane adds in stage 2 and writes both of its RAM copies
from the sum register in stage 3, so the RAM read data, the forward select
and the 32-bit adders end in a register. The read of stage 1 then misses two
words of its context, which are forwarded from the sum register and the
last-write register. The read enable of the read copies is decoded at the
address handshake into a register of its own. Counts and read latency are
unchanged (brg_csr: registers, counters and events, Context counters).
``make synth UNIT=brg_csr`` then gives 466 ps after fanout repair with no
failing endpoint, and the add path ends in the sum register with 601 ps.

In brg_host_tx each stream's flit buffer is written from a write stage
register of the front end and read from a read register of the engine. The
link to the next flit is kept in flops beside the buffer, so the engine no
longer forms its next read address from the buffer's read data, and the
buffer takes 16 macros rather than 18. The engine's output register is gone,
so the latency of the unit is unchanged. The descriptor RAM is written from
the enqueue register. Its read is left in the fetch cycle, where the fetch
arbiter and the address select reach its 4 macros, because a registered
fetch would slow the refill of a class. In brg_egress the flit RAM is written
from a write stage register, and a flit selected in the cycle after it was
kept is taken from a copy of that stage. Its read is left in the selection
cycle, with the flit selection in front of the enables of its 16 macros, to
keep the head flit latency at 4 cycles.

On this RTL ``make synth UNIT=brg_host_tx`` gives 144,662 cells, 40 macros
and 272 ps of slack after fanout repair, and ``make synth`` on
``brg_egress_buf`` alone gives 341 ps. ``make synth UNIT=brg_egress
NUM_CORES=2`` gives 53,840 cells, 16 macros and 262 ps after fanout repair
with no failing endpoint, from ``i_cr_due`` to the room register of the
buffer, and 461 ps between registers. The unit documents give the figures.
The path from the host flit buffers through the port select to the egress
write stage is timed across the units in the full design (Full design with
the registered macro ports).

In brg_e2e the record and scan tables (32 macros each) and both copies of the
freed-generation table (2 macros each) are written from registers, and the
recycled queue (32 macros) is pushed from a register. The F0 read of the
record table and of the free pipeline copy of the freed-generation table (34
macros) is enabled whenever a timeout candidate or an ack pair waits, from the
count register of the candidate queue and the valid flop of the pair, and does
not wait for F1 to complete, so the live and generation compares on the read
data stay off these enables. A read made while F1 stalls is not used, because
in the cycle after a stalled cycle F1 takes its record and word from its hold
registers. Two groups of read and queue enables keep logic in front of them.
The scanner's step adds the stage 1 valid bit to the candidate count and
compares the sum with the queue depth in the cycle of the read, so that the
scanner waits only while its queue could overflow, and that step enables the
other 34 macros. The recycled queue is a ``brg_fifo_ram``, whose enables
follow its counts and the pop of the offer refill in the same cycle, as in the
free lists of the matching stores (brg_e2e: end-to-end tracking, Timing). On this RTL
``make synth UNIT=brg_e2e NUM_CORES=2`` gives 33,612 cells, 100 macros and
386 ps of slack after fanout repair with no failing endpoint, between
registers in the scanner (Results).

Flop mapping
------------

ASAP7 has no flop with a synchronous reset. The flow's stock mapping turns a
reset into logic in front of a plain flop and lets technology mapping merge it
into the data cone, where it can end up taking the reset value through the
flop's own output. Such a flop resets in hardware, but in a gate-level
simulation that starts unknown it stays unknown through reset. So
``syn/brg_dff_map.v`` maps every flop whose synchronous set or reset acts
whatever its enable to a library gate (AND2, OR2, NAND2 or NOR2) in front of
the D pin, with the reset on one input. Technology mapping does not
restructure library cells, so with the reset asserted the gate drives the
reset value whatever the data logic gives. The gate adds one cell to the data
path of each such flop. A set or reset that acts only while the flop is
enabled stays generic logic, as in the stock flow. The RTL writes its reset
ahead of every enable, so the synthesis tool infers that form only from clear
terms of the data path, such as zeros shifted into a register. A library gate
on those as well cost 18 percent more cells and 97 ps of slack in
``make synth UNIT=brg_ingress``, against 1 percent more cells and 36 ps with
the mapping as it is.

``make dff_map_equiv`` runs each of the 21 flop types of the map beside the
synthesis tool's own model of the same cell in Icarus, on the PDK's cell
models, for 4,000 cycles of random data, enable and reset, and fails on any
difference in the flop's output.

Constraints
-----------

``i_clk`` is the only clock. Every other input and every output is timed with
separate minimum and maximum delays. The neighbors of the block are registered
on the same clock, so the maximum delays give them a fifth of the period, and
the minimum delays stand for their clock-to-output time and their hold time.

The neighbors also sit on the block's clock tree, so their flops are clocked
as late as the block's own at every corner. The port delays are therefore given
with ``-reference_pin`` against the clock pin of one flop of the block, the
first in the order of names. Once the clock is propagated, each corner times
the ports from the arrival of its own tree at that pin, so the slow corner sees
the slow tree and the fast corner the fast one. Before clock tree synthesis the
clock is ideal and reaches that pin at the same time as every other flop, so
the port paths are timed as if the tree had no delay. A port path therefore
sees the skew between its own flop and the reference flop, which stands for
the skew between the block's flop and the neighbor's. No figure in the
constraints depends on the layout. No input is given a driving cell, and the
constraints hold no timing exception.

==============================  ========
Constraint                      Value
==============================  ========
clock period                    1,739 ps
input delay, maximum            348 ps
input delay, minimum            20 ps
output delay, maximum           348 ps
output delay, minimum           -20 ps
==============================  ========

The configuration follows the flow's ASAP7 settings for macros. Synthesis uses
the slang frontend with ``-noabc`` in ``SYNTH_ARGS`` and no adder map. The flow
optimizes at the slow corner (WC), and layout is checked for setup and hold at
both the slow and the fast (BC) corner. The macro libraries have one corner,
which is used at both. The macro halo is 2 um, and the core
utilization is 40% with a placement density of 0.60. Hold is repaired to a
margin of 30 ps, because the parasitic estimate used during repair differs from
the extraction after routing. brg_ord_tbl is laid out at a utilization of 30%,
as described with its layout below, and every other unit with these settings.

Layout settings
---------------

The hold repair after clock tree synthesis and the one after global routing
may each insert buffers for up to half the instances of the design
(``BRG_HOLD_BUFFER_PERCENT`` in ``syn/config.mk``, 50). OpenROAD's
``repair_timing`` stops at a fifth by default, and the flow does not pass its
``-max_buffer_percent`` option. ``syn/repair_hold.tcl`` is therefore sourced at
the start of both steps (``PRE_CTS_TCL`` and ``PRE_GLOBAL_ROUTE_TCL``) and wraps
``repair_timing`` to add the option, and the log of each step names the limit.
A flop loaded from an input with no logic between sees only the 20 ps of
minimum input delay and its wire, so it can need a buffer or more to reach
the 30 ps margin. A unit with a wide input of this kind, such as
brg_ingress_parse with 533 such endpoints, reaches the default limit. The
setting changes only how many buffers the repair may place. The margin, the
port delays and the checks after routing stay as they are, and a repair that
reaches the raised limit stops the layout as before.

Clock tree synthesis runs with the flow's arguments. With its clusters of up
to four macro clock pins within 67.2 um, some macros are clocked late and with
slews over the limit. Clustering them two at a time within 5 um gives each
1R1W macro a leaf buffer of its own and shortens the spread of the macro clock
on a small test top (Results, Macro clock leaves and routing memory). Of the
layouts of project units, only the 22% layout of brg_ord_tbl ran with that
setting, and it did not finish, so ``syn/config.mk`` does not set it.

Running
-------

All targets are run from the repository root and write below
``build/syn/<unit>``. ``UNIT`` names the top module (default ``brg_top``). A
unit is read with ``rtl/brg.f``, every package in ``rtl``, and the file list of
its own folder, so it can be run before it joins ``rtl/brg.f``. A top in
``syn/test`` is found the same way. ``PARAMS`` passes top-level parameters as
name and value pairs, for a run at reduced size, and names its own build
folder. ``NUM_CORES`` defaults to the number of processors and should be set to
2 on a shared machine.

.. code-block:: none

   make synth UNIT=brg_csr NUM_CORES=2
   make synth_cells UNIT=brg_mctl NUM_CORES=2
   make pnr UNIT=brg_adapt NUM_CORES=2
   make pnr UNIT=brg_match PARAMS="POSTED_ENTRIES 512 UNEXP_ENTRIES 512" NUM_CORES=2
   make ram_equiv

``make synth`` runs the flow's synthesis step and its post-synthesis report. It
prints the area and cell count from the Yosys statistics and the macros used.
The setup slack is taken twice, with ideal clocks and no wires. The first figure
is the flow's own report. Synthesis leaves high-fanout nets unbuffered, and a
net such as a row address that fans out to dozens of macros then takes
nanoseconds, so ``syn/synth_timing.tcl`` repairs slew, capacitance and fanout
as the floorplan step will, and times the design again. The second figure, with
its start and end points, decides the result. The flow's report and this
second timing read the same netlist and run side by side. The target fails if
the flow fails or times out (one hour, two for ``brg_top``), if any figure is
missing, or if the slack after repair is negative.

The reset net reaches nearly every flop, and it gets a real buffer tree only
once the flops are placed. The second timing therefore times data paths only.
Paths from ``i_rst_n`` are reported on their own line (``reset slack``) and
left out of the slack after repair, the table per instance and the list of
failing endpoints. Layout times them with every other path.

After repair, ``syn/synth_timing.tcl`` also times each instance of the top.
A cell belongs to the first instance on its path, which is the first name that
starts with ``u_``, together with the generate scopes in front of it. The
instances named in ``BRG_SYN_PARTS`` in ``syn/config.mk`` (``u_match``) are
split once more into their own instances. For each instance, the worst setup
slack is taken over three classes of paths: register to register with either
end in the instance, input port to a register in the instance, and a register
in the instance to an output port. Macros count as registers. Cells and macros
are counted per instance before repair. ``syn/synth_units.py`` turns these
lines of the log into ``synth_units.txt`` in the build folder, and the target
fails on a missing section or a line it cannot read. The log also lists each
failing endpoint with its worst path, as slack, startpoint, endpoint and the
cells between them.

In a unit synthesized alone the design is flattened, and only its flops, the
reset gates that the flop map puts in front of them and its macros keep the
name of their instance. Every other gate is named at the top, so the table per
instance gives the logic of the sub-modules to the unit itself. ``make
synth_cells`` counts cells by module instead. It runs the flow's Yosys steps
with the flow's frontend, flop map, adder map, ABC script and clock period,
but flattens no module, and lists the cells, flops and macros of each module
of ``UNIT``. The rows must add up to the count of the whole, or the target
fails, as it does when Yosys fails or times out. Nothing is shared or removed
across a module boundary, so the total is somewhat above that of a flat run.
The target takes no timing and writes below ``build/syn/<unit>_cells``.

The full design is synthesized hierarchically (``SYNTH_HIERARCHICAL``, set in
``syn/config.mk`` for ``brg_top`` only), because mapping it flat takes hours.
Yosys keeps every module estimated above 1,000 NAND2 equivalents (the flow's
ASAP7 setting) as a level of hierarchy, flattens smaller ones into their
parents, and maps each kept module on its own. The slang frontend gives every
instance its own module, so the four egress units are mapped four times.
Nothing is optimized across a kept boundary, and ABC maps each module as if its
inputs arrived at the clock edge, so a path through several modules is mapped
less tightly than in a flat run. OpenROAD links the netlist flat,
so repair and timing see the whole design, with every path that crosses a
boundary. A unit synthesized alone is still mapped flat.

``make pnr`` runs synthesis and then the whole flow to the final report. It
refuses a top of more than 40,000 cells. After layout,
``syn/pnr_report.tcl`` loads the routed design with its extracted parasitics
and propagated clocks, counts the signal nets with two or more pins that carry
wires, and reports the worst setup and hold slack at each corner. The target
fails on an unrouted net, a count of no nets, a router DRC violation (the last
count in the detailed route log), a missing figure, a line of the timing
report it cannot read, or a negative slack at either corner.
``make pnr_report`` takes the same report again from a finished layout.

Gate-level check
----------------

``make gate`` simulates the netlist of the full design that ``make synth`` left
in its build folder, ``results/asap7/brg_top/base/1_2_yosys.v`` below
``build/syn/brg_top``, and fails at once if there is none. It runs
``make gate_xcheck`` and ``make gate_top``, which can also be run alone, and
passes only if both pass. Like synthesis it is outside CI. Both read the PDK's
cell models where the flow installs them, and the macro models in
``syn/macros``, which read an unwritten word as unknown. The pin names and
widths of the models match the macros' Liberty and LEF files.

``make gate_xcheck`` builds ``syn/gate/brg_gate_xcheck_tb.sv`` with the netlist
in Icarus, where every flop and macro word starts unknown. The testbench holds
``i_rst_n`` low for 64 cycles with every input idle (valids low, readies high,
every link up), releases it and runs ``GATE_XCHECK_CYCLES`` idle cycles, 6,000 by
default. It fails on any unknown bit of a control output in the last 16 cycles
of reset or in any cycle after it, and names the output. It also fails if no
control output is unknown before the first clock edge, since the simulation
would then not have started from an unknown state. The init sweep after reset
takes up to 5,000 cycles, so the check also covers the outputs once it has
ended. The build fails on a port whose width differs from
the testbench. The control outputs are
``o_inj_tready``, ``o_inj_room``, ``o_ej_tvalid``, ``o_cmd_tready``,
``o_evt_tvalid``, ``o_irq``, ``o_tx_valid`` and the AXI4-Lite ``awready``,
``wready``, ``bvalid``, ``arready`` and ``rvalid``.

``make gate_top`` runs one test of the top-level testbench, ``GATE_TEST`` with
seed ``GATE_SEED`` (``smoke`` and 1 by default), with instance ``u_top_a`` taken
from the netlist and ``u_top_b`` from the RTL, so that the netlist works
against an RTL peer and the scoreboard. The cover bind files are left out. The
netlist's modules are renamed with the prefix ``gate_`` in the build folder, so
that the two tops can share one simulation. Verilator cannot read the PDK's
flop tables, so the flops are the flow's plain models and
``syn/gate/brg_gate_flops.v``, and they start at random values, not unknown.
A single Verilator run of the whole netlist had taken 7.7 GB before it had
finished reading it, when it was stopped for lack of memory. So each module of
the netlist goes to a file of its own, each unit below the top of
``GATE_BLOCK_CELLS`` cells or more (10,000) is verilated alone into a library,
and the testbench build links the libraries and reads the rest of the netlist.
The C++ is compiled at ``-O0``.

The netlist of the first table is that of the full design from ``make
synth`` on the current RTL (Full design with the registered macro ports), with
1,048,437 cells including 769 macros. On it ``make gate`` first failed in the
build of the X check, on ``i_cmd_tdata``, which the testbench still gave the
128 bits of release 1.0 instead of the 256 bits of version 1.1. With the width
corrected in the testbench, ``make gate_xcheck`` and ``make gate_top`` were
each run on their own on the same netlist and passed. The build machine was
shared with a layout and other jobs, so the times are only a guide.

.. list-table:: ``make gate`` on the full design of the current RTL
   :header-rows: 1

   * - Target and test
     - Build
     - Run
     - Result
   * - ``make gate_top``, ``smoke`` seed 1
     - 16 libraries in 1,298 s, two at a time, at most 2.8 GB each, then the
       testbench in 149 s and 1.1 GB
     - 97 s, 73 MB
     - passed
   * - ``make gate_top GATE_TEST=data_random``, seed 1
     - testbench in 84 s and 1.1 GB
     - 145 s, 75 MB
     - passed, 600 packets in both directions delivered and acked
   * - ``make gate_xcheck`` (6,000 idle cycles)
     - 296 s, 11.9 GB
     - 1,915 s, 3.8 GB
     - passed, 27 control output bits unknown before the first edge and none
       in the last 16 cycles of reset or after it

The second table is from the netlist of release 1.0 with the flop map (the
19 ps run below), with 987,010 cells including 839 macros.

.. list-table:: ``make gate`` on the full design of release 1.0
   :header-rows: 1

   * - Target and test
     - Build
     - Run
     - Result
   * - ``make gate_top``, ``smoke`` seed 1
     - 15 libraries in 497 s, two at a time, at most 2.2 GB each, then the
       testbench in 83 s and 1.3 GB
     - 35 s, 73 MB
     - passed
   * - ``make gate_top GATE_TEST=data_random``, seed 1
     - testbench in 48 s and 1.3 GB
     - 105 s, 75 MB
     - passed, 600 packets in both directions delivered and acked
   * - ``make gate_xcheck`` (6,000 idle cycles)
     - 183 s, 11.1 GB
     - 979 s, 3.5 GB
     - passed, 27 control output bits unknown before the first edge and none
       in the last 16 cycles of reset or after it

With the stock flop mapping the X check failed: on the netlist of the RTL
before the cross-unit paths were cut, ``o_cmd_tready`` was unknown from cycle
4,100 after reset and ``o_evt_tvalid`` from cycle 4,106. The unknown came from
bit 4 of ``ram_count_r`` in the match-request FIFO of each ingress port, whose
reset the synthesis had merged into its data input so that the reset value
came out only through the flop's own output, and reached the outputs when the
matching engine started. The flop map (above) removes that form. With the map,
the 6,000-cycle check also passed (27 control output bits unknown before the
first edge, none after) on the netlist of a working copy of the RTL with
unfinished edits, and ``make gate_top`` passed ``smoke`` on the netlist of the
19 ps run before the ejection changes.

Icarus needs about 10 kB per cell to build and 3.5 kB per cell to run, so the
X check only runs on a machine with about 11 GB free.

Results
-------

Each figure below was measured by the target named in its row, on the RTL
present when it was run. Slack is the worst setup slack at the slow corner
against the 1,739 ps period.

The row for brg_syn_hdr_crc was measured with a bit-serial header CRC
function. The function is now written as one constant XOR mask per CRC bit
(the same CRC, checked equal on random inputs), and that top has not been
synthesized again. The rows of brg_e2e, brg_egress, brg_host_tx, brg_ingress
and brg_match were measured after the cross-unit paths were cut, and the row
of brg_adapt on RTL that has not changed since, all with the stock flop
mapping. The row of brg_csr is from the RTL that writes its counter RAMs from
registers, with the flop map. The row of brg_e2e predates the
freed-generation write from registers. The row of brg_ord_tbl is from the
RTL that writes its tables from registers and keeps four entries in a word of
the count tables, with the flop map. The full design follows the unit
tables.

.. list-table:: ``make synth UNIT=<top>``
   :header-rows: 1

   * - Top
     - Cells
     - Area (um2)
     - Macros
     - Slack (ps)
     - Worst path after repair
   * - brg_adapt
     - 3,863
     - 516
     - none
     - 720
     - ``i_req_vc[0]`` to ``sel_ptr_r[1]``
   * - brg_csr
     - 38,536
     - 11,663
     - 24 fakeregfile_128x64
     - 466
     - ``i_evt_valid[0]`` to ``err_last_r[124]``
   * - brg_e2e
     - 24,799
     - 30,631
     - 100 fakeregfile_128x64
     - 169
     - ``i_dlv_valid[0]`` to ``o_dlv_ready[0]``
   * - brg_egress
     - 48,768
     - 10,954
     - 16 fakeregfile_128x64
     - 346
     - ``i_cr_due`` to ``u_buf.o_room[3]``
   * - brg_eject
     - 77,951
     - 15,674
     - 16 fakeregfile_128x64
     - 344
     - ``i_q_meta[163]`` to ``o_rd_req[5]``
   * - brg_host_tx
     - 105,695
     - 26,429
     - 44 fakeregfile_128x64
     - 287
     - ``g_stream[0].u_front.pool_used_r[1]`` to ``o_inj_room[5]``
   * - brg_ingress
     - 93,030
     - 21,938
     - 36 fakeregfile_128x64
     - 616
     - ``i_ej_rd_vc[0]`` to ``u_buf.o_q_meta[9]``
   * - brg_match
     - 132,506
     - 297,656
     - 64 fakeram7_2048x39, 1 fakeram7_256x32, 242 fakeregfile_128x64
     - 330
     - ``i_run`` to a posted bin macro of ``u_mpost``
   * - brg_ord_tbl
     - 11,126
     - 13,375
     - 44 fakeregfile_128x64
     - 719
     - ``u_flags.w1_flow_r[8]`` to ``u_flags.w2_data_r[129]``
   * - brg_syn_fifo_ram
     - 8,944
     - 5,481
     - 16 fakeregfile_128x64
     - 752
     - ``i_pop_ready`` to the row select of ``u_fifo.u_ram``
   * - brg_syn_hdr_crc
     - 3,032
     - 547
     - none
     - -2,184
     - ``fields_r[246]`` to the register of ``o_crc[27]``

``brg_syn_fifo_ram`` is a 256 by 512 ``brg_fifo_ram`` and ``brg_syn_hdr_crc`` is
``hdr_crc`` of ``brg_pkg`` between two registers. Both tops are in
``syn/test``. The header CRC alone takes about 3.9 ns, because its bit-serial
loop is mapped as a chain of about 35 XOR levels, and it is the whole of the
ingress failure. Before repair, the worst path of ``brg_e2e`` (-243 ps) was an
unbuffered net with a fanout of 36. The worst path of ``brg_ord_tbl`` has the
same slack before and after repair. The worst path of ``brg_match`` runs from an input to an output through
the unit, so it takes both port budgets.

The rows of brg_e2e, brg_egress, brg_eject, brg_host_tx, brg_ingress and
brg_match are not the latest runs of those units. The later figures of
``make synth UNIT=<unit>``, with slack after fanout repair, are these.

==============  ================================  =========  ======  ==========
Unit            Section                           Cells      Macros  Slack (ps)
==============  ================================  =========  ======  ==========
brg_e2e         Registered macro ports            33,612     100     386
brg_egress      Registered macro ports            53,840     16      262
brg_eject       brg_eject: host ejection, Timing  81,790     16      421
brg_host_tx     Registered macro ports            144,662    40      272
brg_ingress     Registered macro ports            103,533    42      582
brg_match       Registered macro ports            133,996    311     355
==============  ================================  =========  ======  ==========

The brg_e2e run has the freed-generation write from registers, the coalescer
that takes two deliveries per cycle and the F0 read that does not wait for
F1. The brg_eject run (``make synth UNIT=brg_eject NUM_CORES=2``) has the
registered lookup of the flit behind each request queue head, and was made
on a machine shared with a full-design synthesis and layouts. Its worst path
runs from the input ``i_q_head_app`` to the output ``o_rd_vc`` and has the
same slack before and after fanout repair, with no failing endpoint.

.. list-table:: ``make synth`` on the full design of release 1.0, worst setup slack (ps) per instance
   :header-rows: 1

   * - Instance
     - Unit
     - Cells
     - Macros
     - Register to register
     - Input to register
     - Register to output
   * - ``u_host_tx``
     - brg_host_tx
     - 110,450
     - 44
     - 171
     - 356
     - 318
   * - ``u_ord_tbl``
     - brg_ord_tbl
     - 7,870
     - 140
     - 154
     - none
     - none
   * - ``u_adapt``
     - brg_adapt
     - 4,222
     - 0
     - 427
     - none
     - none
   * - ``g_port[0].u_egress``
     - brg_egress
     - 48,680
     - 16
     - 160
     - 1,145
     - 989
   * - ``g_port[1].u_egress``
     - brg_egress
     - 48,734
     - 16
     - 19
     - 1,145
     - 989
   * - ``g_port[2].u_egress``
     - brg_egress
     - 48,734
     - 16
     - 19
     - 1,145
     - 989
   * - ``g_port[3].u_egress``
     - brg_egress
     - 48,886
     - 16
     - 256
     - 1,145
     - 989
   * - ``g_port[0].u_ingress``
     - brg_ingress
     - 95,321
     - 36
     - 32
     - 1,312
     - none
   * - ``g_port[1].u_ingress``
     - brg_ingress
     - 93,827
     - 36
     - 19
     - 1,312
     - none
   * - ``g_port[2].u_ingress``
     - brg_ingress
     - 93,827
     - 36
     - 19
     - 1,312
     - none
   * - ``g_port[3].u_ingress``
     - brg_ingress
     - 94,825
     - 36
     - 35
     - 1,312
     - none
   * - ``u_e2e``
     - brg_e2e
     - 23,658
     - 100
     - 239
     - none
     - none
   * - ``u_eject``
     - brg_eject
     - 83,276
     - 16
     - 226
     - 872
     - 834
   * - ``u_match``
     - brg_match
     - 147,655
     - 307
     - 289
     - 808
     - 848
   * - ``u_match/u_mctl``
     - brg_mctl
     - 120,222
     - 1
     - 311
     - 808
     - 848
   * - ``u_match/u_mpost``
     - brg_mpost
     - 16,800
     - 148
     - 289
     - none
     - none
   * - ``u_match/u_munexp``
     - brg_munexp
     - 10,633
     - 158
     - 635
     - none
     - none
   * - ``u_csr``
     - brg_csr
     - 35,850
     - 24
     - 107
     - 884
     - 949
   * - logic of the top itself
     - brg_top
     - 1,195
     - 0
     - none
     - none
     - none
   * - whole design
     -
     - 987,010
     - 839
     - 19
     - 356
     - 318

An instance with none in a column has no path of that class. This run is on
the RTL of release 1.0, before brg_ord_tbl and brg_e2e wrote their tables from
registers, so every row and the figures below are from that RTL. The run on
version 1.1 is described under Units changed in version 1.1. The full design
has 987,010 cells, 557,765 um2 and 839 macros (64 fakeram7_2048x39, 1
fakeram7_256x32, 774 fakeregfile_128x64). It meets 575 MHz with ideal clocks
and no wires: its worst setup slack after repair is 19 ps, with no failing
endpoint, and -848 ps before repair, on the unbuffered nets from a count
macro of the flow table to the 64 macros it writes. The worst path after
repair runs from the credit return count of an ingress link to the room
register of the egress buffer of the same port (19 ps). The loop from an
ingress buffer's queue head through the ejection engines' read request back
into the buffer's head registers has 32 ps. The worst path from ``i_rst_n``
has -52 ps, because the reset net reaches every reset gate of the flop map
unbuffered. It is not counted, since the reset tree is built at placement.
The worst path from an input to an output has 810 ps. The run took about 40
minutes, most of them in Yosys.

The runs on the RTL before the cross-unit paths were cut had -674 ps
with 10,261 failing endpoints. Its worst paths ran from the flow update
register of the host dispatch through the ordering table's busy answer and the
host's start and egress allocation into the free list and room counters of the
egress buffers (-674 ps), from the host stream's skid buffer through the slot
take into its free list (-576 ps), from the purge state of the matching control
into the free lists of the unexpected and posted stores (-236 ps and -149 ps),
from the same dispatch register into the ID free list of the end-to-end tracker
(-191 ps), from a CSR register into the host free list (-73 ps), and from the
ingress header stage into the link tables of the ingress buffer (-37 ps). The
Timing sections of the unit documents describe how each was cut.

The layouts below were each run alone with the target in their row, on the
RTL present when they were run. Slack is the worst over all path groups, from
the routed design with extracted parasitics. Cells and macros are those of the
synthesis step of the same run. The rows without a note ran with the flop map
and the constraints described above. The rows marked as earlier ran with the
stock flop mapping and with the ports timed against a virtual clock of a fixed
250 ps latency.

.. list-table:: ``make pnr UNIT=<top>``, routed layouts
   :header-rows: 1

   * - Top
     - Cells
     - Macros
     - Routed nets
     - Router DRC
     - WC setup (ps)
     - WC hold (ps)
     - BC setup (ps)
     - BC hold (ps)
     - Target
   * - brg_adapt
     - 3,901
     - none
     - 4,153 of 4,153
     - 0
     - 474.58
     - 38.89
     - 983.04
     - 29.51
     - ``make pnr UNIT=brg_adapt NUM_CORES=2``
   * - brg_adapt, earlier
     - 3,863
     - none
     - 4,263 of 4,263
     - 0
     - 478
     - 98
     - 851
     - 22
     - ``make pnr UNIT=brg_adapt``
   * - brg_csr, earlier
     - 35,493
     - 24
     - 42,495 of 42,495
     - 0
     - 139
     - 71
     - 675
     - -20
     - ``make pnr UNIT=brg_csr NUM_CORES=4``
   * - brg_mctl_decide
     - 7,316
     - none
     - 9,441 of 9,441
     - 0
     - 460.04
     - 44.32
     - 789.25
     - 29.30
     - ``make pnr UNIT=brg_mctl_decide NUM_CORES=2``
   * - brg_ingress_parse
     - 2,866
     - none
     - 5,439 of 5,439
     - 0
     - 582.23
     - 35.06
     - 927.00
     - 28.41
     - ``make pnr UNIT=brg_ingress_parse NUM_CORES=3``
   * - brg_host_tx_front
     - 11,536
     - none
     - 13,098 of 13,098
     - 0
     - 106.58
     - 48.04
     - 814.45
     - 29.61
     - ``make pnr UNIT=brg_host_tx_front NUM_CORES=3``
   * - brg_csr
     - 38,536
     - 24
     - 44,104 of 44,104
     - 0
     - 86.90
     - 50.33
     - 697.87
     - 27.03
     - ``make pnr UNIT=brg_csr NUM_CORES=3``
   * - brg_mctl_purge
     - 6,494
     - none
     - 10,838 of 10,838
     - 0
     - 435.27
     - 53.80
     - 763.48
     - 31.96
     - ``make pnr UNIT=brg_mctl_purge NUM_CORES=4``
   * - brg_host_tx_events
     - 3,020
     - none
     - 3,678 of 3,678
     - 0
     - 609.72
     - 52.44
     - 879.19
     - 34.05
     - ``make pnr UNIT=brg_host_tx_events NUM_CORES=3``
   * - brg_ingress_link
     - 1,489
     - none
     - 1,516 of 1,516
     - 0
     - 679.18
     - 47.90
     - 930.03
     - 34.22
     - ``make pnr UNIT=brg_ingress_link NUM_CORES=3``
   * - brg_ingress_evt
     - 891
     - none
     - 956 of 956
     - 0
     - 689.61
     - 58.94
     - 882.26
     - 40.07
     - ``make pnr UNIT=brg_ingress_evt NUM_CORES=3``
   * - brg_host_tx_engine
     - 1,296
     - none
     - 3,013 of 3,013
     - 0
     - 582.83
     - 45.62
     - 825.33
     - 31.67
     - ``make pnr UNIT=brg_host_tx_engine NUM_CORES=4``

A run that stopped before detailed routing ended has no routed figures. The
table below gives the stage at which it stopped, the time from the end of its
synthesis step to the stop, and the peak memory of the flow's steps, on a
shared machine.

.. list-table:: ``make pnr UNIT=<top>``, runs that did not finish
   :header-rows: 1

   * - Top
     - Cells
     - Macros
     - Stage and cause of the stop
     - Time
     - Peak memory
     - Target
   * - brg_ord_tbl, 22% utilization and M9
     - 11,126
     - 44
     - detailed routing, killed by the system for lack of memory at 20% of
       its first pass
     - 64 min in detailed routing
     - 16.2 GB
     - ``make pnr UNIT=brg_ord_tbl NUM_CORES=2``
   * - brg_ord_tbl, 40% utilization
     - 11,126
     - 44
     - global routing, detailed placement found no site for a buffer of the
       repair after routing (DPL-0036)
     - 42 min
     - 1.1 GB
     - ``make pnr UNIT=brg_ord_tbl NUM_CORES=2``
   * - brg_ord_tbl, 30% utilization
     - 11,126
     - 44
     - detailed routing, stopped at 10% of its first pass with no violation,
       its memory growing by more than 1 GB a minute with 4 GB left free on
       the machine
     - 86 min, 17 of them in detailed routing
     - 9.8 GB
     - ``make pnr UNIT=brg_ord_tbl NUM_CORES=2``
   * - brg_ingress_parse, earlier
     - 2,866
     - none
     - clock tree synthesis, hold repair reached the flow's buffer limit
       (RSZ-0060)
     - 4 min
     - 0.5 GB
     - ``make pnr UNIT=brg_ingress_parse NUM_CORES=2``
   * - brg_host_tx_front, earlier
     - 8,540
     - none
     - start of detailed routing, stopped with less than 10 GB of memory free
       on the machine
     - 34 min
     - 0.6 GB
     - ``make pnr UNIT=brg_host_tx_front NUM_CORES=2``
   * - brg_eject_engine
     - 31,812
     - none
     - floorplan, stopped because a unit of this size is not laid out beside
       another layout
     - 1 min
     - 0.5 GB
     - ``make pnr UNIT=brg_eject_engine NUM_CORES=2``

Layout forms
~~~~~~~~~~~~

``make pnr`` lays out a top of at most 40,000 cells (``PNR_CELL_LIMIT`` in
``syn/syn.mk``), as counted by its own synthesis step. brg_adapt, brg_csr,
brg_e2e and brg_ord_tbl are below the limit and are laid out whole. brg_egress,
brg_eject, brg_host_tx, brg_ingress and brg_match are above it, so each is laid
out as a set of sub-modules, every one a top of its own with the common
configuration and constraints. The port delays of such a top stand for its
neighbors inside the unit, so its layout checks the sub-module's own paths, and
a path between two sub-modules is timed only in synthesis.

``UNIT`` names a module that has a file of its own. A library module
(``brg_fifo``, ``brg_free_list``, ``brg_ram_2p``) is laid out with ``PARAMS``
set to the size of its instance, as given in the table. A module with several
instances of the same size is laid out once. The two instances of
``brg_host_tx_front`` differ only in the constant ``SOURCE``, and a layout
with the default stands for both.

A layout takes a module with everything it instantiates. The logic that a
unit's own module holds beside its sub-modules, or that a sub-module above the
limit holds beside its own, can therefore not be laid out alone, and the table
lists it as not covered. The VC arbiter of brg_egress (17 cells) sits directly
in such a module and is counted with it.

The cells and macros of the sub-modules were counted with ``make synth_cells
UNIT=<unit> NUM_CORES=1`` on the current RTL. Each figure is the sum of the
rows of one instance and of every module below it, macros included. The target
keeps every module, so its counts are somewhat above those of the flat
synthesis to which ``make pnr`` applies its limit. The rows of the units laid
out whole give the latest ``make synth UNIT=<unit>`` (Results). The last column
gives the outcome of ``make pnr`` in the two tables above, on the RTL present
when each layout was run, and not run where there is none.

.. list-table:: Layout tops, with cells from ``make synth_cells UNIT=<unit> NUM_CORES=1`` or, for a unit laid out whole, ``make synth UNIT=<unit>``
   :header-rows: 1

   * - Unit
     - Form
     - Layout top
     - Cells
     - Macros
     - ``make pnr``
   * - brg_adapt
     - whole
     - brg_adapt
     - 3,863
     - none
     - passed
   * - brg_csr
     - whole
     - brg_csr
     - 38,536
     - 24
     - passed
   * - brg_e2e
     - whole
     - brg_e2e
     - 33,612
     - 100
     - not run
   * - brg_ord_tbl
     - whole
     - brg_ord_tbl
     - 11,126
     - 44
     - no routed result in three runs, the last, with the present settings,
       stopped in detailed routing
   * - brg_egress
     - sub-modules
     - brg_egress_buf
     - 30,242
     - 16
     - not run
   * -
     -
     - brg_fifo, ``PARAMS="WIDTH 518 DEPTH 4"`` (``u_out``)
     - 10,714
     - none
     - not run
   * -
     -
     - brg_fifo, ``PARAMS="WIDTH 152 DEPTH 8"`` (``u_ackq``)
     - 5,978
     - none
     - not run
   * -
     -
     - brg_egress itself, with ``u_vc_arb``
     - 6,275
     - none
     - not covered
   * - brg_eject
     - sub-modules
     - brg_eject_engine, 2 instances
     - 33,584 and 33,552
     - none
     - stopped by hand in the floorplan
   * -
     -
     - brg_ram_2p, ``PARAMS="DEPTH 256 WIDTH 35"``, 8 instances (result
       tables)
     - 88 each
     - 2 each
     - not run
   * -
     -
     - brg_eject itself
     - 19,065
     - none
     - not covered
   * - brg_host_tx
     - sub-modules
     - brg_host_tx_queue, 2 instances
     - 25,670 and 25,677
     - 4 each
     - not run
   * -
     -
     - brg_host_tx_dispatch
     - 21,313
     - none
     - not run
   * -
     -
     - brg_host_tx_front, 2 instances
     - 11,537 and 11,759
     - none
     - passed
   * -
     -
     - brg_free_list, ``PARAMS="DEPTH 256"``, 2 instances
     - 11,652 and 11,567
     - none
     - not run
   * -
     -
     - brg_host_tx_events
     - 3,343
     - none
     - passed
   * -
     -
     - brg_ram_2p, ``PARAMS="DEPTH 256 WIDTH 512"``, 2 instances (flit
       buffers)
     - 1,162 each
     - 16 each
     - not run
   * -
     -
     - brg_host_tx_engine, 2 instances
     - 789 each
     - none
     - passed
   * -
     -
     - brg_host_tx itself
     - 24,742
     - none
     - not covered
   * - brg_ingress
     - sub-modules, incomplete
     - brg_ingress_parse
     - 2,581
     - none
     - passed
   * -
     -
     - brg_ingress_pkt
     - 2,477
     - 4
     - not run
   * -
     -
     - brg_ingress_link
     - 1,313
     - none
     - passed
   * -
     -
     - brg_ingress_evt
     - 2,836
     - none
     - passed
   * -
     -
     - brg_ingress_buf, split below
     - 92,438
     - 38
     - above the limit
   * -
     -
     - brg_ingress_slots
     - 23,072
     - none
     - not run
   * -
     -
     - brg_ingress_ack
     - 3,828
     - 6
     - not run
   * -
     -
     - brg_ram_2p, ``PARAMS="DEPTH 256 WIDTH 512"``, 2 instances (flit RAM
       copies)
     - 1,162 each
     - 16 each
     - not run
   * -
     -
     - brg_ingress_buf itself
     - 63,214
     - none
     - not covered, above the limit alone
   * -
     -
     - brg_ingress itself
     - 14
     - none
     - not covered
   * - brg_match
     - sub-modules
     - brg_mpost
     - 21,329
     - 152
     - not run
   * -
     -
     - brg_munexp
     - 11,863
     - 158
     - not run
   * -
     -
     - brg_mctl, split below
     - 71,053
     - 3
     - above the limit
   * -
     -
     - brg_mctl_ctx
     - 31,989
     - 3
     - not run
   * -
     -
     - brg_mctl_issue
     - 16,497
     - none
     - not run
   * -
     -
     - brg_mctl_decide
     - 8,671
     - none
     - passed
   * -
     -
     - brg_mctl_purge
     - 6,199
     - none
     - passed
   * -
     -
     - brg_mctl_write
     - 2,094
     - none
     - not possible alone: it has no flop, and the constraints take the
       port clock from a flop of the top
   * -
     -
     - brg_mctl itself
     - 5,603
     - none
     - not covered

The totals of ``make synth_cells`` add up as follows.

===========  ============  ===============  ============  ======
Unit         Cells         In layout tops   Not covered   Macros
===========  ============  ===============  ============  ======
brg_host_tx  151,162       126,420          24,742        40
brg_match    104,245       98,642           5,603         313
brg_ingress  101,659       38,431           63,228        42
brg_eject    86,905        67,840           19,065        16
brg_egress   53,209        46,934           6,275         16
===========  ============  ===============  ============  ======

Every macro of these units is in a layout top, and no unit above the limit is
covered completely. brg_ingress has no form that covers it, because
brg_ingress_buf holds 63,214 cells (7,135 flops) beside its sub-modules, which
is above the limit without them. That logic is the link table of the 264 slots
of the flit queues, the heads, tails and counts of the queues, and the write
and bypass registers of the flit RAM. The other logic that is not covered is
the following.

* brg_host_tx itself keeps the link to the next flit of each flit buffer in
  flops (2 by 256 by 8 bits, its 4,096 flops) and selects the flits of the two
  engines onto the four egress write ports.
* brg_eject itself holds the result valid bit of each of the 256 tickets of
  every port (1,024 of its 1,040 flops), looks up the presence of a result
  for each queue head and its successor, and forms the header beat of a
  message on its way into the prefetch buffers.
* brg_egress itself holds the link state, the credit counters, the issue
  select and the read and CRC stages.
* brg_mctl itself holds the stage registers of the matching frame and the
  selects at the store ports (Cells of the matching control).

The brg_match total is below the 133,996 cells of the last ``make synth
UNIT=brg_match``, which was made on earlier RTL, and the difference was not
traced. brg_mctl takes 71,053 of it, close to the 71,909 of ``make synth_cells
UNIT=brg_mctl``.

Units changed in version 1.1
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The units changed by the tag ignore masks, the ordered dispatch, the ejection
choice, the ingress ack record queue, the coalescer and the registered table
writes were each synthesized alone with ``make synth UNIT=<unit>`` on their
own RTL before integration. A unit synthesized alone is mapped flat, and its
port budgets stand for its neighbors, so a path that crosses units is timed
only in the full design. ``make synth`` on the integrated RTL of version 1.1
gave -56.95 ps after fanout repair, on the loop from an ingress queue head
register through the late request select of an ejection engine and its read
request into the queue head registers of another port's ingress buffer. The
late select was then replaced by a registered lookup of the flit behind each
request queue head (brg_eject: host ejection, Timing).

``make synth NUM_CORES=4`` on that RTL gives a worst setup slack of +86.71 ps
after fanout repair (-185.55 ps before repair), with no failing endpoint.
The design has 1,026,408 cells, 556,086 um2 and 771 macros (68
fakeram7_2048x39, 1 fakeram7_256x32, 702 fakeregfile_128x64). The worst path
runs from the S1 register of the host dispatch to the view register of a
class queue of stream 1. The run was made on a machine shared with other
builds at a load average of about 25, where Yosys alone took 1 hour 49
minutes. When the run looked likely to pass the target's two-hour limit on
the flow's synthesis step, the ``timeout`` process of that limit was stopped
after 93 minutes so that the flow would run to its end. The step ended after
about 113 minutes, within the limit, and the timing step and the flow's
report were then run by hand on the finished netlist with the commands of
the target. The worst
register-to-register slack per instance was:

================================  ==========  ======  =====================
Instance                          Cells       Macros  Slack (ps)
================================  ==========  ======  =====================
``u_host_tx``                     125,132     44      86.71
``u_match``                       147,945     311     260.59
``u_match/u_mctl``                119,134     1       335.38
``u_match/u_mpost``               17,860      152     260.59
``u_match/u_munexp``              10,951      158     635.88
``u_eject``                       86,414      16      368.54
``g_port[0..3].u_ingress``        95,997 to   42      157.27 to 167.03
                                  96,527
``g_port[0..3].u_egress``         48,955 to   16      167.03 to 178.45
                                  49,007
``u_e2e``                         33,133      100     187.55
``u_csr``                         36,342      24      240.06
``u_ord_tbl``                     12,115      44      501.58
``u_adapt``                       4,134       0       561.57
================================  ==========  ======  =====================

The worst path of ``u_eject`` now runs from the registered result presence
to the queue head registers of an ingress buffer, with 368.54 ps. The
context counts of the matching control in a RAM and the write stage of the
matching stores' bin tables were merged after this run, and were synthesized
only in ``make synth UNIT=brg_match`` and its sub-modules (Registered macro
ports, Cells of the matching control).

================  =========  ===============  ================================
Unit              Cells      Slack after      Worst path after repair
                             repair (ps)
================  =========  ===============  ================================
brg_match         131,643    327              stage 2 record to the write data
                                              of a posted bin macro
brg_host_tx       122,182    305              engine remaining count to the
                                              flit buffer read row register
brg_eject         78,697     201              ``i_q_meta`` to ``o_rd_vc``
brg_ingress       79,524     655              ``i_ej_rd_vc`` to the buffer's
                                              head register
brg_e2e           33,552     317              ``i_dlv`` source NID to
                                              ``o_dlv_ready``
brg_ord_tbl       11,126     719              flag word register to the
                                              stage 2 write data
================  =========  ===============  ================================

The row of brg_eject is from the RTL with the late select. The registered
lookup that replaced it was synthesized alone later (Results).

Full design with the registered macro ports
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make synth NUM_CORES=4`` was run again on the RTL with every change of
Registered macro ports, the registered post sequence increment of the
matching control, the read enable of the brg_e2e free pipeline and the
FROZEN_DROP that writes no freeze. It gives a worst setup slack of +101.39 ps
after fanout repair (-63.48 ps before repair), with no failing endpoint, and
+35.82 ps on the paths from ``i_rst_n``, which are reported apart. The
design has 1,048,437 cells, 560,089 um2 and 769 macros (68 fakeram7_2048x39,
1 fakeram7_256x32, 700 fakeregfile_128x64). The worst path runs from the
adaptive request register of the host dispatch to the view register of a
class queue of stream 0. The Yosys step took 42 minutes on one core and the
flow's report 13 minutes, on a machine shared with a layout and other jobs,
and the report peaked at 6.3 GB. The worst register-to-register slack per
instance was:

================================  ==========  ======  =====================
Instance                          Cells       Macros  Slack (ps)
================================  ==========  ======  =====================
``u_host_tx``                     151,461     40      101.39
``u_match``                       103,392     313     276.92
``u_match/u_mctl``                72,073      3       377.51
``u_match/u_mpost``               19,127      152     276.92
``u_match/u_munexp``              12,192      158     513.58
``u_eject``                       86,091      16      317.38
``g_port[0..3].u_ingress``        101,692 to  42      109.81 to 144.46
                                  102,092
``g_port[0..3].u_egress``         53,332 to   16      109.81 to 196.57
                                  53,510
``u_e2e``                         31,122      100     194.06
``u_csr``                         38,978      24      204.31
``u_ord_tbl``                     12,034      44      721.92
``u_adapt``                       3,918       0       750.99
================================  ==========  ======  =====================

The paths of the ingress and egress rows below 150 ps cross units: from the
queue count of one port's ingress buffer into the read bypass of another's,
and from the credit return total of the ingress link into the room register
of the egress buffer. ``brg_mctl`` takes 72,073 cells here, against 120,222
before the context counts moved into a RAM.

Cells of the matching control
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

brg_mctl takes 120,222 cells of ``u_match`` in the full design, with one
macro, on the RTL that kept the context counts in flip-flops. On that RTL
``make synth UNIT=brg_mctl NUM_CORES=2`` gave 110,133 cells (14,171 um2) with
one fakeram7_256x32 (the post sequence), and +547 ps after fanout repair, on a
path from ``i_run`` to ``o_unexp_bin_rd_bin``. The flow's own report of that
run was not taken. Its table per instance gave 15,427 cells to ``u_ctx``,
1,336 to ``u_decide``, 1,126 to ``u_issue``, 562 to ``u_purge`` and 91,682 to
brg_mctl itself. These are names, not modules. The unit is mapped flat, so only flops, their reset
gates and macros are counted in their instance, and every other gate of the
sub-modules is counted at the top (Running).

On the current RTL ``make synth UNIT=brg_mctl NUM_CORES=2`` gives 66,936 cells
(9,659 um2) with three macros (the fakeram7_256x32 of the post sequence and
the two fakeregfile_128x64 of the count table), and +475 ps after fanout
repair with no failing endpoint, on the path from the update register of the
count table to the purge state. Its table per instance gives 8,916 cells to
``u_ctx`` (4,510 flops, 4,403 gates of the flop map and the three macros),
1,336 to ``u_decide``, 1,126 to ``u_issue``, 562 to ``u_purge`` and 54,996 to
brg_mctl itself.

``make synth_cells UNIT=brg_mctl NUM_CORES=2`` counts the same logic by
module. The column before is the same target on a copy of the RTL that kept
the counts in flip-flops, where brg_mctl_ctx had 7,991 flops.

=====================  ========  =======  ===========  ========================
Module                 Cells     Flops    Cells        Contents
                                          before
=====================  ========  =======  ===========  ========================
brg_mctl itself        5,509     1,121    5,511        stage registers, port
                                                       selects
brg_mctl_ctx           32,556    4,509    80,007       delivery counts, state
                                                       and purge kind, count
                                                       table control, scanner
brg_ram_2p (counts)    68        1        none         read enable and the
                                                       select of two macros
brg_mctl_issue         16,498    1,096    16,519       six decodes of
                                                       context state, bin
                                                       folds, lock compares
brg_rr_arb             55        5        55           arbiter of the heads
brg_mctl_purge         6,280     544      6,203        purge sequence, lock
                                                       compares
brg_mctl_decide        3,801     602      3,663        outcome, results,
                                                       events, counter lane
brg_fifo (events)      5,055     1,034    5,055        8 events of 128 bits
brg_mctl_write         2,084     0        2,084        store write selects
macros                 3         0        1
whole unit             71,909    8,912    119,098
=====================  ========  =======  ===========  ========================

The whole is 4,973 cells above the flat run, because nothing is shared across
a module boundary. brg_mctl itself takes 5,509 cells and holds no table. Its
flops are the stage registers of the frame (the issued record, the bin words
of both stores and the post sequence in stage 1, and their copies in stage 2).
Each is loaded once per frame, so each has an enable multiplexer in front of
it. The rest are the selects between the purge and the operation at the store
ports. The 54,996 cells that the flat table gives to brg_mctl are mostly the
gates of brg_mctl_ctx and brg_mctl_issue. On the earlier RTL brg_mctl itself
had 5,511 cells, and the 91,682 were mostly the gates of the context counts in
brg_mctl_ctx, of which only 15,427 cells carried its name. The full design
keeps each of these modules as a level of hierarchy, so its 120,222 cells are
close to the 119,098 of the column before.

Three structures take more than half of the unit. They were measured with
``make synth_cells`` on copies of the RTL with one structure taken out, so
each figure is a difference between two runs.

==========================================  ===========  =====================
Run                                         Cells        Difference
==========================================  ===========  =====================
``UNIT=brg_mctl_ctx``                       31,977
copy without the delivery count             11,800       20,177 for the
(the scanner takes the result count)                     delivery count
copy that also takes state and purge        5,789        6,011 for state and
kind from ports                                          purge kind
``UNIT=brg_mctl_issue``                     16,453
copy whose six decodes read context 0       4,966        11,487 for the six
                                                         256-way selects
==========================================  ===========  =====================

The delivery count holds 3,072 flops, and each context has its own 12-bit
add of the deliveries of both streams, with the decode of the two delivery
contexts and the scanner's 256-way select. The selects of brg_mctl_issue read
4 bits of state and purge kind for each queue head and for the restart
register in every cycle.

None of the tables that remain in flip-flops can be held by a RAM at one read
and one write per cycle.

==========================  ===========  ======================================
Table                       Bits         Accesses per cycle
==========================  ===========  ======================================
delivery count              256 x 12     one add per delivery stream (two, of
(brg_mctl_ctx)                           any contexts) and the scanner's read
state and purge kind        256 x 4      six decodes, the purge's pick, the
(brg_mctl_ctx)                           scanner and the context read, and
                                         writes by the decision and the end of
                                         a purge
context holds entries       256 x 1      the purge and the scanner read it,
(brg_mctl_ctx)                           the count update writes it
event queue                 8 x 128      one push and one pop
(brg_mctl_decide)
==========================  ===========  ======================================

The first three need more than one read per cycle. Split by stream, the
delivery count would give each stream one add per cycle, but the scanner would
still need a second read of both halves. Every table is also at or under the
4,096 bits at which the RAM wrappers begin to use macros (RAM mapping), so
``brg_ram_2p`` would hold it in flops as well, and the event queue has fewer
rows than any macro. The RTL is therefore unchanged.

The count table change moved the entry and result counts into a 256 by 26
``brg_ram_2p``, which maps to two fakeregfile_128x64. Before it, brg_mctl_ctx
held 7,680 bits of flip-flops for the 256 contexts, 1,024 for state and purge
kind, 3,584 for the entry count and 3,072 for the undelivered count, and
every context had its own update of the undelivered count, which added the
result of slot 1 and subtracted each of the two delivery streams in one
cycle. The write port of the count table is driven from registers, the update
adds between the read data and the write register, and the two words not yet
in the table at the read are forwarded (brg_mctl_ctx in Matching engine,
Stores). State and purge kind stay in flip-flops for the reasons above.
``make synth UNIT=brg_mctl_ctx NUM_CORES=2`` on the current RTL gives 31,771
cells with three macros, and +309 ps after fanout repair, on the path from the
scanner's context register to ``o_done_valid``, which takes the output budget.
The worst path from the count macros runs through the scanner's compare into
the context state (+566 ps).

The sub-modules were also synthesized alone with ``make synth``, before
``make synth_cells`` existed, on RTL that the count table change left as it
was. ``UNIT=brg_mctl_issue`` gives 16,505 cells (+758 ps after fanout
repair), ``UNIT=brg_mctl_decide`` 7,316 cells (+627 ps) with its event queue,
which has 8,856 in the rows above, and ``UNIT=brg_mctl_purge`` 6,494 cells
(+688 ps).

What was run and what was not
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make synth`` on the full design was started twelve times with hierarchical
synthesis and ran to the end nine times. Three runs on the RTL
before the cross-unit paths were cut (two of them on RTL that differed only in
``brg_eject``) each gave -674 ps. With the stock flop mapping, the RTL with the
cross-unit paths cut gave -33 ps with 83 failing endpoints, all on the loop
through the ingress buffer's read grant, and a variant of the ingress buffer
with a registered non-empty flag per queue gave -176 ps and was taken back.
With the flop map, the RTL with the read grant in its own flop gave 19 ps,
before the ejection changes of the table's run. A run that added a per-stream
head selection to the host dispatch gave -94 ps with 1,547 failing endpoints,
all from the dispatch's S1 register through head selection into the class
queues, and that selection was taken back. The table above is from the run on
the RTL of release 1.0. One more ran to the end on a working copy with unfinished
edits in the host dispatch (-152 ps) and is not counted. Two runs were stopped
when the flop map or the RTL changed under them, and one stopped when the disk
filled. The first gate-level runs with the flop map were made on
their netlists, as described in the gate-level section. The per-instance step was
also run on ``brg_adapt`` alone. ``make ram_equiv`` passed with seeds 1 and 7. ``make synth`` was run on every
unit in the tables and on the two tops in ``syn/test``, one unit at a time and
each on the RTL present when it was run. The units ``brg_egress``,
``brg_ingress`` and ``brg_match`` were synthesized before the
target took the second timing figure, and for them ``syn/synth_timing.tcl`` was
run afterwards on the same netlist. ``make synth`` with ``PARAMS`` was run on a
1,024 by 64 ``brg_syn_fifo_ram`` and on ``brg_csr_lane`` with ``SLOTS 8``. ``make
synth_cells NUM_CORES=1`` was run on brg_egress, brg_eject, brg_host_tx,
brg_ingress and brg_match for the layout forms, and not on the units laid out
whole.
``make pnr`` passed on ``brg_adapt``, with the flop map and the present
constraints and, earlier, with the stock flop mapping and the fixed port
clock latency. The layout of ``brg_csr`` was made with the stock flop mapping
and the fixed latency, on its RTL before the counter RAMs were written from
registers, and those of ``brg_ord_tbl`` with the flop map. A layout of
``brg_adapt`` before the hold margin was added missed hold by 13 ps at the
fast corner, on the output ``o_sel_port[0]``.

``make pnr UNIT=brg_csr NUM_CORES=4`` finished and failed. Synthesis gave
35,493 cells and 24 fakeregfile_128x64 macros, and the layout is routed
without DRC violations and meets setup at both corners and hold at the slow
corner. It misses hold at the fast corner by 20 ps on 127 outputs, among them
``o_axil_rdata`` and ``o_cfg``, each driven by a flop through its output
buffer. Hold repair after clock tree synthesis and after global routing saw
no violation, so the extraction after detailed routing finds these paths at
least 50 ps faster than the estimate the repair used, more than the 30 ps
margin.
The tree reaches the flops of these outputs in about 186 ps at the fast corner
and 310 ps at the slow corner. The run
took 1 hour 48 minutes on a shared machine, 76 minutes of it in detailed
routing, which needed 16 GB of memory with four threads and cleared the
9,662 violations left by its first pass in six more passes.

A second layout of ``brg_csr`` with ``HOLD_SLACK_MARGIN=80`` stopped in clock
tree synthesis. With that margin the hold repair found 6,004 endpoints short,
inserted 8,146 buffers and stopped at the flow's buffer limit (RSZ-0060), with
the worst endpoint, ``a_ctx_r`` of a delivery lane of the context counters,
still 219 ps short of the margin. The first layout, with the 30 ps margin, is
the best result. Both layouts ran with the default buffer limit, before it was
raised (Layout settings), and no layout with a margin between 30 and 80 ps was
run.

Both layouts of ``brg_csr`` timed the ports against a virtual clock,
``io_clock``, whose source latency of 250 ps was an estimate of the tree's
insertion delay at the slow corner, the same at both corners. At the fast
corner the neighbors were therefore modeled as clocked 64 ps after the
block's output flops. This made the failing output hold check 64 ps more
pessimistic than neighbors on the same tree, and input hold at that corner
as much more optimistic. At the slow corner the error had the opposite sign. The constraints now take the port clock from a flop of the
block (Constraints), so that each corner times the ports with its own tree,
and an error in the estimated tree moves both ends of a port path alike.
``make pnr UNIT=brg_csr NUM_CORES=3`` with them passed (Results, first
table). Synthesis gave 38,536 cells and 24 macros, on the RTL that writes the
counter RAMs from registers. The hold repair buffered 487 endpoints with 917
buffers after clock tree synthesis and 10 after global routing, and the
routed design meets hold at the fast corner by 27.03 ps. Detailed routing
took 63 minutes with three threads at up to 15.9 GB and cleared its
violations in four passes. A first layout of the same RTL had been killed by
the system for lack of memory at 10% of the first pass of detailed routing,
while a full-design synthesis shared the machine. The neighbors' clock is
therefore modeled per corner by the constraints, and no buffering of these
paths was added to the flow.

``make pnr UNIT=brg_mctl_purge NUM_CORES=4`` first stopped in pin placement.
The sub-module has 3,260 ports, and the die of its cells at the common 40%
utilization has a perimeter of 181 um, against the 313 um that the pins
need. ``syn/config.mk`` therefore lays it out at 12%, and the second layout
passed, with 8.5 minutes of detailed routing at up to 6.1 GB. ``make pnr
UNIT=brg_host_tx_events NUM_CORES=3``, ``make pnr UNIT=brg_ingress_link
NUM_CORES=3`` and ``make pnr UNIT=brg_ingress_evt NUM_CORES=3`` passed on the
common settings. ``make pnr UNIT=brg_mctl_write NUM_CORES=3`` stopped in
synthesis, because the sub-module is the combinational select of the store
write ports and has no flop from which the constraints can take the port
clock. It can only be laid out with brg_mctl, which is above the limit. ``make pnr
UNIT=brg_host_tx_engine NUM_CORES=4`` stopped twice in pin placement, at the
common 40% and at 20% utilization, because the sub-module has 1,207 ports for
1,296 cells. ``syn/config.mk`` lays it out at 15%, and the third layout
passed.

``make pnr UNIT=brg_ord_tbl NUM_CORES=3`` was run twice on the earlier RTL of
the unit, which kept one entry per word of the count tables and wrote its
tables from stage 1, and finished neither time. Synthesis gave 8,338 cells and
140 fakeregfile_128x64 macros. The first
run had the common settings and a die of 319 by 319 um. Its clock tree served
the macro clock pins in clusters of four, up to 67 um across, and reached them
with slews of 500 to 760 ps and up to 1,100 ps after the clock pin. The flops
were balanced to that delay, far beyond the 250 ps of ``io_clock``, and hold
from the inputs was still 250 ps short after repair. Its global routing had
182,904 overflowing tracks, nearly all horizontal on M2 and M4, and was stopped
in its overflow iterations 43 minutes after the start, at a peak of 2 GB. The
macros block M1 to M4, so above them only M6 runs horizontally below the flow's
limit of M7.

The second run used the settings for brg_ord_tbl in ``syn/config.mk``, which
are a core utilization of 22% (a die of 429 by 429 um), a placement density of
0.45, a macro halo of 8 um across and 2 um along the macros, one clock leaf per
macro and signal routing up to M9. Its clock skew was 413 ps, against 540 ps in
the first run, and hold was repaired to the margin. A global route of its
design after clock tree synthesis, without overflow iterations, left 96,965
overflowing tracks up to M7 and 1,407 up to M9. The routing limit was added
after clock tree synthesis, and the flow's ``finish`` step was resumed from
there on the same placement. Each overflow iteration of global routing then
took 4 to 10 minutes, at a peak of 3.1 GB, and the run was stopped for time in
the ninth of up to 30, 62 minutes after it was resumed. This unit therefore has
no routed-net count, router DRC count or slack after routing.

Neither run met setup. After clock tree synthesis, with parasitics estimated
from placement, the worst slack was -777 ps in the first run and -1,898 ps in
the second, with about 1,500 and 2,800 failing endpoints. Synthesis gives this
unit 367 ps with ideal wires. The worst paths are the count updates. The read
data of one of the 32 macros of ``u_ret_dec`` or ``u_sent_upd`` passes the row
select and the increment, and is written in the same cycle to all 64 macros of
that table and its lookup copy (``u_ret_lk`` or ``u_disp_lk``). These macros
are spread over most of the die, and wires take more than half of the path.
Neither floorplan came close. The RTL now writes every table from a register
of stage 2 and keeps four entries in a word of the count tables
(brg_ord_tbl: ordered-flow table, Timing).

``make pnr UNIT=brg_ord_tbl NUM_CORES=2`` was then run on the current RTL,
with the settings for brg_ord_tbl in ``syn/config.mk`` unchanged. With 44
macros the 22% utilization gives a die of 251 by 251 um. Synthesis in that
run gave 11,126 cells and 719 ps. Clock tree synthesis found no setup
violation and repaired hold on 1,678 endpoints with 3,662 buffers. Global
routing routed 22,213 nets without overflow on any layer, and the repair
after it found no setup violation and 62 hold endpoints. The flow's report
after global routing, with parasitics estimated from the global route, gives
a worst setup slack of 112 ps and a worst hold slack of 30 ps at the slow
corner and a clock skew of 244 ps, and lists six clock leaf buffers with
input slews of 752 to 838 ps against the 320 ps limit. Detailed routing, on
a shared machine at a load average of about 20, had finished 10% of its first
pass after 19 minutes at 7.6 GB and 20% after 46 minutes at 15.6 GB, both
with no violation, and was killed by the system for lack of memory at 16.2 GB
after 64 minutes.
The target therefore failed without a routed-net count, a router DRC count or
slack at either corner from the routed design.

The settings for brg_ord_tbl had been chosen for 140 macros, so two more
layouts of the current RTL were run with ``make pnr UNIT=brg_ord_tbl
NUM_CORES=2`` on the common settings, with the present constraints. The first
used the common 40% utilization, which gives a die of 187 by 187 um. Clock
tree synthesis found no setup violation (349 ps after it, with parasitics
estimated from placement) and repaired hold on 1,894 endpoints with 2,822
buffers. Global routing routed 20,355 nets and cleared its overflow in 14
extra iterations, leaving none on any layer. The repair after it inserted 119
buffers on 66 nets for slew, and detailed placement then found no legal site
for one of them among the macros (DPL-0036), which stopped the flow 42
minutes after synthesis. The second run took a utilization of 30%, a die of
215 by 215 um, which is the only setting for brg_ord_tbl now in
``syn/config.mk``. Clock tree synthesis again found no setup violation (272 ps
after it) and repaired hold on 1,019 endpoints with 1,392 buffers, with a
setup skew of 251 ps. Global routing routed 19,585 nets and cleared its
overflow in 19 extra iterations. The hold repair after it found 445
endpoints and ended 43 ps short of the 30 ps margin (RSZ-0064). The flow's
report after global routing, with parasitics estimated from the global route,
gives 32 ps of setup slack at the slow corner and four hold violations, the
worst -29 ps at the fast corner on the write enable of a ``u_ret_dec`` macro,
with a setup skew of 420 ps.
Detailed routing reached 10% of its first pass with no violation after
17 minutes, at 4.7 GB by its own count. Its memory then grew from 8.7 to
9.8 GB in half a minute, with 4 GB left free on the shared machine, and the
run was stopped 86 minutes after synthesis. Both runs on the current RTL that
reached detailed routing thus grew past 9 GB early in the first pass, against
3.2 GB for ``brg_mctl_decide``.

The clock tree of these runs serves the macro clock pins in clusters of up to
four from one leaf buffer. In the second run, one such leaf reaches the clock
pins of ``u_ret_dec`` macros through about 130 ps of wire with a slew of about
310 ps when the parasitics are estimated from placement, and through 447 ps
of wire with a slew of 1,062 ps when they are estimated from the global
route. The macros are then clocked far later than the flops that drive their
address, enable and write data. After clock tree synthesis these paths had
42 ps of hold slack at the fast corner, and the repair after global routing
found 445 hold endpoints, the worst 258 ps short of the margin. The
endpoints it reported as worst were enable and address pins of the
``u_ret_dec`` macros.
The earlier setting of one clock leaf per macro was chosen against this, and
the runs on the common settings did not use it.

Sub-modules of the units above 40,000 cells were laid out as tops of their
own, with the common settings and the present constraints, beside the layouts
of brg_ord_tbl. Their port delays stand for the neighbors inside the unit, so
they are a check of the sub-module's own paths only.
``make pnr UNIT=brg_mctl_decide NUM_CORES=2`` passed. Its hold repair after
clock tree synthesis buffered 124 endpoints with 130 buffers, and detailed
routing took 54 minutes at up to 3.2 GB and cleared the 2,047 violations of
its first pass in four more passes. The layout took 76 minutes after
synthesis on a shared machine.
The layout of ``brg_ingress_parse`` stopped in clock tree synthesis. Its hold
repair found 533 endpoints short of the 30 ps margin and stopped at the
flow's buffer limit (RSZ-0060) after 852 buffers. The worst endpoint was 7 ps
short of the margin before repair. The endpoints it reported are bits of the
stage 1 data and side registers, which load the 512-bit flit input with no
logic between, so each path has only the 20 ps of minimum input delay and its
wire. The earlier fixed port clock latency would have added the difference
between 250 ps and the unit's smaller tree to their hold slack, but this
sub-module was not laid out with it. The buffer limit has since been raised
(Layout settings). ``make pnr UNIT=brg_ingress_parse NUM_CORES=3`` with the
raised limit passed. Its hold repair after clock tree synthesis again found
533 endpoints and inserted 889 buffers, the repair after global routing
inserted 111 more, and the layout took 12 minutes after synthesis.
``make pnr UNIT=brg_host_tx_front NUM_CORES=3`` passed as well. Its hold
repair buffered 32 endpoints after clock tree synthesis and 4 after global
routing, and detailed routing took 17 minutes at up to 4.7 GB. An earlier
layout of it was stopped at the start of detailed routing, when less than
10 GB of memory was free on the machine. Its global route had 10,585 nets, and the flow's report after it gave 33 ps of setup slack at the slow
corner with estimated parasitics. ``brg_eject_engine`` has 31,812 cells after
synthesis (520 ps), too many for a layout beside another one, and its layout
was stopped in the floorplan.

The following were not run to the end:

* layout of ``brg_syn_fifo_ram``, which was stopped in detailed routing with
  4,382 violations left after the first pass and had no hold margin,
* layout of any unit of more than 40,000 cells, which ``make pnr`` refuses,
  or of the full design, and layout at reduced size,
* layout of ``brg_ord_tbl`` to the end, as described above,
* layout of ``brg_eject_engine`` to the end, and of the sub-modules other
  than it, ``brg_mctl_write`` and the eight that passed at all,
* layout of ``brg_e2e`` (33,612 cells, 100 macros), which is small enough but
  was left out for time. It runs on the common settings, whose routing limit
  of M7 was too low for the 140 macros of the earlier ``brg_ord_tbl``,
* the per-unit runs of the unit table again with the flop map. They were
  made with the stock mapping, except that ``brg_ingress``, ``brg_eject`` and
  ``brg_host_tx`` were also run with the map while they were changed (their
  unit documents give those figures).

Macro clock leaves and routing memory
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The clock tree and the routing memory of the brg_ord_tbl layouts were studied
on small tops that lay out in minutes on one thread. No project unit was laid
out for this study. The tops were run with the flow's own targets
(``make place``, ``make cts`` and ``make route`` in the flow folder) and
``NUM_CORES=1``, on a configuration that takes the platform, corners,
constraint file, macro halo, hold margin and hold repair wrapper of
``syn/config.mk``. The tops and that configuration are not kept in the
repository. The 44-macro array has the macro count and nearly the die of
brg_ord_tbl at 30% utilization, and like the unit it writes its macros from
shared registers.

================  ===================================================  ==========
Top               Contents                                             Die
================  ===================================================  ==========
44-macro array    44 fakeregfile_128x64 read and written from one      209.6 um
                  set of address, data, mask and enable registers,
                  3,241 cells and 188 flops after synthesis, 30%
                  utilization
flop bank         192 input flops and a parity flop, 121 um2 of        50.0 and
                  cells, no macros, die set by hand                    71.4 um
================  ===================================================  ==========

Clock tree synthesis builds one tree for the macro clock pins and another for
the flops, both from the clock input, and then balances their latency. With
the flow's arguments it clusters the macro pins in groups of up to four within
67.2 um, so each leaf buffer of the 44-macro array serves the read and write
clocks of two macros. The table gives the tree after ``make cts`` with its
hold repair turned off (``SKIP_CTS_REPAIR_TIMING=1``), so that the last column
shows how far the tree alone leaves the macro pins short. Parasitics are
estimated from placement, slews and arrivals are at the slow corner, and hold
is at the fast corner.

.. list-table:: 44-macro array, clock tree by ``clock_tree_synthesis`` arguments
   :header-rows: 1

   * - Arguments added to the flow's
     - Leaf buffers
     - Macro pins over 320 ps
     - Worst macro pin slew (ps)
     - Worst leaf input slew (ps)
     - Clock arrival at macros (ps)
     - Clock arrival at flops (ps)
     - Hold at macro pins (ps)
   * - none
     - 22
     - 16 of 88
     - 476
     - 507
     - 322 to 650
     - 433 to 468
     - -184.5
   * - ``-macro_clustering_size 2 -macro_clustering_max_diameter 5``
     - 44
     - 2 of 88
     - 457
     - 359
     - 351 to 553
     - 384 to 418
     - -115.5
   * - ``-distance_between_buffers 30``
     - 22
     - 16 of 88
     - 476
     - 566
     - 319 to 671
     - 447 to 491
     - -186.4
   * - both of the above
     - 44
     - 2 of 88
     - 465
     - 368
     - 351 to 556
     - 397 to 441
     - -110.1

One leaf per macro, as the second row gives it, puts the leaf 3 to 122 um
from its macro pins (median 35 um, against 39 um with clusters) and leaves two
macro clock pins over the slew limit instead of 16. It shortens the spread of
the macro clock and reduces the hold shortfall at the macro pins by 69 ps, but
the latest macro is still clocked 135 ps after the latest flop. Buffers every
30 um along the tree left the leaves as they were and raised the worst leaf
input slew. With the flow's arguments and the hold repair on, clock tree
synthesis repaired 1,092 endpoints with 233 buffers. After global routing,
with parasitics estimated from the global route, six macro clock pins were
over the limit (375 ps at worst), and the worst hold slack at the macro pins
was 33.9 ps at the fast corner. None of the
arguments tried removes the late macro clock, so the hold repair at the macro
pins remains necessary. The hold repair was run with the flow's arguments
only.

``syn/config.mk`` does not set these arguments (Layout settings). The 22% layout of brg_ord_tbl above ran with the same
arguments and still listed six leaf buffers with input slews of 752 to
838 ps after global routing, so the setting alone is not expected to clear
the slew violations of that unit.

Part of the routing memory comes from the power grid, not the design. The
flow's ASAP7 grid runs followpin rails on both M1 and M2 and joins each pair
with a via array along its whole length. The router keeps every cut of these
arrays as a shape of its own, and their number grows with the area of the
standard cell rows, whatever the cell count. In the 44-macro array they are
2,335,286 of the 2,749,448 fixed shapes that the router reports (V1 of its
region query). A unit whose die is set by its macros, such as brg_ord_tbl,
therefore carries far more grid shapes than a logic unit of the same cell
count, whose die is set by its cells. The grid shapes of the layouts of
brg_ord_tbl and brg_mctl_decide were not counted.

``make route`` of the 44-macro array with the flow's grid and
``DETAILED_ROUTE_END_ITERATION=1`` reached 10% of its first pass after 5.5
minutes at 3.8 GB by the router's own count, with no violation. It grew by
about 0.5 GB a minute and was stopped 7 minutes into the pass at 5.2 GB
resident, when less than 8 GB was left free on the shared machine. The
brg_ord_tbl layouts grew in the same way, with 11,126 cells against 3,241.

The same top was then laid out again from its floorplan with one change to
the grid, the M1 to M2 cuts spaced 0.54 um apart along the rails
(``add_pdn_connect`` with ``-cut_pitch``), which keeps every rail and stripe.
Placement and clock tree came out as before (the same 1,092 hold endpoints
and 233 buffers). The table gives both runs of the 44-macro array and the
earlier runs of the flop bank, whose grids were also varied. Every
run is ``make route`` with ``DETAILED_ROUTE_END_ITERATION=1`` on one
thread. Memory at 10% is the router's own count, and the flop bank runs were
stopped once they passed 0.95 GB resident.

.. list-table:: Detailed routing, first pass, by power grid
   :header-rows: 1

   * - Top and die
     - Grid
     - V1 shapes
     - 10% of the pass
     - End of the run
   * - 44-macro array, 209.6 um
     - flow's grid
     - 2,335,286
     - 5.5 min, 3.8 GB
     - stopped at 5.2 GB, 7 min into the pass, with less than 8 GB free on
       the machine
   * - 44-macro array, 209.6 um
     - M1 to M2 cuts 0.54 um apart
     - 165,785
     - 4.6 min, 2.5 GB
     - 4.1 GB at 20%, 4.7 GB at 30% and 40%, stopped 14 min into the pass
       at 4.9 GB resident, with less than 8 GB free on the machine
   * - flop bank, 50.0 um
     - flow's grid
     - 239,285
     - 13 s, 591 MB
     - passed 0.95 GB before 20%
   * - flop bank, 71.4 um
     - flow's grid
     - 497,171
     - 23 s, 710 MB
     - passed 0.95 GB before 20%
   * - flop bank, 71.4 um
     - M1 to M2 cuts 0.54 um apart
     - 35,342
     - 13 s, 501 MB
     - passed 0.95 GB after 40%
   * - flop bank, 71.4 um
     - M1 rails only, joined to M5
     - 12,212
     - 13 s, 486 MB
     - first pass finished at 944 MB, 70 violations

On the 44-macro array the spaced cuts leave 14 times fewer V1 shapes and
take a third off the router's memory at 10% of the pass. They do not stop the
growth, which went on at about 0.35 GB a minute up to 30% and then held. The
run with the flow's grid was stopped before 20%, so whether it would level
off in the same way is not known, and what makes up the rest of the memory
was not studied. The spaced cuts change the power grid, and the flow has no
IR drop check to show what that costs, so the grid is left as the flow's. No
setting of ``syn/config.mk`` found in this study avoids the growth, and
neither grid has been tried on a project unit.

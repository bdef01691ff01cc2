Synthesis and layout
====================

Bergamo-RTR is synthesized and laid out with the OpenROAD flow on the ASAP7
PDK at one clock of 575 MHz (1,739 ps). The flow reads the same RTL as
simulation, except that the two RAM wrappers are replaced by versions that
place the PDK's memory macros. The full design is synthesized and timed as a
whole. Layout takes one top at a time, a unit or, for a unit of more than
40,000 cells, the unit at reduced sizes or its sub-modules, because a layout run refuses a larger
top and the full design has about a million cells. ``make pnr`` lays out
every top of a committed list in turn. All runs use the same configuration
and constraint file. Synthesis and layout run outside CI and need the flow
installed, with ``FLOW_HOME`` pointing to its ``flow`` folder.

Files
-----

==============================  ==============================================
File                            Contents
==============================  ==============================================
``syn/config.mk``               flow configuration, selects the top by
                                ``UNIT``
``syn/constraint.sdc``          clock and port delays
``syn/syn.mk``                  the ``synth``, ``synth_cells``, ``pnr``,
                                ``pnr_top``, ``pnr_list``, ``pnr_report``,
                                ``ram_equiv``, ``dff_map_equiv`` and
                                ``gate`` targets, included by the top
                                ``Makefile``
``syn/layout_tops.txt``         the layout tops that cover the design
``syn/layout_tops.py``          coverage check of the layout tops and the
                                summary of their layouts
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
``syn/repair_hold.tcl``         hold repair with a raised buffer limit
``syn/ord_tbl_macros.tcl``      macro placement of brg_ord_tbl
``syn/macro_place_2p.tcl``      macro placement of the flit buffer size of
                                brg_ram_2p
``syn/ram/``                    synthesis RAM wrappers, macro selection
                                package and macro shells
``syn/macros/``                 simulation models of the macros
``syn/test/``                   equivalence testbenches of the RAM wrappers
                                and the flop map, and small synthesis tops
                                for library blocks
``syn/gate/``                   gate-level testbench, netlist renaming and
                                flop models for Verilator
==============================  ==============================================

Flow
----

The targets are run from the repository root and write below
``build/syn/<run>``, where the run is named by ``UNIT`` and ``PARAMS``. A
unit is read with ``rtl/brg.f``, every package in ``rtl`` and the file list of
its folder, and can therefore be run before it joins ``rtl/brg.f``. A top in
``syn/test`` is found the same way.

==================  ============================  ==============================
Variable            Default                       Use
==================  ============================  ==============================
``UNIT``            ``brg_top``                   top module, in ``rtl/*/`` or
                                                  ``syn/test/``. For ``make
                                                  pnr``, ``brg_top`` stands
                                                  for the list of layout tops.
``PARAMS``          none                          top-level parameters as name
                                                  and value pairs, for a run at
                                                  reduced size or a library
                                                  module at the size of its
                                                  instance
``NUM_CORES``       number of processors          threads of the flow, 2 on a
                                                  shared machine
``BUILD_DIR``       ``build``                     build folder
``SYNTH_TIMEOUT``   3,600 s, 7,200 s for          limit of each synthesis step
                    ``brg_top``
``PNR_TIMEOUT``     21,600 s                      limit of the layout steps
``PNR_CELL_LIMIT``  40,000                        largest top that ``make
                                                  pnr_top`` lays out
``PNR_LIST``        ``syn/layout_tops.txt``       list of layout tops
``PNR_JOBS``        1                             layout tops that ``make pnr``
                                                  runs at a time
==================  ============================  ==============================

.. code-block:: none

   make synth UNIT=brg_csr NUM_CORES=2
   make synth_cells UNIT=brg_mctl NUM_CORES=2
   make pnr_list
   make pnr NUM_CORES=2
   make pnr UNIT=brg_adapt NUM_CORES=2
   make pnr UNIT=brg_fifo PARAMS="WIDTH 152 DEPTH 8" NUM_CORES=2
   make ram_equiv

.. list-table:: Targets
   :header-rows: 1

   * - Target
     - Runs
     - Fails on
   * - ``make synth``
     - the flow's synthesis and its report, and a second timing after fanout
       repair
     - a flow failure or time-out, a missing figure or section, a line of the
       timing log that it cannot read, negative slack after repair
   * - ``make synth_cells``
     - the flow's Yosys steps with every module kept
     - a Yosys failure or time-out, module rows that do not add up to the whole
   * - ``make pnr``
     - for ``brg_top``, ``make pnr_list`` and then ``make pnr_top`` on every
       layout top of the list (Layout), and for any other top ``make
       pnr_top``
     - as ``make pnr_list``, before any layout runs, then a layout top that
       fails or is not run, a missing summary file or figure
   * - ``make pnr_top``
     - ``make synth``, the flow to its final report, and the layout report
     - a top above ``PNR_CELL_LIMIT``, an unrouted net, no net counted, a
       router DRC violation, a missing figure, a line of the timing report that
       it cannot read, negative setup or hold slack at either corner
   * - ``make pnr_list``
     - the coverage check of the list of layout tops, which it prints
     - a unit of ``brg_top`` in no line, a top without a source file, a line
       that it cannot read
   * - ``make pnr_report``
     - the layout report of a finished layout
     - as ``make pnr_top``
   * - ``make ram_equiv``
     - the RAM wrappers against the behavioral ones (RAM mapping)
     - a mismatch, too few compared reads
   * - ``make dff_map_equiv``
     - the flop map against the synthesis tool's cell models (Flop mapping)
     - a difference in the output of a flop
   * - ``make gate``
     - ``make gate_xcheck`` and ``make gate_top`` on the full-design netlist
       (Gate-level check)
     - no netlist, or either target failing

Synthesis
~~~~~~~~~

``make synth`` runs the flow's synthesis step and its post-synthesis report.
It prints the area and cell count from the Yosys statistics and the macros
used. The setup slack is taken twice, with ideal clocks and no wires. The
first figure is the flow's report. Synthesis leaves high-fanout nets
unbuffered, and a net such as a row address that fans out to dozens of
macros then takes nanoseconds. ``syn/synth_timing.tcl`` therefore repairs
slew, capacitance and fanout as the floorplan step will, and times the
netlist again. This second figure, with its start and end points, decides the
result. The flow's report and the second timing read the same netlist and run
side by side.

The paths from ``i_rst_n`` are single-cycle paths (the synchronous reset of
every flop and the direct reset terms of some outputs). The repair buffers
the reset net with every other net, and the second timing counts these paths
in the slack after repair, the table per instance and the list of failing
endpoints. Their worst slack is also given on a line of its own
(``reset slack``).

After repair, ``syn/synth_timing.tcl`` times each instance of the top. A cell
belongs to the first instance on its path, which is the first name that
starts with ``u_``, together with the generate scopes in front of it. The
instances named in ``BRG_SYN_PARTS`` are split once more into their own
instances. For each instance, the worst setup slack is taken over three
classes of paths: register to register with either end in the instance,
input port to a register in the instance, and a register in the instance to
an output port. Macros count as registers. Cells and macros are counted per
instance before repair. ``syn/synth_units.py`` turns these lines of the log
into ``synth_units.txt`` in the build folder. The log also lists each failing
endpoint with its worst path, as slack, startpoint, endpoint and the cells
between them.

A unit synthesized alone is flattened, and only its flops, the reset gates
that the flop map puts in front of them and its macros keep the name of their
instance. Every other gate is named at the top, so the table per instance of
a unit gives the logic of its sub-modules to the unit itself. Cells per
module are counted by ``make synth_cells`` instead.

Full-design synthesis
~~~~~~~~~~~~~~~~~~~~~

The full design is synthesized hierarchically (``SYNTH_HIERARCHICAL``, set
for ``brg_top`` only), because mapping it flat takes hours. Yosys keeps every
module estimated above 1,000 NAND2 equivalents (the flow's ASAP7 setting) as
a level of hierarchy, flattens smaller ones into their parents, and maps each
kept module on its own. Because the slang frontend gives each instance a
separate module, the four egress units are mapped four times. Nothing is
optimized across a kept boundary, and ABC maps each module as if its inputs
arrived at the clock edge. A path through several modules is therefore mapped
less tightly than in a flat run. OpenROAD links the netlist flat, and repair
and timing see the whole design with the paths that cross a boundary.

A unit synthesized alone has its port budgets in place of its neighbors, so
a path that crosses units is timed only in the full design.

Cells per module
~~~~~~~~~~~~~~~~

``make synth_cells`` runs the flow's Yosys steps with the flow's frontend,
carry map, flop map, ABC script and clock period, but flattens no module. It
lists the cells, flops and macros of each module of ``UNIT``, and the rows
must add up to the count of the whole. Because nothing is shared or removed
across a module boundary, the total is somewhat above that of a flat run. The
target takes no timing and writes below ``build/syn/<run>_cells``.

Layout
~~~~~~

``make pnr_top`` lays out the top that ``UNIT`` and ``PARAMS`` name, and
``make pnr`` does the same for any top other than ``brg_top``. The target
runs ``make synth`` and then the whole flow to its final report. It refuses a
top of more than ``PNR_CELL_LIMIT`` cells, as counted by its own synthesis
step. Negative slack after synthesis does not stop it,
because placement buffers and resizes the paths on which that estimate is
based. After layout, ``syn/pnr_report.tcl`` loads the routed design with its
extracted parasitics and propagated clocks, counts the signal nets with two
or more pins that carry wires, and reports the worst setup and hold slack at
each corner over all path groups. The router DRC count is the last count in
the detailed route log. ``make pnr_report`` takes the same report again from
a finished layout.

Plain ``make pnr`` lays out the full design as the tops listed in
``syn/layout_tops.txt``, which follows Layout forms. Each line gives the unit
that it covers, the top module and its parameters as name and value pairs in
the form of ``PARAMS``, or ``-`` for none. A ``#`` starts a comment.

.. code-block:: none

   brg_egress      brg_egress_buf          -
   brg_egress      brg_fifo                WIDTH 518 DEPTH 4

Before any layout runs, the target checks that every module instantiated in
``brg_top`` is the unit of at least one line and that every top has a source
file in ``rtl/*/`` or ``syn/test/``. A unit that is missing, an unknown top or
a line that cannot be read fails the target at once. ``make pnr_list`` prints
the list with this check and runs nothing.

Each top is then laid out by ``make pnr_top`` with its parameters, in its own
run folder and with its output in ``pnr_all.log`` there. A top and parameters
that several lines share are laid out once. ``PNR_JOBS`` tops run at a time,
one by default, because the detailed routing of a single top has taken more
than 16 GB (Layout results). ``NUM_CORES`` is passed to every run. A
top that fails does not stop the others.

The target ends with one table, which is also written to
``build/syn/pnr_all.txt``. It has a row for each line of the list with the
unit, top, parameters, cells, routed nets, router DRC count, setup and hold
slack at both corners and the verdict, and the cause of each failure follows
it. The figures are read from the ``synth_summary.txt`` and
``pnr_summary.txt`` of each run, and a figure that is missing is shown as
``?``. A line passes only when its run exited without an error and both files
give every figure. The target fails when any line failed or was not run.

Settings
--------

``syn/config.mk`` holds the settings, and a setting that applies to one top
is selected by ``UNIT``. The flow's defaults apply to everything that the
table does not list.

.. list-table:: Flow settings in ``syn/config.mk``
   :header-rows: 1

   * - Setting
     - Value
     - Reason
   * - ``SYNTH_HDL_FRONTEND``
     - ``slang``
     - reads the SystemVerilog of the RTL and its packages
   * - ``SYNTH_ARGS``
     - ``-noabc``
     - leaves technology mapping to the flow's ABC step, which maps
       against the clock period
   * - ``ADDER_MAP_FILE``
     - empty
     - no full-adder map, as in the flow's ASAP7 settings for macros
   * - ``SYNTH_HIERARCHICAL``
     - 1 for ``brg_top``
     - mapping the full design flat takes hours
   * - ``BRG_SYN_PARTS``
     - ``u_match``
     - the timing per instance also gives the control and the two stores of
       the matching engine
   * - ``ADDITIONAL_LEFS``, ``ADDITIONAL_LIBS``
     - the twelve macros of RAM mapping
     - the macros that the RAM wrappers can choose
   * - ``GDS_ALLOW_EMPTY``
     - ``fake.*``
     - the fake macros have no layout data
   * - ``CORNER``
     - WC
     - the flow optimizes at the slow corner
   * - ``CORNERS``
     - WC BC
     - layout is checked for setup and hold at the slow and the fast corner
   * - ``WC_LIB_FILES``, ``BC_LIB_FILES``
     - the corner's cell libraries and the macro libraries
     - the macro libraries have one corner, which is used at both
   * - ``CORE_UTILIZATION``
     - 40%, with the exceptions below
     - common setting
   * - ``DIE_AREA``, ``CORE_AREA``, ``MACRO_PLACEMENT_TCL``
     - for brg_ord_tbl and the flit buffer size of brg_ram_2p
     - die and macro placement of two macro-heavy tops (Macro placement)
   * - ``PLACE_DENSITY``
     - 0.60
     - common setting
   * - ``MACRO_PLACE_HALO``
     - 2 um on every side
     - the halo that the macro choice of the RAM wrappers counts
   * - ``HOLD_SLACK_MARGIN``
     - 30 ps
     - the parasitic estimate used during repair differs from the extraction
       after routing. A layout of brg_adapt without a margin missed hold by
       13 ps at the fast corner.
   * - ``BRG_HOLD_BUFFER_PERCENT``
     - 50
     - the hold repairs after clock tree synthesis and after global routing
       may insert buffers for up to half the instances (Hold repair)
   * - ``PRE_CTS_TCL``, ``PRE_GLOBAL_ROUTE_TCL``
     - ``syn/repair_hold.tcl``
     - passes that limit to the flow's ``repair_timing``
   * - ``DFF_MAP_FILE``
     - ``syn/brg_dff_map.v``
     - a flop with a synchronous reset gets a library gate at its D pin (Flop
       mapping)

Utilization
~~~~~~~~~~~

Two tops are laid out at a lower core utilization than 40%, because the die
of a top with many pins must have a perimeter that holds them.

======================  ===========  ==========================================
Top                     Utilization  Reason
======================  ===========  ==========================================
brg_mctl_purge          12%          3,260 ports need a die perimeter of about
                                     313 um, and 40% gives 181 um
brg_host_tx_engine      15%          1,207 ports for 1,296 cells, which did not
                                     fit at 40% (a perimeter of 85 um) or at
                                     20%
======================  ===========  ==========================================

Macro placement
~~~~~~~~~~~~~~~

The core utilization counts the macro area, so a top whose area is mostly
macros gets a die several times its macro area that is mostly empty, and the
memory of detailed routing grows with the die (Detailed routing memory of
macro arrays). Two tops therefore have a die of a given size and their macros
placed by a script of their own (``MACRO_PLACEMENT_TCL``), and the flow's
macro placer finds every macro fixed and skips. The pins of
fakeregfile_128x64 are all on one long side, on M4, and the macro blocks M1
to M4, so both scripts turn the pin sides of two macros toward each other
across a channel of cell rows that holds their drivers.

======================================  ==============  ========================
Top                                     Die (um)        Script
======================================  ==============  ========================
brg_ord_tbl                             172.854 by      ``syn/ord_tbl_macros.tcl``
                                        155.52
brg_ram_2p, ``DEPTH 256 WIDTH 512``     133 by 91.8     ``syn/macro_place_2p.tcl``
======================================  ==============  ========================

brg_ord_tbl stands its 44 macros in columns of four, the tables and flag
banks in groups of one or two columns, each pair sharing one channel, with
the rows above and below the columns joining the channels. Its earlier die
of 215 by 215 um at 30% utilization ran out of memory in detailed routing,
and at 40% detailed placement found no site among the macros for a repair
buffer (DPL-0036). The flit buffer size of brg_ram_2p places the two macros
of each column face to face across a 10 um channel, in two tiers of four
pairs with 10 um between them (``BRG_MACRO_CHANNEL``, ``BRG_MACRO_TIER_GAP``).
Placed by the flow at 40%, its read mux gathered in one gap that most macros
reached only across other macros, and global routing ended with an overflow
of 178, mostly on M4 and M6. The setting is selected by the unit and the
parameters written as ``DEPTH 256 WIDTH 512``, so other sizes keep the
defaults.

Hold repair
~~~~~~~~~~~

OpenROAD's ``repair_timing`` stops once it has inserted buffers for a fifth
of the instances, and the flow does not pass its ``-max_buffer_percent``
option. ``syn/repair_hold.tcl`` is sourced at the start of clock tree
synthesis and of global routing and wraps ``repair_timing`` to add the option
with ``BRG_HOLD_BUFFER_PERCENT``, and the log of each step names the limit. A
flop loaded from an input with no logic between sees only the 20 ps of
minimum input delay and its wire, so it can need a buffer or more to reach
the 30 ps margin. brg_ingress_parse has 533 such endpoints and reached the
default limit. The setting changes only how many buffers the repair may
place, and a repair that reaches the raised limit stops the layout.

Clock tree and power grid
~~~~~~~~~~~~~~~~~~~~~~~~~

Clock tree synthesis runs with the flow's arguments, which serve the macro
clock pins in clusters of up to four within 67.2 um from one leaf buffer.
Clustering them two at a time within 5 um gives each 1R1W macro a leaf of its
own. On a test top of 44 fakeregfile_128x64 written from one set of registers,
with nearly the former 215 um die of brg_ord_tbl, laid out with the flow's
``make cts`` and ``make route`` on one thread and not kept in the repository,
that cut the hold shortfall at the macro pins by 69 ps, but the latest macro
was still clocked 135 ps after the latest flop, and the only layout of a
project unit with it did not finish. ``syn/config.mk`` therefore leaves the
arguments as the flow's, and the hold repair at the macro pins remains
necessary. In the macro columns of brg_ord_tbl the flow's tree has a setup
skew of 70.49 ps after routing at the slow corner, where the former die had
420 ps after global routing.

The power grid is the flow's. Its M1 and M2 followpin rails are joined by via
arrays along their whole length, and the detailed router keeps each cut as a
separate shape, and their number grows with the area of the cell rows. On
the 44-macro test top they were 2.3 million of the 2.7 million fixed shapes.
Spacing the cuts 0.54 um apart took a third off the router's memory at 10%
of its first pass without stopping its growth, and the flow has no IR drop
check to show what a sparser grid costs.

Signal routing uses the flow's layers, M2 to M7.

Constraints
-----------

``i_clk`` is the only clock. The other inputs and all outputs are timed with
separate minimum and maximum delays. The neighbors of the block are
registered on the same clock, so the maximum delays give them a fifth of the
period, and the minimum delays stand for their clock-to-output time and their
hold time. No input is given a driving cell, and the constraints hold no
timing exception.

==============================  ========
Constraint                      Value
==============================  ========
clock period                    1,739 ps
input delay, maximum            348 ps
input delay, minimum            20 ps
output delay, maximum           348 ps
output delay, minimum           -20 ps
==============================  ========

The neighbors also sit on the block's clock tree, so their flops are clocked
as late as the block's own at every corner. The port delays are therefore
given with ``-reference_pin`` against the clock pin of one flop of the block,
the first in the order of names. Once the clock is propagated, each corner
times the ports from the arrival of its tree at that pin. The slow corner
thus sees the slow tree and the fast corner the fast one. Before clock tree
synthesis the clock is ideal and reaches that pin with the other flops, so
the port paths are timed as if the tree had no delay. A port path therefore
sees the skew between its own flop and the reference flop, which stands for
the skew between the block's flop and the neighbor's, and no figure in the
constraints depends on the layout. A virtual port clock with a fixed latency
cannot follow the tree at both corners. With 250 ps at both, it made the
output hold checks of brg_csr at the fast corner 64 ps more pessimistic than
neighbors on the same tree, and that layout missed hold by 20 ps.

A top without a flop has no pin to take the port clock from, and the
constraints stop with an error.

RAM mapping
-----------

Every table over 4,096 bits sits behind ``brg_ram_1p`` (one port) or
``brg_ram_2p`` (one read and one write port). For synthesis the file list
takes ``syn/ram/brg_ram_1p.sv`` and ``syn/ram/brg_ram_2p.sv`` instead of the
behavioral wrappers in ``rtl/lib``. They have the same module names,
parameters and ports. An array of 4,096 bits or fewer stays in flops, written
exactly as in the behavioral wrapper. A larger array is tiled onto macros.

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
smallest total outline, counted with the 2 um placement halo on every side,
so that a few large macros win over many small ones of the same capacity. The
macro outlines in the package are copied from the PDK's LEF files. The upper
address bits select the row. Write data is split across the columns, and the
unused bits of the last column are written as zero and never read.

The columns of one row share its enables, and only the addressed row is
enabled. The row of the last read is kept in a register, and the read data is
selected from that row's macros after the clock edge. Read data therefore
arrives one cycle after the read, as in the behavioral wrapper, with the
macro delay (about 220 ps) and the row mux ahead of the first flop. The
``fakeregfile`` write masks are tied high, so each write is a whole word.

The wrappers rely on the following macro behavior, which the models in
``syn/macros`` implement and the PDK's fake macros do not specify:

* Read data is held until the next read. A write, or a cycle without an
  enable, leaves it unchanged.
* On the 1R1W macros, a read of the address written on the same edge returns
  the old data.
* A set write mask bit enables the write of its data bit.

These behaviors match the behavioral wrappers, so a design that works on
those works on the macros. An unknown enable or address on a macro model
corrupts its read data, and an unknown write corrupts the whole array. A
gate-level simulation from an unknown state therefore does not hide a write
from an unknown address.

``make ram_equiv`` builds ``syn/test/brg_ram_equiv_tb.sv`` with Verilator.
It drives the synthesis wrapper on the macro models and the behavioral
wrapper (renamed in the build folder) with the same random reads and writes,
and compares their read data in each cycle once a written address has been
read. About a quarter of the accesses go to a few hot addresses, including
the first and last. On the 1R1W wrapper one read address in sixteen is the
write address of the same cycle. A pair fails on any mismatch, on fewer than
2,000 compared reads in 20,000 cycles, or, for ``brg_ram_2p``, if no read met
a write to its address. ``SYN_EQUIV_SEED`` sets the seed (1 by default).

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

Flop mapping
------------

ASAP7 has no flop with a synchronous reset. The flow's stock mapping turns a
reset into logic in front of a plain flop and lets technology mapping merge
it into the data cone, where it can end up taking the reset value through the
flop's own output. Such a flop resets in hardware, but in a gate-level
simulation that starts unknown it stays unknown through reset. With the stock
mapping the X check failed in this way, on bit 4 of ``ram_count_r`` in the
match request queue of each ingress port, which made ``o_cmd_tready`` and
``o_evt_tvalid`` unknown once the matching engine started.

``syn/brg_dff_map.v`` therefore maps every flop whose synchronous set or
reset acts whatever its enable to a library gate (AND2, OR2, NAND2 or NOR2)
in front of the D pin, with the reset on one input. Technology mapping does
not restructure library cells, so with the reset asserted the gate drives the
reset value whatever the data logic gives. The gate adds one cell to the data
path of each such flop. A set or reset that acts only while the flop is
enabled stays generic logic, as in the stock flow. Because the RTL writes its
reset ahead of the enable, the synthesis tool infers that form only from clear
terms of the data path, such as zeros shifted into a register. A library gate
on those as well cost 18 percent more cells and 97 ps of slack in
``make synth UNIT=brg_ingress``, against 1 percent more cells and 36 ps with
the map as it is.

``make dff_map_equiv`` runs each of the 21 flop types of the map beside the
synthesis tool's own model of the same cell in Icarus, on the PDK's cell
models, for 4,000 cycles of random data, enable and reset, and fails on any
difference in the flop's output.

Registered macro ports
----------------------

Synthesis times a macro pin as if it sat next to its driver, but after
placement the macros of one table spread over the die, and the wires to them
can take half the cycle. The address, write data and enables of every macro
must therefore come from a flop or from one small multiplexer of flops. No
adder, compare or RAM read data may sit in front of a write port, or in front
of an address or enable that fans out to more than a few macros.

Where the logic that forms a write would break the rule, the write is made
one cycle later from a write stage register. A read of the same row in that
cycle takes the registered word, so that every read returns what it would
have returned without the stage.

.. list-table:: Tables written from registers
   :header-rows: 1

   * - Unit
     - Tables
     - Macros
   * - brg_match
     - the seven bin tables and the age list heads of the stores, the post
       sequence table (written with an increment registered beside the
       stage 2 sequence) and the count table of brg_mctl_ctx
     - 7 x 16, 2, 1 and 2
   * - brg_ingress
     - the two flit RAM copies, the ack record queue and the match request
       queue of each port
     - 32, 6 and 4
   * - brg_csr
     - both copies of each counter RAM, from the sum register of stage 3
     - 24
   * - brg_host_tx
     - the flit buffer and the descriptor RAM of each stream
     - 2 x 16 and 2 x 4
   * - brg_egress
     - the flit RAM of each port
     - 16
   * - brg_e2e
     - the record and scan tables, both copies of the freed-generation table
       and the recycled queue
     - 32, 32, 2 x 2 and 32
   * - brg_ord_tbl
     - every table and flag bank, from stage 2
     - 44

The ports in the table below break the rule, each for the reason given. The
Timing section of each unit document describes them, and that of the
matching engine document lists every store macro with its drivers.

.. list-table:: Macro ports with logic in front of them
   :header-rows: 1

   * - Unit
     - Port
     - Macros
     - Logic in front
     - Reason
   * - brg_match
     - writes of the next and prev arrays of the stores
     - 4 posted next, 32 unexpected prev and next
     - the head and tail compares of an unlink and the zero test of the bin
       length, in the write logic of brg_mctl
     - the entry arrays are single-port macros used in every cycle of the
       matching frame, and a write stage would need a fifth slot, which
       lowers the rate below one decision per four cycles
   * - brg_match
     - walk reads of the key, next and prev arrays
     - 6 per posted bank, 44 in the unexpected store
     - the pointer that the previous read returned, and for a walk start the
       zero test of the length read from the bin table
     - a register would take two cycles per entry, so every walk of a chain
       of two would stretch its frame
   * - brg_match
     - reads of the bin tables and the age list heads
     - 64 posted, 50 unexpected and age list heads
     - in slot 0 the select of the issue arbitration and the room test of the
       event queue, and for the purge the lock compares against both
       operation stages and the zero test of the lengths just read
     - the decision costs no cycle from the offer, and the purge takes its
       lock in the slot of its read
   * - brg_ingress
     - reads of the flit RAM
     - 16 per copy
     - a two-way select of queue head registers by ``i_ej_rd_req`` and
       ``i_ej_rd_vc``
     - a register would add a cycle to each read
   * - brg_egress
     - reads of the flit RAM
     - 16
     - the flit selection, with ``i_cr_due``, the output queue count and the
       credit tests
     - the head flit latency stays at 4 cycles
   * - brg_host_tx
     - reads of the descriptor RAM
     - 4 per stream
     - the fetch arbiter and the fetch address select
     - a registered fetch would refill a class more slowly than two-flit
       packets of one class need
   * - brg_e2e
     - scanner reads of the record table and of the scan copy of the
       freed-generation table
     - 34
     - the add of the stage 1 valid bit to the candidate count and its
       compare with the queue depth
     - the scanner waits only while its queue could overflow
   * - every ``brg_fifo_ram``, and the match request queue of brg_ingress
     - enables
     - 16 per posted bank and 64 in the free lists of the stores, 32 in the
       recycled queue of brg_e2e, 4 in the match request queue of each
       ingress port
     - the count compares, the output stage arithmetic and the push and pop
       of the cycle, and in the match request queue its counts and
       ``i_mreq_ready``
     - the queue decides in the cycle of each push whether the entry goes to
       its output stage or to the RAM, so that a pop in every cycle sees no
       bubble

Gate-level check
----------------

``make gate`` simulates the netlist of the full design that ``make synth``
left in its build folder, ``results/asap7/brg_top/base/1_2_yosys.v`` below
``build/syn/brg_top``, and fails at once if there is none. It runs ``make
gate_xcheck`` and ``make gate_top``, which can also be run alone, and passes
only if both pass. Both read the PDK's cell models where the flow installs
them, and the macro models in ``syn/macros``, which read an unwritten word as
unknown. The pin names and widths of the models match the macros' Liberty and
LEF files.

``make gate_xcheck`` builds ``syn/gate/brg_gate_xcheck_tb.sv`` with the
netlist in Icarus, where every flop and macro word starts unknown. The
testbench holds ``i_rst_n`` low for 64 cycles with every input idle (valids
low, readies high, every link up), releases it and runs
``GATE_XCHECK_CYCLES`` idle cycles, 6,000 by default. It fails on any unknown
bit of a control output in the last 16 cycles of reset or in any cycle after
it, and names the output. It also fails if no control output is unknown
before the first clock edge, since the simulation would then not have started
from an unknown state. The init sweep after reset takes up to 5,000 cycles,
so the check also covers the outputs once it has ended. The build fails on a
port whose width differs from the testbench. The control outputs are
``o_inj_tready``, ``o_inj_room``, ``o_ej_tvalid``, ``o_cmd_tready``,
``o_evt_tvalid``, ``o_irq``, ``o_tx_valid`` and the AXI4-Lite ``awready``,
``wready``, ``bvalid``, ``arready`` and ``rvalid``. Icarus needs about 11 kB
per cell to build and 3.5 kB per cell to run, which came to 13.6 GB of
memory for the full design.

``make gate_top`` runs one test of the top-level testbench, ``GATE_TEST``
with seed ``GATE_SEED`` (``smoke`` and 1 by default), with instance
``u_top_a`` taken from the netlist and ``u_top_b`` from the RTL, so that the
netlist works against an RTL peer and the scoreboard. The cover bind files are
left out. The netlist's modules are renamed with the prefix ``gate_`` in the
build folder, so that the two tops can share one simulation. Verilator cannot
read the PDK's flop tables, so the flops are the flow's plain models and
``syn/gate/brg_gate_flops.v``, and they start at random values, not unknown.
A single Verilator run of the whole netlist takes more than 7.7 GB while it
is still reading it. Each module of the netlist therefore goes to a file of
its own, each unit below the top of ``GATE_BLOCK_CELLS`` cells or more
(10,000) is verilated alone into a library, two at a time
(``GATE_BLOCK_JOBS``), and the testbench build links the libraries and reads
the rest of the netlist. The C++ is compiled at ``-O0``, because the build
takes far longer than the test.

Each build and run has a time limit (``GATE_BUILD_TIMEOUT``, 7,200 s, and
``GATE_XCHECK_TIMEOUT`` and ``GATE_TEST_TIMEOUT``, 3,600 s each), and a run
passes only with a ``TEST PASSED`` line and no failure in its log.

Layout forms
------------

``syn/layout_tops.txt`` lists the layout tops of plain ``make pnr``.
brg_adapt, brg_csr, brg_e2e and brg_ord_tbl are below the cell limit and are
laid out whole at full size. brg_egress, brg_eject and brg_ingress are laid
out whole at reduced sizes (Reduced sizes), which covers the logic of their
own modules as well. brg_match is laid out as its three parts at reduced
sizes, and brg_host_tx as its sub-modules at full size, because its four port
write merges alone hold about 116,000 cells and no size parameter reaches
them. Each top uses the common configuration and constraints, so the port
delays of a sub-module stand for its neighbors inside the unit, and a path
between two sub-modules is timed only in synthesis.

``UNIT`` names a module that has a file to itself. A library module
(``brg_free_list``, ``brg_ram_2p``) is laid out with ``PARAMS`` set to the
size of its instance, and a module with several instances of the same size is
laid out once. The two instances of ``brg_host_tx_front`` differ only in the
constant ``SOURCE``, and a layout with the default stands for both.

.. list-table:: Layout tops of ``syn/layout_tops.txt``, with cells from ``make synth UNIT=<top> PARAMS="..."``
   :header-rows: 1

   * - Unit
     - Form
     - Layout top and parameters
     - Cells
     - Macros
   * - brg_adapt
     - whole
     - brg_adapt
     - 4,000
     - none
   * - brg_csr
     - whole
     - brg_csr
     - 38,536
     - 24
   * - brg_e2e
     - whole
     - brg_e2e
     - 33,612
     - 100
   * - brg_ord_tbl
     - whole
     - brg_ord_tbl
     - 11,126
     - 44
   * - brg_egress
     - whole, reduced
     - brg_egress, ``BUF_FLITS 32 RSP_RESERVE 8``
     - 31,725
     - 12
   * - brg_eject
     - whole, reduced
     - brg_eject, ``RESULT_IDX_W 7 PF_DEPTH 1``
     - 32,555
     - 8
   * - brg_ingress
     - whole, reduced
     - brg_ingress, ``BUF_FLITS 50 VC_RESERVE 4``
     - 33,527
     - 21
   * - brg_host_tx
     - sub-modules
     - brg_host_tx_front, brg_free_list ``DEPTH 256``, brg_ram_2p ``DEPTH 256
       WIDTH 512``, brg_host_tx_queue, brg_host_tx_engine,
       brg_host_tx_dispatch, brg_host_tx_events, brg_host_tx_merge
     - 11,811, 11,793, 1,163, 26,443, 1,324, 33,149, 3,020 and 29,063
     - 16 in brg_ram_2p, 4 in brg_host_tx_queue
   * - brg_match
     - parts, reduced
     - brg_mctl, ``NUM_CTX 16 POSTED_ENTRIES 128 UNEXP_ENTRIES 512
       MATCH_BINS 256``; brg_mpost, ``POSTED_ENTRIES 128 MATCH_BINS 256``;
       brg_munexp, ``NUM_CTX 16 UNEXP_ENTRIES 512 MATCH_BINS 256``
     - 28,138, 18,782 and 7,866
     - none, 32 and 34

The list does not cover brg_host_tx completely. Its own module keeps the
link to the next flit of each flit buffer in flops (2 by 256 by 8 bits), the
decode of the engines' port onto the four port write merges and the accept
gate of the front ends, about 24,700 cells in ``make synth_cells
UNIT=brg_host_tx NUM_CORES=1`` on earlier RTL, and no layout top holds them.

brg_mctl_write, the combinational select of the store write ports, has no
flop from which the constraints can take the port clock, so it is laid out
only within brg_mctl.

Results
-------

Each figure below was measured by the target named with it, on the current
RTL unless its row says otherwise. Synthesis slack is the worst setup slack at
the slow corner against the 1,739 ps period, after fanout repair, with ideal
clocks and no wires. The machines were shared with other jobs, so run times
and memory are only a guide.

Full design
~~~~~~~~~~~

.. list-table:: ``make synth NUM_CORES=4`` on the full design
   :header-rows: 1

   * - Figure
     - Value
   * - worst setup slack after fanout repair, reset paths included
     - +13.14 ps
   * - worst setup slack before repair
     - -88.67 ps
   * - failing endpoints
     - none
   * - worst path
     - ``i_rst_n`` to the room register of the egress buffer of port 0
   * - worst register-to-register path
     - +80.60 ps, the remaining-flit count of the stream 0 injection engine
       to the head descriptor register of a class queue of stream 1
   * - cells
     - 1,200,144
   * - area
     - 579,775 um2
   * - macros
     - 769 (68 fakeram7_2048x39, 1 fakeram7_256x32, 700 fakeregfile_128x64)
   * - run time and memory
     - about 45 minutes of Yosys on one core beside other jobs, then the
       flow's report and the timing after repair side by side

The worst register-to-register slack per instance was:

================================  ==========  ======  =====================
Instance                          Cells       Macros  Slack (ps)
================================  ==========  ======  =====================
``u_host_tx``                     285,333     40      81
``u_match``                       104,049     313     278
``u_match/u_mctl``                72,672      3       278
``u_match/u_mpost``               19,322      152     331
``u_match/u_munexp``              12,055      158     539
``u_eject``                       86,427      16      311
``g_port[0..3].u_ingress``        102,033 to  42      87 to 152
                                  102,466
``g_port[0..3].u_egress``         53,616 to   16      87 to 152
                                  53,828
``u_e2e``                         44,621      100     194
``u_csr``                         39,784      24      181
``u_ord_tbl``                     11,494      44      616
``u_adapt``                       4,069       0       634
================================  ==========  ======  =====================

The four port write merges of ``u_host_tx`` hold about 116,000 of its cells
(29,063 each in ``make synth UNIT=brg_host_tx_merge``). The paths with the
least slack of the egress instances end at the room registers of their
buffers, from ``i_rst_n`` and from the credit return count of the ingress
link.

The worst path of ``u_csr`` runs from its run flag to the room register of an
egress buffer, and that of ``u_eject`` from the arrival-wait flag of an
ejection engine into the read bypass of an ingress buffer. The worst path of ``u_match`` runs from the
context update register of brg_mctl_ctx into the event queue of brg_mctl.

Units and sub-modules
~~~~~~~~~~~~~~~~~~~~~

The rows of brg_adapt and brg_syn_fifo_ram were measured with the stock flop
mapping, on RTL that has not changed since. The row of brg_match is from the
RTL before the registered sequence increment of brg_mctl. The rows of
brg_mctl_issue, brg_mctl_decide and brg_mctl_purge are from RTL of those
modules that has not changed since. The row of brg_eject_engine is from the
synthesis step of ``make pnr UNIT=brg_eject_engine NUM_CORES=2``.

.. list-table:: ``make synth UNIT=<top>``
   :header-rows: 1

   * - Top
     - Cells
     - Area (um2)
     - Macros
     - Slack (ps)
     - Worst path after repair
   * - brg_adapt
     - 4,000
     - 526
     - none
     - 728
     - ``i_req_vc[0]`` to ``sel_ptr_r[1]``
   * - brg_csr
     - 38,536
     - 11,663
     - 24
     - 466
     - ``i_evt_valid[0]`` to ``err_last_r[124]``
   * - brg_e2e
     - 33,612
     - 31,618
     - 100
     - 386
     - ``aprev_id_r`` through the scanner's compare to the data of the
       candidate queue
   * - brg_egress
     - 53,840
     - not recorded
     - 16
     - 262
     - ``i_cr_due`` to the room register of the buffer
   * - brg_eject
     - 81,790
     - 16,010
     - 16
     - 421
     - ``i_q_head_app`` to ``o_rd_vc``
   * - brg_host_tx
     - 144,662
     - 30,559
     - 40
     - 272
     - a response pool counter of the front end to ``o_inj_room``
   * - brg_ingress
     - 103,533
     - not recorded
     - 42
     - 582
     - ``i_ej_rd_req`` to a queue head register of the buffer
   * - brg_match
     - 133,996
     - not recorded
     - 311
     - 355
     - ``i_run`` through the bin row of the issue decision to the bypass
       register of a posted bin table
   * - brg_ord_tbl
     - 11,126
     - 13,375
     - 44
     - 719
     - ``u_flags.w1_flow_r[8]`` to ``u_flags.w2_data_r[129]``
   * - brg_egress_buf
     - 30,424
     - 8,335
     - 16
     - 341
     - ``i_pop_vc`` to the room register
   * - brg_eject_engine
     - 31,812
     - not recorded
     - none
     - 520
     - not recorded
   * - brg_host_tx_front
     - 11,536
     - not recorded
     - none
     - 340
     - the response pool counter to ``o_room``
   * - brg_host_tx_engine
     - 1,324
     - 151
     - none
     - 809
     - ``i_cur_count`` to ``o_go``
   * - brg_ingress_mreq
     - 1,892
     - 1,347
     - 4
     - 988
     - ``i_mreq_ready`` through the read enable to the row register of the
       RAM's read side
   * - brg_mctl
     - 66,936
     - 9,659
     - 3
     - 475
     - the update register of the count table to the purge state
   * - brg_mctl_ctx
     - 31,771
     - not recorded
     - 3
     - 309
     - the scanner's context register to ``o_done_valid``
   * - brg_mctl_decide
     - 7,316
     - not recorded
     - none
     - 627
     - not recorded
   * - brg_mctl_issue
     - 16,505
     - not recorded
     - none
     - 758
     - not recorded
   * - brg_mctl_purge
     - 6,494
     - not recorded
     - none
     - 688
     - not recorded
   * - brg_mpost
     - 19,392
     - not recorded
     - 152
     - 359
     - ``i_walk_start`` and ``i_walk_list`` to ``o_walk_more``
   * - brg_munexp
     - 12,507
     - not recorded
     - 158
     - 448
     - ``i_walk_start`` and ``i_walk_list`` to ``o_walk_more``
   * - brg_syn_fifo_ram
     - 8,944
     - 5,481
     - 16
     - 752
     - ``i_pop_ready`` to the row select of ``u_fifo.u_ram``

``brg_syn_fifo_ram`` is a 256 by 512
``brg_fifo_ram`` and ``brg_syn_hdr_crc`` is ``hdr_crc`` of ``brg_pkg``
between two registers. Both tops are in ``syn/test``. The worst path between
registers has 814 ps in brg_ingress and 461 ps in brg_egress. In brg_mpost
and brg_munexp it is a walk start, from a bin macro to the address of the key
macros (651 ps and 496 ps). In brg_mctl_ctx the worst path from the count
macros runs through the scanner's compare into the context state (+566 ps).
A worst path that starts at an input or ends at an output takes the 348 ps
port budget at that end, and the worst path of brg_eject, from an input to an
output, takes both.

Reduced sizes
~~~~~~~~~~~~~

A unit above 40,000 cells may be laid out at reduced sizes, with every table,
queue and buffer at a quarter of its depth or less and every data path at full
width. A table of 4,096 bits or fewer is built from flops by the RAM
wrappers, so the sizes below are the smallest that keep the large tables in
macros. brg_eject takes the index width of its result tables as the parameter
``RESULT_IDX_W`` (by default the ticket width) for this, and 7 bits gives
tables of 4,480 bits. The match request queue of brg_ingress has 82 bits per
flit, so 50 flits is the smallest buffer that keeps it in macros. No reduced
context count keeps the count and sequence tables of brg_mctl in macros. A
reduced configuration cannot carry a 65-flit packet where its buffer is
smaller (egress requests get 24 flits at 32 and 8, and the ingress buffer
holds 50 flits), and brg_host_tx cannot go below 128 flits, because its
response reserve and slot width are constants of its package.

The figures are those of ``make synth UNIT=<unit> PARAMS="..."
NUM_CORES=1``, the count that ``make pnr_top`` checks. Each configuration
passed slang with ``-Werror``. Verilator's lint of a unit top against the
full file list reports the same unused package parameters with and without
the parameters, and reports nothing else. None of them was simulated.

.. list-table:: Reduced sizes
   :header-rows: 1

   * - Unit
     - Sizes (``PARAMS``)
     - Cells
     - Flops
     - Macros
     - Slack (ps)
   * - brg_egress
     - ``BUF_FLITS 32 RSP_RESERVE 8``
     - 31,725
     - 5,720
     - 12 fakeregfile_32x46
     - +263.40
   * - brg_ingress
     - ``BUF_FLITS 50 VC_RESERVE 4``
     - 33,527
     - 5,353
     - 21 fakeregfile_64x64
     - +714.26
   * - brg_eject
     - ``RESULT_IDX_W 7 PF_DEPTH 1``
     - 32,555
     - 6,364
     - 8 fakeregfile_128x64
     - +408.94
   * - brg_mctl
     - ``NUM_CTX 16 POSTED_ENTRIES 128 UNEXP_ENTRIES 512 MATCH_BINS 256``
     - 28,138
     - 4,786
     - none
     - +561.93
   * - brg_mpost
     - ``POSTED_ENTRIES 128 MATCH_BINS 256``
     - 18,782
     - 2,678
     - 24 fakeram7_64x28, 8 fakeregfile_128x64
     - +295.22
   * - brg_munexp
     - ``NUM_CTX 16 UNEXP_ENTRIES 512 MATCH_BINS 256``
     - 7,866
     - 1,142
     - 8 fakeram7_128x64, 16 fakeram7_256x32, 10 fakeregfile_128x64
     - +580.09

Other sizes measured the same way: brg_egress ``BUF_FLITS 16 RSP_RESERVE 4``
29,888 cells and ``BUF_FLITS 48 RSP_RESERVE 16`` 33,836, brg_ingress
``BUF_FLITS 64 VC_RESERVE 4`` 37,234 and ``BUF_FLITS 32 VC_RESERVE 4`` 42,573
(its match request queue in flops), brg_eject ``PF_DEPTH 1`` 41,102, and
brg_mctl at 32 and 64 contexts 34,553 and 47,601. At full size brg_mpost has
152 macros and brg_munexp 158.

Cells of the matching control
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make synth_cells UNIT=brg_mctl NUM_CORES=2`` counts brg_mctl by module.

=====================  ========  =======  ====================================
Module                 Cells     Flops    Contents
=====================  ========  =======  ====================================
brg_mctl itself        5,509     1,121    stage registers, port selects
brg_mctl_ctx           32,556    4,509    delivery counts, state and purge
                                          kind, count table control, scanner
brg_ram_2p (counts)    68        1        read enable and the select of two
                                          macros
brg_mctl_issue         16,498    1,096    six decodes of context state, bin
                                          folds, lock compares
brg_rr_arb             55        5        arbiter of the heads
brg_mctl_purge         6,280     544      purge sequence, lock compares
brg_mctl_decide        3,801     602      outcome, results, events, counter
                                          lane
brg_fifo (events)      5,055     1,034    8 events of 128 bits
brg_mctl_write         2,084     0        store write selects
macros                 3         0
whole unit             71,909    8,912
=====================  ========  =======  ====================================

The whole is 4,973 cells above the flat ``make synth UNIT=brg_mctl``, because
nothing is shared across a module boundary. brg_mctl itself holds no table.
Its flops are the stage registers of the frame (the issued record, the bin
words of both stores and the post sequence in stage 1, and their copies in
stage 2), each loaded once per frame through an enable multiplexer. The rest
of its cells are the selects between the purge and the operation at the store
ports. The flat run names only flops, their reset gates and macros by
instance, so its table per instance gives 8,916 cells to ``u_ctx`` (4,510
flops, 4,403 gates of the flop map and the three macros), 1,336 to
``u_decide``, 1,126 to ``u_issue``, 562 to ``u_purge`` and 54,996, mostly the
gates of brg_mctl_ctx and brg_mctl_issue, to brg_mctl itself.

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

The delivery count holds 3,072 flops, and each context has its own 12-bit add
of the deliveries of both streams, with the decode of the two delivery
contexts and the scanner's 256-way select. The selects of brg_mctl_issue read
4 bits of state and purge kind for each queue head and for the restart
register in every cycle. The tables that stay in flops cannot be held by a
RAM of one read and one write per cycle.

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
delivery count would give each stream one add per cycle, but the scanner
would still need a second read of both halves. Each table is also at or
under the 4,096 bits at which the RAM wrappers begin to use macros, so
``brg_ram_2p`` would hold it in flops as well, and the event queue has fewer
rows than any macro.

The brg_match total of ``make synth_cells`` (Layout forms) is below the
133,996 cells of ``make synth UNIT=brg_match``, which was run on earlier RTL,
and the difference was not traced. brg_mctl takes 71,053 cells of it, close
to the 71,909 of ``make synth_cells UNIT=brg_mctl``.

Equivalence tests
~~~~~~~~~~~~~~~~~

========================================  ====================================
Target                                    Result
========================================  ====================================
``make ram_equiv``                        passed, each of the 14 wrappers
                                          with at least 6,237 reads compared
                                          and no mismatch
``make ram_equiv SYN_EQUIV_SEED=7``       passed, each of the 14 wrappers
                                          with at least 6,084 reads compared
                                          and no mismatch
``make dff_map_equiv``                    passed, 21 flop types, 83,895
                                          compares and no error
========================================  ====================================

Gate-level results
~~~~~~~~~~~~~~~~~~

The netlist is that of the full design (Full design). ``make gate_xcheck``
and ``make gate_top`` were run side by side on it, each on its own, in place
of ``make gate``, which runs them one after the other, so ``make gate`` as a
whole was not run on this netlist. Both passed.

.. list-table:: Gate-level check on the full-design netlist
   :header-rows: 1

   * - Target and test
     - Build
     - Run
     - Result
   * - ``make gate_top``, ``smoke`` seed 1
     - 16 libraries in 1,265 s, two at a time, at most 5.3 GB each, then the
       testbench in 110 s and 1.1 GB
     - 58 s, 81 MB
     - passed
   * - ``make gate_top GATE_TEST=data_random``, seed 1
     - testbench again, the libraries reused
     - 118 s, 83 MB
     - passed, 600 packets in both directions delivered and acked
   * - ``make gate_xcheck`` (6,000 idle cycles)
     - 243 s, 13.6 GB
     - 1,520 s, 4.3 GB
     - passed, 23 control output bits unknown before the first edge and none
       in the last 16 cycles of reset or after it

Layout results
~~~~~~~~~~~~~~

Each layout below was run alone with the target in its row, with the flop
map, the constraints and the settings described above. Slack is the worst
over all path groups, in ps, from the routed design with extracted
parasitics. Cells and macros are those of the synthesis step of the same run.
Plain ``make pnr`` has not been run from start to end, and each of its tops
that passes here was run with the single-top target that it calls.

.. list-table:: ``make pnr UNIT=<top>``, layouts that pass
   :header-rows: 1

   * - Top
     - Sizes
     - Cells
     - Macros
     - Routed nets
     - Router DRC
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - Target
   * - brg_adapt
     - full
     - 4,000
     - none
     - 4,260 of 4,260
     - 0
     - 505.79
     - 37.27
     - 991.83
     - 33.75
     - ``make pnr UNIT=brg_adapt NUM_CORES=2``
   * - brg_csr
     - full
     - 39,021
     - 24
     - 46,026 of 46,026
     - 0
     - 6.40
     - 52.02
     - 670.65
     - 28.15
     - ``make pnr UNIT=brg_csr NUM_CORES=3``
   * - brg_ord_tbl
     - full
     - 11,126
     - 44
     - 18,284 of 18,284
     - 0
     - 295.73
     - 37.86
     - 1,051.13
     - 29.84
     - ``make pnr UNIT=brg_ord_tbl NUM_CORES=2``
   * - brg_host_tx_queue
     - full
     - 26,443
     - 4
     - 26,727 of 26,727
     - 0
     - 34.21
     - 70.68
     - 734.52
     - 39.29
     - ``make pnr UNIT=brg_host_tx_queue NUM_CORES=2``
   * - brg_free_list
     - ``DEPTH 256``
     - 11,793
     - none
     - 11,074 of 11,074
     - 0
     - 533.53
     - 64.56
     - 983.03
     - 40.34
     - ``make pnr UNIT=brg_free_list PARAMS="DEPTH 256" NUM_CORES=2``
   * - brg_ram_2p
     - ``DEPTH 256 WIDTH 512``
     - 1,163
     - 16
     - 6,419 of 6,419
     - 0
     - 766.03
     - 80.79
     - 1,085.75
     - 25.12
     - ``make pnr UNIT=brg_ram_2p PARAMS="DEPTH 256 WIDTH 512" NUM_CORES=1``
   * - brg_host_tx_front
     - full
     - 11,811
     - none
     - 13,350 of 13,350
     - 0
     - 68.12
     - 39.34
     - 815.69
     - 27.49
     - ``make pnr UNIT=brg_host_tx_front NUM_CORES=2``
   * - brg_host_tx_events
     - full
     - 3,020
     - none
     - 3,678 of 3,678
     - 0
     - 609.72
     - 52.44
     - 879.19
     - 34.05
     - ``make pnr UNIT=brg_host_tx_events NUM_CORES=3``
   * - brg_host_tx_engine
     - full
     - 1,324
     - none
     - 3,046 of 3,046
     - 0
     - 640.32
     - 46.68
     - 857.56
     - 30.56
     - ``make pnr UNIT=brg_host_tx_engine NUM_CORES=2``
   * - brg_host_tx_merge
     - full
     - 29,063
     - none
     - 29,926 of 29,926
     - 0
     - 293.15
     - 62.38
     - 627.69
     - 34.47
     - ``make pnr UNIT=brg_host_tx_merge NUM_CORES=2``

brg_ord_tbl, brg_host_tx_queue, brg_free_list and brg_ram_2p were laid out on
the current RTL and settings. The RTL of the other six has not changed since
their layouts. Detailed routing took 2 h 14 min at up to 7.6 GB for
brg_ord_tbl, of which the router was held stopped for 48 min before its start
until 10 GB were free and then ran for 1 h 23 min, 2 h 25 min at up to 9.5 GB
for brg_host_tx_queue, 43 min at up to 4.3 GB for brg_free_list and 58 min at
up to 3.3 GB for brg_ram_2p, each with two threads (one for brg_ram_2p) on a
machine shared with up to five other layouts. Earlier, brg_csr took 63 minutes
at up to 15.9 GB.

The tops below have no passing layout on the current RTL.

.. list-table:: Layout tops without a passing layout
   :header-rows: 1

   * - Top
     - State
   * - brg_e2e
     - no routed result. Its runs with packed macros were stopped before
       detailed routing to leave memory to other layouts.
   * - brg_egress, ``BUF_FLITS 32 RSP_RESERVE 8``
     - stopped at the start of detailed routing to free memory
   * - brg_eject, ``RESULT_IDX_W 7 PF_DEPTH 1``
     - failed in global routing with congestion (GRT-0116)
   * - brg_ingress, ``BUF_FLITS 50 VC_RESERVE 4``
     - stopped at the start of detailed routing to free memory
   * - brg_host_tx_dispatch
     - killed by the system for lack of memory in detailed routing, twice.
       The first run had come down to 39 violations in its fifth pass
       (10,106, 1,750, 1,250 and 39 after the first four) at up to 11 GB.
       The second, on the same module with the ``i_enable`` and
       ``o_accept`` ports of a split of brg_host_tx that is not part of this
       RTL, had 8,708 violations after its first pass.
   * - brg_mctl, reduced
     - killed by the system for lack of memory in its second pass of
       detailed routing, 7,180 violations after the first, at up to 9.9 GB
   * - brg_mpost, reduced
     - stopped in detailed routing
   * - brg_munexp, reduced
     - stopped before detailed routing

Of the earlier sub-module layouts, brg_ingress_parse, brg_ingress_link,
brg_ingress_evt, brg_mctl_decide and brg_mctl_purge also passed ``make pnr``
on RTL that has not changed since. They are no longer in the list, because
the reduced layouts of brg_ingress and brg_mctl cover them.

Detailed routing memory of macro arrays
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``syn/test/brg_syn_macro_array.sv`` places ``NUM_MACROS`` fakeregfile_128x64
macros, which are written and read from one set of address, data, mask and
enable registers, and folds their read data into one output register. Each
layout ran the flow's targets on ``syn/config.mk`` with the parameter and halo
given, ``make grt`` on two threads and ``make route`` on one thread, one run at
a time. Peak memory is the maximum resident size from ``/usr/bin/time -v`` for
a run that finished, and the larger of the router's own count and a 10 s sample
of the resident size for a run that was stopped. Cells are those of synthesis.

.. list-table:: Macro array layouts by macro count and halo
   :header-rows: 1

   * - Macros
     - Halo and channel
     - Die
     - Cells
     - Detailed routing time
     - Peak memory
     - DRC violations
     - Routed
   * - 11
     - 2 um, 4 um channel
     - 92.5 um
     - 861
     - 24.3 min, first pass 9.4 min
     - 2.92 GB
     - 0
     - yes
   * - 11
     - 3 um across and 2 um along, 6 um channel
     - 92.5 um
     - 861
     - none
     - 0.47 GB in placement
     - none
     - no, clock tree synthesis found no site for a cell of the tree placed
       in a channel (DPL-0036)
   * - 11
     - as above, with ``MACRO_BLOCKAGE_HALO`` of 2 um
     - 92.5 um
     - 861
     - none
     - 0.47 GB in placement
     - none
     - no, the same failure
   * - 22
     - 2 um, 4 um channel
     - 129.3 um
     - 1,576
     - 5.5 min to 40% of the first pass, where it was stopped for time
     - 3.92 GB at the stop
     - 238 at the stop
     - no, stopped
   * - 44
     - 2 um, 4 um channel, 40% utilization
     - 181.6 um
     - 3,006
     - none
     - 0.98 GB in global routing
     - none
     - no, the repair after global routing inserted 172 buffers for slew and
       detailed placement found no site for 8 of them (DPL-0036)
   * - 44
     - 2 um, 4 um channel, 30% utilization
     - 209.4 um
     - 3,006
     - none
     - 0.68 GB in placement
     - none
     - no, the hold repair after clock tree synthesis found 2,529 endpoints,
       inserted 4,570 buffers and reached its buffer limit (RSZ-0060)

In the two sizes that reached detailed routing, the memory of the first pass
grew with the die, not with the pins. Pin access ended at 443 MB for 11 macros
and 499 MB for 22. Memory then rose steeply through the first 30% of the pass
and slowly after it (1.97 to 2.38 GB for 11 macros).

.. list-table:: First pass of detailed routing, router's own count
   :header-rows: 1

   * - Macros
     - Die area
     - V1 shapes
     - 10%
     - 20%
     - 30%
     - 40%
   * - 11
     - 8,552 um2
     - 315,802
     - 0.5 min, 0.90 GB
     - 1.5 min, 1.63 GB
     - 1.8 min, 1.97 GB
     - 2.8 min, 1.97 GB
   * - 22
     - 16,721 um2
     - 618,580
     - 1.2 min, 1.37 GB
     - 3.1 min, 3.35 GB
     - 3.9 min, 3.76 GB
     - 5.5 min, 3.76 GB

Between 11 and 22 macros the die area grew 1.96 times, and so did the number
of V1 shapes of the power grid (1.96), the time to 40% of the first pass
(1.97) and the memory that the pass added after track assignment (1,453 MB to
3,113 MB, 2.1 times), about 0.17 to 0.19 MB per um2 of die. The finished run
reached 2.92 GB over the later passes, 1.5 times its level at 40% of the first
pass. At a fixed utilization the die is set by the macros, which make up 96 to
98% of the synthesized area of the array and 92% of that of brg_ord_tbl, so
the memory of detailed routing follows the macro count. Pin access took about
a minute and stayed below 0.5 GB at both sizes, so it does not account for the
growth.

A wider halo did not get as far as routing. At 3 um across the macros, clock
tree synthesis put a load cell of the tree (``clkload0``, a CKINVDCx20) in the
6 um channel beside the pins of a macro, where the placement blockage left no
site. ``MACRO_BLOCKAGE_HALO`` of 2 um did not change that. A wider halo also
needs a larger die for the same macros, which by the figures above costs
memory, so ``syn/config.mk`` keeps 2 um.

Neither 44-macro layout reached detailed routing. At 40% utilization the
repair after global routing inserted 172 buffers on 122 nets for slew, and
detailed placement found no site for 8 of them, the failure of brg_ord_tbl at
40%. At 30% the hold repair after clock tree synthesis reached its buffer
limit, probably because each address, data and mask register of the array
drives the same pin of all 44 macros, which are clocked late (not examined).
By the scaling above, and not by a measurement, the 44-macro array at 30%
(43,800 um2) would need about 9 GB in the first pass and about 13 GB for the
whole route, brg_ord_tbl about 9 and 14 GB, and brg_e2e (30,631 um2 at 40%)
about 15 and 22 GB. brg_mpost and brg_munexp need more than brg_e2e.
brg_ord_tbl in its macro columns, with 5,578 um2 of rows on a die of
26,882 um2, needed 6.3 GB in the first pass and 7.4 GB for the whole route
by the router's count. On a die of 33,893 um2 with 11,708 um2 of rows and
13 um channels, the same columns reached 8.8 GB at 80% of the first pass and
were stopped.

``make pnr UNIT=brg_ord_tbl NUM_CORES=4`` was also started on the former
settings (30% utilization, a die of 215.1 by 215.1 um). Synthesis gave 11,126
cells and 44 macros, and clock tree synthesis repaired hold on 1,019 endpoints
with 1,392 buffers, as in the earlier run at 30%. The run was stopped by hand
24 minutes after its start, in the 19th extra iteration of global routing, to
free memory for a synthesis of the full design, and has no detailed routing
figures.

What was not run
~~~~~~~~~~~~~~~~

* layout of brg_e2e (33,612 cells, 100 macros), which is below the limit,
* layout of the sub-modules marked as not laid out in Layout results, and of
  brg_eject_engine to the end,
* layout of the full design, and a reduced-size layout to its end
  (Reduced sizes),
* ``make synth`` of brg_syn_hdr_crc with the present header CRC function,
  written as one constant XOR mask per CRC bit,
* ``make synth`` of brg_adapt and brg_syn_fifo_ram with the flop map, and of
  brg_match with the registered sequence increment,
* ``make gate`` as a whole on the current netlist.

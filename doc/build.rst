Build and test flow
===================

The design is described by one file list, ``rtl/brg.f``, with paths relative to
the repository root in compile order. Every target below is run from the
repository root and writes its results below ``build/``. ``make mutants``
makes its copies of the repository in the system's temporary folder.

Make targets
------------

=========  ====================================================================
Target     Action
=========  ====================================================================
lint       Verilator ``--lint-only -Wall`` and slang with ``-Werror`` on
           ``rtl/brg.f``. The top level is ``brg_top``. Until
           ``rtl/top/brg_top.sv`` exists, Verilator lints each library module
           of the file list as its own top level.
elab       Yosys reads the whole design with ``read_slang``, then runs
           ``hierarchy``, ``proc``, ``flatten`` and ``check``.
test       Builds every testbench named in ``dv/tests.txt`` and runs each
           listed test.
coverage   Runs ``test`` and reports line, branch and cover-point coverage of
           the RTL from the data the tests wrote.
mutants    Plants each row of ``dv/mutants/mutants.tsv`` in a copy of the
           repository and runs its catching tests.
formal     Runs the SymbiYosys proofs.
format     Formats the SystemVerilog files in ``rtl/`` and ``dv/`` in place
           with ``verible-verilog-format``. It is not part of CI.
=========  ====================================================================

``make formal_long`` runs the proofs that take too long for CI (Top-level
verification, Formal proofs), and ``make model`` runs the Murphi models with
Rumur (brg_e2e: end-to-end tracking, Murphi models). The synthesis, layout and
gate-level targets (``synth``, ``synth_cells``, ``pnr``, ``pnr_top``,
``pnr_list``, ``pnr_report``, ``ram_equiv``, ``dff_map_equiv``, ``gate``,
``gate_xcheck`` and ``gate_top``)
are described in the Synthesis and layout document. None of these is part of
CI.

Lint fails on any warning. Verilator waivers are kept in
``rtl/lint_waivers.vlt``, and every waiver carries a comment that gives its
reason.

Elaboration fails on any of the following:

* an inferred latch, a combinational loop, or a net with several drivers,
* an undriven or partly undriven variable, or an unconnected input port,
* a memory over 4,096 bits outside ``brg_ram_1p`` and ``brg_ram_2p``,
* a Yosys error or warning, a slang warning, or a log that is missing or does
  not reach the end of the script.

The RAM wrappers are read with their behavioral arrays. Those arrays carry the
``brg_ram_array`` attribute, which is how the memory rule tells them apart.
The log is kept in ``build/elab/elab.log``.

Tests
-----

``dv/tests.txt`` holds one test per line in the form
``<tb_dir> <test_name> <seed>``. Text after ``#`` is a comment, and blank lines
are ignored. A line with any other number of fields is reported as a failure.
``<tb_dir>`` is a folder below ``dv/`` (for example ``unit/lib``) that
contains two files:

=========  ====================================================================
File       Contents
=========  ====================================================================
tb.f       Verilator file list with paths relative to the repository root. It
           can include ``-f rtl/brg.f`` or name the files it needs.
top.txt    Name of the testbench top module.
=========  ====================================================================

Each testbench folder is built once into ``build/sim/<tb_dir>`` with
``--binary --timing --assert --x-initial unique --coverage-line
--coverage-user`` and two compile jobs, and every test of the folder runs on
that one build. The C++ is compiled at ``-O0`` (``SIM_CFLAGS``), because most
unit tests run for well under a second and the compile dominates. The folders
whose tests run longer are compiled at ``-O1``, set per folder in
``SIM_CFLAGS_<tb_dir>`` with ``/`` written as ``_``. Their Slow files, which
hold construction and initial code that runs once, stay at ``-O0``. The table
gives the processor time (user and system) of one build and of the longest
test run of each such folder.

====================  =========  =========  ===================  =======  =======
Folder                Build -O0  Build -O1  Test and seed        Run -O0  Run -O1
====================  =========  =========  ===================  =======  =======
``top``               not run    131 s      unexp_full 1         not run  7.6 s
``unit/e2e``          27 s       44 s       e2e_event_stall 1    57 s     11 s
``unit/match_smoke``  46 s       95 s       purge 2              20 s     3.6 s
====================  =========  =========  ===================  =======  =======

With its Slow files at ``-O1`` as well, the top-level build took 312 s, and
unexp_full ran no faster.

The mutant builds of ``make mutants`` are compiled at ``-O0`` apart from
``unit/e2e`` (see Mutants). When ``ccache`` is installed, the compiler output
is cached in ``build/ccache``, or in the folder named by ``CCACHE_DIR`` when
it is set, so Verilator's run-time library is compiled once for each set of
flags and not once per folder. Different folders are built in parallel with ``make -j``, and the
folders with the longest builds and tests start first. The test runs that took
over 15 s of processor time each are listed in ``LONG_TESTS`` in the
``Makefile``, longest first, and make starts them ahead of the other runs of
their folder. Make still starts a waiting build before them. After a build, the
files Verilator read for it are kept in ``build/sim/<tb_dir>/deps.mk``, and
the folder is rebuilt only when one of them, its ``tb.f``, its ``top.txt`` or
the ``Makefile`` changes. A test is run as

.. code-block:: none

   sim.bin +test=<test_name> +seed=<seed> +verilator+rand+reset+2 +verilator+seed+<seed> \
     +verilator+coverage+file+build/sim/<tb_dir>/<test_name>.<seed>.dat

with a limit of 20 minutes. Its log is written to
``build/sim/<tb_dir>/<test_name>.<seed>.log``. Seeds should be nonzero,
because Verilator draws a random seed for zero.

A test passes only if all of the following hold:

* the testbench was built,
* the binary exits with status 0 within the time limit,
* the log contains the line ``TEST PASSED``,
* no line of the log starts with ``%Error``, ``%Fatal`` or ``FAIL``.

A crash, a time-out or a missing log is a failure. At the end the target
prints one result per test and the line ``N passed, N failed``.

Tests listed in ``dv/known_failing.txt``, in the same format, are run and
reported as known failures (``KNOWN FAIL``), each with its reason in the
known-issues list. They are counted on a line of their own ahead of the closing
line, which counts the other tests, and they do not make the target fail. Any
other failure does.

Coverage
--------

Coverage is collected on ``rtl/`` only; ``dv/coverage.vlt`` turns it off for
the testbenches. ``make coverage`` runs ``dv/coverage.py`` on the data files of
every line of ``dv/tests.txt`` and ``dv/known_failing.txt``. A line point
counts as hit when any test hit it in any instance, and so does a branch point
(each arm of an ``if``, ``case`` or ``?:``). Cover points are the ``cover
property`` statements and covergroup bins of the design and of the bind files
in ``dv/cover``. The target writes ``build/coverage/report.txt`` with the
figures per file and the points not hit, and fails when line or branch
coverage is below 90%, when a cover point was never hit, when a test has no
data file, or on a line of a data file it cannot parse.

Points that no test should reach are listed in ``dv/coverage_exclusions.tsv``
as file, line or line range, and reason, one per line. A cover point is
excluded with ``cover`` in the first column and a regular expression over its
name in the second. Every exclusion needs its reason. The target fails when
a row drops no point, which is the case for a row left on a moved or removed
line. A row moved onto another line of code is not caught, so the rows are
checked against their lines whenever the code above them changes.

Verilator does not count the arm of an ``if`` whose body returns from a
function. Such an arm is listed in the same file, and its reason names the
covergroup in ``dv/cover`` that counts the same condition in its place.

Mutants
-------

``make mutants`` runs ``dv/mutants/run.py`` on the rows of
``dv/mutants/mutants.tsv``. ``MUTANT_SELECT`` limits the run to the rows named
by a comma-separated list of row ids and paths, a path taking the rows of the
files below it. Each testbench folder named by a row is copied once, every row
of that folder is planted in the copy behind a select read from
``+mutant=<id>`` at run time, and the copy is built once, without coverage, at
``-O0`` or at the level given for the folder in ``MUTANT_CFLAGS_<tb_dir>``
(``-O1`` for ``unit/e2e``). Select 0 is the unchanged design. The rows of
``MUTANT_JOBS`` folders (2 by default) are run at a time,
with two test runs each. The folders of ``LONG_TBS`` in the ``Makefile``, whose
builds take longest, start first, and the others follow in the order of their
number of test runs.

Every test named by the rows of a folder is first run with select 0. A row
whose tests do not all pass there is reported as ``baseline``. The tests of a
row then run in the order of their processor time at select 0, shortest first,
and the row is killed by the first test that fails. A run is stopped at the
first line of its log that starts with ``%Error``, ``%Fatal`` or ``FAIL``,
because that line already makes it fail. Its output is line buffered
(``stdbuf -oL``), so that the line reaches the log at once.

A row is planted by placing the changed part of its statement,
which may span several lines, in a conditional on the select. When the change
is in the target of a procedural assignment, an ``if`` on the select chooses
between the two statements. A row that cannot be planted either way, or whose
statement overlaps a row already planted, is built in a copy of its own.

A survivor counts as equivalent only when it is listed in
``dv/mutants/equivalent.tsv`` and its proof passes in the same run. The table
gives the module, the proof method, the parameter sizes of the proof, the
outputs compared only in part, and the reason. With the method ``netlist``,
Yosys first elaborates both versions of the module on their own, numbers the
internal names and drops the source attributes. When the two netlists are
written out the same, the versions are equal. Otherwise the Yosys equivalence
proof must succeed within the time limit of 900 s (``MUTANT_TIMEOUT``). It
first merges the cells that are alike and fed by equal inputs
(``equiv_struct``), and every cell left is then proven with ``equiv_simple``
and ``equiv_induct`` over 5 cycles.

With the method ``miter``, ``dv/mutants/miter.py`` elaborates both versions at
the sizes of the table, and a pair that elaborates to the same netlist is
equal at the full size. At a reduced size the same netlist proves nothing, so
the row stays a survivor. Otherwise both versions are flattened, their
memories mapped to flops and their undefined bits set to zero, and they are
placed side by side in a miter with shared inputs. A row that changes the
number of undefined bits is not proved this way, because the zero would then
decide its behaviour. Every register of one
version starts with the same arbitrary value as the register of the same name
in the other. Both are in reset in the first cycle and share the reset input
afterwards, and every output is compared in every cycle by an immediate
assertion. An output named in the compare column as ``output@valid`` is
compared only while the output valid of the unchanged version is high. The
miter also asserts that every register pair is equal, apart
from the registers the method names with ``free=`` (a pattern) or
``when=register@condition``, which is asserted only while the condition, a
sum of products of register bits of the unchanged version, holds. These
assertions are proved together with the outputs, never assumed, and they make
the proof inductive in a few cycles. SymbiYosys proves the miter by
k-induction at the depth ``k=`` of the method, with Bitwuzla unless the method
names another solver, or with ``abc pdr`` when the method says ``pdr``. A failed, undecided or timed-out proof leaves the row a
survivor, and each proof is stopped after 120 s (``MUTANT_PROOF_TIMEOUT``).
The miter, the SymbiYosys log and any counterexample trace are copied to
``build/mutants`` as ``miter_<row>_*``.

A module of the table may be a proof harness below ``dv/mutants/equiv``,
which wires units together as ``brg_top`` does. ``brg_flow_pair`` holds the
host injection dispatch unit and the flow table, connected by the flow lookup
and update ports, which ``brg_top`` wires between these two units only. Its
other inputs are free, which covers every behaviour of the rest of the design.
``brg_dispatch_path`` adds the two host injection engines, which take the
packets of dispatch as in ``brg_host_tx``.

The target fails on a row that has no test, is gone from its file, was not
built, timed out, failed at select 0 or survived, unless the survivor is
equivalent, waived in ``dv/mutants/waivers.tsv`` or listed in
``dv/mutants/known_survivors.tsv``. It also fails with more than two waived
survivors.

The verdict of every row is written to ``build/mutants/results.tsv``, and the
wall and processor time of every build, test run and proof to
``build/mutants/times.tsv``. The target ends with the processor time of each
kind of step.

Continuous integration
----------------------

CI runs ``.ci/run``. It installs the Debian packages it needs, checks that
Verilator, slang, Yosys, SymbiYosys with its solvers and Icarus Verilog are
present, and runs ``lint``, ``test`` with ``coverage``, ``elab``, ``mutants``
and ``formal`` one after another. It gives make one job per core, or fewer
when the free memory is below 2 GB per job, because a Verilator build runs two
compiler processes and the largest of them peaked at about 1 GB. Every step
always runs, the script prints the wall time and the processor time (user and
system) of each, and it fails if any of them fails.

The proofs are not run beside the mutants. When they were, on two cores of a
loaded machine, the ingress and matching proofs ran past their limit, which
was then 300 s.

The last run of ``.ci/run`` on a clean clone with an empty home folder, on 8
cores with 8 jobs, gave the times below. It ran 409 test lines, 203 mutant
rows and 6 proofs, and passed. The aim is about half an hour on two cores. Its
processor time of about 5,140 s suggests at least 43 minutes there (known
issues). The run before it, on the same lists beside a full-design synthesis,
took 1,033 s with 5,365 s of processor time. The one before that, with 366 test
lines and 184 rows, took 761 s with 4,307 s of processor time. The one before
that, with 336 test
lines and 184 rows on an idle machine, took 651 s with 3,571 s of processor
time. The run before that, with 314 test lines and 162 rows on 4 jobs beside
a layout, took 1,042 s with 4,144 s of processor time. The 8-core run before the changes to the mutant step and to the
equivalence proofs described below, with 284 test lines and 153 rows, took
1,300 s with 6,041 s of processor time (2,388 s for test and coverage, 2,196 s
for mutants and 1,425 s for formal). Release 1.0 took 1,033 s on two cores,
with 2,018 s of processor time.

=================  =========  ==============
Step               Wall time  Processor time
=================  =========  ==============
lint               9 s        9 s
test and coverage  262 s      2,004 s
elab               12 s       12 s
mutants            454 s      2,421 s
formal             202 s      699 s
whole script       939 s      5,144 s
=================  =========  ==============

Two-core figures
^^^^^^^^^^^^^^^^

The mutant step was run on its own on two cores, with ``taskset -c 0,1 make
MUTANT_JOBS=2 mutants`` on a fresh copy with an empty ``build`` folder, once
before and once after the changes below. Other jobs loaded the machine during
both runs, so the processor time compares better than the wall time. Both runs
failed, because four rows of ``brg_eject_engine`` are gone from their lines.

=======  =========  ==============  ===========================================
Version  Wall time  Processor time  Rows that did not pass
=======  =========  ==============  ===========================================
before   2,996 s    2,511 s         4 gone, 2 survived (rows 43 and 102, whose
                                    proofs were cut at 900 s)
after    1,539 s    1,758 s         4 gone
=======  =========  ==============  ===========================================

The changes were these.

* The equivalence of a survivor is first checked by elaborating its module with
  and without the row. Rows 16, 18, 43 and 102 gave the same netlist, which
  took 38 s of processor time for row 43 and 5 s for row 102. Their proofs had
  taken 650 s and 370 s of processor time in the 8-core run. Row 68 differs in
  its netlist and is still proved, in 13 s.
* A row whose statement spans several lines, and a row that changes the target
  of a procedural assignment, is planted in the shared build of its folder.
  Rows 37, 115 and 119 had each been built alone, and 119 is planted as a
  statement.
* The folders with the longest builds start first. Before, the top-level
  build was among the last steps.

In the run after the changes, ``build/mutants/times.tsv`` gave the processor
time below for each kind of step. The builds of ``top`` (290 s),
``unit/match_smoke`` (209 s), ``unit/e2e`` (107 s) and ``unit/match`` (103 s)
take more than half of the build time, and the first two serve one and two
rows.

======================  =====  ==============
Step                    Count  Processor time
======================  =====  ==============
build                   9      966 s
test run at select 0    71     143 s
test run of a row       279    586 s
equivalence             11     61 s
======================  =====  ==============

``taskset -c 0,1 make -j 2 test coverage`` on a fresh copy after the changes
took 1,327 s with 2,380 s of processor time, and passed with 266 tests and the
2 known failures. Its ten builds took 1,039 s of that, of which ``top`` took
373 s and ``unit/match_smoke`` 200 s.

Mutants on the current RTL
^^^^^^^^^^^^^^^^^^^^^^^^^^

The mutant step was then changed in three ways. A test run stops at its first
failing line, and the tests of a row run cheapest first (Mutants). The mutant
builds are compiled at ``-O0``, except ``unit/e2e``, whose rows run long tests.
The equivalence proof merges structurally equal cells before its sequential
proof. The first two changes were in place in every run below, so their effect
was not measured on its own.

Each run below is ``nice -n 15 make MUTANT_JOBS=2 mutants`` with an empty
build folder, on the 8-core machine while a full-design synthesis, layouts and
other builds shared it (a load average of 7 to 25). The runs were not confined
to two cores, and more than two of their processes ran at times, so the
processor time compares better than the wall time. The first run was made
before the equivalence change, and with the row table from before the last
changes of ``brg_host_tx_dispatch``. The statement of row 75 occurs twice in
that module and had moved, so the row was reported gone.
The rows of that module and of ``brg_mctl`` were then moved with their lines,
and ``make mutants MUTANT_SELECT=75`` killed row 75 by ``drops``. The second
run kept the ccache folder of the first. The third started from an empty one,
as CI does.

======  =========  ==============  ============================================
Run     Wall time  Processor time  Result
======  =========  ==============  ============================================
first   1,359 s    1,514 s         failed, row 75 gone, every other row passed
second  624 s      973 s           passed
third   804 s      1,246 s         passed
======  =========  ==============  ============================================

The passing runs gave 131 rows killed, 7 equivalent, 13 known survivors and 2
waived, with one row (129) built alone. The processor time of each kind of
step, from ``build/mutants/times.tsv``, is below.

====================  ===========  ===========  ===========
Step (count, time)    First run    Second run   Third run
====================  ===========  ===========  ===========
build                 10, 631 s    10, 257 s    10, 557 s
test run at select 0  78, 160 s    78, 145 s    78, 145 s
test run of a row     369, 410 s   370, 365 s   376, 354 s
equivalence           16, 310 s    16, 203 s    16, 187 s
====================  ===========  ===========  ===========

Rows 162 to 170 were added to ``dv/mutants/mutants.tsv`` after these runs. A
fourth run, with the cache of the third kept, passed with all 162 rows: 140
killed, 7 equivalent, 13 known survivors and 2 waived, with rows 129, 164,
166, 167 and 169 built alone. It took 1,103 s with 1,244 s of processor
time. Its 14 builds took 549 s of that, because testbenches had changed since
the third run and the rows built alone had no cached build.

The proof of row 104 on ``brg_eject_engine`` is the largest single step. Its
netlists differ, and ``equiv_simple`` took 268 s of its 273 s in the first
run. With ``equiv_struct`` ahead of it, 5,391 merges leave 10,006 of its
17,463 cells to the sequential proof, and it took 163 s in the third run.
Rows 61 and 62 of ``brg_mctl_decide``, which tests kill, were run through the
same proof to check that the merge proves nothing false, and both were left
unproven.

The second run shows what a kept cache gives on unchanged RTL. Its builds
took 257 s instead of 631 s, and the top-level build 86 s instead of 149 s,
because Verilator itself still runs. CI starts from a clean clone with an
empty home folder, so it gains this only when the CI service keeps a folder
between runs and names it in ``CCACHE_DIR``. The estimate below does not
count on it.

Proof engines
^^^^^^^^^^^^^

Other engines were tried on the proofs, each at the depth of its ``.sby``
file, with ``sby`` run directly under ``nice -n 15`` on the same shared
machine, beside at most one other proof or equivalence run. Bitwuzla was the fastest on every proof but order. Abc
``bmc3`` took half the time of Bitwuzla on order, but it does not check at each
step that the assumptions can still be met, as ``smtbmc`` does with
``--presat``, so a harness whose assumptions had become contradictory would
pass unnoticed. Every proof therefore keeps ``smtbmc bitwuzla``. A run that
was clearly slower than Bitwuzla was stopped, and its time is given where it
was read before the stop.

=================  =========  ================  ==============  ====================
Proof              Depth      Engine            Processor time  Result
=================  =========  ================  ==============  ====================
match              40         smtbmc bitwuzla   303 s           pass
match              40         abc bmc3          over 334 s      stopped in step 39
credit             26         smtbmc bitwuzla   206 s           pass
credit             26         smtbmc yices      over 274 s      stopped in step 24
ingress            11         smtbmc bitwuzla   262 s           pass
ingress            11         smtbmc yices      over 379 s      stopped in step 9
ingress_induction  2, prove   smtbmc bitwuzla   50 s            pass
ingress_induction  2, prove   smtbmc yices      over 233 s      stopped in the
                                                                induction step
eject              16         smtbmc bitwuzla   119 s           pass
eject              16         abc bmc3          over 310 s      stopped in step 14
eject              16         smtbmc yices      not read        stopped in step 10
                                                                after 4 minutes
order              75         smtbmc bitwuzla   54 s            pass
order              75         abc bmc3          28 s            pass
order              75         smtbmc boolector  222 s           pass
=================  =========  ================  ==============  ====================

Builds for tests and mutants
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The testbench folders are still built once for the tests and once for the
mutants. A test build with the rows planted would run the tests on a design
that carries the mutant selects, and its coverage would count the planted
branches, so the tests would no longer check the design as it is. The cache
cannot share work between the two builds of a folder either, because the
coverage instrumentation of the test build changes the generated code and the
compiler flags of every file.

The build options were measured again on ``unit/host_tx`` and ``top``, each
built from an empty cache and run through all its tests. At ``-O1`` the
host_tx build took four times as long (260 s against 67 s), because its test
program compiles into one coroutine of about 41,000 lines, and its faster runs
did not repay it. At ``-O2`` the top build took 225 s more than at ``-O1`` and
its runs were no faster. The coverage instrumentation adds about a third to
the top build and half to its run time, and ``make coverage`` needs it on
every test. The cache settings (``ccache`` as in CI, in depend mode, or none)
made no difference beyond the noise of the machine. The levels of the
``Makefile`` are therefore kept.

Two-core estimate
^^^^^^^^^^^^^^^^^

The whole script was not run on two cores. Before the last run of
``.ci/run``, the processor times of lint, test with coverage, elab and formal
from the earlier 8-core run (12 s, 2,388 s, 20 s and 1,425 s) and of the third
mutant run (1,246 s) added up to about 5,090 s, at least 42 minutes on two
cores. The six proofs with Bitwuzla in the table above took 994 s together
when run one or two at a time, as ``make -j 2 formal`` runs them. The last run
of ``.ci/run`` (Continuous integration), with the 314 test lines of the
present list, took 4,144 s of processor time, at least 35 minutes on two
cores. A run with 366 test lines and 184 rows took 4,307 s, at least 36
minutes on two cores, and the last run, with 409 test lines and 203 rows,
5,144 s, at least 43 minutes. The aim of half an hour is not met. Most of what remains is the
test step, whose builds took 1,039 s of processor time in its two-core run,
and the proofs, of which match, ingress and credit take the most.

Build and test flow
===================

The Makefile at the top of the repository runs every check. It reaches the
tools only through the variables of ``tools/tools.mk``, and ``tools/README.rst``
names the tool behind each step. Everything generated goes under ``build/``.

Targets
-------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Target
     - Action
   * - ``make ci``
     - Runs every target of ``CI_TARGETS`` (``lint elab cmodel formal
       mutants test``), all of them even after a failure, and fails
       if any failed. The wall time and exit status of each target, and
       their total, are written to ``build/ci_times.txt``. What CI leaves
       out is listed in the section CI time
   * - ``make lint``
     - Verilator with ``-Wall`` on each top, and slang, for every build of
       ``LINT_BUILDS``, after ``make format``, which fails on any RTL file
       that Verible's formatter would change
   * - ``make elab``
     - The synthesis lint on each top of ``ELAB_BUILDS``, which refuses
       latches, combinational loops, undriven and multiply driven nets
   * - ``make test``
     - Every unit test on all its seeds, and every top-level test and
       every chain of ``dv/top/chains.list`` on its first seed, each run in
       its own folder, ``JOBS`` at a time. The chains start first, those of most cuts ahead, then the
       top-level tests and the unit tests. Each run writes its wall and
       processor seconds to ``seconds`` in its folder, and each chain one
       line per cut to ``times``
   * - ``make test T="NAME ..."``
     - The named tests only
   * - ``make regression``
     - The same as ``make test`` on every seed of the top-level tests and
       chains (``SEEDS=all``), where ``make test`` takes their first seed.
       Outside CI
   * - ``make test SIM=verilator``
     - The same tests in the Verilator build. ``CHAIN_SIM`` sets the
       simulator of the chains alone
   * - ``make coverage``
     - The tests of ``COVERAGE_TESTS`` in the Verilator build with line,
       branch and user coverage (``SIM=verilator_cov``), their coverage
       files merged, then line and branch figures per folder of ``rtl/`` and
       for the whole RTL, and each cover point of the verification plan as
       hit or missed. Fails on a test failure, below 90% of lines or
       branches, on a missed cover point and on an exclusion that matches
       nothing. The missed lines and branches are listed in
       ``build/verilator_cov/missed.txt``. The runs go ``JOBS`` at a time,
       and one build of each test folder and configuration serves all its
       tests and seeds. The top-level tests and chains are also merged
       alone and their figures printed first, without a verdict, with the
       summed run time of both sets. Outside CI
   * - ``make coverage_sample``
     - The tests of ``COVERAGE_SAMPLE`` (``dump``) through the coverage
       build, the merge and the report, with the figures but without the
       verdict of ``make coverage``, because a sample cannot reach its
       target. It fails on a failed run, a missing coverage file or a
       failed merge
   * - ``make powercut``
     - The power-cut campaign: ``POWERCUT_CUTS`` cuts (20) of
       ``top_powercut`` on each seed of ``dv/top/powercut_seeds``, ``JOBS``
       seeds at a time, in the test simulator or in ``POWERCUT_SIM``. With
       ``POWERCUT_SIM=verilator`` the testbench is built once with every
       core and every cut and seed runs on that build.
       Prints the totals, the failures with their seeds and cut cycles,
       and the mean wall and processor time of a cut. Fails unless every
       run asked was made and passed and they reach the 2,000 cuts of the
       campaign, so a sample or a stopped campaign fails. Outside CI
   * - ``make powercut_summary``
     - The same totals for the runs made so far
   * - ``make mutants``
     - Every row of the mutant table whose unit is in ``MUTANT_UNITS``, each
       on its own copy of the tree, in parallel, with a limit of
       ``MUTANT_TIMEOUT`` seconds (300) per run. A row proved by eqy runs
       its proof on ``JOBS`` cores. In CI the rows proved by eqy are
       listed as not run
   * - ``make synth``
     - Synthesis of ``ppl_top`` at ``PPL_CFG_PROD`` and the ASAP7 slow
       corner. Prints cells, macros, area, both slacks and the latest path,
       then one line per unit and the ten worst paths. A top whose bare
       netlist has negative slack, or whose log has no summary line, fails
       the target. ``SYN_CFG`` names another configuration of ``ppl_pkg``
       and ``SYN_TOPS`` other tops, such as units. Outside CI
   * - ``make pnr``
     - Every unit in turn through synthesis at its layout size, the layout
       flow with the router, a report of unrouted nets, router violations,
       ports without both a minimum and a maximum delay, and setup and hold
       slack at both corners, and the equivalence check of the routed
       netlist. A unit's failure does not stop the others. Prints the
       figures of every unit that passed and fails if any unit failed. A
       missing router violation report fails the unit. Then runs ``make
       gates``, whose failure also fails the target. ``PNR_UNIT`` (or
       ``make pnr.ppl_<unit>``) lays out one unit alone, without the
       gate-level test. Outside CI
   * - ``make gates``
     - Synthesis of ``ppl_top`` at the configuration of one top-level test
       (``GATES_TEST``, ``top_smoke`` by default, at ``PPL_CFG_TEST`` unless
       ``dv/top/configs`` names another), then that test on its first seed
       on the netlist, from unknown state with the cell models of the kit.
       Outside CI
   * - ``make formal``
     - Every proof of ``FORMAL_PROOFS``, each in its own folder under
       ``build/formal``, with a limit of ``FORMAL_TIMEOUT`` seconds (1,200) per
       task, up to ``JOBS`` at a time. Prints one line per proof and the
       totals, and fails unless every proof passes or is a known failure
       (section Formal proofs). In CI the proofs of ``FORMAL_OUTSIDE_CI``
       are left out
   * - ``make formal.NAME``
     - The named proof only
   * - ``make model``
     - Every Murphi model in ``dv/murphi``, each with a limit of
       ``MODEL_TIMEOUT`` seconds (300); fails if there is none
   * - ``make check-tools``
     - Fails with the name of every tool that is missing

A build of ``LINT_BUILDS`` and ``ELAB_BUILDS`` is written as
``name:lists:tops``, where ``lists`` is one or more file lists joined by
``+`` and ``tops`` one or more top modules joined by ``+``, for example
``top:rtl/ppl_top.f:ppl_top``. Waivers of Verilator warnings stand in
``rtl/ppl_lint.vlt`` with a reason each, or inline with a reason.

CI time
-------

CI must end within 60 minutes on a machine of two cores. ``.ci/run`` calls
``make ci`` with ``JOBS`` taken from ``nproc``, so on such a machine every
target runs two jobs at a time. Each test run, chain, proof and mutant keeps
to one core. Within ``make test`` the builds of the test folders come first,
then the chains, those of most cuts ahead, so that the longest chain does not
start last.

CI leaves out the runs below. Each has a target of its own. The top-level
tests and chains named in ``dv/top/regression_only`` run only in
``make regression``.

.. list-table::
   :header-rows: 1
   :widths: 24 40 16 20

   * - Left out
     - Reason
     - Target
     - Last figure
   * - Second and later seeds of the top-level tests and chains
     - About 1,800 s of processor time, about as much as the first seeds
       of the same tests and chains took
     - ``make regression``
     - Not run on this version
   * - Coverage of every test
     - Every test a second time in Verilator, about 25,000 to 30,000 s of
       processor time
     - ``make coverage``
     - Not run to its end (README)
   * - The 2,000-cut power-cut campaign
     - About 21 s of processor time a cut, some 12 hours of one core
     - ``make powercut``
     - 474 cuts on earlier RTL, all passed (README)
   * - The erase-safety proof
     - It does not pass, and holds one core for its bounded pass to depth
       24 and its covers (707 s) before it fails
     - ``make formal``
     - Undecided (README)
   * - The map entry rule without a bound (PDR)
     - It does not pass, and holds one core until its limit (about 310 s)
     - ``make formal``
     - Undecided (README)
   * - The equivalence proof of mutant row 15
     - 11,507 partitions, about 1,250 s of processor time
     - ``make mutants``
     - Proved equivalent
   * - The long steady state, the 8 MiB dump with GC at the cut and the
       replay rate chains
     - Hours, or tens of minutes, each
     - ``make steady``, ``make dump8m``, ``make replay_rate``
     - README

CI keeps a short sample of each long run: the chains of ``chains.list`` for
the power cuts, ``make coverage_sample`` (the ``dump`` unit test through the
coverage build, the merge and the report, with figures but no verdict) for
coverage, ``top_steady_state_short`` and ``top_steady_state_short_trim`` for
the steady state and ``top_dump_energy_8mib`` for the dump. Every unit test
runs on all its seeds. CI has no layout sample, and the mutant table has no
row whose test is a top-level test.

The figures below were taken on the previous version. On this version a
fresh clone pinned to two cores took 105 s for ``lint``, 5 s for ``elab``,
4 s for ``cmodel``, 246 s for ``formal``, 296 s for ``mutants`` and 45 s
for ``coverage_sample``, 701 s in all against 412 s below, and its
``make test`` was not timed to its end. The machine was slower on that day:
the chain ``top_log_space_first_round`` of the previous version's RTL took
222 s of processor time, against 132 s below, and 143 s on this version's
RTL when both ran side by side.

The figures of the previous version were taken on two fresh clones with an
empty ``HOME``, run at the same time on the eight-core machine: one with
``.ci/run`` pinned to two cores (``taskset -c 6,7``, so ``nproc`` and
``JOBS`` were 2), the other pinned to the remaining six.

.. list-table::
   :header-rows: 1
   :widths: 22 26 26 26

   * - Target
     - Wall time, two cores
     - Wall time, six cores
     - Runs
   * - ``lint``
     - 50 s
     - 49 s
     - 2 builds
   * - ``elab``
     - 2 s
     - 2 s
     - 2 builds
   * - ``cmodel``
     - 1 s
     - 1 s
     - 221,544 checks
   * - ``formal``
     - 117 s
     - 72 s
     - 4 proofs, all proved
   * - ``mutants``
     - 168 s
     - 91 s
     - 29 rows, 26 killed, 1 proved equivalent, 2 waived, and row 15 not
       run
   * - ``coverage_sample``
     - 24 s
     - 15 s
     - 8 runs of ``dump``
   * - ``test``
     - 1,672 s
     - 613 s
     - 143 runs, 142 passed, 1 known failure
   * - Total
     - 2,034 s (34 minutes)
     - 843 s (14 minutes)
     -

The test runs of the two-core clone took 3,320 s of processor time, 1,695 s
of it in the chains, and the longest were the chains
``top_log_space_stop_run`` (222 s), ``top_log_space_trim_span`` (194 s),
``top_log_space_first_round`` (132 s), ``top_log_space_snapshot_stops``
(131 s) and ``top_log_space_single_records`` (116 s).


File lists
----------

Every file list names its files relative to itself and is read with ``-F``.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - List
     - Contents
   * - ``rtl/ppl_prim.f``
     - The package and the primitives
   * - ``rtl/<unit>/ppl_<unit>.f``
     - The files of one unit, without the package and the primitives
   * - ``rtl/ppl_top.f``
     - Everything under the top, one ``-F`` line per list
   * - ``rtl/ppl_sram_models.f``
     - Simulation models of the SRAM macros, for builds with
       ``+define+PPL_SRAM_MACROS``

Unit tests
----------

A unit test lives in ``dv/unit/<name>/``. Every folder there is a test, and
a folder that lacks a part fails.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - File
     - Contents
   * - ``tb_<name>.sv``
     - The testbench, top module ``tb_<name>``
   * - ``files.f``
     - Everything the test compiles, relative to the folder, with ``-F``
       lines for the RTL lists; C sources for DPI may be listed here
   * - ``*.c``
     - Optional C sources, compiled in for DPI
   * - ``seeds``
     - One integer seed per line, each above zero
   * - ``random_state``
     - Optional instance paths below the testbench top that start from a
       random state, one per line; without the file it is ``dut``

The seed sets ``$urandom`` and the random start state. Top-level tests live
in ``dv/top``, with ``tb.sv`` (top module ``tb``), ``files.f``, ``seeds``,
the optional ``random_state`` and ``tests.list``. Each name in
``tests.list`` is a test ``top/NAME`` that runs with ``+test=NAME``, on
the first seed in ``make test`` and on every seed in ``make regression``.

A run passes when the simulator exits with status 0, its output has a line
that begins with ``PASS`` and none that begins with ``FAIL``. A testbench
therefore ends with a ``PASS`` or ``FAIL`` line, calls ``$fatal`` on a
failure and counts cycles in a watchdog of its own. A missing simulator, a
compile error, a crash and a run over ``TEST_TIMEOUT`` seconds (900) fail.
The Verilator build randomizes every variable at start, so testbench
variables are given a value before they are read.

``make test`` prints one line per run (``PASS``, ``FAIL``, ``XFAIL`` or
``XPASS``), then ``known failures: N`` and last ``N passed, N failed``. It
fails on any run that neither passes nor is a known failure.

``dv/known_failures.txt`` keeps a failing test, proof or mutant in the suite
without failing its target, but only for the one failure that it is known
for. Each line holds the name (``top/NAME``, a unit test's name,
``formal/NAME`` or ``mutant/ID``), the known outcome, and after ``#`` the
reason. The outcome of a proof is ``undecided`` (section Formal proofs) and
that of a mutant ``survived``. The outcome of a test is the message of its
failing check, or a fixed part of it that no other check prints. A listed
test counts as a known failure (``XFAIL``) only when it ends in the
testbench's ``$fatal`` with exit status 1 and every line of its log that
reports a failure contains that text. Such lines are the testbench's
``ERROR`` lines, lines that begin with ``FAIL`` and the simulator's error
and fatal messages, up to the first fatal one, after which the simulator
only closes the run. The top-level testbench's closing ``FAIL`` line must
count exactly the ``ERROR`` lines printed, and its ``$fatal`` must name the
test. Any other failure of a listed test fails the target, whether a second
check, an assertion, the watchdog, a time-out, a crash or a missing log. The
rule reads the run's own log, so a power-cut chain, whose logs are kept per
cut, cannot be listed. A listed test that passes is printed as ``XPASS`` and
fails the target as well. Its line must then be taken off the list, because
a test that has passed must keep passing, and a line left behind would hide
the same failure should it come back.

Formal proofs
-------------

A proof is a SymbiYosys file in ``dv/formal/<unit>/``, and ``FORMAL_PROOFS``
lists them as ``name:file``. The unit is read first with its own assertions
left out, because the prover takes only immediate assertions and clocked
assertions of one expression. A small module (``*_fv_dut.sv``) sets the
configuration of the proof and brings out internal signals that lemmas need.
A second read adds the formal top (``*_fv_top.sv``) with the abstract
environment and its assumptions, and the property checker. Constants of a
run, such as the watched LPA, come from ``dv/formal/ppl_fv_anyconst.v``,
which Yosys reads as Verilog.

A proof file has a ``prove`` task, a ``bmc`` task, or both, and may add a
``cover`` task and a ``reach`` task. ``dv/formal/run_proof.sh`` runs the
``prove`` task, by k-induction or by PDR as its engine line says, and
otherwise the ``bmc`` task. A ``bmc`` task beside a ``prove`` task runs only
when the prove task ends undecided, and then only to report the depth that
the bounded pass holds to. The proof stays undecided. After a proof the
script runs the ``cover`` task, whose cover statements must all be reached,
and the ``reach`` task, which states one deep cover as an assertion of its
negation (``reach_*``) under the define ``PPL_FV_REACH``. The assertion must
fail, and its counterexample is the witness. A bounded engine finds such a
witness far sooner than cover mode does.

Each proof ends as proved, failed or undecided, and only proved passes. A
task that runs out of time, ends undecided or reaches no status leaves the
proof undecided, and a counterexample fails it. The line printed gives the
result, the method with its depth, the covers reached and the time, and for
a failure the step reached and the folder of the counterexample. The status
of each task is also kept in ``tasks`` in the proof's folder.

A proof listed as ``undecided`` is printed as ``XFAIL`` with its reason,
and counted apart in the totals, when its ``prove`` task (or its ``bmc`` task where it has no ``prove``
task) runs out of time or ends unknown, and every other task ends as it
would for a proof that passes: the bounded pass without failure, every
cover reached and the deep cover's witness found. A counterexample, a task
that ends in error, a cover not reached and a missing result fail
``make formal`` as they would for a proof that is not listed. A listed
proof that passes is printed as ``XPASS`` and fails the target, as a listed
test does.

Proofs that run on the bit-level engines of ABC (``abc pdr``, ``abc
bmc3``) map memories and cells to gates in their script and turn undefined
bits into free inputs, because the AIGER netlist that the engines read has
no undefined constants. A proof may also set its own configuration in a
small package (``dv/formal/ppl_fv_pkg.sv``) where ``PPL_CFG_FORMAL`` is
larger than the proof needs.

The property checkers also run in simulation. ``dv/formal/sim.f`` binds all
four into the top-level testbench, and each unit folder has a ``bind.f``
that the map, block manager and dump unit tests include. The energy unit's
test does not include its ``bind.f`` yet.

Synthesis and layout
--------------------

``syn/`` holds the constraints and the layout configuration. ``ppl.sdc``
defines the clock ``clk`` at 3.125 ns (320 MHz) and input and output delays
on every port, 40% of the period as maximum and 5% as minimum. The port
delays count from a virtual clock ``clk_port`` of the same period, whose
source latency stands for the insertion delay of the clock tree at the
registers beyond the ports. Without it the hold of each input is checked
against an ideal source, and hold repair in a unit with a deep clock tree
(300 to 900 ps at the slow corner in the units with many macros) runs out of
buffers.

One set of constraints serves both corners, and the timer applies each value
at every corner alike. The port clock therefore has a late and an early
source latency, and each check takes the one that makes it harder: input
setup and output hold see the late one, input hold and output setup the
early one. The early value lies below the tree of the smallest unit at the
fast corner, so no input hold is checked against a launch later than a fast
tree would make it. The price is pessimism at the slow corner, where input
hold is checked against a launch earlier than a slow tree can make it, and
hold repair buffers the inputs of units with deep trees accordingly. A path
from an input through logic to an output is launched late and captured
early, which leaves it 287.5 ps of logic at most.

.. list-table::
   :header-rows: 1
   :widths: 30 16 54

   * - Constraint
     - Value
     - Reason
   * - ``clk_port`` source latency, late
     - 312.5 ps
     - 10% of the period, the insertion delay of a slow tree
   * - ``clk_port`` source latency, early
     - 75 ps
     - below the tree of the dump engine at the fast corner (81 to 117 ps
       in its layouts, about half its slow-corner figure)
   * - setup uncertainty on ``clk`` and ``clk_port``
     - 100 ps
     - 50 ps of cycle jitter at the clock source and 50 ps for skew and
       on-chip variation that the tree and the corner libraries do not show
   * - hold uncertainty on ``clk`` and ``clk_port``
     - 40 ps
     - skew and on-chip variation only, because launch and capture are the
       same edge and see no cycle jitter

No timing derate is set. The kit has no on-chip variation data to derive
one from, and the margin for variation is already carried in the
uncertainty, so a derate beside it would count the same variation twice.
Before the clock tree is built, ``clk`` is given the late port latency as an
ideal latency, because the timer takes early and late values only on a
source latency. ``power_fail`` is a false path because it only feeds a
synchronizer. Synthesis reads ``ppl_synth.sdc``, which adds a false path
from ``rst_n`` because the reset net is not buffered until placement. The
layout times it.

Synthesis reads the RTL with ``PPL_SRAM_MACROS`` defined, so that the RAM
wrappers place the fakeram macros for every memory over 4,096 bits, and
stops on a memory of registers over that size. It takes the slow corner
Liberty files and the cells left unused from the layout configuration, as
the flow itself reads them from the platform, and the configuration from
``SYN_CFG`` as the ``Cfg`` parameter of the top. Results go to
``build/syn/<configuration>/<top>``.

``make synth`` reports two slacks for each top. The estimate includes the
wires, clock tree and buffers that layout will add, and the bare netlist
slack has none of them, so a net with a large fan-out that layout buffers can
make the second far worse than the first. In ``ppl_top`` every unit and the
DRAM arbiter keep their borders, so that each is counted alone. Logic is not
optimized across these borders, which matches the layout of one unit at a
time. The slack of a unit is that of the bare netlist at its own registers
and macro pins, given with the largest fan-out on that path, and the line
``ports`` covers the paths to the output ports.

``config.mk`` is the configuration of OpenROAD-flow-scripts for one unit at a
time on asap7, with the macros, the corners ``WC`` and ``BC`` and the
synthesized netlist as input. The flow runs with the router in place of
``openroad``. The register-file macros have a column of M4 pins along one
edge, 0.076 um from an M4 obstruction that leaves the strip beside the pins
open. The router lands its vias on these pins and their M4 enclosure then
breaks the spacing rules to the obstruction (21,749 violations in the write
buffer with 231 macros). The layout therefore reads copies of the two
register-file abstracts whose M4 obstruction covers the whole macro, as the
fakeram abstracts have it. ``macro_lef.awk`` makes them from the platform's
files into ``build/pnr/lef`` at each ``make pnr``. Macros are also placed
with a halo of 10 um, and ``pdn.tcl`` builds the power grid with its straps
and via stacks kept 6 um from every macro, with the standard-cell rows cut
as far. Hold repair aims 20 ps above zero (``HOLD_SLACK_MARGIN``), because it
works on wires estimated before detailed routing, and after a repair to zero
the routed map and register units were up to 10 ps short at the fast
corner. In the log writer, whose register-file macros are clocked about
270 ps ahead of the flops that take their read data, a repair to zero also
left one such path 1 ps short at the slow corner. The map unit aims 40 ps
above zero, because its routed clock tree reached the register of the
output ``delta[16]`` 20 ps sooner at the fast corner than the estimate did,
and with 20 ps that output missed hold by 0.0014 ps.

The repair after the clock tree stops at buffers for 20% of the instances,
so ``cts_hold.tcl`` repairs hold once more with a limit of 60%
(``POST_CTS_TCL``) in the two units where that is too few. The log writer's
tree reaches its registers about 620 ps after the clock pin at the slow
corner, so each input launched by the early port clock needs about 450 ps
of hold buffers there, and the first repair left inputs 424 ps short. Its
layout then holds some 81,000 hold buffers for 89,643 cells. In the map
unit a layout with the first repair to 40 ps alone left an output 12.6 ps
short, and the second repair adds about 16,800 buffers. The tool behind each
step is named in the README of the tools folder.

Layout sizes
------------

Units are laid out one at a time. A unit with more than 40,000 cells at
production size is laid out at ``PPL_CFG_LAYOUT``, which keeps the RTL and
the 8 channels and reduces the geometry to one die per channel, 256
superblocks and 512 write-buffer slots. ``PNR_REDUCED`` lists these units,
and ``make pnr`` takes the configuration from it.

The GC unit stays at production size although it exceeds 40,000 cells.
At the reduced size its slot tables fall to 4,096 bits or less, so the RAM
wrappers build them from registers and the unit grows. Most cells of the log
writer are its CRC engines on the 256-bit beat, and of recovery its read
queues and CRC engines, none of which depend on the geometry, so these two
shrink little. The energy unit depends only on the channel and stream
counts, which the layout configuration keeps, so it is laid out at
production size too.

.. list-table::
   :header-rows: 1
   :widths: 20 22 22 36

   * - Unit
     - Cells in ``ppl_top``, production
     - Cells as laid out
     - Laid out at
   * - ``ppl_blk``
     - 47,081
     - 34,076
     - layout size
   * - ``ppl_cmd``
     - 46,041
     - 37,557
     - layout size
   * - ``ppl_csr``
     - 7,803
     - 6,764
     - production
   * - ``ppl_dump``
     - 486
     - 461
     - production
   * - ``ppl_fop``
     - 134,881
     - 46,148
     - layout size
   * - ``ppl_gc``
     - 52,068
     - 52,984
     - production
   * - ``ppl_jrnl``
     - 104,785
     - 89,643
     - layout size
   * - ``ppl_map``
     - 29,966
     - 29,374
     - production
   * - ``ppl_nrg``
     - 66,838
     - 66,173
     - production
   * - ``ppl_rcv``
     - 132,042
     - 113,694
     - layout size
   * - ``ppl_wbuf``
     - 34,492
     - 33,768
     - production

The cells in ``ppl_top`` are those of the unit table of ``make synth``. The
cells as laid out are those of the synthesis that ``make pnr`` runs for
each unit, with the unit as its own top at the size it is
laid out at.

Gate-level test
---------------

``make gates`` synthesizes ``ppl_top`` at the test's configuration and runs
the top-level testbench on the netlist with the cell models of the kit and the
macro models of ``rtl/ppl_sram_models.f``. Every register and memory word
starts unknown, with no random start value, and the testbench assertion on
the control outputs checks that each one is known in every cycle after
reset. The netlist gets an unread parameter ``Cfg`` so that the
testbench's instance can set it. The run passes by the same rule as any
test. Its synthesis does not fail on negative slack, because the test
checks function only.

The netlist keeps the module and the ports of each unit, but the signals
inside the units, and those between the units in ``ppl_top``, become
numbered nets. The target therefore builds a file list of its own from
``dv/top/files.f`` and defines ``PPL_TB_GATES`` for the testbench, and the
run leaves out what names such signals:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Left out
     - Reason
   * - Cover points of ``ppl_tb_cover.sv`` other than 21, 33 and 34
     - They read signals inside ``ppl_top`` and its units
   * - Block manager checker (``dv/formal/blk``)
     - It takes the unit's ``Cfg`` parameter and a field of a struct port,
       and the netlist module has neither
   * - Energy unit checker (``dv/formal/nrg``)
     - It is bound into ``ppl_nrg_estimate``, which the netlist does not
       keep as a module

Every check on the ports still runs: the reference model, the read-back,
the protocol, reset and known-value assertions of ``tb.sv``, and the map
and dump checkers, which are bound to the ports of ``ppl_map`` and
``ppl_dump`` (``GATES_BINDS``). The packages of those two units are read
for the checkers' types. The RTL runs of ``make test`` are built as before,
without the define.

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
       if any failed. ``make coverage`` runs every test a second time in
       Verilator, which more than doubles the time of CI, so it stays
       outside CI until the suite fits the half hour. The wall time and exit status of each target are
       written to ``build/ci_times.txt``
   * - ``make lint``
     - Verilator with ``-Wall`` on each top, and slang, for every build of
       ``LINT_BUILDS``, after ``make format``, which fails on any RTL file
       that Verible's formatter would change
   * - ``make elab``
     - The synthesis lint on each top of ``ELAB_BUILDS``, which refuses
       latches, combinational loops, undriven and multiply driven nets
   * - ``make test``
     - Every unit test and every top-level test, each seed in its own folder,
       in parallel
   * - ``make test T="NAME ..."``
     - The named tests only
   * - ``make test SIM=verilator``
     - The same tests in the Verilator build
   * - ``make coverage``
     - The tests of ``COVERAGE_TESTS`` in the Verilator build with line,
       branch and user coverage (``SIM=verilator_cov``), their coverage
       files merged, then line and branch figures per folder of ``rtl/`` and
       for the whole RTL, and each cover point of the verification plan as
       hit or missed. Fails on a test failure, below 90% of lines or
       branches, on a missed cover point and on an exclusion that matches
       nothing. The missed lines and branches are listed in
       ``build/verilator_cov/missed.txt``
   * - ``make mutants``
     - Every row of the mutant table whose unit is in ``MUTANT_UNITS``, each
       on its own copy of the tree, in parallel, with a limit of
       ``MUTANT_TIMEOUT`` seconds (300) per run
   * - ``make synth``
     - Synthesis of ``ppl_top`` at ``PPL_CFG_PROD`` and the ASAP7 slow
       corner. Prints cells, macros, area, both slacks and the latest path,
       then one line per unit and the ten worst paths. ``SYN_CFG`` names
       another configuration of ``ppl_pkg`` and ``SYN_TOPS`` other tops,
       such as units. Outside CI
   * - ``make pnr PNR_UNIT=ppl_map``
     - Synthesis of one unit at its layout size, the layout flow with the
       router, a report of unrouted nets, router violations, ports without
       both a minimum and a maximum delay, and setup and hold slack at both
       corners, and the equivalence check of the routed netlist. Outside CI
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
       totals, and fails if a proof fails that ``dv/known_failures.txt``
       does not list as ``formal/NAME``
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
``tests.list`` is a test ``top/NAME`` that runs with ``+test=NAME`` and
every seed.

A run passes when the simulator exits with status 0, its output has a line
that begins with ``PASS`` and none that begins with ``FAIL``. A testbench
therefore ends with a ``PASS`` or ``FAIL`` line, calls ``$fatal`` on a
failure and counts cycles in a watchdog of its own. A missing simulator, a
compile error, a crash and a run over ``TEST_TIMEOUT`` seconds (900) fail.
The Verilator build randomizes every variable at start, so testbench
variables are given a value before they are read.

``make test`` prints one line per run (``PASS``, ``FAIL``, ``XFAIL`` or
``XPASS``), then ``known failures: N`` and last ``N passed, N failed``. It
fails if any run failed that is not listed in ``dv/known_failures.txt``. That
file holds one test name per line, followed by ``#`` and the reason. A listed
test that fails counts as a known failure, not as failed.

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
a failure the step reached and the folder of the counterexample. A proof
that does not pass and is listed in the known failures is printed as
``XFAIL`` with its reason and still counts in the totals, so it stays in
sight until it passes.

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
source latency of 10% of the period stands for the insertion delay of the
clock tree at the registers beyond the ports. Without it the hold of each
input is checked against an ideal source, and hold repair in a unit with a
deep clock tree (300 to 900 ps in the units with many macros) runs out of
buffers. Before the clock tree is built, ``clk`` is given the same latency as an
ideal latency. ``power_fail`` is a false path because it only feeds a
synchronizer. Synthesis reads
``ppl_synth.sdc``, which adds a false path from ``rst_n`` because the reset
net is not buffered until placement. The layout times it.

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
as far. Hold repair of the log writer aims 20 ps above zero
(``HOLD_SLACK_MARGIN``), because its register-file macros are clocked about
270 ps ahead of the flops that take their read data, and a repair to zero
left one such path 1 ps short at the slow corner. The tool behind each step
is named in the README of the tools folder.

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
shrink little.

.. list-table::
   :header-rows: 1
   :widths: 20 22 22 36

   * - Unit
     - Cells in ``ppl_top``, production
     - Cells as laid out
     - Laid out at
   * - ``ppl_blk``
     - 48,297
     - 33,927
     - layout size
   * - ``ppl_cmd``
     - 47,672
     - 37,510
     - layout size
   * - ``ppl_csr``
     - 8,020
     - 5,960
     - production
   * - ``ppl_dump``
     - 505
     - 461
     - production
   * - ``ppl_fop``
     - 134,583
     - 46,988
     - layout size
   * - ``ppl_gc``
     - 49,016
     - 46,602
     - production
   * - ``ppl_jrnl``
     - 93,259
     - 81,032
     - layout size
   * - ``ppl_map``
     - 29,778
     - 29,320
     - production
   * - ``ppl_nrg``
     - 27,545
     - 26,720
     - production
   * - ``ppl_rcv``
     - 117,065
     - 95,786
     - layout size
   * - ``ppl_wbuf``
     - 37,115
     - 35,264
     - production

The cells in ``ppl_top`` are those of the unit table of ``make synth``. The
cells as laid out are those of the synthesis that ``make pnr
PNR_UNIT=ppl_<unit>`` runs, with the unit as its own top at the size it is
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
test.

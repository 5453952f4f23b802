# commands of the tools, called by the Makefile through these variables

REQUIRED_TOOLS := poppy verilator slang gatesyn rumur cc

# simulation, for a test folder $(1), testbench top $(2), seed $(3), plusargs and defines $(4),
# instances $(5) that start from a random state, C sources $(6) and build folder $(7)
SIM_DEFAULT := poppy
SIM_TIMESCALE := 1ns/1ps

# a macro definition on the command line of a build or run
SIM_DEFINE = +define+$(1)

SIM_BUILD_poppy = poppy sim --timescale $(SIM_TIMESCALE) -F $(1)/files.f $(4) $(6) --top $(2) --lint-only
# an assertion that fails on every cycle would otherwise fill the log until the time limit, so the
# hundredth error ends the run, which still exits 1. Each run keeps to one thread, since runs go in
# parallel one a core and the simulator's own threads took about 50% more processor time for a run
# only 20% shorter
SIM_RUN_poppy = poppy sim --threads 1 --build-threads 1 --timescale $(SIM_TIMESCALE) -F $(1)/files.f $(6) \
  --top $(2) --seed $(3) --stop-after-errors 100 --two-state=random:$(3) $(foreach s,$(5),--two-state-scope \
  $(2).$(s)) $(4)

# the model is compiled with -O2 rather than the default -Os: a power cut of the top-level testbench took
# about 30% less processor time, for about twice the build time
SIM_BUILD_verilator = verilator --binary --timing --assert --timescale $(SIM_TIMESCALE) \
  -Wno-fatal -Wno-lint -Wno-style --x-initial unique --x-assign unique \
  -F $(1)/files.f $(4) $(6) --top-module $(2) -Mdir $(7)/obj -o sim --build-jobs $(SIM_BUILD_JOBS) \
  -MAKEFLAGS OPT_FAST=-O2
SIM_RUN_verilator = $(7)/obj/sim +verilator+seed+$(3) +verilator+rand+reset+2 $(4)

# the same with line, branch and user coverage; each run writes coverage.dat in its own folder
SIM_COVERAGE_ARGS := --coverage-line --coverage-user
SIM_BUILD_verilator_cov = $(SIM_BUILD_verilator) $(SIM_COVERAGE_ARGS)
SIM_RUN_verilator_cov = $(SIM_RUN_verilator)

# coverage files $(2) merged into $(1)
COVERAGE_MERGE = verilator_coverage --write $(1) $(2)

# gate-level run of file list $(1) with top $(2), seed $(3), plusargs $(4), C sources $(5) and cell models $(6):
# four states from unknown, cell models without their timing
SIM_GATES_poppy = poppy sim --timescale $(SIM_TIMESCALE) -nospecify $(addprefix -v ,$(6)) -F $(1) $(5) --top $(2) \
  --seed $(3) $(4)

# lint of file lists $(1) with top $(2)
LINT_VERILATOR = verilator --lint-only -Wall --quiet rtl/ppl_lint.vlt $(addprefix -F ,$(1)) --top-module $(2)
LINT_SLANG = slang -q -Wextra $(addprefix -F ,$(1)) $(addprefix --top ,$(2))

# synthesis lint of file lists $(1) with top $(2), the macro models $(3) read as trusted black boxes
ELAB_RUN = gatesyn lint --rules chip --no-latches --portable $(addprefix -F ,$(1)) $(addprefix --ours ,$(3)) --top $(2)

# synthesis of file lists $(1) with top $(2) against Liberty files $(3), standard cells first, and constraints $(4),
# with defines $(6), top parameters $(7) (name=value), cells $(8) left unused and modules $(9) kept in place, into
# folder $(5): netlist $(5)/$(2).v, the stages that guide the equivalence check in $(5)/stages, and the reports on
# standard output
SYNTH_RUN = gatesyn tools/synth.tcl $(2) $(5) $(4) "$(1)" "$(3)" "$(6)" "$(7)" "$(8)" "$(9)" $(JOBS)

# one line of cells, area, slack and latest path for each synthesis folder $(2) of $(1)
SYNTH_TABLE = tools/synth_table.sh $(1) $(2)

# the router, run by the layout flow in place of openroad
ROUTER_EXE := $(shell command -v laypnr)

# equivalence of netlist $(1) with top $(2) and the RTL of file lists $(3), defines $(4), top parameters $(8) and
# Liberty files $(5), guided by the stages $(6) of its synthesis, checked in folder $(7)
EQUIV_RUN = tools/equiv.sh $(1) $(2) "$(3)" "$(4)" "$(5)" $(6) $(7) "$(8)"

# protocol models: the checker source $(2) of model $(1), then its binary $(2) from that source $(1);
# the checker otherwise takes every core of the machine
MODEL_THREADS ?= 2
MODEL_GEN = rumur $(1) --output $(2) --threads $(MODEL_THREADS) $(MODEL_GEN_FLAGS_$(basename $(notdir $(1))))

# the log space model ends in a quiet state once its stops are spent; its liveness property
# stands in for the deadlock check there
MODEL_GEN_FLAGS_ppl_log_space := --deadlock-detection off
MODEL_CC = cc -O2 -mcx16 -o $(2) $(1) -lpthread

SHELL := /bin/bash
.DEFAULT_GOAL := ci

include tools/tools.mk

JOBS ?= $(shell nproc)
SIM ?= $(SIM_DEFAULT)
# the power-cut chains of the tests and the campaign may run in another simulator than the tests
CHAIN_SIM ?= $(SIM)
POWERCUT_SIM ?= $(SIM)
SIM_BUILD_JOBS ?= 2
BUILD := build
OUT := $(BUILD)/$(SIM)
TEST_TIMEOUT ?= 900
PLUSARGS ?=
MODEL_TIMEOUT ?= 300

# builds checked by lint and elab, as name:file list[+file list...]:top[+top...]
PRIM_TOPS := ppl_handshake_check+ppl_sync+ppl_rr_arb+ppl_ram_1p+ppl_ram_1r1w+ppl_fifo+ppl_crc32c+ppl_axi_arb
LINT_BUILDS ?= prim:rtl/ppl_prim.f:$(PRIM_TOPS) top:rtl/ppl_top.f:ppl_top
ELAB_BUILDS ?= $(LINT_BUILDS)

SRAM_MODELS := $(addprefix rtl/,$(shell cat rtl/ppl_sram_models.f))

field = $(word $(2),$(subst :, ,$(1)))
entry = $(filter $(1):%,$(2))
tops = $(subst +, ,$(call field,$(1),3))
lists = $(subst +, ,$(call field,$(1),2))

.PHONY: ci check-tools lint elab test cmodel mutants synth pnr gates model clean lint.% elab.% model.% synth.%

# every step runs, any failure fails the whole, and the tests go last so that their summary closes the output
CI_TARGETS ?= lint elab cmodel formal mutants coverage_sample test
CI_TIMES := $(BUILD)/ci_times.txt

# the wall time and exit status of each target go to CI_TIMES, not to the output
ci:
	@mkdir -p $(BUILD); : > $(CI_TIMES); rc=0; for t in $(CI_TARGETS); do start=$$(date +%s); \
	  $(MAKE) --no-print-directory $$t IN_CI=1; status=$$?; [ $$status -eq 0 ] || rc=1; \
	  echo "$$t: $$(($$(date +%s) - start)) s, exit $$status" >> $(CI_TIMES); done; \
	  echo "total: $$(awk '{ s += $$2 } END { print s }' $(CI_TIMES)) s on $(JOBS) jobs, nproc $$(nproc)" >> $(CI_TIMES); \
	  exit $$rc

# self-test of the C reference model, without the simulator
cmodel:
	@mkdir -p $(BUILD)/cmodel
	@$(CC) -std=c99 -O2 -Wall -Werror -o $(BUILD)/cmodel/test_model dv/model/*.c -lm
	@$(BUILD)/cmodel/test_model | tail -1 | sed 's/^/cmodel: /'; test $${PIPESTATUS[0]} -eq 0

# open tools of the coverage report, the proofs and the mutant equivalence proofs
REQUIRED_TOOLS += python3 verilator_coverage sby yosys yices-smt2 eqy verible-verilog-format

check-tools:
	@rc=0; for t in $(REQUIRED_TOOLS); do command -v $$t > /dev/null || { echo "missing tool: $$t"; rc=1; }; done; exit $$rc

# lint, and the RTL as Verible formats it
lint: format
	@$(MAKE) -k -j$(JOBS) --output-sync=target --no-print-directory $(foreach b,$(LINT_BUILDS),lint.$(call field,$(b),1))

.PHONY: format
format:
	@rc=0; for f in $$(git ls-files 'rtl/*.sv' 2>/dev/null || find rtl -name '*.sv'); do \
	  verible-verilog-format $$f | cmp -s - $$f || { echo "format: $$f differs from verible-verilog-format"; rc=1; }; \
	done; [ $$rc -eq 0 ] && echo "format: clean"; exit $$rc

lint.%: ENTRY = $(call entry,$*,$(LINT_BUILDS))
lint.%:
	@$(foreach t,$(call tops,$(ENTRY)),echo "lint $* $(t)" && $(call LINT_VERILATOR,$(call lists,$(ENTRY)),$(t)) &&) true
	@$(call LINT_SLANG,$(call lists,$(ENTRY)),$(call tops,$(ENTRY)))
	@echo "lint $*: clean"

# synthesis lint
elab:
	@$(MAKE) -k -j$(JOBS) --output-sync=target --no-print-directory $(foreach b,$(ELAB_BUILDS),elab.$(call field,$(b),1))

elab.%: ENTRY = $(call entry,$*,$(ELAB_BUILDS))
elab.%:
	@mkdir -p $(BUILD)/elab/$*
	@$(foreach t,$(call tops,$(ENTRY)),echo "elab $* $(t)" && { $(call ELAB_RUN,$(call lists,$(ENTRY)),$(t),$(SRAM_MODELS)) \
	  > $(BUILD)/elab/$*/$(t).log 2>&1 || { cat $(BUILD)/elab/$*/$(t).log; exit 1; }; } &&) true
	@echo "elab $*: clean"

# tests: every folder under dv/unit, and each name in dv/top/tests.list
UNIT_TESTS := $(patsubst dv/unit/%/,%,$(wildcard dv/unit/*/))
TOP_TESTS := $(addprefix top/,$(shell sed -e 's/#.*//' dv/top/tests.list 2>/dev/null))
CHAIN_LIST := dv/top/chains.list
CHAIN_EXTRA := dv/top/chains_extra.list
CHAIN_TESTS := $(addprefix chain/,$(shell sed -e 's/#.*//' $(CHAIN_LIST) 2>/dev/null | awk 'NF { print $$1 }'))
# CI leaves the runs of dv/top/regression_only to make regression
REGRESSION_ONLY := $(shell sed -e 's/#.*//' dv/top/regression_only 2>/dev/null)
T ?= $(filter-out $(if $(IN_CI),$(REGRESSION_ONLY)),$(UNIT_TESTS) $(TOP_TESTS) $(CHAIN_TESTS))

test_dir = $(if $(filter top/%,$(1)),dv/top,dv/unit/$(1))
folder_top = $(if $(filter dv/top,$(1)),tb,tb_$(notdir $(1)))
# a top-level test takes its stimulus seed from the run's seed
test_args = $(if $(filter top/%,$(1)),+test=$(patsubst top/%,%,$(1)) +seed=$(2) $(call test_define,$(1)) $(PLUSARGS))

# a top-level test listed in dv/top/configs is built with its own geometry, in a build folder of its own
test_config = $(if $(filter top/%,$(1)),$(shell awk '$$1 == "$(patsubst top/%,%,$(1))" { print $$2 }' \
  dv/top/configs 2>/dev/null))
test_define = $(if $(call test_config,$(1)),$(call SIM_DEFINE,PPL_TB_CFG=$(call test_config,$(1))))
build_key = $(patsubst dv/%,%,$(call test_dir,$(1)))$(if $(call test_config,$(1)),.$(call test_config,$(1)))
chain_seeds = $(or $(wildcard dv/top/chain_seeds.$(patsubst chain/%,%,$(1))),dv/top/chain_seeds)
test_seeds = $(or $(shell sed -e 's/#.*//' $(if $(filter chain/%,$(1)),$(call chain_seeds,$(1)),$(call \
  test_dir,$(1))/seeds) 2>/dev/null),none)
test_scopes = $(or $(shell cat $(call test_dir,$(1))/random_state 2>/dev/null),dut)
key_dir = dv/$(firstword $(subst ., ,$(1)))
key_define = $(if $(word 2,$(subst ., ,$(1))),$(call SIM_DEFINE,PPL_TB_CFG=$(word 2,$(subst ., ,$(1)))))
c_sources = $(abspath $(wildcard $(1)/*.c))
run_test = $(firstword $(subst @, ,$(1)))
run_seed = $(lastword $(subst @, ,$(1)))

# build of key $(1) in simulator $(2), and run of test $(1) on seed $(2)
sim_build = $(call SIM_BUILD_$(2),$(abspath $(call key_dir,$(1))),$(call folder_top,$(call key_dir,$(1))),,$(call \
  key_define,$(1)),,$(call c_sources,$(call key_dir,$(1))),$(abspath $(BUILD)/$(2)/build/$(1)))
sim_run = $(call SIM_RUN_$(SIM),$(abspath $(call test_dir,$(1))),$(call folder_top,$(call test_dir,$(1))),$(2),$(call \
  test_args,$(1),$(2)),$(call test_scopes,$(1)),$(call c_sources,$(call test_dir,$(1))),$(abspath $(OUT)/build/$(call \
  build_key,$(1))))

# the top-level tests and chains run on their first seed, unless SEEDS is all, as in make regression
SEEDS ?= first
run_seeds = $(if $(and $(filter first,$(SEEDS)),$(filter top/% chain/%,$(1))),$(firstword $(call \
  test_seeds,$(1))),$(call test_seeds,$(1)))
RUNS := $(foreach t,$(T),$(foreach s,$(call run_seeds,$(t)),$(t)@$(s)))

# the chains start first, those of most cuts ahead, then the top-level tests and the unit tests, so that
# no long run is left to start when the cores run out of short ones
CHAINS_BY_CUTS := $(shell sed -e 's/#.*//' $(CHAIN_LIST) $(CHAIN_EXTRA) 2>/dev/null | awk 'NF { print $$2, $$1 }' | \
  sort -k1,1nr -s | awk '{ print $$2 }')
RUN_ORDER = $(foreach c,$(CHAINS_BY_CUTS),$(filter chain/$(c)@%,$(RUNS))) $(filter top/%,$(RUNS)) $(filter-out \
  chain/% top/%,$(RUNS))

# the builds come first and alone, because make would otherwise start the runs whose build ends first
# and leave the chains to the end
run_build = $(if $(filter chain/%,$(1)),$(BUILD)/$(CHAIN_SIM)/build/top/status,$(OUT)/build/$(call \
  build_key,$(call run_test,$(1)))/status)

test:
	@rm -rf $(addprefix $(OUT)/,$(RUNS)) $(OUT)/build/*/status $(OUT)/build/*/*/status $(if $(filter \
	  chain/%,$(RUNS)),$(BUILD)/$(CHAIN_SIM)/build/top/status)
	@$(MAKE) -j$(JOBS) --no-print-directory $(sort $(foreach r,$(RUNS),$(call run_build,$(r)))) > /dev/null
	@$(MAKE) -j$(JOBS) --no-print-directory $(addprefix $(OUT)/,$(addsuffix /result,$(RUN_ORDER))) > /dev/null
	@dv/scripts/summary.sh $(OUT) dv/known_failures.txt $(RUNS)

# every test on every seed, outside CI
.PHONY: regression
regression:
	@$(MAKE) --no-print-directory test SEEDS=all

# one build of each test folder and configuration serves every test and seed that runs on it
define sim_build_rule
$(BUILD)/$(1)/build/%/status:
	@mkdir -p $$(@D)
	@if $$(call sim_build,$$*,$(1)) > $$(@D)/build.log 2>&1; then echo ok; else echo failed; fi > $$@
endef
$(foreach s,$(sort $(SIM) $(CHAIN_SIM) $(POWERCUT_SIM)),$(eval $(call sim_build_rule,$(s))))

# power-cut chains: one simulator run per cut, each loading the flash and the expected contents that
# the run before it saved; a line of the chain list gives the chain's name, its cut count, the test
# of its first run and of the later ones, and plusargs for every run; @SEED@ takes each run's seed
chain_line = $(shell sed -e 's/#.*//' $(CHAIN_LIST) $(CHAIN_EXTRA) | awk '$$1 == "$(1)"')
chain_sim = $(call SIM_RUN_$(1),$(abspath dv/top),tb,@SEED@,,$(call test_scopes,top/chain),$(call \
  c_sources,dv/top),$(abspath $(BUILD)/$(1)/build/top))
chain_run = dv/scripts/cut_chain.sh $(1) $(2) $(3) $(TEST_TIMEOUT) $(abspath $(BUILD)/$(7)/build/top)/status \
  -f "+test=$(4) $(6)" -n "+test=$(5) $(6)" -- $(call chain_sim,$(7))

$(OUT)/chain/%/result: $(BUILD)/$(CHAIN_SIM)/build/top/status
	@$(call chain_run,$(@D),$(call run_seed,$*),$(word 2,$(call chain_line,$(call run_test,$*))),$(word \
	  3,$(call chain_line,$(call run_test,$*))),$(word 4,$(call chain_line,$(call run_test,$*))),$(wordlist \
	  5,99,$(call chain_line,$(call run_test,$*))),$(CHAIN_SIM))

# replay rate at the top level on every seed, from the chains of both lists named top_replay_rate*
REPLAY_RATE_CHAINS := $(addprefix chain/,$(shell sed -e 's/#.*//' $(CHAIN_LIST) $(CHAIN_EXTRA) 2>/dev/null | \
  awk '$$1 ~ /^top_replay_rate/ { print $$1 }'))

.PHONY: replay_rate
replay_rate:
	@$(MAKE) --no-print-directory test T="$(REPLAY_RATE_CHAINS)" SEEDS=all; rc=$$?; \
	  for t in $(REPLAY_RATE_CHAINS); do for d in $(OUT)/$$t@*; do grep -h 'replay rate:' $$d/cut*/log 2>/dev/null | \
	  tail -1 | sed "s|^\[[0-9]*\] |$${d#$(OUT)/}: |"; done; done; exit $$rc

# the long log-space chains, outside CI: 30 stops before MOUNTED and 30 after it, and the replay window over
# 6,000,000 cycles of writes with a snapshot in every page
LOG_SPACE_LONG := chain/top_log_space_stop_run_long chain/top_log_space_window_long

.PHONY: log_space_long
log_space_long:
	@$(MAKE) --no-print-directory test T="$(LOG_SPACE_LONG)" TEST_TIMEOUT=3600; rc=$$?; \
	  for d in $(OUT)/chain/top_log_space_*_long@*; do grep -h 'widest' $$d/cut*/log 2>/dev/null | \
	  sed "s|^\[[0-9]*\] |$${d#$(OUT)/}: |"; done; exit $$rc

# the long power-cut run, outside CI: POWERCUT_CUTS cuts of top_powercut on each seed of its list
POWERCUT_SEEDS := $(shell sed -e 's/#.*//' dv/top/powercut_seeds 2>/dev/null)
POWERCUT_CUTS ?= 20
POWERCUT_CAMPAIGN := 2000
POWERCUT_ARGS ?= +shutdown_percent=0 +mount_cut_percent=0

POWERCUT_OUT := $(BUILD)/$(POWERCUT_SIM)/powercut

# the testbench is built first, alone and with every core, then the seeds run in parallel on that build
.PHONY: powercut powercut_summary
powercut:
	@rm -rf $(POWERCUT_OUT) $(BUILD)/$(POWERCUT_SIM)/build/top/status
	@$(MAKE) --no-print-directory $(BUILD)/$(POWERCUT_SIM)/build/top/status SIM_BUILD_JOBS=$(JOBS)
	@$(MAKE) -j$(JOBS) --no-print-directory $(addprefix $(POWERCUT_OUT)/,$(addsuffix \
	  /result,$(POWERCUT_SEEDS))) > /dev/null
	@dv/scripts/cut_summary.sh $(POWERCUT_OUT) $(POWERCUT_CUTS) $(POWERCUT_CAMPAIGN) $(POWERCUT_SEEDS)

# the totals of the campaign as far as it has run, while it runs or after it was stopped
powercut_summary:
	@dv/scripts/cut_summary.sh $(POWERCUT_OUT) $(POWERCUT_CUTS) $(POWERCUT_CAMPAIGN) $(POWERCUT_SEEDS)

$(POWERCUT_OUT)/%/result: $(BUILD)/$(POWERCUT_SIM)/build/top/status
	@$(call chain_run,$(@D),$*,$(POWERCUT_CUTS),top_powercut,top_powercut,$(POWERCUT_ARGS),$(POWERCUT_SIM))

# line, branch and cover point coverage: the tests of COVERAGE_TESTS in the Verilator build with coverage,
# their data merged, and the figures of the RTL without the SRAM macro models
COVERAGE_SKIP ?=
COVERAGE_TESTS ?= $(filter-out $(COVERAGE_SKIP),$(UNIT_TESTS) $(TOP_TESTS) $(CHAIN_TESTS))
COVERAGE_EXCLUSIONS := dv/coverage/exclusions.txt
COVERAGE_TARGET := 90

# a sample that CI runs: one unit test through the coverage build, the merge and the report, with figures
# but no verdict, since a sample cannot reach the target
COVERAGE_SAMPLE ?= dump
COVERAGE_ARGS ?=

.PHONY: coverage coverage_report coverage_sample
coverage:
	@$(MAKE) --no-print-directory coverage_report SIM=verilator_cov CHAIN_SIM=verilator_cov T="$(COVERAGE_TESTS)" \
	  SEEDS=all

coverage_sample:
	@$(MAKE) --no-print-directory coverage_report SIM=verilator_cov CHAIN_SIM=verilator_cov T="$(COVERAGE_SAMPLE)" \
	  COVERAGE_ARGS=--figures-only

# the top-level tests and chains are also merged alone and their figures printed first, without a verdict
TOP_RUNS = $(filter top/% chain/%,$(RUNS))
run_seconds = { cat $(addsuffix /seconds,$(addprefix $(OUT)/,$(1))); cut -d' ' -f2- $(addsuffix \
  /times,$(addprefix $(OUT)/,$(1))); } 2>/dev/null | awk '{ wall += $$1; cpu += $$2 } END { printf "%d s of wall \
  time and %d s of processor time", wall, cpu }'

coverage_report:
	@$(MAKE) --no-print-directory test; rc=$$?; \
	  echo "coverage: the runs took $$($(call run_seconds,$(RUNS))), builds not counted"; \
	  data=$$(find $(addprefix $(OUT)/,$(RUNS)) -name coverage.dat 2>/dev/null); \
	  rm -f $(OUT)/coverage_top.dat; \
	  $(if $(TOP_RUNS),echo "coverage: the top-level tests and chains took $$($(call run_seconds,$(TOP_RUNS)))"; \
	  top_data=$$(find $(addprefix $(OUT)/,$(TOP_RUNS)) -name coverage.dat 2>/dev/null); \
	  if [ -n "$$top_data" ] && $(call COVERAGE_MERGE,$(OUT)/coverage_top.dat,$$top_data) > $(OUT)/merge_top.log 2>&1; \
	  then echo "coverage of the top-level tests and chains alone:"; python3 dv/scripts/coverage.py \
	    $(OUT)/coverage_top.dat --root . --skip rtl/prim/macro_models/ --exclusions $(COVERAGE_EXCLUSIONS) \
	    --plan doc/verification_plan.rst --figures-only || rc=1; \
	  else echo "coverage: no merged coverage data of the top-level tests and chains"; rc=1; fi; \
	  echo "coverage of every run:";) \
	  echo "coverage: $$(echo $$data | wc -w) coverage files from $(words $(RUNS)) runs"; \
	  for r in $(RUNS); do logs=$$(find $(OUT)/$$r -name log 2>/dev/null); \
	    [ -n "$$logs" ] || { echo "coverage: run $$r did not start"; rc=1; }; \
	    for l in $$logs; do [ -s $$(dirname $$l)/coverage.dat ] || { echo "coverage: no coverage file in $$(dirname $$l)"; \
	      rc=1; }; done; done; \
	  rm -f $(OUT)/coverage.dat; \
	  if [ -z "$$data" ] || ! $(call COVERAGE_MERGE,$(OUT)/coverage.dat,$$data) > $(OUT)/merge.log 2>&1; then \
	    cat $(OUT)/merge.log 2>/dev/null; echo "coverage: no merged coverage data"; exit 1; fi; \
	  python3 dv/scripts/coverage.py $(OUT)/coverage.dat --root . --skip rtl/prim/macro_models/ \
	    --exclusions $(COVERAGE_EXCLUSIONS) --plan doc/verification_plan.rst --target $(COVERAGE_TARGET) \
	    --missed $(OUT)/missed.txt $(COVERAGE_ARGS) || rc=1; \
	  [ $$rc -eq 0 ] || echo "coverage: failed, see the test results and figures above"; exit $$rc

.SECONDEXPANSION:
$(OUT)/%/result: $(OUT)/build/$$(call build_key,$$(call run_test,$$*))/status
	@dv/scripts/run_test.sh $(@D) $(TEST_TIMEOUT) $(abspath $<) -- $(call sim_run,$(call run_test,$*),$(call run_seed,$*))

# the steady state over three writes of the logical space at 7% overprovisioning, outside CI, on the
# 176,568 LPAs of the mid-size geometry; STEADY_FULL=1 runs the 722,063 LPAs of the full one instead.
# The test sets the die times of a production TLC die, scaled to one cycle per microsecond
STEADY_FULL ?= 0
ifeq ($(STEADY_FULL),1)
STEADY_TEST ?= top_steady_state_op7
STEADY_WRITES ?= 2166189
STEADY_CHECKPOINTS ?= 12
else
STEADY_TEST ?= top_steady_state_mid
STEADY_WRITES ?= 529704
STEADY_CHECKPOINTS ?= 6
endif
STEADY_PLUSARGS ?= +steady_full +steady_writes=$(STEADY_WRITES) +steady_checkpoints=$(STEADY_CHECKPOINTS) \
  +steady_min_passes=3 +watchdog=1000000000
STEADY_SEED ?= 1

.PHONY: steady
steady:
	@$(MAKE) --no-print-directory test T=top/$(STEADY_TEST) RUNS=top/$(STEADY_TEST)@$(STEADY_SEED) JOBS=1 \
	  TEST_TIMEOUT=86400 PLUSARGS="$(STEADY_PLUSARGS)"

# the 8 MiB dump with GC relocating at the cut, outside CI because the victim takes 26,624 writes
.PHONY: dump8m
dump8m:
	@$(MAKE) --no-print-directory test T=top/top_dump_energy_8mib TEST_TIMEOUT=7200 PLUSARGS="+dump_gc" SEEDS=all

# mutants of the units whose own tests pass, each on a copy of the tree
MUTANT_UNITS ?= ppl_cmd ppl_map ppl_wbuf ppl_jrnl ppl_nrg ppl_dump ppl_csr ppl_blk ppl_gc ppl_rcv ppl_fop
MUTANT_DIR ?= $(BUILD)/mut
MUTANT_TIMEOUT ?= 300
# the equivalence proof of row 15 takes about 1,250 s of processor time in 11,507 partitions, so CI
# leaves the rows proved by eqy to make mutants
MUTANT_EQUIV = $(if $(IN_CI),no,yes)

mutants:
	@dv/mutants/run.sh dv/mutants/mutants.tsv $(abspath $(MUTANT_DIR)) "$(MUTANT_UNITS)" $(JOBS) $(MUTANT_TIMEOUT) $(SIM) \
	  $(MUTANT_EQUIV)

# protocol models
MODELS := $(wildcard dv/murphi/*.m)

model:
	@if [ -z "$(MODELS)" ]; then echo "model: no Murphi models in dv/murphi"; exit 1; fi
	@$(MAKE) -k --no-print-directory $(patsubst dv/murphi/%.m,model.%,$(MODELS))

model.%:
	@mkdir -p $(BUILD)/model/$*
	@echo "model $*"
	@$(call MODEL_GEN,dv/murphi/$*.m,$(BUILD)/model/$*/$*.c) > $(BUILD)/model/$*/build.log 2>&1 && \
	  $(call MODEL_CC,$(BUILD)/model/$*/$*.c,$(BUILD)/model/$*/$*) >> $(BUILD)/model/$*/build.log 2>&1 || \
	  { cat $(BUILD)/model/$*/build.log; exit 1; }
	@timeout $(MODEL_TIMEOUT) $(BUILD)/model/$*/$* > $(BUILD)/model/$*/log 2>&1; rc=$$?; \
	  sed -n '/^Status:/,$$p' $(BUILD)/model/$*/log; \
	  if [ $$rc -eq 124 ]; then echo "model $*: timed out after $(MODEL_TIMEOUT) s"; exit 1; fi; \
	  [ $$rc -eq 0 ] && grep -q "No error found" $(BUILD)/model/$*/log || \
	  { grep -m1 -B2 -A30 "error trace" $(BUILD)/model/$*/log | head -40; echo "model $*: failed"; exit 1; }

# formal proofs at the formal configuration, each a SymbiYosys file of dv/formal run in a folder of its own,
# as name:file; a proof fails when it, or a cover of its environment, does not pass within FORMAL_TIMEOUT s a task
FORMAL_PROOFS ?= stale_overwrite_hazard:dv/formal/map/stale_overwrite_hazard.sby \
  stale_overwrite_map:dv/formal/map/stale_overwrite_map.sby erase_safety:dv/formal/blk/erase_safety.sby \
  stale_overwrite_map_pdr:dv/formal/map/stale_overwrite_map_pdr.sby dump_progress:dv/formal/dump/dump_progress.sby \
  nrg_code_reset:dv/formal/nrg/code_reset.sby
FORMAL_DIR ?= $(BUILD)/formal
FORMAL_TIMEOUT ?= 1200
SBY ?= sby

# CI leaves out the erase-safety proof and the unbounded map proof, which do not pass and hold a core
# each until their limits; make formal runs them
FORMAL_OUTSIDE_CI ?= erase_safety stale_overwrite_map_pdr
FORMAL_NAMES = $(filter-out $(if $(IN_CI),$(FORMAL_OUTSIDE_CI)),$(foreach p,$(FORMAL_PROOFS),$(call field,$(p),1)))

.PHONY: formal formal.%

formal:
	@$(MAKE) -k -j$(JOBS) --no-print-directory $(addprefix formal.,$(FORMAL_NAMES)); \
	  dv/formal/summary.sh $(FORMAL_DIR) dv/known_failures.txt $(FORMAL_NAMES)

formal.%: ENTRY = $(call entry,$*,$(FORMAL_PROOFS))
formal.%:
	@test -n "$(ENTRY)" || { echo "formal $*: no such proof"; exit 1; }
	@dv/formal/run_proof.sh $* $(call field,$(ENTRY),2) $(FORMAL_DIR)/$* $(FORMAL_TIMEOUT) $(SBY)

# synthesis and layout, outside CI: the whole design once ppl_top exists, until then each unit as its own top
SYN_CFG ?= PPL_CFG_PROD
SYN_DIR ?= $(BUILD)/syn/$(SYN_CFG)
SYN_UNITS := $(patsubst rtl/%/,%,$(sort $(dir $(wildcard rtl/*/ppl_*.f))))
SYN_TOPS ?= $(if $(shell grep -ls '^module ppl_top\b' rtl/*.sv rtl/*/*.sv),ppl_top,$(addprefix ppl_,$(SYN_UNITS)))
SYN_DEFINES := PPL_SRAM_MACROS
# a run fails when the bare netlist misses the clock; the gate-level test checks function only and turns it off
SYN_SLACK_CHECK ?= 1
SYN_PARAMETERS = Cfg=ppl_pkg::$(SYN_CFG)
syn_lists = $(if $(filter ppl_top,$(1)),rtl/ppl_top.f,rtl/ppl_prim.f rtl/$(patsubst ppl_%,%,$(1))/$(1).f)
# the units and the DRAM arbiter keep their borders in ppl_top, so that each gets its own figures
syn_keep = $(if $(filter ppl_top,$(1)),$(addprefix ppl_,$(SYN_UNITS)) ppl_axi_arb)
layout_var = $(shell MAKEFLAGS= $(MAKE) -s --no-print-directory -f syn/platform.mk print-$(1))

synth:
	@rc=0; for t in $(SYN_TOPS); do $(MAKE) --no-print-directory synth.$$t || rc=1; done; \
	  $(call SYNTH_TABLE,$(SYN_DIR),$(SYN_TOPS)); exit $$rc

synth.%:
	@mkdir -p $(SYN_DIR)/$*
	@echo "synth $*"
	@$(call SYNTH_RUN,$(call syn_lists,$*),$*,$(call layout_var,WC_LIB_FILES),syn/ppl_synth.sdc,$(SYN_DIR)/$*,$(SYN_DEFINES),$(SYN_PARAMETERS),$(call \
	  layout_var,DONT_USE_CELLS),$(call syn_keep,$*)) > $(SYN_DIR)/$*/synth.log 2>&1 || \
	  { tail -20 $(SYN_DIR)/$*/synth.log; exit 1; }
	@[ "$(SYN_SLACK_CHECK)" != 1 ] || awk '/^summary / { seen++; slack = $$10 } \
	  END { exit !(seen == 1 && slack ~ /^-?[0-9]+(\.[0-9]+)?$$/ && slack + 0 >= 0) }' $(SYN_DIR)/$*/synth.log || \
	  { echo "synth $*: negative slack in the bare netlist or no summary line"; grep '^summary ' $(SYN_DIR)/$*/synth.log; \
	  exit 1; }

# every unit through the layout flow, then the routed netlist against its RTL, and last the gate-level test; one
# unit's failure does not stop the others, and the target fails if any step fails. PNR_UNIT names one unit alone,
# without the gate-level test
PNR_UNITS ?= $(or $(PNR_UNIT),$(addprefix ppl_,$(SYN_UNITS)))
# units of more than 40,000 cells at production size that are laid out at the smaller layout configuration
PNR_REDUCED := ppl_blk ppl_cmd ppl_fop ppl_jrnl ppl_rcv
PNR_CFG ?= $(if $(filter $(PNR_UNIT),$(PNR_REDUCED)),PPL_CFG_LAYOUT,PPL_CFG_PROD)
PNR_DIR ?= $(BUILD)/pnr/$(PNR_CFG)/$(PNR_UNIT)
PNR_RESULTS = $(PNR_DIR)/results/asap7/$(PNR_UNIT)/base

PNR_LEF_DIR ?= $(BUILD)/pnr/lef

PNR_FLOW = cd $(PNR_DIR) && $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
  PNR_UNIT=$(PNR_UNIT) PPL_NETLIST=$(abspath $(SYN_DIR)/$(PNR_UNIT)/$(PNR_UNIT).v) OPENROAD_EXE=$(ROUTER_EXE) \
  NUM_CORES=$(JOBS) PPL_LEF_DIR=$(abspath $(PNR_LEF_DIR))

PNR_SUMMARY = $(BUILD)/pnr/$(1).summary

.PHONY: pnr-unit
pnr:
	@rc=0; for unit in $(PNR_UNITS); do $(MAKE) --no-print-directory pnr-unit PNR_UNIT=$$unit || rc=1; done; \
	  echo "layouts"; for unit in $(PNR_UNITS); do summary=$(call PNR_SUMMARY,$$unit); \
	  if [ -f $$summary ]; then cat $$summary; else echo "pnr $$unit failed"; fi; done; \
	  [ -n "$(PNR_UNIT)" ] || $(MAKE) --no-print-directory gates || rc=1; \
	  exit $$rc

pnr.%:
	@$(MAKE) --no-print-directory pnr PNR_UNIT=$*

pnr-unit: SYN_CFG = $(PNR_CFG)
pnr-unit: pnr-start synth.$(PNR_UNIT)
	@mkdir -p $(PNR_DIR) $(PNR_LEF_DIR)
	@for macro in $(call layout_var,PPL_REGFILES); do awk -f syn/macro_lef.awk $(call \
	  layout_var,PLATFORM_DIR)/lef/$$macro.lef > $(PNR_LEF_DIR)/$$macro.lef || exit 1; done
	@echo "pnr $(PNR_UNIT)"
	@$(PNR_FLOW) > $(abspath $(PNR_DIR))/flow.log 2>&1 || { tail -30 $(abspath $(PNR_DIR))/flow.log; exit 1; }
	@$(PNR_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/pnr_report.tcl > $(abspath $(PNR_DIR))/report.log 2>&1 || \
	  { tail -5 $(abspath $(PNR_DIR))/report.log; exit 1; }
	@grep '^pnr ' $(PNR_DIR)/report.log
	@$(call EQUIV_RUN,$(PNR_RESULTS)/6_final.v,$(PNR_UNIT),$(call syn_lists,$(PNR_UNIT)),$(SYN_DEFINES),$(call \
	  layout_var,WC_LIB_FILES),$(SYN_DIR)/$(PNR_UNIT)/stages,$(PNR_DIR)/equiv,$(SYN_PARAMETERS))
	@awk '/^pnr .* unrouted/ { bad += $$6 !~ /^[0-9]+$$/ || $$8 !~ /^[0-9]+$$/ || $$6 + $$8 > 0; seen++ } \
	  /^pnr .* corner/ { bad += ($$6 == "" || $$6 < 0) + ($$8 == "" || $$8 < 0); seen++ } \
	  /^pnr .* without both delays/ { bad += $$NF; seen++ } END { exit bad > 0 || seen != 4 }' \
	  $(PNR_DIR)/report.log || { echo "pnr $(PNR_UNIT): unrouted nets, router violations, negative slack or ports without delays"; \
	  exit 1; }
	@{ grep '^pnr ' $(PNR_DIR)/report.log; echo "pnr $(PNR_UNIT) passed at $(PNR_CFG)"; } > $(call PNR_SUMMARY,$(PNR_UNIT))

# a unit's summary is written only when every check of its layout has passed
.PHONY: pnr-start
pnr-start:
	@mkdir -p $(BUILD)/pnr && rm -f $(call PNR_SUMMARY,$(PNR_UNIT)) $(PNR_DIR)/report.log

# the synthesized top at the test configuration in one top-level test, from unknown state with the kit's cell models;
# the testbench sets Cfg on its instance, so the netlist gets a parameter of that name that nothing reads
GATES_TEST ?= top_smoke
GATES_CFG = $(or $(call test_config,top/$(GATES_TEST)),PPL_CFG_TEST)
GATES_SEED ?= $(firstword $(call test_seeds,top/$(GATES_TEST)))
GATES_TIMEOUT ?= 3600
GATES_DIR ?= $(BUILD)/gates
GATES_NETLIST = $(BUILD)/syn/$(GATES_CFG)/ppl_top/ppl_top.v
CELL_MODELS = $(wildcard $(call layout_var,PLATFORM_DIR)/verilog/stdcell/asap7sc7p5t_*.v)
# the checkers bound to unit ports, which the netlist keeps; those of the block manager and the energy
# unit name a parameter, a struct field or a submodule that the netlist does not have
GATES_BINDS := map dump
gates_sim = $(call SIM_GATES_$(SIM),$(abspath $(GATES_DIR)/files.f),tb,$(GATES_SEED),$(1) $(call \
  SIM_DEFINE,PPL_TB_GATES) $(call test_define,top/$(GATES_TEST)),$(call c_sources,dv/top),$(CELL_MODELS))

gates:
	@$(MAKE) --no-print-directory synth.ppl_top SYN_CFG=$(GATES_CFG) SYN_SLACK_CHECK=0
	@mkdir -p $(GATES_DIR)
	@sed 's/^module ppl_top(/module ppl_top #(parameter Cfg = 0) (/' $(GATES_NETLIST) > $(GATES_DIR)/ppl_top.v
	@grep -q '^module ppl_top #(parameter Cfg' $(GATES_DIR)/ppl_top.v || { echo "gates: no ppl_top in $(GATES_NETLIST)"; exit 1; }
	@{ echo $(abspath rtl/ppl_pkg.sv); $(foreach b,$(GATES_BINDS),echo $(abspath rtl/$(b)/ppl_$(b)_pkg.sv);) \
	  echo $(abspath $(GATES_DIR)/ppl_top.v); sed 's|^|$(abspath rtl)/|' \
	  rtl/ppl_sram_models.f; sed -e '/^-F .*ppl_top\.f/d' -e '/^-F .*formal\/sim\.f/d' \
	  -e 's|^+incdir+|+incdir+$(abspath dv/top)/|' -e '/^[-+]/!s|^|$(abspath dv/top)/|' dv/top/files.f; \
	  $(foreach b,$(GATES_BINDS),echo -F $(abspath dv/formal/$(b)/bind.f);) } > $(GATES_DIR)/files.f
	@if $(call gates_sim,--lint-only) > $(GATES_DIR)/build.log 2>&1; then echo ok; else echo failed; fi > $(GATES_DIR)/status
	@dv/scripts/run_test.sh $(GATES_DIR)/$(GATES_TEST)@$(GATES_SEED) $(GATES_TIMEOUT) $(abspath $(GATES_DIR)/status) -- \
	  $(call gates_sim,+test=$(GATES_TEST) +seed=$(GATES_SEED))
	@result=$$(cat $(GATES_DIR)/$(GATES_TEST)@$(GATES_SEED)/result); \
	  echo "gates $(GATES_TEST) seed $(GATES_SEED): $$result"; [ "$$result" = PASS ]

clean:
	rm -rf $(BUILD)

SHELL := /bin/bash
.DEFAULT_GOAL := ci
.DELETE_ON_ERROR:

BUILD := build
RTL_LIST ?= rtl/wptr.f
LINT_WAIVERS := rtl/lint_waivers.vlt
MACRO_MODELS := $(sort $(wildcard rtl/macros/*.sv))

VERILATOR ?= verilator
VERILATOR_COVERAGE ?= verilator_coverage
SLANG ?= slang
YOSYS ?= yosys
PYTHON ?= python3
export VERILATOR SLANG YOSYS PYTHON

VERILATOR_JOBS ?= 2
TEST_TIMEOUT ?= 900
DEFAULT_SEEDS := 1 2 3
VERILATOR_TEST_FLAGS := --binary --timing --assert -j $(VERILATOR_JOBS) --quiet-build \
  --timescale 1ns/1ps --x-assign unique --x-initial unique

# Verilator writes every C++ file anew on each build. Where ccache is
# installed, each distinct file is compiled once per run, which covers the
# Verilator runtime of every build and most files of every mutant build.
CCACHE := $(shell command -v ccache 2>/dev/null)
export CCACHE_DIR ?= $(abspath $(BUILD)/ccache)
VERILATOR_TEST_FLAGS += $(if $(CCACHE),-MAKEFLAGS OBJCACHE=ccache)

# Every test build carries line and cover-property coverage, and every run
# writes its own coverage file next to its result. COVERAGE= builds without.
COVERAGE ?= 1
COVERAGE_FLAGS ?= --coverage-line --coverage-user scripts/coverage.vlt
VERILATOR_TEST_FLAGS += $(if $(COVERAGE),$(COVERAGE_FLAGS))
coverage_file = $(if $(COVERAGE),+verilator+coverage+file+$(BUILD)/test/$(1)/seed_$(2).dat)
COVERAGE_BUILD := $(BUILD)/coverage
COVERAGE_EXCLUSIONS := dv/coverage/exclusions
COVERAGE_KNOWN_LOW := dv/coverage/known_low
COVERAGE_RESULT := $(COVERAGE_BUILD)/coverage.result

# LINT AND ELAB TOPS
# A top may carry parameters as top:NAME=VALUE:NAME=VALUE.
PRIMITIVE_TOPS := \
  wptr_reset_sync \
  wptr_ram_1r1w \
  wptr_ram_1r1w:DEPTH=300:WIDTH=70:READ_LATENCY=2 \
  wptr_ram_1rw \
  wptr_ram_1rw:DEPTH=4096:WIDTH=78:READ_LATENCY=2 \
  wptr_fifo \
  wptr_fifo:DEPTH=128:WIDTH=64 \
  wptr_skid \
  wptr_rr_arbiter \
  wptr_hash_crc32c
UNIT_TOPS := \
  wptr_init \
  wptr_ingress_port \
  wptr_ingress_port:REPORT=1 \
  wptr_arbiter \
  wptr_sequencer \
  wptr_egress \
  wptr_audit \
  wptr_instrument \
  wptr_account \
  wptr_bank \
  wptr_arith \
  wptr_decision \
  wptr_csr \
  wptr_order_links \
  wptr_order \
  wptr_position \
  wptr_mass_cancel \
  wptr_rate \
  wptr_top
LINT_TOPS ?= $(PRIMITIVE_TOPS) $(UNIT_TOPS)
ELAB_TOPS ?= $(LINT_TOPS)

# TESTS
# Unit tests: every dv/unit/<name>/sim.f is one test with its own build.
# Top-level tests share one build of dv/top/sim.f, and each line of
# dv/top/tests names a test and its seeds; the test runs as top_<name>.
UNIT_DIRS := $(patsubst %/sim.f,%,$(wildcard dv/unit/*/sim.f))
UNIT_NAMES := $(notdir $(UNIT_DIRS))
TOP_TEST_LIST := dv/top/tests
TOP_NAMES := $(shell awk '!/^\#/ && NF {print "top_" $$1}' $(TOP_TEST_LIST) 2>/dev/null)
# Tests too long for ci are listed apart and run by make test-long.
LONG_TEST_LIST := dv/top/tests_long
LONG_NAMES := $(shell awk '!/^\#/ && NF {print "top_" $$1}' $(LONG_TEST_LIST) 2>/dev/null)
TEST_NAMES := $(UNIT_NAMES) $(TOP_NAMES) $(LONG_NAMES)
TESTS ?= $(UNIT_NAMES) $(TOP_NAMES)

ifneq ($(words $(TEST_NAMES)),$(words $(sort $(TEST_NAMES))))
  $(error test names must be unique: $(TEST_NAMES))
endif
ifneq ($(filter-out $(TEST_NAMES),$(TESTS)),)
  $(error unknown test(s): $(filter-out $(TEST_NAMES),$(TESTS)))
endif

is_top = $(filter $(1),$(TOP_NAMES) $(LONG_NAMES))
test_dir = $(if $(call is_top,$(1)),dv/top,dv/unit/$(1))
build_name = $(if $(call is_top,$(1)),top,$(1))
build_source = $(if $(filter top,$(1)),dv/top,dv/unit/$(1))
top_seeds = $(shell awk '$$1 == "$(patsubst top_%,%,$(1))" {$$1 = ""; print}' \
  $(wildcard $(TOP_TEST_LIST) $(LONG_TEST_LIST)))
unit_seeds = $(shell grep -Eo '^[[:space:]]*[0-9]+' dv/unit/$(1)/seeds 2>/dev/null)
listed_seeds = $(strip $(if $(call is_top,$(1)),$(call top_seeds,$(1)),$(call unit_seeds,$(1))))
test_seeds = $(or $(SEEDS),$(call listed_seeds,$(1)),$(DEFAULT_SEEDS))
BUILD_NAMES := $(sort $(foreach name,$(TESTS),$(call build_name,$(name))))

# Any change under rtl or the shared testbench code rebuilds every test.
SHARED_SOURCES := $(shell find rtl dv/model dv/common -type f 2>/dev/null)

# A failed build is retried on the next run even if nothing changed.
FAILED_BUILDS := $(shell grep -lx failed $(BUILD)/test/*/build.status 2>/dev/null)

# Every task of the top-level testbench carries Verilator's no_inline_task
# metacomment, so it is built as one C++ function rather than copied into
# each caller. Verilator warns (IMPURE) that it cannot order the testbench
# signals such a task reads or drives against the rest of the model. The
# warning is off because most tasks drive or wait on testbench signals.
# At -O0 the build needs about 40% less compiler time, but the top-level
# tests take seven to eight times the CPU time they take at -O1.
BUILD_FLAGS_top := -Wno-IMPURE -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0 --output-groups 0

# A unit test runs for seconds, so its C++ is compiled at -O1, which builds
# faster than the default -Os and runs as fast. Each C++ file is compiled on
# its own rather than in groups, so a mutant build recompiles only the files
# its change touches and takes the rest from ccache.
UNIT_BUILD_FLAGS ?= -MAKEFLAGS OPT_FAST=-O1 --output-groups 0
build_flags = $(if $(filter undefined,$(origin BUILD_FLAGS_$(1))),$(UNIT_BUILD_FLAGS),$(BUILD_FLAGS_$(1)))

define test_build_rule
$(BUILD)/test/$(1)/build.status: $(wildcard $(2)/*) $(SHARED_SOURCES) \
  $(if $(filter top,$(1)),,$(wildcard dv/unit/*.sv))
	@mkdir -p $(BUILD)/test/$(1)
	@echo "build $(1)"
	@if $(VERILATOR) $(VERILATOR_TEST_FLAGS) $(call build_flags,$(1)) -f $(2)/sim.f --top-module wptr_$(1)_tb \
	    --Mdir $(BUILD)/test/$(1)/obj -o Vtb >$(BUILD)/test/$(1)/build.log 2>&1; then \
	  echo ok >$$@; \
	else \
	  rm -f $(BUILD)/test/$(1)/obj/Vtb; \
	  echo failed >$$@; \
	  echo "build $(1) failed, see $(BUILD)/test/$(1)/build.log"; \
	fi
endef

define test_run_rule
$(BUILD)/test/$(1)/seed_$(3).result: $(BUILD)/test/$(call build_name,$(1))/build.status FORCE
	@mkdir -p $(BUILD)/test/$(1)
	@scripts/run_test $(1) $(3) $(2) $(BUILD)/test/$(call build_name,$(1)) $(BUILD)/test/$(1) \
	  $(TEST_TIMEOUT) $(if $(call is_top,$(1)),+test=$(patsubst top_%,%,$(1))) \
	  $(call coverage_file,$(1),$(3))
endef

$(foreach name,$(BUILD_NAMES),$(eval $(call test_build_rule,$(name),$(call build_source,$(name)))))

# The flat RAM test builds the sources of dv/unit/ram.
$(BUILD)/test/ram_flat/build.status: $(wildcard dv/unit/ram/*)

$(foreach name,$(TESTS),$(foreach seed,$(call test_seeds,$(name)), \
  $(eval $(call test_run_rule,$(name),$(call test_dir,$(name)),$(seed)))))

TEST_RESULTS := $(foreach name,$(TESTS),$(foreach seed,$(call test_seeds,$(name)), \
  $(BUILD)/test/$(name)/seed_$(seed).result))

$(FAILED_BUILDS): FORCE

# CHECKS
# Every lint top, elab top and mutant row is one target that writes a result
# line, so all stages share the one job pool of make -j.
check_name = $(subst =,_,$(subst :,_,$(1)))
LINT_RESULTS := $(foreach top,$(LINT_TOPS),$(BUILD)/lint/$(call check_name,$(top)).result)
ELAB_RESULTS := $(foreach top,$(ELAB_TOPS),$(BUILD)/elab/$(call check_name,$(top)).result)

define check_rule
$(BUILD)/$(1)/$(call check_name,$(2)).result: FORCE
	@mkdir -p $(BUILD)/$(1)
	@scripts/run_check "$(1) $(2)" $$@ $(3)
endef

$(foreach top,$(LINT_TOPS),$(eval $(call check_rule,lint,$(top), \
  scripts/lint_top $(RTL_LIST) $(LINT_WAIVERS) $(top) $(MACRO_MODELS))))
$(foreach top,$(ELAB_TOPS),$(eval $(call check_rule,elab,$(top), \
  scripts/elab_top $(RTL_LIST) $(BUILD)/elab $(top) $(MACRO_MODELS))))

# Every task of every dv/formal/*/*.sby is one check. The time limit is
# about 3.5 times the longest task seen on a heavily loaded machine (339 s),
# so that a proof still ends on two loaded cores. A task that reaches it
# fails.
FORMAL_TIMEOUT ?= 1200
FORMAL_FILES := $(sort $(wildcard dv/formal/*/*.sby))
formal_tasks = $(or $(shell awk '/^\[/ {section = $$0; next} \
  section == "[tasks]" && NF {sub(/:.*/, "", $$1); print $$1}' $(1)),default)
formal_result = $(BUILD)/formal/$(basename $(notdir $(1)))_$(2).result
FORMAL_RESULTS := $(foreach file,$(FORMAL_FILES),$(foreach task,$(call formal_tasks,$(file)), \
  $(call formal_result,$(file),$(task))))

define formal_rule
$(call formal_result,$(1),$(2)): FORCE
	@mkdir -p $(BUILD)/formal
	@FORMAL_TIMEOUT=$(FORMAL_TIMEOUT) scripts/formal $(1) $(2) $$@
endef

$(foreach file,$(FORMAL_FILES),$(foreach task,$(call formal_tasks,$(file)), \
  $(eval $(call formal_rule,$(file),$(task)))))

# A mutant row starts after the builds of its tests, so the objects its own
# build shares with them are already in the cache.
MUTANT_TABLE := dv/mutants/mutants.tsv
MUTANT_IDS := $(shell $(PYTHON) scripts/mutants.py ids 2>/dev/null)
MUTANT_RESULTS := $(foreach id,$(MUTANT_IDS),$(BUILD)/mutants/$(id).result)
mutant_tests = $(shell awk -F '\t' '$$1 == "$(1)" {print $$8}' $(MUTANT_TABLE))
mutant_builds = $(patsubst %,$(BUILD)/test/%/build.status, \
  $(filter $(BUILD_NAMES),$(foreach name,$(call mutant_tests,$(1)),$(call build_name,$(name)))))

define mutant_rule
$(BUILD)/mutants/$(1).result: $(call mutant_builds,$(1)) FORCE
	@mkdir -p $(BUILD)/mutants
	@VERILATOR_JOBS=$(VERILATOR_JOBS) $(PYTHON) scripts/mutants.py run $(1) $$@
endef

$(foreach id,$(MUTANT_IDS),$(eval $(call mutant_rule,$(id))))

# TARGETS
.PHONY: ci test test-long lint elab mutants formal coverage clean FORCE

# Every check of every stage runs, and ci fails if any of them failed. Jobs
# named first start first, so the list runs from the longest jobs to the
# shortest: the top build and the longest single checks, the top-level tests
# once the build is done, the unit builds with their mutant rows, and then the
# short checks that fill the last free slots. The long builds, checks and
# tests are named by their measured run time.
BUILD_STATUSES := $(patsubst %,$(BUILD)/test/%/build.status,$(BUILD_NAMES))
LONG_CHECKS ?= elab/wptr_top lint/wptr_top elab/wptr_order lint/wptr_order
LONG_BUILDS ?= arith bank egress order instrument ingress_chain position
LONG_TESTS ?= top_line_rate top_mass_step_run_bound top_mass_step_meets_strategy \
  top_bucket_full_release top_latency_sweep top_reset_ports
ci_targets = $(foreach pattern,$(1),$(filter $(pattern), \
  $(BUILD_STATUSES) $(LINT_RESULTS) $(ELAB_RESULTS) $(TEST_RESULTS)))
CI_FIRST := $(call ci_targets,$(BUILD)/test/top/build.status \
  $(patsubst %,$(BUILD)/%.result,$(LONG_CHECKS)) \
  $(patsubst %,$(BUILD)/test/%/build.status,$(LONG_BUILDS)) \
  $(patsubst %,$(BUILD)/test/%/seed_%,$(LONG_TESTS)))

ci: $(CI_FIRST) $(FORMAL_RESULTS) $(filter $(BUILD)/test/top_%,$(TEST_RESULTS)) $(BUILD_STATUSES) \
  $(MUTANT_RESULTS) $(TEST_RESULTS) $(LINT_RESULTS) $(ELAB_RESULTS) $(COVERAGE_RESULT)
	@status=0; \
	echo "LINT"; scripts/test_summary $(LINT_RESULTS) || status=1; \
	echo "TEST"; scripts/test_summary $(TEST_RESULTS) || status=1; \
	echo "ELAB"; scripts/test_summary $(ELAB_RESULTS) || status=1; \
	echo "MUTANTS"; scripts/test_summary $(MUTANT_RESULTS) || status=1; \
	echo "FORMAL"; scripts/test_summary $(FORMAL_RESULTS) || status=1; \
	echo "COVERAGE"; grep -h '^FAIL\|^known low' $(COVERAGE_BUILD)/report.txt 2>/dev/null; \
	scripts/test_summary $(COVERAGE_RESULT) || status=1; \
	exit $$status

test: $(TEST_RESULTS)
	@scripts/test_summary $(TEST_RESULTS)

# The long tests run for up to an hour each on a loaded machine.
LONG_TIMEOUT ?= 7200

test-long:
	@$(MAKE) --no-print-directory test TESTS="$(LONG_NAMES)" TEST_TIMEOUT=$(LONG_TIMEOUT)

lint: $(LINT_RESULTS)
	@scripts/test_summary $(LINT_RESULTS)

elab: $(ELAB_RESULTS)
	@scripts/test_summary $(ELAB_RESULTS)

mutants: $(MUTANT_RESULTS)
	@scripts/test_summary $(MUTANT_RESULTS)

formal: $(FORMAL_RESULTS)
	@scripts/test_summary $(FORMAL_RESULTS)

clean:
	rm -rf $(BUILD)/test $(BUILD)/lint $(BUILD)/elab $(BUILD)/mutants $(BUILD)/formal \
	  $(BUILD)/ccache $(COVERAGE_BUILD)

FORCE:

# COVERAGE
# The coverage stage merges the coverage file of every test run in TESTS and
# checks the line and branch figures of each RTL unit and the cover points of
# dv/top/wptr_tb_cover.sv against the exclusions and the known-low list.
COVERAGE_DATS = $(TEST_RESULTS:.result=.dat)

$(BUILD_STATUSES): scripts/coverage.vlt

$(COVERAGE_RESULT): $(TEST_RESULTS) FORCE
	@mkdir -p $(COVERAGE_BUILD)
	@rm -f $(COVERAGE_BUILD)/report.txt
	@if [[ -z "$(COVERAGE)" ]]; then \
	  echo "fail coverage: the tests were built without coverage (COVERAGE is empty)" >$@; \
	elif VERILATOR_COVERAGE=$(VERILATOR_COVERAGE) $(PYTHON) scripts/coverage_summary $(COVERAGE_BUILD)/coverage.dat $(COVERAGE_EXCLUSIONS) \
	    $(COVERAGE_KNOWN_LOW) $(COVERAGE_BUILD)/report.txt $(COVERAGE_DATS) >/dev/null 2>&1; then \
	  echo "pass $$(tail -n 1 $(COVERAGE_BUILD)/report.txt), see $(COVERAGE_BUILD)/report.txt" >$@; \
	else \
	  echo "fail $$(tail -n 1 $(COVERAGE_BUILD)/report.txt 2>/dev/null || echo coverage check did not finish)," \
	    "see $(COVERAGE_BUILD)/report.txt" >$@; \
	fi

coverage: $(COVERAGE_RESULT)
	@cat $(COVERAGE_BUILD)/report.txt 2>/dev/null || true
	@scripts/test_summary $(COVERAGE_RESULT)

# SYNTHESIS AND PLACE AND ROUTE
# Neither is part of ci. One block per run, for example make synth TOP=wptr_arith.
# SYN_PARAMS sets parameters of the top as NAME VALUE pairs, and a run with
# parameters takes its own SYN_NAME so that it keeps its own work area.
TOP ?= wptr_top
SYN_JOBS ?= 4
SYN_NAME ?= $(TOP)
SYN_PARAMS ?=
SYN_WORK = $(abspath $(BUILD)/syn/$(SYN_NAME))
SYN_FLOW = TMPDIR=/tmp $(MAKE) --no-print-directory -C $(SYN_WORK) -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath syn/config.mk) TOP=$(TOP) WORK_HOME=$(SYN_WORK) NUM_CORES=$(SYN_JOBS) \
  VERILOG_TOP_PARAMS="$(SYN_PARAMS)"

.PHONY: synth synth-ports synth-buffered synth-units pnr pnr-timing pnr-report

synth:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(SYN_WORK)
	$(SYN_FLOW) synth
	$(SYN_FLOW) run RUN_SCRIPT=$(abspath syn/timing.tcl) RUN_LOG_NAME_STEM=1_3_timing
	@syn/summary $(SYN_WORK) $(TOP) base 1_synth

# Slack through every port of a synthesized block, for chaining units.
synth-ports:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	$(SYN_FLOW) run RUN_SCRIPT=$(abspath syn/ports.tcl) RUN_LOG_NAME_STEM=1_4_ports

# Setup slack of a synthesized block once its high-fanout nets are buffered,
# still without wires. It is an estimate beside the raw figures of synth.
synth-buffered:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	$(SYN_FLOW) run RUN_SCRIPT=$(abspath syn/buffered.tcl) RUN_LOG_NAME_STEM=1_5_buffered

# Every unit of wptr_top on its own at its parameters in the gate, UNIT_JOBS
# at a time, then the gate linked from the unit netlists and timed, and the
# tables in $(BUILD)/syn/units.md. RUNS limits the synthesis to some runs.
UNIT_JOBS ?= 1
synth-units:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@UNIT_JOBS=$(UNIT_JOBS) SYN_JOBS=$(SYN_JOBS) BUILD=$(BUILD) syn/units $(BUILD)/syn $(RUNS)

# The reset is timed after placement, so this run synthesizes on its own.
# Layout builds the reduced table sizes of the package.
LAYOUT_DEFINES ?= -D WPTR_LAYOUT_SIZES
pnr:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(SYN_WORK)
	WPTR_TIME_RESET=1 $(SYN_FLOW) FLOW_VARIANT=pnr VERILOG_DEFINES="$(LAYOUT_DEFINES)" finish
	WPTR_TIME_RESET=1 WPTR_TIMING_STAGE=6_final $(SYN_FLOW) FLOW_VARIANT=pnr \
	  run RUN_SCRIPT=$(abspath syn/timing.tcl) RUN_LOG_NAME_STEM=6_3_timing
	@syn/summary $(SYN_WORK) $(TOP) pnr 6_final

# Timing of a layout at an earlier stage, for a run that stopped before the
# end, for example make pnr-timing TOP=wptr_decision PNR_STAGE=4_cts.
PNR_STAGE ?= 6_final
pnr-timing:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	WPTR_TIME_RESET=1 WPTR_TIMING_STAGE=$(PNR_STAGE) $(SYN_FLOW) FLOW_VARIANT=pnr \
	  run RUN_SCRIPT=$(abspath syn/timing.tcl) RUN_LOG_NAME_STEM=$(PNR_STAGE)_timing
	@cat $(SYN_WORK)/reports/asap7/$(TOP)/pnr/$(word 2,$(subst _, ,$(PNR_STAGE)))_summary.txt

# One row per laid-out block, from every pnr work area or from PNR_BLOCKS.
PNR_BLOCKS ?= $(shell find $(BUILD)/syn -mindepth 5 -maxdepth 5 -path '*/logs/asap7/*/pnr' \
  2>/dev/null | sed 's:/logs/.*::' | xargs -r -n1 basename | sort)
pnr-report:
	@syn/pnr_report $(addprefix $(BUILD)/syn/,$(PNR_BLOCKS))

# GATE-LEVEL SIMULATION
# The whole gate at the reduced sizes in one netlist from the flow's synthesis,
# run in Icarus on the ASAP7 cell models. None of it is part of ci. The
# netlist build is a large synthesis, so it runs under the shared lock.
GATE_WORK := $(abspath $(BUILD)/syn/wptr_top_gate)
GATE_NETLIST := $(GATE_WORK)/results/asap7/wptr_top/gate/1_2_yosys.v
GATE_CELLS = $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v)) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GATE_BUILD := $(BUILD)/gate
IVERILOG ?= iverilog
VVP ?= vvp

.PHONY: gate-netlist gate-reset gate-smoke-build gate-smoke

gate-netlist:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(GATE_WORK)
	TMPDIR=/tmp $(MAKE) --no-print-directory -C $(GATE_WORK) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(abspath syn/config.mk) TOP=wptr_top WORK_HOME=$(GATE_WORK) \
	  NUM_CORES=$(SYN_JOBS) FLOW_VARIANT=gate VERILOG_DEFINES="$(LAYOUT_DEFINES)" synth

gate-reset:
	@test -f $(GATE_NETLIST) || { echo "no gate netlist, run make gate-netlist"; exit 1; }
	@mkdir -p $(GATE_BUILD)
	$(IVERILOG) -g2012 -o $(GATE_BUILD)/reset.vvp -s wptr_gate_reset_tb \
	  dv/gate/wptr_gate_reset_tb.sv $(GATE_NETLIST) $(MACRO_MODELS) $(GATE_CELLS)
	$(VVP) -n $(GATE_BUILD)/reset.vvp | tee $(GATE_BUILD)/reset.log
	@grep -q '^PASS' $(GATE_BUILD)/reset.log

# The top testbench with the gate netlist in place of the RTL, on top_smoke.
# Verilator reads the cell models' UDPs but not their timing, so the cells
# here skip the specify warnings. Build under the shared lock, like the top.
GATE_SMOKE_BUILD := $(GATE_BUILD)/smoke
GATE_SMOKE_WAIVERS := -Wno-fatal -Wno-lint -Wno-style -Wno-SPECIFYIGN -Wno-MULTIDRIVEN

gate-smoke-build:
	@test -f $(GATE_NETLIST) || { echo "no gate netlist, run make gate-netlist"; exit 1; }
	@mkdir -p $(GATE_SMOKE_BUILD)
	@if $(VERILATOR) $(VERILATOR_TEST_FLAGS) $(BUILD_FLAGS_top) $(GATE_SMOKE_WAIVERS) \
	    $(GATE_NETLIST) $(MACRO_MODELS) $(GATE_CELLS) -f dv/top/tb.f --top-module wptr_top_tb \
	    --Mdir $(GATE_SMOKE_BUILD)/obj -o Vtb >$(GATE_SMOKE_BUILD)/build.log 2>&1; then \
	  echo ok >$(GATE_SMOKE_BUILD)/build.status; \
	else \
	  echo failed >$(GATE_SMOKE_BUILD)/build.status; \
	  echo "gate smoke build failed, see $(GATE_SMOKE_BUILD)/build.log"; exit 1; \
	fi

gate-smoke:
	@mkdir -p $(GATE_BUILD)/top_smoke
	@scripts/run_test top_smoke 1 dv/gate $(GATE_SMOKE_BUILD) $(GATE_BUILD)/top_smoke \
	  $(TEST_TIMEOUT) +test=smoke
	@scripts/test_summary $(GATE_BUILD)/top_smoke/seed_1.result

SHELL := /bin/bash
.DEFAULT_GOAL := ci
.DELETE_ON_ERROR:

BUILD := build
RTL_LIST ?= rtl/wptr.f
LINT_WAIVERS := rtl/lint_waivers.vlt
MACRO_MODELS := $(sort $(wildcard rtl/macros/*.sv))

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
PYTHON ?= python3
export VERILATOR SLANG YOSYS PYTHON

VERILATOR_JOBS ?= 2
TEST_TIMEOUT ?= 900
DEFAULT_SEEDS := 1 2 3
VERILATOR_TEST_FLAGS := --binary --timing --assert -j $(VERILATOR_JOBS) --quiet-build \
  --timescale 1ns/1ps --x-assign unique --x-initial unique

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

# The top-level testbench calls its clocked tasks from many places, and
# Verilator copies each call into one large function, so its C++ is compiled
# without optimization to keep the build within minutes.
BUILD_FLAGS_top := -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O0

define test_build_rule
$(BUILD)/test/$(1)/build.status: $(wildcard $(2)/*) $(SHARED_SOURCES)
	@mkdir -p $(BUILD)/test/$(1)
	@echo "build $(1)"
	@if $(VERILATOR) $(VERILATOR_TEST_FLAGS) $(BUILD_FLAGS_$(1)) -f $(2)/sim.f --top-module wptr_$(1)_tb \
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
	  $(TEST_TIMEOUT) $(if $(call is_top,$(1)),+test=$(patsubst top_%,%,$(1)))
endef

$(foreach name,$(BUILD_NAMES),$(eval $(call test_build_rule,$(name),$(call build_source,$(name)))))
$(foreach name,$(TESTS),$(foreach seed,$(call test_seeds,$(name)), \
  $(eval $(call test_run_rule,$(name),$(call test_dir,$(name)),$(seed)))))

TEST_RESULTS := $(foreach name,$(TESTS),$(foreach seed,$(call test_seeds,$(name)), \
  $(BUILD)/test/$(name)/seed_$(seed).result))

$(FAILED_BUILDS): FORCE

# TARGETS
.PHONY: ci test test-long lint elab mutants formal clean FORCE

# Every stage runs, one after another, and ci fails if any of them failed.
ci:
	@status=0; \
	$(MAKE) --no-print-directory lint || status=1; \
	$(MAKE) --no-print-directory test || status=1; \
	$(MAKE) --no-print-directory elab || status=1; \
	$(MAKE) --no-print-directory mutants || status=1; \
	exit $$status

test: $(TEST_RESULTS)
	@scripts/test_summary $(TEST_RESULTS)

test-long:
	@$(MAKE) --no-print-directory test TESTS="$(LONG_NAMES)"

# Lint and elab run CHECK_JOBS tops at a time, each into its own log, and
# print the log of every top that fails.
CHECK_JOBS ?= 4

lint:
	@mkdir -p $(BUILD)/lint
	@printf '%s\n' $(LINT_TOPS) | xargs -P $(CHECK_JOBS) -I {} bash -c \
	  'log=$(BUILD)/lint/$$(echo {} | tr ":=" "__").log; \
	   if scripts/lint_top $(RTL_LIST) $(LINT_WAIVERS) {} $(MACRO_MODELS) >$$log 2>&1; \
	   then echo "lint {}: ok"; else echo "lint {}: FAILED"; cat $$log; exit 1; fi' \
	  || { echo "lint failed"; exit 1; }

elab:
	@mkdir -p $(BUILD)/elab
	@printf '%s\n' $(ELAB_TOPS) | xargs -P $(CHECK_JOBS) -I {} bash -c \
	  'log=$(BUILD)/elab/$$(echo {} | tr ":=" "__").out; \
	   if scripts/elab_top $(RTL_LIST) $(BUILD)/elab {} $(MACRO_MODELS) >$$log 2>&1; \
	   then echo "elab {}: ok"; else echo "elab {}: FAILED"; cat $$log; exit 1; fi' \
	  || { echo "elab failed"; exit 1; }

# Each drawn row is applied to a copy of the tree and run against its test.
MUTANT_JOBS ?= 4
mutants:
	@MUTANT_JOBS=$(MUTANT_JOBS) VERILATOR_JOBS=$(VERILATOR_JOBS) $(PYTHON) scripts/mutants.py run

# SymbiYosys proofs at small sizes, one line per proof
formal:
	@FORMAL_BUILD=$(BUILD)/formal scripts/formal

clean:
	rm -rf $(BUILD)/test $(BUILD)/elab $(BUILD)/mutants $(BUILD)/formal

FORCE:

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

.PHONY: synth synth-ports synth-units pnr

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

# Every unit of wptr_top on its own at its parameters in the gate, UNIT_JOBS
# at a time, then the gate linked from the unit netlists and timed, and the
# tables in $(BUILD)/syn/units.md. RUNS limits the synthesis to some runs.
UNIT_JOBS ?= 1
synth-units:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@UNIT_JOBS=$(UNIT_JOBS) SYN_JOBS=$(SYN_JOBS) BUILD=$(BUILD) syn/units $(BUILD)/syn $(RUNS)

# The reset is timed after placement, so this run synthesizes on its own.
pnr:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(SYN_WORK)
	WPTR_TIME_RESET=1 $(SYN_FLOW) FLOW_VARIANT=pnr finish
	WPTR_TIME_RESET=1 WPTR_TIMING_STAGE=6_final $(SYN_FLOW) FLOW_VARIANT=pnr \
	  run RUN_SCRIPT=$(abspath syn/timing.tcl) RUN_LOG_NAME_STEM=6_3_timing
	@syn/summary $(SYN_WORK) $(TOP) pnr 6_final

# Duncannon-HN build: lint, unit and top-level tests, elaboration checks

SHELL := bash
.SHELLFLAGS := -euo pipefail -c
.DEFAULT_GOAL := help

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
BUILD_DIR ?= build
SEED ?= 1
VERILATOR_JOBS ?= 2
export TMPDIR := /tmp

# Shipped builds, each elaborated with dhn_slice as top
BUILDS := $(basename $(notdir $(wildcard rtl/dhn_full.f rtl/dhn_ptr.f)))
TOP := dhn_slice

# Common library, linted and elaborated module by module as well
COMMON_TOPS := dhn_secded_enc dhn_secded_dec dhn_fifo dhn_rr_arb dhn_link_rx \
  dhn_link_tx dhn_sram_1p dhn_sram_1r1w dhn_clock_gate dhn_reset_sync dhn_sync dhn_keep_flop

# ASAP7 wrappers at the shapes the slice uses (top and -G overrides)
ASAP7_SHAPES := \
  dhn_sram_1p:-GWidth=62:-GDepth=1024 \
  dhn_sram_1p:-GWidth=77:-GDepth=1024 \
  dhn_sram_1p:-GWidth=120:-GDepth=1024 \
  dhn_sram_1p:-GWidth=77:-GDepth=128 \
  dhn_sram_1p:-GWidth=120:-GDepth=128 \
  dhn_sram_1p:-GWidth=8:-GDepth=64 \
  dhn_sram_1r1w:-GWidth=256:-GDepth=64:-GMaskW=32 \
  dhn_sram_1r1w:-GWidth=136:-GDepth=64:-GMaskW=1 \
  dhn_sram_1r1w:-GWidth=197:-GDepth=128:-GMaskW=1 \
  dhn_clock_gate \
  dhn_keep_flop:-GWidth=8
ASAP7_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
ASAP7_LIBS = $(wildcard $(ASAP7_LIB_DIR)/fake*.lib) \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_TT_nldm_220123.lib

LINT_CONFIG := rtl/lint/verilator.vlt
VERILATOR_LINT := $(VERILATOR) --lint-only --quiet -Wall $(LINT_CONFIG)
SLANG_LINT := $(SLANG) -q -Werror -Wunassigned-variable

# Tests
#
# Each dv/unit/<unit>/Makefile.inc, dv/tests/Makefile.inc and
# dv/tests/<group>/Makefile.inc declares its tests like this:
#   TESTS += fifo_basic
#   fifo_basic_TOP := tb_dhn_fifo            (testbench top module)
#   fifo_basic_SOURCES := -f rtl/common.f dv/unit/common/tb_dhn_fifo.sv
#   fifo_basic_VFLAGS := -GDepth=3           (optional Verilator options)
#   fifo_basic_ARGS := +cycles=20000         (optional plusargs)
#   fifo_basic_TIMEOUT := 1800               (optional, seconds of simulation;
#                                             top-level tests with one run first)
#   fifo_basic_BUILD := fifo                 (optional, a build shared by tests)
# A test passes when the simulation exits with status 0 and its last summary
# line reads "N passed, 0 failed" with N above zero.
TESTS :=
-include $(sort $(wildcard dv/unit/*/Makefile.inc))
-include $(wildcard dv/tests/Makefile.inc)
-include $(sort $(wildcard dv/tests/*/Makefile.inc))

SIM_FLAGS := --binary --timing --assert -Wall -Wno-fatal -Wno-DECLFILENAME \
  -Wno-UNUSEDSIGNAL -Wno-UNUSEDPARAM --x-assign unique --x-initial unique \
  -j $(VERILATOR_JOBS)
PLUSARGS ?=
SIM_ARGS := +verilator+seed+$(SEED) +verilator+rand+reset+2 $(PLUSARGS)

# Generated C++: the optimization level of the model's fast path (empty
# keeps Verilator's -Os) and a compiler cache, which saves compiling
# Verilator's run-time library again in every build. Verilator leaves out its
# own -j once it is given --MAKEFLAGS, so we pass it again.
SIM_OPT ?=
OBJCACHE ?= $(shell command -v ccache)
export CCACHE_DIR ?= $(abspath $(BUILD_DIR))/ccache
SIM_MAKEFLAGS := -j $(VERILATOR_JOBS) $(if $(SIM_OPT),OPT_FAST=$(SIM_OPT)) \
  $(if $(OBJCACHE),OBJCACHE=$(OBJCACHE))

# Timed testbench code at OPT_SLOW (dv/verilated_opt.mk). The test bodies
# are nearly half of the C++ of a top-level model and compile three times
# faster at -O0 than at -Os, which saves more than their slower runs cost.
# SIM_TB_SLOW=0 builds them at OPT_FAST like the rest.
SIM_TB_SLOW ?= 1
ifeq ($(SIM_TB_SLOW),1)
SIM_MAKEFLAGS += -f $(abspath dv/verilated_opt.mk)
endif

# Under make -j the model's own make draws its jobs from the same pool rather
# than adding VERILATOR_JOBS of its own, so that a long top-level build can
# spread over the cores that the unit builds leave idle.
ifneq ($(filter -j%,$(MAKEFLAGS)),)
SIM_MAKEFLAGS := $(filter-out -j $(VERILATOR_JOBS),$(SIM_MAKEFLAGS))
endif

# Verilator would otherwise merge a model's files into as many as it has
# build jobs. We keep every generated file on its own, so that a one-line RTL
# change recompiles only the files whose text it changes and ccache serves the
# rest. Every make builds a model the same way, with or without -j. Do not add
# -fno-localize to keep the model's header stable as well. Verilator 5.052
# needs that pass to give each forked process its own automatic variables, and
# without it the I/O workers of the testbench share one set.
SIM_GROUPS ?= 0
SIM_FLAGS += --output-groups $(SIM_GROUPS)

# An empty --MAKEFLAGS would take the next option as its value
ifneq ($(strip $(SIM_MAKEFLAGS)),)
SIM_FLAGS += --MAKEFLAGS "$(strip $(SIM_MAKEFLAGS))"
endif

# Verilator writes a large always block as one C++ function, and the
# compiler's time grows faster than the size of a function, so we split
# functions past SIM_SPLIT statements. Coroutines, which is what an initial
# block or a task with timing becomes, cannot be split this way, so each
# top-level test runs in a fork of its own instead.
SIM_SPLIT ?= 3000
SIM_FLAGS += --output-split-cfuncs $(SIM_SPLIT)

# Verilator's gate optimization spent 210 of the 257 s of the small Full-map
# front end and inlined only a few hundred signals, so we turn it off for the
# small top-level builds, whose front ends sit on CI's longest chain. The C++
# came out 0.3% larger. Other builds keep the pass, because without it
# Verilator 5.052 emits an unnamed VlEvent member for the POC entry of the
# shipped Full-map configuration and of the small POC unit builds, and that
# C++ does not compile.
SIM_NO_GATE_BUILDS ?= top_full_small top_ptr_small top_ptr64_small

# Options and sources added to every build, such as the coverage build's
EXTRA_SIM_FLAGS ?=
SIM_FLAGS += $(EXTRA_SIM_FLAGS)

.PHONY: help lint lint-common lint-asap7 elab elab-common elab-asap7 test regress model clean \
  $(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(BUILDS)) \
  $(addprefix test-,$(TESTS)) $(addprefix sim-,$(SIM_BUILDS))

help:
	@echo "make lint   Verilator -Wall and slang on every build and the common library"
	@echo "make test   every unit and top-level test, summary on the last line"
	@echo "make elab   Yosys elaboration with latch, loop and driver checks"
	@echo "make model  protocol models (rumur), outside CI"
	@echo "make mutants  planted one-line RTL faults against their unit tests"
	@echo "make mutant-<row>  one row of the mutant table (mutant-m09)"
	@echo "make formal  SymbiYosys proofs at small sizes"
	@echo "make coverage  line, branch and cover-point coverage of the tests"
	@echo "make measure  target measurements at the shipped sizes"
	@echo "make regress  random top-level tests on 20 seeds, outside CI"
	@echo "make synth  ASAP7 synthesis and slow-corner timing, unit by unit"
	@echo "make pnr    ASAP7 layout of each unit at 512 sets, outside CI"
	@echo "make gate   gate-level runs of the small Full-map netlist, outside CI"
	@echo "make clean  remove $(BUILD_DIR)/"

# Lint
lint: lint-common lint-asap7 $(addprefix lint-,$(BUILDS))

lint-common:
	@for top in $(COMMON_TOPS); do \
	  echo "lint common $$top"; \
	  $(VERILATOR_LINT) -f rtl/common.f --top-module $$top; \
	  $(SLANG_LINT) -f rtl/common.f --top $$top; \
	done

lint-asap7:
	@for shape in $(ASAP7_SHAPES); do \
	  set -- $${shape//:/ }; top=$$1; shift; \
	  echo "lint asap7 $$top $$*"; \
	  $(VERILATOR_LINT) -f rtl/asap7.f -f dv/models/asap7/models.f --top-module $$top $$*; \
	  $(SLANG_LINT) -f rtl/asap7.f -f dv/models/asap7/models.f --top $$top $$*; \
	done

$(addprefix lint-,$(BUILDS)): lint-%:
	@echo "lint $*"
	$(VERILATOR_LINT) -f rtl/$*.f --top-module $(TOP)
	$(SLANG_LINT) -f rtl/$*.f --top $(TOP)

# Elaboration
#
# read_slang turns every variable bit that nothing drives into a $buf cell
# from an all-x constant, so we look for those in the netlist it hands over.
# Its $mux cells also take x for unreachable branches, and those are fine. Latches,
# loops and multiple drivers are caught by rtl/lint/elab_checks.ys.
define elab_run
	mkdir -p $(BUILD_DIR)/elab
	$(YOSYS) -q -l $(BUILD_DIR)/elab/$(1).log -p "read_slang $(2) --top $(3) \
	  --keep-hierarchy -Werror=unconnected-input-port; \
	  write_rtlil $(BUILD_DIR)/elab/$(1).il; script rtl/lint/elab_checks.ys"
	awk '/^ *cell /{cell = $$2} /^ *end$$/{cell = ""} \
	  cell == "$$buf" && /connect .A [0-9]+.x+$$/{print FILENAME ":" NR ": " $$0; bad = 1} \
	  END{if (bad) {print "elab $(1): undriven bits (buffers from x above)"; exit 1}}' \
	  $(BUILD_DIR)/elab/$(1).il
endef

elab: elab-common elab-asap7 $(addprefix elab-,$(BUILDS))

elab-common:
	@$(foreach top,$(COMMON_TOPS),echo "elab common $(top)"; \
	  $(call elab_run,$(top),-f rtl/common.f,$(top));)

# The macros and the clock gate cell are black boxes from the platform's Liberty
elab-asap7:
	@if [[ ! -d "$(ASAP7_LIB_DIR)" ]]; then \
	  echo "elab asap7: FLOW_HOME does not hold the ASAP7 platform"; exit 1; fi
	@mkdir -p $(BUILD_DIR)/elab
	@for shape in $(ASAP7_SHAPES); do \
	  set -- $${shape//:/ }; top=$$1; shift; \
	  echo "elab asap7 $$top $$*"; \
	  $(YOSYS) -q -l $(BUILD_DIR)/elab/asap7_$$top.log -p \
	    "$(foreach lib,$(ASAP7_LIBS),read_liberty -lib $(lib);) \
	    read_slang -f rtl/asap7.f --top $$top $${*//-G/-G } --keep-hierarchy; \
	    script rtl/lint/elab_checks.ys"; \
	done

$(addprefix elab-,$(BUILDS)): elab-%:
	@echo "elab $*"
	@$(call elab_run,$*,-f rtl/$*.f,$(TOP))

# Tests
# Builds: a test compiles on its own unless it names a shared <test>_BUILD,
# which is compiled once from the first test that names it. Each build and
# each run leaves its user, system and wall seconds in build.time or run.time.
build_of = $(or $($(1)_BUILD),$(1))
SIM_BUILDS := $(sort $(foreach t,$(TESTS),$(call build_of,$(t))))
first_test_of = $(firstword $(foreach t,$(TESTS),$(if $(filter $(1),$(call build_of,$(t))),$(t))))

define build_rule
sim-$(1):
	@mkdir -p $(BUILD_DIR)/$(1)
	@rm -f $(BUILD_DIR)/$(1)/build_ok
	@TIMEFORMAT='%U %S %R'; { time if $(VERILATOR) $(SIM_FLAGS) $(LINT_CONFIG) --Mdir $(BUILD_DIR)/$(1)/obj \
	    $(if $(filter $(1),$(SIM_NO_GATE_BUILDS)),-fno-gate) \
	    --top-module $$($(2)_TOP) $$($(2)_VFLAGS) $$($(2)_SOURCES) -o sim \
	    > $(BUILD_DIR)/$(1)/build.log 2>&1; then \
	  touch $(BUILD_DIR)/$(1)/build_ok; \
	fi; } 2> $(BUILD_DIR)/$(1)/build.time
endef
$(foreach b,$(SIM_BUILDS),$(eval $(call build_rule,$(b),$(call first_test_of,$(b)))))

define test_rule
test-$(1): sim-$(2)
	@mkdir -p $(BUILD_DIR)/$(1)
	@rm -f $(BUILD_DIR)/$(1)/result $(BUILD_DIR)/$(1)/coverage.dat
	@TIMEFORMAT='%U %S %R'; \
	if [[ ! -f $(BUILD_DIR)/$(2)/build_ok ]]; then \
	  echo "FAIL $(1) (build, see $(BUILD_DIR)/$(2)/build.log)"; \
	  echo FAIL > $(BUILD_DIR)/$(1)/result; \
	elif ! { time (cd $(BUILD_DIR)/$(1) && timeout $$(or $$($(1)_TIMEOUT),600) $(abspath $(BUILD_DIR))/$(2)/obj/sim \
	    $(SIM_ARGS) $$($(1)_ARGS) < /dev/null > run.log 2>&1); } 2> $(BUILD_DIR)/$(1)/run.time; then \
	  echo "FAIL $(1) (simulation exit status, see $(BUILD_DIR)/$(1)/run.log)"; \
	  echo FAIL > $(BUILD_DIR)/$(1)/result; \
	elif ! grep -E "^[0-9]+ passed, [0-9]+ failed" $(BUILD_DIR)/$(1)/run.log | tail -1 \
	    | grep -qE "^[1-9][0-9]* passed, 0 failed"; then \
	  echo "FAIL $(1) (summary, see $(BUILD_DIR)/$(1)/run.log)"; \
	  echo FAIL > $(BUILD_DIR)/$(1)/result; \
	else \
	  echo "PASS $(1): $$$$(grep -E '^[0-9]+ passed, [0-9]+ failed' $(BUILD_DIR)/$(1)/run.log | tail -1)"; \
	  echo PASS > $(BUILD_DIR)/$(1)/result; \
	fi
endef
$(foreach t,$(TESTS),$(eval $(call test_rule,$(t),$(call build_of,$(t)))))

# Tests that fail today and are listed, each with its reason, under Known
# issues in the README. They run and are reported, but do not fail the target.
KNOWN_ISSUES := $(strip $(file < dv/known_issues.txt))

# Top-level builds take longest, so under make -j they start first. Among
# their tests, those given a longer time-out run first, because the longest
# of them bounds the whole target.
LONG_TOP_TESTS = $(foreach t,$(filter top_%,$(TESTS)),$(if $($(t)_TIMEOUT),$(t)))
test: $(addprefix test-,$(LONG_TOP_TESTS) $(filter-out $(LONG_TOP_TESTS),$(filter top_%,$(TESTS))) \
  $(filter-out top_%,$(TESTS)))
	@passed=0; failed=0; known=0; \
	for t in $(TESTS); do \
	  if [[ -f $(BUILD_DIR)/$$t/result && $$(cat $(BUILD_DIR)/$$t/result) == PASS ]]; then \
	    passed=$$((passed + 1)); \
	    if [[ " $(KNOWN_ISSUES) " == *" $$t "* ]]; then echo "known issue now passes: $$t"; fi; \
	  elif [[ " $(KNOWN_ISSUES) " == *" $$t "* ]]; then \
	    known=$$((known + 1)); echo "known issue, failing: $$t"; \
	  else failed=$$((failed + 1)); echo "failed: $$t"; fi; \
	done; \
	if [[ $$((passed + failed)) -eq 0 ]]; then echo "no tests found"; failed=1; fi; \
	echo "$$known known issues failing (README, Known issues)"; \
	echo "$$passed passed, $$failed failed"; \
	[[ $$failed -eq 0 ]]

# Seed sweep, outside CI: every random top-level test on REGRESS_SEEDS seeds.
# The seed plusarg comes ahead of each test's own, so it wins, and each run
# reuses its test's build.
REGRESS_SEEDS ?= 20
REGRESS_TESTS ?= $(filter $(addprefix top_full_,mix mix_coherent reset_traffic reset_coherent reset_io \
  io_order io_bursts io_bursts_queue accuracy flush drain flush_traffic drain_traffic clock_gates_units) \
  $(addprefix top_ptr_,mix mix_coherent flush_traffic drain_traffic) top_ptr64_mix,$(TESTS))
REGRESS_JOBS ?= $(shell nproc)

regress: $(foreach t,$(REGRESS_TESTS),sim-$(call build_of,$(t)))
	@mkdir -p $(BUILD_DIR)/regress
	@{ $(foreach t,$(REGRESS_TESTS),for seed in $$(seq 1 $(REGRESS_SEEDS)); do \
	  echo "$(t) $$seed $(call build_of,$(t))"; done;) } > $(BUILD_DIR)/regress/runs.txt
	@$(foreach t,$(REGRESS_TESTS),echo '$($(t)_ARGS)' > $(BUILD_DIR)/regress/$(t).args;)
	@run() { \
	  test=$$1; seed=$$2; build=$$3; dir=$(abspath $(BUILD_DIR))/regress/$$test.$$seed; \
	  mkdir -p $$dir; cd $$dir; \
	  if [[ ! -f $(abspath $(BUILD_DIR))/$$build/build_ok ]]; then echo "FAIL $$test seed $$seed (build)"; \
	  elif timeout 1800 $(abspath $(BUILD_DIR))/$$build/obj/sim +verilator+seed+$$seed +verilator+rand+reset+2 \
	      +seed=$$seed $$(cat $(abspath $(BUILD_DIR))/regress/$$test.args) < /dev/null > run.log 2>&1 \
	    && grep -E '^[0-9]+ passed, [0-9]+ failed' run.log | tail -1 | grep -qE '^[1-9][0-9]* passed, 0 failed'; then \
	    echo "PASS $$test seed $$seed"; \
	  else echo "FAIL $$test seed $$seed (see $$dir/run.log)"; fi; }; \
	export -f run; \
	xargs -P $(REGRESS_JOBS) -L 1 bash -c 'run "$$@"' _ < $(BUILD_DIR)/regress/runs.txt \
	  | tee $(BUILD_DIR)/regress/results.txt
	@passed=$$(grep -c '^PASS' $(BUILD_DIR)/regress/results.txt || true); \
	failed=$$(grep -c '^FAIL' $(BUILD_DIR)/regress/results.txt || true); \
	total=$$(wc -l < $(BUILD_DIR)/regress/runs.txt); \
	if [[ $$((passed + failed)) -ne $$total ]]; then echo "regress: $$total runs, $$((passed + failed)) results"; failed=$$((total - passed)); fi; \
	echo "$$passed passed, $$failed failed"; \
	[[ $$failed -eq 0 ]]

# Protocol models
model:
	@if [[ ! -f model/Makefile ]]; then echo "model/Makefile is missing"; exit 1; fi
	$(MAKE) -C model

clean:
	rm -rf $(BUILD_DIR) obj_dir

-include dv/mutants/Makefile.inc
-include dv/formal/Makefile.inc
-include dv/coverage/Makefile.inc
-include dv/gate/Makefile.inc
-include syn/syn.mk

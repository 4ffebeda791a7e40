SHELL := bash
.SHELLFLAGS := -o pipefail -c
.DEFAULT_GOAL := all

TOP       ?= pf_engine
BUILDS    ?= default min max
BUILD_DIR ?= build
SEED      ?= 1
COVERAGE  ?= 1
JOBS      ?= $(shell nproc)

VERILATOR ?= verilator
SLANG     ?= slang
VERIBLE_FORMAT ?= verible-verilog-format
PYTHON    ?= python3

# Pass line that every test must print; a test that exits 0 without it fails.
PF_PASS_REGEX    ?= ^PASS
PF_TEST_TIMEOUT  ?= 900

# A sub-make without -j of its own gets JOBS slots, one inside a parallel make
# shares its slots.
PF_SUBMAKE_JOBS = $(if $(filter --jobserver%,$(MAKEFLAGS)),,-j$(JOBS))

PF_LINT_VLT  := rtl/pf_lint.vlt
PF_MACROS_F  := rtl/pf_asap7_macros.f
PF_BUILD_F    = rtl/pf_build_$(1).f

.PHONY: all lint test elab clean coverage FORCE
FORCE:

all: lint test elab

# LINT
# lint-<build> for every shipped build, lint-macros for the default build
# with its large RAMs mapped to the ASAP7 macro models, and lint-format for
# the Verible format of every RTL file.
PF_LINT_TARGETS := $(addprefix lint-,$(BUILDS))
PF_FORMAT_FILES := $(sort $(wildcard rtl/*.sv rtl/*.svh))
.PHONY: $(PF_LINT_TARGETS) lint-macros lint-format

lint: $(PF_LINT_TARGETS) lint-macros lint-format

lint-format:
	@command -v $(VERIBLE_FORMAT) > /dev/null || { echo "ERROR: $(VERIBLE_FORMAT) not found on PATH"; exit 1; }
	@status=0; for file in $(PF_FORMAT_FILES); do \
	  $(VERIBLE_FORMAT) --verify $$file > /dev/null 2>&1 \
	    || { echo "ERROR: $$file is not formatted, run $(VERIBLE_FORMAT) --inplace $$file"; status=1; }; \
	done; \
	[ $$status -ne 0 ] || echo "lint-format: $(words $(PF_FORMAT_FILES)) files formatted"; exit $$status

$(PF_LINT_TARGETS): lint-%:
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) $(PF_LINT_VLT) -f $(call PF_BUILD_F,$*)
	$(SLANG) --quiet -Werror --top $(TOP) -f $(call PF_BUILD_F,$*)

lint-macros:
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) $(PF_LINT_VLT) \
	  +define+PF_ASAP7_MACROS -f $(PF_MACROS_F) -f $(call PF_BUILD_F,default)
	$(SLANG) --quiet -Werror --top $(TOP) \
	  +define+PF_ASAP7_MACROS -f $(PF_MACROS_F) -f $(call PF_BUILD_F,default)

# TESTS
# A test is declared in dv/tests.mk with
#
#   $(eval $(call pf_verilator_test,NAME,TOP,FILE_LISTS,SOURCES,PLUSARGS[,VERILATOR_FLAGS[,PREREQUISITES[,BUILD]]]))
#
#   NAME             target name, built in build/NAME/
#   TOP              top module of the testbench
#   FILE_LISTS       .f files, each passed with -f (a build list and the
#                    testbench's own list)
#   SOURCES          further sources: .sv files, C or C++ for DPI-C
#   PLUSARGS         run-time plusargs, such as +vectors=build/NAME/in.txt
#   VERILATOR_FLAGS  extra compile flags, such as -GDEPTH=8
#   PREREQUISITES    files made before the run (vectors written by a
#                    generator, with their own rules in dv/tests.mk)
#   BUILD            optional name of a shared compiled model
#
# Add NAME to TESTS, to KNOWN_FAIL as well if it is a known failure (see
# KNOWN FAILURES below), and to SIM_TESTS to run it on the simulator too. A
# unit bench may keep these lines in its own tests.mk one or two folders below
# dv/ (dv/unit/NAME/tests.mk), adding to the lists with +=.
# DPI-C sources are compiled as C++ here, so C files declare their functions
# inside extern "C" under __cplusplus.
#
# The simulation runs from the repository root with the seed $(SEED)
# (+verilator+seed and +seed=N), random initial state and assertions on.
# It passes if it exits 0 within PF_TEST_TIMEOUT seconds and prints a line
# that matches PF_PASS_REGEX. Logs are in build/NAME/run.log.
PF_VERILATOR_FLAGS := --main --exe --timing --assert -Wno-lint -Wno-style -O3 \
  --x-assign unique --x-initial unique --MMD
PF_RUN_FLAGS = +verilator+seed+$(SEED) +verilator+rand+reset+2 +seed=$(SEED)
# Coverage counters keep Verilator from splitting some always_comb blocks, and
# the max build's scheduler lanes then show as a combinational loop. The lint
# and the synthesis lint, which run without counters, check for real loops.
ifeq ($(COVERAGE),1)
PF_VERILATOR_FLAGS += --coverage-line --coverage-user -Wno-UNOPTFLAT dv/pf_coverage.vlt
endif

# C++ BUILD
# Verilator only writes the model. Its makefile runs as a sub-make of this
# one, so the compiles of every model share the job slots of one -j. The
# compiler cache serves the files that a rebuild or a mutant leaves unchanged.
# Each top-level test is a C++ function of its own, so the test program
# spreads over many files. A model's fast path compiles at PF_OPT_FAST, or at
# PF_OPT_FAST_<build> where a build sets its own, and its set-up code without
# optimization. At -O0 every one of Verilator's small helpers stays a call:
# formats_shares_min took 154 s of CPU time at -O0 and 8 s at -O1, and the
# min testbench build 310 s of compile time at -O0 and 545 s at -O1. The
# top-level builds therefore compile at -O1 (dv/tests.mk), and the unit benches,
# whose tests run for less than a second at -O1, stay at -O0.
PF_OPT_FAST   ?= -O0
PF_OPT_SLOW   ?= -O0
PF_OPT_GLOBAL ?= -O2
PF_CCACHE     ?= $(shell command -v ccache)
pf_opt_fast    = $(or $(PF_OPT_FAST_$(1)),$(PF_OPT_FAST))
pf_cxx_make_flags = OPT_FAST=$(call pf_opt_fast,$(1)) OPT_SLOW=$(PF_OPT_SLOW) OPT_GLOBAL=$(PF_OPT_GLOBAL) \
  $(if $(PF_CCACHE),OBJCACHE=$(PF_CCACHE))
PF_CXX_MAKE_FLAGS = $(call pf_cxx_make_flags,)
export CCACHE_DIR ?= $(abspath $(BUILD_DIR))/ccache

# The cache is bounded, so that a run fits a machine with little disk. A full
# CI run stores about 0.6 GB, and what the limit evicts is compiled again.
export CCACHE_MAXSIZE ?= 2G

# A rebuild starts from an empty folder and takes what it can reuse from the
# compiler cache, so nothing links a model's objects twice. Once a model is
# linked, its folder keeps the program and Verilator's file lists alone.
# PF_KEEP_OBJECTS=1 keeps the C++ sources, precompiled headers and objects
# for debugging.
PF_KEEP_OBJECTS ?= 0
pf_prune_model = $(if $(filter 1,$(PF_KEEP_OBJECTS)),true, \
  find $(1) -type f ! -name '$(2)' ! -name '$(2)__ver*' -delete)

# Every model links the same Verilator runtime, compiled at OPT_GLOBAL with
# the same command line. A small model compiles it through the compiler cache
# before any other model starts, so that the models find it in the cache
# instead of compiling a copy each (about 40 s of CPU time per model).
PF_RUNTIME_DIR  := $(BUILD_DIR)/runtime
PF_RUNTIME_OBJS := verilated verilated_dpi verilated_cov verilated_covergroup verilated_timing verilated_threads
PF_RUNTIME       = $(if $(PF_CCACHE),$(PF_RUNTIME_DIR)/obj/Vpf_runtime)

$(PF_RUNTIME_DIR)/flags: FORCE
	@mkdir -p $(@D)
	@echo '$(PF_VERILATOR_FLAGS) $(PF_CXX_MAKE_FLAGS)' | cmp -s - $@ || echo '$(PF_VERILATOR_FLAGS) $(PF_CXX_MAKE_FLAGS)' > $@

$(PF_RUNTIME_DIR)/obj/Vpf_runtime: dv/pf_runtime.sv $(PF_RUNTIME_DIR)/flags
	@rm -rf $(PF_RUNTIME_DIR)/obj
	+@( $(VERILATOR) $(PF_VERILATOR_FLAGS) --top-module pf_runtime -Mdir $(PF_RUNTIME_DIR)/obj dv/pf_runtime.sv \
	  && $(MAKE) --no-print-directory $(PF_SUBMAKE_JOBS) -C $(PF_RUNTIME_DIR)/obj -f Vpf_runtime.mk \
	    $(PF_CXX_MAKE_FLAGS) VM_GLOBAL_FAST="$(PF_RUNTIME_OBJS)" ) > $(PF_RUNTIME_DIR)/build.log 2>&1 \
	  || { tail -n 40 $(PF_RUNTIME_DIR)/build.log; echo "[build] runtime FAILED"; exit 1; }
	@$(call pf_prune_model,$(PF_RUNTIME_DIR)/obj,Vpf_runtime)

# Tests that name the same BUILD share one compiled model, so a testbench that
# picks its test by plusarg is compiled once per build list.
define pf_verilator_build
PF_BUILDS_DEFINED += $(1)
PF_BUILD_VFLAGS_$(1) = $$(PF_VERILATOR_FLAGS) $(5) --top-module $(2) \
  -Mdir $(BUILD_DIR)/$(1)/obj $(addprefix -f ,$(3)) $(4)

-include $(BUILD_DIR)/$(1)/deps.mk

$(BUILD_DIR)/$(1)/flags: FORCE
	@mkdir -p $$(@D)
	@echo '$$(PF_BUILD_VFLAGS_$(1)) $$(call pf_cxx_make_flags,$(1))' | cmp -s - $$@ \
	  || echo '$$(PF_BUILD_VFLAGS_$(1)) $$(call pf_cxx_make_flags,$(1))' > $$@

$(BUILD_DIR)/$(1)/obj/V$(2)__verFiles.dat: $(BUILD_DIR)/$(1)/flags $(3) $(4) | $$(PF_RUNTIME)
	@echo "[build] $(1)"
	@rm -rf $(BUILD_DIR)/$(1)/obj
	+@( TIMEFORMAT='[time] verilate wall %R s, cpu %U s user %S s system'; \
	  time $(VERILATOR) $$(PF_BUILD_VFLAGS_$(1)) || exit 1; \
	  TIMEFORMAT='[time] compile wall %R s, cpu %U s user %S s system'; \
	  time $(MAKE) --no-print-directory $$(PF_SUBMAKE_JOBS) -C $(BUILD_DIR)/$(1)/obj -f V$(2).mk \
	    $$(call pf_cxx_make_flags,$(1)) ) > $(BUILD_DIR)/$(1)/build.log 2>&1 \
	  || { rm -f $$@; tail -n 40 $(BUILD_DIR)/$(1)/build.log; echo "[build] $(1) FAILED"; exit 1; }
	@grep -h '^\[time\]' $(BUILD_DIR)/$(1)/build.log > $(BUILD_DIR)/$(1)/build-time.txt
	@deps="$$$$(sed -e 's/^[^:]*://' $(BUILD_DIR)/$(1)/obj/V$(2)__ver.d | tr '\\\n' '  ')"; \
	  { echo "$$@: $$$$deps"; echo "$$$$deps:"; } > $(BUILD_DIR)/$(1)/deps.mk
	@touch $$@
	@$$(call pf_prune_model,$(BUILD_DIR)/$(1)/obj,V$(2))
endef

define pf_verilator_test
PF_TESTS_DEFINED += $(1)
PF_TEST_TOP_$(1)    := $(2)
PF_TEST_LISTS_$(1)  := $(3)
PF_TEST_SOURCES_$(1) := $(4)
PF_TEST_ARGS_$(1)   := $(5)
PF_TEST_FLAGS_$(1)  := $(6)
PF_TEST_PREREQ_$(1) := $(7)
PF_TEST_BUILD_$(1)  := $(or $(8),$(1))
$(if $(filter $(or $(8),$(1)),$(PF_BUILDS_DEFINED)),,$(eval $(call pf_verilator_build,$(or $(8),$(1)),$(2),$(3),$(4),$(6))))
PF_TEST_VFLAGS_$(1) = $$(PF_BUILD_VFLAGS_$(or $(8),$(1)))

.PHONY: $(1)

$(1): $(BUILD_DIR)/$(or $(8),$(1))/obj/V$(2)__verFiles.dat $(7)
	@mkdir -p $(BUILD_DIR)/$(1)
	@rm -f $(BUILD_DIR)/$(1)/result $(BUILD_DIR)/$(1)/coverage.dat
	@echo "[run] $(1) seed $(SEED)"
	@status=0; TIMEFORMAT='[time] run wall %R s, cpu %U s user %S s system'; \
	{ time timeout $(PF_TEST_TIMEOUT) $(BUILD_DIR)/$(or $(8),$(1))/obj/V$(2) $$(PF_RUN_FLAGS) \
	  +verilator+coverage+file+$(BUILD_DIR)/$(1)/coverage.dat $(5) \
	  > $(BUILD_DIR)/$(1)/run.log 2>&1 || status=$$$$?; } 2> $(BUILD_DIR)/$(1)/time.txt; \
	if [ $$$$status -eq 0 ] && grep -qE '$$(PF_PASS_REGEX)' $(BUILD_DIR)/$(1)/run.log; then \
	  echo PASS > $(BUILD_DIR)/$(1)/result; echo "[pass] $(1)"; \
	else \
	  echo FAIL > $(BUILD_DIR)/$(1)/result; tail -n 40 $(BUILD_DIR)/$(1)/run.log; \
	  echo "[fail] $(1) (exit $$$$status, log $(BUILD_DIR)/$(1)/run.log)"; exit 1; \
	fi
endef

TESTS      :=
KNOWN_FAIL :=
SIM_TESTS  :=
include dv/tests.mk
-include $(sort $(wildcard dv/*/tests.mk dv/*/*/tests.mk))
include dv/mutants.mk

# Every entry is NAME (Verilator) or sim:NAME (the simulator, run by the
# sim-NAME targets of tools/tools.mk). KNOWN_FAIL takes either form.
PF_ALL_TESTS  := $(TESTS) $(addprefix sim:,$(SIM_TESTS))
PF_REQUIRED   := $(filter-out $(KNOWN_FAIL),$(PF_ALL_TESTS))
PF_KNOWN      := $(filter $(KNOWN_FAIL),$(PF_ALL_TESTS))
PF_TEST_GOALS := $(patsubst sim:%,sim-%,$(PF_ALL_TESTS))

# The longest runs start first, so that none of them is left to run alone at
# the end. formats_shares_min took 8 s of CPU time at the min build, five
# times the next test of that build, and its default and max builds carry
# more lanes and contexts.
PF_FIRST_TESTS ?= formats_shares formats_shares_max formats_shares_min
PF_TEST_GOALS  := $(filter $(PF_FIRST_TESTS),$(PF_TEST_GOALS)) $(filter-out $(PF_FIRST_TESTS),$(PF_TEST_GOALS))
PF_RESULT      = $(BUILD_DIR)/$(if $(filter sim:%,$(1)),$(patsubst sim:%,%,$(1))/sim,$(1))/result

# KNOWN FAILURES
# Every entry of KNOWN_FAIL gives the failure it is known for, the exact text
# of the line that its run prints, next to it in dv/tests.mk:
#
#   KNOWN_FAIL += NAME
#   KNOWN_FAIL_MESSAGE_NAME := NAME failed: ...
#
# (KNOWN_FAIL_MESSAGE_sim_NAME for sim:NAME). The entry counts as a known
# failure only when its run failed, its log holds that text and every line of
# the log that matches PF_ERROR_REGEX is the known line itself. Otherwise it
# counts as failed, so a mismatch, an RTL assertion, a crash or a time-out of
# a known failure still fails the target, and so does an entry without its
# message. An entry that passes counts as passed and is named for removal
# from KNOWN_FAIL. Verilator ends every $fatal with a $stop line at the same
# place, which is not a failure of its own.
PF_STOP_REGEX  := ^%Error: [^ ]+: Verilog \$$stop$$
PF_ERROR_REGEX := %(Error|Fatal)|Assertion\b.*\bfailed|\[PF_ASSERT\]|\b(ERROR|FATAL|FAILED|MISMATCH)\b|terminate called|Segmentation fault|core dumped
$(foreach t,$(PF_KNOWN),$(eval test-summary: export PF_KNOWN_MESSAGE_$(subst :,_,$(t)) = $$(KNOWN_FAIL_MESSAGE_$(subst :,_,$(t)))))
.PHONY: test-summary

test:
	@rm -f $(foreach t,$(PF_ALL_TESTS),$(call PF_RESULT,$(t)))
	$(if $(strip $(PF_TEST_GOALS)),+@$(MAKE) --no-print-directory -k $(PF_SUBMAKE_JOBS) $(PF_TEST_GOALS) || true)
	+@$(MAKE) --no-print-directory test-summary

# The summary line "N passed, M failed" is read by CI and keeps its form.
test-summary:
	@passed=0; failed=0; failures=; known=; fixed=; notes=(); \
	for t in $(PF_REQUIRED); do \
	  case "$$t" in sim:*) r=$(BUILD_DIR)/$${t#sim:}/sim/result ;; *) r=$(BUILD_DIR)/$$t/result ;; esac; \
	  if [ "$$(cat $$r 2>/dev/null)" = PASS ]; then passed=$$((passed+1)); \
	  else failed=$$((failed+1)); failures="$$failures $$t"; fi; \
	done; \
	for t in $(PF_KNOWN); do \
	  case "$$t" in sim:*) dir=$(BUILD_DIR)/$${t#sim:}/sim ;; *) dir=$(BUILD_DIR)/$$t ;; esac; \
	  name=PF_KNOWN_MESSAGE_$${t/:/_}; message="$${!name}"; result="$$(cat $$dir/result 2>/dev/null)"; note=; \
	  if [ "$$result" = PASS ]; then passed=$$((passed+1)); fixed="$$fixed $$t"; continue; fi; \
	  if [ -z "$$message" ]; then note="no KNOWN_FAIL_MESSAGE_$${t/:/_} is given"; \
	  elif [ "$$result" != FAIL ]; then note="it has no result"; \
	  elif ! grep -qF -- "$$message" $$dir/run.log 2>/dev/null; then note="$$dir/run.log does not hold: $$message"; \
	  else \
	    other="$$(grep -E '$(PF_ERROR_REGEX)' $$dir/run.log | grep -vF -- "$$message" \
	      | grep -vE '$(PF_STOP_REGEX)' | head -n 1)"; \
	    [ -z "$$other" ] || note="$$dir/run.log also holds: $$other"; \
	  fi; \
	  if [ -n "$$note" ]; then failed=$$((failed+1)); failures="$$failures $$t"; notes+=("$$t is not its known failure, $$note"); \
	  else known="$$known$${known:+,} $$t ($$message)"; fi; \
	done; \
	mkdir -p $(BUILD_DIR); \
	{ [ -z "$$failures" ] || echo "failed:$$failures"; \
	  for note in "$${notes[@]}"; do echo "$$note"; done; \
	  [ -z "$$known" ] || echo "known failures:$$known"; \
	  [ -z "$$fixed" ] || echo "passed, to be taken off KNOWN_FAIL:$$fixed"; \
	  echo "$$passed passed, $$failed failed"; } | tee $(BUILD_DIR)/test-summary.txt; \
	[ $$failed -eq 0 ]

# TIMES
# Each build writes its Verilator and C++ compile times to
# build/BUILD/build-time.txt and each test its run time to build/NAME/time.txt,
# wall and CPU. "make times" lists them, longest wall time first.
.PHONY: times
times:
	@for file in $(wildcard $(BUILD_DIR)/*/build-time.txt $(BUILD_DIR)/*/time.txt); do \
	  sed -e "s|^\[time\]|$$(basename $$(dirname $$file))|" $$file; \
	done | sort -t' ' -k4 -g -r

# COVERAGE
# Every model is built with line, branch and user coverage unless COVERAGE=0,
# so "make test" leaves the data and coverage-report only reads it. The
# figures count the RTL alone, over every Verilator test in TESTS, and go to
# build/coverage/summary.txt. The report fails when a figure misses its
# target, and when a data file is missing or cannot be read. The targets are
# 90% of lines and of branches and every cover point of the test plan, whose
# covergroups are those of dv/tb/pf_tb_cover.sv. They are the requirement's,
# so a command line cannot lower them.
override PF_COVERAGE_TARGET        := 90
override PF_COVERAGE_POINTS_TARGET := 100
.PHONY: coverage-report

coverage:
	+@status=0; $(MAKE) --no-print-directory test || status=1; \
	$(MAKE) --no-print-directory coverage-report || status=1; exit $$status

coverage-report:
	@test "$(COVERAGE)" = 1 || { echo "ERROR: coverage needs COVERAGE=1"; exit 1; }
	@$(PYTHON) scripts/coverage.py --build $(BUILD_DIR) --out $(BUILD_DIR)/coverage \
	  --target $(PF_COVERAGE_TARGET) --points-target $(PF_COVERAGE_POINTS_TARGET) --plan dv/tb/pf_tb_cover.sv \
	  $(filter $(PF_TESTS_DEFINED),$(TESTS))

# ELABORATION
# elab-<build>, synthesis lint of each shipped build, and the simulator and
# synthesis targets (test-sim, sim-NAME, synth) are defined in tools/tools.mk.
PF_ELAB_TARGETS := $(addprefix elab-,$(BUILDS))
.PHONY: $(PF_ELAB_TARGETS)

elab: $(PF_ELAB_TARGETS)

# LAYOUT
# The engine is laid out piece by piece at the min build, each piece a unit or
# a module of one that is small enough for the flow. For each piece in turn,
# pnr-PIECE runs synthesis and the flow, and equiv-PIECE proves the routed
# netlist equal to the RTL (both in tools/tools.mk). The pieces run one at a
# time, because a flow can take 9 GB. pnr-report prints one row per piece and
# fails on a missing or unreadable report and on any piece that misses. Not
# run in CI.
PF_PNR_PIECES ?= pf_sched pf_regs pf_ingress pf_ctx_store pf_demap pf_egress pf_pilot \
  pf_ffe_input pf_ffe_lane pf_ffe_desc_line pf_bps_dist pf_bps_argmin pf_rotate pf_cordic \
  pf_adapt_cma pf_rotate_forward pf_bps_delay \
  pf_bps_desc_line pf_bps_window pf_bps_unwrap pf_bps_theta pf_bps_feed \
  pf_bps_rotate_1 pf_bps_rotate_2 pf_bps_rotate_3 pf_bps_rotate_4 \
  pf_bps_rotate_5 pf_bps_rotate_6 pf_bps_rotate_7 \
  pf_adapt_delay pf_adapt_dd pf_adapt_grad pf_adapt_grad_inverted pf_adapt_bank pf_adapt_step \
  pf_adapt_radii pf_adapt_ctrl \
  pf_foe_input pf_foe_rings pf_foe_mask pf_foe_lane pf_foe_average pf_foe_ramp \
  pf_foe_desc_line \
  pf_reset_sync

# Pieces whose module is built with other parameters than its defaults, as
# its instances are in the min build
PF_PIECE_MODULE_pf_ffe_desc_line  := pf_desc_line
PF_PIECE_PARAMS_pf_ffe_desc_line  := DEPTH=6
PF_PIECE_MODULE_pf_rotate_forward := pf_rotate
PF_PIECE_PARAMS_pf_rotate_forward := IN_W=15 OUT_W=12 FORWARD=1
PF_PIECE_PARAMS_pf_bps_delay      := LAG=9
PF_PIECE_MODULE_pf_bps_desc_line  := pf_desc_line
PF_PIECE_PARAMS_pf_bps_desc_line  := DEPTH=16
PF_PIECE_PARAMS_pf_bps_window     := SUM_W=14
PF_PIECE_PARAMS_pf_bps_theta      := PHI_LAG=11 THETA_LAG=3
PF_PIECE_MODULE_pf_adapt_grad_inverted := pf_adapt_grad
PF_PIECE_PARAMS_pf_adapt_grad_inverted := INVERT=1
# The phase search's derotators with OFFSET 1 to 7; OFFSET 0 is pf_rotate
$(foreach offset,1 2 3 4 5 6 7,$(eval PF_PIECE_MODULE_pf_bps_rotate_$(offset) := pf_rotate))
$(foreach offset,1 2 3 4 5 6 7,$(eval PF_PIECE_PARAMS_pf_bps_rotate_$(offset) := \
  IN_W=12 OUT_W=12 FORWARD=0 OFFSET=$(offset)))
.PHONY: pnr pnr-report equiv

pnr:
	+@status=0; for piece in $(PF_PNR_PIECES); do \
	  $(MAKE) --no-print-directory pnr-$$piece equiv-$$piece || status=1; \
	done; \
	$(MAKE) --no-print-directory pnr-report || status=1; exit $$status

pnr-report:
	$(PYTHON) scripts/pnr_report.py $(BUILD_DIR)/pnr $(PF_PNR_PIECES)

equiv:
	+@status=0; for piece in $(PF_PNR_PIECES); do \
	  $(MAKE) --no-print-directory equiv-$$piece || status=1; \
	done; exit $$status

include tools/tools.mk

# FORMAL
include dv/formal/Makefile.inc

clean:
	rm -rf $(BUILD_DIR)

GATESYN ?= gatesyn
POPPY   ?= poppy
LAYPNR  ?= laypnr
EQCHECK ?= eqcheck

PF_TOOLS := $(GATESYN) $(POPPY) $(LAYPNR) $(EQCHECK)

.PHONY: tools-check test-sim synth

tools-check:
	@missing=0; for tool in $(PF_TOOLS); do \
	  if command -v $$tool > /dev/null; then echo "$$tool: $$($$tool --version 2>&1 | head -n 1)"; \
	  else echo "ERROR: $$tool not found on PATH" >&2; missing=1; fi; \
	done; exit $$missing

# SYNTHESIS LINT
# Refuses latches, combinational loops, and undriven or multiply driven nets.
# PF_CLOCK_GATE_MODULE names the clock gate wrapper, if the design has one; it
# stays a black box.
PF_CLOCK_GATE_MODULE ?=
PF_ELAB_FLAGS := --rules chip --no-latches \
  $(addprefix --blackbox ,$(PF_CLOCK_GATE_MODULE))

$(PF_ELAB_TARGETS): elab-%:
	@mkdir -p $(BUILD_DIR)/elab
	$(GATESYN) lint --top $(TOP) $(PF_ELAB_FLAGS) -f $(call PF_BUILD_F,$*) \
	  2>&1 | tee $(BUILD_DIR)/elab/$*.log

# SIMULATOR
# sim-NAME runs a test declared with pf_verilator_test on the simulator, with
# the same file lists, sources and plusargs, and the -G, -D and +define+ flags
# of its Verilator flags. "make test-sim TEST=NAME [SEED=N]" is the same.
.SECONDEXPANSION:
PF_SIM_TARGETS := $(addprefix sim-,$(PF_TESTS_DEFINED))
.PHONY: $(PF_SIM_TARGETS)

test-sim:
	@test -n "$(TEST)" || { echo "ERROR: give TEST=NAME, one of: $(PF_TESTS_DEFINED)" >&2; exit 1; }
	@$(MAKE) --no-print-directory sim-$(TEST)

$(PF_SIM_TARGETS): sim-%: $$(PF_TEST_PREREQ_$$*)
	@mkdir -p $(BUILD_DIR)/$*/sim
	@rm -f $(BUILD_DIR)/$*/sim/result
	@echo "[sim] $* seed $(SEED)"
	@status=0; timeout $(PF_TEST_TIMEOUT) $(POPPY) sim \
	  $(addprefix -f ,$(PF_TEST_LISTS_$*)) $(PF_TEST_SOURCES_$*) \
	  $(filter -G% -D% +define+%,$(PF_TEST_FLAGS_$*)) \
	  --top $(PF_TEST_TOP_$*) --seed $(SEED) +seed=$(SEED) $(PF_TEST_ARGS_$*) \
	  > $(BUILD_DIR)/$*/sim/run.log 2>&1 || status=$$?; \
	if [ $$status -eq 0 ] && grep -qE '$(PF_PASS_REGEX)' $(BUILD_DIR)/$*/sim/run.log; then \
	  echo PASS > $(BUILD_DIR)/$*/sim/result; echo "[pass] sim:$*"; \
	else \
	  echo FAIL > $(BUILD_DIR)/$*/sim/result; tail -n 40 $(BUILD_DIR)/$*/sim/run.log; \
	  echo "[fail] sim:$* (exit $$status, log $(BUILD_DIR)/$*/sim/run.log)"; exit 1; \
	fi

# SYNTHESIS
# The default build with the ASAP7 macros at the slow corner. Not run in CI.
PF_ASAP7_LIB_DIR ?= $(or $(FLOW_HOME),/opt/orfs/flow)/platforms/asap7/lib/NLDM
PF_SYNTH_LIBS := $(addprefix $(PF_ASAP7_LIB_DIR)/, \
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  fakeregfile_32x46.lib \
  fakeregfile_64x64.lib \
  fakeregfile_128x64.lib)
PF_SYNTH_DIR     ?= $(BUILD_DIR)/synth
PF_SYNTH_REPORTS := $(TOP).v cells.rpt area.rpt memories.rpt wns.rpt tns.rpt setup.rpt hold.rpt
PF_SYNTH_THREADS ?= $(shell nproc)

synth:
	@rm -rf $(PF_SYNTH_DIR) && mkdir -p $(PF_SYNTH_DIR)
	@for lib in $(PF_SYNTH_LIBS); do \
	  test -f $$lib || { echo "ERROR: library $$lib is missing" >&2; exit 1; }; done
	$(GATESYN) tools/synth.tcl $(TOP) $(call PF_BUILD_F,default) syn/pf_engine.sdc \
	  $(PF_SYNTH_DIR) $(PF_SYNTH_THREADS) $(PF_SYNTH_LIBS) 2>&1 | tee $(PF_SYNTH_DIR)/synth.log
	@missing=0; for report in $(PF_SYNTH_REPORTS); do \
	  test -s $(PF_SYNTH_DIR)/$$report || { echo "ERROR: synthesis report $(PF_SYNTH_DIR)/$$report is missing or empty" >&2; missing=1; }; \
	done; exit $$missing

# One unit of the default build alone, with the same libraries and SDC:
# "make synth-unit UNIT=pf_foe" writes build/synth-pf_foe.
.PHONY: synth-unit
synth-unit:
	@test -n "$(UNIT)" || { echo "ERROR: give UNIT=MODULE" >&2; exit 1; }
	@$(MAKE) --no-print-directory synth TOP=$(UNIT) PF_SYNTH_DIR=$(BUILD_DIR)/synth-$(UNIT)

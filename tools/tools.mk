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

# LAYOUT
# pnr-PIECE synthesizes one piece of the min build with the libraries above
# and runs OpenROAD-flow-scripts on it under laypnr, with syn/config.mk and
# syn/pf_engine.sdc. Everything lands in build/pnr/PIECE. A flow can take
# 9 GB for 20,000 cells, so a run starts only with PF_PNR_FREE_GB free and
# the pieces run one at a time.
PF_PNR_BUILD   ?= min
PF_PNR_DIR     ?= $(BUILD_DIR)/pnr
PF_PNR_CORES   ?= 4
PF_PNR_FREE_GB ?= 8
PF_PNR_TIMEOUT ?= 5400
PF_FLOW_HOME   ?= $(or $(FLOW_HOME),/opt/orfs/flow)
PF_PNR_TARGETS := $(addprefix pnr-,$(PF_PNR_PIECES))
.PHONY: $(PF_PNR_TARGETS)

# A piece is its module unless PF_PIECE_MODULE_PIECE names another, and
# PF_PIECE_PARAMS_PIECE gives that module's parameters.
PF_PIECE_MODULE = $(or $(PF_PIECE_MODULE_$(1)),$(1))

$(PF_PNR_TARGETS): pnr-%:
	@free=$$(free -g | awk '/^Mem:/ { print $$7 }'); \
	  [ "$$free" -ge $(PF_PNR_FREE_GB) ] || { echo "ERROR: $$free GB free, layout wants $(PF_PNR_FREE_GB)" >&2; exit 1; }
	@rm -rf $(PF_PNR_DIR)/$* && mkdir -p $(PF_PNR_DIR)/$*/synth
	PF_SYNTH_PARAMETERS='$(PF_PIECE_PARAMS_$*)' $(GATESYN) tools/synth.tcl $(call PF_PIECE_MODULE,$*) \
	  $(call PF_BUILD_F,$(PF_PNR_BUILD)) syn/pf_engine.sdc \
	  $(PF_PNR_DIR)/$*/synth $(PF_PNR_CORES) $(PF_SYNTH_LIBS) > $(PF_PNR_DIR)/$*/synth/synth.log 2>&1 \
	  || { tail -n 20 $(PF_PNR_DIR)/$*/synth/synth.log; exit 1; }
	@echo "[pnr] $* synthesized, $$(grep -o 'FLOW-040\] [0-9]* cells' $(PF_PNR_DIR)/$*/synth/synth.log | grep -o '[0-9]* cells')"
	timeout $(PF_PNR_TIMEOUT) $(MAKE) --no-print-directory -f $(PF_FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(abspath $(PF_PNR_DIR)/$*) \
	  FLOW_HOME=$(PF_FLOW_HOME) OPENROAD_EXE=$$(command -v $(LAYPNR)) NUM_CORES=$(PF_PNR_CORES) \
	  PF_PIECE=$* PF_MODULE=$(call PF_PIECE_MODULE,$*) \
	  PF_NETLIST=$(abspath $(PF_PNR_DIR)/$*/synth/$(call PF_PIECE_MODULE,$*).v) \
	  > $(PF_PNR_DIR)/$*/flow.log 2>&1 \
	  || { tail -n 30 $(PF_PNR_DIR)/$*/flow.log; echo "[pnr] $* FAILED (log $(PF_PNR_DIR)/$*/flow.log)"; exit 1; }
	@echo "[pnr] $* done"

# EQUIVALENCE
# equiv-PIECE proves the routed netlist of pnr-PIECE equal to the RTL of the
# same build. eqcheck refuses inputs in its working folder and paths through
# links, so the reference, the netlist and the synthesis stages are copied
# one folder below build/pnr/PIECE/equiv. Only exit 0 passes; an undecided
# proof (exit 2) fails.
PF_EQUIV_WALL_S ?= 1800
PF_EQUIV_LIBS = $(shell printf "'%s', " $(PF_SYNTH_LIBS) | sed 's/, $$//')
PF_EQUIV_TARGETS := $(addprefix equiv-,$(PF_PNR_PIECES))
.PHONY: $(PF_EQUIV_TARGETS)

$(PF_EQUIV_TARGETS): equiv-%:
	@test -s $(PF_PNR_DIR)/$*/results/asap7/$*/base/6_final.v \
	  || { echo "ERROR: no routed netlist of $*, run make pnr-$*" >&2; exit 1; }
	@rm -rf $(PF_PNR_DIR)/$*/equiv && mkdir -p $(PF_PNR_DIR)/$*/equiv/in
	$(GATESYN) ref --top $(call PF_PIECE_MODULE,$*) $(addprefix -G,$(PF_PIECE_PARAMS_$*)) \
	  $(addprefix --lib ,$(PF_SYNTH_LIBS)) \
	  -o $(PF_PNR_DIR)/$*/equiv/in/ref.v --findings $(PF_PNR_DIR)/$*/equiv/in/findings.txt \
	  +define+PF_ASAP7_MACROS -f $(call PF_BUILD_F,$(PF_PNR_BUILD)) > $(PF_PNR_DIR)/$*/equiv/ref.log 2>&1 \
	  || { tail -n 20 $(PF_PNR_DIR)/$*/equiv/ref.log; exit 1; }
	@cp $(PF_PNR_DIR)/$*/results/asap7/$*/base/6_final.v $(PF_PNR_DIR)/$*/equiv/in/net.v
	@cp -r $(PF_PNR_DIR)/$*/synth/stages $(PF_PNR_DIR)/$*/equiv/in/stages
	@{ echo "input_paths:"; \
	   echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	   echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	   echo "verilog_design1_top: '$(call PF_PIECE_MODULE,$*)'"; \
	   echo "verilog_design2_top: '$(call PF_PIECE_MODULE,$*)'"; \
	   echo "liberty_files: [$(PF_EQUIV_LIBS)]"; \
	   echo "mode: replace"; \
	   echo "golden_x: free"; \
	   echo "coarse_cells: true"; \
	   echo "clock: ['clk_i']"; \
	   echo "hints: ['in/stages']"; \
	   echo "budget_wall_s: $(PF_EQUIV_WALL_S)"; \
	   echo "report_json: 'report.json'"; \
	   echo "log_file: 'equiv.log'"; } > $(PF_PNR_DIR)/$*/equiv/job.yaml
	@status=0; (cd $(PF_PNR_DIR)/$*/equiv && eqcheck_path=$$(command -v $(EQCHECK)) && \
	  $$eqcheck_path --config job.yaml > run.log 2>&1) || status=$$?; \
	grep -h 'Verdict' $(PF_PNR_DIR)/$*/equiv/run.log | tail -n 1; \
	if [ $$status -eq 0 ]; then echo "[pass] equiv-$*"; \
	else tail -n 20 $(PF_PNR_DIR)/$*/equiv/run.log; echo "[fail] equiv-$* (exit $$status)"; exit 1; fi

# GATE LEVEL
# The synthesized min build (about 650,000 cells) runs in Poppy with the
# platform's cell models, timing checks off. gate-test runs one top-level
# test against the model, reset-check starts every register at X and fails
# if a control output is still unknown after reset.
PF_GATE_DIR     ?= $(BUILD_DIR)/gate
PF_GATE_TEST    ?= share_4
PF_GATE_NETLIST := $(PF_GATE_DIR)/synth/$(TOP).v
PF_GATE_RENAMED := $(PF_GATE_DIR)/$(TOP)_netlist.v
PF_CELL_DIR      = $(PF_FLOW_HOME)/platforms/asap7/verilog/stdcell
PF_GATE_SOURCES  = $(shell grep -o '+define+[^ ]*' $(call PF_BUILD_F,$(PF_PNR_BUILD))) \
  +define+PF_ASAP7_MACROS +incdir+rtl rtl/pf_pkg.sv rtl/pf_trig_pkg.sv \
  $(wildcard rtl/asap7/*.sv) $(PF_GATE_RENAMED) dv/gate/pf_engine_shell.sv \
  $(wildcard $(PF_CELL_DIR)/asap7sc7p5t_*_RVT_TT_*.v) $(PF_CELL_DIR)/empty.v
.PHONY: gate-synth gate-test reset-check

gate-synth: $(PF_GATE_NETLIST)

$(PF_GATE_NETLIST): $(wildcard rtl/*.sv rtl/*.svh rtl/*.f rtl/asap7/*.sv) syn/pf_engine.sdc tools/synth.tcl
	@free=$$(free -g | awk '/^Mem:/ { print $$7 }'); \
	  [ "$$free" -ge $(PF_PNR_FREE_GB) ] || { echo "ERROR: $$free GB free, synthesis wants $(PF_PNR_FREE_GB)" >&2; exit 1; }
	@rm -rf $(PF_GATE_DIR)/synth && mkdir -p $(PF_GATE_DIR)/synth
	$(GATESYN) tools/synth.tcl $(TOP) $(call PF_BUILD_F,$(PF_PNR_BUILD)) syn/pf_engine.sdc \
	  $(PF_GATE_DIR)/synth $(PF_PNR_CORES) $(PF_SYNTH_LIBS) > $(PF_GATE_DIR)/synth.log 2>&1 \
	  || { rm -f $@; tail -n 20 $(PF_GATE_DIR)/synth.log; exit 1; }

# The netlist's top is renamed so that dv/gate/pf_engine_shell.sv can take
# its place with the engine's parameters, which the testbench sets.
$(PF_GATE_RENAMED): $(PF_GATE_NETLIST)
	sed -E 's/^module $(TOP)\(/module $(TOP)_netlist(/' $< > $@
	@grep -q '^module $(TOP)_netlist(' $@ || { rm -f $@; echo "ERROR: no module $(TOP) in $<" >&2; exit 1; }

# NAME, TOP, SOURCES, PLUSARGS
define pf_gate_run
	@mkdir -p $(PF_GATE_DIR)/$(1)
	@rm -f $(PF_GATE_DIR)/$(1)/result
	@echo "[sim] $(1) on the netlist, seed $(SEED)"
	@status=0; timeout $(PF_GATE_TIMEOUT) $(POPPY) sim -nospecify $(PF_GATE_SOURCES) $(3) \
	  --top $(2) --seed $(SEED) +seed=$(SEED) $(4) > $(PF_GATE_DIR)/$(1)/run.log 2>&1 || status=$$?; \
	if [ $$status -eq 0 ] && grep -qE '$(PF_PASS_REGEX)' $(PF_GATE_DIR)/$(1)/run.log; then \
	  echo PASS > $(PF_GATE_DIR)/$(1)/result; echo "[pass] $(1)"; \
	else \
	  echo FAIL > $(PF_GATE_DIR)/$(1)/result; tail -n 30 $(PF_GATE_DIR)/$(1)/run.log; \
	  echo "[fail] $(1) (exit $$status, log $(PF_GATE_DIR)/$(1)/run.log)"; exit 1; \
	fi
endef
PF_GATE_TIMEOUT ?= 3600

gate-test: $(PF_GATE_RENAMED)
	$(call pf_gate_run,gate_$(PF_GATE_TEST),pf_tb,-f dv/tb/pf_tb.f $(PF_TB_MODEL),+test=$(PF_GATE_TEST) +name=gate_$(PF_GATE_TEST))

reset-check: $(PF_GATE_RENAMED)
	$(call pf_gate_run,reset_check,pf_reset_tb,dv/gate/pf_reset_tb.sv,)

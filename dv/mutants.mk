# PLANTED FAULTS
# "make mutants" runs the rows of dv/mutants.rst, each against the test its
# row names, except the rows of MUTANT_SKIPPED_UNITS. MUTANT_UNITS=... runs
# the rows of those units alone. Each row is built in build/mutants/<id>/ from
# its own copy of rtl/ with the flags of its test's model.
MUTANT_SKIPPED_UNITS ?=
MUTANT_UNITS         ?=
MUTANT_DIR           := $(BUILD_DIR)/mutants
MUTANT_TIMEOUT       ?= $(PF_TEST_TIMEOUT)
MUTANT_SCRIPT        := $(PYTHON) scripts/mutants.py --build $(MUTANT_DIR)

# The table is read only when a mutant goal is asked for, to keep other goals fast
ifneq ($(filter mutants mutant-%,$(MAKECMDGOALS)),)
MUTANT_ROWS := $(shell $(MUTANT_SCRIPT) rows $(or $(MUTANT_UNITS),--skip $(MUTANT_SKIPPED_UNITS)))
endif
MUTANT_IDS := $(foreach row,$(MUTANT_ROWS),$(firstword $(subst :, ,$(row))))

# The model goes to the same path below the mutant's folder as the test's
# model below the top, so the compile commands match and the compiler cache
# serves every file that the fault does not change.
pf_mutant_model = build/$(PF_TEST_BUILD_$(1))/obj

# A row counts as killed when its test exits with an error and its log holds a
# failure line (PF_ERROR_REGEX). A failed run without one, such as a crash or
# a log that could not be written, is reported as such and fails the target.
#
# A row keeps its result, build.log and run.log. Its copy of the RTL goes once
# the model is built, the model's sources and objects once it is linked, and
# the program once it has run, so that the rows running at once are all that
# the disk holds. A row whose build or run ran out of disk space is reported
# as such, never as killed. MUTANT_KEEP=1 keeps every file for debugging.
MUTANT_KEEP ?= 0
MUTANT_NO_SPACE := No space left on device
pf_mutant_prune = $(if $(filter 1,$(MUTANT_KEEP)),true,$(1))

# ID, TEST
define pf_mutant
.PHONY: mutant-$(1)
mutant-$(1): $(PF_TEST_PREREQ_$(2)) | $(BUILD_DIR)/$(PF_TEST_BUILD_$(2))/obj/V$(PF_TEST_TOP_$(2))__verFiles.dat
	@test -n "$(PF_TEST_TOP_$(2))" || { echo "ERROR: $(1) names $(2), which is not a Verilator test"; exit 1; }
	@$(MUTANT_SCRIPT) apply $(1) $(MUTANT_DIR)/$(1)
	+@dir=$(MUTANT_DIR)/$(1); model=$$$$dir/$(call pf_mutant_model,$(2))/V$(PF_TEST_TOP_$(2)); \
	test -f $$$$dir/result && { echo "[mutant] $(1) $(2): $$$$(cat $$$$dir/result)"; exit 0; }; \
	result=build-error; \
	if (cd $$$$dir && mkdir -p $(call pf_mutant_model,$(2)) && $(VERILATOR) $$(subst $(BUILD_DIR)/$(PF_TEST_BUILD_$(2))/obj,$(call pf_mutant_model,$(2)),$$(PF_TEST_VFLAGS_$(2))) \
	      && $(MAKE) --no-print-directory -C $(call pf_mutant_model,$(2)) -f V$(PF_TEST_TOP_$(2)).mk $$(call pf_cxx_make_flags,$(PF_TEST_BUILD_$(2)))) \
	    > $$$$dir/build.log 2>&1; then \
	  $$(call pf_mutant_prune,rm -rf $$$$dir/rtl $$$$dir/dv; $$(call pf_prune_model,$$$$dir/$(call pf_mutant_model,$(2)),V$(PF_TEST_TOP_$(2)))); \
	  status=0; timeout $(MUTANT_TIMEOUT) $$$$model $$(PF_RUN_FLAGS) +verilator+coverage+file+/dev/null \
	    $(PF_TEST_ARGS_$(2)) > $$$$dir/run.log 2>&1 || status=$$$$?; \
	  if [ $$$$status -eq 0 ] && grep -qE '$(PF_PASS_REGEX)' $$$$dir/run.log; then result=survived; \
	  elif [ $$$$status -eq 124 ]; then result=timeout; \
	  elif grep -qE '$$(PF_ERROR_REGEX)' $$$$dir/run.log; then result=killed; \
	  else result=no-failure-line; fi; \
	fi; \
	! grep -qsF '$(MUTANT_NO_SPACE)' $$$$dir/build.log $$$$dir/run.log || result=no-space; \
	$$(call pf_mutant_prune,rm -rf $$$$dir/rtl $$$$dir/dv $$$$dir/build); \
	echo $$$$result > $$$$dir/result || { echo "[mutant] $(1) $(2): ERROR, $$$$dir/result cannot be written"; exit 1; }; \
	echo "[mutant] $(1) $(2): $$$$result$$$$([ $$$$result != no-space ] || echo ', $(MUTANT_NO_SPACE)')"
endef

$(foreach row,$(MUTANT_ROWS),$(eval $(call pf_mutant,$(firstword $(subst :, ,$(row))),$(lastword $(subst :, ,$(row))))))

.PHONY: mutants mutants-draw
mutants:
	@test -n "$(MUTANT_IDS)" || { echo "ERROR: no row of dv/mutants.rst is selected"; exit 1; }
	@rm -f $(foreach id,$(MUTANT_IDS),$(MUTANT_DIR)/$(id)/result)
	+@$(MAKE) --no-print-directory -k $(PF_SUBMAKE_JOBS) $(addprefix mutant-,$(MUTANT_IDS)) || true
	@$(MUTANT_SCRIPT) report $(MUTANT_IDS) | tee $(MUTANT_DIR)/summary.txt

# Adds rows until the table holds 15 of each class again. The new rows are
# committed before any of them is run.
mutants-draw:
	@$(MUTANT_SCRIPT) draw

# EQUIVALENCE PROOFS
# A row that survives because its fault changes no output can be proved
# equivalent with dv/formal/ID.eqy. mutant-proof-ID runs that proof in
# build/mutants/ID-proof on a copy of the RTL and the row's own copy, and
# passes only when every partition is proved. Not run in CI.
EQY                 ?= eqy
MUTANT_PROOF_JOBS    ?= 2
MUTANT_PROOF_TIMEOUT ?= 7200
MUTANT_PROOFS        := $(patsubst dv/formal/%.eqy,%,$(wildcard dv/formal/m[0-9]*.eqy))
.PHONY: $(addprefix mutant-proof-,$(MUTANT_PROOFS))

$(addprefix mutant-proof-,$(MUTANT_PROOFS)): mutant-proof-%: dv/formal/%.eqy
	@dir=$(MUTANT_DIR)/$*-proof; rm -rf $$dir && mkdir -p $$dir/gold && cp -r rtl $$dir/gold/rtl \
	  && $(MUTANT_SCRIPT) apply $* $$dir/mutant && cp $< $$dir/$*.eqy
	@test ! -f $(MUTANT_DIR)/$*-proof/mutant/result || { echo "ERROR: the line of $* is gone"; exit 1; }
	@dir=$(MUTANT_DIR)/$*-proof; status=0; TIMEFORMAT='[time] proof wall %R s, cpu %U s user %S s system'; \
	{ time (cd $$dir && timeout $(MUTANT_PROOF_TIMEOUT) $(EQY) -f -j $(MUTANT_PROOF_JOBS) $*.eqy > eqy.log 2>&1) \
	  || status=$$?; } 2> $$dir/time.txt; \
	partitions=$$(grep -c 'Proved equivalence of partition' $$dir/eqy.log); \
	if [ $$status -eq 0 ] && grep -q 'Successfully proved designs equivalent' $$dir/eqy.log; then \
	  echo "[proof] $*: equivalent, $$partitions partitions proved, $$(cat $$dir/time.txt)"; \
	else \
	  tail -n 20 $$dir/eqy.log; echo "[proof] $*: not proved (exit $$status, log $$dir/eqy.log)"; exit 1; \
	fi

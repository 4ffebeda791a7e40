# PLANTED FAULTS
# "make mutants" runs the rows of dv/mutants.rst whose unit is in MUTANT_UNITS.
# Each row is built from its own copy of rtl/ in build/mutants/<id>/ with the
# flags of its test, and runs with the test's plusargs and seed.
MUTANT_UNITS   ?= pf_ctx_store pf_ffe pf_ffe_lane pf_egress pf_demap pf_rotate pf_ingress pf_bps \
  pf_sched pf_bps_dist pf_foe pf_regs pf_adapt pf_adapt_cma pf_cordic
MUTANT_DIR     := $(BUILD_DIR)/mutants
MUTANT_JOBS    ?= $(shell nproc)
MUTANT_TIMEOUT ?= $(PF_TEST_TIMEOUT)
MUTANT_SCRIPT  := $(PYTHON) scripts/mutants.py --build $(MUTANT_DIR)

# The table is read only when a mutant goal is asked for, to keep other goals fast
ifneq ($(filter mutants mutant-%,$(MAKECMDGOALS)),)
MUTANT_ROWS := $(shell $(MUTANT_SCRIPT) rows $(MUTANT_UNITS))
endif
MUTANT_IDS := $(foreach row,$(MUTANT_ROWS),$(firstword $(subst :, ,$(row))))

# Test flags with every file list and rtl/ path moved into the mutant's copy
pf_mutant_flags = $(foreach word,$(subst $(BUILD_DIR)/$(PF_TEST_BUILD_$(2))/obj,$(MUTANT_DIR)/$(1)/obj,$(PF_TEST_VFLAGS_$(2))),\
  $(if $(filter %.f,$(word)),$(MUTANT_DIR)/$(1)/$(word),$(patsubst rtl/%,$(MUTANT_DIR)/$(1)/rtl/%,$(word))))

# ID, TEST
define pf_mutant
.PHONY: mutant-$(1)
mutant-$(1): $(PF_TEST_PREREQ_$(2))
	@test -n "$(PF_TEST_TOP_$(2))" || { echo "ERROR: $(1) names $(2), which is not a Verilator test"; exit 1; }
	@rm -f $(MUTANT_DIR)/$(1)/result
	@$(MUTANT_SCRIPT) apply $(1) $(MUTANT_DIR)/$(1) $(filter %.f,$(PF_TEST_LISTS_$(2)))
	@dir=$(MUTANT_DIR)/$(1); result=build-error; \
	if $(VERILATOR) $(call pf_mutant_flags,$(1),$(2)) > $$$$dir/build.log 2>&1; then \
	  status=0; timeout $(MUTANT_TIMEOUT) $$$$dir/obj/V$(PF_TEST_TOP_$(2)) $(PF_RUN_FLAGS) $(PF_TEST_ARGS_$(2)) \
	    > $$$$dir/run.log 2>&1 || status=$$$$?; \
	  if [ $$$$status -eq 0 ] && grep -qE '$(PF_PASS_REGEX)' $$$$dir/run.log; then result=survived; \
	  elif [ $$$$status -eq 124 ]; then result=timeout; \
	  else result=killed; fi; \
	fi; \
	echo $$$$result > $$$$dir/result
endef

$(foreach row,$(MUTANT_ROWS),$(eval $(call pf_mutant,$(firstword $(subst :, ,$(row))),$(lastword $(subst :, ,$(row))))))

.PHONY: mutants
mutants:
	@test -n "$(MUTANT_IDS)" || { echo "ERROR: no row of dv/mutants.rst is in MUTANT_UNITS ($(MUTANT_UNITS))"; exit 1; }
	@$(MAKE) -f $(firstword $(MAKEFILE_LIST)) --no-print-directory -k -j$(MUTANT_JOBS) $(addprefix mutant-,$(MUTANT_IDS)) || true
	@$(MUTANT_SCRIPT) report $(MUTANT_IDS)

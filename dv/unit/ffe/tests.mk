# FFE UNIT BENCHES
# unit_ffe, on the default build, is in dv/tests.mk
$(eval $(call pf_verilator_test,unit_ffe_min,pf_ffe_tb,rtl/pf_build_min.f,dv/unit/ffe/pf_ffe_tb.sv,))
$(eval $(call pf_verilator_test,unit_ffe_max,pf_ffe_tb,rtl/pf_build_max.f,dv/unit/ffe/pf_ffe_tb.sv,))
TESTS += unit_ffe_min unit_ffe_max

# INPUT REGISTER COPIES
# Reads the netlist of "make synth-unit UNIT=pf_ffe" (default build, groups
# of four lanes) and fails unless every group has its own copies and each
# copy reaches the lanes of its own group only. Not run in CI.
PF_FFE_NETLIST ?= $(BUILD_DIR)/synth-pf_ffe/pf_ffe.v
.PHONY: ffe-groups

ffe-groups:
	@test -s $(PF_FFE_NETLIST) || { echo "ERROR: no netlist $(PF_FFE_NETLIST), run make synth-unit UNIT=pf_ffe" >&2; exit 1; }
	$(PYTHON) dv/unit/ffe/pf_ffe_groups.py $(PF_FFE_NETLIST) --lanes 4 --groups 8

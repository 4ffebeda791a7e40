# PILOT UNIT BENCHES
$(eval $(call pf_verilator_test,unit_pilot,pf_pilot_tb,rtl/pf_build_default.f,dv/unit/pf_unit_ref_pkg.sv dv/unit/pilot/pf_pilot_tb.sv,))
$(eval $(call pf_verilator_test,unit_pilot_min,pf_pilot_tb,rtl/pf_build_min.f,dv/unit/pf_unit_ref_pkg.sv dv/unit/pilot/pf_pilot_tb.sv,))
TESTS += unit_pilot unit_pilot_min

# ADAPTATION UNIT BENCH
$(eval $(call pf_verilator_test,unit_adapt,pf_adapt_tb,rtl/pf_build_default.f,dv/unit/pf_unit_ref_pkg.sv dv/unit/adapt/pf_adapt_tb.sv,))
$(eval $(call pf_verilator_test,unit_adapt_min,pf_adapt_tb,rtl/pf_build_min.f,dv/unit/pf_unit_ref_pkg.sv dv/unit/adapt/pf_adapt_tb.sv,))
$(eval $(call pf_verilator_test,unit_adapt_max,pf_adapt_tb,rtl/pf_build_max.f,dv/unit/pf_unit_ref_pkg.sv dv/unit/adapt/pf_adapt_tb.sv,))
TESTS += unit_adapt unit_adapt_min unit_adapt_max
SIM_TESTS += unit_adapt_min

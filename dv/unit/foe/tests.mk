$(eval $(call pf_verilator_test,unit_foe,pf_foe_tb,rtl/pf_build_default.f,dv/unit/pf_unit_ref_pkg.sv dv/unit/foe/pf_foe_tb.sv,))
$(eval $(call pf_verilator_test,unit_foe_min,pf_foe_tb,rtl/pf_build_min.f,dv/unit/pf_unit_ref_pkg.sv dv/unit/foe/pf_foe_tb.sv,))
TESTS += unit_foe unit_foe_min

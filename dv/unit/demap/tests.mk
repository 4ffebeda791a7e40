# DEMAPPER UNIT BENCHES
$(eval $(call pf_verilator_test,unit_demap,pf_demap_tb,rtl/pf_build_default.f,dv/unit/pf_unit_ref_pkg.sv dv/unit/demap/pf_demap_tb.sv,))
$(eval $(call pf_verilator_test,unit_demap_min,pf_demap_tb,rtl/pf_build_min.f,dv/unit/pf_unit_ref_pkg.sv dv/unit/demap/pf_demap_tb.sv,))
TESTS += unit_demap unit_demap_min

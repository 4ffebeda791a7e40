$(eval $(call pf_verilator_test,unit_bps,pf_bps_tb,rtl/pf_build_default.f,dv/unit/pf_unit_ref_pkg.sv dv/unit/bps/pf_bps_tb.sv,))
$(eval $(call pf_verilator_test,unit_bps_min,pf_bps_tb,rtl/pf_build_min.f,dv/unit/pf_unit_ref_pkg.sv dv/unit/bps/pf_bps_tb.sv,))
$(eval $(call pf_verilator_test,unit_bps_max,pf_bps_tb,rtl/pf_build_max.f,dv/unit/pf_unit_ref_pkg.sv dv/unit/bps/pf_bps_tb.sv,))
TESTS += unit_bps unit_bps_min unit_bps_max
$(eval $(call pf_verilator_test,unit_bps_argmin,pf_bps_argmin_tb,rtl/pf_build_default.f,dv/unit/pf_unit_ref_pkg.sv dv/unit/bps/pf_bps_argmin_tb.sv,))
$(eval $(call pf_verilator_test,unit_bps_argmin_min,pf_bps_argmin_tb,rtl/pf_build_min.f,dv/unit/pf_unit_ref_pkg.sv dv/unit/bps/pf_bps_argmin_tb.sv,))
$(eval $(call pf_verilator_test,unit_bps_argmin_max,pf_bps_argmin_tb,rtl/pf_build_max.f,dv/unit/pf_unit_ref_pkg.sv dv/unit/bps/pf_bps_argmin_tb.sv,))
TESTS += unit_bps_argmin unit_bps_argmin_min unit_bps_argmin_max

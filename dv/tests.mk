# Tests run by "make test". Declare each one with
#   $(eval $(call pf_verilator_test,NAME,TOP,FILE_LISTS,SOURCES,PLUSARGS[,VERILATOR_FLAGS[,PREREQUISITES]]))
# and add NAME to TESTS. KNOWN_FAIL lists tests that run but do not fail the
# target, and SIM_TESTS the tests that also run on the simulator.

TESTS      :=
KNOWN_FAIL :=
SIM_TESTS  :=

# UNIT BENCHES
$(eval $(call pf_verilator_test,unit_ctx_store,pf_ctx_store_tb,rtl/pf_build_default.f,dv/unit/ctx_store/pf_ctx_store_tb.sv,))
$(eval $(call pf_verilator_test,unit_ctx_store_min,pf_ctx_store_tb,rtl/pf_build_min.f,dv/unit/ctx_store/pf_ctx_store_tb.sv,))
$(eval $(call pf_verilator_test,unit_ctx_store_max,pf_ctx_store_tb,rtl/pf_build_max.f,dv/unit/ctx_store/pf_ctx_store_tb.sv,))
$(eval $(call pf_verilator_test,unit_ffe,pf_ffe_tb,rtl/pf_build_default.f,dv/unit/ffe/pf_ffe_tb.sv,))
TESTS += unit_ctx_store unit_ctx_store_min unit_ctx_store_max unit_ffe
SIM_TESTS += unit_ctx_store unit_ffe

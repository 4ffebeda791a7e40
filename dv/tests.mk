# Tests run by "make test". Declare each one with
#   $(eval $(call pf_verilator_test,NAME,TOP,FILE_LISTS,SOURCES,PLUSARGS[,VERILATOR_FLAGS[,PREREQUISITES]]))
# and add NAME to TESTS. KNOWN_FAIL lists tests that run but do not fail the
# target, and SIM_TESTS the tests that also run on the simulator.

TESTS      :=
KNOWN_FAIL :=
SIM_TESTS  :=

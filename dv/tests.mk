# Tests run by "make test". Declare each one with
#   $(eval $(call pf_verilator_test,NAME,TOP,FILE_LISTS,SOURCES,PLUSARGS[,VERILATOR_FLAGS[,PREREQUISITES]]))
# and add NAME to TESTS. KNOWN_FAIL lists the known failures, each with the
# line it fails on in KNOWN_FAIL_MESSAGE_NAME (KNOWN FAILURES in the Makefile),
# and SIM_TESTS the tests that also run on the simulator.

TESTS      :=
KNOWN_FAIL :=
SIM_TESTS  :=

# UNIT BENCHES
$(eval $(call pf_verilator_test,unit_ctx_store,pf_ctx_store_tb,rtl/pf_build_default.f dv/formal/pf_checks.f,dv/unit/pf_unit_ref_pkg.sv dv/unit/ctx_store/pf_ctx_store_tb.sv,))
$(eval $(call pf_verilator_test,unit_ctx_store_min,pf_ctx_store_tb,rtl/pf_build_min.f dv/formal/pf_checks.f,dv/unit/pf_unit_ref_pkg.sv dv/unit/ctx_store/pf_ctx_store_tb.sv,))
$(eval $(call pf_verilator_test,unit_ctx_store_max,pf_ctx_store_tb,rtl/pf_build_max.f dv/formal/pf_checks.f,dv/unit/pf_unit_ref_pkg.sv dv/unit/ctx_store/pf_ctx_store_tb.sv,))
$(eval $(call pf_verilator_test,unit_ffe,pf_ffe_tb,rtl/pf_build_default.f,dv/unit/ffe/pf_ffe_tb.sv,))
TESTS += unit_ctx_store unit_ctx_store_min unit_ctx_store_max unit_ffe
SIM_TESTS += unit_ctx_store unit_ffe

# TOP-LEVEL TESTBENCH
# Every test runs pf_tb with the bit-exact model behind DPI-C. Channel vectors
# are generated into the test's own build folder before the run.
PF_TB_LIST    := dv/tb/pf_tb.f dv/formal/pf_checks.f
PF_TB_MODEL   := $(filter-out %selftest.cpp,$(wildcard dv/model/*.cpp))
PF_TB_CHANNEL := python3 dv/py/pf_channel.py

# The top-level tests run long enough to pay for an optimized fast path.
PF_TB_OPT_FAST ?= -O1
$(foreach list,default min max ctx6,$(eval PF_OPT_FAST_tb_pf_build_$(list) := $(PF_TB_OPT_FAST)))

# NAME, TEST, BUILD_LIST[, PLUSARGS[, PREREQUISITES]]: one compiled testbench per build list
define pf_tb_test
$(eval $(call pf_verilator_test,$(1),pf_tb,$(3) $(PF_TB_LIST),$(PF_TB_MODEL),+test=$(2) +name=$(1) $(4),,$(5),tb_$(basename $(notdir $(3)))))
endef

# NAME, CHANNEL_OPTIONS: writes build/NAME/channel.blocks.hex and .bits.hex, again whenever the
# generator or the options in this file change
define pf_tb_vectors
$(BUILD_DIR)/$(1)/channel.blocks.hex: dv/py/pf_channel.py dv/tests.mk
	@mkdir -p $$(@D)
	$(PF_TB_CHANNEL) $(2) --out $(BUILD_DIR)/$(1)/channel > $(BUILD_DIR)/$(1)/channel.log
endef

PF_TB_VECTORS = +vectors=$(BUILD_DIR)/$(1)/channel
PF_TB_VECTOR_FILE = $(BUILD_DIR)/$(1)/channel.blocks.hex

$(eval $(call pf_tb_vectors,pilots_off,--blocks 200 --freq-offset-hz 50e6 --dgd-ps 10))
$(eval $(call pf_tb_vectors,pilot_40,--blocks 300 --pilot-period 40 --freq-offset-hz 50e6 --dgd-ps 10))
$(eval $(call pf_tb_vectors,pilot_256,--blocks 300 --pilot-period 256 --freq-offset-hz 50e6 --dgd-ps 10))
$(eval $(call pf_tb_vectors,slips,--blocks 300 --pilot-period 40 --slips 3001 6000))
$(eval $(call pf_tb_vectors,saturation,--blocks 200 --pilot-period 40 --saturate))
$(eval $(call pf_tb_vectors,commit_keep_format_mid_frame,--blocks 500 --pilot-period 40 --freq-offset-hz 20e6))
$(eval $(call pf_tb_vectors,pilot_90,--blocks 300 --pilot-period 90 --freq-offset-hz 50e6 --dgd-ps 10))
$(eval $(call pf_tb_vectors,pilot_100,--blocks 300 --pilot-period 100 --freq-offset-hz 50e6 --dgd-ps 10))
$(eval $(call pf_tb_vectors,pol_swap,--syms-per-block 8 --blocks 1200 --pilot-period 40 --pol-swap --freq-offset-hz 20e6))
$(eval $(call pf_tb_vectors,accuracy_qpsk,--blocks 8000 --pilot-period 40 --snr-db 12 --freq-offset-hz 50e6 --linewidth-hz 100e3 --dgd-ps 10))

$(eval $(call pf_tb_test,share_4,share_4,rtl/pf_build_default.f))
$(eval $(call pf_tb_test,share_4_min,share_4,rtl/pf_build_min.f))
$(eval $(call pf_tb_test,share_4_max,share_4,rtl/pf_build_max.f))
$(eval $(call pf_tb_test,share_16,share_16,rtl/pf_build_default.f))
$(eval $(call pf_tb_test,share_32,share_32,rtl/pf_build_default.f))
$(foreach t,pilots_off pilot_40 pilot_90 pilot_100 pilot_256 slips saturation commit_keep_format_mid_frame,\
  $(eval $(call pf_tb_test,$(t),$(t),rtl/pf_build_default.f,$(call PF_TB_VECTORS,$(t)),$(call PF_TB_VECTOR_FILE,$(t)))))
$(eval $(call pf_tb_test,accuracy_qpsk,accuracy,rtl/pf_build_default.f,$(call PF_TB_VECTORS,accuracy_qpsk),$(call PF_TB_VECTOR_FILE,accuracy_qpsk)))
$(foreach t,backpressure_random backpressure_long global_reset_mid_traffic soft_reset_mid_traffic \
  restart_commit llr_4bit llr_5bit multi_context_isolation apb_unmapped,\
  $(eval $(call pf_tb_test,$(t),$(t),rtl/pf_build_default.f)))
$(eval $(call pf_tb_test,bad_tdest,bad_tdest,dv/tb/pf_build_ctx6.f))
$(foreach t,drain_disabled share_change_isolation,$(eval $(call pf_tb_test,$(t),$(t),rtl/pf_build_default.f)))
$(eval $(call pf_tb_test,pol_swap,pol_swap,rtl/pf_build_min.f,$(call PF_TB_VECTORS,pol_swap),$(call PF_TB_VECTOR_FILE,pol_swap)))
# The pilot pair straddles two blocks: with P = 8 and a one-symbol FFE delay,
# a first pilot sent at symbol 6 reaches the output in lane 7.
$(eval $(call pf_tb_vectors,pilot_straddle,--syms-per-block 8 --blocks 1200 --pilot-period 40 --pilot-offset 6 --freq-offset-hz 20e6))
$(eval $(call pf_tb_test,pilot_straddle,pilot_straddle,rtl/pf_build_min.f,$(call PF_TB_VECTORS,pilot_straddle),$(call PF_TB_VECTOR_FILE,pilot_straddle)))
$(eval $(call pf_tb_test,status_sticky,status_sticky,rtl/pf_build_min.f))
$(eval $(call pf_tb_test,cma_saturation,cma_saturation,rtl/pf_build_min.f))
$(foreach t,relock_new_offset reacquire_budget share_4_28 first_cycle_after_reset sym_level_commit,\
  $(eval $(call pf_tb_test,$(t),$(t),rtl/pf_build_min.f)))

TESTS += share_4 share_4_min share_4_max share_16 share_32 pilots_off pilot_40 pilot_256 slips \
  saturation backpressure_random backpressure_long global_reset_mid_traffic soft_reset_mid_traffic \
  restart_commit commit_keep_format_mid_frame llr_4bit llr_5bit multi_context_isolation bad_tdest \
  apb_unmapped pilot_90 pilot_100 pol_swap pilot_straddle status_sticky cma_saturation relock_new_offset reacquire_budget drain_disabled share_4_28 \
  share_change_isolation first_cycle_after_reset sym_level_commit pf_model_selftest
SIM_TESTS += share_4 share_32

# FORMATS
# Source levels put L at 32 ADC units, so sym_level 128 applies in every format (RMS per real
# component of L/sqrt(2), L, L*sqrt(3) and L*sqrt(5)).
PF_TB_AMPLITUDE_bpsk  := 22.6
PF_TB_AMPLITUDE_qpsk  := 32
PF_TB_AMPLITUDE_8qam  := 55.4
PF_TB_AMPLITUDE_16qam := 71.6
PF_TB_FORMATS := bpsk qpsk 8qam 16qam

# Every slip file steps on the second pilot of a frame (3001), on a first pilot (6000) and on a
# data symbol (8005, position 5 of its frame).
$(foreach f,$(PF_TB_FORMATS),$(eval $(call pf_tb_vectors,slips_formats/$(f),--syms-per-block 8 --blocks 1200 \
  --format $(f) --amplitude $(PF_TB_AMPLITUDE_$(f)) --pilot-period 40 --slips 3001 6000 8005)))
$(eval $(call pf_tb_vectors,saturation_16qam,--syms-per-block 8 --blocks 800 --format 16qam --pilot-period 40 --saturate))
$(eval $(call pf_tb_vectors,bpsk_elliptical,--syms-per-block 8 --blocks 1500 --format bpsk --elliptical \
  --amplitude $(PF_TB_AMPLITUDE_bpsk) --pilot-period 40))
$(eval $(call pf_tb_vectors,vector_run_example,--syms-per-block 8 --blocks 2000 --format qpsk \
  --pilot-period 64 --snr-db 16 --freq-offset-hz 20e6 --linewidth-hz 100e3 --dgd-ps 10))

$(foreach t,formats_shares format_reconfig multi_context_isolation_formats,\
  $(eval $(call pf_tb_test,$(t),$(t),rtl/pf_build_default.f)))
$(foreach t,update_delay_corner commit_share_format_stalled format_registers,\
  $(eval $(call pf_tb_test,$(t),$(t),rtl/pf_build_min.f)))
$(eval $(call pf_tb_test,formats_shares_min,formats_shares,rtl/pf_build_min.f))
$(eval $(call pf_tb_test,formats_shares_max,formats_shares,rtl/pf_build_max.f))
$(eval $(call pf_tb_test,slips_formats,slips_formats,rtl/pf_build_min.f,+vectors=$(BUILD_DIR)/slips_formats,\
  $(foreach f,$(PF_TB_FORMATS),$(call PF_TB_VECTOR_FILE,slips_formats/$(f)))))
$(foreach t,saturation_16qam bpsk_elliptical,\
  $(eval $(call pf_tb_test,$(t),$(t),rtl/pf_build_min.f,$(call PF_TB_VECTORS,$(t)),$(call PF_TB_VECTOR_FILE,$(t)))))

# vector_run takes the channel from +vectors and the configuration from plusargs. Long channel
# runs name it the same way, outside TESTS.
$(eval $(call pf_tb_test,vector_run_example,vector_run,rtl/pf_build_min.f,$(call PF_TB_VECTORS,vector_run_example) \
  +format=1 +groups=2 +period=64 +sym_level=128 +cma_radius=128 +rde=0 +llr_scale=16 +llr_width4=0 \
  +cma_periods=16,$(call PF_TB_VECTOR_FILE,vector_run_example)))

PF_TB_FORMAT_TESTS := formats_shares formats_shares_min formats_shares_max slips_formats saturation_16qam bpsk_elliptical format_reconfig \
  multi_context_isolation_formats update_delay_corner commit_share_format_stalled format_registers
TESTS += $(PF_TB_FORMAT_TESTS) vector_run_example

# PILOT PAIR WRAP AND FREQUENCY AVERAGE COMMIT
# pilot_pair_wrap restarts with the pilot pair at frame positions N-1 and 0. foe_alpha_commit
# lowers foe_alpha on a settled context (review case V1) beside seven others.
$(eval $(call pf_tb_test,pilot_pair_wrap,pilot_pair_wrap,rtl/pf_build_min.f))
$(eval $(call pf_tb_test,foe_alpha_commit,foe_alpha_commit,rtl/pf_build_default.f))
TESTS += pilot_pair_wrap foe_alpha_commit

# EGRESS RULE, PROPERTIES AND COVER POINTS
# The egress tests check the egress rule: selection from the ready bits of the
# cycle before, and no path from m_axis_tready_i to the m_axis outputs.
PF_TB_EGRESS_TESTS := egress_ready_fall egress_ready_rise egress_4_28 egress_soft_reset_presented egress_valid_fall
$(foreach t,props_formats_soft_reset settings_sweep generation_wrap $(PF_TB_EGRESS_TESTS),\
  $(eval $(call pf_tb_test,$(t),$(t),rtl/pf_build_min.f)))
$(foreach t,egress_full_calendar_1 egress_full_calendar_8,$(eval $(call pf_tb_test,$(t),$(t),rtl/pf_build_default.f)))
TESTS += props_formats_soft_reset settings_sweep generation_wrap $(PF_TB_EGRESS_TESTS) egress_full_calendar_1 egress_full_calendar_8
SIM_TESTS += props_formats_soft_reset

# egress_round_robin predicts the beat of every cycle from the four rules, the round robin among
# them, on each build.
$(eval $(call pf_tb_test,egress_round_robin,egress_round_robin,rtl/pf_build_default.f))
$(eval $(call pf_tb_test,egress_round_robin_min,egress_round_robin,rtl/pf_build_min.f))
$(eval $(call pf_tb_test,egress_round_robin_max,egress_round_robin,rtl/pf_build_max.f))
TESTS += egress_round_robin egress_round_robin_min egress_round_robin_max

# The first step of the slips files lands on the second pilot of a frame (3001 is 1 modulo 40), so
# this run puts it on a data symbol.
$(eval $(call pf_tb_vectors,slips_data_symbol,--syms-per-block 8 --blocks 1200 --pilot-period 40 --slips 3005 6000))
$(eval $(call pf_tb_test,slips_data_symbol,slips_data_symbol,rtl/pf_build_min.f,$(call PF_TB_VECTORS,slips_data_symbol),\
  $(call PF_TB_VECTOR_FILE,slips_data_symbol)))
TESTS += slips_data_symbol

# FORMAT RECONFIGURATION AT 28 SLOTS
# Context 0 (28 slots, 11.9 GBd) goes from DP-QPSK to DP-16-QAM at symbol 32800, frame position
# 32 of 64. The receiver gain steps there from the DP-QPSK level L of 32 ADC units to the
# DP-16-QAM level of 20, the levels of the channel ranges.
PF_RECONFIG_28_CHANGE := 32800
$(eval $(call pf_tb_vectors,format_reconfig_28,--format qpsk --format-change $(PF_RECONFIG_28_CHANGE) 16qam \
  --level-adc 32 --level-adc-after 20 --blocks 3600 --baud 1.19e10 --pilot-period 64 --snr-db 24 --dgd-ps 50 \
  --sop-rate-hz 1e5 --linewidth-hz 5e5 --seed 1))
$(eval $(call pf_tb_test,format_reconfig_28,format_reconfig_28,rtl/pf_build_default.f,$(call PF_TB_VECTORS,format_reconfig_28) \
  +period=64 +format_change=$(PF_RECONFIG_28_CHANGE),$(call PF_TB_VECTOR_FILE,format_reconfig_28)))
TESTS += format_reconfig_28
# Known failure, listed with its figures in the README: DP-16-QAM relocks but keeps bit errors.
KNOWN_FAIL += format_reconfig_28
KNOWN_FAIL_MESSAGE_format_reconfig_28 := format_reconfig_28 failed: '{"bit errors after relock"}

# CONTEXT HELD IN CMA
$(eval $(call pf_tb_test,cma_hold,cma_hold,rtl/pf_build_default.f))
TESTS += cma_hold

# ADAPTATION MODE PER UPDATE PERIOD
# adapt_resume sets adapt_en on a context that ran 12 periods without it, and mode_commit lowers
# cma_periods and clears rde, each in mid-period.
$(foreach t,adapt_resume mode_commit,$(eval $(call pf_tb_test,$(t),$(t),rtl/pf_build_default.f)))
TESTS += adapt_resume mode_commit

# RECORDS AT EVERY PERIOD END
# foe_track_adapt_off applies the frequency of zero-delta records, restart_after_freq restarts a
# context whose applied frequency moved, and slips_groups runs the slip files of DP-QPSK and
# DP-16-QAM at one and eight groups.
$(foreach t,foe_track_adapt_off restart_after_freq,$(eval $(call pf_tb_test,$(t),$(t),rtl/pf_build_min.f)))
$(eval $(call pf_tb_test,adapt_en_commit_groups,adapt_en_commit_groups,rtl/pf_build_default.f))
$(eval $(call pf_tb_test,slips_groups,slips_groups,rtl/pf_build_min.f,+vectors=$(BUILD_DIR)/slips_formats,\
  $(foreach f,qpsk 16qam,$(call PF_TB_VECTOR_FILE,slips_formats/$(f)))))
TESTS += foe_track_adapt_off adapt_en_commit_groups restart_after_freq slips_groups

# MODEL SELF-CHECK
.PHONY: pf_model_selftest
pf_model_selftest: $(wildcard dv/model/*.cpp dv/model/*.h)
	@mkdir -p $(BUILD_DIR)/pf_model_selftest
	@rm -f $(BUILD_DIR)/pf_model_selftest/result
	@g++ -std=c++17 -O2 -Wall -o $(BUILD_DIR)/pf_model_selftest/selftest \
	  $(filter-out dv/model/pf_dpi.cpp,$(filter %.cpp,$^))
	@if $(BUILD_DIR)/pf_model_selftest/selftest > $(BUILD_DIR)/pf_model_selftest/run.log 2>&1; then \
	  echo PASS > $(BUILD_DIR)/pf_model_selftest/result; echo "[pass] pf_model_selftest"; \
	else echo FAIL > $(BUILD_DIR)/pf_model_selftest/result; cat $(BUILD_DIR)/pf_model_selftest/run.log; exit 1; fi

# LONG RUNS
# None of these is part of "make test". "make accuracy" runs the accuracy target:
# the engine on the DP-16-QAM reference channel, bit-exact against the model over
# about 1.1 million bits, and the comparison of the bit-exact model with the
# floating-point model on the same vectors (accuracy-model in dv/py/tests.mk).
# accuracy_qpsk is the DP-QPSK run of about 10^6 bits.
$(eval $(call pf_tb_vectors,accuracy_16qam,--format 16qam --blocks 5500 --pilot-period 64 --snr-db 14.2 \
  --dgd-ps 50 --linewidth-hz 5e5 --level-adc 20 --seed 1))
$(eval $(call pf_tb_test,accuracy_16qam,vector_run,rtl/pf_build_default.f,$(call PF_TB_VECTORS,accuracy_16qam) \
  +format=3 +groups=4 +period=64 +sym_level=128 +cma_radius=845 +rde=0 +llr_scale=16 +llr_width4=0 \
  +upd_log2=4 +mu_cma=7 +mu_dd=4 +cma_periods=16 +foe_alpha=10 +cycles=2000000,$(call PF_TB_VECTOR_FILE,accuracy_16qam)))

.PHONY: accuracy
accuracy: accuracy_16qam accuracy-model

# CHANNEL RANGES THROUGH THE ENGINE
# The margin runs of channel-ranges (dv/py/pf_ranges.py) through vector_run on
# the default build: the same vectors and the same receiver settings per
# format and share, each beat checked against the model.
PF_RANGE_CHANNEL   := --pilot-period 64 --linewidth-hz 1e5 --freq-offset-hz 5e6 --blocks 4000 --seed 1
PF_RANGE_GEN_qpsk  := --format qpsk --level-adc 32 --snr-db 14
PF_RANGE_GEN_16qam := --format 16qam --level-adc 20 --snr-db 24
PF_RANGE_BAUD_1    := 1.7e+09
PF_RANGE_BAUD_8    := 1.36e+10
PF_RANGE_RX_qpsk_1  := +format=1 +cma_radius=128 +upd_log2=2 +mu_cma=2 +mu_dd=1 +cma_periods=64 +foe_en=1
PF_RANGE_RX_qpsk_8  := +format=1 +cma_radius=128 +upd_log2=4 +mu_cma=4 +mu_dd=3 +cma_periods=64 +foe_en=1
PF_RANGE_RX_16qam_1 := +format=3 +cma_radius=845 +upd_log2=2 +mu_cma=5 +mu_dd=2 +cma_periods=64 +foe_en=1
PF_RANGE_RX_16qam_8 := +format=3 +cma_radius=845 +upd_log2=4 +mu_cma=8 +mu_cma_half=1 +mu_dd=3 +cma_periods=64 +foe_en=1
PF_RANGE_RUNS :=

# FORMAT, GROUPS, DGD_PS, SOP_HZ
define pf_range_run
PF_RANGE_RUNS += range_$(1)_g$(2)_dgd$(3)_sop$(4)
$(call pf_tb_vectors,range_$(1)_g$(2)_dgd$(3)_sop$(4),$(PF_RANGE_GEN_$(1)) $(PF_RANGE_CHANNEL) \
  --baud $(PF_RANGE_BAUD_$(2)) --dgd-ps $(3) --sop-rate-hz $(4))
$(call pf_tb_test,range_$(1)_g$(2)_dgd$(3)_sop$(4),vector_run,rtl/pf_build_default.f,\
  $(call PF_TB_VECTORS,range_$(1)_g$(2)_dgd$(3)_sop$(4)) +groups=$(2) +period=64 +sym_level=128 \
  +llr_scale=16 +llr_width4=0 +foe_alpha=10 $(PF_RANGE_RX_$(1)_$(2)),\
  $(call PF_TB_VECTOR_FILE,range_$(1)_g$(2)_dgd$(3)_sop$(4)))
endef

$(foreach f,qpsk 16qam,$(foreach g,1 8,$(foreach d,10 50,$(foreach r,10000 100000,\
  $(eval $(call pf_range_run,$(f),$(g),$(d),$(r)))))))

# A run passes only if its context locks within PF_RANGE_LOCK_LIMIT symbols of
# its restart, as the testbench counts them (the end of the first locked block).
PF_RANGE_LOCK_LIMIT := 65536

.PHONY: channel-ranges-engine
channel-ranges-engine:
	+@$(MAKE) --no-print-directory -k $(PF_RANGE_RUNS); \
	for r in $(PF_RANGE_RUNS); do \
	  verdict=$$(cat $(BUILD_DIR)/$$r/result 2>/dev/null || echo FAIL); \
	  lock=$$(sed -n 's/.* lock at symbol \([0-9][0-9]*\),.*/\1/p' $(BUILD_DIR)/$$r/run.log 2>/dev/null | tail -n 1); \
	  if [ -z "$$lock" ]; then verdict=FAIL; lock=never; \
	  elif [ "$$lock" -gt $(PF_RANGE_LOCK_LIMIT) ]; then verdict=FAIL; fi; \
	  errors=$$(sed -n 's/.* \([0-9][0-9]* bit errors in [0-9][0-9]* bits after lock\)$$/\1/p' \
	    $(BUILD_DIR)/$$r/run.log 2>/dev/null | tail -n 1); \
	  printf '%s %s lock at %s, %s\n' $$r $$verdict $$lock "$${errors:-no count}"; \
	done | tee $(BUILD_DIR)/channel-ranges-engine.txt; \
	! grep -q ' FAIL ' $(BUILD_DIR)/channel-ranges-engine.txt

# APB ACCESS HELD BY THE RESET AND IRQ TIMING
# apb_read_reset holds a read's access phase across a global reset, irq_registered checks irq_o in
# every cycle against the masked status of the cycle before, and irq_reset keeps irq_o low through
# the reset and its first cycle.
$(foreach t,apb_read_reset irq_registered irq_reset,$(eval $(call pf_tb_test,$(t),$(t),rtl/pf_build_default.f)))
$(eval $(call pf_tb_test,irq_reset_min,irq_reset,rtl/pf_build_min.f))
TESTS += apb_read_reset irq_registered irq_reset irq_reset_min

# DP-8-QAM INNER-POINT RUNS
# One DP-8-QAM context at L = 20 ADC units on a clean channel (30 dB, 10 ps DGD, carrier phase
# 0.7 rad). From symbol 9000 on, every fifth frame carries 32 inner points on both polarizations
# after its pilots. The test runs the file at one, three and eight groups and fails on any bit error
# after acquisition.
PF_INNER_RUNS_PERIOD := 83
$(eval $(call pf_tb_vectors,dp8qam_inner_runs,--syms-per-block 8 --blocks 2000 --format 8qam --level-adc 20 \
  --snr-db 30 --dgd-ps 10 --carrier-phase 0.7 --pilot-period $(PF_INNER_RUNS_PERIOD) --inner-runs 9000 5 32 --seed 1))
$(eval $(call pf_tb_test,dp8qam_inner_runs,dp8qam_inner_runs,rtl/pf_build_min.f,\
  $(call PF_TB_VECTORS,dp8qam_inner_runs) +period=$(PF_INNER_RUNS_PERIOD),$(call PF_TB_VECTOR_FILE,dp8qam_inner_runs)))
TESTS += dp8qam_inner_runs

# DP-8-QAM OUTER-PAIR RUNS
# One DP-8-QAM context at L = 20 ADC units on a clean channel (30 dB, 10 ps DGD). After the pilots
# of every second frame from symbol START, each file sends LENGTH symbols of one outer pair, (3L, L)
# and (-3L, -L) on X and (3L, -L) and (-3L, L) on Y, with an inner point every SPACING symbols:
#   min build      START 9000, LENGTH 16, SPACING 4, one and three groups
#   default build  START 40000, LENGTH 32, SPACING 16, six groups
#   max build      START 40000, LENGTH 32, SPACING 16, six groups
# dp8qam_clean_channel runs a random DP-8-QAM file of the same channel on the min build at six
# groups. An unwrap that follows the best score alone steps onto the 36.87-degree image near
# symbols 23750 and 39720 of this file. Every test fails on any bit error after acquisition.
PF_PAIR_RUNS_PERIOD := 83
PF_DP8QAM_CLEAN := --format 8qam --level-adc 20 --snr-db 30 --dgd-ps 10 --pilot-period $(PF_PAIR_RUNS_PERIOD)
PF_PAIR_RUNS_CHANNEL := $(PF_DP8QAM_CLEAN) --seed 1
PF_PAIR_RUNS_SHARES_min := 1,3
PF_PAIR_RUNS_SHARES_default := 6
PF_PAIR_RUNS_SHARES_max := 6
$(eval $(call pf_tb_vectors,dp8qam_pair_runs,$(PF_PAIR_RUNS_CHANNEL) --blocks 2000 --syms-per-block 8 --carrier-phase 0.4189 \
  --pair-runs 9000 2 16 4))
$(eval $(call pf_tb_vectors,dp8qam_pair_runs_default,$(PF_PAIR_RUNS_CHANNEL) --blocks 2000 --syms-per-block 32 \
  --carrier-phase 0.2094 --pair-runs 40000 2 32 16))
$(eval $(call pf_tb_vectors,dp8qam_pair_runs_max,$(PF_PAIR_RUNS_CHANNEL) --blocks 4000 --syms-per-block 16 \
  --carrier-phase 0.2094 --pair-runs 40000 2 32 16))
$(eval $(call pf_tb_vectors,dp8qam_clean_channel,--blocks 8000 $(PF_DP8QAM_CLEAN) --syms-per-block 8 --seed 21))
$(eval $(call pf_tb_test,dp8qam_pair_runs,dp8qam_pair_runs,rtl/pf_build_min.f,$(call PF_TB_VECTORS,dp8qam_pair_runs) \
  +period=$(PF_PAIR_RUNS_PERIOD) +shares=$(PF_PAIR_RUNS_SHARES_min) +pair_length=16 +pair_spacing=4,\
  $(call PF_TB_VECTOR_FILE,dp8qam_pair_runs)))
$(eval $(call pf_tb_test,dp8qam_pair_runs_default,dp8qam_pair_runs,rtl/pf_build_default.f,\
  $(call PF_TB_VECTORS,dp8qam_pair_runs_default) +period=$(PF_PAIR_RUNS_PERIOD) \
  +shares=$(PF_PAIR_RUNS_SHARES_default) +pair_length=32 +pair_spacing=16,$(call PF_TB_VECTOR_FILE,dp8qam_pair_runs_default)))
$(eval $(call pf_tb_test,dp8qam_pair_runs_max,dp8qam_pair_runs,rtl/pf_build_max.f,\
  $(call PF_TB_VECTORS,dp8qam_pair_runs_max) +period=$(PF_PAIR_RUNS_PERIOD) \
  +shares=$(PF_PAIR_RUNS_SHARES_max) +pair_length=32 +pair_spacing=16,$(call PF_TB_VECTOR_FILE,dp8qam_pair_runs_max)))
$(eval $(call pf_tb_test,dp8qam_clean_channel,dp8qam_clean_channel,rtl/pf_build_min.f,\
  $(call PF_TB_VECTORS,dp8qam_clean_channel) +period=$(PF_PAIR_RUNS_PERIOD) +shares=6,\
  $(call PF_TB_VECTOR_FILE,dp8qam_clean_channel)))
TESTS += dp8qam_pair_runs dp8qam_pair_runs_default dp8qam_pair_runs_max dp8qam_clean_channel

# INGRESS ARRIVAL CONTRACT
# Beats at exact calendar slots: five adjacent groups at every offset, a beat in the round-start
# cycle that flushes a full FIFO, and a burst across a share change.
$(eval $(call pf_tb_test,ingress_five_groups,ingress_five_groups,rtl/pf_build_default.f))
$(eval $(call pf_tb_test,ingress_five_groups_min,ingress_five_groups,rtl/pf_build_min.f))
$(eval $(call pf_tb_test,ingress_five_groups_max,ingress_five_groups,rtl/pf_build_max.f))
$(eval $(call pf_tb_test,flush_cycle_beat,flush_cycle_beat,rtl/pf_build_default.f))
$(eval $(call pf_tb_test,flush_cycle_beat_min,flush_cycle_beat,rtl/pf_build_min.f))
$(eval $(call pf_tb_test,contract_share_change,contract_share_change,rtl/pf_build_default.f))
$(eval $(call pf_tb_test,contract_share_change_min,contract_share_change,rtl/pf_build_min.f))
TESTS += ingress_five_groups ingress_five_groups_min ingress_five_groups_max flush_cycle_beat \
  flush_cycle_beat_min contract_share_change contract_share_change_min

# EVENT CYCLES OF THE FLAGS AND COUNTERS
# Reads in cycles t + d and t + d + 1 of every row of the event-cycle table that the ports can place.
# The six-context build has TDEST codes above CONTEXTS, so it also runs the bad TDEST row.
$(eval $(call pf_tb_test,event_cycles,event_cycles,rtl/pf_build_default.f))
$(eval $(call pf_tb_test,event_cycles_ctx6,event_cycles,dv/tb/pf_build_ctx6.f))
TESTS += event_cycles event_cycles_ctx6

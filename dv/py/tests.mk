# PYTHON UNIT TESTS
# The scripts run in "make test" with the same result files as the benches.
PF_PY_ENV := OMP_NUM_THREADS=2 OPENBLAS_NUM_THREADS=2

.PHONY: py_channel py_float_model py_accuracy
py_channel py_float_model py_accuracy: py_%: dv/py/test_pf_%.py
	@mkdir -p $(BUILD_DIR)/$@
	@rm -f $(BUILD_DIR)/$@/result
	@if $(PF_PY_ENV) timeout $(PF_TEST_TIMEOUT) $(PYTHON) $< > $(BUILD_DIR)/$@/run.log 2>&1; then \
	  echo PASS > $(BUILD_DIR)/$@/result; echo "[pass] $@"; \
	else echo FAIL > $(BUILD_DIR)/$@/result; tail -n 20 $(BUILD_DIR)/$@/run.log; echo "[fail] $@"; exit 1; fi

TESTS += py_channel py_float_model py_accuracy

# BIT-EXACT MODEL ALONE
PF_ACCURACY_SOURCES := $(filter-out dv/model/pf_dpi.cpp dv/model/pf_model_selftest.cpp,$(wildcard dv/model/*.cpp))
PF_ACCURACY_DRIVER  := $(BUILD_DIR)/accuracy-model/pf_accuracy

$(PF_ACCURACY_DRIVER): $(PF_ACCURACY_SOURCES) $(wildcard dv/model/*.h)
	@mkdir -p $(@D)
	g++ -std=c++17 -O2 -Wall -DPF_ACCURACY_MAIN -o $@ $(PF_ACCURACY_SOURCES)

# ACCURACY AGAINST THE FLOATING-POINT MODEL
# DP-16-QAM at 6.8 GBd (16 slots), 500 kHz linewidth, 50 ps DGD, at the Es/N0
# where the floating-point model gives a BER of 2.0e-2, about 1.1 million bits
# after 1,024 warm-up blocks. accuracy-model runs the frequency estimate with
# foe_alpha 10, and accuracy-model-nofoe runs the same channel with it off.
PF_ACCURACY_CHANNEL := --format 16qam --blocks 5500 --pilot-period 64 --snr-db 14.2 --dgd-ps 50 \
  --linewidth-hz 5e5 --level-adc 20 --seed 1
PF_ACCURACY_RECEIVER := --groups 4 --mu-cma 7 --mu-dd 4 --cma-periods 16 --foe-alpha 10 --upd-log2 4 \
  --sym-level 128 --cma-radius 845 --llr-scale 16

.PHONY: accuracy-model accuracy-model-nofoe channel-ranges channel-ranges-float channel-ranges-float7
accuracy-model: $(PF_ACCURACY_DRIVER)
	$(PF_PY_ENV) $(PYTHON) dv/py/pf_accuracy.py --driver $< $(PF_ACCURACY_CHANNEL) $(PF_ACCURACY_RECEIVER) \
	  --label accuracy-model --out $(BUILD_DIR)/accuracy-model/16qam

accuracy-model-nofoe: $(PF_ACCURACY_DRIVER)
	$(PF_PY_ENV) $(PYTHON) dv/py/pf_accuracy.py --driver $< $(PF_ACCURACY_CHANNEL) $(PF_ACCURACY_RECEIVER) \
	  --no-foe --label accuracy-model-nofoe --out $(BUILD_DIR)/accuracy-model/16qam-nofoe

# CHANNEL RANGES
# DP-QPSK and DP-16-QAM at 10 and 50 ps DGD, 10 and 100 kHz SOP rotation, on
# 4 and 32 slots. Cases and options are listed in dv/py/pf_ranges.py.
PF_RANGES_JOBS := 6

channel-ranges: $(PF_ACCURACY_DRIVER)
	$(PF_PY_ENV) $(PYTHON) dv/py/pf_ranges.py --driver $< --jobs $(PF_RANGES_JOBS) --out $(BUILD_DIR)/channel-ranges

# The floating-point model alone on three seeds, at 6 and at 7 blocks of delay per group
PF_RANGES_FLOAT := $(PF_PY_ENV) $(PYTHON) dv/py/pf_ranges.py --seeds 1 2 3 --jobs $(PF_RANGES_JOBS)

channel-ranges-float:
	$(PF_RANGES_FLOAT) --out $(BUILD_DIR)/channel-ranges-float

channel-ranges-float7:
	$(PF_RANGES_FLOAT) --update-periods 7 --out $(BUILD_DIR)/channel-ranges-float7

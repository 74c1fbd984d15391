# Model self-test against the NumPy reference
MODEL_SRC := $(RTL)/common/ppy_pkg.sv dv/model/ppy_model_pkg.sv
# The self-test runs for seconds, so its C++ is built without optimization
MODEL_CXX_OPT ?= OPT_FAST=-O0 OPT_GLOBAL=-O0
MODEL_VFLAGS := --binary --timing -Wno-fatal -Wno-lint -Wno-style -O2 -j $(JOBS) --build-jobs $(JOBS)

test-model-build:
	@mkdir -p $(BUILD)/model
	@$(VERILATOR) $(MODEL_VFLAGS) $(if $(MODEL_CXX_OPT),-MAKEFLAGS "$(MODEL_CXX_OPT)") \
	  --top-module ppy_model_selftest -Mdir $(BUILD)/model/obj \
	  $(MODEL_SRC) dv/model/test/ppy_model_selftest.sv >$(BUILD)/model/build.log 2>&1 || \
	  { tail -n 40 $(BUILD)/model/build.log; false; }

test-model: test-model-build
	python3 dv/model/test/gen_selftest.py $(BUILD)/model/events.txt
	$(BUILD)/model/obj/Vppy_model_selftest +events=$(BUILD)/model/events.txt

# Top-level testbench: tb-<test> and tb-<test>-build for every test in the list, tb-build, tb-suite, tb-lint

RTL ?= rtl
BUILD ?= build

TB_CASES := dv/tests/cases/tb_tests.txt
TB_BUILD = $(BUILD)/tb
TB_RTL_LISTS = $(RTL)/ppy_src.f $(RTL)/ppy_checkers.f
TB_RTL_FLAGS = $(foreach list,$(TB_RTL_LISTS),-F $(list))
TB_MODEL := dv/model/ppy_model_pkg.sv
TB_SOURCES := $(TB_MODEL) $(shell cat dv/tb/tb.f) $(wildcard dv/tb/*.svh) dv/tb/ppy_tb_dpi.cpp
TB_JOBS ?= 2

tb_field = $(shell awk -v n=$(1) '$$1 == n {print $$$(2)}' $(TB_CASES))
tb_plusargs = $(shell awk -v n=$(1) '$$1 == n {for (k = 4; k <= NF; k++) printf "%s ", $$k}' $(TB_CASES))
TB_TESTS := $(shell awk '!/^\#/ && NF {print $$1}' $(TB_CASES))

TB_PARAMS_small := -GNUM_CHANNELS=8 -GNUM_LANES=64
TB_PARAMS_full := -GNUM_CHANNELS=48 -GNUM_LANES=512

# The zero-delay scheduling is left out, which saves about a tenth of the run
# time. Every delay in the testbench must then be non-zero, because a #0 met
# at run time stops the run with a ZERODLY error and fails the test.

# Lint of the testbench itself is tb-lint; the block's lint is the project's lint target
TB_VFLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  --timescale 1ns/1fs --x-initial unique --x-assign unique --no-sched-zero-delay \
  -Idv/tb --top-module ppy_tb_top -j $(TB_JOBS)

# C++ optimization of each build. The small build runs nearly every test, so
# its per-cycle code and the runtime library get -O2, which runs about 6%
# faster than -O1. The full build runs five tests and is several times the
# size, so -O1 keeps its compile short. The slow-path code (constructors and
# the coverage tables) stays at Verilator's -O0 in both.
TB_CXX_OPT_small := OPT_FAST=-O2 OPT_GLOBAL=-O2
TB_CXX_OPT_full := OPT_FAST=-O1 OPT_GLOBAL=-O1

# With TB_COVERAGE=1 the tests build and run on the coverage builds and each
# run leaves its data in $(BUILD)/coverage/data for make coverage. Only the
# RTL is instrumented for lines and branches (the control file goes first,
# because it applies to the files read after it).
TB_COVERAGE ?= 0
TB_CONTROL :=
ifeq ($(TB_COVERAGE),1)
TB_BUILD = $(BUILD)/coverage
TB_VFLAGS += --coverage-line --coverage-user
TB_CONTROL := dv/tb/tb_coverage.vlt
tb_coverage_file = +verilator+coverage+file+$(BUILD)/coverage/data/tb-$(1).dat
endif

$(TB_BUILD)/%/Vppy_tb_top: $(TB_SOURCES) $(TB_CONTROL) $(TB_RTL_LISTS) $(wildcard $(RTL)/*/*.sv $(RTL)/*/*.f)
	@mkdir -p $(@D)
	verilator $(TB_VFLAGS) $(TB_PARAMS_$*) $(if $(TB_CXX_OPT_$*),-MAKEFLAGS "$(TB_CXX_OPT_$*)") -Mdir $(@D)/obj -o ../Vppy_tb_top \
	  $(TB_CONTROL) $(TB_RTL_FLAGS) $(TB_MODEL) -f dv/tb/tb.f dv/tb/ppy_tb_dpi.cpp > $(@D)/build.log 2>&1 || \
	  { tail -n 40 $(@D)/build.log; exit 1; }

TB_BUILD_TARGETS := $(addsuffix -build,$(addprefix tb-,$(TB_TESTS)))

.PHONY: tb-build tb-suite tb-lint $(addprefix tb-,$(TB_TESTS)) $(TB_BUILD_TARGETS)

tb-build: $(TB_BUILD)/small/Vppy_tb_top $(TB_BUILD)/full/Vppy_tb_top

# Each test builds the variant that its line in the list names
.SECONDEXPANSION:
$(TB_BUILD_TARGETS): tb-%-build: $(TB_BUILD)/$$(call tb_field,$$*,2)/Vppy_tb_top

$(addprefix tb-,$(TB_TESTS)): tb-%: tb-%-build
	$(if $(call tb_coverage_file,$*),@mkdir -p $(BUILD)/coverage/data)
	$(TB_BUILD)/$(call tb_field,$*,2)/Vppy_tb_top +seed=$(call tb_field,$*,3) \
	  +verilator+seed+$(call tb_field,$*,3) +verilator+rand+reset+2 $(call tb_plusargs,$*) \
	  $(call tb_coverage_file,$*)

tb-suite: tb-build
	@awk '!/^#/ && NF {print "tb-" $$1, "tb-" $$1}' $(TB_CASES) > $(TB_BUILD)/suite.txt
	RTL=$(RTL) BUILD=$(BUILD) bash dv/run_suite.sh $(TB_BUILD)/suite.txt

tb-lint:
	verilator --lint-only -Wall --timescale 1ns/1fs -Idv/tb --top-module ppy_tb_top \
	  $(TB_PARAMS_small) $(TB_RTL_FLAGS) $(RTL)/lint_waivers.vlt $(TB_MODEL) dv/model/model_lint.vlt dv/tb/tb_waivers.vlt \
	  -f dv/tb/tb.f

# Correlator load: the largest BLOCK_CLOCKS figure of both full-size tests against the budget
LOAD_TESTS := all_channels_full load_recfg_full
LOAD_BUDGET := 7000

.PHONY: load
load: $(TB_BUILD)/full/Vppy_tb_top
	@mkdir -p $(BUILD)/load
	@status=0; largest=0; \
	for test in $(LOAD_TESTS); do \
	  $(MAKE) --no-print-directory tb-$$test > $(BUILD)/load/$$test.log 2>&1 || \
	    { echo "load: tb-$$test failed (log in $(BUILD)/load/$$test.log)"; status=1; }; \
	  figure=$$(sed -n 's/^load: max block clocks \([0-9][0-9]*\) .*/\1/p' $(BUILD)/load/$$test.log | tail -n 1); \
	  if [ -z "$$figure" ]; then echo "load: no BLOCK_CLOCKS figure from tb-$$test"; status=1; continue; fi; \
	  echo "load: tb-$$test max block clocks $$figure"; \
	  [ $$figure -gt $$largest ] && largest=$$figure; \
	done; \
	echo "load: max block clocks $$largest of 10,240 (budget 7,000)"; \
	[ $$largest -gt $(LOAD_BUDGET) ] && { echo "load: over budget"; status=1; }; \
	exit $$status

# Tests too long for the suite: tb-long-<test> for every test in the long list
TB_LONG_CASES := dv/tests/cases/tb_long_tests.txt
TB_LONG_TESTS := $(shell awk '!/^\#/ && NF {print $$1}' $(TB_LONG_CASES))
tb_long_field = $(shell awk -v n=$(1) '$$1 == n {print $$$(2)}' $(TB_LONG_CASES))
tb_long_plusargs = $(shell awk -v n=$(1) '$$1 == n {for (k = 4; k <= NF; k++) printf "%s ", $$k}' $(TB_LONG_CASES))

.PHONY: $(addprefix tb-long-,$(TB_LONG_TESTS))
$(addprefix tb-long-,$(TB_LONG_TESTS)): tb-long-%: $(TB_BUILD)/$$(call tb_long_field,$$*,2)/Vppy_tb_top
	$(TB_BUILD)/$(call tb_long_field,$*,2)/Vppy_tb_top +seed=$(call tb_long_field,$*,3) \
	  +verilator+seed+$(call tb_long_field,$*,3) +verilator+rand+reset+2 $(call tb_long_plusargs,$*)

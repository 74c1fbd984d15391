# PLL phase-error variance of the loops unit in closed loop, against the thermal-noise formula
PLL_VARIANCE_DIR := $(BUILD)/unit/pll_variance
PLL_VARIANCE_SIM := $(PLL_VARIANCE_DIR)/Vpll_variance_tb
PLL_VARIANCE_SEGMENTS ?= 30
PLL_VARIANCE_UPDATES ?= 2250
PLL_VARIANCE_SOURCES := $(wildcard $(RTL)/common/* $(RTL)/loops/*) \
  dv/unit/loops/pll_variance_tb.sv dv/tb/ppy_tb_rng.svh

# Nearly all of the run is clocks of the loops unit and its checkers. Verilator's and the
# compiler's slower optimizations and the scheduling without zero delays (the testbench has no
# #0) cut it by about 30% and leave every logged value the same.
$(PLL_VARIANCE_SIM): UNIT_VFLAGS += -O3 --no-sched-zero-delay -MAKEFLAGS "OPT_FAST=-O3 OPT_GLOBAL=-O2"

$(PLL_VARIANCE_SIM): $(PLL_VARIANCE_SOURCES)
	$(call unit_build,pll_variance,pll_variance_tb,+incdir+dv/tb $(COMMON_F) -F $(RTL)/loops/loops.f -F $(RTL)/loops/loops_checkers.f dv/unit/loops/pll_variance_tb.sv)

# Three suite entries start this build at once. The lock holds the others until the first has
# built, and they then find the model up to date.
pll-variance-build:
	@mkdir -p $(PLL_VARIANCE_DIR)
	@flock $(PLL_VARIANCE_DIR)/build.lock $(MAKE) -s --no-print-directory $(PLL_VARIANCE_SIM)

# Points are the testbench's indices as a hex mask: bit 0 is 25 dB-Hz at 0 Hz/s with the
# 2 Hz DLL and bit 2 the same at -1 Hz/s. $(1) log name, $(2) mask
define pll_variance_run
	$(PLL_VARIANCE_SIM) $(RUN_FLAGS) +verilator+seed+1 +seed=1 +points=$(2) \
	  +segments=$(PLL_VARIANCE_SEGMENTS) +updates=$(PLL_VARIANCE_UPDATES) \
	  +out=$(PLL_VARIANCE_DIR)/$(1).log
	python3 dv/unit/loops/pll_variance.py $(PLL_VARIANCE_DIR)/$(1).log $(2)
endef

# All eight points in one run
pll-variance: pll-variance-build
	$(call pll_variance_run,pll_variance,ff)

# The suite runs points 0 and 2 each alone, as they are listed as known failures, and the other
# six in one entry
pll-variance-main: pll-variance-build
	$(call pll_variance_run,pll_variance_main,fa)

pll-variance-point0: pll-variance-build
	$(call pll_variance_run,pll_variance_point0,01)

pll-variance-point2: pll-variance-build
	$(call pll_variance_run,pll_variance_point2,04)

.PHONY: pll-variance-build pll-variance pll-variance-main pll-variance-point0 pll-variance-point2

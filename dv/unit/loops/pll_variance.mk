# PLL phase-error variance of the loops unit in closed loop, against the thermal-noise formula
PLL_VARIANCE_DIR := $(BUILD)/unit/pll_variance
PLL_VARIANCE_SEGMENTS ?= 30
PLL_VARIANCE_UPDATES ?= 2250

# Nearly all of the run is clocks of the loops unit and its checkers. Verilator's and the
# compiler's slower optimizations and the scheduling without zero delays (the testbench has no
# #0) cut it by about a third and leave every logged value the same.
pll-variance-build: UNIT_VFLAGS += -O3 --no-sched-zero-delay -MAKEFLAGS "OPT_FAST=-O3 OPT_GLOBAL=-O2"

pll-variance-build:
	$(call unit_build,pll_variance,pll_variance_tb,+incdir+dv/tb $(COMMON_F) -F $(RTL)/loops/loops.f -F $(RTL)/loops/loops_checkers.f dv/unit/loops/pll_variance_tb.sv)

pll-variance: pll-variance-build
	$(PLL_VARIANCE_DIR)/Vpll_variance_tb $(RUN_FLAGS) +verilator+seed+1 +seed=1 \
	  +segments=$(PLL_VARIANCE_SEGMENTS) +updates=$(PLL_VARIANCE_UPDATES) \
	  +out=$(PLL_VARIANCE_DIR)/pll_variance.log
	python3 dv/unit/loops/pll_variance.py $(PLL_VARIANCE_DIR)/pll_variance.log

.PHONY: pll-variance-build pll-variance

# Unit tests; every test T has a T-build target and the run target T
UNIT_VFLAGS := --binary --timing --assert -Wno-fatal --x-initial unique --x-assign unique \
	-O2 -j $(JOBS) --build-jobs $(JOBS) --timescale 1ps/1ps
RUN_FLAGS := +verilator+rand+reset+2

# Verilates one unit testbench: $(1) name, $(2) top module, $(3) sources
define unit_build_model
	@mkdir -p $(BUILD)/unit/$(1)
	@$(VERILATOR) $(UNIT_VFLAGS) --top-module $(2) -Mdir $(BUILD)/unit/$(1) $(3) \
	  >$(BUILD)/unit/$(1)/build.log 2>&1 || { tail -n 40 $(BUILD)/unit/$(1)/build.log; false; }
endef

# UNIT_MODELS narrows a test's build to the models it names, for a first run
# on one size (UNIT_MODELS=correlator_small). Left empty, every model builds.
UNIT_MODELS ?=
unit_build = $(if $(UNIT_MODELS),$(if $(filter $(1),$(UNIT_MODELS)),$(call unit_build_model,$(1),$(2),$(3))),$(call unit_build_model,$(1),$(2),$(3)))

COMMON_F := -F $(RTL)/common/common.f

# Ingress
test-ingress-build:
	$(call unit_build,ingress,ppy_ingress_tb,--no-sched-zero-delay $(COMMON_F) -F $(RTL)/ingress/ingress.f -F $(RTL)/ingress/ingress_checkers.f dv/unit/ingress/ppy_ingress_tb.sv)

test-ingress: test-ingress-build
	$(BUILD)/unit/ingress/Vppy_ingress_tb $(RUN_FLAGS) +verilator+seed+1
	$(BUILD)/unit/ingress/Vppy_ingress_tb $(RUN_FLAGS) +verilator+seed+5
include dv/unit/host/host.mk

# Code memory
test-code-mem-build:
	$(call unit_build,code_mem,ppy_code_mem_tb,$(COMMON_F) -F $(RTL)/code_mem/code_mem.f -F $(RTL)/code_mem/code_mem_checkers.f dv/unit/code_mem/ppy_code_mem_tb.sv)

test-code-mem: test-code-mem-build
	$(BUILD)/unit/code_mem/Vppy_code_mem_tb $(RUN_FLAGS) +verilator+seed+1
	$(BUILD)/unit/code_mem/Vppy_code_mem_tb $(RUN_FLAGS) +verilator+seed+7

# C++ optimization of the models. Those that run for a second or two build without it,
# which cuts their build by about a third, and the correlator and channel manager build at
# -O1, which builds faster than the default -Os and runs as fast. The loops model spends tens
# of millions of clocks in the lag and TMBOC runs, so it gets Verilator's and the compiler's
# slower optimizations, which cut those runs by about a quarter for a seventh more build.
test-host-build test-code-mem-build test-ram-wrappers-build: \
  UNIT_VFLAGS += -MAKEFLAGS "OPT_FAST=-O0 OPT_GLOBAL=-O0"
test-correlator-build test-chan-mgr-build: UNIT_VFLAGS += -MAKEFLAGS "OPT_FAST=-O1 OPT_GLOBAL=-O1"
$(BUILD)/unit/loops/Vtb_loops: UNIT_VFLAGS += -O3 -MAKEFLAGS "OPT_FAST=-O3 OPT_GLOBAL=-O2"

# The NumPy checks run on one thread. OpenBLAS otherwise starts a thread per core for every
# small solve, which about doubles their CPU time for the same figures.
export OPENBLAS_NUM_THREADS := 1

# Loops, against the C++ reference of the loop arithmetic. The model is a file
# target because the loops suite entries run it in parallel and must not
# rebuild it over each other.
LOOPS_UNIT_SOURCES := $(wildcard $(RTL)/common/* $(RTL)/loops/*) dv/unit/loops/tb_loops.sv \
  dv/unit/loops/loops_model.cpp

$(BUILD)/unit/loops/Vtb_loops: $(LOOPS_UNIT_SOURCES)
	$(call unit_build,loops,tb_loops,$(COMMON_F) -F $(RTL)/loops/loops.f -F $(RTL)/loops/loops_checkers.f dv/unit/loops/tb_loops.sv dv/unit/loops/loops_model.cpp)

test-loops-build: $(BUILD)/unit/loops/Vtb_loops

# The mutant run narrows test-loops to its first run with LOOPS_RUNS=main LOOPS_MAIN_SEEDS=1
LOOPS_RUNS ?= main dll-spacing transient
LOOPS_MAIN_SEEDS ?= 1 4

test-loops: $(addprefix test-loops-,$(LOOPS_RUNS))

# The code rate saturation cases are directed and take about 2,800 dumps whatever the seed, so
# only the first seed runs them
define loops_main_run
	$(BUILD)/unit/loops/Vtb_loops $(RUN_FLAGS) +verilator+seed+$(1) +table=dv/unit/loops/loop_gain_table.csv \
	  $(if $(filter $(1),$(firstword $(LOOPS_MAIN_SEEDS))),,+no_rate_saturation)

endef

test-loops-main: test-loops-build
	$(foreach seed,$(LOOPS_MAIN_SEEDS),$(call loops_main_run,$(seed)))

# DLL noise bandwidth at half a chip early-late spacing
test-loops-dll-spacing: test-loops-build
	$(BUILD)/unit/loops/Vtb_loops $(RUN_FLAGS) +verilator+seed+1 +table=dv/unit/loops/loop_gain_table.csv +dll_spacing

# Carrier phase error across the tcoh 1 to 20 ms change at 1 g, and across the 20 to 100 ms
# change with the PLL 10 to 5 Hz on its own
test-loops-continuity: test-loops-build
	$(BUILD)/unit/loops/Vtb_loops $(RUN_FLAGS) +verilator+seed+1 +table=dv/unit/loops/loop_gain_table.csv +continuity

test-loops-continuity-100ms: test-loops-build
	$(BUILD)/unit/loops/Vtb_loops $(RUN_FLAGS) +verilator+seed+1 +table=dv/unit/loops/loop_gain_table.csv +continuity_100ms

# The same within the transient that the loop arithmetic allows at a tcoh change
test-loops-transient: test-loops-build
	$(BUILD)/unit/loops/Vtb_loops $(RUN_FLAGS) +verilator+seed+1 +table=dv/unit/loops/loop_gain_table.csv +continuity_transient

# Carrier phase and frequency across a bandwidth RECFG one code period into an interval
test-loops-truncated-swap: test-loops-build
	$(BUILD)/unit/loops/Vtb_loops $(RUN_FLAGS) +verilator+seed+1 +table=dv/unit/loops/loop_gain_table.csv +truncated_swap

# DLL noise bandwidth of BOC(1,1) at two early spacings
test-loops-boc-spacing: test-loops-build
	$(BUILD)/unit/loops/Vtb_loops $(RUN_FLAGS) +verilator+seed+1 +table=dv/unit/loops/loop_gain_table.csv +boc_spacing

# DLL noise bandwidth of TMBOC (L1C pilot) at two early spacings
test-loops-tmboc-spacing: test-loops-build
	$(BUILD)/unit/loops/Vtb_loops $(RUN_FLAGS) +verilator+seed+1 +table=dv/unit/loops/loop_gain_table.csv +tmboc_spacing

# PLL and DLL noise bandwidth with the updates taking effect at the next block
test-loops-update-lag: test-loops-build
	$(BUILD)/unit/loops/Vtb_loops $(RUN_FLAGS) +verilator+seed+1 +table=dv/unit/loops/loop_gain_table.csv +update_lag

# The same with every update 1,024 samples late
test-loops-update-lag-worst: test-loops-build
	$(BUILD)/unit/loops/Vtb_loops $(RUN_FLAGS) +verilator+seed+1 +table=dv/unit/loops/loop_gain_table.csv +update_lag_worst

# Linearized loops with the specification's gains: FLL-assisted noise bandwidth and poles, and
# the effect of the block lag
loop-response:
	python3 dv/unit/loops/loop_response.py assisted
	python3 dv/unit/loops/loop_response.py lag

.PHONY: test-loops-continuity-100ms test-loops-truncated-swap test-loops-boc-spacing \
  test-loops-tmboc-spacing test-loops-update-lag \
  test-loops-update-lag-worst loop-response

include dv/unit/correlator/correlator.mk
include dv/unit/chan_mgr/chan_mgr.mk
include dv/unit/loops/pll_variance.mk
include dv/unit/search/search.mk
include dv/unit/sec_sync/sec_sync.mk

# One random seed of the secondary sync test, the first run of its mutants
test-sec-sync-first: test-sec-sync-build
	$(SEC_SYNC_SIM) $(RUN_FLAGS) +verilator+seed+1 +test=random +rounds=20

.PHONY: test-sec-sync-first

include dv/unit/ram/ram.mk

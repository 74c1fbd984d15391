# Line and branch coverage of the RTL, target coverage
#
# The top-level suite runs on the coverage builds of tb.mk (TB_COVERAGE=1).
# With COV_REUSE=1 the target takes the results and data that a preceding
# `make test TB_COVERAGE=1` left, instead of running the tests a second time.
# The search and secondary sync unit tests are added because the top-level
# suite does not exercise those units fully yet, and their data counts only
# for the files of those two units. With TB_COVERAGE=1 the suite's search and
# sec_sync entries run on the two unit builds below and leave that data.

COV_BUILD := $(BUILD)/coverage
COV_JOBS ?= 2
COV_REUSE ?= 0
COV_VFLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --coverage-line \
  --coverage-user --x-initial unique --x-assign unique -j $(TB_JOBS)

COV_SEARCH_SOURCES := -F $(RTL)/common/common.f -F $(RTL)/code_mem/code_mem.f \
  -F $(RTL)/search/search.f -F $(RTL)/search/search_checkers.f \
  -F $(RTL)/code_mem/code_mem_checkers.f dv/unit/search/tb_search.sv
COV_SYNC_SOURCES := -F $(RTL)/common/common.f -F $(RTL)/sec_sync/sec_sync.f \
  -F $(RTL)/sec_sync/sec_sync_checkers.f dv/unit/sec_sync/tb_sec_sync.sv
COV_RTL_DEPS := $(wildcard $(RTL)/*/*.sv $(RTL)/*/*.f)

# C++ optimization of the unit builds. -O1 builds faster than the default -Os, and the
# search run at -O0 takes four times as long.
COV_CXX_OPT_search := OPT_FAST=-O1 OPT_GLOBAL=-O1
COV_CXX_OPT_sec_sync := OPT_FAST=-O1 OPT_GLOBAL=-O1

.PHONY: coverage coverage-build coverage-small coverage-full coverage-search coverage-sec-sync

# $(1) build directory, $(2) top module, $(3) other flags and sources
define cov_build
	@mkdir -p $(1)
	$(VERILATOR) $(COV_VFLAGS) $(if $(COV_CXX_OPT_$(notdir $(1))),-MAKEFLAGS "$(COV_CXX_OPT_$(notdir $(1)))") \
	  --top-module $(2) -Mdir $(1)/obj -o ../V$(2) $(3) \
	  > $(1)/build.log 2>&1 || { tail -n 40 $(1)/build.log; exit 1; }
endef

coverage-build: coverage-small coverage-full coverage-search coverage-sec-sync

# The top-level builds are the ones that make test TB_COVERAGE=1 runs
coverage-small coverage-full: coverage-%:
	@$(MAKE) --no-print-directory TB_COVERAGE=1 $(COV_BUILD)/$*/Vppy_tb_top

coverage-search: $(COV_BUILD)/search/Vtb_search
coverage-sec-sync: $(COV_BUILD)/sec_sync/Vtb_sec_sync

$(COV_BUILD)/search/Vtb_search: $(COV_RTL_DEPS) dv/unit/search/tb_search.sv
	$(call cov_build,$(COV_BUILD)/search,tb_search,--timescale 1ps/1ps -GNUM_LANES=64 $(COV_SEARCH_SOURCES))

$(COV_BUILD)/sec_sync/Vtb_sec_sync: $(COV_RTL_DEPS) dv/unit/sec_sync/tb_sec_sync.sv
	$(call cov_build,$(COV_BUILD)/sec_sync,tb_sec_sync,--timescale 1ps/1ps $(COV_SYNC_SOURCES))

coverage: coverage-build
	COV_BUILD=$(COV_BUILD) COV_JOBS=$(COV_JOBS) COV_REUSE=$(COV_REUSE) \
	  COV_RESULTS=$(BUILD)/results bash dv/coverage/run_coverage.sh $(TB_CASES)

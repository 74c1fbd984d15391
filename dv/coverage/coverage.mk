# Line and branch coverage of the RTL, target coverage
#
# The top-level suite runs on both builds. The search and secondary sync unit
# tests are added because the top-level suite does not exercise those units
# fully yet, and their data counts only for the files of those two units.

COV_BUILD := $(BUILD)/coverage
COV_JOBS ?= 4
# The C++ is left at the default levels. The coverage tables make one very
# large constructor file, which takes many minutes to compile at -O1.
COV_VFLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --coverage-line \
  --x-initial unique --x-assign unique -j 2

COV_TB_SOURCES := $(TB_RTL_FLAGS) $(TB_MODEL) -f dv/tb/tb.f dv/tb/ppy_tb_dpi.cpp
COV_SEARCH_SOURCES := -F $(RTL)/common/common.f -F $(RTL)/code_mem/code_mem.f \
  -F $(RTL)/search/search.f -F $(RTL)/search/search_checkers.f dv/unit/search/tb_search.sv
COV_SYNC_SOURCES := -F $(RTL)/common/common.f -F $(RTL)/sec_sync/sec_sync.f \
  -F $(RTL)/sec_sync/sec_sync_checkers.f dv/unit/sec_sync/tb_sec_sync.sv

.PHONY: coverage coverage-build

# $(1) build directory, $(2) top module, $(3) other flags and sources
define cov_build
	@mkdir -p $(1)
	$(VERILATOR) $(COV_VFLAGS) --top-module $(2) -Mdir $(1)/obj -o ../V$(2) $(3) \
	  > $(1)/build.log 2>&1 || { tail -n 40 $(1)/build.log; exit 1; }
endef

.PHONY: coverage-small coverage-full coverage-search coverage-sec-sync
coverage-build: coverage-small coverage-full coverage-search coverage-sec-sync

coverage-small:
	$(call cov_build,$(COV_BUILD)/small,ppy_tb_top,--timescale 1ns/1fs -Idv/tb $(TB_PARAMS_small) $(COV_TB_SOURCES))

coverage-full:
	$(call cov_build,$(COV_BUILD)/full,ppy_tb_top,--timescale 1ns/1fs -Idv/tb $(TB_PARAMS_full) $(COV_TB_SOURCES))

coverage-search:
	$(call cov_build,$(COV_BUILD)/search,tb_search,--timescale 1ps/1ps -GNUM_LANES=64 $(COV_SEARCH_SOURCES))

coverage-sec-sync:
	$(call cov_build,$(COV_BUILD)/sec_sync,tb_sec_sync,--timescale 1ps/1ps $(COV_SYNC_SOURCES))

coverage: coverage-build
	COV_BUILD=$(COV_BUILD) COV_JOBS=$(COV_JOBS) bash dv/coverage/run_coverage.sh $(TB_CASES)

# Search unit test, targets test-search-build, test-search and search-targets
SEARCH_BUILD ?= $(BUILD)/search
SEARCH_SOURCES := -F $(RTL)/common/common.f -F $(RTL)/code_mem/code_mem.f \
	-F $(RTL)/search/search.f -F $(RTL)/search/search_checkers.f \
	-F $(RTL)/code_mem/code_mem_checkers.f dv/unit/search/tb_search.sv

# The 512-lane model runs one short search, so nearly all of its cost is the
# compile of the unrolled lanes. Its C++ is built without optimization, which
# cuts the compile to about a fifth and leaves a run of under two minutes.
SEARCH_CXX_OPT_512 := OPT_FAST=-O0 OPT_GLOBAL=-O1

# $(1) lane count, $(2) stimulus mode of the reference
define search_build
	@mkdir -p $(SEARCH_BUILD)/lanes$(1)
	@$(VERILATOR) $(UNIT_VFLAGS) -GNUM_LANES=$(1) --top-module tb_search \
	  $(if $(SEARCH_CXX_OPT_$(1)),-MAKEFLAGS "$(SEARCH_CXX_OPT_$(1))") \
	  -Mdir $(SEARCH_BUILD)/lanes$(1)/obj $(SEARCH_SOURCES) \
	  >$(SEARCH_BUILD)/lanes$(1)/build.log 2>&1 || { tail -n 40 $(SEARCH_BUILD)/lanes$(1)/build.log; false; }
	python3 dv/unit/search/search_ref.py $(2) $(SEARCH_BUILD)/lanes$(1) $(1)
endef

# With TB_COVERAGE=1 the 64-lane test runs on the coverage build of coverage.mk and leaves
# its data where make coverage COV_REUSE=1 takes it, so that step neither builds nor runs it.
ifeq ($(TB_COVERAGE),1)
SEARCH_64_DIR := $(BUILD)/coverage/search
SEARCH_64_SIM := $(SEARCH_64_DIR)/Vtb_search
SEARCH_64_DATA := $(BUILD)/coverage/data/search.dat

test-search-build: $(SEARCH_64_SIM)
	python3 dv/unit/search/search_ref.py gen $(SEARCH_64_DIR) 64
else
SEARCH_64_DIR := $(SEARCH_BUILD)/lanes64
SEARCH_64_SIM := $(SEARCH_64_DIR)/obj/Vtb_search

test-search-build:
	$(call search_build,64,gen)
endif

# A crash, a time-out or a missing log counts as a failure in the check step.
test-search: test-search-build
	rm -f $(SEARCH_64_DIR)/log.txt $(SEARCH_64_DATA)
	$(if $(SEARCH_64_DATA),mkdir -p $(dir $(SEARCH_64_DATA)))
	timeout 300 $(SEARCH_64_SIM) $(RUN_FLAGS) +verilator+seed+1 +dir=$(SEARCH_64_DIR) \
	  $(if $(SEARCH_64_DATA),+verilator+coverage+file+$(SEARCH_64_DATA)) || true
	python3 dv/unit/search/search_ref.py check $(SEARCH_64_DIR)

search-targets:
	$(call search_build,512,gen-targets)
	rm -f $(SEARCH_BUILD)/lanes512/log.txt
	timeout 600 $(SEARCH_BUILD)/lanes512/obj/Vtb_search $(RUN_FLAGS) +verilator+seed+1 \
	  +dir=$(SEARCH_BUILD)/lanes512 || true
	python3 dv/unit/search/search_ref.py targets $(SEARCH_BUILD)/lanes512 512

# Popayan-BB build, check and measurement targets
SHELL := /bin/bash
.SHELLFLAGS := -eo pipefail -c
export TMPDIR := /tmp

RTL ?= rtl
BUILD ?= build
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
JOBS ?= 4

FULL_PARAMS := -GNUM_CHANNELS=48 -GNUM_LANES=512
SMALL_PARAMS := -GNUM_CHANNELS=8 -GNUM_LANES=64
LINT_BUILDS := full small

VFLAGS := --timing --assert -Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD \
	--x-initial unique --x-assign unique -O2 -j $(JOBS) --build-jobs $(JOBS)

.PHONY: all lint lint-verilator lint-slang test elab mutants clean
all: lint test elab

# Lint of each shipped build
lint: lint-verilator lint-slang

lint-verilator:
	@for build in $(LINT_BUILDS); do \
	  params=$$( [ $$build = full ] && echo "$(FULL_PARAMS)" || echo "$(SMALL_PARAMS)" ); \
	  echo "verilator -Wall $$build"; \
	  $(VERILATOR) --lint-only -Wall $$params $(RTL)/lint_waivers.vlt -F $(RTL)/ppy_src.f -F $(RTL)/ppy_checkers.f --top-module ppy_top; \
	done

lint-slang:
	@for build in $(LINT_BUILDS); do \
	  params=$$( [ $$build = full ] && echo "$(FULL_PARAMS)" || echo "$(SMALL_PARAMS)" ); \
	  echo "slang $$build"; \
	  $(SLANG) --quiet $$params -F $(RTL)/ppy_src.f -F $(RTL)/ppy_checkers.f --top ppy_top; \
	done

# Structural checks on the synthesizable design
elab:
	@mkdir -p $(BUILD)/elab
	BUILD_DIR=$(BUILD)/elab $(YOSYS) -q -l $(BUILD)/elab/elab.log -c syn/elab.tcl && echo "elab: no latch, loop, undriven or multiply driven net"

# Self-checking tests
# The shared top-level testbench, and the loops unit model that four suite
# entries run, build first so parallel runs do not race on them. With
# TB_COVERAGE=1 the top-level tests run on the coverage builds, and their
# data is cleared first so make coverage never merges an older run.
test:
	@$(MAKE) --no-print-directory tb-build >/dev/null
	@$(MAKE) --no-print-directory test-loops-build >/dev/null
	@$(if $(filter 1,$(TB_COVERAGE)),rm -rf $(BUILD)/coverage/data)
	@BUILD=$(BUILD) SUITE_JOBS=$${SUITE_JOBS:-$$(nproc)} bash dv/run_suite.sh dv/tests/cases/suite.txt

include dv/unit/unit.mk
include dv/model/model.mk
include dv/tb/tb.mk
include syn/synth.mk
include dv/mutants/proofs/proofs.mk
include dv/mutants/proofs/sec_sync.mk
include dv/formal/formal.mk
include dv/coverage/coverage.mk

# Deliberate test bugs
mutants:
	@bash dv/mutants/run.sh dv/mutants/mutants.tsv

clean:
	rm -rf $(BUILD)

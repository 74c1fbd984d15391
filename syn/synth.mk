# Synthesis, timing and layout targets on the OpenROAD flow (FLOW_HOME)
#
# make synth                    full size ppy_top, report in build/synth/report.txt
# make synth-unit UNIT=<module> one unit on its own, report in
#                               build/synth/<module>_<channels>x<lanes>/report.txt
#                               (SYNTH_SOURCE_LIST=<file list> for a unit not yet in rtl/ppy_src.f)
# make pnr                      layout of every unit at 8 channels and 64 lanes, one after another
# make pnr-unit UNIT=<module>   layout of one unit (or of ppy_top) at 8 channels and 64 lanes

SYN_DIR := syn
SYNTH_BUILD := $(BUILD)/synth
SYNTH_CONFIG := $(abspath $(SYN_DIR)/config.mk)
STA ?= sta
SYNTH_SOURCE_LIST ?= $(RTL)/ppy_src.f

# The flow runs in a clean make environment, so options of this make do not
# leak into its variables. Logs go to the work area and the last lines are
# shown when a step fails. Placement, repair and routing use every core of
# the machine unless FLOW_CORES says otherwise.
FLOW_CORES ?= $(shell nproc 2>/dev/null || echo 2)

# $(1) work area, $(2) design, $(3) channels, $(4) lanes, $(5) flow target
define orfs
	@test -n "$(FLOW_HOME)" -a -d "$(FLOW_HOME)/platforms/asap7" || { echo "FLOW_HOME must point at the OpenROAD flow with the ASAP7 platform"; false; }
	@mkdir -p $(1)
	@echo "flow: $(5) of $(2) ($(3) channels, $(4) lanes) in $(1)"
	@env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL TMPDIR=/tmp $(MAKE) --no-print-directory -C $(FLOW_HOME) \
	  DESIGN_CONFIG=$(SYNTH_CONFIG) DESIGN_NAME=$(2) WORK_HOME=$(abspath $(1)) \
	  PPY_NUM_CHANNELS=$(3) PPY_NUM_LANES=$(4) PPY_SOURCE_LIST=$(abspath $(SYNTH_SOURCE_LIST)) \
	  NUM_CORES=$(FLOW_CORES) $(5) \
	  >$(1)/flow_$(5).log 2>&1 || { tail -n 40 $(1)/flow_$(5).log; false; }
endef

# Liberty files of one corner as the flow resolves them
# $(1) work area, $(2) design, $(3) corner
define corner_libs
$$(env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL $(MAKE) -s --no-print-directory -C $(FLOW_HOME) \
  DESIGN_CONFIG=$(SYNTH_CONFIG) DESIGN_NAME=$(2) WORK_HOME=$(abspath $(1)) \
  print-$(3)_LIB_FILES | sed -n 's/^$(3)_LIB_FILES: //p')
endef

# Timing and area report; fails on a missing section, then on failing setup
# $(1) work area, $(2) design, $(3) corner, $(4) netlist, $(5) report, $(6) title, $(7) stage,
# $(8) parasitics, $(9) instances that the area table must list
REPORT_SECTIONS := "== Constraint checks" "== Worst setup slack per clock" \
	"== Worst 20 setup paths" "== Clock domain crossing bounds" "== Worst hold slack" \
	"== Cells and area per unit instance"
define sta_report
	@libs="$(call corner_libs,$(1),$(2),$(3))"; test -n "$$libs" || { echo "no liberty files for corner $(3)"; false; }; \
	status=0; \
	PPY_LIBS="$$libs" PPY_NETLIST=$(4) PPY_TOP=$(2) PPY_SDC=$(abspath $(SYN_DIR)/constraints.sdc) \
	  PPY_REPORT=$(5) PPY_DETAILS=$(basename $(5))_paths.txt PPY_TITLE="$(6)" PPY_STAGE=$(7) PPY_SPEF=$(8) \
	  $(STA) -no_init -exit $(SYN_DIR)/sta.tcl >$(1)/sta_$(3).log 2>&1 || status=$$?; \
	for section in $(REPORT_SECTIONS); do \
	  grep -qx -- "$$section" $(5) 2>/dev/null || { echo "$(5): section '$$section' missing"; tail -n 20 $(1)/sta_$(3).log; exit 1; }; \
	done; \
	for unit in $(9); do \
	  grep -q "^$$unit " $(5) || { echo "$(5): no area line for $$unit"; exit 1; }; \
	done; \
	awk '/^== Worst 20 setup paths/ {inside = 1; next} /^$$/ {inside = 0} inside && $$1 ~ /^[0-9]+$$/ {count++} END {exit count == 0}' $(5) \
	  || { echo "$(5): no timing path listed"; exit 1; }; \
	sed -n -e '/^== Worst setup/,/^$$/p' -e '/^== Clock domain/,/^$$/p' $(5); \
	test $$status -eq 0 || { echo "timing fails, see $(5) and $(basename $(5))_paths.txt"; exit $$status; }
endef

SYNTH_NETLIST = $(1)/results/asap7/$(2)/base/1_2_yosys.v

.PHONY: synth synth-unit pnr pnr-unit
# Unit instances that the area table of ppy_top must list
SYNTH_UNITS := u_ingress u_code_mem u_correlator u_loops u_chan_mgr u_host u_search u_sec_sync

# Every size has its own work area, because the flow would otherwise take a
# netlist synthesized at another size as up to date.
synth:
	$(call orfs,$(SYNTH_BUILD)/full,ppy_top,48,512,synth)
	$(call sta_report,$(SYNTH_BUILD)/full,ppy_top,WC,$(call SYNTH_NETLIST,$(SYNTH_BUILD)/full,ppy_top),$(SYNTH_BUILD)/report.txt,ppy_top at 48 channels and 512 lanes by make synth: slow corner (ASAP7 RVT SS 0.63 V 100 C) on the synthesized netlist with ideal clocks and no wires,synth,,$(SYNTH_UNITS))

# A unit can be tried at other sizes, for example UNIT_LANES=64 for the search
UNIT_CHANNELS ?= 48
UNIT_LANES ?= 512
SYNTH_UNIT_BUILD = $(SYNTH_BUILD)/$(UNIT)_$(UNIT_CHANNELS)x$(UNIT_LANES)
synth-unit:
	@test -n "$(UNIT)" || { echo "usage: make synth-unit UNIT=<module>"; false; }
	$(call orfs,$(SYNTH_UNIT_BUILD),$(UNIT),$(UNIT_CHANNELS),$(UNIT_LANES),synth)
	$(call sta_report,$(SYNTH_UNIT_BUILD),$(UNIT),WC,$(call SYNTH_NETLIST,$(SYNTH_UNIT_BUILD),$(UNIT)),$(SYNTH_UNIT_BUILD)/report.txt,$(UNIT) at $(UNIT_CHANNELS) channels and $(UNIT_LANES) lanes by make synth-unit UNIT=$(UNIT): slow corner (ASAP7 RVT SS 0.63 V 100 C) on the synthesized netlist with ideal clocks and no wires,synth)

# Layout unit by unit at 8 channels and 64 lanes. Every unit is laid out
# even when an earlier one fails, and the target fails if any of them does.
PNR_UNITS := ppy_ingress ppy_code_mem ppy_correlator ppy_loops ppy_sec_sync ppy_chan_mgr ppy_host ppy_search
pnr:
	@failed=""; \
	for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-unit UNIT=$$unit || failed="$$failed $$unit"; \
	done; \
	test -z "$$failed" || { echo "make pnr: layout fails for$$failed"; false; }; \
	echo "make pnr: every unit passes"

# Layout of one unit at the reduced sizes, from the same config and SDC, then
# setup and hold on the routed netlist at both corners
PNR_UNIT_BUILD = $(SYNTH_BUILD)/pnr_$(UNIT)
PNR_UNIT_RESULTS = $(PNR_UNIT_BUILD)/results/asap7/$(UNIT)/base
pnr-unit:
	@test -n "$(UNIT)" || { echo "usage: make pnr-unit UNIT=<module>"; false; }
	$(call orfs,$(PNR_UNIT_BUILD),$(UNIT),8,64,finish)
	@drc=$(PNR_UNIT_BUILD)/reports/asap7/$(UNIT)/base/5_route_drc.rpt; \
	  test -f $$drc || { echo "$$drc missing"; false; }; \
	  ! grep -q "violation type:" $$drc || { echo "router DRC violations in $$drc"; false; }
	$(call sta_report,$(PNR_UNIT_BUILD),$(UNIT),WC,$(PNR_UNIT_RESULTS)/6_final.v,$(PNR_UNIT_BUILD)/report_slow.txt,$(UNIT) at 8 channels and 64 lanes by make pnr-unit UNIT=$(UNIT): slow corner (ASAP7 RVT SS 0.63 V 100 C) on the routed netlist,layout,$(PNR_UNIT_RESULTS)/6_final.spef)
	$(call sta_report,$(PNR_UNIT_BUILD),$(UNIT),BC,$(PNR_UNIT_RESULTS)/6_final.v,$(PNR_UNIT_BUILD)/report_fast.txt,$(UNIT) at 8 channels and 64 lanes by make pnr-unit UNIT=$(UNIT): fast corner (ASAP7 RVT FF 0.77 V 25 C) on the routed netlist,layout,$(PNR_UNIT_RESULTS)/6_final.spef)

# Netlist simulation in Icarus, outside CI
#
# make netlist-reset   ppy_top netlist from make synth-unit at 8 channels and 64 lanes, started
#                      from X, every control output known for 500 clocks after reset
#                      (NETLIST=<file> NETLIST_TOP=<module> for a unit netlist)
# make netlist-test    the same netlist through the directed test, compared with the RTL run
NETLIST_DIR := $(SYN_DIR)/netlist
NETLIST_BUILD = $(BUILD)/netlist
NETLIST_TOP ?= ppy_top
NETLIST ?= $(call SYNTH_NETLIST,$(SYNTH_BUILD)/ppy_top_8x64,ppy_top)
NETLIST_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
NETLIST_CELLS = $(sort $(wildcard $(NETLIST_CELL_DIR)/*RVT*.v)) $(NETLIST_CELL_DIR)/empty.v
NETLIST_SOURCES = $(NETLIST) $(NETLIST_DIR)/ppy_macro_models.v $(NETLIST_CELLS)
NETLIST_RTL_LISTS = $(RTL)/ppy_src.f $(RTL)/ppy_checkers.f

.PHONY: netlist-reset netlist-test netlist-check

netlist-check:
	@test -n "$(FLOW_HOME)" -a -d "$(NETLIST_CELL_DIR)" || { echo "FLOW_HOME must point at the OpenROAD flow with the ASAP7 platform"; false; }
	@test -f "$(NETLIST)" || { echo "no netlist at $(NETLIST): run make synth-unit UNIT=ppy_top UNIT_CHANNELS=8 UNIT_LANES=64"; false; }

netlist-reset: netlist-check
	@mkdir -p $(NETLIST_BUILD)/reset_$(NETLIST_TOP)
	python3 $(NETLIST_DIR)/reset_tb.py $(NETLIST) $(NETLIST_TOP) $(NETLIST_BUILD)/reset_$(NETLIST_TOP)/reset_tb.v \
	  > $(NETLIST_BUILD)/reset_$(NETLIST_TOP)/ports.txt
	bash $(NETLIST_DIR)/run_icarus.sh $(NETLIST_BUILD)/reset_$(NETLIST_TOP) ppy_netlist_reset_tb "RESET CHECK PASSED" \
	  $(NETLIST_BUILD)/reset_$(NETLIST_TOP)/reset_tb.v $(NETLIST_SOURCES)

$(NETLIST_BUILD)/rtl/Vppy_netlist_test_tb: $(NETLIST_DIR)/ppy_netlist_test_tb.sv $(NETLIST_RTL_LISTS) $(wildcard $(RTL)/*/*.sv $(RTL)/*/*.f)
	@mkdir -p $(@D)
	verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --timescale 1ns/1ps -DPPY_RTL \
	  --top-module ppy_netlist_test_tb $(foreach list,$(NETLIST_RTL_LISTS),-F $(list)) $< \
	  -j $(TB_JOBS) -CFLAGS -O1 -Mdir $(@D)/obj -o ../Vppy_netlist_test_tb > $(@D)/build.log 2>&1 || \
	  { tail -n 40 $(@D)/build.log; exit 1; }

netlist-test: netlist-check $(NETLIST_BUILD)/rtl/Vppy_netlist_test_tb
	$(NETLIST_BUILD)/rtl/Vppy_netlist_test_tb +transcript=$(NETLIST_BUILD)/rtl/transcript.txt > $(NETLIST_BUILD)/rtl/run.log 2>&1 || true
	@grep -qx "NETLIST TEST PASSED" $(NETLIST_BUILD)/rtl/run.log || { tail -n 20 $(NETLIST_BUILD)/rtl/run.log; echo "netlist-test: the RTL run failed"; false; }
	bash $(NETLIST_DIR)/run_icarus.sh $(NETLIST_BUILD)/test_$(NETLIST_TOP) ppy_netlist_test_tb "NETLIST TEST PASSED" \
	  $(NETLIST_DIR)/ppy_netlist_test_tb.sv $(NETLIST_SOURCES)
	@diff $(NETLIST_BUILD)/rtl/transcript.txt $(NETLIST_BUILD)/test_$(NETLIST_TOP)/transcript.txt > $(NETLIST_BUILD)/test_$(NETLIST_TOP)/transcript.diff \
	  || { head -n 20 $(NETLIST_BUILD)/test_$(NETLIST_TOP)/transcript.diff; echo "netlist-test: the netlist transcript differs from the RTL run"; false; }
	@echo "netlist-test: $$(grep -c . $(NETLIST_BUILD)/rtl/transcript.txt) transcript lines identical to the RTL run"

# Tile-mapped RAM wrappers against the tile models, targets test-ram-wrappers and test-ram-tiles
RAM_TILE_MODELS := dv/unit/ram/ppy_tile_1p_model.sv dv/unit/ram/ppy_tile_1r1w_model.sv \
	dv/unit/ram/asap7_tiles.sv

# RAM_TILES=1 builds every unit test on the tile branch of the wrappers
ifeq ($(RAM_TILES),1)
UNIT_VFLAGS += +define+PPY_RAM_TILES $(RAM_TILE_MODELS)
$(BUILD)/unit/loops/Vtb_loops: $(RAM_TILE_MODELS)
endif

RAM_TILE_UNITS ?= test-ingress test-code-mem test-loops-main test-correlator test-chan-mgr \
	test-sec-sync test-host test-search
RAM_TILE_BUILD := $(BUILD)/ram_tiles

test-ram-wrappers-build:
	$(call unit_build,ram_wrappers,tb_ram_tiles,+define+PPY_RAM_TILES $(COMMON_F) $(RAM_TILE_MODELS) \
	  dv/unit/ram/ram_1p_check.sv dv/unit/ram/ram_1r1w_check.sv dv/unit/ram/tb_ram_tiles.sv)

# A run that crashes, times out or prints no summary counts as one failed test.
test-ram-wrappers: test-ram-wrappers-build
	@log=$(BUILD)/unit/ram_wrappers/run.log; status=0; \
	timeout 300 $(BUILD)/unit/ram_wrappers/Vtb_ram_tiles $(RUN_FLAGS) +verilator+seed+1 \
	  >$$log 2>&1 || status=$$?; \
	grep -E '^ram_|^ram [0-9]|FAIL|%Error' $$log | head -n 40 || true; \
	summary=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $$log | tail -n 1 || true); \
	echo "wrappers: $${summary:-no summary}, exit $$status"; \
	[ -n "$$summary" ] && [ $$status -eq 0 ] && [ "$${summary#*, }" = "0 failed" ]

# Each unit test must pass and must have driven at least one tile with reads
# and writes, so a build that fell back to the flop arrays fails. The units
# write their runs' output to their own logs, so every log written during the
# run is searched. The count starts at one for the wrapper test, which has
# passed by then.
test-ram-tiles: test-ram-wrappers
	@mkdir -p $(RAM_TILE_BUILD)
	@passed=1; failed=0; \
	for target in $(RAM_TILE_UNITS); do \
	  log=$(RAM_TILE_BUILD)/$$target.log; stamp=$(RAM_TILE_BUILD)/$$target.start; status=0; \
	  touch $$stamp; \
	  $(MAKE) --no-print-directory BUILD=$(RAM_TILE_BUILD) RAM_TILES=1 JOBS=$(JOBS) $$target \
	    >$$log 2>&1 || status=$$?; \
	  tiles=$$(find $(RAM_TILE_BUILD) -name '*.log' -newer $$stamp -exec cat {} + \
	    | grep -cE '^ram tile .* reads [1-9][0-9]* writes [1-9]' || true); \
	  echo "$$target: exit $$status, $$tiles tiles with reads and writes"; \
	  if [ $$status -ne 0 ]; then grep -E 'FAIL|Assertion|%Error|failed' $$log | head -n 20 || true; fi; \
	  if [ $$status -eq 0 ] && [ $$tiles -gt 0 ]; then passed=$$((passed + 1)); \
	  else failed=$$((failed + 1)); fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

.PHONY: test-ram-wrappers-build test-ram-wrappers test-ram-tiles

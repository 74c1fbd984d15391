# Channel manager unit test, targets test-chan-mgr-build and test-chan-mgr
CHAN_MGR_SEEDS ?= 1 2 3 4
CHAN_MGR_FULL_SEEDS ?= 1 2
CHAN_MGR_SRC := $(addprefix $(RTL)/chan_mgr/,$(shell cat $(RTL)/chan_mgr/chan_mgr.f)) \
	$(addprefix $(RTL)/chan_mgr/,$(shell cat $(RTL)/chan_mgr/chan_mgr_checkers.f)) dv/unit/chan_mgr/tb_chan_mgr.sv

# The layout size and the product size
test-chan-mgr-build:
	$(call unit_build,chan_mgr_8,tb_chan_mgr,-GNUM_CHANNELS=8 $(COMMON_F) $(CHAN_MGR_SRC))
	$(call unit_build,chan_mgr_48,tb_chan_mgr,-GNUM_CHANNELS=48 $(COMMON_F) $(CHAN_MGR_SRC))

# A run that crashes, times out or prints no summary counts as one failed test.
test-chan-mgr: test-chan-mgr-build
	@passed=0; failed=0; \
	for run in $(foreach s,$(CHAN_MGR_SEEDS),8:$(s)) $(foreach s,$(CHAN_MGR_FULL_SEEDS),48:$(s)); do \
	  size=$${run%%:*}; seed=$${run##*:}; \
	  log=$(BUILD)/unit/chan_mgr_$$size/seed$$seed.log; status=0; \
	  timeout 120 $(BUILD)/unit/chan_mgr_$$size/Vtb_chan_mgr $(RUN_FLAGS) +verilator+seed+$$seed \
	    >$$log 2>&1 || status=$$?; \
	  summary=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $$log | tail -n 1 || true); \
	  echo "$$size channels, seed $$seed: $${summary:-no summary}, exit $$status"; \
	  grep -E 'FAIL|Assertion|%Error' $$log | head -n 20 || true; \
	  if [ -n "$$summary" ] && [ $$status -eq 0 ]; then \
	    passed=$$((passed + $${summary%% *})); \
	    failed=$$((failed + $$(echo "$$summary" | sed -E 's/.*, ([0-9]+) failed/\1/'))); \
	  else \
	    failed=$$((failed + 1)); \
	  fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

# Host unit test, targets test-host-build and test-host
HOST_SEEDS ?= 1 2 3

test-host-build:
	$(call unit_build,host,tb_host,$(COMMON_F) -F $(RTL)/host/host.f -F $(RTL)/host/host_checkers.f dv/unit/host/tb_host.sv)

# A seed that crashes, times out or prints no summary counts as one failed test.
test-host: test-host-build
	@passed=0; failed=0; \
	for seed in $(HOST_SEEDS); do \
	  log=$(BUILD)/unit/host/seed$$seed.log; status=0; \
	  timeout 120 $(BUILD)/unit/host/Vtb_host $(RUN_FLAGS) +verilator+seed+$$seed +seed=$$seed \
	    >$$log 2>&1 || status=$$?; \
	  summary=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $$log | tail -n 1 || true); \
	  echo "seed $$seed: $${summary:-no summary}, exit $$status"; \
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

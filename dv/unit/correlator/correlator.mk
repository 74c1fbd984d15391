# Correlator unit test, targets test-correlator-build and test-correlator
CORRELATOR_SOURCES = $(COMMON_F) -F $(RTL)/correlator/correlator.f \
	-F $(RTL)/correlator/correlator_checkers.f dv/unit/correlator/ppy_correlator_tb.sv

# Each run: build name, plusargs
CORRELATOR_RUNS = \
	small:+seed=1 \
	small:+seed=2 \
	small:+seed=3 \
	small:+seed=4+reset_block=150 \
	full:+seed=5 \
	full:+seed=6+reset_block=8 \
	small:+seed=7+reach+blocks=40 \
	full:+seed=8+reach

test-correlator-build:
	$(call unit_build,correlator_small,ppy_correlator_tb,-GNUM_CHANNELS=4 -GNUM_BLOCKS=300 $(CORRELATOR_SOURCES))
	$(call unit_build,correlator_full,ppy_correlator_tb,-GNUM_CHANNELS=48 -GNUM_BLOCKS=16 $(CORRELATOR_SOURCES))

# A run that crashes, stops on an assertion, times out or prints no summary
# counts as one failed test.
test-correlator: test-correlator-build
	@passed=0; failed=0; \
	for run in $(CORRELATOR_RUNS); do \
	  build=$${run%%:*}; args=$$(echo "$${run#*:}" | sed 's/+/ +/g'); \
	  log=$(BUILD)/unit/correlator_$$build/$$(echo "$$args" | tr -d ' +=').log; status=0; \
	  timeout 300 $(BUILD)/unit/correlator_$$build/Vppy_correlator_tb $(RUN_FLAGS) $$args \
	    >$$log 2>&1 || status=$$?; \
	  summary=$$(grep -E '^correlator: [0-9]+ passed, [0-9]+ failed$$' $$log | tail -n 1 || true); \
	  echo "$$build$$args: $${summary:-no summary}, exit $$status"; \
	  grep -E 'ERROR|Assertion|%Error' $$log | head -n 10 || true; \
	  if [ -n "$$summary" ] && [ $$status -eq 0 ]; then \
	    passed=$$((passed + $$(echo "$$summary" | sed -E 's/correlator: ([0-9]+) passed.*/\1/'))); \
	    failed=$$((failed + $$(echo "$$summary" | sed -E 's/.*, ([0-9]+) failed/\1/'))); \
	  else \
	    failed=$$((failed + 1)); \
	  fi; \
	done; \
	echo "correlator: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

# Secondary sync unit test, targets test-sec-sync-build, test-sec-sync and sync-rate
SEC_SYNC_SEEDS ?= 1 2
SEC_SYNC_WORK := $(BUILD)/unit/sec_sync

# With TB_COVERAGE=1 the test runs on the coverage build of coverage.mk, and the random and
# corner runs leave their data where make coverage COV_REUSE=1 takes it. The rate runs write
# theirs into their own folder, where nothing merges it.
ifeq ($(TB_COVERAGE),1)
SEC_SYNC_SIM := $(BUILD)/coverage/sec_sync/Vtb_sec_sync
SEC_SYNC_DATA := $(BUILD)/coverage/data
sec_sync_data = +verilator+coverage+file+$(SEC_SYNC_DATA)/sec_sync_$(1).dat
SEC_SYNC_RATE_FLAGS := --coverage

test-sec-sync-build: $(SEC_SYNC_SIM)
else
SEC_SYNC_SIM := $(SEC_SYNC_WORK)/Vtb_sec_sync

test-sec-sync-build:
	$(call unit_build,sec_sync,tb_sec_sync,-CFLAGS -O2 $(COMMON_F) -F $(RTL)/sec_sync/sec_sync.f -F $(RTL)/sec_sync/sec_sync_checkers.f dv/unit/sec_sync/tb_sec_sync.sv)
endif

# Bit-exact random jobs on two seeds, the corner cases and a reduced set of
# rate points. A run that crashes, times out or prints no count is one failure.
test-sec-sync: test-sec-sync-build
	@passed=0; failed=0; \
	mkdir -p $(SEC_SYNC_WORK) $(SEC_SYNC_DATA); \
	$(if $(SEC_SYNC_DATA),rm -f $(SEC_SYNC_DATA)/sec_sync_*.dat;) \
	run() { \
	  log=$(SEC_SYNC_WORK)/$$1.log; shift; status=0; \
	  "$$@" >$$log 2>&1 || status=$$?; \
	  summary=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $$log | tail -n 1 || true); \
	  echo "$$(basename $$log .log): $${summary:-no summary}, exit $$status"; \
	  grep -E '^FAIL|Assertion|%Error' $$log | head -n 20 || true; \
	  if [ -n "$$summary" ] && [ $$status -eq 0 ]; then \
	    passed=$$((passed + $${summary%% *})); \
	    failed=$$((failed + $$(echo "$$summary" | sed -E 's/.*, ([0-9]+) failed/\1/'))); \
	  else \
	    failed=$$((failed + 1)); \
	  fi; \
	}; \
	for seed in $(SEC_SYNC_SEEDS); do \
	  run random_seed$$seed timeout 300 $(SEC_SYNC_SIM) $(RUN_FLAGS) +verilator+seed+$$seed +test=random +rounds=20 \
	    $(call sec_sync_data,random_seed$$seed); \
	done; \
	run corners timeout 300 $(SEC_SYNC_SIM) $(RUN_FLAGS) +verilator+seed+3 +test=corners $(call sec_sync_data,corners); \
	run rate_short timeout 600 python3 dv/unit/sec_sync/sync_rate.py --points short \
	  --simulator $(SEC_SYNC_SIM) --work $(SEC_SYNC_WORK)/rate_short --jobs 2 $(SEC_SYNC_RATE_FLAGS); \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ] && [ $$passed -gt 0 ]

# Every point of the acquisition-rate requirement
sync-rate: test-sec-sync-build
	python3 dv/unit/sec_sync/sync_rate.py --points full --simulator $(SEC_SYNC_SIM) \
	  --work $(SEC_SYNC_WORK)/rate --jobs 2 $(SEC_SYNC_RATE_FLAGS)

# Equivalence proofs of the secondary sync unit's surviving test bugs, run outside CI
#
# make mutant-proof-M19     eqy of ppy_sec_sync_engine against its M19 copy
# make mutant-proof-M21     SymbiYosys proof from reset of ppy_sec_sync (8 channels) against its M21 copy
# make mutant-proofs-sec-sync  both
#
# Each proof also runs its flow on a control fault from sec_sync_controls.tsv,
# which must come out not equivalent, so a flow that cannot see a difference
# fails the target.

SEC_SYNC_PROOF_BUILD = $(BUILD)/mutant_proofs/sec_sync
SEC_SYNC_PROOF_DIR := dv/mutants/proofs
SEC_SYNC_PROOF_SOURCES := common/ppy_pkg.sv common/ppy_ram_1p.sv common/ppy_ram_1r1w.sv \
	sec_sync/ppy_sec_sync_code.sv sec_sync/ppy_sec_sync_engine.sv sec_sync/ppy_sec_sync.sv
SEC_SYNC_PROOF_TIMEOUT ?= 1800
EQY ?= eqy
SBY ?= sby

# $(1) table, $(2) row id, $(3) work area
define sec_sync_pair
	bash $(SEC_SYNC_PROOF_DIR)/sec_sync_pair.sh $(1) $(2) $(3) $(RTL) $(SEC_SYNC_PROOF_SOURCES)
endef

# eqy in $(1), which holds gold/ and gate/; $(2) is PASS or FAIL, the result it must give
define sec_sync_eqy
	@cd $(1) && { timeout $(SEC_SYNC_PROOF_TIMEOUT) $(EQY) -j 2 -d eqy \
	  $(abspath $(SEC_SYNC_PROOF_DIR))/sec_sync_engine.eqy >eqy.log 2>&1 || true; }
	@test -f $(1)/eqy/$(2) || { echo "$(1): eqy did not end in $(2), see $(1)/eqy.log"; \
	  grep -E "Could not|ERROR|Failed" $(1)/eqy.log | head -n 5; false; }
	@echo "$(1): eqy $(2)"
endef

# Miter and SymbiYosys in $(1); $(2) is PASS or FAIL
define sec_sync_sby
	@cd $(1) && TMPDIR=/tmp yosys -q -l miter.log -s $(abspath $(SEC_SYNC_PROOF_DIR))/sec_sync_unit_miter.ys
	@cp $(SEC_SYNC_PROOF_DIR)/sec_sync_unit.sby $(1)/
	@cd $(1) && { timeout $(SEC_SYNC_PROOF_TIMEOUT) $(SBY) -f sec_sync_unit.sby >sby.log 2>&1 || true; }
	@read -r status _ <$(1)/sec_sync_unit/status 2>/dev/null || status=missing; \
	test "$$status" = $(2) || { echo "$(1): SymbiYosys gave $$status, not $(2), see $(1)/sby.log"; false; }
	@echo "$(1): SymbiYosys $(2)"
endef

.PHONY: mutant-proof-M19 mutant-proof-M21 mutant-proofs-sec-sync
mutant-proofs-sec-sync: mutant-proof-M19 mutant-proof-M21

mutant-proof-M19:
	@$(call sec_sync_pair,dv/mutants/mutants.tsv,M19,$(SEC_SYNC_PROOF_BUILD)/M19)
	$(call sec_sync_eqy,$(SEC_SYNC_PROOF_BUILD)/M19,PASS)
	@$(call sec_sync_pair,$(SEC_SYNC_PROOF_DIR)/sec_sync_controls.tsv,C19,$(SEC_SYNC_PROOF_BUILD)/C19)
	$(call sec_sync_eqy,$(SEC_SYNC_PROOF_BUILD)/C19,FAIL)
	@echo "M19: equivalent, proved by eqy"

mutant-proof-M21:
	@$(call sec_sync_pair,dv/mutants/mutants.tsv,M21,$(SEC_SYNC_PROOF_BUILD)/M21)
	$(call sec_sync_sby,$(SEC_SYNC_PROOF_BUILD)/M21,PASS)
	@$(call sec_sync_pair,$(SEC_SYNC_PROOF_DIR)/sec_sync_controls.tsv,C21,$(SEC_SYNC_PROOF_BUILD)/C21)
	$(call sec_sync_sby,$(SEC_SYNC_PROOF_BUILD)/C21,FAIL)
	@echo "M21: equivalent at 8 channels, proved from reset by SymbiYosys"

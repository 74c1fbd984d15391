# Equivalence proofs of deliberate test bugs that cannot change behaviour at
# the ports
#
# make mutant-proofs            every proof below, each must end in PASS
# make mutant-proof-<id>        one of them
#
# Each proof applies its row of dv/mutants/mutants.tsv to a copy of rtl/
# (gate) and compares it with rtl/ (gold) using eqy and the .eqy file in
# dv/mutants/proofs/<id>/. The unchanged submodules are black
# boxes, which is sound because they are the same in both designs.

PROOF_IDS := M16 M17 M18 M31
PROOF_BUILD = $(BUILD)/mutant_proofs
PROOF_JOBS ?= 2
EQY ?= eqy

.PHONY: mutant-proofs $(addprefix mutant-proof-,$(PROOF_IDS))
mutant-proofs: $(addprefix mutant-proof-,$(PROOF_IDS))

$(addprefix mutant-proof-,$(PROOF_IDS)): mutant-proof-%:
	@test -n "$(FLOW_HOME)" -a -d "$(FLOW_HOME)/platforms/asap7/lib/NLDM" || { echo "FLOW_HOME must point at the OpenROAD flow with the ASAP7 platform"; false; }
	@work=$(PROOF_BUILD)/$*; rm -rf $$work; mkdir -p $$work; \
	ln -s $(abspath $(RTL)) $$work/gold; cp -r $(RTL) $$work/gate; \
	ln -s $(FLOW_HOME)/platforms/asap7/lib/NLDM $$work/macros; \
	row=$$(awk -F'\t' -v id=$* '$$1 == id' dv/mutants/mutants.tsv); \
	test -n "$$row" || { echo "$*: no row in dv/mutants/mutants.tsv"; exit 1; }; \
	file=$$(echo "$$row" | cut -f3); line=$$(echo "$$row" | cut -f4); \
	OLD="$$(echo "$$row" | cut -f6)" NEW="$$(echo "$$row" | cut -f7)" \
	  python3 dv/mutants/apply.py $$work/gate/$${file#rtl/} $$line || { echo "$*: drawn line not found"; exit 1; }; \
	cd $$work && { timeout $${PROOF_TIMEOUT:-3600} $(EQY) -j $(PROOF_JOBS) -d eqy $(abspath dv/mutants/proofs)/$*/$*.eqy >eqy.log 2>&1 || true; }; \
	if test -f eqy/PASS; then echo "$*: equivalent, proved by eqy ($$work/eqy.log)"; \
	else echo "$*: not proved ($$work/eqy.log)"; grep -E "Could not|ERROR" eqy.log | head -n 5; exit 1; fi

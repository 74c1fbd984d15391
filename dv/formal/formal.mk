# SymbiYosys proofs, target formal
#
# Each entry is a .sby file and, where it has tasks, one of them. A proof that
# fails, errors, stays undecided or runs out of time fails the target.

FORMAL_BUILD := $(BUILD)/formal
FORMAL_TIMEOUT ?= 1800

# The record path proof runs on a copy of the package with a 2-deep record
# FIFO and 2-beat bursts, so its bounded depth reaches a full FIFO and both
# pointer wraps. The copy fails to build if either constant is not found.
RECORD_PKG := $(abspath $(FORMAL_BUILD))/record_pkg/ppy_pkg.sv
export RECORD_PKG

# The command queue payload check also runs on a copy with a 4-entry queue,
# so its bounded depth reaches both pointer wraps.
CMD_PKG := $(abspath $(FORMAL_BUILD))/cmd_pkg/ppy_pkg.sv
export CMD_PKG
FORMAL_PROOFS := \
  code_arbiter:three_clients \
  code_arbiter:four_clients \
  loop_fifo:depth4 \
  loop_fifo:depth3 \
  loops_dump:order \
  loops_dump:payload \
  loops_dump:reach \
  cmd_queue:order \
  cmd_queue:payload \
  cmd_queue:payload_small \
  cmd_queue:reach \
  cmd_queue:reach_small \
  host_regs \
  ingress_fifo:pointers \
  ingress_fifo:progress \
  ingress_fifo:samples \
  ingress_fifo:reach \
  host_records:order \
  host_records:payload \
  host_records:payload_ring2 \
  host_records:reach \
  host_records:reach_ring2 \
  sec_sync_pool:ownership \
  sec_sync_pool:reads \
  sec_sync_pool:reach

.PHONY: formal
$(RECORD_PKG): $(RTL)/common/ppy_pkg.sv
	@mkdir -p $(@D)
	sed -e 's/\(RECORD_FIFO_DEPTH = \)64;/\12;/' -e 's/\(BURST_BEATS = \)8;/\12;/' $< > $@
	grep -q 'RECORD_FIFO_DEPTH = 2;' $@ && grep -q 'BURST_BEATS = 2;' $@ || { rm -f $@; false; }

$(CMD_PKG): $(RTL)/common/ppy_pkg.sv
	@mkdir -p $(@D)
	sed -e 's/\(CMD_QUEUE_DEPTH = \)16;/\14;/' $< > $@
	grep -q 'CMD_QUEUE_DEPTH = 4;' $@ || { rm -f $@; false; }

# Proofs run FORMAL_JOBS at a time, and the target fails unless every one passes
FORMAL_JOBS ?= 2

formal: $(RECORD_PKG) $(CMD_PKG)
	@mkdir -p $(FORMAL_BUILD)
	@printf '%s\n' $(FORMAL_PROOFS) | FORMAL_TIMEOUT=$(FORMAL_TIMEOUT) \
	  xargs -P $(FORMAL_JOBS) -I{} bash dv/formal/run_proof.sh {} $(abspath $(FORMAL_BUILD)) | \
	  tee $(FORMAL_BUILD)/results.txt
	@test $$(grep -c ' PASS ' $(FORMAL_BUILD)/results.txt) -eq $(words $(FORMAL_PROOFS))

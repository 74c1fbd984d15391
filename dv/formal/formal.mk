# SymbiYosys proofs, target formal
#
# Each entry is a .sby file and, where it has tasks, one of them. A proof that
# fails, errors or runs out of time fails the target.

FORMAL_BUILD := $(BUILD)/formal
FORMAL_TIMEOUT ?= 600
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
  cmd_queue:reach \
  host_regs \
  ingress_fifo:pointers \
  ingress_fifo:samples \
  ingress_fifo:reach

.PHONY: formal
formal:
	@mkdir -p $(FORMAL_BUILD)
	@status=0; \
	for entry in $(FORMAL_PROOFS); do \
	  file=$${entry%%:*}; task=$${entry#$$file}; task=$${task#:}; \
	  name=$$file$${task:+_$$task}; work=$(abspath $(FORMAL_BUILD))/$$name; \
	  ( cd dv/formal && timeout $(FORMAL_TIMEOUT) sby -f $$file.sby $$task \
	      $$( [ -n "$$task" ] && echo --prefix $(abspath $(FORMAL_BUILD))/$$file || echo -d $$work ) ) \
	    > $(FORMAL_BUILD)/$$name.log 2>&1; \
	  result=$$(awk 'NR == 1 {print $$1}' $$work/status 2>/dev/null); \
	  mode=$$(awk '$$1 == "mode" {print $$2}' $$work/config.sby 2>/dev/null); \
	  depth=$$(awk '$$1 == "depth" {print $$2}' $$work/config.sby 2>/dev/null); \
	  case "$$mode" in \
	    bmc) kind="bounded, depth $$depth" ;; \
	    cover) kind="covers reached, depth $$depth" ;; \
	    *) kind="unbounded" ;; \
	  esac; \
	  if [ "$$result" = PASS ]; then \
	    echo "formal: $$name PASS ($$kind)"; \
	  else \
	    echo "formal: $$name FAIL ($$kind, status $${result:-none}, log in $(FORMAL_BUILD)/$$name.log)"; \
	    status=1; \
	  fi; \
	done; \
	exit $$status

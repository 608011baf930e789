# Formal proofs with SymbiYosys at the formal build's sizes

SBY ?= sby
FORMAL_DIR = $(BUILD)/formal
FORMAL_JOBS ?= $(shell nproc)

# Proofs that must pass
FORMAL_PROOFS := order_commit order_commit_ring wr_order wr_commit_order wr_commit_once order_issue order_issue_inv order_issue_buf order_issue_offer order_bound order_bound_cover snoop order_commit_cover

# Proofs that fail on the current RTL, each with its reason in a comment.
# They run and report, and do not fail the target.
FORMAL_KNOWN :=

# Run one proof; sby returns nonzero on a failed, undecided or timed-out proof
FORMAL_RUN = echo "formal: $$0 running"; \
  $(SBY) -f -d $(FORMAL_DIR)/$$0 dv/formal/$$0.sby >$(FORMAL_DIR)/$$0.log 2>&1; rc=$$?; \
  grep -E "summary: (engine|successful|counterexample|  failed)|DONE" $(FORMAL_DIR)/$$0.log | sed "s/^/formal: /"; \
  if [ $$rc -ne 0 ]; then echo "formal: $$0 FAILED"; fi; exit $$rc

.PHONY: formal formal-tools

formal: formal-tools
	@mkdir -p $(FORMAL_DIR)
	@printf '%s\n' $(FORMAL_PROOFS) | xargs -P $(FORMAL_JOBS) -n 1 sh -c '$(FORMAL_RUN)' \
	  || { echo "formal: a proof did not pass"; exit 1; }
	@for p in $(FORMAL_KNOWN); do sh -c '$(FORMAL_RUN)' $$p || echo "formal: $$p is a known issue"; done
	@echo "formal: $(words $(FORMAL_PROOFS)) proofs passed"

# One proof by name, for example make formal-snoop
formal-%: formal-tools
	@mkdir -p $(FORMAL_DIR)
	@sh -c '$(FORMAL_RUN)' $*

formal-tools:
	@for tool in $(SBY) yosys yosys-abc yices-smt2 bitwuzla; do \
	  command -v $$tool >/dev/null 2>&1 || { echo "formal: $$tool is missing"; exit 1; }; \
	done

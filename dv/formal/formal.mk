# Formal proofs

FORMAL_JOBS ?= $(JOBS)

.PHONY: formal

# Run every proof in dv/formal, at most FORMAL_JOBS at a time
formal:
	@FORMAL_JOBS=$(FORMAL_JOBS) bash dv/formal/run.sh $(BUILD)/formal

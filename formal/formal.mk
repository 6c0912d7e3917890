# ============================================================================
# formal/formal.mk : proof jobs
# ============================================================================

FORMAL_JOBS    := router step
FORMAL_DIR     := build/formal
FORMAL_TIMEOUT ?= 900

TOOLS_NEEDED += sby yosys

# A proof passes only when its run ends in PASS. A failed or undecided proof,
# an error and a time-out all fail. The job name arrives as $1.
FORMAL_RUN = cd formal && timeout $(FORMAL_TIMEOUT) sby -f -d ../$(FORMAL_DIR)/$$1 $$1.sby \
             && grep -q ^PASS ../$(FORMAL_DIR)/$$1/status

.PHONY: formal
formal:
	@$(RUN_CHECK); mkdir -p $(FORMAL_DIR); \
	for job in $(FORMAL_JOBS); do \
	    run_check formal-$$job sh -c '$(FORMAL_RUN)' sh $$job; \
	done; \
	$(TALLY)

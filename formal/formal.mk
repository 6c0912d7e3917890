# ============================================================================
# formal/formal.mk : proof jobs
# ============================================================================

FORMAL_JOBS    := router step accumulate mesh_flow
FORMAL_DIR     := build/formal
FORMAL_TIMEOUT ?= 1800

TOOLS_NEEDED += sby yosys

# A proof passes only when every task of its job ends in PASS. A failed or
# undecided proof, an error and a time-out all fail. The job name arrives as
# $1, and a job with tasks leaves one run folder per task.
FORMAL_RUN = rm -rf ../$(FORMAL_DIR)/$$1 ../$(FORMAL_DIR)/$$1_* \
             && timeout $(FORMAL_TIMEOUT) sby -f --prefix ../$(FORMAL_DIR)/$$1 $$1.sby \
             && found=0 \
             && for run in ../$(FORMAL_DIR)/$$1 ../$(FORMAL_DIR)/$$1_*; do \
                    test -f $$run/config.sby || continue; \
                    found=1; \
                    grep -q ^PASS $$run/status || exit 1; \
                done \
             && test $$found -eq 1

.PHONY: formal
formal:
	@$(RUN_CHECK); mkdir -p $(FORMAL_DIR); \
	for job in $(FORMAL_JOBS); do \
	    run_check formal-$$job sh -c 'cd formal && $(FORMAL_RUN)' sh $$job; \
	done; \
	$(TALLY)

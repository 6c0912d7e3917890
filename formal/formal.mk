# ============================================================================
# formal/formal.mk : proof jobs
# ============================================================================

# The longest jobs come first, so they start first when the jobs run side by
# side.
FORMAL_JOBS    := accumulate mesh_flow router step mesh_credit mesh_hold mesh_barrier
FORMAL_DIR     := build/formal
FORMAL_TIMEOUT ?= 1800

# tasks of one job that run at once
FORMAL_TASK_JOBS ?= 2

TOOLS_NEEDED += sby yosys

# A proof passes only when every task of its job ends in PASS. A failed or
# undecided proof, an error and a time-out all fail. The job name arrives as
# $1, and a job with tasks leaves one run folder per task.
FORMAL_RUN = rm -rf ../$(FORMAL_DIR)/$$1 ../$(FORMAL_DIR)/$$1_* \
             && timeout $(FORMAL_TIMEOUT) sby -f -j $(FORMAL_TASK_JOBS) --prefix ../$(FORMAL_DIR)/$$1 $$1.sby \
             && found=0 \
             && for run in ../$(FORMAL_DIR)/$$1 ../$(FORMAL_DIR)/$$1_*; do \
                    test -f $$run/config.sby || continue; \
                    found=1; \
                    grep -q ^PASS $$run/status || exit 1; \
                done \
             && test $$found -eq 1

# The jobs run side by side, JOBS at a time, each with its log in
# build/checks, and are reported in the order of FORMAL_JOBS.
.PHONY: formal
formal:
	@$(RUN_CHECK); mkdir -p $(FORMAL_DIR) build/checks; rm -f build/checks/formal-*.status; \
	printf '%s\n' $(FORMAL_JOBS) | xargs -P $(JOBS) -I '{}' sh -c \
	    'cd formal && ( $(FORMAL_RUN) ) > ../build/checks/formal-$$1.run 2>&1; echo $$? > ../build/checks/formal-$$1.status' sh '{}'; \
	for job in $(FORMAL_JOBS); do \
	    run_check formal-$$job sh -c 'cat build/checks/formal-$$1.run; exit $$(cat build/checks/formal-$$1.status 2>/dev/null || echo 1)' sh $$job; \
	done; \
	$(TALLY)

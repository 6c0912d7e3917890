# ============================================================================
# model.mk : Murphi protocol models, compiled and checked
# ============================================================================

MODEL_SRC     := murphi
MODEL_BUILD   := build/murphi
MODEL_NAMES   := step_protocol ring_bank mesh_protocol plast_protocol
MODEL_TIMEOUT ?= 300
RUMUR         ?= rumur
MODEL_CC      ?= cc
RUMUR_FLAGS   := --deadlock-detection stuck --threads 2 --pack-state off
MODEL_CFLAGS  := -O2 -mcx16

# ============================================================================
# Verifier build
# ============================================================================
$(MODEL_BUILD)/%.c: $(MODEL_SRC)/%.m
	@mkdir -p $(MODEL_BUILD)
	$(RUMUR) $(RUMUR_FLAGS) --output $@ $<

$(MODEL_BUILD)/%.verifier: $(MODEL_BUILD)/%.c
	$(MODEL_CC) $(MODEL_CFLAGS) -o $@ $< -lpthread

.SECONDARY: $(MODEL_NAMES:%=$(MODEL_BUILD)/%.c)

# ============================================================================
# Runs
# ============================================================================
# The models run one after the other because each verifier takes two
# threads. A time-out, a crash or a missing verdict fails like an error.
.PHONY: model
model: $(MODEL_NAMES:%=$(MODEL_BUILD)/%.verifier)
	@failed=0; \
	for name in $(MODEL_NAMES); do \
	    log=$(MODEL_BUILD)/$$name.log; \
	    start=$$(date +%s); \
	    timeout $(MODEL_TIMEOUT) $(MODEL_BUILD)/$$name.verifier > $$log 2>&1; \
	    status=$$?; \
	    seconds=$$(( $$(date +%s) - start )); \
	    states=$$(sed -n 's/^[[:space:]]*\([0-9]*\) states, .*/\1/p' $$log | tail -n 1); \
	    if [ $$status -eq 0 ] && grep -q 'No error found' $$log && [ -n "$$states" ]; then \
	        echo "PASS   $$name: $$states states in $$seconds s"; \
	    else \
	        if [ $$status -eq 124 ]; then \
	            echo "FAIL   $$name: timed out after $(MODEL_TIMEOUT) s"; \
	        else \
	            echo "FAIL   $$name: exit status $$status"; \
	            sed -n '/error trace for/,+2p' $$log; \
	        fi; \
	        echo "       log: $$log"; \
	        failed=$$((failed + 1)); \
	    fi; \
	done; \
	test $$failed -eq 0

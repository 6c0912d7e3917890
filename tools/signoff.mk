# ============================================================================
# signoff.mk : equivalence checks and netlist simulation after layout
# ============================================================================

PNR_NETLIST         ?= build/pnr/pb_core_routed.v
PNR_MESH_NETLIST    ?= build/pnr-mesh/pb_mesh_router_routed.v
SIGNOFF_DIR         ?= build/signoff
SIGNOFF_MESH_DIR    ?= build/signoff-mesh
SIGNOFF_WALL_S      ?= 3600
SIGNOFF_THREADS     ?= 2
SIGNOFF_SUITE_DIR   ?= dv/suites/gate
SIGNOFF_SUITES      ?= gate_step gate_reset_x
SIGNOFF_MESH_SUITES ?= gate_mesh_random gate_mesh_reset_x
SIGNOFF_STEPS       ?= signoff-eq-synth signoff-eq-routed signoff-gate

JOBS ?= 2

EQ_REF       = $(SIGNOFF_DIR)/ref/$(SYNTH_TOP)_ref.v
EQ_LIBS      = $(SYNTH_LIBS) $(SYNTH_MACRO_LIBS)
EQ_CELL_DIR  = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
EQ_VERDICT   = Verdict: EQUIVALENT (exit 0)
FILES_NEEDED += $(EQ_CELL_DIR)/empty.v

comma := ,
space := $(subst x,,x x)

# ============================================================================
# Sign-off
# ============================================================================
# signoff_steps SETTINGS,FOLDER runs each step in its own make call with the
# block's settings and its own log, so one failure does not hide the others,
# and the closing count fails the target.
define signoff_steps
	@mkdir -p $(2); passed=0; failed=0; \
	for step in $(SIGNOFF_STEPS); do \
	    if $(MAKE) --no-print-directory $$step $(1) > $(2)/$$step.log 2>&1; then \
	        echo "PASS   $$step"; passed=$$((passed + 1)); \
	    else \
	        echo "FAIL   $$step"; failed=$$((failed + 1)); \
	    fi; \
	    grep -h -E '^(eqcheck|PASS|FAIL|XFAIL|missing|[0-9]+ passed)' $(2)/$$step.log | sed 's/^/       /'; \
	    echo "       log: $(2)/$$step.log"; \
	done; \
	echo "$@: $$passed passed, $$failed failed"; test $$failed -eq 0
endef

# The router takes its synthesis settings from SYNTH_MESH in the Makefile.
# Without them its steps would check pb_core, so the target stops instead.
SIGNOFF_MESH = $(SYNTH_MESH) \
               SIGNOFF_DIR=$(SIGNOFF_MESH_DIR) \
               SIGNOFF_SUITES='$(SIGNOFF_MESH_SUITES)' \
               PNR_NETLIST=$(PNR_MESH_NETLIST)

.PHONY: pnr-signoff pnr-signoff-mesh
pnr-signoff:
	$(call signoff_steps,,$(SIGNOFF_DIR))

pnr-signoff-mesh:
	@test -n "$(SYNTH_MESH)" || { echo "$@: no router settings in SYNTH_MESH"; exit 1; }
	$(call signoff_steps,$(SIGNOFF_MESH),$(SIGNOFF_MESH_DIR))

# ============================================================================
# Equivalence
# ============================================================================
# The reference is the RTL as eqcheck reads it, with the macros as boxes
# compared at their pins.
.PHONY: signoff-ref
signoff-ref:
	@rm -rf $(dir $(EQ_REF)) && mkdir -p $(dir $(EQ_REF))
	$(PYTHON) $(ROOT)/tools/lib_stubs.py -o $(dir $(EQ_REF))macros.v $(SYNTH_MACRO_LIBS)
	gatesyn --no-guess --run-record $(dir $(EQ_REF))run.json \
	    ref --top $(SYNTH_TOP) --ignore-assertions \
	    --findings $(EQ_REF).findings -o $(EQ_REF) \
	    $(addprefix --blackbox ,$(ELAB_MACROS)) $(dir $(EQ_REF))macros.v \
	    $(addprefix +define+,$(SYNTH_DEFINES)) $(addprefix -f ,$(SYNTH_FILELISTS)) \
	    > $(dir $(EQ_REF))ref.log 2>&1 \
	    || { cat $(dir $(EQ_REF))ref.log; exit 1; }
	@grep -q '"end": "pass"' $(dir $(EQ_REF))run.json

# eqcheck_run NAME NETLIST: one check in its own folder. eqcheck refuses
# inputs in its working folder, so they are copied one folder below it. The
# boxes come from the macro Liberty views, which the boxes file would shadow.
# The platform's empty cell models define the tap, filler and decap cells of
# a routed netlist, which have no Liberty view.
define eqcheck_run
	@test -f $(2) || { echo "missing netlist $(2)"; exit 1; }
	@test -f $(SYNTH_STAGES)/hints.lec || { echo "missing synthesis stages $(SYNTH_STAGES)"; exit 1; }
	@rm -rf $(SIGNOFF_DIR)/$(1) && mkdir -p $(SIGNOFF_DIR)/$(1)/in
	cp $(EQ_REF) $(SIGNOFF_DIR)/$(1)/in/reference.v
	cp $(2) $(SIGNOFF_DIR)/$(1)/in/netlist.v
	cp $(EQ_CELL_DIR)/empty.v $(SIGNOFF_DIR)/$(1)/in/physical_cells.v
	cp -r $(SYNTH_STAGES) $(SIGNOFF_DIR)/$(1)/in/stages
	@{ \
	    echo "input_paths:"; \
	    echo "  - 'in/reference.v'"; \
	    echo "  - ['in/netlist.v', 'in/physical_cells.v']"; \
	    echo "verilog_design1_top: '$(SYNTH_TOP)'"; \
	    echo "verilog_design2_top: '$(SYNTH_TOP)'"; \
	    echo "liberty_files: [$(subst $(space),$(comma)$(space),$(foreach lib,$(EQ_LIBS),'$(lib)'))]"; \
	    echo "mode: replace"; \
	    echo "golden_x: free"; \
	    echo "coarse_cells: true"; \
	    echo "clock: ['clk']"; \
	    echo "hints: ['in/stages']"; \
	    echo "report_json: 'report.json'"; \
	    echo "log_file: 'eqcheck.log'"; \
	    echo "threads: $(SIGNOFF_THREADS)"; \
	    echo "budget_wall_s: $(SIGNOFF_WALL_S)"; \
	} > $(SIGNOFF_DIR)/$(1)/job.yaml
	@cd $(SIGNOFF_DIR)/$(1) && start=$$(date +%s); \
	eqcheck --config job.yaml > eqcheck.out 2>&1; status=$$?; \
	verdict=$$(grep -o 'Verdict: .*' eqcheck.out | tail -n 1 | cut -c 1-160); \
	echo "eqcheck $(1): exit $$status in $$(( $$(date +%s) - start )) s, $${verdict:-no verdict}"; \
	test $$status -eq 0 && grep -qF '$(EQ_VERDICT)' eqcheck.out
endef

.PHONY: signoff-eq-synth signoff-eq-routed
signoff-eq-synth: signoff-ref
	$(call eqcheck_run,eq_synth,$(SYNTH_DIR)/$(SYNTH_TOP).v)

signoff-eq-routed: signoff-ref
	$(call eqcheck_run,eq_routed,$(PNR_NETLIST))

# ============================================================================
# Netlist simulation
# ============================================================================
.PHONY: signoff-gate
signoff-gate:
	$(PYTHON) $(ROOT)/dv/run.py --suite-dir $(SIGNOFF_SUITE_DIR) --sim sim -j $(JOBS) \
	    $(foreach suite,$(SIGNOFF_SUITES),--suite '$(suite)')

# ============================================================================
# Makefile : lint, tests, synthesis read and CI
# ============================================================================

.DEFAULT_GOAL := ci

PYTHON ?= $(if $(wildcard build/venv/bin/python),build/venv/bin/python,python3)
JOBS   ?= 2
SIM    ?= sim
SUITE  ?=

TOOLS_NEEDED := slang verilator verible-verilog-format

include tools/tools.mk

# ============================================================================
# Checks
# ============================================================================
# run_check NAME COMMAND.. runs one check, keeps its log and prints its
# verdict, and TALLY prints the closing count of the target.
RUN_CHECK = passed=0; failed=0; mkdir -p build/checks; \
    run_check() { \
        if "$${@:2}" > build/checks/$$1.log 2>&1; then \
            echo "PASS   $$1"; passed=$$((passed + 1)); \
        else \
            echo "FAIL   $$1"; sed 's/^/       /' build/checks/$$1.log | head -n 80; \
            echo "       log: build/checks/$$1.log"; failed=$$((failed + 1)); \
        fi; \
    }
TALLY = echo "$@: $$passed passed, $$failed failed"; test $$failed -eq 0

# ============================================================================
# Lint
# ============================================================================
LINT_CORE  := --top pb_core -f rtl/pb_core.f
LINT_MESH  := --top pb_mesh_router -f rtl/pb_mesh_router.f
LINT_PLAST := --top pb_plast -f rtl/pb_plast.f
CHK_CORE   := -f rtl/chk/pb_chk.f
CHK_MESH   := -f rtl/chk/pb_mesh_chk.f
CHK_PLAST  := -f rtl/chk/pb_plast_chk.f

VERILATOR_LINT := verilator --lint-only -Wall --assert lint/verilator.vlt
SLANG_LINT     := slang -Werror

# every SystemVerilog file of the design, testbench and proofs, in Verible's format
FORMAT_FILES  = $(sort $(shell find rtl dv formal -name '*.sv' -o -name '*.svh'))
FORMAT_VERIFY = verible-verilog-format --verify --inplace

.PHONY: lint
lint:
	@$(RUN_CHECK); \
	run_check lint-verilator-core $(VERILATOR_LINT) $(LINT_CORE); \
	run_check lint-slang-core $(SLANG_LINT) $(LINT_CORE); \
	run_check lint-verilator-chk $(VERILATOR_LINT) $(LINT_CORE) $(CHK_CORE); \
	run_check lint-slang-chk $(SLANG_LINT) $(LINT_CORE) $(CHK_CORE); \
	run_check lint-verilator-mesh $(VERILATOR_LINT) $(LINT_MESH); \
	run_check lint-slang-mesh $(SLANG_LINT) $(LINT_MESH); \
	run_check lint-verilator-mesh-chk $(VERILATOR_LINT) $(LINT_MESH) $(CHK_MESH); \
	run_check lint-slang-mesh-chk $(SLANG_LINT) $(LINT_MESH) $(CHK_MESH); \
	run_check lint-verilator-plast $(VERILATOR_LINT) $(LINT_PLAST); \
	run_check lint-slang-plast $(SLANG_LINT) $(LINT_PLAST); \
	run_check lint-verilator-plast-chk $(VERILATOR_LINT) $(LINT_PLAST) $(CHK_PLAST); \
	run_check lint-slang-plast-chk $(SLANG_LINT) $(LINT_PLAST) $(CHK_PLAST); \
	run_check lint-format $(FORMAT_VERIFY) $(FORMAT_FILES); \
	$(TALLY)

# ============================================================================
# Tests and synthesis read
# ============================================================================
.PHONY: test elab
test:
	$(PYTHON) dv/run.py --sim $(SIM) -j $(JOBS) $(foreach suite,$(SUITE),--suite '$(suite)')

elab:
	@$(RUN_CHECK); \
	run_check elab $(MAKE) --no-print-directory synth-read; \
	run_check elab-mesh $(MAKE) --no-print-directory synth-read $(ELAB_MESH); \
	run_check elab-plast $(MAKE) --no-print-directory synth-read $(ELAB_PLAST); \
	$(TALLY)

# synthesis read of the mesh router
ELAB_MESH = ELAB_DIR=build/elab-mesh ELAB_TOP=pb_mesh_router \
            ELAB_FILELISTS=rtl/pb_mesh_router.f ELAB_MACROS=fakeram7_2048x39

# synthesis read of the plasticity engine
ELAB_PLAST = ELAB_DIR=build/elab-plast ELAB_TOP=pb_plast \
             ELAB_FILELISTS=rtl/pb_plast.f ELAB_MACROS='fakeram7_2048x39 fakeram7_256x32'

# ============================================================================
# Synthesis
# ============================================================================
# Full-size netlists and timing at the slow corner, reports in build/synth
# for the neuron engine and build/synth-mesh for the mesh router
.PHONY: synth synth-core synth-mesh synth-plast
synth: synth-core synth-mesh synth-plast

synth-core: synth-netlist

# Router settings, also read by its sign-off. Five record and neuron table
# macros, all in the injection unit.
SYNTH_MESH = SYNTH_DIR=build/synth-mesh \
             SYNTH_TOP=pb_mesh_router \
             SYNTH_FILELISTS=rtl/pb_mesh_router.f \
             SYNTH_SDC=syn/pb_mesh_router.sdc \
             ELAB_MACROS=fakeram7_2048x39 \
             SYNTH_MACROS='u_inject.* fakeram7_2048x39 5'

synth-mesh:
	@$(MAKE) --no-print-directory synth-netlist $(SYNTH_MESH)

# Plasticity engine settings: eight plastic table macros in the sweep and six
# trace macros, with both resets
SYNTH_PLAST = SYNTH_DIR=build/synth-plast \
              SYNTH_TOP=pb_plast \
              SYNTH_RESET='rst_n axi_rst_n' \
              SYNTH_FILELISTS=rtl/pb_plast.f \
              SYNTH_SDC=syn/pb_plast.sdc \
              ELAB_MACROS='fakeram7_2048x39 fakeram7_256x32' \
              SYNTH_MACROS='u_sweep.* fakeram7_2048x39 8 u_trace.* fakeram7_256x32 6'

synth-plast:
	@$(MAKE) --no-print-directory synth-netlist $(SYNTH_PLAST)

# ============================================================================
# Layout
# ============================================================================
# Full-size layouts at both corners, pb_core first, figures in
# build/pnr/figures.txt and build/pnr-mesh/figures.txt
.PHONY: pnr
pnr: pnr-layout pnr-layout-mesh

# ============================================================================
# Formal proofs
# ============================================================================
include formal/formal.mk

# ============================================================================
# Protocol models, outside CI
# ============================================================================
include murphi/model.mk

# ============================================================================
# Model self-tests
# ============================================================================
SELFTESTS := dv/model dv/model/test_pb_mesh_model.py dv/unit/ring_bank/test_bank_model.py

.PHONY: selftest
selftest:
	@mkdir -p build/checks; \
	$(PYTHON) -m pytest -q -p no:cacheprovider $(SELFTESTS) > build/checks/selftest.log 2>&1; status=$$?; \
	tail -n 3 build/checks/selftest.log; \
	passed=$$(grep -oE '[0-9]+ passed' build/checks/selftest.log | tail -n 1 | grep -oE '[0-9]+'); \
	failed=$$(grep -oE '[0-9]+ (failed|errors?)' build/checks/selftest.log | awk '{ sum += $$1 } END { print sum + 0 }'); \
	passed=$${passed:-0}; failed=$${failed:-0}; \
	if [ $$status -ne 0 ] && [ $$failed -eq 0 ]; then failed=1; fi; \
	echo "selftest: $$passed passed, $$failed failed"; test $$failed -eq 0

# ============================================================================
# Mutants
# ============================================================================
# A unit's mutants run here from the landing in which its own tests pass.
MUTANT_UNITS ?= common ingress syn_fetch bank_router ring_bank neuron_lane spike_egress step_seq regs table_port \
                mesh_inject mesh_input mesh_switch mesh_output mesh_eject mesh_barrier mesh_regs \
                plast_tap plast_seq plast_trace plast_sweep plast_wb plast_regs

.PHONY: mutants
mutants:
	$(PYTHON) mutants/run.py -j $(JOBS) $(foreach unit,$(MUTANT_UNITS),--unit $(unit))

# Equivalence proofs of the mutants that survive every test, outside CI
.PHONY: mutants-equiv
mutants-equiv:
	$(PYTHON) mutants/equiv.py -j $(JOBS)

# ============================================================================
# Coverage
# ============================================================================
# Every suite runs on Verilator with line and branch coverage. The merged
# data and the list of uncovered lines of each block are written to
# build/cov/pb_core and build/cov/router.
.PHONY: coverage
coverage:
	$(PYTHON) dv/coverage_report.py -j $(JOBS)

# ============================================================================
# CI
# ============================================================================
.PHONY: check-tools
check-tools:
	@missing=0; \
	for tool in $(sort $(TOOLS_NEEDED)); do \
	    command -v $$tool > /dev/null || { echo "missing tool: $$tool"; missing=1; }; \
	done; \
	for file in $(FILES_NEEDED); do \
	    test -f $$file || { echo "missing file: $$file"; missing=1; }; \
	done; \
	exit $$missing

# The targets run in two lanes side by side, each with JOBS jobs, because
# coverage and formal need no result of the others. Each target's log is kept
# and printed in order at the end, and a target that stops before its closing
# count still counts as one failure.
CI_LANE_MAIN  := lint selftest elab test mutants
CI_LANE_SIDE  := coverage formal
CI_TARGETS    := $(CI_LANE_MAIN) $(CI_LANE_SIDE)
COUNT_LINE    := ^([a-z]+: )?[0-9]+ passed, [0-9]+ failed$$

CI_LANE = for target in $$1; do \
              start=$$(date +%s); \
              $(MAKE) --no-print-directory $$target > build/ci/$$target.log 2>&1; \
              echo $$? > build/ci/$$target.status; \
              echo "$$target: done in $$(( $$(date +%s) - start )) s"; \
          done

.PHONY: ci
ci:
	@mkdir -p build/ci; rm -f build/ci/*.status; \
	lane() { $(CI_LANE); }; \
	lane "$(CI_LANE_MAIN)" & lane "$(CI_LANE_SIDE)" & wait; \
	passed=0; failed=0; \
	for target in $(CI_TARGETS); do \
	    cat build/ci/$$target.log; \
	    status=$$(cat build/ci/$$target.status 2>/dev/null || echo 1); \
	    counts=($$(grep -E '$(COUNT_LINE)' build/ci/$$target.log | tail -n 1 | grep -oE '[0-9]+')); \
	    counts=($${counts[0]:-0} $${counts[1]:-0}); \
	    if [ $$status -ne 0 ] && [ $${counts[1]} -eq 0 ]; then counts[1]=1; fi; \
	    passed=$$((passed + counts[0])); failed=$$((failed + counts[1])); \
	done; \
	echo "$$passed passed, $$failed failed"; test $$failed -eq 0

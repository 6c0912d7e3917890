# ============================================================================
# tools.mk : simulator and synthesis-read recipes
# ============================================================================

SHELL := bash
.SHELLFLAGS := -o pipefail -c

ROOT   := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)
PYTHON ?= python3

TOOLS_NEEDED += poppy verilator gatesyn

# The flow's platform files, where the machine does not set it
FLOW_HOME ?= /opt/orfs/flow
export FLOW_HOME

# ============================================================================
# cocotb
# ============================================================================
# Set by dv/run.py for one suite on one simulator. COCOTB_TEST_FILTER and
# PYTHONPATH come in through the environment.
SIM           ?= sim
SIM_DIR       ?= build/sim/manual/$(SIM)
TOPLEVEL      ?=
FILELISTS     ?=
SOURCES       ?=
DEFINES       ?=
PARAMETERS    ?=
TEST_MODULES  ?=
SEED          ?= 1
RANDOM_INIT   ?= 0
LINE_COVERAGE ?= 0

COCOTB_CONFIG = $(PYTHON) -m cocotb_tools.config
COCOTB_ENV    = COCOTB_TOPLEVEL=$(TOPLEVEL) \
                COCOTB_TEST_MODULES=$(TEST_MODULES) \
                COCOTB_RANDOM_SEED=$(SEED) \
                COCOTB_RESULTS_FILE=$(SIM_DIR)/results.xml \
                PYGPI_PYTHON_BIN=$$($(COCOTB_CONFIG) --python-bin) \
                GPI_USERS="$$($(COCOTB_CONFIG) --libpython);$$($(COCOTB_CONFIG) --pygpi-entry-point)"

.PHONY: cocotb-run cocotb-run-sim cocotb-run-verilator cocotb-check
cocotb-run: cocotb-run-$(SIM)

cocotb-check:
	@test -n "$(TOPLEVEL)" -a -n "$(TEST_MODULES)" || { echo "TOPLEVEL and TEST_MODULES must be set" >&2; exit 2; }
	@$(COCOTB_CONFIG) --version > /dev/null || { echo "cocotb is not installed for $(PYTHON)" >&2; exit 2; }
	@mkdir -p $(SIM_DIR)
	@rm -f $(SIM_DIR)/results.xml $(SIM_DIR)/coverage.dat

# ============================================================================
# Poppy
# ============================================================================
# One thread each, because dv/run.py already runs suites side by side.
# --stop-after-errors 1 ends the run at the first failed assertion or $error,
# so cocotb fails the test that was running and every test after it.
POPPY_FLAGS = --top $(TOPLEVEL) \
              --seed $(SEED) \
              --timescale 1ns/1ps \
              --threads 1 \
              --build-threads 1 \
              --stop-after-errors 1 \
              $(addprefix +define+,$(DEFINES)) \
              $(addprefix -G ,$(PARAMETERS))

# random two-state start of every register and memory under the top
ifeq ($(RANDOM_INIT),1)
POPPY_FLAGS += --two-state=random:$(SEED) --two-state-module $(TOPLEVEL)
endif

cocotb-run-sim: cocotb-check
	$(COCOTB_ENV) poppy sim $(POPPY_FLAGS) \
	    $(addprefix -f ,$(FILELISTS)) $(SOURCES) \
	    -vpi $$($(COCOTB_CONFIG) --lib-name-path vpi icarus)

# ============================================================================
# Verilator
# ============================================================================
# Verilator skips its own run when sources and options are unchanged, so it
# is called every time. Warnings do not stop the build, because make lint
# holds the design to -Wall.
VERILATOR_JOBS ?= 1
VERILATOR_FLAGS = --cc --exe --build -j $(VERILATOR_JOBS) \
                  --vpi --public-flat-rw --prefix Vtop -o Vtop \
                  --top-module $(TOPLEVEL) \
                  --timescale 1ns/1ps \
                  --assert --timing \
                  --x-assign unique --x-initial unique \
                  -Wno-fatal \
                  $(addprefix +define+,$(DEFINES)) \
                  $(addprefix -G,$(PARAMETERS))

# line and branch counts and the cover points of the checkers
ifeq ($(LINE_COVERAGE),1)
VERILATOR_FLAGS += --coverage-line --coverage-user
VERILATOR_PLUSARGS += +verilator+coverage+file+$(SIM_DIR)/coverage.dat
endif

# Optimization of the model's fast path, -Os unless set
VERILATOR_OPT_FAST ?=
ifneq ($(VERILATOR_OPT_FAST),)
VERILATOR_FLAGS += -MAKEFLAGS OPT_FAST=$(VERILATOR_OPT_FAST)
endif

# +verilator+rand+reset+2 draws every register and memory from the seed
VERILATOR_PLUSARGS += +verilator+seed+$(SEED) \
                      +verilator+rand+reset+$(if $(filter 1,$(RANDOM_INIT)),2,0)

cocotb-run-verilator: cocotb-check
	verilator $(VERILATOR_FLAGS) -Mdir $(SIM_DIR)/obj \
	    -LDFLAGS "-Wl,-rpath,$$($(COCOTB_CONFIG) --lib-dir) -L$$($(COCOTB_CONFIG) --lib-dir) -lcocotbvpi_verilator" \
	    $(addprefix -f ,$(FILELISTS)) $(SOURCES) \
	    $$($(COCOTB_CONFIG) --share)/lib/verilator/verilator.cpp
	$(COCOTB_ENV) $(SIM_DIR)/obj/Vtop $(VERILATOR_PLUSARGS)

# ============================================================================
# Synthesis read
# ============================================================================
# The RAM wrappers instantiate the ASAP7 macros under PB_MACROS. Their ports
# are read from the platform's Liberty views into black-box stubs.
ELAB_DIR       ?= build/elab
ELAB_TOP       ?= pb_core
ELAB_FILELISTS ?= rtl/pb_core.f
ELAB_MACROS    ?= fakeram7_2048x39 fakeram_256x128 fakeregfile_128x64
ELAB_LIB_DIR    = $(FLOW_HOME)/platforms/asap7/lib/NLDM
FILES_NEEDED   += $(foreach macro,$(ELAB_MACROS),$(ELAB_LIB_DIR)/$(macro).lib)

# Every line of the log must be the banner or a known note: anything else,
# including a warning, fails the read.
ELAB_QUIET_LINES = ^generated-by: gatesyn |^Note: \[BASE-008\] inputs generated-by: unknown$$

.PHONY: synth-read
synth-read:
	@mkdir -p $(ELAB_DIR)
	@rm -f $(ELAB_DIR)/run.json
	$(PYTHON) $(ROOT)/tools/lib_stubs.py -o $(ELAB_DIR)/macros.v \
	    $(foreach macro,$(ELAB_MACROS),$(ELAB_LIB_DIR)/$(macro).lib)
	gatesyn --no-guess --run-record $(ELAB_DIR)/run.json \
	    lint --top $(ELAB_TOP) --rules chip --no-latches \
	    --ours $(ELAB_DIR)/macros.v $(addprefix --blackbox ,$(ELAB_MACROS)) \
	    +define+PB_MACROS $(addprefix -f ,$(ELAB_FILELISTS)) \
	    > $(ELAB_DIR)/elab.log 2>&1 \
	    || { cat $(ELAB_DIR)/elab.log; exit 1; }
	@! grep -vE '$(ELAB_QUIET_LINES)' $(ELAB_DIR)/elab.log || { echo "unexpected lines in the log" >&2; exit 1; }
	@grep -q '"end": "pass"' $(ELAB_DIR)/run.json

# ============================================================================
# Synthesis
# ============================================================================
# The slow-corner RVT cells and the macro views are read in place from the
# platform. The macros come last because the first library sets the time
# unit, and the cells barred here are the ones the layout flow bars.
SYNTH_DIR       ?= build/synth
SYNTH_TOP       ?= pb_core
SYNTH_RESET     ?= rst_n
SYNTH_FILELISTS ?= rtl/pb_core.f
SYNTH_DEFINES   ?= PB_MACROS
SYNTH_SDC       ?= syn/pb_core.sdc
SYNTH_THREADS   ?= 2
SYNTH_PATHS     ?= 10
SYNTH_STAGES    ?= $(SYNTH_DIR)/stages
SYNTH_LIB_DIR    = $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_LIBS       = $(addprefix $(SYNTH_LIB_DIR)/asap7sc7p5t_, \
                     AO_RVT_SS_nldm_211120.lib.gz \
                     INVBUF_RVT_SS_nldm_220122.lib.gz \
                     OA_RVT_SS_nldm_211120.lib.gz \
                     SEQ_RVT_SS_nldm_220123.lib \
                     SIMPLE_RVT_SS_nldm_211120.lib.gz)
SYNTH_MACRO_LIBS = $(foreach macro,$(ELAB_MACROS),$(SYNTH_LIB_DIR)/$(macro).lib)
SYNTH_DONT_USE   = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
FILES_NEEDED    += $(SYNTH_LIBS)

# Macros by unit, as instance pattern, cell and count: 2 axon, 24 synapse,
# 68 ring and 4 neuron state macros, 98 in all
SYNTH_MACROS = u_ingress.*              fakeram7_2048x39   2 \
               u_syn_fetch.*            fakeram7_2048x39   24 \
               g_bank*.u_ring_bank.*    fakeregfile_128x64 68 \
               g_bank*.u_neuron_lane.*  fakeram_256x128    4

# The run fails on a non-zero exit, on a run record that does not end in
# pass, on a missing slack estimate, and in the script on a macro count or a
# flop array over the limit.
.PHONY: synth-netlist
synth-netlist:
	@mkdir -p $(SYNTH_DIR)
	@rm -f $(SYNTH_DIR)/run.json
	gatesyn --no-guess --run-record $(SYNTH_DIR)/run.json $(ROOT)/tools/synth.tcl \
	    -top '$(SYNTH_TOP)' \
	    -reset '$(SYNTH_RESET)' \
	    -filelists '$(SYNTH_FILELISTS)' \
	    -defines '$(SYNTH_DEFINES)' \
	    -sdc '$(SYNTH_SDC)' \
	    -libs '$(SYNTH_LIBS)' \
	    -macro_libs '$(SYNTH_MACRO_LIBS)' \
	    -dont_use '$(SYNTH_DONT_USE)' \
	    -macros '$(SYNTH_MACROS)' \
	    -threads $(SYNTH_THREADS) \
	    -paths $(SYNTH_PATHS) \
	    -stages '$(SYNTH_STAGES)' \
	    -out $(SYNTH_DIR) \
	    > $(SYNTH_DIR)/synth.log 2>&1 \
	    || { tail -n 40 $(SYNTH_DIR)/synth.log; exit 1; }
	@grep -q '"end": "pass"' $(SYNTH_DIR)/run.json
	@grep -h 'FLOW-040' $(SYNTH_DIR)/synth.log
	@cat $(SYNTH_DIR)/results.rpt $(SYNTH_DIR)/macros.rpt $(SYNTH_DIR)/units.rpt
	@head -n $(SYNTH_PATHS) $(SYNTH_DIR)/endpoints.rpt

# ============================================================================
# Layout
# ============================================================================
include $(ROOT)/tools/pnr.mk

# ============================================================================
# Sign-off after layout
# ============================================================================
include $(ROOT)/tools/signoff.mk

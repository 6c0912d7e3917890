# ============================================================================
# pnr.mk : pb_core and mesh router layout with laypnr under the flow
# ============================================================================

TOOLS_NEEDED += laypnr

PNR_DIR     ?= build/pnr
PNR_CONFIG  ?= syn/config.mk
PNR_CORES   ?= 4
PNR_SIGNOFF ?= pnr-signoff

PNR_MESH_DIR     ?= build/pnr-mesh
PNR_MESH_CONFIG  ?= syn/mesh_config.mk
PNR_MESH_CORES   ?= 3
PNR_SIGNOFF_MESH ?= pnr-signoff-mesh

# Set again for the router by its own target below
PNR_BLOCK_DIR     = $(PNR_DIR)
PNR_BLOCK_CONFIG  = $(PNR_CONFIG)
PNR_BLOCK_CORES   = $(PNR_CORES)
PNR_BLOCK_SIGNOFF = $(PNR_SIGNOFF)

PNR_VARIANT  = asap7/$(SYNTH_TOP)/base
PNR_WORK     = $(ROOT)/$(PNR_BLOCK_DIR)
PNR_RESULTS  = $(PNR_WORK)/results/$(PNR_VARIANT)

# The synthesis netlist and constraints go in as the flow's own synthesis
# results. Marked old with -o, they keep the flow from synthesizing again.
# The flow gets none of this make's variables.
PNR_FLOW = env -u MAKEFLAGS -u MAKELEVEL -u MFLAGS \
           make -f $(FLOW_HOME)/Makefile \
               DESIGN_CONFIG=$(ROOT)/$(PNR_BLOCK_CONFIG) \
               FLOW_HOME=$(FLOW_HOME) \
               WORK_HOME=$(PNR_WORK) \
               OPENROAD_EXE=$$(command -v laypnr) \
               NUM_CORES=$(PNR_BLOCK_CORES) \
               -o $(PNR_RESULTS)/1_2_yosys.v \
               -o $(PNR_RESULTS)/1_2_yosys.sdc

# The flow runs from a clean folder. The report fails on a missed figure or a
# report it cannot read, and the sign-off step runs after it either way. An
# empty sign-off target is said so in the output and runs nothing, since
# make would otherwise build its default goal.
define PNR_RECIPE
	rm -rf $(PNR_WORK)
	mkdir -p $(PNR_RESULTS)
	cp $(SYNTH_DIR)/$(SYNTH_TOP).v $(PNR_RESULTS)/1_2_yosys.v
	cp $(SYNTH_SDC) $(PNR_RESULTS)/1_2_yosys.sdc
	/usr/bin/time -v -o $(PNR_BLOCK_DIR)/time.txt $(PNR_FLOW) finish > $(PNR_BLOCK_DIR)/flow.log 2>&1 \
	    || { tail -n 40 $(PNR_BLOCK_DIR)/flow.log; exit 1; }
	grep -E 'Elapsed \(wall|Maximum resident' $(PNR_BLOCK_DIR)/time.txt
	cp $(PNR_RESULTS)/6_final.v $(PNR_BLOCK_DIR)/$(SYNTH_TOP)_routed.v
	cp $(PNR_RESULTS)/6_final.def $(PNR_BLOCK_DIR)/$(SYNTH_TOP)_routed.def
	@status=0; \
	$(PYTHON) $(ROOT)/syn/pnr_report.py $(PNR_WORK) --design $(SYNTH_TOP) \
	    | tee $(PNR_BLOCK_DIR)/figures.txt || status=1; \
	$(if $(PNR_BLOCK_SIGNOFF), \
	    $(MAKE) --no-print-directory $(PNR_BLOCK_SIGNOFF) || status=1;, \
	    echo "sign-off not run: no target given";) \
	exit $$status
endef

.PHONY: pnr-layout pnr-layout-mesh
pnr-layout: synth-netlist
	$(PNR_RECIPE)

# The router runs the same target in a make call of its own, with the
# synthesis settings that synth-mesh and its sign-off read (SYNTH_MESH).
pnr-layout-mesh:
	@$(MAKE) --no-print-directory pnr-layout $(SYNTH_MESH) \
	    PNR_BLOCK_DIR=$(PNR_MESH_DIR) \
	    PNR_BLOCK_CONFIG=$(PNR_MESH_CONFIG) \
	    PNR_BLOCK_CORES=$(PNR_MESH_CORES) \
	    PNR_BLOCK_SIGNOFF=$(PNR_SIGNOFF_MESH)

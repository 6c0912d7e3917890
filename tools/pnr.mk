# ============================================================================
# pnr.mk : pb_core layout with laypnr under the flow
# ============================================================================

TOOLS_NEEDED += laypnr

PNR_DIR     ?= build/pnr
PNR_CONFIG  ?= syn/config.mk
PNR_CORES   ?= 4
PNR_SIGNOFF ?= pnr-signoff
PNR_VARIANT  = asap7/pb_core/base
PNR_WORK     = $(ROOT)/$(PNR_DIR)
PNR_RESULTS  = $(PNR_WORK)/results/$(PNR_VARIANT)

# The synthesis netlist and constraints go in as the flow's own synthesis
# results. Marked old with -o, they keep the flow from synthesizing again.
# The flow gets none of this make's variables.
PNR_FLOW = env -u MAKEFLAGS -u MAKELEVEL -u MFLAGS \
           make -f $(FLOW_HOME)/Makefile \
               DESIGN_CONFIG=$(ROOT)/$(PNR_CONFIG) \
               FLOW_HOME=$(FLOW_HOME) \
               WORK_HOME=$(PNR_WORK) \
               OPENROAD_EXE=$$(command -v laypnr) \
               NUM_CORES=$(PNR_CORES) \
               -o $(PNR_RESULTS)/1_2_yosys.v \
               -o $(PNR_RESULTS)/1_2_yosys.sdc

# The flow runs from a clean folder. The report fails on a missed figure or a
# report it cannot read, and the sign-off step runs after it either way.
.PHONY: pnr-layout
pnr-layout: synth-netlist
	rm -rf $(PNR_WORK)
	mkdir -p $(PNR_RESULTS)
	cp $(SYNTH_DIR)/$(SYNTH_TOP).v $(PNR_RESULTS)/1_2_yosys.v
	cp $(SYNTH_SDC) $(PNR_RESULTS)/1_2_yosys.sdc
	/usr/bin/time -v -o $(PNR_DIR)/time.txt $(PNR_FLOW) finish > $(PNR_DIR)/flow.log 2>&1 \
	    || { tail -n 40 $(PNR_DIR)/flow.log; exit 1; }
	grep -E 'Elapsed \(wall|Maximum resident' $(PNR_DIR)/time.txt
	cp $(PNR_RESULTS)/6_final.v $(PNR_DIR)/$(SYNTH_TOP)_routed.v
	cp $(PNR_RESULTS)/6_final.def $(PNR_DIR)/$(SYNTH_TOP)_routed.def
	@status=0; \
	$(PYTHON) $(ROOT)/syn/pnr_report.py $(PNR_WORK) | tee $(PNR_DIR)/figures.txt || status=1; \
	$(MAKE) --no-print-directory $(PNR_SIGNOFF) || status=1; \
	exit $$status

# LAYOUT, UNIT SYNTHESIS
# Each unit is synthesized flat as its own top before layout.
# $(call pnr_synth_run,TOP,PARAMETERS,SDC,OUTPUT_DIR,RTL_FILES)
PNR_SYNTH_THREADS ?= 4
pnr_synth_run = SYNTH_TOP=$(1) SYNTH_PARAMETERS="$(2)" SYNTH_SDC=$(3) SYNTH_OUT=$(4) \
	SYNTH_FILES="$(5)" SYNTH_THREADS=$(PNR_SYNTH_THREADS) SYNTH_LIBS="$(SLOW_LIBS)" \
	SYNTH_MACRO_LIBS="$(MACRO_LIBS)" SYNTH_DONT_USE="$(DONT_USE_CELLS)" \
	$(SYNTH) tools/pnr_synth.tcl

# LAYOUT, FLOW
# The stock OpenROAD flow scripts run with the router in place of openroad.
# The flow gets a make of its own, because its steps break under -j and -k.
# pnr_align.tcl runs as the hook after the netlist is read, because the
# router took no note of PNR_ALIGN_VIRTUAL_CLOCKS under the stock flow.
# $(call pnr_flow_run,CONFIG,WORK_DIR,MAKE_VARIABLES)
PNR_ROUTER := laypnr
pnr_flow_run = MAKEFLAGS= $(MAKE) --no-print-directory -j1 -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(1) WORK_HOME=$(2) OPENROAD_EXE=$$(command -v $(PNR_ROUTER)) \
	POST_SYNTH_TCL=$(abspath tools/pnr_align.tcl) $(3)

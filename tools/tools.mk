# SIMULATOR, SYSTEMVERILOG TESTBENCHES
# $(call sim_sv,FILE_LIST,TESTBENCH,TOP,SEED,TIMEOUT_TICKS)
SIM_SV := poppy sim
sim_sv = $(SIM_SV) -f $(1) $(2) --top $(3) --seed $(4) -timeout $(5)
# $(call sim_sv_build,FILE_LIST,TESTBENCH,TOP) only compiles and elaborates.
sim_sv_build = $(SIM_SV) --lint-only -f $(1) $(2) --top $(3)

# SIMULATOR, C++ HARNESS
# $(call sim_cpp,FILE_LIST,TOP,SOURCES,OBJECT_DIR,BINARY_NAME,CFLAGS)
# SIM_CPP_CACHE names a compiler cache (ccache) for the harness objects, which
# the generated makefile takes as OBJCACHE.
SIM_CPP := poppy verilate
SIM_CPP_CACHE ?=
sim_cpp = $(if $(SIM_CPP_CACHE),OBJCACHE=$(SIM_CPP_CACHE) )$(SIM_CPP) --cc --exe --build -j $(JOBS) --assert -Wno-fatal \
	--top-module $(2) -f $(1) $(3) -CFLAGS "$(6)" -Mdir $(4) -o $(5)

# SYNTHESIS READ-IN CHECK
# Macro models are trusted and kept as black boxes, as the Liberty views are
# in synthesis. $(call synth_elab,TOP,MODEL_FILES,RTL_FILES)
SYNTH := gatesyn
synth_elab = $(SYNTH) lint --top $(1) --rules chip --no-latches \
	$(foreach model,$(2),--ours $(model) --blackbox $(basename $(notdir $(model)))) $(3)

# SYNTHESIS
# tools/synth.tcl writes the netlist, the reports and summary.txt into the
# output folder. $(call synth_run,TOP,SDC,OUTPUT_DIR,RTL_FILES)
SYNTH_THREADS ?= 8
synth_run = SYNTH_TOP=$(1) SYNTH_SDC=$(2) SYNTH_OUT=$(3) SYNTH_FILES="$(4)" SYNTH_THREADS=$(SYNTH_THREADS) \
	SYNTH_LIBS="$(SLOW_LIBS)" SYNTH_MACRO_LIBS="$(MACRO_LIBS)" SYNTH_DONT_USE="$(DONT_USE_CELLS)" \
	$(SYNTH) tools/synth.tcl

# COMMANDS THAT THE FLOW NEEDS ON PATH
TOOL_COMMANDS := poppy gatesyn
TOOL_COMMANDS += laypnr

include tools/pnr.mk
include tools/gates.mk

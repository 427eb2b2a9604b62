# EQUIVALENCE, REFERENCE
# The RTL is written flat in word-level cells, with the macros as boxes whose
# pins are compared. PARAMETERS are name=value words, which the shell splits.
# $(call equiv_ref,TOP,PARAMETERS,OUTPUT,RTL_FILES)
EQUIV := eqcheck
equiv_ref = $(SYNTH) ref --top $(1) $$(for word in $(2); do printf -- '-G %s ' $$word; done) \
	$(addprefix --lib ,$(SLOW_LIBS) $(MACRO_LIBS)) --findings $(3).findings -o $(3) $(4)

# EQUIVALENCE, JOB
# Registers are free, so moved and merged flops are matched by function, and
# both designs start from two cycles of reset. golden_x: free holds the
# netlist to every value that an x of the reference could take, so the RTL
# must leave no read undefined. Paths are given from the run folder, which the
# checker needs to be real, with its inputs one folder below.
#
# The clears of every unit come from its reset stage flop. The checker's
# control rule finds no partner of its own for a register that drives clears
# while registers are free, and ends with no answer, so the rule is off and
# pulses on clock and clear nets are not checked.
# $(call equiv_job,TOP,REFERENCE,NETLIST)
EQUIV_THREADS ?= 2
EQUIV_WALL_SECONDS ?= 1800
comma := ,
empty :=
space := $(empty) $(empty)
equiv_quoted = $(subst $(space),$(comma) ,$(foreach word,$(1),'$(word)'))
define equiv_job
printf '%s\n' \
  'input_paths:' \
  "  - ['$(2)', '$(2).boxes']" \
  "  - ['$(3)', '$(2).boxes']" \
  "verilog_design1_top: '$(1)'" \
  "verilog_design2_top: '$(1)'" \
  "liberty_files: [$(call equiv_quoted,$(SLOW_LIBS) $(MACRO_LIBS))]" \
  'mode: replace' \
  'reset: {rst_n: 0}' \
  'reset_cycles: 2' \
  'golden_x: free' \
  'control_rule: off' \
  'coarse_cells: true' \
  "clock: ['clk']" \
  'threads: $(EQUIV_THREADS)' \
  'budget_wall_s: $(EQUIV_WALL_SECONDS)' \
  "report_json: 'report.json'" \
  "log_file: 'equiv.log'"
endef

# $(call equiv_hints,STAGES_DIR) adds the stages of the unit synthesis.
equiv_hints = printf '%s\n' "hints: ['$(1)']"

# EQUIVALENCE, RUN
# Exit 0 is a proof. 1 is a difference, 2 is no answer within the budget, and
# higher codes are refused inputs, so all of them fail.
equiv_run = $(EQUIV) --config job.yaml

# GATE-LEVEL SIMULATION, FOUR-STATE
# Cell models run without their specify blocks, so every flop starts at x.
# $(call gate_sim_sv,FILES,TOP)
GATE_SIM_SV := poppy sim -nospecify --timescale 1ns/1ps
gate_sim_sv = $(GATE_SIM_SV) $(1) --top $(2)

# GATE-LEVEL SIMULATION, C++ HARNESS
# $(call gate_sim_cpp,FILE_LIST,TOP,SOURCES,OBJECT_DIR,BINARY_NAME,CFLAGS)
GATES_JOBS ?= 4
gate_sim_cpp = $(SIM_CPP) --cc --exe --build -j $(GATES_JOBS) -Wno-fatal \
	--top-module $(2) -f $(1) $(3) -CFLAGS "$(6)" -Mdir $(4) -o $(5)

TOOL_COMMANDS += eqcheck

include tools/tools.mk
-include dv/murphi/model.mk

BUILD ?= build
JOBS ?= $(shell nproc)
SEED ?= 1

PRIMITIVES := bss_fifo bss_skid bss_rr_arbiter bss_find_first bss_reset_sync bss_reset_stage \
	bss_ram_1rw bss_ram_1r1w

# Tops for lint and elab. TOPS=primitives, or any list of module names, lints
# those modules while the rest of the design is still being written.
TOPS ?= bss_top
override TOPS := $(patsubst primitives,$(PRIMITIVES),$(TOPS))

# FILE LISTS
# One level of nested -f is expanded, and // comments are dropped.
file_list = $(shell awk '$$1 == "-f" { while ((getline line < $$2) > 0) print line; next } { print }' $(1) \
	| sed -e 's://.*$$::' | awk 'NF')

RTL_FILES := $(call file_list,rtl/bss.f)
SIM_FILES := $(call file_list,rtl/bss_sim.f)
MODEL_FILES := $(filter rtl/sim_models/%,$(SIM_FILES))

ifeq ($(filter bss_top,$(TOPS)),)
  RTL_FILES := $(foreach file,$(RTL_FILES),$(wildcard $(file)))
  SIM_FILES := $(foreach file,$(SIM_FILES),$(wildcard $(file)))
endif
MISSING_FILES := $(filter-out $(wildcard $(SIM_FILES)),$(SIM_FILES))

# LINT SETTINGS
LINT_WAIVERS := rtl/lint_waivers.vlt
VERILATOR_LINT := verilator --lint-only -Wall --quiet-stats $(LINT_WAIVERS)
SLANG_LINT := slang -Wextra -Wunused-port -Wunused-but-set-port -Wunused-variable \
	-Wunused-but-set-variable -Wunused-net -Wunused-but-set-net -Werror -q

.PHONY: all lint elab test test-unit test-top coverage model synth mutants formal clean \
	pnr pnr-layout pnr-equiv pnr-gates FORCE \
	check-tools check-files unit-results unit-build top-results

all: lint elab test

check-tools:
	@for tool in verilator verilator_coverage slang timeout $(TOOL_COMMANDS); do \
	  command -v $$tool > /dev/null || { echo "$$tool is not on PATH"; exit 1; }; \
	done

check-files:
	@if [ -n "$(strip $(MISSING_FILES))" ]; then \
	  echo "Missing source files: $(MISSING_FILES)"; exit 1; fi

# LINT
lint: check-files
	@set -e; for top in $(TOPS); do \
	  echo "lint $$top"; \
	  $(VERILATOR_LINT) --top-module $$top $(MODEL_FILES) $(RTL_FILES); \
	  $(VERILATOR_LINT) --top-module $$top $(SIM_FILES); \
	  $(SLANG_LINT) --top $$top $(MODEL_FILES) $(RTL_FILES); \
	  $(SLANG_LINT) --top $$top $(SIM_FILES); \
	done

# ELAB
elab: check-files
	@mkdir -p $(BUILD)/elab
	@set -e; for top in $(TOPS); do \
	  echo "elab $$top"; \
	  $(call synth_elab,$$top,$(MODEL_FILES),$(RTL_FILES)) > $(BUILD)/elab/$$top.log 2>&1 \
	    || { cat $(BUILD)/elab/$$top.log; exit 1; }; \
	done

# UNIT TESTBENCHES
# Every dv/unit/<group>/tb_<name>.sv runs with dv/unit/<group>/files.f, up to
# JOBS at a time, with its log and result in $(UNIT_DIR)/<group>.tb_<name>. A
# test passes when the simulator exits 0 and its last summary shows no failure.
UNIT_TIMEOUT ?= 100000000
UNIT_WALL_SECONDS ?= 600
UNIT_TESTS := $(patsubst dv/unit/%.sv,%,$(wildcard dv/unit/*/tb_*.sv))
UNIT_DIR := $(BUILD)/unit
UNIT_RESULTS = $(addprefix $(UNIT_DIR)/,$(addsuffix .result,$(subst /,.,$(UNIT_TESTS))))

unit-results:
	@rm -rf $(UNIT_DIR) && mkdir -p $(UNIT_DIR)
	@$(if $(strip $(UNIT_RESULTS)),$(MAKE) --no-print-directory -j $(JOBS) $(UNIT_RESULTS))

$(UNIT_DIR)/%.result:
	@group=$(firstword $(subst ., ,$*)); top=$(word 2,$(subst ., ,$*)); log=$(@:.result=.log); \
	if timeout $(UNIT_WALL_SECONDS) \
	     $(call sim_sv,dv/unit/$$group/files.f,dv/unit/$$group/$$top.sv,$$top,$(SEED),$(UNIT_TIMEOUT)) \
	     > $$log 2>&1 < /dev/null \
	   && grep -E '^[0-9]+ passed, [0-9]+ failed' $$log | tail -n 1 | grep -Eq '^[1-9][0-9]* passed, 0 failed'; then \
	  echo "PASS $$group/$$top" | tee $@; \
	else \
	  echo "FAIL $$group/$$top (see $$log)" | tee $@; \
	fi

# TEST=<group>/tb_<name> only compiles one testbench, so a mutant run can tell
# a copy that does not build from a test that fails.
unit-build:
	@group=$(firstword $(subst /, ,$(TEST))); top=$(notdir $(TEST)); \
	$(call sim_sv_build,dv/unit/$$group/files.f,dv/unit/$(TEST).sv,$$top)

# TOP-LEVEL TESTS
# Each line of dv/tests/list.txt is "<name> <seed> [port=<p>] [known]". The
# harness is built once, then the tests run up to JOBS at a time as "<binary>
# +test=<name> +seed=<seed> +port=<p>", each passing by exiting 0, with its log
# and result in $(TOP_DIR)/results/<run>, where the run is <name>.<seed>, or
# <name>_port<p>.<seed> for a test that drives port p with the other port idle.
TEST_RUN_FIELDS := port = 0; known = ""; \
  for (i = 3; i <= NF; i++) { if ($$i ~ /^port=/) port = substr($$i, 6); if ($$i == "known") known = "known" } \
  run = $$1 (port ? "_port" port : "") "." $$2
test_line = awk -v wanted=$(1) 'NF && $$1 !~ /^\#/ { $(TEST_RUN_FIELDS); \
  if (run == wanted) print $$1, $$2, port, known }' $(TEST_LIST)
TOP_DIR := $(BUILD)/top
TOP_BINARY := $(TOP_DIR)/obj/Vbss_top
TEST_LIST := dv/tests/list.txt
TOP_WALL_SECONDS ?= 1800
HARNESS_SOURCES := $(wildcard dv/tb/*.cpp dv/model/*.cpp dv/tests/*.cpp)
HARNESS_CFLAGS := -O2 -I$(CURDIR)/dv/tb -I$(CURDIR)/dv/model
TOP_RUNS := $(shell awk 'NF && $$1 !~ /^\#/ { $(TEST_RUN_FIELDS); print run }' $(TEST_LIST) 2> /dev/null)
TOP_RESULTS := $(addprefix $(TOP_DIR)/results/,$(addsuffix .result,$(TOP_RUNS)))

top-results:
	@rm -rf $(TOP_DIR)/results && mkdir -p $(TOP_DIR)/results
	@if [ ! -f $(TEST_LIST) ]; then \
	  echo "FAIL $(TEST_LIST) is missing" | tee $(TOP_DIR)/results/list.result; \
	elif [ -z "$(HARNESS_SOURCES)" ]; then \
	  echo "FAIL no harness sources in dv/tb" | tee $(TOP_DIR)/results/harness.result; \
	elif ! $(MAKE) --no-print-directory check-files TOPS=bss_top > $(TOP_DIR)/build.log 2>&1 \
	  || ! $(call sim_cpp,rtl/bss_sim.f,bss_top,$(abspath $(HARNESS_SOURCES)),$(TOP_DIR)/obj,Vbss_top,$(HARNESS_CFLAGS)) \
	       >> $(TOP_DIR)/build.log 2>&1; then \
	  echo "FAIL harness build (see $(TOP_DIR)/build.log)" | tee $(TOP_DIR)/results/harness.result; \
	else \
	  $(if $(strip $(TOP_RESULTS)),$(MAKE) --no-print-directory -j $(JOBS) $(TOP_RESULTS),true); \
	fi

$(TOP_DIR)/results/%.result:
	@set -- $$($(call test_line,$*)); name=$$1; seed=$$2; port=$$3; known=$$4; log=$(@:.result=.log); \
	if timeout $(TOP_WALL_SECONDS) $(TOP_BINARY) +test=$$name +seed=$$seed +port=$$port > $$log 2>&1 < /dev/null; then \
	  status=PASS; [ "$$known" = known ] && status=FIXED; \
	else \
	  status=FAIL; [ "$$known" = known ] && status=KNOWN; \
	fi; \
	[ "$$port" = 0 ] && where= || where=" port $$port"; \
	echo "$$status $$name seed $$seed$$where" | tee $@

# SUMMARY
# $(call summary,RESULT_FILES): one line of counts, failing on any FAIL.
define summary
cat /dev/null $(1) | awk ' \
  $$1 == "PASS" || $$1 == "FIXED" { passed++ } \
  $$1 == "FIXED" { print "known issue now passes: " $$2 " seed " $$4 } \
  $$1 == "FAIL" { failed++ } \
  $$1 == "KNOWN" { known++ } \
  END { line = sprintf("%d passed, %d failed", passed, failed); \
        if (known) line = line sprintf(" (%d known)", known); \
        print line; exit (failed > 0 || passed + known == 0) }'
endef

# The performance tests print their figures on lines that start with "measured".
MEASURED = grep -h '^measured' /dev/null $(wildcard $(TOP_DIR)/results/*.log) || true

test: unit-results top-results
	@$(MEASURED)
	@$(call summary,$(wildcard $(UNIT_DIR)/*.result $(TOP_DIR)/results/*.result))

test-unit: unit-results
	@$(call summary,$(wildcard $(UNIT_DIR)/*.result))

test-top: top-results
	@$(MEASURED)
	@$(call summary,$(wildcard $(TOP_DIR)/results/*.result))

# COVERAGE
# Line and branch coverage of the unit testbenches and the top-level tests,
# built with Verilator, and the cover points that the C++ testbench counts.
# Toggle coverage is left off to keep the build small. The generated model is
# split into small files and compiled at -O1, because one 8 MB file at -O2
# took gcc over 20 minutes.
COVERAGE_DIR := $(BUILD)/coverage
COVERAGE_EXCLUSIONS := dv/coverage/exclusions.txt
COVERAGE_MIN ?= 90
COVERAGE_VERILATOR := verilator --assert --coverage-line -Wno-fatal --output-split 20000 \
	--output-split-cfuncs 1000
COVERAGE_OPT := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1
COVERAGE_CFLAGS := -I$(CURDIR)/dv/tb -I$(CURDIR)/dv/model
COVERAGE_TOP := $(COVERAGE_DIR)/top/Vbss_top
COVERAGE_UNITS := $(subst /,.,$(UNIT_TESTS))
COVERAGE_RUNS := $(shell awk 'NF && $$1 !~ /^\#/ { $(TEST_RUN_FIELDS); print run }' $(TEST_LIST) 2> /dev/null)
# The top-level runs come first, so that make starts their build, the longest
# one, ahead of the unit builds.
COVERAGE_RESULTS := $(addprefix $(COVERAGE_DIR)/results/top.,$(addsuffix .result,$(COVERAGE_RUNS))) \
	$(addprefix $(COVERAGE_DIR)/results/unit.,$(addsuffix .result,$(COVERAGE_UNITS)))

# Keep the unit binaries, which make would otherwise delete as intermediates.
.PRECIOUS: $(COVERAGE_DIR)/unit/%/Vtb

coverage: check-files
	@test -f $(TEST_LIST) || { echo "$(TEST_LIST) is missing"; exit 1; }
	@test -n "$(HARNESS_SOURCES)" || { echo "no harness sources in dv/tb"; exit 1; }
	@rm -rf $(COVERAGE_DIR) && mkdir -p $(COVERAGE_DIR)/results $(COVERAGE_DIR)/data
	@$(MAKE) --no-print-directory -j $(JOBS) $(COVERAGE_RESULTS)
	@$(call summary,$(COVERAGE_RESULTS)) || true
	@verilator_coverage --write-info $(COVERAGE_DIR)/coverage.info $(COVERAGE_DIR)/data/*.dat
	@awk -v minimum=$(COVERAGE_MIN) -f dv/coverage/report.awk $(COVERAGE_EXCLUSIONS) \
	  $(COVERAGE_DIR)/coverage.info $(COVERAGE_DIR)/data/*.points > $(COVERAGE_DIR)/summary.txt; \
	  status=$$?; cat $(COVERAGE_DIR)/summary.txt; exit $$status

$(COVERAGE_TOP): $(HARNESS_SOURCES)
	@mkdir -p $(@D)
	@$(COVERAGE_VERILATOR) --cc --exe --top-module bss_top -f rtl/bss_sim.f $(abspath $(HARNESS_SOURCES)) \
	  -CFLAGS "$(COVERAGE_CFLAGS)" -Mdir $(@D) -o $(@F) > $(@D)/build.log 2>&1 \
	  || { tail -n 40 $(@D)/build.log; exit 1; }
	@$(MAKE) --no-print-directory -C $(@D) -f Vbss_top.mk $(COVERAGE_OPT) >> $(@D)/build.log 2>&1 \
	  || { tail -n 40 $(@D)/build.log; exit 1; }

# A unit testbench runs under Verilator's own main, which writes the data at $$finish.
$(COVERAGE_DIR)/unit/%/Vtb:
	@mkdir -p $(@D)
	@group=$(firstword $(subst ., ,$*)); top=$(word 2,$(subst ., ,$*)); \
	$(COVERAGE_VERILATOR) --cc --exe --main --timing --top-module $$top -f dv/unit/$$group/files.f \
	  dv/unit/$$group/$$top.sv -Mdir $(@D) -o $(@F) > $(@D)/build.log 2>&1 \
	  && $(MAKE) --no-print-directory -C $(@D) -f V$$top.mk $(COVERAGE_OPT) >> $(@D)/build.log 2>&1 \
	  || { tail -n 40 $(@D)/build.log; exit 1; }

$(COVERAGE_DIR)/results/unit.%.result: $(COVERAGE_DIR)/unit/%/Vtb
	@log=$(@:.result=.log); \
	if timeout $(UNIT_WALL_SECONDS) $< +verilator+seed+$(SEED) \
	     +verilator+coverage+file+$(COVERAGE_DIR)/data/unit.$*.dat > $$log 2>&1 < /dev/null \
	   && grep -E '^[0-9]+ passed, [0-9]+ failed' $$log | tail -n 1 | grep -Eq '^[1-9][0-9]* passed, 0 failed'; then \
	  echo "PASS $(subst .,/,$*)" | tee $@; \
	else \
	  echo "FAIL $(subst .,/,$*) (see $$log)" | tee $@; \
	fi

$(COVERAGE_DIR)/results/top.%.result: $(COVERAGE_TOP)
	@set -- $$($(call test_line,$*)); name=$$1; seed=$$2; port=$$3; known=$$4; log=$(@:.result=.log); \
	if timeout $(TOP_WALL_SECONDS) $< +test=$$name +seed=$$seed +port=$$port \
	     +verilator+coverage+file+$(COVERAGE_DIR)/data/top.$*.dat \
	     +coverpoints+file+$(COVERAGE_DIR)/data/top.$*.points > $$log 2>&1 < /dev/null; then \
	  status=PASS; [ "$$known" = known ] && status=FIXED; \
	else \
	  status=FAIL; [ "$$known" = known ] && status=KNOWN; \
	fi; \
	[ "$$port" = 0 ] && where= || where=" port $$port"; \
	echo "$$status $$name seed $$seed$$where" | tee $@

# MODEL CHECKING
ifeq ($(wildcard dv/murphi/model.mk),)
model:
	@echo "dv/murphi/model.mk is missing, so the protocol models cannot be checked"; exit 1
endif

# SYNTHESIS
# The full-size design at the slow corner, with the tag-table and data-buffer
# macros as Liberty cells. TOPS=<module> synthesizes one unit instead. A run
# fails on negative setup slack, and the full design also fails where the
# reset release from the synchronizer to the unit reset stages is negative or
# not reported.
ASAP7_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
SLOW_LIBS := $(addprefix $(ASAP7_LIB_DIR)/asap7sc7p5t_,AO_RVT_SS_nldm_211120.lib.gz \
	INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz \
	SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz)
MACRO_LIBS := $(addprefix $(ASAP7_LIB_DIR)/,fakeram7_128x64.lib fakeregfile_128x64.lib)
DONT_USE_CELLS := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYNTH_DIR := $(BUILD)/synth

synth: check-files
	@rm -rf $(SYNTH_DIR) && mkdir -p $(SYNTH_DIR)
	@for lib in $(SLOW_LIBS) $(MACRO_LIBS); do \
	  test -f $$lib || { echo "Liberty file $$lib not found"; exit 1; }; \
	done
	@$(call synth_run,$(firstword $(TOPS)),syn/constraints.sdc,$(abspath $(SYNTH_DIR)),$(RTL_FILES)) \
	  > $(SYNTH_DIR)/synth.log 2>&1 || { tail -n 40 $(SYNTH_DIR)/synth.log; exit 1; }
	@cat $(SYNTH_DIR)/summary.txt
	@status=0; \
	awk '$$1 == "worst" && $$2 == "setup" { exit ($$4 < 0) }' $(SYNTH_DIR)/summary.txt \
	  || { echo "negative setup slack"; status=1; }; \
	if [ "$(firstword $(TOPS))" = bss_top ]; then \
	  awk '$$1 == "reset" && $$2 == "release" && $$3 == "recovery" { found = 1; \
	      if ($$4 !~ /^-?[0-9]+(\.[0-9]+)?$$/ || $$7 !~ /^[0-9]+$$/ || $$9 !~ /^[0-9]+$$/) exit 2; \
	      if ($$4 < 0) exit 1; \
	      exit ($$9 == 0 || $$7 != $$9) ? 3 : 0 } \
	    END { if (!found) exit 2 }' $(SYNTH_DIR)/summary.txt; \
	  case $$? in \
	    0) ;; \
	    1) echo "negative recovery slack of the reset release"; status=1 ;; \
	    3) echo "the reset release does not reach every reset stage"; status=1 ;; \
	    *) echo "no reset release recovery figure in $(SYNTH_DIR)/summary.txt"; status=1 ;; \
	  esac; \
	fi; \
	exit $$status

# FORMAL
# Every formal/<name>.sby runs with all its tasks. SymbiYosys exits 0 only
# when every task passes, so a failed, undecided or timed-out proof fails.
FORMAL_DIR := $(BUILD)/formal
FORMAL_JOBS ?= $(JOBS)
FORMAL_WALL_SECONDS ?= 2400
FORMAL_PROOFS := $(basename $(notdir $(wildcard formal/*.sby)))

formal:
	@rm -rf $(FORMAL_DIR) && mkdir -p $(FORMAL_DIR)
	@test -n "$(FORMAL_PROOFS)" || { echo "no proofs in formal/"; exit 1; }
	@printf '%s\n' $(FORMAL_PROOFS) | xargs -P $(FORMAL_JOBS) -I{} sh -c \
	  'cd formal && timeout $(FORMAL_WALL_SECONDS) sby -f {}.sby --prefix $(abspath $(FORMAL_DIR))/{} \
	    > $(abspath $(FORMAL_DIR))/{}.log 2>&1; echo $$? > $(abspath $(FORMAL_DIR))/{}.rc'
	@failed=0; for proof in $(FORMAL_PROOFS); do \
	  sed -E -n 's/.*\[([^]]*\/)?([^]/]+)\] DONE \(([A-Z]+).*/\3 \2/p' $(FORMAL_DIR)/$$proof.log; \
	  [ "$$(cat $(FORMAL_DIR)/$$proof.rc)" = 0 ] || { echo "FAIL $$proof (see $(FORMAL_DIR)/$$proof.log)"; failed=1; }; \
	done; exit $$failed

# MUTANTS
# Deliberate one-line faults from dv/mutants/mutants.tsv, each applied to its
# own copy of rtl/ and run against the test that must catch it.
mutants:
	@MUTANT_DIR=$(BUILD)/mutants dv/mutants/run.sh

# LAYOUT
# Every unit is synthesized flat and laid out as its own top with the stock
# flow, one config and one SDC for all. PNR_UNITS picks units, and
# PNR_PARAMETERS_<unit> holds a unit's parameter overrides (name=value words)
# for a reduced size. Each unit's results stay in $(PNR_DIR)/<unit>/.
#
# PNR_FLOW_<unit> holds flow variables of a unit's own:
# - a lower utilization where a unit has far more pins than its cells can line
#   up along the die (reconfiguration, data buffer)
# - pins on every second track for the classify path, which has room for
#   them, because pins on every track left two shorts on M7 at its edge
# - no port buffers for the write tracker, and its egress pins on the edge
#   beside its payload RAMs, which the pick index addresses
# - a lower placement density for the write tracker, so that the hold buffers
#   of its paths from the slice readies to the read index find room without
#   moving cells that setup needs
PNR_DIR := $(BUILD)/pnr
LAYOUT_DIR := syn/layout
PNR_JOBS ?= 2
PNR_CORES ?= 2
PNR_UNITS ?= bss_event_log bss_reconfig bss_mem_master bss_slice_port bss_read_gate bss_hint_guard \
	bss_regs bss_data_buffer bss_classify bss_write_tracker bss_ingress bss_ingress_arb
PNR_PARAMETERS_bss_slice_port ?= SLICE=0
PNR_FLOW_bss_reconfig ?= CORE_UTILIZATION=0.3
PNR_FLOW_bss_data_buffer ?= CORE_UTILIZATION=20
PNR_FLOW_bss_classify ?= PLACE_PINS_ARGS=
PNR_FLOW_bss_write_tracker ?= DONT_BUFFER_PORTS=1 PLACE_DENSITY=0.55 \
	PRE_IO_PLACEMENT_TCL=$(abspath $(LAYOUT_DIR)/tracker_pins.tcl)
PNR_RESULTS := $(foreach unit,$(PNR_UNITS),$(PNR_DIR)/$(unit)/layout.result)

pnr:
	@status=0; \
	$(MAKE) --no-print-directory pnr-layout || status=1; \
	$(MAKE) --no-print-directory pnr-equiv || status=1; \
	$(MAKE) --no-print-directory pnr-gates || status=1; \
	exit $$status

pnr-layout: check-files
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@$(MAKE) --no-print-directory -k -j $(PNR_JOBS) $(PNR_RESULTS) || true
	@$(LAYOUT_DIR)/report.sh $(PNR_DIR) $(PNR_UNITS) > $(PNR_DIR)/summary.txt; \
	  status=$$?; cat $(PNR_DIR)/summary.txt; exit $$status

# A unit that fails synthesis or the flow leaves its log, and the report
# then fails on its missing files.
$(PNR_DIR)/%/layout.result: FORCE
	@rm -rf $(@D) && mkdir -p $(@D)/synth
	@echo "$(PNR_PARAMETERS_$*)" > $(@D)/parameters.txt
	@echo "layout $* $(PNR_PARAMETERS_$*) $(PNR_FLOW_$*)"
	@$(call pnr_synth_run,$*,$(PNR_PARAMETERS_$*),$(LAYOUT_DIR)/constraints.sdc,$(abspath $(@D)/synth),$(RTL_FILES)) \
	  > $(@D)/synth/synth.log 2>&1 || { echo "FAIL $* synthesis (see $(@D)/synth/synth.log)"; exit 1; }
	@$(call pnr_flow_run,$(abspath $(LAYOUT_DIR)/config.mk),$(abspath $(@D)), \
	  UNIT=$* UNIT_NETLIST=$(abspath $(@D)/synth/$*.v) NUM_CORES=$(PNR_CORES) $(PNR_FLOW_$*)) \
	  > $(@D)/flow.log 2>&1 || { echo "FAIL $* layout (see $(@D)/flow.log)"; exit 1; }
	@echo "done $*" > $@

# EQUIVALENCE OF ROUTED UNITS
# Every unit that the layout takes is proved equal to its RTL, at the
# parameters it was synthesized with, in $(PNR_DIR)/<unit>/equiv/. The
# stages that the unit synthesis wrote guide the search where they exist.
EQUIV_UNITS ?= $(PNR_UNITS)
EQUIV_JOBS ?= 1
EQUIV_RESULTS := $(foreach unit,$(EQUIV_UNITS),$(PNR_DIR)/$(unit)/equiv.result)

pnr-equiv: check-files
	@test -n "$(strip $(EQUIV_UNITS))" || { echo "FAIL no units to compare"; exit 1; }
	@$(MAKE) --no-print-directory -k -j $(EQUIV_JOBS) $(EQUIV_RESULTS) || true
	@for result in $(EQUIV_RESULTS); do \
	  test -f $$result || { mkdir -p $$(dirname $$result); echo "FAIL $$result was not written" | tee $$result; }; \
	done; \
	$(call summary,$(EQUIV_RESULTS))

# A unit fails when its netlist or parameters are missing, when the reference
# cannot be built, and for every answer of the checker but a proof.
$(PNR_DIR)/%/equiv.result: FORCE
	@unit_dir=$(@D); run_dir=$$unit_dir/equiv; \
	netlist=$$unit_dir/results/asap7/$*/base/6_final.v; \
	rm -rf $$run_dir $@ && mkdir -p $$run_dir/in; \
	if [ ! -s $$netlist ]; then echo "FAIL $* no routed netlist $$netlist" | tee $@; exit 0; fi; \
	if [ ! -f $$unit_dir/parameters.txt ]; then echo "FAIL $* no parameters.txt" | tee $@; exit 0; fi; \
	cp $$netlist $$run_dir/in/$*.v; \
	hints=; if [ -d $$unit_dir/synth/stages ]; then cp -r $$unit_dir/synth/stages $$run_dir/in/stages; hints=in/stages; fi; \
	parameters=$$(cat $$unit_dir/parameters.txt); \
	if ! $(call equiv_ref,$*,$$parameters,$$run_dir/in/reference.v,$(RTL_FILES)) > $$run_dir/reference.log 2>&1; then \
	  echo "FAIL $* reference (see $$run_dir/reference.log)" | tee $@; exit 0; fi; \
	$(call equiv_job,$*,in/reference.v,in/$*.v) > $$run_dir/job.yaml; \
	if [ -n "$$hints" ]; then $(call equiv_hints,$$hints) >> $$run_dir/job.yaml; fi; \
	start=$$(date +%s); \
	(cd $$run_dir && timeout $$(($(EQUIV_WALL_SECONDS) + 300)) $(equiv_run)) > $$run_dir/run.log 2>&1; \
	status=$$?; seconds=$$(( $$(date +%s) - start )); \
	if [ $$status = 0 ]; then result=PASS; else result=FAIL; fi; \
	echo "$$result $* exit $$status in $$seconds s" | tee $@

# GATE-LEVEL SIMULATION
# The synthesized full design (make synth) runs the smoke test in the C++
# testbench, and leaves reset from unknown state in the four-state simulator
# with every control output known. Synthesis runs first where its netlist is
# missing or older than the RTL. Its slack check does not stop these tests.
GATES_DIR := $(BUILD)/gates
GATES_NETLIST := $(SYNTH_DIR)/bss_top.v
GATES_TESTS ?= smoke:1
ASAP7_CELL_MODEL_DIR ?= $(FLOW_HOME)/platforms/asap7/verilog/stdcell
ASAP7_CELL_MODELS := $(addprefix $(ASAP7_CELL_MODEL_DIR)/asap7sc7p5t_,AO_RVT_TT_201020.v \
	INVBUF_RVT_TT_201020.v OA_RVT_TT_201020.v SEQ_RVT_TT_220101.v SIMPLE_RVT_TT_201020.v)
GATES_FILES := $(GATES_NETLIST) $(MODEL_FILES) $(ASAP7_CELL_MODELS)
GATES_BINARY := $(GATES_DIR)/top/obj/Vbss_top
GATES_WALL_SECONDS ?= 3600

# The RAM model asks the C++ testbench for its stuck mode, which the
# four-state reset test does not have, so that test builds the model without.
GATES_RESET_DEFINES := +define+BSS_RAM_NO_FAULTS

pnr-gates: check-files
	@rm -rf $(GATES_DIR) && mkdir -p $(GATES_DIR)/top $(GATES_DIR)/reset
	@if [ ! -s $(GATES_NETLIST) ] || [ -n "$$(find $(RTL_FILES) -newer $(GATES_NETLIST))" ]; then \
	  $(MAKE) --no-print-directory synth TOPS=bss_top || true; fi
	@if [ ! -s $(GATES_NETLIST) ] || [ -n "$$(find $(RTL_FILES) -newer $(GATES_NETLIST))" ]; then \
	  echo "FAIL no current netlist $(GATES_NETLIST)" | tee $(GATES_DIR)/netlist.result; fi
	@for file in $(GATES_FILES); do \
	  test -f $$file || echo "FAIL $$file is missing" | tee $(GATES_DIR)/files.result; \
	done
	@if ls $(GATES_DIR)/*.result > /dev/null 2>&1; then exit 0; fi; \
	printf '%s\n' $(abspath $(GATES_FILES)) > $(GATES_DIR)/top/files.f; \
	start=$$(date +%s); \
	if timeout $(GATES_WALL_SECONDS) $(call gate_sim_cpp,$(GATES_DIR)/top/files.f,bss_top,$(abspath $(HARNESS_SOURCES)),$(GATES_DIR)/top/obj,Vbss_top,$(HARNESS_CFLAGS)) \
	     > $(GATES_DIR)/top/build.log 2>&1; then \
	  echo "built the C++ testbench on the netlist in $$(( $$(date +%s) - start )) s"; \
	  for run in $(GATES_TESTS); do \
	    name=$${run%%:*}; seed=$${run##*:}; log=$(GATES_DIR)/top/$$name.$$seed.log; start=$$(date +%s); \
	    if timeout $(GATES_WALL_SECONDS) $(GATES_BINARY) +test=$$name +seed=$$seed > $$log 2>&1 < /dev/null; then \
	      status=PASS; else status=FAIL; fi; \
	    echo "$$status gate-level $$name seed $$seed in $$(( $$(date +%s) - start )) s" \
	      | tee $(GATES_DIR)/top/$$name.$$seed.result; \
	  done; \
	else \
	  echo "FAIL gate-level testbench build (see $(GATES_DIR)/top/build.log)" | tee $(GATES_DIR)/top/build.result; \
	fi; \
	log=$(GATES_DIR)/reset/reset_from_x.log; start=$$(date +%s); \
	if timeout $(GATES_WALL_SECONDS) $(call gate_sim_sv,$(GATES_RESET_DEFINES) rtl/bss_pkg.sv dv/gates/tb_reset_from_x.sv $(GATES_FILES),tb_reset_from_x) \
	     > $$log 2>&1 < /dev/null \
	   && grep -E '^[0-9]+ passed, [0-9]+ failed' $$log | tail -n 1 | grep -Eq '^[1-9][0-9]* passed, 0 failed'; then \
	  status=PASS; else status=FAIL; fi; \
	echo "$$status gate-level reset from unknown state in $$(( $$(date +%s) - start )) s" \
	  | tee $(GATES_DIR)/reset/reset_from_x.result
	@$(call summary,$$(find $(GATES_DIR) -name '*.result'))

FORCE:

clean:
	rm -rf $(BUILD)

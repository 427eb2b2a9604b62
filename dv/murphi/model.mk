MODEL_DIR := dv/murphi
MODEL_BUILD := build/murphi
MODEL_BUDGET := 300
RUMUR ?= rumur
MODEL_CC ?= gcc
MODEL_CFLAGS := -std=c11 -O2 -mcx16
MODEL_THREADS ?= 0

# The tracker model runs with three entries and one slice, and again with two entries and two
# slices, where three writes reuse an index and completion is checked.
MODEL_RUNS := bss_nack_exchange bss_tracker_pipeline bss_tracker_pipeline_e2

.PHONY: model
.PRECIOUS: $(MODEL_BUILD)/%.m $(MODEL_BUILD)/%.c $(MODEL_BUILD)/%.bin
model: $(addprefix $(MODEL_BUILD)/,$(addsuffix .pass,$(MODEL_RUNS)))

$(MODEL_BUILD)/bss_tracker_pipeline_e2.m: $(MODEL_DIR)/bss_tracker_pipeline.m
	@mkdir -p $(@D)
	sed -e 's/^  NENTRIES: 3;/  NENTRIES: 2;/' -e 's/^  STASH_SLICES: 1;/  STASH_SLICES: 2;/' \
	    -e 's/^  COMPLETION_CHECK: false;/  COMPLETION_CHECK: true;/' \
	    -e 's/^  GROUP_SIZE: 2;/  GROUP_SIZE: 1;/' \
	    -e '/^cover "list stopped with a successor/d' -e '/^cover "C4 read saw a predecessor/d' $< > $@
	grep -q '^  NENTRIES: 2;' $@
	grep -q '^  STASH_SLICES: 2;' $@
	grep -q '^  COMPLETION_CHECK: true;' $@
	grep -q '^  GROUP_SIZE: 1;' $@
	test $$(grep -c '^cover ' $@) -eq 2


$(MODEL_BUILD)/%.m: $(MODEL_DIR)/%.m
	@mkdir -p $(@D)
	cp $< $@

$(MODEL_BUILD)/%.c: $(MODEL_BUILD)/%.m
	$(RUMUR) --deadlock-detection off --threads $(MODEL_THREADS) --output $@ $<

$(MODEL_BUILD)/%.bin: $(MODEL_BUILD)/%.c
	$(MODEL_CC) $(MODEL_CFLAGS) -o $@ $< -lpthread

# A run that times out, finds an error or prints no verdict fails.
$(MODEL_BUILD)/%.pass: $(MODEL_BUILD)/%.bin
	@rm -f $@
	@start=$$(date +%s); \
	timeout $(MODEL_BUDGET) $(abspath $<) > $(MODEL_BUILD)/$*.log 2>&1; status=$$?; \
	end=$$(date +%s); \
	grep -E 'states, .* rules fired' $(MODEL_BUILD)/$*.log | tail -1; \
	echo "$*: exit $$status after $$((end - start)) s"; \
	if [ $$status -eq 124 ]; then echo "$*: over the $(MODEL_BUDGET) s budget"; exit 1; fi; \
	if [ $$status -ne 0 ]; then grep -m1 -A2 'error trace' $(MODEL_BUILD)/$*.log; grep 'not hit' $(MODEL_BUILD)/$*.log; exit 1; fi; \
	grep -q 'No error found' $(MODEL_BUILD)/$*.log || exit 1
	@touch $@

MODEL_DIR := dv/murphi
MODEL_BUILD := build/murphi
MODEL_BUDGET := 300
RUMUR ?= rumur
MODEL_CC ?= gcc
MODEL_CFLAGS := -std=c11 -O2 -mcx16
MODEL_THREADS ?= 0

# The message model runs once with three writes and no reads, and once with hinted reads
# and one write. The tracker model runs with three entries and one slice, again with two
# entries and two slices, where three writes reuse an index, and with both ports and an AR
# on one entry. Its completion check is off in those three runs, because rumur's liveness
# pass takes hours at their sizes. Three smaller runs check it, with three entries and no
# commit, with two entries on one slice, and with both ports and an AR but only two writes.
MODEL_RUNS := bss_nack_exchange bss_nack_exchange_reads \
              bss_tracker_pipeline bss_tracker_pipeline_e2 bss_tracker_pipeline_ports \
              bss_tracker_pipeline_completion bss_tracker_pipeline_completion_e2 \
              bss_tracker_pipeline_completion_ports

.PHONY: model
.PRECIOUS: $(MODEL_BUILD)/%.m $(MODEL_BUILD)/%.c $(MODEL_BUILD)/%.bin
model: $(addprefix $(MODEL_BUILD)/,$(addsuffix .pass,$(MODEL_RUNS)))

MESSAGE_READ_COVERS := -e '/^cover "hint/d' -e '/^cover "hinted/d' -e '/^cover "taken/d'
TRACKER_FRONT_COVERS := -e '/^cover "both holding/d' -e '/^cover "AR took/d'
TRACKER_THREE_COVERS := -e '/^cover "list stopped with a successor/d' -e '/^cover "C4 read saw a predecessor/d'
ONE_PORT := -e 's/^  PORTS: 2;/  PORTS: 1;/' -e 's/^  NREADS: 1;/  NREADS: 0;/' \
            -e 's/^  HOLD_FULL: true;/  HOLD_FULL: false;/'
COMPLETION := -e 's/^  COMPLETION_CHECK: false;/  COMPLETION_CHECK: true;/'

$(MODEL_BUILD)/bss_nack_exchange.m: $(MODEL_DIR)/bss_nack_exchange.m
	@mkdir -p $(@D)
	sed $(MESSAGE_READ_COVERS) $< > $@
	grep -q '^  READS: false;' $@
	test $$(grep -c '^cover ' $@) -eq 4

$(MODEL_BUILD)/bss_nack_exchange_reads.m: $(MODEL_DIR)/bss_nack_exchange.m
	@mkdir -p $(@D)
	sed -e 's/^  READS: false;/  READS: true;/' -e 's/^  NWRITES: 3;/  NWRITES: 1;/' \
	    -e '/^cover "old-epoch/d' $< > $@
	grep -q '^  READS: true;' $@
	grep -q '^  NWRITES: 1;' $@
	test $$(grep -c '^cover ' $@) -eq 5

$(MODEL_BUILD)/bss_tracker_pipeline.m: $(MODEL_DIR)/bss_tracker_pipeline.m
	@mkdir -p $(@D)
	sed $(ONE_PORT) -e '/^cover "line held/d' $(TRACKER_FRONT_COVERS) $< > $@
	grep -q '^  PORTS: 1;' $@
	grep -q '^  HOLD_FULL: false;' $@
	test $$(grep -c '^cover ' $@) -eq 4

$(MODEL_BUILD)/bss_tracker_pipeline_e2.m: $(MODEL_DIR)/bss_tracker_pipeline.m
	@mkdir -p $(@D)
	sed $(ONE_PORT) -e 's/^  NENTRIES: 3;/  NENTRIES: 2;/' -e 's/^  STASH_SLICES: 1;/  STASH_SLICES: 2;/' \
	    -e 's/^  GROUP_SIZE: 2;/  GROUP_SIZE: 1;/' \
	    -e '/^cover "line held/d' $(TRACKER_FRONT_COVERS) $(TRACKER_THREE_COVERS) $< > $@
	grep -q '^  NENTRIES: 2;' $@
	grep -q '^  STASH_SLICES: 2;' $@
	grep -q '^  COMPLETION_CHECK: false;' $@
	grep -q '^  GROUP_SIZE: 1;' $@
	grep -q '^  PORTS: 1;' $@
	test $$(grep -c '^cover ' $@) -eq 2

$(MODEL_BUILD)/bss_tracker_pipeline_ports.m: $(MODEL_DIR)/bss_tracker_pipeline.m
	@mkdir -p $(@D)
	sed -e 's/^  NENTRIES: 3;/  NENTRIES: 1;/' -e 's/^  GROUP_SIZE: 2;/  GROUP_SIZE: 1;/' \
	    -e '/^cover "old-epoch/d' $(TRACKER_THREE_COVERS) $< > $@
	grep -q '^  NENTRIES: 1;' $@
	grep -q '^  PORTS: 2;' $@
	grep -q '^  NREADS: 1;' $@
	test $$(grep -c '^cover ' $@) -eq 3

$(MODEL_BUILD)/bss_tracker_pipeline_completion.m: $(MODEL_DIR)/bss_tracker_pipeline.m
	@mkdir -p $(@D)
	sed $(ONE_PORT) $(COMPLETION) -e 's/^  NCOMMITS: 1;/  NCOMMITS: 0;/' \
	    -e '/^cover "old-epoch/d' -e '/^cover "line held/d' $(TRACKER_FRONT_COVERS) $< > $@
	grep -q '^  PORTS: 1;' $@
	grep -q '^  NREADS: 0;' $@
	grep -q '^  HOLD_FULL: false;' $@
	grep -q '^  NCOMMITS: 0;' $@
	grep -q '^  COMPLETION_CHECK: true;' $@
	test $$(grep -c '^cover ' $@) -eq 2

$(MODEL_BUILD)/bss_tracker_pipeline_completion_e2.m: $(MODEL_DIR)/bss_tracker_pipeline.m
	@mkdir -p $(@D)
	sed $(ONE_PORT) $(COMPLETION) -e 's/^  NENTRIES: 3;/  NENTRIES: 2;/' -e 's/^  GROUP_SIZE: 2;/  GROUP_SIZE: 1;/' \
	    -e '/^cover "line held/d' $(TRACKER_FRONT_COVERS) $(TRACKER_THREE_COVERS) $< > $@
	grep -q '^  NENTRIES: 2;' $@
	grep -q '^  STASH_SLICES: 1;' $@
	grep -q '^  GROUP_SIZE: 1;' $@
	grep -q '^  PORTS: 1;' $@
	grep -q '^  NREADS: 0;' $@
	grep -q '^  NCOMMITS: 1;' $@
	grep -q '^  COMPLETION_CHECK: true;' $@
	test $$(grep -c '^cover ' $@) -eq 2

$(MODEL_BUILD)/bss_tracker_pipeline_completion_ports.m: $(MODEL_DIR)/bss_tracker_pipeline.m
	@mkdir -p $(@D)
	sed $(COMPLETION) -e 's/^  NENTRIES: 3;/  NENTRIES: 1;/' -e 's/^  NWRITES: 3;/  NWRITES: 2;/' \
	    -e 's/^  GROUP_SIZE: 2;/  GROUP_SIZE: 1;/' \
	    -e '/^cover "old-epoch/d' -e '/^cover "both holding/d' $(TRACKER_THREE_COVERS) $< > $@
	grep -q '^  NENTRIES: 1;' $@
	grep -q '^  NWRITES: 2;' $@
	grep -q '^  PORTS: 2;' $@
	grep -q '^  NREADS: 1;' $@
	grep -q '^  COMPLETION_CHECK: true;' $@
	test $$(grep -c '^cover ' $@) -eq 2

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
	echo "$*: exit $$status after $$((end - start)) s, load $$(cut -d' ' -f1-3 /proc/loadavg)"; \
	if [ $$status -eq 124 ]; then echo "$*: over the $(MODEL_BUDGET) s budget"; exit 1; fi; \
	if [ $$status -ne 0 ]; then grep -m1 -A2 -E 'error trace|violated' $(MODEL_BUILD)/$*.log; grep 'not hit' $(MODEL_BUILD)/$*.log; exit 1; fi; \
	grep -q 'No error found' $(MODEL_BUILD)/$*.log || exit 1
	@touch $@

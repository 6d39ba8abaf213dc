# Protocol models, each checked exhaustively by rumur
BUILD ?= ../build/model
THREADS ?= 0
RUMUR_FLAGS = --deadlock-detection stuck --threads $(THREADS)
MODELS = bby_messages bby_pipeline bby_reassembly

# Variants that must fail: the message model with a guard that the path can
# reach, the pipeline without its per-stream lock or without the link bypass,
# and the reassembly table returning chains or sending a message ahead of its
# joins
VARIANTS = messages_guard1 pipeline_nolock pipeline_nobypass reassembly_nowait reassembly_nodescwait

.PHONY: all counterexamples clean
all: $(MODELS:%=$(BUILD)/%.pass)

counterexamples: $(VARIANTS:%=$(BUILD)/%.fail)

$(BUILD)/%.c: %.m | $(BUILD)
	rumur $(RUMUR_FLAGS) $< --output $@

$(BUILD)/%: $(BUILD)/%.c
	cc -O2 -mcx16 $< -o $@ -lpthread

$(BUILD)/%.pass: $(BUILD)/%
	timeout 300 $< > $(BUILD)/$*.log 2>&1 || { tail -n 40 $(BUILD)/$*.log; exit 1; }
	grep -a "states, " $(BUILD)/$*.log
	touch $@

$(BUILD)/messages_guard1.m: bby_messages.m | $(BUILD)
	sed 's/^  GUARD: 2;/  GUARD: 1;/' $< > $@

$(BUILD)/pipeline_nolock.m: bby_pipeline.m | $(BUILD)
	sed 's/^  LOCK: true;/  LOCK: false;/' $< > $@

$(BUILD)/pipeline_nobypass.m: bby_pipeline.m | $(BUILD)
	sed 's/^  BYPASS: true;/  BYPASS: false;/' $< > $@

$(BUILD)/reassembly_nowait.m: bby_reassembly.m | $(BUILD)
	sed 's/^  JOIN_WAIT: true;/  JOIN_WAIT: false;/' $< > $@

$(BUILD)/reassembly_nodescwait.m: bby_reassembly.m | $(BUILD)
	sed 's/^  DESC_WAIT: true;/  DESC_WAIT: false;/' $< > $@

$(BUILD)/%.c: $(BUILD)/%.m
	rumur $(RUMUR_FLAGS) $< --output $@

$(BUILD)/%.fail: $(BUILD)/%
	timeout 300 $< > $(BUILD)/$*.log 2>&1; test $$? -eq 1
	grep -a -q "error trace for" $(BUILD)/$*.log
	grep -a -A2 "error trace for" $(BUILD)/$*.log | tail -n 1
	touch $@

$(BUILD):
	mkdir -p $@

clean:
	rm -rf $(BUILD)

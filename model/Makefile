# Protocol models, each checked exhaustively by rumur
BUILD ?= ../build/model
THREADS ?= 0
RUMUR_FLAGS = --deadlock-detection stuck --threads $(THREADS)
MODELS = bby_messages bby_pipeline

# Variants that must fail: the message model with a guard that the path can
# reach, the pipeline without its per-stream lock or without the link bypass
VARIANTS = messages_guard1 pipeline_nolock pipeline_nobypass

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

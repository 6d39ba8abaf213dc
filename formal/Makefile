# Formal proofs and the simulation runs of their harnesses

ROOT := $(abspath ..)
BUILD ?= $(ROOT)/build/formal
PYTHON ?= python3
SEED ?= 1

PROOFS := cellmgr_free cdc_fifo reorder csr_counter ecc
TASKS := prove cover
RUNS := $(foreach proof,$(PROOFS),$(foreach task,$(TASKS),$(proof)_$(task)))
RUNS += ecc_linear

.PHONY: formal sim clean $(RUNS)

# Every task must end in PASS, so an undecided proof or an unreached cover fails
formal: $(RUNS)
	@for run in $(RUNS); do \
	  printf '%-20s %-6s %s s\n' $$run "$$(cat $(BUILD)/$$run/status | cut -d' ' -f1)" \
	    "$$(sed -n 's/.*Elapsed clock time.*(\([0-9]*\)).*/\1/p' $(BUILD)/$$run/logfile.txt)"; \
	done

$(RUNS):
	@mkdir -p $(BUILD)
	@cd $(patsubst %_$(lastword $(subst _, ,$@)),%,$@) && \
	sby -f -d $(BUILD)/$@ $(patsubst %_$(lastword $(subst _, ,$@)),%,$@).sby \
	  $(lastword $(subst _, ,$@)) > $(BUILD)/$@.log 2>&1; \
	status=$$?; \
	if [ $$status -ne 0 ]; then echo "FAIL $@ (exit $$status), see $(BUILD)/$@.log"; exit 1; fi; \
	grep -q '^PASS' $(BUILD)/$@/status || { echo "FAIL $@, see $(BUILD)/$@.log"; exit 1; }

# Random stimulus through each harness with the concurrent assertions on
sim:
	cd $(ROOT) && $(PYTHON) dv/run_test.py --top bby_cellmgr_free_formal \
	  --filelist formal/sim/cellmgr_free.f --module test_cellmgr_free_formal \
	  --pythonpath formal/sim --build $(BUILD)/sim/cellmgr_free --seed $(SEED)
	cd $(ROOT) && $(PYTHON) dv/run_test.py --top bby_cdc_fifo_formal \
	  --filelist formal/sim/cdc_fifo.f --module test_cdc_fifo_formal \
	  --pythonpath formal/sim --build $(BUILD)/sim/cdc_fifo --seed $(SEED)
	cd $(ROOT) && $(PYTHON) dv/run_test.py --top bby_reorder_formal \
	  --filelist formal/sim/reorder.f --module test_reorder_formal \
	  --pythonpath formal/sim --build $(BUILD)/sim/reorder --seed $(SEED)
	cd $(ROOT) && $(PYTHON) dv/run_test.py --top bby_csr_counters_formal \
	  --filelist formal/sim/csr_counter.f --module test_csr_counter_formal \
	  --pythonpath formal/sim --build $(BUILD)/sim/csr_counter --seed $(SEED)
	cd $(ROOT) && $(PYTHON) dv/run_test.py --top bby_ecc_formal \
	  --filelist formal/sim/ecc.f --module test_ecc_formal \
	  --pythonpath formal/sim --build $(BUILD)/sim/ecc --seed $(SEED)

clean:
	rm -rf $(BUILD)

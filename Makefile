# Banbury-JB build and test entry points

ROOT := $(abspath .)
BUILD ?= $(ROOT)/build
PYTHON ?= python3
JOBS ?= $(shell nproc)
SEED ?= 1

RTL_F := rtl/bby_top.f
SIM_MACROS_F := rtl/sim_macros.f
TOP := bby_top

.PHONY: all ci lint lint-verilator lint-slang test test-unit test-top test-model elab model synth pnr coverage formal formal-sim mutants perf clean

all: ci

ci: lint test elab coverage formal mutants

# Within ci the unit runs of the test stage stand for the mutants' unchanged runs
ci: MUTANT_BASELINE = $(BUILD)/test

# Lint: Verilator and slang on the shipped file list
lint: lint-verilator lint-slang

lint-verilator:
	verilator --lint-only -Wall --top-module $(TOP) lint/verilator.vlt -F $(SIM_MACROS_F) -F $(RTL_F)

lint-slang:
	slang --top $(TOP) -F $(SIM_MACROS_F) -F $(RTL_F)

# Unit, top-level and model tests; known failures are listed in doc/known_issues.rst
test:
	$(PYTHON) dv/run_all.py --build $(BUILD)/test --jobs $(JOBS) --seed $(SEED)

test-unit:
	$(PYTHON) dv/run_all.py --build $(BUILD)/test --jobs $(JOBS) --seed $(SEED) --only unit

test-top:
	$(PYTHON) dv/run_all.py --build $(BUILD)/test --jobs $(JOBS) --seed $(SEED) --only top

test-model:
	$(PYTHON) dv/run_all.py --build $(BUILD)/test --jobs $(JOBS) --seed $(SEED) --only pytest

# Line and branch coverage of the RTL under Verilator, from every unit and top-level run
coverage:
	$(PYTHON) dv/coverage/run_coverage.py --build $(BUILD)/coverage --jobs $(JOBS)

# Formal proofs at small sizes, JOBS tasks at a time, and their concurrent versions in simulation
formal:
	$(MAKE) -C formal formal -j $(JOBS) BUILD=$(BUILD)/formal

formal-sim:
	$(MAKE) -C formal sim BUILD=$(BUILD)/formal

# One-line deliberate faults on copies of the RTL, each against its unit test
MUTANT_UNITS ?=
mutants:
	$(PYTHON) dv/mutants/run.py --build $(BUILD)/mutants --jobs $(JOBS) $(if $(MUTANT_UNITS),--units $(MUTANT_UNITS)) \
	  $(if $(MUTANT_BASELINE),--baseline-from $(MUTANT_BASELINE))

# Performance point alone: both ports at line rate, eight uncompressed streams. make test runs it too.
perf:
	$(PYTHON) dv/run_all.py --build $(BUILD)/perf --jobs 1 --seed $(SEED) --only perf
	@grep -h "receive window\|jitter span\|queueing delay\|discarded at playout\|peak buffer occupancy\|beats per packet cycle" $(BUILD)/perf/perf-0/sim.log

# Protocol models, outside CI
model:
	$(MAKE) -C model BUILD=$(BUILD)/model

clean:
	rm -rf $(BUILD)

# Elaboration, synthesis and layout steps of the tool flow
include tools/flow.mk

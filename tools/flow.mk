# Tool flow targets: elaboration check, synthesis and layout
# Included by the top Makefile; every command of the proprietary tools stays in this folder.

TOOLS_DIR := $(ROOT)/tools
FLOW_BUILD := $(BUILD)/flow

.PHONY: elab synth

# Elaboration of the whole design: no unintended latch, loop, undriven or multiply driven net
elab:
	bash $(TOOLS_DIR)/elab.sh $(FLOW_BUILD)/elab $(RTL_F) $(SIM_MACROS_F) $(TOP)

# One unit alone, for an area and timing figure (its radio or packet clock by name)
UNIT ?= bby_src
UNIT_PERIOD ?= $(if $(filter bby_src bby_align bby_timebase,$(UNIT)),2.0345052,1.6666667)
.PHONY: synth-unit
synth-unit:
	bash $(TOOLS_DIR)/synth_unit.sh $(UNIT) dv/unit/$(UNIT)/files.f $(FLOW_BUILD)/synth_unit/$(UNIT) $(UNIT_PERIOD)

# Units whose equivalence is proved one submodule at a time, as a whole
# check of either does not finish; synthesis and layout keep their submodules
SPLIT_UNITS ?= bby_src bby_csr

# Full-size synthesis with timing at the slow corner
SYNTH_OPTIONS ?=
synth:
	SYNTH_OPTIONS="$(SYNTH_OPTIONS)" bash $(TOOLS_DIR)/synth.sh $(FLOW_BUILD)/synth $(RTL_F) $(TOP) $(SPLIT_UNITS)

# Layout unit by unit from the full-size netlist, two at a time, longest first
PNR_UNITS ?= bby_src bby_csr bby_align bby_cdc bby_unpack bby_cellmgr bby_reassembly bby_rx_parse \
  bby_playout bby_reorder bby_window bby_timebase
PNR_NETLIST := $(FLOW_BUILD)/synth/$(TOP).v
PNR_SOURCES := $(addprefix $(dir $(RTL_F)),$(filter-out +%,$(shell sed -e 's/\#.*//' $(RTL_F)))) \
  $(wildcard $(dir $(RTL_F))*.svh)

# Budgets in seconds: one layout, one equivalence job, all jobs of one unit
# and the gate-level test
PNR_JOBS ?= 2
PNR_THREADS ?= $(shell nproc)
PNR_BUDGET_S ?= 3600
EQ_BUDGET_S ?= 1800
EQ_UNIT_BUDGET_S ?= 5400
EQ_THREADS ?= 4
# The gate-level budget is 1.5 times the slowest passing run of release 1.2 (97 minutes with two threads
# beside CI), so a loaded machine does not fail it on time
GATE_TEST_BUDGET_S ?= 9000
GATE_TEST_THREADS ?= 2
# PNR_REUSE=1 keeps a unit's finished layout where its netlist and the layout's
# settings and scripts are unchanged
PNR_REUSE ?= 0
PNR_ENV := SPLIT_UNITS="$(SPLIT_UNITS)" PNR_JOBS=$(PNR_JOBS) PNR_THREADS=$(PNR_THREADS) PNR_BUDGET_S=$(PNR_BUDGET_S) PNR_REUSE=$(PNR_REUSE) \
  EQ_BUDGET_S=$(EQ_BUDGET_S) EQ_UNIT_BUDGET_S=$(EQ_UNIT_BUDGET_S) EQ_THREADS=$(EQ_THREADS)

.PHONY: pnr $(addprefix pnr-,$(PNR_UNITS))

$(PNR_NETLIST): $(RTL_F) $(PNR_SOURCES) syn/bby_top.sdc $(TOOLS_DIR)/synth.sh
	SYNTH_OPTIONS="$(SYNTH_OPTIONS)" bash $(TOOLS_DIR)/synth.sh $(FLOW_BUILD)/synth $(RTL_F) $(TOP) $(SPLIT_UNITS)

pnr: $(PNR_NETLIST)
	$(PNR_ENV) bash $(TOOLS_DIR)/pnr_units.sh $(FLOW_BUILD)/pnr $(RTL_F) $(PNR_NETLIST) $(PNR_UNITS)

# One unit: layout, then equivalence of the routed netlist with the unit's RTL
$(addprefix pnr-,$(PNR_UNITS)): pnr-%: $(PNR_NETLIST)
	$(PNR_ENV) bash $(TOOLS_DIR)/pnr_units.sh $(FLOW_BUILD)/pnr $(RTL_F) $(PNR_NETLIST) $*

# The synthesized netlist from unknown flops: every control output known once out of reset
.PHONY: reset-check
reset-check: $(PNR_NETLIST)
	bash $(TOOLS_DIR)/reset_check.sh $(FLOW_BUILD)/reset_check $(PNR_NETLIST) $(SIM_MACROS_F) $(TOP)

# One top-level test on the synthesized netlist, outside CI. The test takes
# its frame period in radio cycles from BBY_FRAME_PERIOD, and 13,440 cycles
# did not finish at gate level within 55 minutes. It keeps its three frames,
# because with two the counters would have no quiet time to be read in.
GATE_TEST_ARGS ?= --top $(TOP) --module test_top --pythonpath dv/top --pythonpath dv/tb --testcase test_bring_up
GATE_FRAME_PERIOD ?= 1344
.PHONY: gate-test
gate-test: $(PNR_NETLIST)
	GATE_TEST_BUDGET_S=$(GATE_TEST_BUDGET_S) GATE_TEST_THREADS=$(GATE_TEST_THREADS) BBY_FRAME_PERIOD=$(GATE_FRAME_PERIOD) \
	  bash $(TOOLS_DIR)/gate_test.sh $(FLOW_BUILD)/gate_test $(PNR_NETLIST) $(SIM_MACROS_F) $(GATE_TEST_ARGS)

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
UNIT_PERIOD ?= $(if $(filter bby_src bby_align bby_timebase,$(UNIT)),2.035,1.667)
.PHONY: synth-unit
synth-unit:
	bash $(TOOLS_DIR)/synth_unit.sh $(UNIT) dv/unit/$(UNIT)/files.f $(FLOW_BUILD)/synth_unit/$(UNIT) $(UNIT_PERIOD)

# Full-size synthesis with timing at the slow corner
synth:
	bash $(TOOLS_DIR)/synth.sh $(FLOW_BUILD)/synth $(RTL_F) $(TOP)

# Layout unit by unit from the full-size netlist, smallest first
PNR_UNITS ?= bby_timebase bby_window bby_reorder bby_playout bby_rx_parse bby_cellmgr \
  bby_unpack bby_csr bby_cdc bby_align bby_src
PNR_NETLIST := $(FLOW_BUILD)/synth/$(TOP).v
PNR_SOURCES := $(addprefix $(dir $(RTL_F)),$(shell sed -e 's/\#.*//' $(RTL_F)))

.PHONY: pnr $(addprefix pnr-,$(PNR_UNITS))

$(PNR_NETLIST): $(RTL_F) $(PNR_SOURCES) syn/bby_top.sdc $(TOOLS_DIR)/synth.sh
	bash $(TOOLS_DIR)/synth.sh $(FLOW_BUILD)/synth $(RTL_F) $(TOP)

pnr: $(PNR_NETLIST)
	bash $(TOOLS_DIR)/pnr_units.sh $(FLOW_BUILD)/pnr $(RTL_F) $(PNR_NETLIST) $(PNR_UNITS)

# One unit: layout, then equivalence of the routed netlist with the unit's RTL
$(addprefix pnr-,$(PNR_UNITS)): pnr-%: $(PNR_NETLIST)
	bash $(TOOLS_DIR)/pnr.sh $(FLOW_BUILD)/pnr $(PNR_NETLIST) $*
	bash $(TOOLS_DIR)/eqcheck.sh $(FLOW_BUILD)/pnr/eqcheck $(RTL_F) $* \
	  $(FLOW_BUILD)/pnr/$*/results/asap7/$*/base/6_final.v

# The synthesized netlist from unknown flops: every control output known once out of reset
.PHONY: reset-check
reset-check: $(PNR_NETLIST)
	bash $(TOOLS_DIR)/reset_check.sh $(FLOW_BUILD)/reset_check $(PNR_NETLIST) $(SIM_MACROS_F) $(TOP)

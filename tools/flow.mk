# Tool flow targets: elaboration check, synthesis and layout
# Included by the top Makefile; every command of the proprietary tools stays in this folder.

TOOLS_DIR := $(ROOT)/tools
FLOW_BUILD := $(BUILD)/flow

.PHONY: elab synth

# Elaboration of the whole design: no unintended latch, loop, undriven or multiply driven net
elab:
	bash $(TOOLS_DIR)/elab.sh $(FLOW_BUILD)/elab $(RTL_F) $(SIM_MACROS_F) $(TOP)

# Full-size synthesis with timing at the slow corner
synth:
	bash $(TOOLS_DIR)/synth.sh $(FLOW_BUILD)/synth $(RTL_F) $(TOP)

# Team tool commands

# Simulation
SIM_CMD = poppy sim --cache $(BUILD)/sim-cache
SIM_RANDOM_START = --two-state=random:$(1) --two-state-module $(2)
SIM_NO_ASSERT = --no-assert

# Elaboration checks
ELAB_CMD = gatesyn lint --rules chip --no-latches

# Synthesis
SYNTH_CMD = gatesyn

# Check that the team tools are installed
.PHONY: tool-check
tool-check:
	@for tool in poppy gatesyn; do \
	  command -v $$tool >/dev/null || { echo "tools: FAIL, $$tool is missing"; exit 1; }; \
	done
	@echo "tools: simulator and synthesis found"

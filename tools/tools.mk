# Team tool commands

# Simulation
SIM_CMD = poppy sim --cache $(BUILD)/sim-cache
SIM_RANDOM_START = --two-state=random:$(1) --two-state-module $(2)
SIM_NO_ASSERT = --no-assert

# Elaboration checks
ELAB_CMD = gatesyn lint --rules chip --no-latches

# Synthesis
# $(call SYNTH_RUN,top,file list,constraints,output folder) writes the netlist
# there, with the reports in synth.rpt and the messages in synth.log.
SYNTH_CMD = gatesyn
SYNTH_THREADS ?= 2
SYNTH_RUN = $(SYNTH_CMD) tools/synth.tcl $(1) $(2) $(3) $(4) $(SYNTH_THREADS) >$(4)/synth.rpt 2>$(4)/synth.log
SYNTH_REPORT = python3 tools/synth_report.py

# Check that the team tools are installed
.PHONY: tool-check
tool-check:
	@for tool in poppy gatesyn; do \
	  command -v $$tool >/dev/null || { echo "tools: FAIL, $$tool is missing"; exit 1; }; \
	done
	@echo "tools: simulator and synthesis found"

# Team tool commands

# Simulation
SIM_CMD = poppy sim --cache $(BUILD)/sim-cache
SIM_RANDOM_START = --two-state=random:$(1) --two-state-module $(2)
SIM_NO_ASSERT = --no-assert
# $(call SIM_DPI_LOAD,library) loads C code that SIM_DPI_BUILD has built once
# for every run of a testbench, because the simulator would otherwise compile
# the C sources again for each run. The flags are those of its own build of C
# sources, and svdpi.h is the standard one that Verilator ships.
SIM_DPI_BUILD = cc -w -O1 -shared -fPIC -I$(shell verilator --getenv VERILATOR_ROOT)/include/vltstd
SIM_DPI_LOAD = -sv_lib $(1)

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

# Place and route
# $(call PNR_RUN,build,netlist,work folder) takes a synthesized build through
# the OpenROAD flow scripts to GDS, with the router in place of openroad.
# The synthesized netlist and the layout SDC are put where the flow's own
# synthesis would leave them, and -o keeps make from running that step.
PNR_EXE = /usr/local/bin/laypnr
# The macro placer keeps the halo of MACRO_PLACE_HALO on every side of a
# macro with -use_full_halo. By default it gives the full halo only to the
# pin side, and the register files of the peak unit were then placed with
# their pin edges 2 um from the next macro, which the router could not clear.
PNR_MACRO_ARGS = -halo_width $$(word 1,$$(MACRO_PLACE_HALO)) \
  -halo_height $$(word 2,$$(MACRO_PLACE_HALO)) -use_full_halo -target_util $$(PLACE_DENSITY)
# The hook keeps the ports of the kept modules under OPENROAD_HIERARCHICAL.
PNR_KEEP_MODULES_TCL = $(abspath tools/pnr_keep_modules.tcl)
PNR_CORES ?= 4
PNR_CONFIG = $(abspath syn/ill_ste_pnr.mk)
PNR_RESULTS = $(abspath $(3))/results/asap7/ill_ste_$(1)/base
PNR_RUN = mkdir -p $(PNR_RESULTS) && \
  cp $(2) $(PNR_RESULTS)/1_2_yosys.v && \
  cp syn/ill_ste_pnr.sdc $(PNR_RESULTS)/1_2_yosys.sdc && \
  $(MAKE) -f $(FLOW_HOME)/Makefile \
    DESIGN_CONFIG=$(PNR_CONFIG) WORK_HOME=$(abspath $(3)) \
    ILL_BUILD=$(1) ILL_NETLIST=$(abspath $(2)) \
    OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(PNR_CORES) RTLMP_ARGS='$(PNR_MACRO_ARGS)' \
    PRE_SYNTH_TCL=$(PNR_KEEP_MODULES_TCL) \
    -o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc \
    finish >$(abspath $(3))/flow.log 2>&1 || \
  { tail -20 $(abspath $(3))/flow.log; exit 1; }

# Gate-level simulation
# Netlists run from unknown values with the kit's cell models and no timing.
# The kit's empty.v gives the tap, fill and decap cells as modules without
# ports, so a routed netlist that still holds them runs as it is written.
GATE_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELLS = $(addprefix -v ,$(wildcard $(GATE_CELL_DIR)/*RVT*.v) $(GATE_CELL_DIR)/empty.v)
GATE_SIM = $(SIM_CMD) -nospecify $(GATE_CELLS) -f dv/gate/gate.f

# Equivalence
EQUIV_THREADS ?= 4
# $(call EQUIV_UNITS_RUN,top,file list,netlist,synthesis stages,work folder)
# proves each unit of a synthesized or routed netlist with the other units as
# black boxes, and each part of a unit alone with the parts inside it as black
# boxes, and prints a table of the jobs in the work folder's results.tsv.
EQUIV_UNITS_RUN = python3 tools/equiv_units.py $(1) $(2) $(3) $(4) $(5) $(EQUIV_THREADS)
# Deliberate faults of tools/equiv_faults.tsv, each applied to a copy of a
# synthesized netlist and proved by its own job, which must end unequal
EQUIV_FAULTS_RUN = python3 tools/equiv_faults.py tools/equiv_faults.tsv $(BUILD) $(BUILD)/equiv-faults $(EQUIV_THREADS)

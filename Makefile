# Build, lint, test and elaboration of the speckle-tracking engine

BUILD ?= build
JOBS ?= $(shell nproc)
BUILDS = rf bmode
MACROS = $(wildcard dv/macros/*.v)

include tools/tools.mk

CFLAGS_MODEL = -O2 -std=c11 -Wall -Wextra

# Python for the test runner and its cross-checks, which need numpy and scipy: the
# virtual environment that .ci/run makes under the build folder, where there is one
PYTHON ?= $(if $(wildcard $(BUILD)/venv/bin/python),$(BUILD)/venv/bin/python,python3)
MODEL_SRC = $(filter-out dv/model/model_check.c,$(wildcard dv/model/*.c))

.PHONY: all lint test elab synth mutants clean

all: lint test elab

# Lint every shipped build and the beamformer
lint: $(addprefix lint-,$(BUILDS)) lint-pwb

lint-%:
	@echo "lint: ill_ste_$* with Verilator -Wall"
	verilator --lint-only -Wall -Irtl -f rtl/ill_ste_$*.f $(MACROS) --top-module ill_ste_$*
	@echo "lint: ill_ste_$* with slang"
	slang -q -Irtl -f rtl/ill_ste_$*.f $(MACROS) --top ill_ste_$*

.PHONY: lint-pwb elab-pwb

lint-pwb:
	@echo "lint: ill_pwb_top with Verilator -Wall"
	verilator --lint-only -Wall -Irtl -f rtl/ill_pwb.f $(MACROS) --top-module ill_pwb_top
	@echo "lint: ill_pwb_top with slang"
	slang -q -Irtl -f rtl/ill_pwb.f $(MACROS) --top ill_pwb_top

# Unit, top-level and target tests
test: $(BUILD)/model_check $(BUILD)/pwb_model_check
	$(PYTHON) scripts/run_tests.py --build $(BUILD) --jobs $(JOBS) \
	  --sim "$(SIM_CMD)" --random-start "$(call SIM_RANDOM_START,SEED,DUT)" \
	  --dpi-build "$(SIM_DPI_BUILD)" --dpi-load "$(call SIM_DPI_LOAD,LIB)" \
	  --model "$(MODEL_SRC)" --model-check $(BUILD)/model_check --pwb-model-check $(BUILD)/pwb_model_check

$(BUILD)/model_check: $(wildcard dv/model/*.c dv/model/*.h)
	@mkdir -p $(BUILD)
	cc $(CFLAGS_MODEL) -o $@ $(filter-out dv/model/ill_ste_dpi.c,$(wildcard dv/model/*.c)) -lm

$(BUILD)/pwb_model_check: $(wildcard dv/pwb/model/*.c dv/pwb/model/*.h)
	@mkdir -p $(BUILD)
	cc $(CFLAGS_MODEL) -o $@ dv/pwb/model/pwb_model_check.c dv/pwb/model/ill_pwb_model.c dv/pwb/model/ill_pwb_chan.c -lm

# Elaboration checks: no latch, loop, undriven or multiply driven net
elab: $(addprefix elab-,$(BUILDS)) elab-pwb

elab-%:
	@echo "elab: ill_ste_$*"
	$(ELAB_CMD) -Irtl $(addprefix --ours ,$(MACROS)) --top ill_ste_$* -f rtl/ill_ste_$*.f

elab-pwb:
	@echo "elab: ill_pwb_top"
	$(ELAB_CMD) -Irtl $(addprefix --ours ,$(MACROS)) --top ill_pwb_top -f rtl/ill_pwb.f

# Synthesis of every shipped build and the beamformer at the slow corner
.PHONY: synth-pwb

synth: $(addprefix synth-,$(BUILDS)) synth-pwb
	$(SYNTH_REPORT) $(addprefix $(BUILD)/synth/,$(BUILDS) pwb)

synth-%:
	@mkdir -p $(BUILD)/synth/$*
	@echo "synth: ill_ste_$*, messages in $(BUILD)/synth/$*/synth.log"
	$(call SYNTH_RUN,ill_ste_$*,rtl/ill_ste_$*.f,syn/ill_ste.sdc,$(BUILD)/synth/$*)

synth-pwb:
	@mkdir -p $(BUILD)/synth/pwb
	@echo "synth: ill_pwb_top, messages in $(BUILD)/synth/pwb/synth.log"
	$(call SYNTH_RUN,ill_pwb_top,rtl/ill_pwb.f,syn/ill_pwb.sdc,$(BUILD)/synth/pwb)

# Line and branch coverage of the RTL under Verilator, from every test of the lists and the unit
# testbenches, with the cover points. The engine and the beamformer share the jobs and are judged apart.
COV_JOBS ?= $(JOBS)

.PHONY: coverage formal

coverage:
	python3 scripts/coverage_report.py --build $(BUILD)/cov --jobs $(COV_JOBS) \
	  --model "$(MODEL_SRC)" --log $(BUILD)/cov/report.txt

# Formal proofs of both blocks, and the exhaustive run of the beamformer's receive path
FORMAL_JOBS ?= 4

formal:
	@status=0; \
	python3 dv/formal/run_formal.py --build $(BUILD)/formal --jobs $(FORMAL_JOBS) || status=1; \
	$(MAKE) --no-print-directory formal-rx || status=1; \
	exit $$status

# Exhaustive run of the beamformer's receive generator and its square root
# over every legal row and offset
RX_SOURCE = dv/pwb/formal/rx_exhaustive
RX_BUILD = $(BUILD)/formal/rx_exhaustive
RX_TIME_LIMIT = 900

.PHONY: formal-rx

formal-rx:
	@mkdir -p $(RX_BUILD)
	@echo "formal: building the receive path harness, messages in $(RX_BUILD)/build.log"
	@verilator --cc --exe --build -j 1 -Irtl --top-module rx_probe --Mdir $(RX_BUILD) -o rx_exhaustive \
	  -CFLAGS -O2 -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O2 OPT_GLOBAL=-O2" \
	  $(RX_SOURCE)/rx_probe.sv $(RX_SOURCE)/rx_gen_probe.sv rtl/ill_pwb_delay_steps.v rtl/ill_pwb_delay_gen.v \
	  rtl/ill_pwb_isqrt.v $(RX_SOURCE)/rx_main.cpp >$(RX_BUILD)/build.log 2>&1 || \
	  { tail -20 $(RX_BUILD)/build.log; echo "formal: FAIL, the receive path harness does not build"; exit 1; }
	@timeout $(RX_TIME_LIMIT) $(RX_BUILD)/rx_exhaustive || \
	  { echo "formal: FAIL, receive path (exit $$?, $(RX_TIME_LIMIT) s limit)"; exit 1; }

# Beamformer units whose rows of dv/pwb/mutants.tsv run
PWB_MUTANT_UNITS = regs,seq,dma,chbuf,delay,taps,compound

# Deliberate one-line faults against their tests, or their equivalence proofs
mutants:
	python3 scripts/mutants.py run --build $(BUILD) --jobs $(JOBS) --sim "$(SIM_CMD)" --model "$(MODEL_SRC)" \
	  --pwb-units "$(PWB_MUTANT_UNITS)"

clean:
	rm -rf $(BUILD)

# Place and route of every shipped build, and its figures
# Each build is synthesized first, then laid out alone on PNR_CORES cores.
# A build that fails does not stop the next one, and the figures of both are
# printed before the target fails.
.PHONY: pnr

pnr:
	@start=$$(date +%s); status=0; \
	for build in $(BUILDS); do $(MAKE) pnr-$$build || status=1; done; \
	python3 scripts/pnr_report.py $(addprefix $(BUILD)/pnr/,$(BUILDS)) || status=1; \
	echo "pnr: finished in $$(( $$(date +%s) - start )) s"; \
	exit $$status

pnr-%: synth-%
	$(MAKE) layout-$*

layout-%:
	@mkdir -p $(BUILD)/pnr/$*
	@echo "pnr: ill_ste_$* from floorplan to GDS, messages in $(BUILD)/pnr/$*/flow.log"
	@start=$$(date +%s); \
	$(call PNR_RUN,$*,$(BUILD)/synth/$*/ill_ste_$*.v,$(BUILD)/pnr/$*); \
	echo "pnr: ill_ste_$* laid out in $$(( $$(date +%s) - start )) s"

# Sign-off checks after make pnr
# Each synthesized and each routed netlist is proved equal to its RTL unit by
# unit and part by part, and runs the smoke test from unknown values with its
# control outputs checked from reset on. Every check runs, the tables of the
# proofs are printed at the end, and a missing table or a job that is not
# equal fails the target.
.PHONY: signoff equiv-faults

SIGNOFF_CHECKS = $(addprefix equiv-units-,$(BUILDS)) $(addprefix equiv-,$(BUILDS)) \
  $(addprefix gate-synth-,$(BUILDS)) $(addprefix gate-,$(BUILDS))

signoff:
	@status=0; \
	for check in $(SIGNOFF_CHECKS); do $(MAKE) --no-print-directory $$check || status=1; done; \
	for table in $(addsuffix /results.tsv,$(addprefix $(BUILD)/equiv_units/,$(BUILDS)) $(addprefix $(BUILD)/equiv/,$(BUILDS))); do \
	  echo "signoff: $$table"; \
	  if [ -f $$table ]; then column -t -s "$$(printf '\t')" $$table; else echo "signoff: FAIL, no table"; status=1; continue; fi; \
	  awk -F '\t' 'NR == 1 { for (i = 1; i <= NF; i++) if ($$i == "verdict") column = i; next } \
	    $$column != "equal" { failed++ } END { exit !(column && NR > 1 && !failed) }' $$table || \
	    { echo "signoff: FAIL, a job of $$table is not equal, or the table holds no job"; status=1; }; \
	done; \
	if [ $$status -ne 0 ]; then echo "signoff: FAIL"; else echo "signoff: PASS"; fi; \
	exit $$status

# Each unit of a synthesized netlist with the other units as black boxes,
# and each part of a unit alone
equiv-units-%:
	$(call EQUIV_UNITS_RUN,ill_ste_$*,rtl/ill_ste_$*.f,$(BUILD)/synth/$*/ill_ste_$*.v,$(BUILD)/synth/$*/stages,$(BUILD)/equiv_units/$*)

# The same for the routed netlist, whose units and parts hold their clock
# tree, buffers and hold repair
equiv-%:
	$(call EQUIV_UNITS_RUN,ill_ste_$*,rtl/ill_ste_$*.f,$(BUILD)/pnr/$*/results/asap7/ill_ste_$*/base/6_final.v,$(BUILD)/synth/$*/stages,$(BUILD)/equiv/$*)

# Deliberate faults in copies of the synthesized netlists
# Each is a test bug, never a part of the design, and its job must find it
# unequal.
equiv-faults:
	$(EQUIV_FAULTS_RUN)

# Gate-level smoke test from unknown values
# gate-<build> runs the routed netlist of make pnr, the one that is taped out,
# and gate-synth-<build> the synthesized netlist of make synth. Each runs the
# smoke test with the cell models and no timing, and checks that the control
# outputs are known on every cycle after reset.
GATE_ROUTED = $(BUILD)/pnr/$(1)/results/asap7/ill_ste_$(1)/base/6_final.v
GATE_SYNTH = $(BUILD)/synth/$(1)/ill_ste_$(1).v

gate-%:
	$(call GATE_CHECK,$*,routed,$(call GATE_ROUTED,$*),$(BUILD)/gate/$*.log,pnr)

gate-synth-%:
	$(call GATE_CHECK,$*,synthesized,$(call GATE_SYNTH,$*),$(BUILD)/gate/synth-$*.log,synth)

# $(call GATE_CHECK,build,kind of netlist,netlist,log,target that writes the netlist)
define GATE_CHECK
@mkdir -p $(BUILD)/gate
@echo "gate: smoke test of the $(2) ill_ste_$(1), log in $(4)"
@test -f $(3) || { echo "gate: FAIL, no $(2) netlist $(3), run make $(5) first"; exit 1; }
start=$$(date +%s); \
$(GATE_SIM) $(3) $(MODEL_SRC) --top tb --seed 1 +SEED=1 \
  $(if $(filter bmode,$(1)),-DILL_TB_BMODE) +TEST=smoke >$(4) 2>&1 || \
  { tail -20 $(4); echo "gate: FAIL, $(2) ill_ste_$(1)"; exit 1; }; \
echo "gate: $(2) ill_ste_$(1) ran in $$(( $$(date +%s) - start )) s"
@grep "^gate: \|^smoke: seed\|smoke: JOB_CYCLES" $(4)
@grep -q "^smoke: seed .*, PASS" $(4) || \
  { echo "gate: FAIL, $(2) ill_ste_$(1) did not pass the smoke test"; exit 1; }
@grep -q "^gate: control outputs known on all" $(4) || \
  { echo "gate: FAIL, $(2) ill_ste_$(1) printed no verdict on its control outputs"; exit 1; }
@echo "gate: PASS, $(2) ill_ste_$(1)"
endef

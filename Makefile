# Build, lint, test and elaboration of the speckle-tracking engine

BUILD ?= build
JOBS ?= $(shell nproc)
BUILDS = rf bmode
MACROS = $(wildcard dv/macros/*.v)

include tools/tools.mk

CFLAGS_MODEL = -O2 -std=c11 -Wall -Wextra
MODEL_SRC = $(filter-out dv/model/model_check.c,$(wildcard dv/model/*.c))

.PHONY: all lint test elab synth mutants clean

all: lint test elab

# Lint every shipped build
lint: $(addprefix lint-,$(BUILDS))

lint-%:
	@echo "lint: ill_ste_$* with Verilator -Wall"
	verilator --lint-only -Wall -Irtl -f rtl/ill_ste_$*.f $(MACROS) --top-module ill_ste_$*
	@echo "lint: ill_ste_$* with slang"
	slang -q -Irtl -f rtl/ill_ste_$*.f $(MACROS) --top ill_ste_$*

# Unit, top-level and target tests
test: $(BUILD)/model_check
	python3 scripts/run_tests.py --build $(BUILD) --jobs $(JOBS) \
	  --sim "$(SIM_CMD)" --random-start "$(call SIM_RANDOM_START,SEED,ill_ste_top)" \
	  --model "$(MODEL_SRC)" --model-check $(BUILD)/model_check

$(BUILD)/model_check: $(wildcard dv/model/*.c dv/model/*.h)
	@mkdir -p $(BUILD)
	cc $(CFLAGS_MODEL) -o $@ $(filter-out dv/model/ill_ste_dpi.c,$(wildcard dv/model/*.c)) -lm

# Elaboration checks: no latch, loop, undriven or multiply driven net
elab: $(addprefix elab-,$(BUILDS))

elab-%:
	@echo "elab: ill_ste_$*"
	$(ELAB_CMD) -Irtl $(addprefix --ours ,$(MACROS)) --top ill_ste_$* -f rtl/ill_ste_$*.f

# Synthesis of every shipped build at the slow corner
synth: $(addprefix synth-,$(BUILDS))
	$(SYNTH_REPORT) $(addprefix $(BUILD)/synth/,$(BUILDS))

synth-%:
	@mkdir -p $(BUILD)/synth/$*
	@echo "synth: ill_ste_$*, messages in $(BUILD)/synth/$*/synth.log"
	$(call SYNTH_RUN,ill_ste_$*,rtl/ill_ste_$*.f,syn/ill_ste.sdc,$(BUILD)/synth/$*)

# Line and branch coverage of the RTL under Verilator, from every test of the list and the unit testbenches
COV_JOBS ?= 6

.PHONY: coverage formal

coverage:
	python3 scripts/coverage_report.py --build $(BUILD)/cov --jobs $(COV_JOBS) \
	  --model "$(MODEL_SRC)" --exclusions dv/coverage_exclusions.txt

# Formal proofs of the FIFO, the job queue and the DMA read requests
FORMAL_JOBS ?= 4

formal:
	python3 dv/formal/run_formal.py --build $(BUILD)/formal --jobs $(FORMAL_JOBS)

# Deliberate one-line faults against their tests
mutants:
	python3 scripts/mutants.py run --build $(BUILD) --jobs $(JOBS) --sim "$(SIM_CMD)" --model "$(MODEL_SRC)"

clean:
	rm -rf $(BUILD)

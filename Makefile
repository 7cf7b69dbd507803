# =============================================================================
# Makefile : lint, elaboration, tests, models and synthesis
# =============================================================================

SHELL   := /bin/bash
BUILD   ?= build
RTL_F   := rtl/wtt.f
SVA_F   := rtl/wtt_sva.f
VLT     := rtl/wtt_lint.vlt
TOP     := wtt_core

# Shipped builds: name and parameter overrides
BUILD_NAMES := default no_port1 no_pps no_events minimal short_ratio
PARAMS_default     :=
PARAMS_no_port1    := Port1En=0
PARAMS_no_pps      := PpsEn=0
PARAMS_no_events   := EventsEn=0
PARAMS_minimal     := Port1En=0 PpsEn=0 EventsEn=0
PARAMS_short_ratio := DdmtdLog2N=10

RTL_FILES := $(shell cat $(RTL_F))
vparams = $(addprefix -G,$(PARAMS_$(1)))
sparams = $(addprefix -G ,$(PARAMS_$(1)))

.PHONY: all lint elab test unit formal coverage mutants regress model synth pnr pnr-signoff clean

all: lint elab test

# -----------------------------------------------------------------------------
# Lint: Verilator -Wall and slang on every shipped build
# -----------------------------------------------------------------------------

lint: $(addprefix lint-,$(BUILD_NAMES))
	@echo "lint passed: $(BUILD_NAMES)"

lint-%:
	verilator --lint-only -Wall --top-module $(TOP) $(VLT) -f $(RTL_F) $(call vparams,$*)
	slang --quiet --top $(TOP) $(call sparams,$*) $(RTL_FILES)

# -----------------------------------------------------------------------------
# Elaboration: no latch, combinational loop, undriven, multiply driven or
# x-driven net
# -----------------------------------------------------------------------------

elab: $(addprefix elab-,$(BUILD_NAMES))
	@echo "elab passed: $(BUILD_NAMES)"

elab-%:
	@mkdir -p $(BUILD)/elab
	TMPDIR=/tmp yosys -q -l $(BUILD)/elab/$*.log -p "read_slang --top $(TOP) $(call sparams,$*) $(RTL_FILES); \
	  hierarchy -check -top $(TOP); proc; flatten; opt_clean; \
	  select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; \
	  check -assert -noinit; opt; write_rtlil $(BUILD)/elab/$*.il"
	python3 dv/scripts/x_drivers.py $(BUILD)/elab/$*.il

# -----------------------------------------------------------------------------
# Simulation
# -----------------------------------------------------------------------------

include dv/dv.mk
include dv/options.mk
include dv/unit/unit.mk
include formal/formal.mk
include dv/coverage/coverage.mk
include dv/gl/gl.mk

# The suite runs the unit benches first; a single TEST runs alone
ifeq ($(TEST),)
test: unit
endif

# -----------------------------------------------------------------------------
# Mutants: deliberate one-line faults, each run on a copy against its test
# -----------------------------------------------------------------------------

# Waived rows are reported from dv/mutants/waivers.tsv; MUTANT_ARGS=--waived runs them
mutants:
	python3 dv/mutants/mutants.py run $(if $(MUTANTS),--only $(MUTANTS)) $(MUTANT_ARGS)

# -----------------------------------------------------------------------------
# Full regression, outside the per-landing CI
# -----------------------------------------------------------------------------

# make coverage (unit benches and the 2^10 entries of TEST_LIST), the 2^14
# entries, every mutant row and the loop check
regress:
	@bash dv/scripts/regress.sh $(BUILD) $(DV_JOBS) $(TEST_LIST)

# -----------------------------------------------------------------------------
# Protocol models, outside CI
# -----------------------------------------------------------------------------

model:
	command -v rumur >/dev/null || { apt-get update -qq && apt-get install -y -qq rumur; }
	sh dv/model/run.sh $(BUILD)/model

# -----------------------------------------------------------------------------
# Synthesis and timing, outside CI
# -----------------------------------------------------------------------------

synth:
	bash syn/run.sh synth $(BUILD)/syn

pnr:
	bash syn/run.sh pnr $(BUILD)/pnr

pnr-signoff:
	bash syn/run.sh signoff $(BUILD)/pnr

clean:
	rm -rf $(BUILD)

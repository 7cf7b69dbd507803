# =============================================================================
# coverage.mk : suite and unit benches with line and cover-point coverage
# =============================================================================

# Included after dv/dv.mk and dv/unit/unit.mk, whose sources, flags, run
# arguments and test list it reuses
COV_DIR        := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
COV_TARGET     := 90
COV_BIN_DIR    := $(BUILD)/cov_n$(LOG2N)
COV_BIN        := $(COV_BIN_DIR)/Vwtt_tb_top
COV_RUN_DIR    := $(BUILD)/cov_runs_n$(LOG2N)
COV_OUT_DIR    := $(BUILD)/cov_report_n$(LOG2N)
COV_UNIT_BUILD := $(BUILD)/cov_unit
COV_SCRIPT     := bash $(COV_DIR)/coverage.sh

# The bench of dv-build with line and user coverage added. Assertions, the
# random initial state and the parameters come from DV_VFLAGS unchanged.
COV_SRCS        := $(DV_SRCS) $(COV_DIR)/wtt_cov_points.sv
COV_VFLAGS       = $(DV_VFLAGS) --coverage-line --coverage-user
COV_UNIT_VFLAGS  = $(UNIT_VFLAGS) --coverage-line
COV_RUN_ARGS     = $(subst $(DV_LOG_DIR),$(COV_RUN_DIR),$(DV_RUN_ARGS))

COV_UNIT_CMD = $(MAKE) --no-print-directory -k unit-arith unit-ddmtd unit-servo unit-loop \
  BUILD=$(COV_UNIT_BUILD) UNIT_VFLAGS="$(COV_UNIT_VFLAGS)" \
  UNIT_RUN="$(COV_SCRIPT) unit $(abspath $(COV_RUN_DIR))"
COV_SUITE_CMD = $(COV_SCRIPT) suite $(abspath $(COV_BIN)) $(COV_RUN_DIR) $(TEST_LIST) \
  $(DV_DIR)/known_issues.list $(DV_JOBS) "$(COV_RUN_ARGS)" $(LOG2N)
COV_REPORT_CMD = $(COV_SCRIPT) report $(COV_RUN_DIR) $(COV_OUT_DIR) $(COV_DIR)/exclusions.txt \
  $(COV_TARGET) $(DV_DIR)/known_issues.list

.PHONY: coverage coverage-build coverage-report

coverage-build: $(COV_BIN)

$(COV_BIN): $(COV_SRCS) $(DV_INCS) $(shell cat $(DV_RTL_F) 2>/dev/null) $(DV_RTL_F)
	@mkdir -p $(COV_BIN_DIR)
	verilator $(COV_VFLAGS) -Mdir $(COV_BIN_DIR) $(addprefix -f ,$(DV_RTL_F)) $(COV_SRCS) \
	  > $(COV_BIN_DIR)/build.log 2>&1 || { tail -40 $(COV_BIN_DIR)/build.log; exit 1; }

# -----------------------------------------------------------------------------
# One pass: unit benches, the suite, then the report
# -----------------------------------------------------------------------------

# Runs the tests of make test once, on coverage builds, with the same verdict
# lines. Fails on a test failure not listed as known or on the coverage report.
# The unit benches build and run beside the suite, whose longest tests start
# first.
coverage: $(COV_BIN)
	@rm -rf $(COV_RUN_DIR)
	@mkdir -p $(COV_RUN_DIR)
	@tests=PASS; \
	{ $(COV_UNIT_CMD) > $(COV_RUN_DIR)/unit.txt 2>&1 \
	  || echo "FAIL unit unit.mk - -" >> $(COV_RUN_DIR)/runs.txt; } & \
	unit=$$!; \
	$(COV_SUITE_CMD) || tests=FAIL; \
	wait $$unit; \
	cat $(COV_RUN_DIR)/unit.txt; \
	if grep -q "^FAIL unit unit.mk" $(COV_RUN_DIR)/runs.txt; then tests=FAIL; fi; \
	cov=PASS; \
	$(COV_REPORT_CMD) || cov=FAIL; \
	echo "make coverage: tests $$tests, coverage $$cov"; \
	[ $$tests = PASS ] && [ $$cov = PASS ]

# Report again from the data of the last run
coverage-report:
	@$(COV_REPORT_CMD)

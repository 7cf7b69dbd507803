# =============================================================================
# coverage.mk : line, branch and cover-point coverage of the RTL
# =============================================================================

# Included after dv/dv.mk, whose sources, flags and test list it reuses
COV_DIR      := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
COV_JOBS     ?= 4
COV_TARGET   ?= 90
COV_BIN_DIR  := $(BUILD)/cov_n$(LOG2N)
COV_BIN      := $(COV_BIN_DIR)/Vwtt_tb_top
COV_RUN_DIR  := $(BUILD)/cov_runs_n$(LOG2N)
COV_OUT_DIR  := $(BUILD)/cov_report_n$(LOG2N)
COV_LIST     ?= $(DV_DIR)/tests.list
COV_EXCLUDE  := $(COV_DIR)/exclusions.txt
COV_SCRIPT   := bash $(COV_DIR)/coverage.sh

# Same bench as dv-build, with line and user coverage and the cover points.
# The RTL is copied beside the binary, so exclusions resolve against the
# source that was built.
COV_SRCS   := $(DV_SRCS) $(COV_DIR)/wtt_cov_points.sv
COV_VFLAGS := $(subst -j $(DV_JOBS),-j $(COV_JOBS),$(DV_VFLAGS)) --coverage-line --coverage-user
COV_UNIT_VFLAGS := $(subst -j $(UNIT_JOBS),-j $(COV_JOBS),$(UNIT_VFLAGS)) --coverage-line

COV_RUN_CMD = $(COV_SCRIPT) run $(COV_BIN) $(COV_RUN_DIR) $(COV_LIST) \
  $(DV_DIR)/known_issues.list $(COV_JOBS) "$(subst $(DV_LOG_DIR),$(COV_RUN_DIR),$(DV_RUN_ARGS))"
COV_UNIT_CMD = $(MAKE) --no-print-directory unit-arith unit-ddmtd unit-servo \
  BUILD=$(BUILD)/cov_unit UNIT_JOBS=$(COV_JOBS) UNIT_VFLAGS="$(COV_UNIT_VFLAGS)" \
  UNIT_RUN="$(COV_SCRIPT) unit $(COV_RUN_DIR) $(COV_JOBS)"
COV_REPORT_CMD = $(COV_SCRIPT) report $(COV_RUN_DIR) $(COV_OUT_DIR) $(COV_EXCLUDE) $(COV_TARGET) \
  $(COV_BIN_DIR)/src

.PHONY: coverage coverage-build coverage-run coverage-unit coverage-report

coverage-build: $(COV_BIN)

$(COV_BIN): $(COV_SRCS) $(DV_INCS) $(shell cat $(DV_RTL_F) 2>/dev/null) $(DV_RTL_F)
	@rm -rf $(COV_BIN_DIR)/src
	@mkdir -p $(COV_BIN_DIR)/src
	@cp -r rtl $(COV_BIN_DIR)/src/
	verilator $(COV_VFLAGS) -Mdir $(COV_BIN_DIR) $(addprefix -f ,$(DV_RTL_F)) $(COV_SRCS) \
	  > $(COV_BIN_DIR)/build.log 2>&1 || { tail -40 $(COV_BIN_DIR)/build.log; exit 1; }

# Top-level suite, one coverage file per run, COV_JOBS runs at a time
coverage-run: $(COV_BIN)
	@mkdir -p $(COV_RUN_DIR)
	@$(COV_RUN_CMD)

# Unit benches of unit.mk, rebuilt with line coverage in their own folder
coverage-unit:
	@mkdir -p $(COV_RUN_DIR)
	@$(COV_UNIT_CMD)

coverage-report:
	@$(COV_REPORT_CMD)

# Fresh runs of both, then the merged report
coverage: $(COV_BIN)
	@rm -rf $(COV_RUN_DIR)
	@mkdir -p $(COV_RUN_DIR)
	@$(COV_RUN_CMD)
	@$(COV_UNIT_CMD)
	@$(COV_REPORT_CMD)

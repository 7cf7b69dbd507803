# =============================================================================
# unit.mk : unit testbenches and the loop-model check
# =============================================================================

UNIT_DIR    := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
UNIT_DV     := $(patsubst %/,%,$(dir $(UNIT_DIR)))
BUILD       ?= build
UNIT_RTL_F  ?= rtl/wtt.f rtl/wtt_sva.f formal/wtt_props.f
UNIT_JOBS   ?= $(shell nproc)
UNIT_RTL    := $(foreach f,$(UNIT_RTL_F),$(shell cat $(f) 2>/dev/null)) $(UNIT_RTL_F)
UNIT_RUN    := bash $(UNIT_DIR)/run_unit.sh
UNIT_LOGS   := $(BUILD)/unit_logs

UNIT_VFLAGS := --binary --timing --assert -Wall -Wno-fatal -j $(UNIT_JOBS) \
  $(addprefix -f ,$(UNIT_RTL_F))

UNIT_ARITH_BIN := $(BUILD)/unit_arith/Vwtt_unit_arith_tb
UNIT_SERVO_BIN := $(BUILD)/unit_servo/Vwtt_unit_servo_tb
UNIT_DDMTD_BIN  = $(BUILD)/unit_ddmtd_n$(1)/Vwtt_unit_ddmtd_tb

.PHONY: unit unit-arith unit-ddmtd unit-servo unit-loop loop-check loop-sweep

unit: unit-arith unit-ddmtd unit-servo unit-loop

# -----------------------------------------------------------------------------
# Builds
# -----------------------------------------------------------------------------

$(UNIT_ARITH_BIN): $(UNIT_DIR)/xchg_arith/wtt_unit_arith_tb.sv $(UNIT_DV)/ref/wtt_ref_pkg.sv $(UNIT_RTL)
	@mkdir -p $(@D)
	verilator $(UNIT_VFLAGS) --top-module wtt_unit_arith_tb -Mdir $(@D) \
	  $(UNIT_DV)/ref/wtt_ref_pkg.sv $< > $(@D)/build.log 2>&1 || { tail -30 $(@D)/build.log; exit 1; }

$(UNIT_SERVO_BIN): $(UNIT_DIR)/servo/wtt_unit_servo_tb.sv $(UNIT_DV)/ref/wtt_ref_servo_pkg.sv $(UNIT_RTL)
	@mkdir -p $(@D)
	verilator $(UNIT_VFLAGS) --top-module wtt_unit_servo_tb -Mdir $(@D) \
	  $(UNIT_DV)/ref/wtt_ref_servo_pkg.sv $< > $(@D)/build.log 2>&1 || { tail -30 $(@D)/build.log; exit 1; }

$(BUILD)/unit_ddmtd_n%/Vwtt_unit_ddmtd_tb: $(UNIT_DIR)/ddmtd_merger/wtt_unit_ddmtd_tb.sv $(UNIT_RTL)
	@mkdir -p $(@D)
	verilator $(UNIT_VFLAGS) --timescale 1fs/1fs --top-module wtt_unit_ddmtd_tb -GLog2N=$* \
	  -Mdir $(@D) $< > $(@D)/build.log 2>&1 || { tail -30 $(@D)/build.log; exit 1; }

# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------

unit-arith: $(UNIT_ARITH_BIN)
	@$(UNIT_RUN) $(UNIT_LOGS) \
	  "arith_1 $(UNIT_ARITH_BIN) +SEED=1 +COUNT=1500" \
	  "arith_2 $(UNIT_ARITH_BIN) +SEED=2 +COUNT=1500"

# N = 1024: +-20 ppm and a phase sweep over a whole period and the wrap.
# N = 16384: short +-20 ppm acquisitions and four phase points.
unit-ddmtd: $(call UNIT_DDMTD_BIN,10) $(call UNIT_DDMTD_BIN,14)
	@$(UNIT_RUN) $(UNIT_LOGS) \
	  "ddmtd_n10_p20 $(call UNIT_DDMTD_BIN,10) +SEED=1 +PPM=20 +UPDATES=10" \
	  "ddmtd_n10_m20 $(call UNIT_DDMTD_BIN,10) +SEED=2 +PPM=-20 +UPDATES=10" \
	  "ddmtd_n10_sweep $(call UNIT_DDMTD_BIN,10) +SEED=3 +PPM=0 +SWEEP=1" \
	  "ddmtd_n14_p20 $(call UNIT_DDMTD_BIN,14) +SEED=4 +PPM=20 +UPDATES=3" \
	  "ddmtd_n14_m20 $(call UNIT_DDMTD_BIN,14) +SEED=5 +PPM=-20 +UPDATES=3" \
	  "ddmtd_n14_phase $(call UNIT_DDMTD_BIN,14) +SEED=6 +PPM=0 +SWEEP=2 +UPDATES=1"

# Acquisition at S = 24 from +20, -20 and +0.3 ppm, with STEP_THRESH scaled
# to the interval. The bound on records from FREQ_LOCK to PHASE_LOCK came from
# the loop model's sweep at S = 24 before the phase-term bound
# (python3 dv/loop/sweep_lock.py --bound --sync-log2 24).
SERVO_S24_BOUND ?= 198
unit-servo: $(UNIT_SERVO_BIN)
	@$(UNIT_RUN) $(UNIT_LOGS) \
	  "servo_1 $(UNIT_SERVO_BIN) +SEED=1 +COUNT=3000" \
	  "servo_2 $(UNIT_SERVO_BIN) +SEED=2 +COUNT=3000" \
	  "servo_s24_p20 $(UNIT_SERVO_BIN) +SEED=3 +ACQUIRE=24 +PPM=20 +PHASE_BOUND=$(SERVO_S24_BOUND)" \
	  "servo_s24_m20 $(UNIT_SERVO_BIN) +SEED=4 +ACQUIRE=24 +PPM=-20 +PHASE_BOUND=$(SERVO_S24_BOUND)" \
	  "servo_s24_near0 $(UNIT_SERVO_BIN) +SEED=5 +ACQUIRE=24 +PPM=0.3 +PHASE_BOUND=$(SERVO_S24_BOUND)"

unit-loop:
	@mkdir -p $(UNIT_LOGS)
	@python3 $(UNIT_DV)/loop/check_loop.py --self-test > $(UNIT_LOGS)/loop.log 2>&1 \
	  && echo "PASS unit-loop self-test" \
	  || { cat $(UNIT_LOGS)/loop.log; echo "FAIL unit-loop self-test"; exit 1; }

# Logged closed-loop runs of the top-level tests against the loop model, by
# default the CI seeds of lock_10km and steady_state at 2^10 and of
# lock_full_ratio at 2^14. A missing log fails.
LOOP_LOGS ?= $(BUILD)/dv_logs_n10/lock_10km_43.csv $(BUILD)/dv_logs_n10/steady_state_44.csv \
  $(BUILD)/dv_logs_n14/lock_full_ratio_45.csv
loop-check:
	@python3 $(UNIT_DV)/loop/check_loop.py $(LOOP_LOGS)

# Acquisition sweep of the loop model over S = 14 to 23, forced offsets at
# PHASE entry and the frequency loop's residual error, outside CI
loop-sweep:
	@python3 $(UNIT_DV)/loop/sweep_lock.py

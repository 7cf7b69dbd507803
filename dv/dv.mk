# =============================================================================
# dv.mk : top-level testbench build and test runs
# =============================================================================

DV_DIR      := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
BUILD       ?= build
LOG2N       ?= 10
SEED        ?= 1
TEST        ?=
# Plusargs of a single TEST, for example +SS_EXCHANGES=200
TEST_ARGS   ?=
# Test list of a suite run, and the ratio whose entries it runs (entries
# tagged +LOG2N=14 run on the 2^14 bench, the others on the 2^10 bench).
# DV_SELECT= runs every entry on the bench of LOG2N.
TEST_LIST   ?= $(DV_DIR)/tests.list
DV_SELECT   ?= $(LOG2N)
DV_RTL_F    ?= rtl/wtt.f rtl/wtt_sva.f formal/wtt_props.f
DV_JOBS     ?= $(shell nproc)
DV_COPT     ?= -O3
# Full-ratio steady state at the default sync interval, outside CI. The count
# fills about two hours at the 3,131 cycles/s that make speed measured on this
# machine under a load of about 18: 7,200 s x 3,131 = 22.5 M cycles, less about
# 10 M cycles for link-up, lock and settling, over 2^17 cycles per exchange.
STEADY_FULL_SEED      ?= 44
STEADY_FULL_EXCHANGES ?= 95
# The 2,000-exchange measurement of the requirements at the shortest interval
# (2^14), at the full ratio (steady-full-2000) and at the short ratio
# (steady-2000). Both run outside CI, which measures fewer exchanges.
STEADY_SEED           ?= 44
STEADY_EXCHANGES      ?= 2000
# Parameter overrides of the bench top, for example Port1En=0 PpsEn=0
DV_PARAMS   ?=
DV_BIN_DIR  := $(BUILD)/dv_n$(LOG2N)
DV_BIN      := $(DV_BIN_DIR)/Vwtt_tb_top
DV_LOG_DIR  := $(BUILD)/dv_logs_n$(LOG2N)

DV_SRCS := \
  $(DV_DIR)/tb/wtt_tb.vlt \
  $(DV_DIR)/ref/wtt_ref_pkg.sv \
  $(DV_DIR)/ref/wtt_ref_servo_pkg.sv \
  $(DV_DIR)/tb/wtt_tb_pkg.sv \
  $(DV_DIR)/bfm/wtt_vcxo_bfm.sv \
  $(DV_DIR)/bfm/wtt_link_bfm.sv \
  $(DV_DIR)/bfm/wtt_traffic_bfm.sv \
  $(DV_DIR)/bfm/wtt_apb_bfm.sv \
  $(DV_DIR)/tb/wtt_truetime_mon.sv \
  $(DV_DIR)/tb/wtt_tb_node.sv \
  $(DV_DIR)/tb/wtt_tb_top.sv

DV_INCS := $(DV_DIR)/tb/wtt_tb_lib.svh $(DV_DIR)/tests/wtt_tests.svh \
  $(DV_DIR)/tests/wtt_tests_loop.svh $(DV_DIR)/tests/wtt_tests_periph.svh \
  $(DV_DIR)/tests/wtt_tests_extra.svh $(DV_DIR)/tests/wtt_tests_xchg.svh \
  $(DV_DIR)/tests/wtt_tests_reset.svh $(DV_DIR)/tests/wtt_tests_fault.svh \
  $(DV_DIR)/tests/wtt_tests_marker.svh

# One C++ file per Verilator output file, never grouped, so that a compiler
# cache recompiles only the files that an RTL change touches.
# DV_COPT goes to the per-cycle code and the runtime library only. The code
# that runs once (construction, coverage point tables) keeps Verilator's
# unoptimized default, because gcc took over 15 minutes on one such file of
# the coverage bench at -O2 and 8 s at -O0. At -O3 the two-node bench runs
# about 9% faster than at -O2, for about half again the compile time.
DV_VFLAGS := --binary --timing --timescale 1fs/1fs --assert -Wall -Wno-fatal \
  --x-assign unique --x-initial unique --top-module wtt_tb_top -GLog2N=$(LOG2N) $(addprefix -G,$(DV_PARAMS)) \
  -I$(DV_DIR)/tb -I$(DV_DIR)/tests -j $(DV_JOBS) --output-groups 0 \
  -MAKEFLAGS OPT_FAST=$(DV_COPT) -MAKEFLAGS OPT_GLOBAL=$(DV_COPT)

# Compiler cache, used when installed (OBJCACHE= turns it off)
OBJCACHE ?= $(if $(shell command -v ccache 2>/dev/null),ccache)
export OBJCACHE

# Every flop starts at a random value drawn from the run's seed;
# +verilator+rand+reset+0 starts them at zero
DV_RUN_ARGS ?= +verilator+rand+reset+2 +CSV_DIR=$(DV_LOG_DIR)

.PHONY: dv-build suite test speed steady-full steady-full-2000 steady-2000

dv-build: $(DV_BIN)

$(DV_BIN): $(DV_SRCS) $(DV_INCS) $(shell cat $(DV_RTL_F) 2>/dev/null) $(DV_RTL_F)
	@mkdir -p $(DV_BIN_DIR)
	verilator $(DV_VFLAGS) -Mdir $(DV_BIN_DIR) $(addprefix -f ,$(DV_RTL_F)) $(DV_SRCS) > $(DV_BIN_DIR)/build.log 2>&1 \
	  || { tail -40 $(DV_BIN_DIR)/build.log; exit 1; }

# The tests of TEST_LIST alone, without the unit benches
suite: $(DV_BIN)
	@bash $(DV_DIR)/scripts/run_suite.sh $(DV_BIN) $(DV_LOG_DIR) $(TEST_LIST) \
	  $(DV_DIR)/known_issues.list $(DV_JOBS) "$(DV_RUN_ARGS)" $(DV_SELECT)

ifeq ($(TEST),)
test: suite
else
test: $(DV_BIN)
	@bash $(DV_DIR)/scripts/run_suite.sh $(DV_BIN) $(DV_LOG_DIR) "$(TEST) $(SEED) $(TEST_ARGS)" \
	  $(DV_DIR)/known_issues.list 1 "$(DV_RUN_ARGS)"
endif

# Wall time depends on the load of the machine, so the load average at the
# start and the rate over processor time are printed with the figure
speed: $(DV_BIN)
	@cut -d ' ' -f 1-3 /proc/loadavg 2>/dev/null | sed 's/^/load average at start /' || true
	@bash $(DV_DIR)/scripts/run_suite.sh $(DV_BIN) $(DV_LOG_DIR) "speed $(SEED)" \
	  $(DV_DIR)/known_issues.list 1 "$(DV_RUN_ARGS)"
	@awk '/^SPEED cycles/ {c=$$3} /^WALL/ {w=$$2} /^CPU/ {p=$$2} END {if (w > 0 && p > 0) printf "%d local-clock cycles in %.1f s: %.0f cycles/s (processor %.1f s: %.0f cycles/s)\n", c, w, c / w, p, c / p}' \
	  $(DV_LOG_DIR)/speed_$(SEED).log

steady-full:
	@$(MAKE) --no-print-directory test LOG2N=14 TEST=steady_state SEED=$(STEADY_FULL_SEED) \
	  TEST_ARGS="+SS_EXCHANGES=$(STEADY_FULL_EXCHANGES) +SS_SYNC_LOG2=17"

steady-full-2000:
	@$(MAKE) --no-print-directory test LOG2N=14 TEST=steady_state SEED=$(STEADY_SEED) \
	  TEST_ARGS="+SS_EXCHANGES=$(STEADY_EXCHANGES) +SS_SYNC_LOG2=14"

steady-2000:
	@$(MAKE) --no-print-directory test LOG2N=10 TEST=steady_state SEED=$(STEADY_SEED) \
	  TEST_ARGS="+SS_EXCHANGES=$(STEADY_EXCHANGES) +SS_SYNC_LOG2=14"

# =============================================================================
# gl.mk : gate-level checks of the synthesized netlist
# =============================================================================

GL_DIR      := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
GL_OUT      := $(BUILD)/gl
GL_SYN_DIR  ?= $(BUILD)/syn/results/asap7/wtt_core/base
GL_NETLIST  ?= $(firstword $(wildcard $(GL_SYN_DIR)/1_synth.v $(GL_SYN_DIR)/1_2_yosys.v))
GL_CELL_DIR ?= $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GL_CELLS    := $(wildcard $(GL_CELL_DIR)/*RVT*.v) $(GL_CELL_DIR)/empty.v

# The netlist is the default build, so the bench runs at its ratio. The test
# brings up an exchange on port 0 and waits for the slave's phase loop.
GL_LOG2N    := 14
GL_TEST     ?= build_options
GL_SEED     ?= 36
GL_JOBS     ?= 2
GL_COPT     ?= -O1
GL_SPLIT    ?= 5000

.PHONY: gl-check-inputs gl-xcheck gl-build gl-test

# =============================================================================
# Inputs
# =============================================================================

gl-check-inputs:
	@test -n "$(GL_NETLIST)" && test -s "$(GL_NETLIST)" \
	  || { echo "gl: no synthesized netlist in $(GL_SYN_DIR), run make synth first" >&2; exit 1; }
	@test -n "$(FLOW_HOME)" && test -s "$(GL_CELL_DIR)/empty.v" \
	  || { echo "gl: ASAP7 cell models not found in $(GL_CELL_DIR)" >&2; exit 1; }
	@test $(words $(GL_CELLS)) -ge 6 \
	  || { echo "gl: expected the RVT cell models and empty.v, found: $(GL_CELLS)" >&2; exit 1; }
	@grep -q "^module wtt_core *(" "$(GL_NETLIST)" \
	  || { echo "gl: $(GL_NETLIST) has no module wtt_core" >&2; exit 1; }
	@echo "gl: netlist $(GL_NETLIST)"

# =============================================================================
# Reset from unknown state, Icarus
# =============================================================================

gl-xcheck: gl-check-inputs
	@command -v iverilog >/dev/null && command -v vvp >/dev/null \
	  || { echo "gl: missing tool iverilog or vvp" >&2; exit 1; }
	@mkdir -p $(GL_OUT)
	iverilog -g2012 -o $(GL_OUT)/xcheck.vvp -s wtt_gl_xcheck $(GL_DIR)/wtt_gl_xcheck.sv \
	  $(GL_NETLIST) $(GL_CELLS) > $(GL_OUT)/xcheck_build.log 2>&1 \
	  || { tail -40 $(GL_OUT)/xcheck_build.log; exit 1; }
	@set -o pipefail; start=$$(date +%s); \
	vvp -n $(GL_OUT)/xcheck.vvp 2>&1 | tee $(GL_OUT)/xcheck.log; status=$$?; \
	echo "gl-xcheck: $$(( $$(date +%s) - start )) s"; \
	line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(GL_OUT)/xcheck.log | tail -1); \
	if [ $$status -ne 0 ] || [ -z "$$line" ]; then echo "gl-xcheck: run did not finish" >&2; exit 1; fi; \
	case "$$line" in *" 0 failed") ;; *) exit 1 ;; esac

# =============================================================================
# Two-node bench with the netlist in both nodes, Verilator
# =============================================================================

GL_VL_DIR   := $(GL_OUT)/vl
GL_VL_BIN   := $(GL_VL_DIR)/Vwtt_tb_top
GL_RENAMED  := $(GL_OUT)/wtt_core_netlist.v
GL_LIB_DIR  ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
GL_LIBS     := $(wildcard $(GL_LIB_DIR)/asap7sc7p5t_*_RVT_TT_nldm_2*.lib*)
GL_COMB_LIB := $(filter-out %_SEQ_RVT_TT_nldm_220123.lib,$(GL_LIBS))
GL_MODELS   := $(GL_OUT)/wtt_gl_cells.v
GL_FLOPS    := $(GL_DIR)/wtt_gl_dffasrhqn.sv $(GL_DIR)/wtt_gl_dffhq.sv
GL_VLT      := $(GL_DIR)/wtt_gl.vlt

GL_VFLAGS := --binary --timing --timescale 1fs/1fs -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique --top-module wtt_tb_top \
  -GLog2N=$(GL_LOG2N) -I$(DV_DIR)/tb -I$(DV_DIR)/tests -j $(GL_JOBS) -CFLAGS $(GL_COPT) \
  --output-split $(GL_SPLIT) --output-split-cfuncs $(GL_SPLIT)

# The netlist's top is renamed so that the shell can take its name
$(GL_RENAMED): $(GL_NETLIST) | gl-check-inputs
	@mkdir -p $(GL_OUT)
	sed 's/^module wtt_core *(/module wtt_core_netlist(/' $(GL_NETLIST) > $@
	@grep -q "^module wtt_core_netlist(" $@ || { echo "gl: rename of the netlist top failed" >&2; exit 1; }

# Combinational cells are modelled by their TT Liberty functions. The Verilog
# cell models wrap every flop in timing-check logic, which took verilation
# past 6 GB. The two flop types of the netlist have models of their own, and
# any other sequential cell is missing and fails the build.
$(GL_MODELS): $(GL_LIBS) | gl-check-inputs
	@test $(words $(GL_COMB_LIB)) -eq 4 || { echo "gl: expected 4 combinational RVT TT Liberty files in $(GL_LIB_DIR)" >&2; exit 1; }
	@mkdir -p $(GL_OUT)
	TMPDIR=/tmp yosys -q -l $(GL_OUT)/cells.log -p "read_liberty -ignore_miss_func $(GL_COMB_LIB); write_verilog -noattr $@"
	@grep -q "^module NAND2x1_ASAP7_75t_R(" $@ || { echo "gl: no cell models in $@" >&2; exit 1; }

gl-build: $(GL_VL_BIN)

$(GL_VL_BIN): $(GL_VLT) $(GL_MODELS) $(GL_FLOPS) $(GL_RENAMED) $(GL_DIR)/wtt_gl_core.sv $(DV_SRCS) $(DV_INCS)
	@mkdir -p $(GL_VL_DIR)
	@start=$$(date +%s); \
	/usr/bin/time -v verilator $(GL_VFLAGS) -Mdir $(GL_VL_DIR) $(GL_VLT) rtl/wtt_pkg.sv $(GL_MODELS) $(GL_FLOPS) \
	  $(GL_RENAMED) $(GL_DIR)/wtt_gl_core.sv $(DV_SRCS) > $(GL_VL_DIR)/build.log 2>&1 \
	  || { tail -40 $(GL_VL_DIR)/build.log; exit 1; }; \
	echo "gl-build: $$(( $$(date +%s) - start )) s, peak $$(awk '/Maximum resident/ {print $$6}' $(GL_VL_DIR)/build.log) kB"

gl-test: gl-check-inputs $(GL_VL_BIN)
	@mkdir -p $(GL_OUT)/logs
	@set -o pipefail; log=$(GL_OUT)/logs/$(GL_TEST)_$(GL_SEED).log; \
	/usr/bin/time -v $(GL_VL_BIN) +TEST=$(GL_TEST) +SEED=$(GL_SEED) +verilator+seed+$(GL_SEED) \
	  +verilator+rand+reset+2 +CSV_DIR=$(GL_OUT)/logs > $$log 2>&1; status=$$?; \
	grep -E '^(TEST|records|max error|cycles|start|FAIL|ERROR)|Error|Elapsed|Maximum resident' $$log; \
	if [ $$status -ne 0 ]; then echo "gl-test: simulator exited with $$status" >&2; exit 1; fi; \
	grep -q "^TEST $(GL_TEST) SEED $(GL_SEED) PASS" $$log \
	  || { echo "gl-test: $(GL_TEST) did not pass, log $$log" >&2; exit 1; }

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
GL_SEQ_LIB  := $(filter %_SEQ_RVT_TT_nldm_220123.lib,$(GL_LIBS))
GL_FLAT     := $(GL_OUT)/wtt_core_flat.v
GL_FLOP     := $(GL_DIR)/wtt_gl_dffasrhqn.sv

GL_VFLAGS := --binary --timing --timescale 1fs/1fs -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique --top-module wtt_tb_top \
  -GLog2N=$(GL_LOG2N) -I$(DV_DIR)/tb -I$(DV_DIR)/tests -j $(GL_JOBS) -CFLAGS $(GL_COPT) \
  --output-split $(GL_SPLIT) --output-split-cfuncs $(GL_SPLIT)

# The netlist's top is renamed so that the shell can take its name
$(GL_RENAMED): $(GL_NETLIST) | gl-check-inputs
	@mkdir -p $(GL_OUT)
	sed 's/^module wtt_core *(/module wtt_core_netlist(/' $(GL_NETLIST) > $@
	@grep -q "^module wtt_core_netlist(" $@ || { echo "gl: rename of the netlist top failed" >&2; exit 1; }

# Verilator takes the netlist with its combinational cells flattened onto
# the functions of the TT Liberty files, and its units kept. With the Verilog
# cell models, whose timing-check logic surrounds each of the 25,000 flops,
# verilation ran past 6 GB. The flops stay cell instances with a model of
# their own, because their Liberty function gives every flop its own set and
# reset nets and so its own trigger in Verilator.
$(GL_FLAT): $(GL_RENAMED) $(GL_LIBS) | gl-check-inputs
	@test $(words $(GL_LIBS)) -eq 5 || { echo "gl: expected 5 RVT TT Liberty files in $(GL_LIB_DIR)" >&2; exit 1; }
	@test $(words $(GL_SEQ_LIB)) -eq 1 || { echo "gl: no sequential RVT TT Liberty file in $(GL_LIB_DIR)" >&2; exit 1; }
	@mkdir -p $(GL_OUT)
	TMPDIR=/tmp yosys -q -l $(GL_OUT)/flatten.log -p "read_liberty -ignore_miss_func $(filter-out $(GL_SEQ_LIB),$(GL_LIBS)); \
	  read_liberty -lib $(GL_SEQ_LIB); read_verilog $(GL_RENAMED); hierarchy -check -top wtt_core_netlist; \
	  setattr -mod -set keep_hierarchy 1 wtt_*; flatten; opt_clean -purge; \
	  select -assert-none t:*_ASAP7_75t_R t:DFFASRHQNx1_ASAP7_75t_R %d; write_verilog -noattr $@"

gl-build: $(GL_VL_BIN)

$(GL_VL_BIN): $(GL_FLAT) $(GL_FLOP) $(GL_DIR)/wtt_gl_core.sv $(DV_SRCS) $(DV_INCS)
	@mkdir -p $(GL_VL_DIR)
	@start=$$(date +%s); \
	/usr/bin/time -v verilator $(GL_VFLAGS) -Mdir $(GL_VL_DIR) rtl/wtt_pkg.sv $(GL_FLAT) $(GL_FLOP) \
	  $(GL_DIR)/wtt_gl_core.sv $(DV_SRCS) > $(GL_VL_DIR)/build.log 2>&1 \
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

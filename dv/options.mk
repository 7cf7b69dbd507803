# =============================================================================
# options.mk : build_options test on every shipped build
# =============================================================================

OPT_BUILDS ?= $(BUILD_NAMES)
OPT_SEED   ?= 36
OPT_ROOT   ?= $(BUILD)

# The bench's Log2N sets DdmtdLog2N; the other overrides go to the bench top
opt_log2n  = $(or $(patsubst DdmtdLog2N=%,%,$(filter DdmtdLog2N=%,$(PARAMS_$(1)))),14)
opt_params = $(filter-out DdmtdLog2N=%,$(PARAMS_$(1)))
opt_args   = BUILD=$(OPT_ROOT)/opt_$(1) LOG2N=$(call opt_log2n,$(1)) DV_PARAMS="$(call opt_params,$(1))"

.PHONY: options opt-%

# One build at a time, then one line per build and a count
options:
	@mkdir -p $(OPT_ROOT)
	@rm -f $(OPT_ROOT)/options.txt
	@$(foreach n,$(OPT_BUILDS),$(MAKE) --no-print-directory opt-$(n);)
	@cat $(OPT_ROOT)/options.txt
	@awk '$$1 == "PASS" {p++} $$1 == "FAIL" {f++} END {printf "%d passed, %d failed\n", p, f; exit (f > 0 || p != $(words $(OPT_BUILDS)))}' \
	  $(OPT_ROOT)/options.txt

# A build that does not compile, or a run without its PASS line, fails
opt-%:
	@mkdir -p $(OPT_ROOT)/opt_$*
	@start=$$(date +%s); \
	if ! $(MAKE) --no-print-directory dv-build DV_JOBS=$(DV_JOBS) $(call opt_args,$*) \
	    > $(OPT_ROOT)/opt_$*/make_build.log 2>&1; then \
	  echo "FAIL  $* (build failed, log $(OPT_ROOT)/opt_$*/make_build.log)" >> $(OPT_ROOT)/options.txt; \
	  exit 0; \
	fi; \
	built=$$(date +%s); \
	log=$(OPT_ROOT)/opt_$*/dv_logs_n$(call opt_log2n,$*)/build_options_$(OPT_SEED).log; \
	rm -f $$log; \
	$(MAKE) --no-print-directory test TEST=build_options SEED=$(OPT_SEED) DV_JOBS=$(DV_JOBS) $(call opt_args,$*) \
	  > $(OPT_ROOT)/opt_$*/make_test.log 2>&1; \
	done_at=$$(date +%s); \
	if grep -q "^EXIT 0$$" $$log 2>/dev/null && grep -q "^TEST build_options SEED $(OPT_SEED) PASS$$" $$log; then \
	  verdict=PASS; \
	else \
	  verdict=FAIL; \
	fi; \
	echo "$$verdict  $* ($(or $(PARAMS_$*),all defaults)) build $$((built - start)) s, test $$((done_at - built)) s, log $$log" \
	  >> $(OPT_ROOT)/options.txt

# =============================================================================
# formal.mk : SymbiYosys proofs and cover tasks
# =============================================================================

FORMAL_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))

.PHONY: formal

formal:
	@mkdir -p $(BUILD)/formal
	bash $(FORMAL_DIR)/run.sh $(BUILD)/formal

# =============================================================================
# formal.mk : SymbiYosys proofs of the crossing, FIFO, table and time base
# =============================================================================

FORMAL_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))

.PHONY: formal

formal:
	@mkdir -p $(BUILD)/formal
	bash $(FORMAL_DIR)/run.sh $(BUILD)/formal

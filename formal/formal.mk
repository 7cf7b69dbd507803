# =============================================================================
# formal.mk : SymbiYosys proofs and cover tasks
# =============================================================================

FORMAL_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))

.PHONY: formal formal-apb

formal:
	@mkdir -p $(BUILD)/formal
	bash $(FORMAL_DIR)/run.sh $(BUILD)/formal

formal-apb:
	@mkdir -p $(BUILD)/formal_apb
	bash $(FORMAL_DIR)/run.sh $(BUILD)/formal_apb apb_slave

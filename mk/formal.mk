# Formal proofs

FORMAL_DIR := $(BUILD)/formal

.PHONY: formal

formal:
	@bash dv/formal/run_formal.sh $(FORMAL_DIR)

# Lint

CHECKERS := $(wildcard dv/checkers/*.sv)

VERILATOR_LINT := $(VERILATOR) --lint-only -Wall
SLANG_LINT := $(SLANG) -Wextra -Werror

.PHONY: lint-rtl lint-checkers

lint: lint-rtl lint-checkers

lint-rtl:
	@echo "[lint] verilator -Wall, shipped build"
	$(VERILATOR_LINT) -f $(RTL_F) --top-module cw_rma
	@echo "[lint] slang, shipped build"
	$(SLANG_LINT) -f $(RTL_F) --top cw_rma

lint-checkers:
ifeq ($(CHECKERS),)
	@echo "[lint] no bound checkers in dv/checkers"
else
	@echo "[lint] verilator -Wall, test build with $(words $(CHECKERS)) bound checker(s)"
	$(VERILATOR_LINT) -f $(RTL_F) $(CHECKERS) --top-module cw_rma
	@echo "[lint] slang, test build with bound checkers"
	$(SLANG_LINT) -f $(RTL_F) $(CHECKERS) --top cw_rma
endif

# Lint

# The translation unit is also linted alone with its checker, as its own testbench builds it
CHECKERS := $(wildcard dv/checkers/*.sv)
TLB_LINT_FILES := -f rtl/common/common.f -f rtl/tlb/tlb.f dv/checkers/cw_tlb_chk.sv

VERILATOR_LINT := $(VERILATOR) --lint-only -Wall
SLANG_LINT := $(SLANG) -Wextra -Werror

.PHONY: lint-rtl lint-checkers lint-tlb

lint: lint-rtl lint-checkers lint-tlb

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

lint-tlb:
	@echo "[lint] verilator -Wall, translation unit with its checker"
	$(VERILATOR_LINT) -Irtl/include $(TLB_LINT_FILES) --top-module cw_tlb
	@echo "[lint] slang, translation unit with its checker"
	$(SLANG_LINT) -Irtl/include $(TLB_LINT_FILES) --top cw_tlb

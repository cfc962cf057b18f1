# Line, branch and cover point coverage

COV_BUILD := $(BUILD)/cov
COV_DATA := $(COV_BUILD)/data
COV_REPORT := $(COV_BUILD)/report
COV_EXCLUDE := dv/cover/exclusions.txt
VERILATOR_COVERAGE ?= verilator_coverage
PYTHON ?= python3

# Cover modules bound into each testbench
COV_TB_SOURCES := $(sort $(wildcard dv/cover/cw_*_cov.sv))
COV_UNIT_SOURCES := $(wildcard dv/cover/cw_req_cov.sv)
COV_TLB_SOURCES := $(wildcard dv/cover/cw_tlb_cov.sv)
COV_NTF_SOURCES := $(wildcard dv/cover/cw_ntf_cov.sv)
COV_VFLAGS := --coverage-line --coverage-user dv/cover/cw_cover.vlt

# The coverage builds live under their own build folder, so the plain builds that the mutant
# copies and single test runs use keep their flags and their speed.
COV_MAKE = $(MAKE) --no-print-directory BUILD=$(COV_BUILD) COV_ON=1 \
	"TB_VFLAGS=$(TB_VFLAGS) $(COV_VFLAGS) $(COV_TB_SOURCES)" \
	"UNIT_VFLAGS=$(UNIT_VFLAGS) $(COV_VFLAGS) $(COV_UNIT_SOURCES)" \
	"TLB_VFLAGS=$(TLB_VFLAGS) $(COV_VFLAGS) $(COV_TLB_SOURCES)" \
	"NTF_VFLAGS=$(NTF_VFLAGS) $(COV_VFLAGS) $(COV_NTF_SOURCES)"

# Rebuild the coverage testbenches when a cover module changes
ifeq ($(COV_ON),1)
$(BUILD)/tb/obj/Vcw_tb_top: $(COV_TB_SOURCES) dv/cover/cw_cover.vlt
$(BUILD)/unit/obj/Vcw_req_tb: $(COV_UNIT_SOURCES) dv/cover/cw_cover.vlt
$(BUILD)/tlb_unit/obj/Vcw_tlb_tb: $(COV_TLB_SOURCES) dv/cover/cw_cover.vlt
$(BUILD)/ntf_unit/obj/Vcw_ntf_tb: $(COV_NTF_SOURCES) dv/cover/cw_cover.vlt
endif

.PHONY: coverage cov-unit-build cov-tlb-build cov-ntf-build cov-tb-build \
	cov-unit-test cov-tlb-test cov-ntf-test

# Build or run one coverage testbench alone, as the mutant copies do
cov-unit-build cov-tlb-build cov-ntf-build cov-tb-build cov-unit-test cov-tlb-test cov-ntf-test:
	@$(COV_MAKE) $(patsubst cov-%,%,$@)

# Merge the data of the last make test and report it
coverage:
	@mkdir -p $(COV_REPORT)
	@$(PYTHON) dv/cover/cov_report.py --data $(COV_DATA) --out $(COV_REPORT) \
		--exclude $(COV_EXCLUDE) --merge-tool $(VERILATOR_COVERAGE) \
		--regression dv/tests/cases/regression.txt \
		--cases "req $(UNIT_CASES)" --cases "tlb $(TLB_CASES)" --cases "ntf $(NTF_CASES)"

# Translation unit testbench

TLB_DIR := dv/unit/tlb
TLB_BUILD := $(BUILD)/tlb_unit
TLB_BIN := $(TLB_BUILD)/obj/Vcw_tlb_tb
TLB_KNOWN := $(TLB_DIR)/known_issues.txt

TLB_TB := \
	$(TLB_DIR)/cw_tlb_tb_pkg.sv \
	$(TLB_DIR)/cw_tlb_ref_pkg.sv \
	$(TLB_DIR)/cw_tlb_client.sv \
	$(TLB_DIR)/cw_tlb_mem.sv \
	$(TLB_DIR)/cw_tlb_tb.sv
TLB_TB_DEPS := $(TLB_TB) $(TLB_DIR)/cw_tlb_cases.svh

# Bound checker and any shared checker package
TLB_CHECKERS := $(wildcard dv/checkers/*_pkg.sv) $(wildcard dv/checkers/cw_tlb_chk.sv)

TLB_RTL_LISTS := rtl/common/common.f rtl/tlb/tlb.f
TLB_RTL := $(shell cat $(TLB_RTL_LISTS) 2>/dev/null)

# Cases as name:seed
TLB_CASES ?= \
	hit_latency:1 \
	joins:2 \
	hit_under_miss:3 \
	client_stall:16 \
	eight_walks:4 \
	faults:5 \
	faults:15 \
	read_errors:6 \
	inv_hold:7 \
	tlb_join_stale_walk:8 \
	tlb_join_stale_walk:18 \
	tlb_join_returning_walk:9 \
	tlb_join_returning_walk:19 \
	tlb_sweep_lookup_ahead:10 \
	tlb_sweep_lookup_ahead:20 \
	tlb_inval_fill_same_cycle:11 \
	tlb_inval_fill_same_cycle:21 \
	reset_traffic:12 \
	reset_traffic:13 \
	reset_traffic:14 \
	random:31 \
	random:32 \
	random:33 \
	random:34 \
	random:35 \
	random:36 \
	random:37 \
	random:38 \
	random:39 \
	random:40 \
	random_errors:41 \
	random_errors:42 \
	random_errors:43 \
	random_errors:44 \
	random_dense:51 \
	random_dense:52 \
	random_dense:53 \
	random_dense:54

TLB_VFLAGS := --binary --timing --assert -j 2 -Wno-fatal \
	--output-groups 0 --output-split 20000 --output-split-cfuncs 20000 \
	--x-assign unique --x-initial unique \
	--timescale 1ns/1ps --top-module cw_tlb_tb +incdir+rtl/include +incdir+$(TLB_DIR)

.PHONY: tlb-build tlb-test

tlb-build: $(TLB_BIN)

$(TLB_BIN): $(TLB_TB_DEPS) $(TLB_CHECKERS) $(TLB_RTL) $(TLB_RTL_LISTS) mk/tlb.mk
	@mkdir -p $(TLB_BUILD)
	@echo "building translation unit testbench"
	$(VERILATOR) $(TLB_VFLAGS) --Mdir $(TLB_BUILD)/obj -o Vcw_tlb_tb \
		$(addprefix -f ,$(TLB_RTL_LISTS)) $(TLB_TB) $(TLB_CHECKERS) \
		> $(TLB_BUILD)/build.log 2>&1 || { tail -40 $(TLB_BUILD)/build.log; exit 1; }

tlb-test: $(TLB_BIN)
	@sh $(TLB_DIR)/run_cases.sh $(TLB_BIN) $(TLB_BUILD)/logs $(TLB_KNOWN) $(TLB_CASES)

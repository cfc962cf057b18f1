# Requester unit testbench

UNIT_DIR := dv/unit/req
UNIT_BUILD := $(BUILD)/unit
UNIT_BIN := $(UNIT_BUILD)/obj/Vcw_req_tb
UNIT_KNOWN := $(UNIT_DIR)/known_issues.txt

UNIT_TB := \
	$(UNIT_DIR)/cw_req_tb_pkg.sv \
	$(UNIT_DIR)/cw_req_cmd_driver.sv \
	$(UNIT_DIR)/cw_req_rd_model.sv \
	$(UNIT_DIR)/cw_req_pkt_sink.sv \
	$(UNIT_DIR)/cw_req_tag_model.sv \
	$(UNIT_DIR)/cw_req_tlb_model.sv \
	$(UNIT_DIR)/cw_req_ntf_sink.sv \
	$(UNIT_DIR)/cw_req_tb.sv

# Included by the testbench
UNIT_INCLUDES := $(UNIT_DIR)/cw_req_send_cases.svh

# Bound checker and any shared checker package
UNIT_CHECKERS := $(wildcard dv/checkers/*_pkg.sv) $(wildcard dv/checkers/cw_req_chk.sv) \
	$(wildcard dv/checkers/cw_flit_out_chk.sv)

UNIT_RTL_LISTS := rtl/common/common.f rtl/req/req.f
UNIT_RTL := $(shell cat $(UNIT_RTL_LISTS) 2>/dev/null)

# Cases as name:seed
UNIT_CASES ?= \
	align_short_a:11 \
	align_short_b:12 \
	align_long:13 \
	page_max:14 \
	page_end:15 \
	origin_errors:16 \
	mixed_back_to_back:17 \
	read_error_first:18 \
	read_error_later:19 \
	latency_77:20 \
	throughput_4k:21 \
	immediate_rate:22 \
	reset_traffic:23 \
	slow_sink:24 \
	get_atomic:25 \
	get_atomic_errors:26 \
	tag_starve:27 \
	translate:28 \
	translate:29 \
	notify:30 \
	manage:31 \
	teardown:32 \
	send_alone:33 \
	send_rate:34 \
	send_mixed:35 \
	send_teardown:36 \
	send_tag_teardown:37 \
	random_long:1 \
	random_long:2 \
	random_long:3 \
	random_long:4 \
	random_long:5 \
	random_long:6 \
	random_long:7 \
	random_long:8

UNIT_VFLAGS := --binary --timing --assert -j 2 -Wno-fatal \
	--output-groups 0 --output-split 20000 --output-split-cfuncs 20000 \
	--x-assign unique --x-initial unique \
	--timescale 1ns/1ps --top-module cw_req_tb +incdir+rtl/include +incdir+$(UNIT_DIR)

.PHONY: unit-build unit-test

unit-build: $(UNIT_BIN)

$(UNIT_BIN): $(UNIT_TB) $(UNIT_INCLUDES) $(UNIT_CHECKERS) $(UNIT_RTL) $(UNIT_RTL_LISTS) mk/unit.mk
	@mkdir -p $(UNIT_BUILD)
	@echo "building requester unit testbench"
	$(VERILATOR) $(UNIT_VFLAGS) --Mdir $(UNIT_BUILD)/obj -o Vcw_req_tb \
		$(addprefix -f ,$(UNIT_RTL_LISTS)) $(UNIT_TB) $(UNIT_CHECKERS) \
		> $(UNIT_BUILD)/build.log 2>&1 || { tail -40 $(UNIT_BUILD)/build.log; exit 1; }

unit-test: $(UNIT_BIN)
	@sh $(UNIT_DIR)/run_cases.sh $(UNIT_BIN) $(UNIT_BUILD)/logs $(UNIT_KNOWN) $(UNIT_CASES)

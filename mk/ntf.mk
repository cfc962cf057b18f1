# Notification engine unit testbench

NTF_DIR := dv/unit/ntf
NTF_BUILD := $(BUILD)/ntf_unit
NTF_BIN := $(NTF_BUILD)/obj/Vcw_ntf_tb
NTF_TB := $(NTF_DIR)/cw_ntf_tb.sv
NTF_CHECKERS := $(wildcard dv/checkers/cw_ntf_chk.sv dv/checkers/cw_state_table_chk.sv)
NTF_RTL_LISTS := rtl/common/common.f rtl/ntf/ntf.f
NTF_RTL := $(shell cat $(NTF_RTL_LISTS) 2>/dev/null)

# Cases as name:seed
NTF_CASES ?= \
	latency:1 \
	rate:2 \
	random:3 \
	random:4 \
	random:5 \
	backpressure:6 \
	backpressure:7 \
	read_index:8 \
	read_index:9 \
	holdoff:10 \
	holdoff:11 \
	holdoff_busy:13 \
	holdoff_busy:14 \
	holdoff_many:16 \
	holdoff_many:17 \
	stall:15 \
	reset:12 \
	failed_writes:21 \
	write_error:18 \
	write_error:19 \
	write_error_busy:20 \
	rec_latency:22 \
	rec_mix:23 \
	rec_full:24 \
	rec_error:25 \
	rec_irq:26 \
	rec_irq:27 \
	rec_random:28 \
	rec_random:29 \
	rec_busy:30 \
	rec_busy:31

NTF_VFLAGS := --binary --timing --assert -j 2 -Wno-fatal \
	--output-groups 0 --output-split 20000 --output-split-cfuncs 20000 \
	--x-assign unique --x-initial unique \
	--timescale 1ns/1ps --top-module cw_ntf_tb +incdir+rtl/include

.PHONY: ntf-build ntf-test

ntf-build: $(NTF_BIN)

$(NTF_BIN): $(NTF_TB) $(NTF_CHECKERS) $(NTF_RTL) $(NTF_RTL_LISTS) mk/ntf.mk
	@mkdir -p $(NTF_BUILD)
	@echo "building notification engine unit testbench"
	$(VERILATOR) $(NTF_VFLAGS) --Mdir $(NTF_BUILD)/obj -o Vcw_ntf_tb \
		$(addprefix -f ,$(NTF_RTL_LISTS)) $(NTF_TB) $(NTF_CHECKERS) \
		> $(NTF_BUILD)/build.log 2>&1 || { tail -40 $(NTF_BUILD)/build.log; exit 1; }

ntf-test: $(NTF_BIN)
	@sh $(NTF_DIR)/run_cases.sh $(NTF_BIN) $(NTF_BUILD)/logs $(NTF_CASES)

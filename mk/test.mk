# Top-level testbench build and regression

TB_BUILD := $(BUILD)/tb
TB_BIN := $(TB_BUILD)/obj/Vcw_tb_top
TB_SOURCES := dv/tb/cw_tb_pkg.sv dv/tb/cw_tb_xlat.sv dv/tb/cw_tb_model.sv dv/tb/cw_tb_mem.sv dv/tb/cw_tb_switch.sv \
	dv/tb/cw_tb_db_drv.sv dv/tb/cw_tb_reg_drv.sv dv/tb/cw_tb_top.sv
TB_CHECKERS := $(sort $(wildcard dv/checkers/*.sv))
TB_DEPS := $(TB_SOURCES) $(TB_CHECKERS) dv/tb/cw_tb_regs.c dv/tb/cw_tb_util.svh \
	$(wildcard dv/tests/*.svh) include/cw_rma_regs.h $(wildcard rtl/*/*.v rtl/*/*.vh rtl/*/*.f rtl/*.f)
# Each generated file is compiled on its own (no output groups), so a rebuild after a one-line RTL
# change, as in every mutant copy, recompiles only the files that changed and takes the rest from ccache.
TB_VFLAGS := --binary --timing --assert --x-initial unique -j 2 --top-module cw_tb_top --output-groups 0 \
	--timescale 1ns/1ps \
	-Wno-fatal -Wno-lint -Wno-style -Wno-MULTIDRIVEN \
	--output-split 20000 --output-split-cfuncs 20000 \
	-Irtl/include -Idv/tb -Idv/tests -CFLAGS -I$(abspath include) -CFLAGS -O1
TB_UNIT := unit-test tlb-test ntf-test

# Verilator flags added to a two-node testbench build, such as -G overrides of its parameters
TB_EXTRA_FLAGS ?=

# Other legal parameter values, built into their own folder and run on their own test list. This
# build is compiled at -O0, which takes less than half the compile time of -O1 and more than pays
# for the slower runs of its short list.
TB_PARAM_BUILD := $(BUILD)/tb-param
TB_PARAM_FLAGS := -GDB_ID_W=10 -GPARTNER_REQ_FLITS=16 -GPARTNER_RSP_FLITS=32 -CFLAGS -O0
TB_PARAM_LIST := dv/tests/cases/params.txt

.PHONY: test tb-test tb-build unit-tests tb-param-build tb-param-test FORCE

tb-build: $(TB_BIN)

$(TB_BIN): $(TB_DEPS) $(TB_BUILD)/flags.txt
	@mkdir -p $(TB_BUILD)
	@echo "building testbench$(if $(TB_EXTRA_FLAGS), with $(TB_EXTRA_FLAGS))"
	$(VERILATOR) $(TB_VFLAGS) $(TB_EXTRA_FLAGS) --Mdir $(TB_BUILD)/obj -o Vcw_tb_top -f $(RTL_F) \
		$(TB_SOURCES) $(TB_CHECKERS) dv/tb/cw_tb_regs.c > $(TB_BUILD)/build.log 2>&1 || \
		{ tail -40 $(TB_BUILD)/build.log; exit 1; }

# Rebuild when the added flags change
$(TB_BUILD)/flags.txt: FORCE
	@mkdir -p $(TB_BUILD)
	@echo '$(TB_EXTRA_FLAGS)' | cmp -s - $@ || echo '$(TB_EXTRA_FLAGS)' > $@

FORCE:

tb-param-build:
	@$(MAKE) --no-print-directory TB_BUILD=$(TB_PARAM_BUILD) "TB_EXTRA_FLAGS=$(TB_PARAM_FLAGS)" \
		tb-build

# Run the tests of the parameter list, without coverage
tb-param-test:
	@bash dv/tests/run_tests.sh $(TB_PARAM_BUILD) "$(MAKE) --no-print-directory tb-param-build" \
		$(TB_PARAM_LIST)

# Run every testbench from its coverage build, each run leaving its own data file
test:
	@rm -rf $(COV_DATA)
	@mkdir -p $(COV_DATA)
	@CW_COV_DIR=$(abspath $(COV_DATA)) $(COV_MAKE) tb-test
	@$(MAKE) --no-print-directory tb-param-test

# Build the two-node testbench while the unit testbenches build and run, because the unit
# cases and the serial steps of each build leave a core idle
tb-test:
	@$(MAKE) --no-print-directory -j2 tb-build unit-tests
	@bash dv/tests/run_tests.sh $(TB_BUILD) "$(MAKE) --no-print-directory tb-build"

# Run the unit testbenches one after another
unit-tests:
	@for target in $(TB_UNIT); do $(MAKE) --no-print-directory $$target || exit 1; done

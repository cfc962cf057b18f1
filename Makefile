# Conwy-RMA build, lint and test targets

BUILD ?= build
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys

RTL_F := rtl/cw_rma.f

# Cache the testbenches' C++ objects when ccache is present. Paths are taken relative to the tree,
# so copies of the tree share the cache.
OBJCACHE ?= $(if $(shell command -v ccache 2>/dev/null),ccache)
CCACHE_DIR ?= $(abspath $(BUILD))/ccache
CCACHE_BASEDIR ?= $(CURDIR)
CCACHE_SLOPPINESS ?= pch_defines,time_macros,include_file_mtime,include_file_ctime
export OBJCACHE CCACHE_DIR CCACHE_BASEDIR CCACHE_SLOPPINESS

.PHONY: all ci lint test coverage elab model mutants synth pnr clean
all: lint elab test

# Checks run on every change. The plain testbench builds before the mutants fill the compiler
# cache that the mutant copies build from, since make test builds with coverage.
ci:
	$(MAKE) lint
	$(MAKE) elab
	$(MAKE) test
	$(MAKE) coverage
	$(MAKE) formal
	$(MAKE) mutants

include $(wildcard mk/*.mk)

clean:
	rm -rf $(BUILD)

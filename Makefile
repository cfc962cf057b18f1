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

# Checks run on every change, stage by stage, each with its minutes
CI_STAGES := lint elab test coverage formal mutants

ci:
	@ci_start=$$(date +%s); summary=""; \
	for stage in $(CI_STAGES); do \
	  start=$$(date +%s); \
	  echo "[ci] make $$stage started at $$(date -u +%H:%M:%S)"; \
	  $(MAKE) $$stage; status=$$?; \
	  minutes=$$(awk -v s=$$(( $$(date +%s) - start )) 'BEGIN { printf "%.1f", s / 60 }'); \
	  summary="$$summary$${summary:+, }$$stage $$minutes"; \
	  if [ $$status -ne 0 ]; then \
	    echo "[ci] make $$stage FAILED after $$minutes min"; \
	    echo "[ci] minutes per stage: $$summary"; \
	    exit $$status; \
	  fi; \
	  echo "[ci] make $$stage passed in $$minutes min"; \
	done; \
	echo "[ci] minutes per stage: $$summary"; \
	echo "[ci] all stages passed in $$(awk -v s=$$(( $$(date +%s) - ci_start )) 'BEGIN { printf "%.1f", s / 60 }') min"

include $(wildcard mk/*.mk)

clean:
	rm -rf $(BUILD)

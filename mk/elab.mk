# Elaboration check

ELAB_DIR := $(BUILD)/elab

elab:
	@mkdir -p $(ELAB_DIR)
	TMPDIR=/tmp ELAB_DIR=$(ELAB_DIR) $(YOSYS) -q -l $(ELAB_DIR)/yosys.log -c syn/elab.tcl

# Netlist comparison with a git revision, for changes that must not change the design
SAME_NETLIST_REF ?= HEAD

same-netlist:
	bash scripts/same_netlist.sh $(SAME_NETLIST_REF) $(BUILD)/same_netlist

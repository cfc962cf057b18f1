# Elaboration check

ELAB_DIR := $(BUILD)/elab

elab:
	@mkdir -p $(ELAB_DIR)
	TMPDIR=/tmp ELAB_DIR=$(ELAB_DIR) $(YOSYS) -q -l $(ELAB_DIR)/yosys.log -c syn/elab.tcl

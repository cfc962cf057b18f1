# Protocol models

RUMUR ?= rumur
MODEL_CC ?= cc
MODEL_CFLAGS ?= -O2 -mcx16
MODEL_THREADS ?= 2
MODEL_LIMIT ?= 300
MODEL_DIR := $(BUILD)/model
MODEL_RUNS := cw_msg cw_msg_wide cw_tlb

# Run each verifier under a time limit and accept only a clean, finished run.
model: $(MODEL_RUNS:%=$(MODEL_DIR)/%.verifier)
	@status=0; \
	for run in $(MODEL_RUNS); do \
	  echo "model: checking $$run (limit $(MODEL_LIMIT) s)"; \
	  start=$$(date +%s); \
	  timeout $(MODEL_LIMIT) $(MODEL_DIR)/$$run.verifier > $(MODEL_DIR)/$$run.log 2>&1; \
	  rc=$$?; \
	  seconds=$$(( $$(date +%s) - start )); \
	  explored=$$(grep -E '^[[:space:]]*[0-9]+ states, [0-9]+ rules fired' $(MODEL_DIR)/$$run.log | tail -1 | sed -e 's/^[[:space:]]*//' -e 's/ in [0-9]*s\.$$//'); \
	  if [ $$rc -eq 124 ]; then \
	    echo "model: $$run FAILED, did not finish within $(MODEL_LIMIT) s"; status=1; \
	  elif [ $$rc -ne 0 ] || ! grep -q 'No error found' $(MODEL_DIR)/$$run.log; then \
	    echo "model: $$run FAILED (exit $$rc), see $(MODEL_DIR)/$$run.log"; \
	    grep -A2 -E 'error trace for|violated' $(MODEL_DIR)/$$run.log | head -6; \
	    status=1; \
	  else \
	    echo "model: $$run passed, $$explored, $$seconds s"; \
	  fi; \
	done; \
	exit $$status

# Widen the message model to three commands without resets or teardowns.
$(MODEL_DIR)/cw_msg_wide.m: model/cw_msg.m
	@mkdir -p $(@D)
	@echo "model: deriving $@"
	sed -e 's/^  COMMANDS: 2;/  COMMANDS: 3;/' \
	    -e 's/^  RESETS: 1;/  RESETS: 0;/' \
	    -e 's/^  TEARDOWNS: 1;/  TEARDOWNS: 0;/' $< > $@.tmp
	grep -q '^  COMMANDS: 3;' $@.tmp
	grep -q '^  RESETS: 0;' $@.tmp
	grep -q '^  TEARDOWNS: 0;' $@.tmp
	mv $@.tmp $@

$(MODEL_DIR)/cw_msg.c: model/cw_msg.m
$(MODEL_DIR)/cw_msg_wide.c: $(MODEL_DIR)/cw_msg_wide.m
$(MODEL_DIR)/cw_tlb.c: model/cw_tlb.m

# The translation model is one clock rule that is always enabled, so it
# checks progress with a liveness property instead of deadlock detection.
$(MODEL_DIR)/cw_msg.c $(MODEL_DIR)/cw_msg_wide.c: MODEL_DEADLOCK := stuck
$(MODEL_DIR)/cw_tlb.c: MODEL_DEADLOCK := off

$(MODEL_DIR)/%.c:
	@mkdir -p $(@D)
	@echo "model: translating $^"
	$(RUMUR) --quiet --threads $(MODEL_THREADS) --deadlock-detection $(MODEL_DEADLOCK) --colour off --output $@ $^

$(MODEL_DIR)/%.verifier: $(MODEL_DIR)/%.c
	@echo "model: compiling $<"
	$(MODEL_CC) $(MODEL_CFLAGS) -o $@ $< -lpthread

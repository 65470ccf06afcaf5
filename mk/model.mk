# Murphi models of the L1 and L2 messages and of the L1D pipeline

MODEL_DIR := $(or $(BUILD),build)/murphi
MODEL_SRC := dv/model
MODEL_NAMES := l1_l2_msgs l1d_pipe
MODEL_RUMUR_FLAGS := --threads 1 --pack-state off
MODEL_RUMUR ?= rumur
MODEL_CC ?= cc

.PHONY: model
.SECONDARY: $(MODEL_NAMES:%=$(MODEL_DIR)/%.c)

model: $(MODEL_NAMES:%=$(MODEL_DIR)/%.chk)
	@command -v $(MODEL_RUMUR) >/dev/null 2>&1 || { echo "model: $(MODEL_RUMUR) is not installed (apt-get install rumur)"; exit 1; }
	@status=0; \
	for name in $(MODEL_NAMES); do \
	  log=$(MODEL_DIR)/$$name.log; \
	  echo "model: checking $$name on one thread, log in $$log"; \
	  start=$$(date +%s); \
	  { $(MODEL_DIR)/$$name.chk; echo $$? > $(MODEL_DIR)/$$name.rc; } 2>&1 | tee $$log \
	    | awk '/states explored/ && $$1 % 200000 == 0 { sub(/,/, "", $$5); print "model:   " $$1 " states after " $$5; fflush() }'; \
	  rc=$$(cat $(MODEL_DIR)/$$name.rc); \
	  grep -E '^[[:space:]]+cover ' $$log | sed 's/^[[:space:]]*/model:   /'; \
	  grep -E 'states, .* rules fired' $$log | sed 's/^[[:space:]]*/model:   /'; \
	  if [ "$$rc" = 0 ] && grep -q 'No error found' $$log && ! grep -q 'not hit' $$log; then \
	    echo "model: $$name PASS in $$(( $$(date +%s) - start )) s"; \
	  else \
	    grep -E 'failed|violated|deadlock|not hit|error' $$log | head -5 | sed 's/^[[:space:]]*/model:   /'; \
	    echo "model: $$name FAIL (exit $$rc) in $$(( $$(date +%s) - start )) s"; \
	    status=1; \
	  fi; \
	done; \
	exit $$status

$(MODEL_DIR)/%.c: $(MODEL_SRC)/%.m
	@command -v $(MODEL_RUMUR) >/dev/null 2>&1 || { echo "model: $(MODEL_RUMUR) is not installed (apt-get install rumur)"; exit 1; }
	@mkdir -p $(MODEL_DIR)
	@echo "model: generating $@"
	@$(MODEL_RUMUR) $(MODEL_RUMUR_FLAGS) --output $@ $<

$(MODEL_DIR)/%.chk: $(MODEL_DIR)/%.c
	@echo "model: compiling $@"
	@$(MODEL_CC) -O2 -mcx16 -o $@ $< -lpthread

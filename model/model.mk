MODEL_DIR := $(BUILD)/model
MODEL_CFLAGS := -O2 -mcx16
MODEL_THREADS := 2
MODEL_TIME_LIMIT := 300
MODELS := csw_private_messages csw_private_pipeline

model:
	@command -v rumur >/dev/null || (apt-get update && apt-get install -y rumur) || exit 1
	@mkdir -p $(MODEL_DIR)
	@for name in $(MODELS); do \
	  rumur --threads $(MODEL_THREADS) model/$$name.m -o $(MODEL_DIR)/$$name.c || exit 1; \
	  gcc $(MODEL_CFLAGS) -o $(MODEL_DIR)/$$name $(MODEL_DIR)/$$name.c -lpthread || exit 1; \
	  timeout $(MODEL_TIME_LIMIT) $(MODEL_DIR)/$$name >$(MODEL_DIR)/$$name.log 2>&1; \
	  status=$$?; \
	  if [ $$status -ne 0 ] || ! grep -q 'No error found' $(MODEL_DIR)/$$name.log; then \
	    echo "model $$name FAILED (exit $$status, log $(MODEL_DIR)/$$name.log)"; \
	    grep -m 5 -E 'failed|error|deadlock' $(MODEL_DIR)/$$name.log; \
	    exit 1; \
	  fi; \
	  echo "model $$name passed, $$(grep -m 1 'states,' $(MODEL_DIR)/$$name.log | sed 's/^[[:space:]]*//')"; \
	done

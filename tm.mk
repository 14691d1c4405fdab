# Traffic manager build and test

# Buffer pipeline model, outside CI. A run past five minutes fails.
TM_MODEL_THREADS ?= 2

.PHONY: tm-model

tm-model:
	@mkdir -p $(BUILD)/model
	@echo "tm-model: translating model/tm_buf.m"
	@rumur --threads $(TM_MODEL_THREADS) --output $(BUILD)/model/tm_buf.c model/tm_buf.m
	@cc -O2 -mcx16 -o $(BUILD)/model/tm_buf $(BUILD)/model/tm_buf.c -lpthread
	@echo "tm-model: checking on $(TM_MODEL_THREADS) threads"
	@timeout 300 $(BUILD)/model/tm_buf > $(BUILD)/model/tm_buf.log 2>&1; status=$$?; \
	grep -E 'states,|Status|error|failed|Assertion|Invariant|liveness|cover' $(BUILD)/model/tm_buf.log; \
	if [ $$status -eq 124 ]; then echo "tm-model: ran past five minutes"; exit 1; fi; \
	if [ $$status -ne 0 ] || ! grep -q 'No error found' $(BUILD)/model/tm_buf.log; then \
	  echo "tm-model: failed, see $(BUILD)/model/tm_buf.log"; exit 1; fi; \
	echo "tm-model: passed"

# MODEL CHECKING

HERE := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
BUILD ?= $(abspath $(HERE)/../../build/model)

RUMUR ?= rumur
MODEL_CC ?= cc
MODEL_CFLAGS := -O2 -mcx16
MODEL_TIMEOUT ?= 300
MODELS := msg pipe hn_msg hn_pipe
RUMUR_FLAGS ?=

# The home node's models run on two threads, so they share the machine.
model-hn_msg model-hn_pipe: RUMUR_FLAGS := --threads 2

.PHONY: model $(MODELS:%=model-%)

model: $(MODELS:%=model-%)

# A run passes only if the verifier exits cleanly within the time limit and
# reports no error. A time-out, a crash or an out-of-memory exit fails.
$(MODELS:%=model-%): model-%: | $(BUILD)
	$(RUMUR) $(RUMUR_FLAGS) --output $(BUILD)/$*.c $(HERE)$*.m
	$(MODEL_CC) $(MODEL_CFLAGS) -o $(BUILD)/$* $(BUILD)/$*.c -lpthread
	@start=$$(date +%s); \
	timeout $(MODEL_TIMEOUT) $(BUILD)/$* > $(BUILD)/$*.log 2>&1; rc=$$?; \
	end=$$(date +%s); \
	grep 'states,' $(BUILD)/$*.log | tail -n 1; \
	echo "$*: exit $$rc after $$((end - start)) s"; \
	if [ $$rc -ne 0 ] || ! grep -q 'No error found' $(BUILD)/$*.log; then \
	  echo "FAIL model $* (see $(BUILD)/$*.log)"; exit 1; \
	fi; \
	echo "PASS model $*"

$(BUILD):
	mkdir -p $@

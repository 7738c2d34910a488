# Caulker-IOB build and check targets. Tool commands live in tools/.

include tools/tools.mk

BUILD := build
VARIANTS := x1
UNITS := $(notdir $(wildcard dv/unit/*))
SEED ?= 1

.PHONY: all lint test elab model test-unit test-sw test-py test-top clean

all: lint test elab

# LINT
lint: $(addprefix lint-,$(VARIANTS))

lint-%:
	@mkdir -p $(BUILD)/lint
	verilator --lint-only -Wall lint/verilator.vlt -f rtl/ckb_iob_$*.f -f rtl/macro_models.f \
	  --top-module ckb_iob_$* > $(BUILD)/lint/verilator_$*.log 2>&1 || \
	  { cat $(BUILD)/lint/verilator_$*.log; exit 1; }
	slang --lint-only -f rtl/ckb_iob_$*.f -f rtl/macro_models.f --top ckb_iob_$* \
	  > $(BUILD)/lint/slang_$*.log 2>&1 || { cat $(BUILD)/lint/slang_$*.log; exit 1; }
	@grep -q "Build succeeded: 0 errors, 0 warnings" $(BUILD)/lint/slang_$*.log || \
	  { cat $(BUILD)/lint/slang_$*.log; exit 1; }

# ELABORATION CHECK
elab: $(addprefix elab-,$(VARIANTS))

elab-%:
	@mkdir -p $(BUILD)/elab
	$(call elab_check,rtl/ckb_iob_$*.f,ckb_iob_$*,$(BUILD)/elab/$*.log) || \
	  { cat $(BUILD)/elab/$*.log; exit 1; }

# TESTS
test: test-unit test-py test-sw test-top
	@python3 dv/scripts/summary.py $(BUILD)/test

test-unit: $(addprefix unit-,$(UNITS))

unit-%:
	@mkdir -p $(BUILD)/test
	@$(call sim_unit,dv/unit/$*/files.f,tb_$*,$(SEED),$(BUILD)/test/unit_$*.log) && \
	  echo "PASS unit_$*" > $(BUILD)/test/unit_$*.result || \
	  { tail -30 $(BUILD)/test/unit_$*.log; echo "FAIL unit_$*" > $(BUILD)/test/unit_$*.result; }

clean:
	rm -rf $(BUILD)

# Top-level tests of the home node. Needs tools/cocotb.mk.

# The system tests of the bridge and home together have their own harness and make file.
HN_MODULES := $(filter-out test_hn_sys_%,$(sort $(basename $(notdir $(wildcard dv/tests/test_hn_*.py)))))
HN_FILES ?= rtl/ckb_hn.f rtl/macro_models.f
HN_HARNESS := dv/tb/tb_hn.sv
HN_OUT ?= build/test/hn_$(COCOTB_SIM)
HN_RESULTS ?= build/test
HN_PYTHONPATH := $(CURDIR):$(CURDIR)/dv/tests

.PHONY: test-top-hn hn-model

test-top-hn: $(addprefix hn-,$(HN_MODULES))

# The simulator compiles with every run; only Verilator has a model to build first.
hn-model:
ifeq ($(COCOTB_SIM),verilator)
	@mkdir -p $(HN_OUT)
	@$(call cocotb_vl_build,tb_hn,$(HN_FILES),$(HN_HARNESS),$(HN_OUT)/verilator_tb_hn) \
	  > $(HN_OUT)/verilator_build.log 2>&1 || { tail -40 $(HN_OUT)/verilator_build.log; exit 1; }
endif

hn-test_hn_%: hn-model
	@mkdir -p $(HN_RESULTS)
	@rm -f $(HN_RESULTS)/top_hn_$*.result
	@$(call cocotb_run,tb_hn,$(HN_FILES),$(HN_HARNESS),ckb_hn,test_hn_$*,$(HN_OUT)/$*,$(HN_PYTHONPATH),$(HN_OUT)/verilator_tb_hn)
	@$(call cocotb_check,$(HN_OUT)/$*,top_hn_$*,$(HN_RESULTS)/top_hn_$*.result) || \
	  test -s $(HN_RESULTS)/top_hn_$*.result || echo "FAIL top_hn_$*" > $(HN_RESULTS)/top_hn_$*.result

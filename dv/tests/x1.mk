# Top-level tests of the one-port bridge. Needs tools/cocotb.mk.

X1_MODULES := $(sort $(basename $(notdir $(wildcard dv/tests/test_x1_*.py))))
X1_FILES ?= rtl/ckb_iob_x1.f rtl/macro_models.f
X1_HARNESS := dv/tb/tb_x1.sv
X1_OUT ?= build/test/x1_$(COCOTB_SIM)
X1_RESULTS ?= build/test
X1_PYTHONPATH := $(CURDIR):$(CURDIR)/dv/tests

.PHONY: test-top-x1 x1-model

test-top-x1: $(addprefix x1-,$(X1_MODULES))

# The simulator compiles with every run; only Verilator has a model to build first.
x1-model:
ifeq ($(COCOTB_SIM),verilator)
	@mkdir -p $(X1_OUT)
	@$(call cocotb_vl_build,tb_x1,$(X1_FILES),$(X1_HARNESS),$(X1_OUT)/verilator_tb_x1) \
	  > $(X1_OUT)/verilator_build.log 2>&1 || { tail -40 $(X1_OUT)/verilator_build.log; exit 1; }
endif

x1-test_x1_%: x1-model
	@rm -f $(X1_RESULTS)/top_x1_$*.result
	@$(call cocotb_run,tb_x1,$(X1_FILES),$(X1_HARNESS),ckb_iob_x1,test_x1_$*,$(X1_OUT)/$*,$(X1_PYTHONPATH),$(X1_OUT)/verilator_tb_x1)
	@$(call cocotb_check,$(X1_OUT)/$*,top_x1_$*,$(X1_RESULTS)/top_x1_$*.result) || \
	  test -s $(X1_RESULTS)/top_x1_$*.result || echo "FAIL top_x1_$*" > $(X1_RESULTS)/top_x1_$*.result
